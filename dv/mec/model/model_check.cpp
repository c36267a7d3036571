// ============================================================================
// model_check.cpp : memory-encryption model against OpenSSL and its spec
// ============================================================================

#include <openssl/evp.h>

#include <array>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "ade_mec_model.h"

namespace {

int g_failures = 0;
int g_checks = 0;

void expect(bool condition, const std::string& what) {
  ++g_checks;
  if (!condition) {
    ++g_failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

std::mt19937_64 g_random(0x4D450100u);

void fill_random(uint8_t* bytes, size_t length) {
  for (size_t i = 0; i < length; ++i) bytes[i] = static_cast<uint8_t>(g_random());
}

// ============================================================================
// OpenSSL references
// ============================================================================

bool openssl_xts(bool aes256, const uint8_t* k1, const uint8_t* k2, uint64_t line,
                 const uint8_t* in, uint8_t* out, bool encrypt) {
  const size_t key_bytes = aes256 ? 32 : 16;
  uint8_t key[64];
  std::memcpy(key, k1, key_bytes);
  std::memcpy(key + key_bytes, k2, key_bytes);
  uint8_t iv[16] = {};
  for (int i = 0; i < 8; ++i) iv[i] = static_cast<uint8_t>(line >> (8 * i));

  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  const EVP_CIPHER* cipher = aes256 ? EVP_aes_256_xts() : EVP_aes_128_xts();
  int length = 0;
  bool ok = EVP_CipherInit_ex(ctx, cipher, nullptr, key, iv, encrypt ? 1 : 0) == 1;
  ok = ok && EVP_CipherUpdate(ctx, out, &length, in, 64) == 1 && length == 64;
  ok = ok && EVP_CipherFinal_ex(ctx, out + length, &length) == 1;
  EVP_CIPHER_CTX_free(ctx);
  return ok;
}

bool openssl_gmac(bool aes256, const uint8_t* key, const uint8_t iv[12], const uint8_t* aad,
                  size_t aad_length, uint8_t tag[16]) {
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  const EVP_CIPHER* cipher = aes256 ? EVP_aes_256_gcm() : EVP_aes_128_gcm();
  int length = 0;
  bool ok = EVP_EncryptInit_ex(ctx, cipher, nullptr, nullptr, nullptr) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1;
  ok = ok && EVP_EncryptInit_ex(ctx, nullptr, nullptr, key, iv) == 1;
  ok = ok && EVP_EncryptUpdate(ctx, nullptr, &length, aad, static_cast<int>(aad_length)) == 1;
  uint8_t none[16];
  ok = ok && EVP_EncryptFinal_ex(ctx, none, &length) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag) == 1;
  EVP_CIPHER_CTX_free(ctx);
  return ok;
}

bool openssl_ecb(bool aes256, const uint8_t* key, const uint8_t in[16], uint8_t out[16]) {
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  const EVP_CIPHER* cipher = aes256 ? EVP_aes_256_ecb() : EVP_aes_128_ecb();
  int length = 0;
  bool ok = EVP_EncryptInit_ex(ctx, cipher, nullptr, key, nullptr) == 1;
  ok = ok && EVP_CIPHER_CTX_set_padding(ctx, 0) == 1;
  ok = ok && EVP_EncryptUpdate(ctx, out, &length, in, 16) == 1 && length == 16;
  EVP_CIPHER_CTX_free(ctx);
  return ok;
}

mec::KeySet random_keys(bool aes256) {
  mec::KeySet keys;
  keys.aes256 = aes256;
  fill_random(keys.k1.data(), 32);
  fill_random(keys.k2.data(), 32);
  fill_random(keys.k3.data(), 32);
  fill_random(keys.nonce.data(), 16);
  if (!aes256) {
    std::fill(keys.k1.begin() + 16, keys.k1.end(), 0);
    std::fill(keys.k2.begin() + 16, keys.k2.end(), 0);
    std::fill(keys.k3.begin() + 16, keys.k3.end(), 0);
  }
  return keys;
}

// ============================================================================
// Cryptography against OpenSSL
// ============================================================================

void check_crypto(bool aes256) {
  const std::string size = aes256 ? "AES-256" : "AES-128";
  for (int trial = 0; trial < 64; ++trial) {
    const mec::KeySet keys = random_keys(aes256);
    mec::Crypto crypto;
    crypto.setup(keys);

    // KM and H
    uint8_t km[32] = {};
    uint8_t second[16];
    std::memcpy(second, keys.nonce.data(), 16);
    second[15] ^= 0x01;
    openssl_ecb(aes256, keys.k3.data(), keys.nonce.data(), km);
    if (aes256) openssl_ecb(aes256, keys.k3.data(), second, km + 16);
    expect(std::memcmp(km, crypto.km(), aes256 ? 32 : 16) == 0, size + " KM derivation");
    uint8_t h[16];
    const uint8_t zero[16] = {};
    openssl_ecb(aes256, km, zero, h);
    expect(std::memcmp(h, crypto.h().data(), 16) == 0, size + " H");

    // XTS both ways
    const uint64_t line = trial < 4 ? static_cast<uint64_t>(trial) : (g_random() >> 37);
    uint8_t plain[64];
    fill_random(plain, 64);
    uint8_t model_cipher[64];
    uint8_t ref_cipher[64];
    crypto.xts_encrypt(line, plain, model_cipher);
    const bool ok =
        openssl_xts(aes256, keys.k1.data(), keys.k2.data(), line, plain, ref_cipher, true);
    expect(ok && std::memcmp(model_cipher, ref_cipher, 64) == 0, size + " XTS encrypt");
    uint8_t back[64];
    crypto.xts_decrypt(line, ref_cipher, back);
    expect(std::memcmp(back, plain, 64) == 0, size + " XTS decrypt");

    // Data MAC
    const uint64_t counter = trial == 0 ? mec::kCounterMax : (g_random() >> 8);
    uint8_t iv[12];
    mec::make_iv(counter, 0, line, iv);
    uint8_t tag[16];
    openssl_gmac(aes256, km, iv, model_cipher, 64, tag);
    uint8_t mac[8];
    crypto.data_mac(line, counter, model_cipher, mac);
    expect(std::memcmp(mac, tag, 8) == 0, size + " data MAC");

    // Node MAC
    const int level = trial % 8;
    const uint64_t index = g_random() >> 40;
    uint8_t node[56];
    fill_random(node, 56);
    mec::make_iv(counter, level + 1, index, iv);
    openssl_gmac(aes256, km, iv, node, 56, tag);
    uint8_t node_mac[7];
    crypto.node_mac(level, index, counter, node, node_mac);
    expect(std::memcmp(node_mac, tag, 7) == 0, size + " node MAC");
  }
}

// ============================================================================
// Block behaviour
// ============================================================================

struct Bench {
  mec::Model model;
  mec::KeySet keys;

  explicit Bench(const mec::Build& build) : model(build) {}

  void load(bool aes256) {
    keys = random_keys(aes256);
    model.key(mec::KEY_K1, aes256, keys.k1.data());
    model.key(mec::KEY_K2, aes256, keys.k2.data());
    model.key(mec::KEY_K3, aes256, keys.k3.data());
    uint8_t nonce[32] = {};
    std::memcpy(nonce, keys.nonce.data(), 16);
    model.key(mec::KEY_NONCE, false, nonce);
  }

  void configure(int lines_log, uint64_t data_base, uint64_t meta_base) {
    model.reg_write(mec::REG_DATA_BASE_LO, static_cast<uint32_t>(data_base));
    model.reg_write(mec::REG_DATA_BASE_HI, static_cast<uint32_t>(data_base >> 32));
    model.reg_write(mec::REG_META_BASE_LO, static_cast<uint32_t>(meta_base));
    model.reg_write(mec::REG_META_BASE_HI, static_cast<uint32_t>(meta_base >> 32));
    model.reg_write(mec::REG_LINES_LOG, static_cast<uint32_t>(lines_log));
  }

  mec::ReadResult read_line(uint64_t line) {
    mec::Request request;
    request.addr = 64 * line;
    request.len = 3;
    return model.read(request);
  }

  uint8_t write_line(uint64_t line, const mec::Line& data) {
    mec::Request request;
    request.addr = 64 * line;
    request.len = 3;
    std::vector<mec::WriteBeat> beats(4);
    for (int n = 0; n < 4; ++n) std::memcpy(beats[n].data.data(), &data[16 * n], 16);
    return model.write(request, beats).resp;
  }

  uint32_t reg(uint32_t offset) const { return model.reg_read(offset).value; }
};

// Memory reader over an image, zero where it defines nothing
std::function<void(uint64_t, uint8_t*)> image_reader(const std::map<uint64_t, mec::Chunk>& image) {
  return [&image](uint64_t addr, uint8_t* out) {
    auto found = image.find(addr);
    if (found == image.end()) {
      std::memset(out, 0, 64);
    } else {
      std::memcpy(out, found->second.bytes.data(), 64);
    }
  };
}

mec::Line random_line() {
  mec::Line line;
  fill_random(line.data(), 64);
  return line;
}

bool beats_equal(const mec::ReadResult& result, const mec::Line& line) {
  if (result.beats.size() != 4) return false;
  for (int n = 0; n < 4; ++n) {
    if (result.beats[n].resp != mec::RESP_OKAY) return false;
    if (std::memcmp(result.beats[n].data.data(), &line[16 * n], 16) != 0) return false;
  }
  return true;
}

bool all_slverr(const mec::ReadResult& result) {
  for (const auto& beat : result.beats) {
    if (beat.resp != mec::RESP_SLVERR) return false;
    for (uint8_t byte : beat.data) {
      if (byte) return false;
    }
  }
  return !result.beats.empty();
}

void check_bursts() {
  mec::Request request;
  request.burst = mec::BURST_INCR;
  request.size = 0;
  request.len = 63;
  expect(mec::burst_valid(request), "64 single-byte beats fit a line");
  request.addr = 1;
  expect(!mec::burst_valid(request), "64 single-byte beats from byte 1 cross");
  request = mec::Request();
  request.size = 2;
  request.addr = 0x3E;
  request.len = 0;
  expect(mec::burst_valid(request), "unaligned INCR beat to the line end");
  const auto lanes = mec::beat_lanes(request);
  expect(lanes.size() == 1 && lanes[0].lanes == 0xC000, "unaligned INCR lanes");
  request.burst = mec::BURST_WRAP;
  request.addr = 0x30;
  request.size = 4;
  request.len = 3;
  const auto wrap = mec::beat_lanes(request);
  const bool wrap_order = wrap.size() == 4 && wrap[1].addr == 0x00 && wrap[3].addr == 0x20;
  expect(mec::burst_valid(request) && wrap_order, "WRAP of a whole line from its last block");
  request.len = 2;
  expect(!mec::burst_valid(request), "WRAP of 3 beats");
  request.len = 7;
  expect(!mec::burst_valid(request), "WRAP past 64 bytes");
  request.burst = mec::BURST_FIXED;
  request.len = 0;
  expect(!mec::burst_valid(request), "FIXED");
  request.burst = mec::BURST_INCR;
  request.size = 5;
  expect(!mec::burst_valid(request), "size above the bus");
}

void check_behaviour(bool aes256, const mec::Build& build) {
  const std::string size = aes256 ? "AES-256" : "AES-128";
  Bench bench(build);
  mec::Model& model = bench.model;

  // Reset values and OFF
  expect(bench.reg(mec::REG_ID) == 0x4D450100u, "ID");
  expect(bench.reg(mec::REG_LINES_LOG) == 9, "LINES_LOG reset");
  expect(bench.reg(mec::REG_ZEROIZE_BOUND) == build.zeroize_cycles(), "ZEROIZE_BOUND");
  auto off = bench.read_line(0);
  expect(all_slverr(off) && off.error.code == mec::ERR_STATE, "read in OFF");
  expect(bench.reg(mec::REG_ERR_CODE) == mec::ERR_STATE, "STATE logged");

  // INIT refusals
  bench.configure(10, 0x100000, 0x200000);
  bench.load(aes256);
  model.key(mec::KEY_K2, aes256, bench.keys.k1.data());
  model.reg_write(mec::REG_CMD, mec::CMD_ERR_CLEAR | mec::CMD_INIT);
  expect(model.state() == mec::ST_OFF && bench.reg(mec::REG_ERR_CODE) == mec::ERR_KEY,
         size + " INIT refused for K1 equal to K2");
  model.key(mec::KEY_K2, !aes256, bench.keys.k2.data());
  model.reg_write(mec::REG_CMD, mec::CMD_INIT);
  expect(model.state() == mec::ST_OFF && bench.reg(mec::REG_ERR_COUNT + 32) == 2,
         size + " INIT refused for mixed sizes");
  model.key(mec::KEY_K2, aes256, bench.keys.k2.data());
  bench.configure(10, 0x100000, 0x100000 + 64 * 1024 - 4096);
  model.reg_write(mec::REG_CMD, mec::CMD_INIT);
  expect(model.state() == mec::ST_OFF, size + " INIT refused for overlapping areas");
  bench.configure(10, 0x100000, 0x200000);
  model.reg_write(mec::REG_CMD, mec::CMD_ERR_CLEAR | mec::CMD_INIT);
  expect(model.state() == mec::ST_READY, size + " INIT accepted");
  const uint32_t state_keys = bench.reg(mec::REG_STATE) & 0x1F0u;
  expect(state_keys == (aes256 ? 0x100u : 0u), size + " STATE after INIT");
  expect(model.levels() == 3 && model.nodes(2) == 2, "levels of a 1024-line region");

  // Lines never written, full and partial writes
  const auto fresh = bench.read_line(5);
  mec::Line zero{};
  expect(beats_equal(fresh, zero), size + " unwritten line reads zero");
  mec::Line first = random_line();
  expect(bench.write_line(5, first) == mec::RESP_OKAY, size + " full write");
  expect(beats_equal(bench.read_line(5), first), size + " full write read back");
  expect(model.line_counter(5) == 1, "line counter after one write");

  mec::Request narrow;
  narrow.addr = 64 * 5 + 18;
  narrow.size = 1;
  narrow.len = 0;
  std::vector<mec::WriteBeat> beat(1);
  beat[0].data.fill(0xA5);
  beat[0].strb = 0xFFFF;
  expect(model.write(narrow, beat).resp == mec::RESP_OKAY, size + " narrow write");
  first[18] = 0xA5;
  first[19] = 0xA5;
  expect(beats_equal(bench.read_line(5), first), size + " narrow write merges two bytes");
  expect(model.line_counter(5) == 2, "line counter after a partial write");

  mec::Request fixed = narrow;
  fixed.burst = mec::BURST_FIXED;
  const auto burst = model.write(fixed, beat);
  expect(burst.resp == mec::RESP_SLVERR && burst.error.code == mec::ERR_BURST &&
             burst.error.index == 5,
         size + " FIXED write refused");
  mec::Request far;
  far.addr = 64 * 1024;
  far.len = 3;
  expect(model.read(far).beats[0].resp == mec::RESP_DECERR, size + " DECERR past the region");
  expect(bench.reg(mec::REG_DECERR_COUNT) == 1, "DECERR counted");

  // Flush and the image check of an exact tree
  model.reg_write(mec::REG_CMD, mec::CMD_FLUSH);
  expect(model.state() == mec::ST_READY && (bench.reg(mec::REG_IRQ_STATUS) & mec::IRQ_FLUSH_DONE),
         size + " FLUSH ends in READY");
  const auto image = model.image();
  expect(model.check_image(image_reader(image)).empty(),
         size + " image check of the model's own image");
  expect(model.parent_counter({0, 0}) == 1 && model.parent_counter({2, 0}) == 1,
         size + " one write-back per level");

  // The written line in memory is OpenSSL's XTS of the plaintext
  mec::Chunk stored;
  model.expected(model.line_addr(5), stored);
  uint8_t plain[64];
  openssl_xts(aes256, bench.keys.k1.data(), bench.keys.k2.data(), 5, stored.bytes.data(), plain,
              false);
  expect(std::memcmp(plain, first.data(), 64) == 0, size + " OpenSSL decrypts the stored line");

  // Flipped bit in the data line: DATA_MAC without a lock
  uint8_t flipped = stored.bytes[7] ^ 0x10;
  model.poke(model.line_addr(5) + 7, &flipped, 1);
  const auto tampered = bench.read_line(5);
  expect(all_slverr(tampered) && tampered.error.code == mec::ERR_DATA_MAC,
         size + " tampered line fails");
  expect(model.state() == mec::ST_READY, "no lock with LOCK_ON_FAIL clear");
  flipped ^= 0x10;
  model.poke(model.line_addr(5) + 7, &flipped, 1);
  expect(beats_equal(bench.read_line(5), first), size + " repaired line reads");

  // Line counter one below its limit, built before its node is cached
  mec::Line limit_line = random_line();
  const auto patch = model.forge_line_counter(700, mec::kCounterMax - 1, limit_line);
  expect(patch.size() == 3, "line counter attack image built");
  expect(beats_equal(bench.read_line(700), limit_line), size + " forged line reads");
  expect(bench.write_line(700, first) == mec::RESP_OKAY, size + " write to the last counter");
  const uint8_t refused = bench.write_line(700, limit_line);
  expect(refused == mec::RESP_SLVERR, size + " write at the limit refused");
  expect(model.error_count(mec::ERR_COUNTER) == 1, size + " COUNTER counted");
  expect(beats_equal(bench.read_line(700), first), size + " refused write leaves the line");

  // Parent counter one below its limit, then two write-backs of the child
  const auto parent_patch = model.forge_parent_counter({0, 100}, mec::kCounterMax - 1);
  expect(parent_patch.size() == 2, "parent counter attack image built");
  expect(bench.write_line(800, first) == mec::RESP_OKAY, size + " write under a forged parent");
  model.reg_write(mec::REG_CMD, mec::CMD_FLUSH);
  expect(model.state() == mec::ST_READY, size + " first write-back at the last parent counter");
  expect(bench.write_line(801, first) == mec::RESP_OKAY, size + " second write under it");
  model.reg_write(mec::REG_CMD, mec::CMD_ERR_CLEAR | mec::CMD_FLUSH);
  expect(model.state() == mec::ST_LOCKED && bench.reg(mec::REG_ERR_CODE) == mec::ERR_PARENT &&
             bench.reg(mec::REG_ERR_INDEX) == 100 && bench.reg(mec::REG_ERR_LEVEL) == 0x10,
         size + " PARENT locks");
  model.note_locked();
  expect(all_slverr(bench.read_line(5)), size + " LOCKED answers SLVERR");

  // Zeroize, then a second period under the same keys with a new nonce
  auto old_image = model.image();
  model.reg_write(mec::REG_CMD, mec::CMD_ZEROIZE);
  model.note_settled();
  expect(model.state() == mec::ST_OFF && (bench.reg(mec::REG_STATE) & 0xF0u) == 0,
         size + " zeroize ends in OFF");
  const mec::KeySet keep = bench.keys;
  model.key(mec::KEY_K1, aes256, keep.k1.data());
  model.key(mec::KEY_K2, aes256, keep.k2.data());
  model.key(mec::KEY_K3, aes256, keep.k3.data());
  model.reg_write(mec::REG_CMD, mec::CMD_INIT);
  expect(model.state() == mec::ST_OFF, size + " INIT refused with a stale nonce");
  uint8_t nonce[32] = {};
  fill_random(nonce, 16);
  model.key(mec::KEY_NONCE, false, nonce);
  model.reg_write(mec::REG_CMD, mec::CMD_INIT);
  expect(model.state() == mec::ST_READY, size + " second INIT");
  expect(beats_equal(bench.read_line(5), zero), size + " second period starts with zero lines");

  // Replay of the first period's level-0 node of line 700, not cached in this
  // period: its MAC was made under the old KM
  const uint64_t node_addr = model.node_addr(0, 700 / 8);
  auto found = old_image.find(node_addr);
  expect(found != old_image.end(), "old node image kept");
  model.poke(node_addr, found->second.bytes.data(), 64);
  const auto replay_other = bench.read_line(9);
  const auto replay = bench.read_line(700);
  expect(beats_equal(replay_other, zero), size + " other node unaffected");
  expect(all_slverr(replay) && replay.error.code == mec::ERR_NODE_MAC && replay.error.level == 0 &&
             replay.error.index == 700 / 8,
         size + " replayed node of an earlier period fails");
  expect(beats_equal(bench.read_line(5), zero), size + " cached node keeps serving");
}

void check_lock_window(const mec::Build& build) {
  Bench bench(build);
  mec::Model& model = bench.model;
  bench.configure(9, 0x0, 0x100000);
  model.reg_write(mec::REG_LOCK_ON_FAIL, 1);
  bench.load(false);
  model.reg_write(mec::REG_CMD, mec::CMD_INIT);
  const mec::Line data = random_line();
  bench.write_line(3, data);
  bench.write_line(40, data);
  model.reg_write(mec::REG_CMD, mec::CMD_FLUSH);
  uint8_t byte = model.peek(model.line_addr(3)).bytes[0] ^ 1;
  model.poke(model.line_addr(3), &byte, 1);
  const auto failed = bench.read_line(3);
  expect(all_slverr(failed) && model.locked(), "DATA_MAC with LOCK_ON_FAIL locks");

  // A burst in flight at the lock may still have been served
  mec::Request request;
  request.addr = 64 * 40;
  request.len = 3;
  std::vector<mec::ReadBeat> served(4);
  for (int n = 0; n < 4; ++n) std::memcpy(served[n].data.data(), &data[16 * n], 16);
  const auto in_flight = model.read(request, &served);
  expect(in_flight.matched && in_flight.ambiguous, "served burst in the lock window");
  std::vector<mec::ReadBeat> refused(4);
  for (auto& beat : refused) beat.resp = mec::RESP_SLVERR;
  const auto cut = model.read(request, &refused);
  expect(cut.matched, "refused burst in the lock window");
  const auto range = model.reg_read(mec::REG_ERR_COUNT + 4 * 7);
  expect(range.min == 0 && range.max >= 1, "STATE count is a range in the lock window");
  model.note_locked();
  const auto late = model.read(request, &served);
  expect(!late.matched, "no service after the lock is seen");
}

void check_thrash(const mec::Build& build) {
  Bench bench(build);
  mec::Model& model = bench.model;
  bench.configure(12, 0x0, 0x400000);
  bench.load(true);
  model.reg_write(mec::REG_CMD, mec::CMD_INIT);
  std::vector<mec::Line> lines(4096);
  std::vector<bool> written(4096, false);
  for (int n = 0; n < 600; ++n) {
    const uint64_t line = g_random() % 4096;
    lines[line] = random_line();
    written[line] = true;
    bench.write_line(line, lines[line]);
  }
  expect(!model.exact_tree(), "thrash leaves the exact tree");
  const auto image = model.flush_image();
  expect(model.check_image(image_reader(image)).empty(), "structural image check");
  bool reads_ok = true;
  for (uint64_t line = 0; line < 4096; line += 7) {
    const mec::Line expected_line = written[line] ? lines[line] : mec::Line{};
    reads_ok = reads_ok && beats_equal(bench.read_line(line), expected_line);
  }
  expect(reads_ok, "reads after the thrash");

  // Memory whose chain above line 0 was written back once more than the model
  // did, as an eviction before the flush would leave it
  for (int n = 0; n < 50; ++n) bench.write_line(g_random() % 4096, random_line());
  auto memory = model.flush_image();
  auto counters_of = [&](uint64_t addr) {
    std::array<uint64_t, 8> counters{};
    for (int k = 0; k < 8; ++k) {
      for (int b = 0; b < 7; ++b) {
        counters[k] |= static_cast<uint64_t>(memory[addr].bytes[7 * k + b]) << (8 * b);
      }
    }
    return counters;
  };
  const int top = model.levels() - 1;
  const uint64_t root = model.parent_counter({top, 0}) + 1;
  uint64_t parent = root;
  for (int level = top; level >= 0; --level) {
    const uint64_t addr = model.node_addr(level, 0);
    auto counters = counters_of(addr);
    if (level > 0) counters[0] += 1;
    memory[addr].bytes = model.seal_node({level, 0}, counters.data(), parent);
    parent = counters[0];
  }
  expect(model.check_image(image_reader(memory)).empty(), "image with an extra write-back chain");
  expect(model.parent_counter({top, 0}) == root &&
             model.parent_counter({0, 0}) == counters_of(model.node_addr(1, 0))[0],
         "parent counters taken from memory");
  const mec::Line after = random_line();
  bench.write_line(0, after);
  expect(beats_equal(bench.read_line(0), after), "line 0 after the adoption");
  const auto next = model.flush_image();
  expect(model.check_image(image_reader(next)).empty(), "next flush after the adoption");
}

}  // namespace

int main() {
  check_crypto(false);
  check_crypto(true);
  check_bursts();
  check_behaviour(false, mec::Build::default_build());
  check_behaviour(true, mec::Build::default_build());
  check_behaviour(true, mec::Build::min_build());
  check_lock_window(mec::Build::min_build());
  check_thrash(mec::Build::min_build());
  std::printf("model_check: %d checks, %d failed\n", g_checks, g_failures);
  return g_failures == 0 ? 0 : 1;
}
