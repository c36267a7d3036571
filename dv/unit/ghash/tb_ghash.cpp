// ============================================================================
// tb_ghash.cpp : GCM tags of both streams against OpenSSL
// ============================================================================

#include <openssl/evp.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vade_ghash_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

struct Block {
  uint8_t b[16];
};

bool same(const Block& a, const Block& b) { return std::memcmp(a.b, b.b, 16) == 0; }

Block xor_block(const Block& a, const Block& b) {
  Block out{};
  for (int i = 0; i < 16; i++) out.b[i] = a.b[i] ^ b.b[i];
  return out;
}

// ============================================================================
// Reference cipher and hash
// ============================================================================

Block aes_encrypt(const uint8_t* key, bool size256, const Block& in) {
  Block out{};
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  int len = 0;
  EVP_EncryptInit_ex(ctx, size256 ? EVP_aes_256_ecb() : EVP_aes_128_ecb(), nullptr, key,
                     nullptr);
  EVP_CIPHER_CTX_set_padding(ctx, 0);
  EVP_EncryptUpdate(ctx, out.b, &len, in.b, 16);
  EVP_CIPHER_CTX_free(ctx);
  return out;
}

// Full GCM seal of one record: 16-byte AAD, whole blocks of text
void gcm_seal(const uint8_t* key, bool size256, const uint8_t* iv, const Block& aad,
              const std::vector<Block>& text, std::vector<Block>& cipher, Block& tag) {
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  int len = 0;
  EVP_EncryptInit_ex(ctx, size256 ? EVP_aes_256_gcm() : EVP_aes_128_gcm(), nullptr, nullptr,
                     nullptr);
  EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr);
  EVP_EncryptInit_ex(ctx, nullptr, nullptr, key, iv);
  EVP_EncryptUpdate(ctx, nullptr, &len, aad.b, 16);
  cipher.assign(text.size(), Block{});
  for (std::size_t i = 0; i < text.size(); i++) {
    EVP_EncryptUpdate(ctx, cipher[i].b, &len, text[i].b, 16);
  }
  EVP_EncryptFinal_ex(ctx, nullptr, &len);
  EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag.b);
  EVP_CIPHER_CTX_free(ctx);
}

// GF(2^128) product in GCM bit order, bit by bit
Block gf_mul(const Block& x, const Block& y) {
  Block z{};
  Block v = y;
  for (int i = 0; i < 128; i++) {
    if (x.b[i / 8] & (0x80 >> (i % 8))) z = xor_block(z, v);
    bool carry = v.b[15] & 1;
    for (int j = 15; j > 0; j--) v.b[j] = uint8_t((v.b[j] >> 1) | (v.b[j - 1] << 7));
    v.b[0] >>= 1;
    if (carry) v.b[0] ^= 0xe1;
  }
  return z;
}

Block inc32(const Block& in, uint32_t step) {
  Block out = in;
  uint32_t count = uint32_t(in.b[12]) << 24 | uint32_t(in.b[13]) << 16 |
                   uint32_t(in.b[14]) << 8 | in.b[15];
  count += step;
  out.b[12] = uint8_t(count >> 24);
  out.b[13] = uint8_t(count >> 16);
  out.b[14] = uint8_t(count >> 8);
  out.b[15] = uint8_t(count);
  return out;
}

// ============================================================================
// Port access
// ============================================================================

template <std::size_t N>
void put_bytes(VlWide<N>& wide, const uint8_t* bytes, int count) {
  for (int word = 0; word < count / 4; word++) {
    wide[word] = uint32_t(bytes[4 * word]) | uint32_t(bytes[4 * word + 1]) << 8 |
                 uint32_t(bytes[4 * word + 2]) << 16 | uint32_t(bytes[4 * word + 3]) << 24;
  }
}

template <std::size_t N>
Block get_block(const VlWide<N>& wide) {
  Block out{};
  for (int i = 0; i < 16; i++) out.b[i] = uint8_t(wide[i / 4] >> (8 * (i % 4)));
  return out;
}

// ============================================================================
// Records and expectations
// ============================================================================

constexpr int kFlagPass = 4;
constexpr int kFlagMask = 2;
constexpr int kFlagLast = 1;

struct Request {
  Block ctr;
  Block data;
  int flags;
  int hpow;
  bool check;      // compare dout with want
  Block want;
};

struct Record {
  int id = 0;
  int ctx = 0;
  bool seal = true;
  bool killed = false;
  uint64_t first_issue = 0;
  std::size_t next = 0;
  std::vector<Request> blocks;
  Block tag{};
};

struct Response {
  uint64_t due;
  bool seal;
  int ctx;
  bool kill;
  bool check;
  Block want;
};

struct TagExpect {
  uint64_t due;
  uint64_t first_issue;
  int ctx;
  int record;
  bool kill;
  Block tag;
};

struct Context {
  bool loaded = false;
  bool reserved = false;
  bool size256 = false;
  uint8_t key[32] = {};
};

struct Setup {
  bool driving = false;
  bool accepted = false;
  bool h_seen = false;
  int ctx = 0;
  bool size256 = false;
  uint64_t accepted_at = 0;
  uint8_t key[32] = {};
};

class Bench {
 public:
  Bench(uint32_t seed, VerilatedContext* context)
      : rng_(seed), dut_(new Vade_ghash_tb{context}) {}

  int run(uint64_t cycles);

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<Vade_ghash_tb> dut_;
  uint64_t cycle_ = 0;
  uint64_t slot_base_ = 0;
  int num_ctx_ = 0;
  int aes_lat_ = 0;
  int tag_lat_ = 0;
  int lanes_ = 0;
  int next_id_ = 0;
  std::vector<Context> ctx_;
  std::deque<Response> rsp_;
  std::deque<TagExpect> tags_[2];
  Record active_[2];
  bool busy_[2] = {false, false};
  Setup setup_;
  int errors_ = 0;
  uint64_t tags_checked_ = 0;
  uint64_t tags_killed_ = 0;
  uint64_t blocks_checked_ = 0;
  uint64_t setups_ = 0;
  uint64_t zeroizes_ = 0;
  uint64_t aborts_before_h_ = 0;
  uint64_t aborts_after_h_ = 0;
  uint64_t setup_min_ = ~uint64_t(0);
  uint64_t setup_max_ = 0;
  int counts_seen_[16] = {};

  uint64_t rand_u64() { return rng_(); }
  int rand_int(int n) { return int(rng_() % uint64_t(n)); }
  bool chance(int percent) { return rand_int(100) < percent; }

  void fail(const char* what) {
    if (errors_ < 20) std::printf("ERROR cycle %lu: %s\n", (unsigned long)cycle_, what);
    errors_++;
  }

  void clock();
  void reset(int cycles);
  void clear_inputs();
  bool ctx_busy(int ctx) const;
  void start_record(bool seal);
  void drive_stream(bool seal);
  void drive_key();
  void drive_zeroize();
  void check_outputs();
};

// ============================================================================
// Clock and reset
// ============================================================================

void Bench::clock() {
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  cycle_++;
}

void Bench::clear_inputs() {
  dut_->pack_valid = 0;
  dut_->obuf_valid = 0;
  dut_->zeroize_valid = 0;
  dut_->key_valid = 0;
}

void Bench::reset(int cycles) {
  clear_inputs();
  dut_->rst_n = 0;
  dut_->eval();
  for (int i = 0; i < cycles; i++) clock();
  dut_->rst_n = 1;
  slot_base_ = cycle_;
  rsp_.clear();
  tags_[0].clear();
  tags_[1].clear();
  busy_[0] = busy_[1] = false;
  setup_ = Setup{};
  num_ctx_ = dut_->cfg_num_ctx;
  aes_lat_ = dut_->cfg_aes_lat;
  tag_lat_ = dut_->cfg_tag_lat;
  lanes_ = dut_->cfg_lanes;
  ctx_.assign(num_ctx_, Context{});

  int waited = 0;
  while (true) {
    dut_->seal_slot = ((cycle_ - slot_base_) % 2) == 0;
    dut_->eval();
    if (dut_->sweep_done) break;
    if (dut_->key_ready) fail("key port ready during the sweep");
    clock();
    if (++waited > num_ctx_ + 8) {
      fail("sweep did not finish");
      break;
    }
  }
}

bool Bench::ctx_busy(int ctx) const {
  for (int s = 0; s < 2; s++) {
    if (busy_[s] && active_[s].ctx == ctx) return true;
    for (const TagExpect& t : tags_[s]) {
      if (t.ctx == ctx) return true;
    }
  }
  for (const Response& r : rsp_) {
    if (r.ctx == ctx) return true;
  }
  return false;
}

// ============================================================================
// Record building
// ============================================================================

// Mostly GCM records with 0 to 10 text blocks, sometimes a record of one
// hashed block that opens and finishes the tag.
void Bench::start_record(bool seal) {
  int ctx = rand_int(num_ctx_);
  for (int tries = 0; tries < 16 && !(ctx_[ctx].loaded && !ctx_[ctx].reserved); tries++) {
    ctx = rand_int(num_ctx_);
  }
  if (!ctx_[ctx].loaded || ctx_[ctx].reserved) return;
  const Context& c = ctx_[ctx];

  Record rec;
  rec.id = next_id_++;
  rec.ctx = ctx;
  rec.seal = seal;

  uint8_t iv[12];
  for (auto& byte : iv) byte = uint8_t(rand_u64());
  Block j0{};
  std::memcpy(j0.b, iv, 12);
  j0.b[15] = 1;
  Block mask = aes_encrypt(c.key, c.size256, j0);

  if (chance(8)) {
    // One hashed block, as an open header that is also the last block
    Block data{};
    for (auto& byte : data.b) byte = uint8_t(rand_u64());
    Block text = seal ? xor_block(data, mask) : data;
    Block zero{};
    Block h = aes_encrypt(c.key, c.size256, zero);
    rec.tag = xor_block(gf_mul(text, h), mask);
    rec.blocks.push_back({j0, data, kFlagMask | kFlagLast, 1, true, xor_block(data, mask)});
    counts_seen_[1]++;
  } else {
    int count = chance(70) ? rand_int(lanes_ + 3) : rand_int(11);
    int hashed = count + 2;
    counts_seen_[std::min(hashed, 15)]++;
    Block header{};
    for (auto& byte : header.b) byte = uint8_t(rand_u64());
    std::vector<Block> plain(count);
    for (auto& blk : plain) {
      for (auto& byte : blk.b) byte = uint8_t(rand_u64());
    }
    std::vector<Block> cipher;
    gcm_seal(c.key, c.size256, iv, header, plain, cipher, rec.tag);

    Block lengths{};
    lengths.b[6] = 0;
    lengths.b[7] = 128;
    uint64_t text_bits = uint64_t(count) * 128;
    for (int i = 0; i < 8; i++) lengths.b[8 + i] = uint8_t(text_bits >> (56 - 8 * i));

    auto hpow = [&](int index) { return std::min(lanes_, hashed - index); };
    Block none{};
    if (seal) {
      rec.blocks.push_back({j0, none, kFlagMask, 0, true, mask});
      rec.blocks.push_back({none, header, kFlagPass, hpow(0), true, header});
      for (int j = 0; j < count; j++) {
        rec.blocks.push_back({inc32(j0, 1 + j), plain[j], 0, hpow(1 + j), true, cipher[j]});
      }
    } else {
      rec.blocks.push_back({j0, header, kFlagMask, hpow(0), true, xor_block(header, mask)});
      for (int j = 0; j < count; j++) {
        rec.blocks.push_back({inc32(j0, 1 + j), cipher[j], 0, hpow(1 + j), true, plain[j]});
      }
    }
    rec.blocks.push_back({none, lengths, kFlagPass | kFlagLast, hpow(hashed - 1), true,
                          lengths});
  }

  active_[seal ? 0 : 1] = rec;
  busy_[seal ? 0 : 1] = true;
}

// ============================================================================
// Stimulus
// ============================================================================

void Bench::drive_stream(bool seal) {
  int s = seal ? 0 : 1;
  if (!busy_[s]) {
    if (chance(60)) start_record(seal);
    if (!busy_[s]) return;
  }
  // Most blocks follow in the next slot of the stream
  if (chance(15)) return;

  Record& rec = active_[s];
  const Request& req = rec.blocks[rec.next];
  if (rec.next == 0) rec.first_issue = cycle_;

  bool kill = !ctx_[rec.ctx].loaded || (dut_->zeroize_valid && dut_->zeroize_ctx == rec.ctx);
  if (kill) rec.killed = true;
  rsp_.push_back({cycle_ + aes_lat_, seal, rec.ctx, kill, req.check && !kill,
                  kill ? Block{} : req.want});

  if (seal) {
    dut_->pack_valid = 1;
    dut_->pack_ctx = rec.ctx;
    dut_->pack_flags = req.flags;
    dut_->pack_hpow = req.hpow;
    put_bytes(dut_->pack_ctr, req.ctr.b, 16);
    put_bytes(dut_->pack_data, req.data.b, 16);
  } else {
    dut_->obuf_valid = 1;
    dut_->obuf_ctx = rec.ctx;
    dut_->obuf_flags = req.flags;
    dut_->obuf_hpow = req.hpow;
    put_bytes(dut_->obuf_ctr, req.ctr.b, 16);
    put_bytes(dut_->obuf_data, req.data.b, 16);
  }

  rec.next++;
  if (rec.next == rec.blocks.size()) {
    tags_[s].push_back({cycle_ + aes_lat_ + tag_lat_, rec.first_issue, rec.ctx, rec.id,
                        rec.killed, rec.killed ? Block{} : rec.tag});
    busy_[s] = false;
  }
}

void Bench::drive_key() {
  if (setup_.accepted) return;
  if (!setup_.driving) {
    // Load contexts quickly at first, then rekey now and then
    int loaded = 0;
    for (const Context& c : ctx_) loaded += c.loaded;
    if (loaded > 6 && !chance(2)) return;
    int ctx = rand_int(num_ctx_);
    if (ctx_[ctx].reserved) return;
    ctx_[ctx].reserved = true;
    setup_.driving = true;
    setup_.ctx = ctx;
    setup_.size256 = chance(50);
    for (auto& byte : setup_.key) byte = uint8_t(rand_u64());
    if (!setup_.size256) std::memset(setup_.key + 16, 0, 16);
  }
  if (ctx_busy(setup_.ctx)) return;
  dut_->key_valid = 1;
  dut_->key_ctx = setup_.ctx;
  dut_->key_size = setup_.size256;
  put_bytes(dut_->key_data, setup_.key, 32);
}

void Bench::drive_zeroize() {
  if (rand_int(400) != 0) return;
  int ctx = rand_int(num_ctx_);
  if (busy_[0] && chance(40)) ctx = active_[0].ctx;
  if (busy_[1] && chance(40)) ctx = active_[1].ctx;
  if (setup_.accepted && chance(30)) ctx = setup_.ctx;
  dut_->zeroize_valid = 1;
  dut_->zeroize_ctx = ctx;
  zeroizes_++;
}

// ============================================================================
// Checks
// ============================================================================

void Bench::check_outputs() {
  char text[200];

  if (dut_->zeroize_valid) {
    int ctx = dut_->zeroize_ctx;
    for (Response& r : rsp_) {
      if (r.ctx == ctx && r.due > cycle_) {
        r.kill = true;
        r.check = false;
      }
    }
    for (int s = 0; s < 2; s++) {
      for (TagExpect& t : tags_[s]) {
        if (t.ctx == ctx && t.due > cycle_ && t.first_issue <= cycle_) {
          t.kill = true;
          t.tag = Block{};
        }
      }
      if (busy_[s] && active_[s].ctx == ctx && active_[s].next > 0) active_[s].killed = true;
    }
  }

  // Block responses
  bool want = !rsp_.empty() && rsp_.front().due == cycle_;
  if (!want && (dut_->seal_valid || dut_->open_valid)) fail("response without request");
  if (want) {
    Response r = rsp_.front();
    rsp_.pop_front();
    bool got = r.seal ? dut_->seal_valid : dut_->open_valid;
    bool kill = r.seal ? dut_->seal_kill : dut_->open_kill;
    Block dout = r.seal ? get_block(dut_->seal_dout) : get_block(dut_->open_dout);
    if (!got) fail("missing response");
    if (kill != r.kill) fail("response kill mismatch");
    if (r.check && !same(dout, r.want)) {
      std::snprintf(text, sizeof(text), "%s block output mismatch (ctx %d)",
                    r.seal ? "seal" : "open", r.ctx);
      fail(text);
    }
    blocks_checked_++;
  }

  // Tags
  for (int s = 0; s < 2; s++) {
    bool valid = s == 0 ? dut_->seal_tag_valid : dut_->open_tag_valid;
    bool due = !tags_[s].empty() && tags_[s].front().due == cycle_;
    if (!tags_[s].empty() && tags_[s].front().due < cycle_) fail("tag missed");
    if (valid && !due) fail("tag without a record");
    if (!due) continue;
    TagExpect t = tags_[s].front();
    tags_[s].pop_front();
    if (!valid) {
      fail("tag not valid when due");
      continue;
    }
    bool kill = s == 0 ? dut_->seal_tag_kill : dut_->open_tag_kill;
    Block tag = s == 0 ? get_block(dut_->seal_tag) : get_block(dut_->open_tag);
    if (kill != t.kill) {
      std::snprintf(text, sizeof(text), "%s tag kill %d expected %d (record %d, ctx %d)",
                    s == 0 ? "seal" : "open", kill, t.kill, t.record, t.ctx);
      fail(text);
    }
    if (!same(tag, t.tag)) {
      std::snprintf(text, sizeof(text), "%s tag mismatch (record %d, ctx %d, %s)",
                    s == 0 ? "seal" : "open", t.record, t.ctx,
                    ctx_[t.ctx].size256 ? "256" : "128");
      fail(text);
    }
    tags_checked_++;
    if (t.kill) tags_killed_++;
  }

  // Setup
  if (dut_->h_valid) {
    if (!setup_.accepted || dut_->h_ctx != setup_.ctx) fail("unexpected hash key");
    setup_.h_seen = true;
  }
  if (dut_->setup_done) {
    if (!setup_.accepted || !setup_.h_seen) {
      fail("unexpected setup done");
    } else {
      Context& c = ctx_[setup_.ctx];
      c.loaded = true;
      c.reserved = false;
      c.size256 = setup_.size256;
      std::memcpy(c.key, setup_.key, 32);
      setups_++;
      setup_min_ = std::min(setup_min_, cycle_ - setup_.accepted_at);
      setup_max_ = std::max(setup_max_, cycle_ - setup_.accepted_at);
    }
    setup_ = Setup{};
  }
  if (dut_->key_valid && dut_->key_ready) {
    setup_.driving = false;
    ctx_[setup_.ctx].loaded = false;
    if (dut_->zeroize_valid && dut_->zeroize_ctx == setup_.ctx) {
      ctx_[setup_.ctx].reserved = false;
      setup_ = Setup{};
    } else {
      setup_.accepted = true;
      setup_.accepted_at = cycle_;
    }
  }
  if (dut_->zeroize_valid) {
    int ctx = dut_->zeroize_ctx;
    ctx_[ctx].loaded = false;
    if (setup_.accepted && setup_.ctx == ctx && !dut_->setup_done) {
      if (setup_.h_seen) {
        aborts_after_h_++;
      } else {
        aborts_before_h_++;
      }
      ctx_[ctx].reserved = false;
      setup_ = Setup{};
    }
  }
}

// ============================================================================
// Run
// ============================================================================

int Bench::run(uint64_t cycles) {
  reset(4);
  uint64_t reset_at = cycles / 2 + uint64_t(rand_int(300));

  for (uint64_t n = 0; n < cycles; n++) {
    if (n == reset_at) {
      reset(3 + rand_int(3));
      continue;
    }
    clear_inputs();
    bool seal = ((cycle_ - slot_base_) % 2) == 0;
    dut_->seal_slot = seal;
    drive_zeroize();
    drive_key();
    drive_stream(seal);
    dut_->eval();
    check_outputs();
    clock();
  }

  clear_inputs();
  for (int n = 0; n < aes_lat_ + tag_lat_ + 4; n++) {
    dut_->seal_slot = ((cycle_ - slot_base_) % 2) == 0;
    dut_->eval();
    check_outputs();
    clock();
  }

  std::printf("ghash: %lu tags (%lu killed), %lu blocks, %lu setups, %lu zeroizes\n",
              (unsigned long)tags_checked_, (unsigned long)tags_killed_,
              (unsigned long)blocks_checked_, (unsigned long)setups_,
              (unsigned long)zeroizes_);
  std::printf("key accept to setup done: %lu to %lu cycles\n", (unsigned long)setup_min_,
              (unsigned long)setup_max_);
  std::printf("setups aborted by zeroize: %lu in key expansion, %lu in power computation\n",
              (unsigned long)aborts_before_h_, (unsigned long)aborts_after_h_);
  std::printf("hashed blocks per record:");
  for (int n = 1; n < 16; n++) std::printf(" %d:%d", n, counts_seen_[n]);
  std::printf("\n");
  for (int n = 1; n <= lanes_ + 2; n++) {
    if (counts_seen_[n] == 0) fail("a record length was never run");
  }
  if (tags_checked_ == 0) fail("nothing checked");
  return errors_;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = argc > 1 ? uint32_t(std::strtoul(argv[1], nullptr, 0)) : 1;
  uint64_t cycles = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 20000;
  auto context = std::make_unique<VerilatedContext>();
  context->assertOn(true);
  // Every flop and RAM bit starts from a random value before reset.
  context->randReset(2);
  context->randSeed(int(seed));
  Bench bench(seed, context.get());
  int errors = bench.run(cycles);
#if VM_COVERAGE
  // Coverage builds write their counts where COVERAGE_FILE points.
  const char* coverage_file = std::getenv("COVERAGE_FILE");
  context->coveragep()->write(coverage_file ? coverage_file : "coverage.dat");
#endif
  std::printf("seed %u: %s\n", seed, errors ? "FAIL" : "PASS");
  std::printf("%d passed, %d failed\n", errors ? 0 : 1, errors ? 1 : 0);
  return errors ? 1 : 0;
}
