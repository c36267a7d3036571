// ============================================================================
// tb_crypto.cpp : OpenSSL checks of the protected memory image
// ============================================================================

#include "tb_crypto.h"

#include <openssl/evp.h>

#include <cstdarg>
#include <cstdio>
#include <cstring>

namespace tb {

// ============================================================================
// Geometry
// ============================================================================

uint64_t Layout::level_base(int level) const {
  uint64_t address = meta_base + 8 * lines();
  for (int m = 0; m < level; ++m) address += 64 * nodes(m);
  return address;
}

Layout::Area Layout::locate(uint64_t address, int& level, uint64_t& index) const {
  level = 0;
  index = 0;
  if (address >= data_base && address < data_base + 64 * lines()) {
    index = (address - data_base) / 64;
    return kData;
  }
  if (address >= meta_base && address < meta_base + 8 * lines()) {
    index = (address - meta_base) / 8;
    return kMac;
  }
  for (int m = 0; m < levels(); ++m) {
    const uint64_t base = level_base(m);
    if (address >= base && address < base + 64 * nodes(m)) {
      level = m;
      index = (address - base) / 64;
      return kNode;
    }
  }
  return kNone;
}

// ============================================================================
// Primitives
// ============================================================================

namespace {

const EVP_CIPHER* ecb_cipher(size_t key_bytes) {
  return key_bytes == 32 ? EVP_aes_256_ecb() : EVP_aes_128_ecb();
}

LineBytes xts(const KeySet& keys, uint64_t line, const uint8_t* input, bool encrypt) {
  LineBytes output{};
  uint8_t key[64];
  const size_t half = keys.k256 ? 32 : 16;
  std::memcpy(key, keys.k1.data(), half);
  std::memcpy(key + half, keys.k2.data(), half);
  uint8_t iv[16] = {};
  for (int i = 0; i < 8; ++i) iv[i] = static_cast<uint8_t>(line >> (8 * i));

  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  const EVP_CIPHER* cipher = keys.k256 ? EVP_aes_256_xts() : EVP_aes_128_xts();
  int produced = 0;
  bool ok = EVP_CipherInit_ex(context, cipher, nullptr, key, iv, encrypt ? 1 : 0) == 1;
  ok = ok && EVP_CipherUpdate(context, output.data(), &produced, input, 64) == 1;
  int tail = 0;
  ok = ok && EVP_CipherFinal_ex(context, output.data() + produced, &tail) == 1;
  EVP_CIPHER_CTX_free(context);
  if (!ok) std::fprintf(stderr, "OpenSSL XTS failed on line %llu\n", static_cast<unsigned long long>(line));
  return output;
}

}  // namespace

Bytes aes_block(const Bytes& key, const uint8_t* block) {
  Bytes output(32);
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  int produced = 0;
  bool ok = EVP_EncryptInit_ex(context, ecb_cipher(key.size()), nullptr, key.data(), nullptr) == 1;
  ok = ok && EVP_CIPHER_CTX_set_padding(context, 0) == 1;
  ok = ok && EVP_EncryptUpdate(context, output.data(), &produced, block, 16) == 1;
  EVP_CIPHER_CTX_free(context);
  if (!ok) std::fprintf(stderr, "OpenSSL AES-ECB failed\n");
  output.resize(16);
  return output;
}

// KM from K3 and the nonce: one block for a 128-bit key, two for a 256-bit key
Bytes derive_km(const KeySet& keys) {
  uint8_t block[16];
  std::memcpy(block, keys.nonce.data(), 16);
  Bytes km = aes_block(keys.k3, block);
  if (keys.k256) {
    block[15] ^= 0x01;
    const Bytes high = aes_block(keys.k3, block);
    km.insert(km.end(), high.begin(), high.end());
  }
  return km;
}

LineBytes xts_encrypt(const KeySet& keys, uint64_t line, const uint8_t* plaintext) {
  return xts(keys, line, plaintext, true);
}

LineBytes xts_decrypt(const KeySet& keys, uint64_t line, const uint8_t* ciphertext) {
  return xts(keys, line, ciphertext, false);
}

Iv mac_iv(uint64_t counter, int kind, uint64_t index) {
  Iv iv{};
  for (int i = 0; i < 7; ++i) iv[i] = static_cast<uint8_t>(counter >> (8 * i));
  iv[7] = static_cast<uint8_t>(kind);
  for (int i = 0; i < 4; ++i) iv[8 + i] = static_cast<uint8_t>(index >> (8 * i));
  return iv;
}

// GMAC: the bytes as additional data, no plaintext
Tag gmac(const Bytes& km, const Iv& iv, const uint8_t* aad, size_t length) {
  Tag tag{};
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  const EVP_CIPHER* cipher = km.size() == 32 ? EVP_aes_256_gcm() : EVP_aes_128_gcm();
  int produced = 0;
  uint8_t unused[16];
  bool ok = EVP_EncryptInit_ex(context, cipher, nullptr, nullptr, nullptr) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1;
  ok = ok && EVP_EncryptInit_ex(context, nullptr, nullptr, km.data(), iv.data()) == 1;
  ok = ok && EVP_EncryptUpdate(context, nullptr, &produced, aad, static_cast<int>(length)) == 1;
  ok = ok && EVP_EncryptFinal_ex(context, unused, &produced) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_GET_TAG, 16, tag.data()) == 1;
  EVP_CIPHER_CTX_free(context);
  if (!ok) std::fprintf(stderr, "OpenSSL GCM failed\n");
  return tag;
}

uint64_t node_counter(const uint8_t* node, int slot) {
  uint64_t counter = 0;
  for (int i = 0; i < 7; ++i) counter |= static_cast<uint64_t>(node[7 * slot + i]) << (8 * i);
  return counter;
}

void set_node_counter(uint8_t* node, int slot, uint64_t counter) {
  for (int i = 0; i < 7; ++i) node[7 * slot + i] = static_cast<uint8_t>(counter >> (8 * i));
}

std::string hex(const uint8_t* bytes, size_t length) {
  std::string text;
  char digits[4];
  for (size_t i = 0; i < length; ++i) {
    std::snprintf(digits, sizeof(digits), "%02x", bytes[i]);
    text += digits;
  }
  return text;
}

LineBytes data_mac_entry(const KeySet& keys, const Bytes& km, uint64_t line, uint64_t counter,
                         const uint8_t* plaintext, std::array<uint8_t, kDataMacBytes>& mac) {
  const LineBytes ciphertext = xts_encrypt(keys, line, plaintext);
  const Tag tag = gmac(km, mac_iv(counter, 0, line), ciphertext.data(), 64);
  std::memcpy(mac.data(), tag.data(), kDataMacBytes);
  return ciphertext;
}

void sign_node(const Bytes& km, int level, uint64_t node, uint64_t parent_counter, uint8_t* bytes) {
  const Tag tag = gmac(km, mac_iv(parent_counter, level + 1, node), bytes, 56);
  std::memcpy(bytes + 56, tag.data(), kNodeMacBytes);
  bytes[63] = 0;
}

// ============================================================================
// Write-by-write check
// ============================================================================

void ImageCheck::fail(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  report_(text);
}

void ImageCheck::begin_init(const KeySet& keys, const Layout& layout) {
  active_ = true;
  in_init_ = true;
  keys_ = keys;
  km_ = derive_km(keys);
  layout_ = layout;
  line_count_.clear();
  node_count_.clear();
  init_written_.clear();
  node_last_.clear();
  pending_.clear();
  writebacks_ = 0;
  data_writes_ = 0;
  init_writes_ = 0;
  abandoned_ = 0;
}

bool ImageCheck::end_init() {
  in_init_ = false;
  if (!active_) return false;
  uint64_t missing = 0;
  uint64_t total = 0;
  for (int m = 0; m < layout_.levels(); ++m) {
    for (uint64_t j = 0; j < layout_.nodes(m); ++j) {
      ++total;
      if (init_written_.count(key(m, j)) == 0) {
        if (missing < 4) fail("INIT did not write node %llu of level %d", static_cast<unsigned long long>(j), m);
        ++missing;
      }
    }
  }
  if (missing != 0) fail("INIT left %llu of %llu nodes unwritten", static_cast<unsigned long long>(missing),
                         static_cast<unsigned long long>(total));
  init_written_.clear();
  return missing == 0;
}

uint64_t ImageCheck::line_count(uint64_t line) const {
  const auto found = line_count_.find(line);
  return found == line_count_.end() ? 0 : found->second;
}

uint64_t ImageCheck::node_count(int level, uint64_t node) const {
  const auto found = node_count_.find(key(level, node));
  return found == node_count_.end() ? 0 : found->second;
}

void ImageCheck::on_read(uint64_t address, int beats, uint64_t cycle) {
  if (!active_) return;
  int level = 0;
  uint64_t index = 0;
  if (layout_.locate(address, level, index) != Layout::kData) return;
  if (line_count(index) == 0 && !in_init_) {
    fail("cycle %llu: memory read of data line %llu (%d beats), which has not been written since INIT",
         static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(index), beats);
  }
  if (in_init_) fail("cycle %llu: memory read of data line %llu during INIT", static_cast<unsigned long long>(cycle),
                     static_cast<unsigned long long>(index));
}

void ImageCheck::on_write(uint64_t address, const std::vector<std::array<uint8_t, 16>>& data,
                          const std::vector<uint16_t>& strobes, bool error, uint64_t cycle) {
  (void)error;
  if (!active_) return;
  int level = 0;
  uint64_t index = 0;
  const Layout::Area area = layout_.locate(address, level, index);
  const unsigned long long at = static_cast<unsigned long long>(cycle);

  if (area == Layout::kNone) {
    fail("cycle %llu: memory write to 0x%010llx, outside the data and metadata areas", at,
         static_cast<unsigned long long>(address));
    return;
  }
  // Beats without strobes: a write cut short by a lock or a zeroize, after
  // which the image is not defined. An image check fails on it.
  bool any_empty = false;
  for (uint16_t strobe : strobes) any_empty = any_empty || strobe == 0;
  if (any_empty) {
    ++abandoned_;
    return;
  }

  if (in_init_ && area != Layout::kNode) {
    fail("cycle %llu: %s write to 0x%010llx during INIT", at, area == Layout::kData ? "data" : "MAC",
         static_cast<unsigned long long>(address));
    return;
  }

  if (area == Layout::kMac) {
    // One beat at the 16-byte block of the MAC, whose strobes name the line:
    // bytes 0 to 7 for the even line of the block, 8 to 15 for the odd one
    const uint64_t beat_base = address & ~uint64_t{15};
    const uint16_t strobe = strobes.empty() ? 0 : strobes[0];
    if (data.size() != 1 || (strobe != 0x00ff && strobe != 0xff00)) {
      fail("cycle %llu: MAC write at 0x%010llx is %zu beats with strobes 0x%04x", at,
           static_cast<unsigned long long>(address), data.size(), strobe);
      return;
    }
    const int offset = strobe == 0xff00 ? 8 : 0;
    const uint64_t line = (beat_base + static_cast<uint64_t>(offset) - layout_.meta_base) / 8;
    Pending& pending = pending_[line];
    if (pending.have_mac) {
      fail("cycle %llu: second MAC write of line %llu before its data write", at,
           static_cast<unsigned long long>(line));
    }
    pending.have_mac = true;
    std::memcpy(pending.mac.data(), data[0].data() + offset, kDataMacBytes);
    pending.cycle = cycle;
    if (pending.have_data) check_pair(line, pending);
    return;
  }

  // Data lines and nodes are four full beats from the item's first byte
  bool whole = data.size() == 4 && (address & 63) == 0;
  for (uint16_t strobe : strobes) whole = whole && strobe == 0xffff;
  if (!whole) {
    fail("cycle %llu: %s write at 0x%010llx is not four full beats from the start of the item", at,
         area == Layout::kData ? "data" : "node", static_cast<unsigned long long>(address));
    return;
  }
  uint8_t bytes[64];
  for (int beat = 0; beat < 4; ++beat) std::memcpy(bytes + 16 * beat, data[beat].data(), 16);

  if (area == Layout::kData) {
    Pending& pending = pending_[index];
    if (pending.have_data) {
      fail("cycle %llu: second data write of line %llu before its MAC write", at,
           static_cast<unsigned long long>(index));
    }
    pending.have_data = true;
    std::memcpy(pending.data.data(), bytes, 64);
    pending.cycle = cycle;
    if (pending.have_mac) check_pair(index, pending);
    return;
  }
  check_node(level, index, bytes, cycle);
}

void ImageCheck::check_pair(uint64_t line, Pending& pending) {
  const uint64_t previous = line_count(line);
  const unsigned long long shown = static_cast<unsigned long long>(line);
  if (previous >= kCounterLimit) {
    fail("line %llu written with its counter at the limit", shown);
  }
  const uint64_t counter = previous + 1;
  const Tag tag = gmac(km_, mac_iv(counter, 0, line), pending.data.data(), 64);
  if (std::memcmp(tag.data(), pending.mac.data(), kDataMacBytes) != 0) {
    // Name the counter the MAC was formed with, if it is a near one
    std::string near;
    for (uint64_t guess = previous > 4 ? previous - 4 : 0; guess <= previous + 4; ++guess) {
      if (guess == counter) continue;
      const Tag other = gmac(km_, mac_iv(guess, 0, line), pending.data.data(), 64);
      if (std::memcmp(other.data(), pending.mac.data(), kDataMacBytes) == 0) {
        near = ", it is the MAC under counter " + std::to_string(guess);
      }
    }
    fail("cycle %llu: data write %llu of line %llu carries MAC %s, OpenSSL gives %s under IV {%llu, 0, %llu}%s",
         static_cast<unsigned long long>(pending.cycle), static_cast<unsigned long long>(counter), shown,
         hex(pending.mac.data(), kDataMacBytes).c_str(), hex(tag.data(), kDataMacBytes).c_str(),
         static_cast<unsigned long long>(counter), shown, near.c_str());
  }
  line_count_[line] = counter;
  ++data_writes_;
  pending_.erase(line);
}

void ImageCheck::check_node(int level, uint64_t node, const uint8_t* bytes, uint64_t cycle) {
  const uint64_t node_key = key(level, node);
  const unsigned long long at = static_cast<unsigned long long>(cycle);
  const unsigned long long shown = static_cast<unsigned long long>(node);
  uint64_t parent = 0;
  if (in_init_) {
    if (init_written_.count(node_key) != 0) fail("cycle %llu: INIT wrote node %llu of level %d twice", at, shown, level);
    init_written_[node_key] = true;
    ++init_writes_;
    for (int slot = 0; slot < kArity; ++slot) {
      if (node_counter(bytes, slot) != 0) {
        fail("cycle %llu: INIT wrote node %llu of level %d with counter %d = %llu", at, shown, level, slot,
             static_cast<unsigned long long>(node_counter(bytes, slot)));
        break;
      }
    }
  } else {
    const uint64_t previous = node_count(level, node);
    if (previous >= kCounterLimit) fail("cycle %llu: node %llu of level %d written back past its parent counter limit",
                                        at, shown, level);
    parent = previous + 1;
    node_count_[node_key] = parent;
    ++writebacks_;
  }

  const Tag tag = gmac(km_, mac_iv(parent, level + 1, node), bytes, 56);
  if (std::memcmp(tag.data(), bytes + 56, kNodeMacBytes) != 0) {
    fail("cycle %llu: node %llu of level %d written with MAC %s, OpenSSL gives %s under parent counter %llu", at,
         shown, level, hex(bytes + 56, kNodeMacBytes).c_str(), hex(tag.data(), kNodeMacBytes).c_str(),
         static_cast<unsigned long long>(parent));
  }
  if (bytes[63] != 0) fail("cycle %llu: node %llu of level %d written with byte 63 = 0x%02x", at, shown, level, bytes[63]);

  // Counters never step back, and each covers the child writes seen so far
  auto& last = node_last_[node_key];
  for (int slot = 0; slot < kArity; ++slot) {
    const uint64_t counter = node_counter(bytes, slot);
    const uint64_t child = kArity * node + slot;
    const uint64_t seen = level == 0 ? line_count(child) : node_count(level - 1, child);
    if (counter < last[slot]) {
      fail("cycle %llu: node %llu of level %d counter %d went back from %llu to %llu", at, shown, level, slot,
           static_cast<unsigned long long>(last[slot]), static_cast<unsigned long long>(counter));
    }
    if (counter < seen && !in_init_) {
      fail("cycle %llu: node %llu of level %d counter %d is %llu, below the %llu writes of its child already seen",
           at, shown, level, slot, static_cast<unsigned long long>(counter), static_cast<unsigned long long>(seen));
    }
    last[slot] = counter;
  }
}

bool ImageCheck::check_image(const Reader& read, const Plaintext& plaintext, std::string& summary) {
  if (!active_) {
    summary = "no keys";
    return false;
  }
  int failures = 0;
  const auto report = [&](const char* format, auto... values) {
    ++failures;
    if (failures <= 20) fail(format, values...);
  };
  if (!pending_.empty()) {
    report("image check: %zu data lines with a data or MAC write and not both", pending_.size());
  }
  if (abandoned_ != 0) {
    report("image check: %llu writes were cut short with beats without strobes",
           static_cast<unsigned long long>(abandoned_));
  }

  // Data lines
  uint64_t lines_checked = 0;
  for (const auto& entry : line_count_) {
    const uint64_t line = entry.first;
    const uint64_t counter = entry.second;
    if (counter == 0) continue;
    const unsigned long long shown = static_cast<unsigned long long>(line);
    uint8_t ciphertext[64];
    uint8_t mac[kDataMacBytes];
    read(layout_.data_address(line), ciphertext, 64);
    read(layout_.mac_address(line), mac, kDataMacBytes);
    const Tag tag = gmac(km_, mac_iv(counter, 0, line), ciphertext, 64);
    if (std::memcmp(tag.data(), mac, kDataMacBytes) != 0) {
      report("image check: line %llu MAC %s, OpenSSL gives %s under counter %llu", shown,
             hex(mac, kDataMacBytes).c_str(), hex(tag.data(), kDataMacBytes).c_str(),
             static_cast<unsigned long long>(counter));
    }
    uint8_t expect[64];
    if (plaintext(line, expect)) {
      const LineBytes clear = xts_decrypt(keys_, line, ciphertext);
      if (std::memcmp(clear.data(), expect, 64) != 0) {
        report("image check: line %llu decrypts (OpenSSL XTS) to %s, expected %s", shown, hex(clear.data(), 64).c_str(),
               hex(expect, 64).c_str());
      }
    }
    ++lines_checked;
  }

  // Nodes, every level
  uint64_t nodes_checked = 0;
  for (int m = 0; m < layout_.levels(); ++m) {
    for (uint64_t j = 0; j < layout_.nodes(m); ++j) {
      uint8_t bytes[64];
      read(layout_.node_address(m, j), bytes, 64);
      const unsigned long long shown = static_cast<unsigned long long>(j);
      const uint64_t parent = node_count(m, j);
      const Tag tag = gmac(km_, mac_iv(parent, m + 1, j), bytes, 56);
      if (std::memcmp(tag.data(), bytes + 56, kNodeMacBytes) != 0) {
        report("image check: node %llu of level %d MAC %s, OpenSSL gives %s under parent counter %llu", shown, m,
               hex(bytes + 56, kNodeMacBytes).c_str(), hex(tag.data(), kNodeMacBytes).c_str(),
               static_cast<unsigned long long>(parent));
      }
      if (bytes[63] != 0) report("image check: node %llu of level %d byte 63 is 0x%02x", shown, m, bytes[63]);
      for (int slot = 0; slot < kArity; ++slot) {
        const uint64_t child = kArity * j + slot;
        const uint64_t expect = m == 0 ? line_count(child) : node_count(m - 1, child);
        const uint64_t counter = node_counter(bytes, slot);
        if (counter != expect) {
          report("image check: node %llu of level %d counter %d is %llu, the child was written %llu times", shown, m,
                 slot, static_cast<unsigned long long>(counter), static_cast<unsigned long long>(expect));
        }
      }
      ++nodes_checked;
    }
  }

  char text[160];
  std::snprintf(text, sizeof(text), "%llu data lines and %llu nodes checked with OpenSSL, %d mismatches",
                static_cast<unsigned long long>(lines_checked), static_cast<unsigned long long>(nodes_checked),
                failures);
  summary = text;
  return failures == 0;
}

}  // namespace tb
