// ============================================================================
// ade_mec_model.cpp : memory-encryption controller reference model
// ============================================================================

#include "ade_mec_model.h"

#include <algorithm>
#include <cstring>

namespace mec {

namespace {

// ============================================================================
// AES tables
// ============================================================================

uint8_t g_sbox[256];
uint8_t g_inv_sbox[256];
bool g_tables_ready = false;

uint8_t xtime(uint8_t value) {
  return static_cast<uint8_t>((value << 1) ^ ((value & 0x80) ? 0x1b : 0x00));
}

uint8_t gf_mul8(uint8_t a, uint8_t b) {
  uint8_t product = 0;
  while (b) {
    if (b & 1) product ^= a;
    a = xtime(a);
    b >>= 1;
  }
  return product;
}

// The S-box is built from the field inverse and the affine map
void build_tables() {
  if (g_tables_ready) return;
  for (int value = 0; value < 256; ++value) {
    uint8_t inverse = 0;
    if (value != 0) {
      for (int candidate = 1; candidate < 256; ++candidate) {
        if (gf_mul8(static_cast<uint8_t>(value), static_cast<uint8_t>(candidate)) == 1) {
          inverse = static_cast<uint8_t>(candidate);
          break;
        }
      }
    }
    uint8_t result = 0x63;
    for (int bit = 0; bit < 8; ++bit) {
      const int sum = ((inverse >> bit) ^ (inverse >> ((bit + 4) & 7)) ^
                       (inverse >> ((bit + 5) & 7)) ^ (inverse >> ((bit + 6) & 7)) ^
                       (inverse >> ((bit + 7) & 7))) & 1;
      result = static_cast<uint8_t>(result ^ (sum << bit));
    }
    g_sbox[value] = result;
    g_inv_sbox[result] = static_cast<uint8_t>(value);
  }
  g_tables_ready = true;
}

void put_le(uint8_t* out, uint64_t value, int bytes) {
  for (int i = 0; i < bytes; ++i) out[i] = static_cast<uint8_t>(value >> (8 * i));
}

uint64_t get_le(const uint8_t* in, int bytes) {
  uint64_t value = 0;
  for (int i = 0; i < bytes; ++i) value |= static_cast<uint64_t>(in[i]) << (8 * i);
  return value;
}

// Tweak times alpha, little-endian
void times_alpha(uint8_t tweak[16]) {
  const bool carry = tweak[15] & 0x80;
  for (int i = 15; i > 0; --i) {
    tweak[i] = static_cast<uint8_t>((tweak[i] << 1) | (tweak[i - 1] >> 7));
  }
  tweak[0] = static_cast<uint8_t>(tweak[0] << 1);
  if (carry) tweak[0] ^= 0x87;
}

uint32_t saturating_add(uint32_t value) { return value == 0xFFFFFFFFu ? value : value + 1; }

constexpr uint64_t kAllBytes = ~uint64_t{0};
constexpr uint64_t kLowBits = 0xFFFFFFFFu;
constexpr uint64_t kHighBits = ~kLowBits;

// Base registers: LO holds address bits 31:12, HI bits 39:32
void set_base(uint64_t& base, bool high, uint32_t value) {
  if (high) {
    base = (base & kLowBits) | uint64_t{value & 0xFFu} << 32;
  } else {
    base = (base & kHighBits) | (value & 0xFFFFF000u);
  }
}

// Ends the window flag of one burst on every return
struct WindowGuard {
  bool& flag;
  ~WindowGuard() { flag = false; }
};

// A burst error names the line of the burst address
uint32_t burst_index(int code, const Request& request) {
  return code == ERR_BURST ? static_cast<uint32_t>(request.addr >> 6) : 0u;
}

uint64_t byte_mask(int first, int count) {
  uint64_t mask = 0;
  for (int i = first; i < first + count; ++i) mask |= uint64_t{1} << i;
  return mask;
}

}  // namespace

const char* error_name(int code) {
  static const char* const kNames[] = {"NONE",     "DATA_MAC",  "NODE_MAC", "COUNTER", "PARENT",
                                       "MEM_READ", "MEM_WRITE", "BURST",    "STATE",   "KEY"};
  return code >= 0 && code <= 9 ? kNames[code] : "?";
}

uint32_t Build::build_word() const {
  return static_cast<uint32_t>(max_lines_log) | static_cast<uint32_t>(req_depth) << 8 |
         static_cast<uint32_t>(meta_entries) << 16 | static_cast<uint32_t>(walks) << 24;
}

// ============================================================================
// AES
// ============================================================================

// Key schedule on big-endian words of the key bytes
void Aes::set_key(const uint8_t* key, bool aes256) {
  build_tables();
  const int nk = aes256 ? 8 : 4;
  rounds_ = nk + 6;
  const int words = 4 * (rounds_ + 1);
  auto sub_word = [](uint32_t word) {
    uint32_t result = 0;
    for (int shift = 0; shift < 32; shift += 8) {
      result |= static_cast<uint32_t>(g_sbox[(word >> shift) & 0xFF]) << shift;
    }
    return result;
  };

  uint32_t schedule[60] = {};
  for (int i = 0; i < nk; ++i) {
    for (int byte = 0; byte < 4; ++byte) schedule[i] = (schedule[i] << 8) | key[4 * i + byte];
  }
  uint8_t round_constant = 1;
  for (int i = nk; i < words; ++i) {
    uint32_t word = schedule[i - 1];
    if (i % nk == 0) {
      word = sub_word((word << 8) | (word >> 24)) ^ (static_cast<uint32_t>(round_constant) << 24);
      round_constant = xtime(round_constant);
    } else if (nk == 8 && i % nk == 4) {
      word = sub_word(word);
    }
    schedule[i] = schedule[i - nk] ^ word;
  }
  std::memset(round_keys_, 0, sizeof(round_keys_));
  for (int i = 0; i < words; ++i) {
    for (int byte = 0; byte < 4; ++byte) {
      round_keys_[4 * i + byte] = static_cast<uint8_t>(schedule[i] >> (24 - 8 * byte));
    }
  }
}

void Aes::encrypt(const uint8_t in[16], uint8_t out[16]) const {
  uint8_t state[16];
  for (int i = 0; i < 16; ++i) state[i] = static_cast<uint8_t>(in[i] ^ round_keys_[i]);

  for (int round = 1; round <= rounds_; ++round) {
    uint8_t shifted[16];
    for (int column = 0; column < 4; ++column) {
      for (int row = 0; row < 4; ++row) {
        shifted[row + 4 * column] = g_sbox[state[row + 4 * ((column + row) & 3)]];
      }
    }
    if (round != rounds_) {
      for (int column = 0; column < 4; ++column) {
        uint8_t* c = &shifted[4 * column];
        const uint8_t a0 = c[0], a1 = c[1], a2 = c[2], a3 = c[3];
        const uint8_t all = static_cast<uint8_t>(a0 ^ a1 ^ a2 ^ a3);
        c[0] = static_cast<uint8_t>(a0 ^ all ^ xtime(static_cast<uint8_t>(a0 ^ a1)));
        c[1] = static_cast<uint8_t>(a1 ^ all ^ xtime(static_cast<uint8_t>(a1 ^ a2)));
        c[2] = static_cast<uint8_t>(a2 ^ all ^ xtime(static_cast<uint8_t>(a2 ^ a3)));
        c[3] = static_cast<uint8_t>(a3 ^ all ^ xtime(static_cast<uint8_t>(a3 ^ a0)));
      }
    }
    for (int i = 0; i < 16; ++i) {
      state[i] = static_cast<uint8_t>(shifted[i] ^ round_keys_[16 * round + i]);
    }
  }
  std::memcpy(out, state, 16);
}

void Aes::decrypt(const uint8_t in[16], uint8_t out[16]) const {
  uint8_t state[16];
  for (int i = 0; i < 16; ++i) {
    state[i] = static_cast<uint8_t>(in[i] ^ round_keys_[16 * rounds_ + i]);
  }

  for (int round = rounds_ - 1; round >= 0; --round) {
    uint8_t shifted[16];
    for (int column = 0; column < 4; ++column) {
      for (int row = 0; row < 4; ++row) {
        shifted[row + 4 * ((column + row) & 3)] = g_inv_sbox[state[row + 4 * column]];
      }
    }
    for (int i = 0; i < 16; ++i) {
      shifted[i] = static_cast<uint8_t>(shifted[i] ^ round_keys_[16 * round + i]);
    }
    if (round != 0) {
      for (int column = 0; column < 4; ++column) {
        uint8_t* c = &shifted[4 * column];
        const uint8_t a0 = c[0], a1 = c[1], a2 = c[2], a3 = c[3];
        const uint8_t column_in[4] = {a0, a1, a2, a3};
        static const uint8_t kInverse[4] = {14, 11, 13, 9};
        for (int row = 0; row < 4; ++row) {
          uint8_t sum = 0;
          for (int k = 0; k < 4; ++k) sum ^= gf_mul8(column_in[k], kInverse[(k - row + 4) & 3]);
          c[row] = sum;
        }
      }
    }
    std::memcpy(state, shifted, 16);
  }
  std::memcpy(out, state, 16);
}

// ============================================================================
// GHASH, IVs and MACs
// ============================================================================

// GCM bit order: bit 0 is the most significant bit of byte 0. The operands
// are held as two big-endian 64-bit halves.
void gf128_mul(uint8_t x[16], const uint8_t y[16]) {
  auto load = [](const uint8_t* bytes) {
    uint64_t word = 0;
    for (int i = 0; i < 8; ++i) word = (word << 8) | bytes[i];
    return word;
  };
  const uint64_t x_high = load(x);
  const uint64_t x_low = load(x + 8);
  uint64_t v_high = load(y);
  uint64_t v_low = load(y + 8);
  uint64_t z_high = 0;
  uint64_t z_low = 0;
  for (int bit = 0; bit < 128; ++bit) {
    const uint64_t word = bit < 64 ? x_high : x_low;
    if ((word >> (63 - (bit & 63))) & 1) {
      z_high ^= v_high;
      z_low ^= v_low;
    }
    const bool reduce = v_low & 1;
    v_low = (v_low >> 1) | (v_high << 63);
    v_high >>= 1;
    if (reduce) v_high ^= uint64_t{0xE1} << 56;
  }
  for (int i = 0; i < 8; ++i) {
    x[i] = static_cast<uint8_t>(z_high >> (56 - 8 * i));
    x[8 + i] = static_cast<uint8_t>(z_low >> (56 - 8 * i));
  }
}

void make_iv(uint64_t counter, int kind, uint64_t index, uint8_t iv[12]) {
  put_le(iv, counter, 7);
  iv[7] = static_cast<uint8_t>(kind);
  put_le(iv + 8, index, 4);
}

void Crypto::setup(const KeySet& keys) {
  aes256_ = keys.aes256;
  k1_.set_key(keys.k1.data(), aes256_);
  k2_.set_key(keys.k2.data(), aes256_);

  Aes k3;
  k3.set_key(keys.k3.data(), aes256_);
  km_.fill(0);
  k3.encrypt(keys.nonce.data(), km_.data());
  if (aes256_) {
    uint8_t second[16];
    std::memcpy(second, keys.nonce.data(), 16);
    second[15] ^= 0x01;
    k3.encrypt(second, km_.data() + 16);
  }
  km_aes_.set_key(km_.data(), aes256_);

  const uint8_t zero[16] = {};
  km_aes_.encrypt(zero, h_.data());
}

void Crypto::xts(uint64_t line, const uint8_t* in, uint8_t* out, bool encrypt) const {
  uint8_t tweak[16] = {};
  put_le(tweak, line, 8);
  k2_.encrypt(tweak, tweak);
  for (int block = 0; block < 4; ++block) {
    uint8_t buffer[16];
    for (int i = 0; i < 16; ++i) buffer[i] = static_cast<uint8_t>(in[16 * block + i] ^ tweak[i]);
    if (encrypt) {
      k1_.encrypt(buffer, buffer);
    } else {
      k1_.decrypt(buffer, buffer);
    }
    for (int i = 0; i < 16; ++i) out[16 * block + i] = static_cast<uint8_t>(buffer[i] ^ tweak[i]);
    times_alpha(tweak);
  }
}

void Crypto::xts_encrypt(uint64_t line, const uint8_t plain[64], uint8_t cipher[64]) const {
  xts(line, plain, cipher, true);
}

void Crypto::xts_decrypt(uint64_t line, const uint8_t cipher[64], uint8_t plain[64]) const {
  xts(line, cipher, plain, false);
}

void Crypto::tag(const uint8_t iv[12], const uint8_t* aad, size_t length, uint8_t out[16]) const {
  uint8_t hash[16] = {};
  for (size_t offset = 0; offset < length; offset += 16) {
    const size_t take = std::min<size_t>(16, length - offset);
    for (size_t i = 0; i < take; ++i) hash[i] ^= aad[offset + i];
    gf128_mul(hash, h_.data());
  }
  uint8_t lengths[16] = {};
  const uint64_t bits = static_cast<uint64_t>(length) * 8;
  for (int i = 0; i < 8; ++i) lengths[7 - i] = static_cast<uint8_t>(bits >> (8 * i));
  for (int i = 0; i < 16; ++i) hash[i] ^= lengths[i];
  gf128_mul(hash, h_.data());

  uint8_t j0[16] = {};
  std::memcpy(j0, iv, 12);
  j0[15] = 0x01;
  uint8_t pad[16];
  km_aes_.encrypt(j0, pad);
  for (int i = 0; i < 16; ++i) out[i] = static_cast<uint8_t>(hash[i] ^ pad[i]);
}

void Crypto::data_mac(uint64_t line, uint64_t counter, const uint8_t cipher[64],
                      uint8_t mac[8]) const {
  uint8_t iv[12];
  make_iv(counter, 0, line, iv);
  uint8_t full[16];
  tag(iv, cipher, 64, full);
  std::memcpy(mac, full, 8);
}

void Crypto::node_mac(int level, uint64_t index, uint64_t parent_counter, const uint8_t node[56],
                      uint8_t mac[7]) const {
  uint8_t iv[12];
  make_iv(parent_counter, level + 1, index, iv);
  uint8_t full[16];
  tag(iv, node, 56, full);
  std::memcpy(mac, full, 7);
}

// ============================================================================
// Bursts
// ============================================================================

std::vector<BeatLanes> beat_lanes(const Request& request) {
  std::vector<BeatLanes> beats;
  const int size = std::min<int>(request.size, 4);
  const uint64_t step = uint64_t{1} << size;
  const uint64_t count = static_cast<uint64_t>(request.len) + 1;
  for (uint64_t n = 0; n < count; ++n) {
    uint64_t addr = request.addr;
    if (request.burst == BURST_WRAP) {
      const uint64_t total = count * step;
      const uint64_t base = request.addr & ~(total - 1);
      addr = base + ((request.addr - base + n * step) % total);
    } else if (request.burst == BURST_INCR && n > 0) {
      addr = (request.addr & ~(step - 1)) + n * step;
    }
    const uint64_t aligned = addr & ~(step - 1);
    const int first = static_cast<int>(addr & 15);
    const int last = static_cast<int>((aligned + step - 1) & 15);
    uint16_t lanes = 0;
    for (int lane = first; lane <= last; ++lane) {
      lanes = static_cast<uint16_t>(lanes | (1u << lane));
    }
    beats.push_back({addr, lanes});
  }
  return beats;
}

bool burst_valid(const Request& request) {
  if (request.burst != BURST_INCR && request.burst != BURST_WRAP) return false;
  if (request.size > 4) return false;
  const uint64_t step = uint64_t{1} << request.size;
  const uint64_t count = static_cast<uint64_t>(request.len) + 1;
  if (request.burst == BURST_INCR) {
    const uint64_t line_end = (request.addr & ~uint64_t{63}) + 64;
    return (request.addr & ~(step - 1)) + count * step <= line_end;
  }
  const bool length_ok = count == 2 || count == 4 || count == 8 || count == 16;
  return (request.addr % step) == 0 && length_ok && count * step <= 64;
}

// ============================================================================
// Model: layout
// ============================================================================

Model::Model(const Build& build) : build_(build) {
  build_tables();
  reset();
}

int Model::levels() const { return (cfg_.lines_log - 3 + 2) / 3; }

uint64_t Model::nodes(int level) const {
  return uint64_t{1} << (cfg_.lines_log - 3 * (level + 1));
}

uint64_t Model::line_addr(uint64_t line) const { return cfg_.data_base + 64 * line; }

uint64_t Model::mac_addr(uint64_t line) const { return cfg_.meta_base + 8 * line; }

uint64_t Model::node_addr(int level, uint64_t index) const {
  uint64_t base = cfg_.meta_base + 8 * lines();
  for (int m = 0; m < level; ++m) base += 64 * nodes(m);
  return base + 64 * index;
}

uint64_t Model::meta_end() const { return node_addr(levels(), 0); }

bool Model::node_at(uint64_t addr, NodeId& node) const {
  if (!keys_live_) return false;
  const uint64_t first = node_addr(0, 0);
  if (addr < first || addr >= meta_end()) return false;
  uint64_t offset = (addr - first) / 64;
  for (int m = 0; m < levels(); ++m) {
    if (offset < nodes(m)) {
      node = {m, offset};
      return true;
    }
    offset -= nodes(m);
  }
  return false;
}

// ============================================================================
// Model: memory image
// ============================================================================

Line Model::seal_node(const NodeId& node, const uint64_t counters[8], uint64_t parent) const {
  Line bytes{};
  for (int k = 0; k < 8; ++k) put_le(&bytes[7 * k], counters[k], 7);
  crypto_.node_mac(node.level, node.index, parent, bytes.data(), &bytes[56]);
  bytes[63] = 0;
  return bytes;
}

void Model::seal_line(uint64_t line, uint64_t counter, const Line& plaintext, Line& cipher,
                      uint8_t mac[8]) const {
  crypto_.xts_encrypt(line, plaintext.data(), cipher.data());
  crypto_.data_mac(line, counter, cipher.data(), mac);
}

Line Model::init_node_image(const NodeId& node) const {
  const uint64_t zero[8] = {};
  return seal_node(node, zero, 0);
}

bool Model::expected(uint64_t addr, Chunk& out) const {
  addr &= ~uint64_t{63};
  NodeId node;
  const bool is_node = node_at(addr, node);
  auto found = image_.find(addr);
  if (found != image_.end()) {
    out = found->second;
  } else if (is_node && init_image_) {
    out.bytes = init_node_image(node);
    out.known = kAllBytes;
  } else {
    return false;
  }

  // Evictions write nodes back at times the model does not follow
  if (is_node && evict_regime_) {
    out.known &= node.level == 0 ? (byte_mask(0, 56) | byte_mask(63, 1)) : byte_mask(63, 1);
  }
  return out.known != 0;
}

std::map<uint64_t, Chunk> Model::image() const {
  std::map<uint64_t, Chunk> result;
  for (const auto& entry : image_) {
    Chunk chunk;
    if (expected(entry.first, chunk)) result[entry.first] = chunk;
  }
  if (init_image_ && keys_live_) {
    for (int m = 0; m < levels(); ++m) {
      for (uint64_t j = 0; j < nodes(m); ++j) {
        const uint64_t addr = node_addr(m, j);
        if (result.count(addr)) continue;
        Chunk chunk;
        if (expected(addr, chunk)) result[addr] = chunk;
      }
    }
  }
  return result;
}

std::map<uint64_t, Chunk> Model::flush_image() {
  reg_write(REG_CMD, CMD_FLUSH);
  return image();
}

Chunk& Model::chunk_for_write(uint64_t addr) {
  auto found = image_.find(addr);
  if (found != image_.end()) return found->second;
  Chunk& chunk = image_[addr];
  NodeId node;
  if (init_image_ && node_at(addr, node)) {
    chunk.bytes = init_node_image(node);
    chunk.known = kAllBytes;
  }
  return chunk;
}

void Model::image_write(uint64_t addr, const uint8_t* bytes, size_t length) {
  for (size_t i = 0; i < length; ++i) {
    const uint64_t byte_addr = addr + i;
    Chunk& chunk = chunk_for_write(byte_addr & ~uint64_t{63});
    const int offset = static_cast<int>(byte_addr & 63);
    chunk.bytes[offset] = bytes[i];
    chunk.known |= uint64_t{1} << offset;
  }
}

// Bytes the model never saw written read as zero
void Model::image_read(uint64_t addr, uint8_t* bytes, size_t length) const {
  size_t done = 0;
  while (done < length) {
    const uint64_t base = (addr + done) & ~uint64_t{63};
    const size_t offset = static_cast<size_t>((addr + done) & 63);
    const size_t take = std::min(length - done, 64 - offset);
    Chunk chunk = peek(base);
    for (size_t i = 0; i < take; ++i) {
      const size_t position = offset + i;
      bytes[done + i] = (chunk.known >> position) & 1 ? chunk.bytes[position] : 0;
    }
    done += take;
  }
}

void Model::poke(uint64_t addr, const uint8_t* bytes, size_t length) {
  image_write(addr, bytes, length);
}

void Model::poke(const Patch& patch) {
  for (const auto& entry : patch) {
    for (int i = 0; i < 64; ++i) {
      if ((entry.second.known >> i) & 1) image_write(entry.first + i, &entry.second.bytes[i], 1);
    }
  }
}

Chunk Model::peek(uint64_t addr) const {
  Chunk chunk;
  addr &= ~uint64_t{63};
  auto found = image_.find(addr);
  NodeId node;
  if (found != image_.end()) {
    chunk = found->second;
  } else if (init_image_ && node_at(addr, node)) {
    chunk.bytes = init_node_image(node);
    chunk.known = kAllBytes;
  }
  return chunk;
}

// ============================================================================
// Model: control
// ============================================================================

void Model::reset() {
  regs_ = Config();
  cfg_ = Config();
  wipe_keys();
  faults_.clear();
  lock_window_ = false;
  zeroize_window_ = false;
  settled_ = true;
  before_zeroize_.reset();
  clear_errors();
  cnt_reads_ = 0;
  cnt_writes_ = 0;
  irq_enable_ = 0;
  irq_status_ = 0;
}

// Keys, key marks and the tree, as reset and zeroize clear them
void Model::wipe_keys() {
  state_ = ST_OFF;
  for (auto& slot : keys_) slot = KeySlot();
  key256_in_use_ = false;
  keys_live_ = false;
  crypto_ = Crypto();
  clear_tree();
  init_image_ = false;
}

void Model::clear_tree() {
  nodes_.clear();
  roots_.assign(8, 0);
  roots_checked_.assign(8, 0);
  cached_.clear();
  fetched_.clear();
  soft_failed_.clear();
  evict_regime_ = false;
  writes_since_check_ = 0;
}

void Model::key(int sel, bool aes256, const uint8_t data[32]) {
  if (state_ != ST_OFF || zeroize_window_) {
    raise({ERR_KEY, 0, false, 0});
    return;
  }
  KeySlot& slot = keys_[sel & 3];
  slot.bytes.fill(0);
  const int length = (sel == KEY_NONCE || !aes256) ? 16 : 32;
  std::memcpy(slot.bytes.data(), data, length);
  slot.aes256 = sel == KEY_NONCE ? false : aes256;
  slot.loaded = true;
}

void Model::reg_write(uint32_t offset, uint32_t value) {
  offset &= 0xFFCu;
  const bool writable = state_ == ST_OFF;
  switch (offset) {
    case REG_DATA_BASE_LO:
    case REG_DATA_BASE_HI:
      if (writable) set_base(regs_.data_base, offset == REG_DATA_BASE_HI, value);
      break;
    case REG_META_BASE_LO:
    case REG_META_BASE_HI:
      if (writable) set_base(regs_.meta_base, offset == REG_META_BASE_HI, value);
      break;
    case REG_LINES_LOG:
      if (writable) regs_.lines_log = static_cast<int>(value & 0x1Fu);
      break;
    case REG_LOCK_ON_FAIL:
      if (writable) regs_.lock_on_fail = value & 1u;
      break;
    case REG_CMD:
      command(value);
      break;
    case REG_IRQ_ENABLE:
      irq_enable_ = value & 0x1Fu;
      break;
    case REG_IRQ_STATUS:
      irq_status_ &= ~(value & 0x1Fu);
      break;
    default:
      break;
  }
}

RegExpect Model::reg_read(uint32_t offset) const {
  auto exact = [](uint32_t value) { return RegExpect{value, value, value, true}; };
  auto unchecked = []() { return RegExpect{0, 0, 0xFFFFFFFFu, false}; };
  offset &= 0xFFCu;
  if (offset >= REG_ERR_COUNT && offset < REG_ERR_COUNT + 36) {
    const int code = static_cast<int>((offset - REG_ERR_COUNT) / 4) + 1;
    return RegExpect{err_count_[code], err_count_[code], err_count_max_[code], true};
  }
  switch (offset) {
    case REG_ID:
      return exact(0x4D450100u);
    case REG_BUILD:
      return exact(build_.build_word());
    case REG_ZEROIZE_BOUND:
      return exact(build_.zeroize_cycles());
    case REG_DATA_BASE_LO:
      return exact(static_cast<uint32_t>(regs_.data_base) & 0xFFFFF000u);
    case REG_DATA_BASE_HI:
      return exact(static_cast<uint32_t>(regs_.data_base >> 32) & 0xFFu);
    case REG_META_BASE_LO:
      return exact(static_cast<uint32_t>(regs_.meta_base) & 0xFFFFF000u);
    case REG_META_BASE_HI:
      return exact(static_cast<uint32_t>(regs_.meta_base >> 32) & 0xFFu);
    case REG_LINES_LOG:
      return exact(static_cast<uint32_t>(regs_.lines_log));
    case REG_LOCK_ON_FAIL:
      return exact(regs_.lock_on_fail ? 1u : 0u);
    case REG_STATE: {
      uint32_t value = static_cast<uint32_t>(state_);
      for (int sel = 0; sel < 4; ++sel) {
        if (keys_[sel].loaded) value |= 1u << (4 + sel);
      }
      if (key256_in_use_) value |= 1u << 8;
      return exact(value);
    }
    case REG_ERR_CODE:
      return log_exact_ ? exact(static_cast<uint32_t>(log_.code)) : unchecked();
    case REG_ERR_INDEX:
      return log_exact_ ? exact(log_.index) : unchecked();
    case REG_ERR_LEVEL:
      return log_exact_ ? exact(static_cast<uint32_t>(log_.level) | (log_.node ? 0x10u : 0u))
                        : unchecked();
    case REG_DECERR_COUNT:
      return RegExpect{decerr_count_, decerr_count_, decerr_count_max_, true};
    case REG_CNT_READS:
      return exact(cnt_reads_);
    case REG_CNT_WRITES:
      return exact(cnt_writes_);
    case REG_CNT_WALKS:
    case REG_CNT_WRITEBACKS:
    case REG_CNT_HITS:
      return unchecked();
    case REG_IRQ_ENABLE:
      return exact(irq_enable_);
    case REG_IRQ_STATUS:
      return exact(irq_status_);
    default:
      return exact(0);
  }
}

// ERR_CLEAR: the log and the error counters
void Model::clear_errors() {
  log_ = ErrorEvent();
  log_exact_ = true;
  std::fill(std::begin(err_count_), std::end(err_count_), 0u);
  std::fill(std::begin(err_count_max_), std::end(err_count_max_), 0u);
  decerr_count_ = 0;
  decerr_count_max_ = 0;
}

bool Model::irq() const { return (irq_status_ & irq_enable_) != 0; }

void Model::command(uint32_t value) {
  if (value & CMD_ERR_CLEAR) clear_errors();
  if (value & CMD_ZEROIZE) {
    if (!zeroize_window_) zeroize();
    return;
  }
  if (value & CMD_INIT) init();
  if ((value & CMD_FLUSH) && state_ == ST_READY) {
    state_ = ST_FLUSH;
    flush_tree();
    if (state_ == ST_FLUSH) {
      state_ = ST_READY;
      irq_status_ |= IRQ_FLUSH_DONE;
    }
  }
}

void Model::raise(const ErrorEvent& error) {
  const int code = error.code;
  if (in_window_) {
    count_uncertain(code);
  } else {
    err_count_[code] = saturating_add(err_count_[code]);
    err_count_max_[code] = saturating_add(err_count_max_[code]);
    if (log_.code == ERR_NONE && log_exact_) log_ = error;
  }
  irq_status_ |= IRQ_ERROR;
}

void Model::lock() {
  if (state_ == ST_LOCKED) return;
  state_ = ST_LOCKED;
  irq_status_ |= IRQ_LOCKED;
  lock_window_ = true;
  settled_ = false;
}

void Model::note_locked() { note_settled(); }

void Model::note_settled() {
  settled_ = true;
  lock_window_ = false;
  zeroize_window_ = false;
  before_zeroize_.reset();
}

bool Model::config_valid() const {
  const Config& c = regs_;
  if (c.lines_log < 9 || c.lines_log > build_.max_lines_log) return false;
  const uint64_t lines_count = uint64_t{1} << c.lines_log;
  const uint64_t data_end = c.data_base + 64 * lines_count;
  const int level_count = (c.lines_log - 3 + 2) / 3;
  uint64_t meta_bytes = 8 * lines_count;
  for (int m = 0; m < level_count; ++m) {
    meta_bytes += 64 * (uint64_t{1} << (c.lines_log - 3 * (m + 1)));
  }
  const uint64_t meta_end_addr = c.meta_base + meta_bytes;
  const uint64_t limit = uint64_t{1} << 40;
  if (data_end > limit || meta_end_addr > limit) return false;
  const bool overlap = c.data_base < meta_end_addr && c.meta_base < data_end;
  return !overlap;
}

void Model::init() {
  const KeySlot& k1 = keys_[KEY_K1];
  const KeySlot& k2 = keys_[KEY_K2];
  const KeySlot& k3 = keys_[KEY_K3];
  const KeySlot& nonce = keys_[KEY_NONCE];
  bool accept = state_ == ST_OFF && !zeroize_window_;
  accept = accept && k1.loaded && k2.loaded && k3.loaded && nonce.loaded;
  accept = accept && k1.aes256 == k2.aes256 && k2.aes256 == k3.aes256;
  const size_t key_bytes = k1.aes256 ? 32 : 16;
  accept = accept && std::memcmp(k1.bytes.data(), k2.bytes.data(), key_bytes) != 0;
  accept = accept && config_valid();
  if (!accept) {
    raise({ERR_KEY, 0, false, 0});
    return;
  }

  // Old node images in the new node area give way to the INIT image
  cfg_ = regs_;
  KeySet keys;
  keys.aes256 = k1.aes256;
  keys.k1 = k1.bytes;
  keys.k2 = k2.bytes;
  keys.k3 = k3.bytes;
  std::memcpy(keys.nonce.data(), nonce.bytes.data(), 16);
  crypto_.setup(keys);
  keys_live_ = true;
  key256_in_use_ = keys.aes256;
  for (auto& slot : keys_) slot.loaded = false;
  cnt_reads_ = 0;
  cnt_writes_ = 0;
  clear_tree();
  image_.erase(image_.lower_bound(node_addr(0, 0)), image_.lower_bound(meta_end()));
  init_image_ = true;
  state_ = ST_INIT;

  bool write_fault = false;
  for (const auto& fault : faults_) {
    write_fault = write_fault || (fault.kind == MEM_NODE && fault.write);
  }
  if (write_fault) {
    for (int m = 0; m < levels(); ++m) {
      for (uint64_t j = 0; j < nodes(m); ++j) {
        if (fault_hits(MEM_NODE, true, node_addr(m, j))) {
          raise({ERR_MEM_WRITE, static_cast<uint32_t>(j), true, m});
          lock();
          return;
        }
      }
    }
  }
  state_ = ST_READY;
  irq_status_ |= IRQ_INIT_DONE;
}

void Model::zeroize() {
  before_zeroize_ = std::make_shared<Model>(*this);
  before_zeroize_->before_zeroize_.reset();
  before_zeroize_->zeroize_window_ = false;
  before_zeroize_->settled_ = true;

  wipe_keys();
  lock_window_ = false;
  zeroize_window_ = true;
  settled_ = false;
  irq_status_ |= IRQ_ZEROIZE_DONE;
}

bool Model::fault_hits(int kind, bool write, uint64_t addr) {
  for (size_t i = 0; i < faults_.size(); ++i) {
    const MemFault& fault = faults_[i];
    if (fault.kind == kind && fault.write == write && fault.addr == addr) {
      if (!fault.persistent) faults_.erase(faults_.begin() + static_cast<long>(i));
      return true;
    }
  }
  return false;
}

void Model::arm_fault(const MemFault& fault) { faults_.push_back(fault); }

void Model::clear_faults() { faults_.clear(); }

// ============================================================================
// Model: tree
// ============================================================================

std::array<uint64_t, 8> Model::node_counters(const NodeId& node) const {
  auto found = nodes_.find(node);
  if (found != nodes_.end()) return found->second.counters;
  return std::array<uint64_t, 8>{};
}

uint64_t Model::parent_counter(const NodeId& node) const {
  if (node.level == levels() - 1) return roots_[node.index];
  const NodeId parent{node.level + 1, node.index >> 3};
  return node_counters(parent)[node.index & 7];
}

uint64_t Model::line_counter(uint64_t line) const {
  return node_counters({0, line >> 3})[line & 7];
}

// Fetch of one node whose parent is cached: memory fault, then MAC check
bool Model::fetch(const NodeId& node, bool soft_fail, ErrorEvent& error) {
  const uint64_t addr = node_addr(node.level, node.index);
  fetched_.insert(node);
  if (static_cast<int>(fetched_.size()) > build_.meta_entries) evict_regime_ = true;

  auto soft = soft_failed_.find(node);
  if (soft_fail && soft != soft_failed_.end()) {
    error = {soft->second, static_cast<uint32_t>(node.index), true, node.level};
    return false;
  }
  if (fault_hits(MEM_NODE, false, addr)) {
    error = {ERR_MEM_READ, static_cast<uint32_t>(node.index), true, node.level};
    bool persistent = false;
    for (const auto& fault : faults_) {
      persistent = persistent || (fault.kind == MEM_NODE && !fault.write && fault.addr == addr);
    }
    if (!persistent) soft_failed_[node] = ERR_MEM_READ;
    return false;
  }

  uint8_t bytes[64];
  image_read(addr, bytes, 64);
  uint8_t mac[7];
  crypto_.node_mac(node.level, node.index, parent_counter(node), bytes, mac);
  if (std::memcmp(mac, bytes + 56, 7) != 0) {
    error = {ERR_NODE_MAC, static_cast<uint32_t>(node.index), true, node.level};
    return false;
  }
  NodeState& state = nodes_[node];
  for (int k = 0; k < 8; ++k) state.counters[k] = get_le(bytes + 7 * k, 7);
  state.dirty = false;
  cached_.insert(node);
  soft_failed_.erase(node);
  return true;
}

// Walk for the level-0 node of a line, top down from the deepest cached node
bool Model::lookup(uint64_t line, bool soft_fail, ErrorEvent& error) {
  if (evict_regime_) return true;
  for (int m = levels() - 1; m >= 0; --m) {
    const NodeId node{m, line >> (3 * (m + 1))};
    if (cached_.count(node)) continue;
    if (!fetch(node, soft_fail, error)) return false;
    if (evict_regime_) return true;
  }
  return true;
}

void Model::write_node_image(const NodeId& node) {
  const auto counters = node_counters(node);
  const Line bytes = seal_node(node, counters.data(), parent_counter(node));
  Chunk& chunk = chunk_for_write(node_addr(node.level, node.index));
  chunk.bytes = bytes;
  chunk.known = kAllBytes;
}

// Write-backs of every dirty node, level 0 first
void Model::flush_tree() {
  for (int m = 0; m < levels(); ++m) {
    for (auto& entry : nodes_) {
      if (entry.first.level != m || !entry.second.dirty) continue;
      const NodeId node = entry.first;
      uint64_t* parent_slot;
      if (m == levels() - 1) {
        parent_slot = &roots_[node.index];
      } else {
        NodeState& parent = nodes_[{m + 1, node.index >> 3}];
        parent_slot = &parent.counters[node.index & 7];
        parent.dirty = true;
      }
      if (*parent_slot == kCounterMax) {
        raise({ERR_PARENT, static_cast<uint32_t>(node.index), true, m});
        lock();
        return;
      }
      ++*parent_slot;
      if (fault_hits(MEM_NODE, true, node_addr(m, node.index))) {
        raise({ERR_MEM_WRITE, static_cast<uint32_t>(node.index), true, m});
        lock();
        return;
      }
      write_node_image(node);
      entry.second.dirty = false;
    }
  }
}

// ============================================================================
// Model: host requests
// ============================================================================

int Model::check_request(const Request& request, bool as_ready) const {
  const bool serving = state_ == ST_READY || state_ == ST_FLUSH || as_ready;
  if (!serving) return ERR_STATE;
  if (request.addr >= 64 * lines()) return -1;
  if (!burst_valid(request)) return ERR_BURST;
  return ERR_NONE;
}

void Model::fail_request(int code, const Request& request, uint8_t& resp) {
  if (code == -1) {
    resp = RESP_DECERR;
    decerr_count_max_ = saturating_add(decerr_count_max_);
    if (!in_window_) decerr_count_ = saturating_add(decerr_count_);
    return;
  }
  resp = RESP_SLVERR;
  raise({code, burst_index(code, request), false, 0});
}

// Line fetch and check for a read or a partial write
bool Model::load_line(uint64_t line, uint64_t counter, Line& plain, ErrorEvent& error) {
  if (counter == 0) {
    plain.fill(0);
    return true;
  }
  const bool data_fault = fault_hits(MEM_DATA, false, line_addr(line));
  const bool mac_fault = fault_hits(MEM_MAC, false, mac_addr(line) & ~uint64_t{15});
  if (data_fault || mac_fault) {
    error = {ERR_MEM_READ, static_cast<uint32_t>(line), false, 0};
    return false;
  }
  Line cipher;
  uint8_t stored[8];
  image_read(line_addr(line), cipher.data(), 64);
  image_read(mac_addr(line), stored, 8);
  uint8_t mac[8];
  crypto_.data_mac(line, counter, cipher.data(), mac);
  if (std::memcmp(mac, stored, 8) != 0) {
    error = {ERR_DATA_MAC, static_cast<uint32_t>(line), false, 0};
    return false;
  }
  crypto_.xts_decrypt(line, cipher.data(), plain.data());
  return true;
}

// Lock answer and the checks at acceptance; false when the burst is not served
bool Model::admit(const Request& request, int variant, uint8_t& resp, ErrorEvent& error) {
  if (variant == kLockAnswer) {
    resp = RESP_SLVERR;
    count_uncertain(ERR_STATE);
    return false;
  }
  const int check = check_request(request, in_window_);
  if (check == ERR_NONE) return true;
  fail_request(check, request, resp);
  if (check > 0) error = {check, burst_index(check, request), false, 0};
  return false;
}

void Model::count_uncertain(int code) {
  err_count_max_[code] = saturating_add(err_count_max_[code]);
  if (log_.code == ERR_NONE) log_exact_ = false;
}

void Model::serve_read(const Request& request, ReadResult& result, int variant) {
  const size_t count = static_cast<size_t>(request.len) + 1;
  result = ReadResult();
  result.beats.assign(count, ReadBeat());
  cnt_reads_ = cnt_reads_ + 1;

  auto fail_all = [&](uint8_t resp) {
    for (auto& beat : result.beats) {
      beat.data.fill(0);
      beat.resp = resp;
    }
  };

  in_window_ = lock_window_ && !settled_;
  const WindowGuard guard{in_window_};
  uint8_t refused = RESP_OKAY;
  if (!admit(request, variant, refused, result.error)) {
    fail_all(refused);
    return;
  }

  const uint64_t line = request.addr >> 6;
  ErrorEvent error;
  Line plain{};
  bool ok = lookup(line, variant == kSoftFail, error);
  if (ok) ok = load_line(line, line_counter(line), plain, error);
  if (!ok) {
    fail_all(RESP_SLVERR);
    result.error = error;
    raise(error);
    if ((error.code == ERR_DATA_MAC || error.code == ERR_NODE_MAC) && cfg_.lock_on_fail) lock();
    return;
  }

  const auto lanes = beat_lanes(request);
  for (size_t n = 0; n < count; ++n) {
    const size_t offset = static_cast<size_t>(lanes[n].addr & 48);
    std::memcpy(result.beats[n].data.data(), plain.data() + offset, 16);
    result.beats[n].resp = RESP_OKAY;
  }
}

void Model::serve_write(const Request& request, const std::vector<WriteBeat>& beats,
                        WriteResult& result, int variant) {
  result = WriteResult();
  cnt_writes_ = cnt_writes_ + 1;

  in_window_ = lock_window_ && !settled_;
  const WindowGuard guard{in_window_};
  if (!admit(request, variant, result.resp, result.error)) return;

  // Written bytes of the line
  const uint64_t line = request.addr >> 6;
  Line data{};
  uint64_t written = 0;
  const auto lanes = beat_lanes(request);
  for (size_t n = 0; n < lanes.size() && n < beats.size(); ++n) {
    const uint16_t enabled = static_cast<uint16_t>(lanes[n].lanes & beats[n].strb);
    const int block = static_cast<int>(lanes[n].addr & 48);
    for (int lane = 0; lane < 16; ++lane) {
      if ((enabled >> lane) & 1) {
        data[block + lane] = beats[n].data[lane];
        written |= uint64_t{1} << (block + lane);
      }
    }
  }

  auto fail = [&](const ErrorEvent& error) {
    result.resp = RESP_SLVERR;
    result.error = error;
    raise(error);
  };

  ErrorEvent error;
  if (!lookup(line, variant == kSoftFail, error)) {
    fail(error);
    if (error.code == ERR_NODE_MAC && cfg_.lock_on_fail) lock();
    return;
  }
  const uint64_t counter = line_counter(line);
  if (counter == kCounterMax) {
    fail({ERR_COUNTER, static_cast<uint32_t>(line), false, 0});
    return;
  }

  Line plain{};
  if (written != kAllBytes) {
    if (!load_line(line, counter, plain, error)) {
      fail(error);
      if (error.code == ERR_DATA_MAC && cfg_.lock_on_fail) lock();
      return;
    }
  }
  for (int i = 0; i < 64; ++i) {
    if ((written >> i) & 1) plain[i] = data[i];
  }

  // Memory writes under the new counter
  const uint64_t next = counter + 1;
  Line cipher;
  uint8_t mac[8];
  seal_line(line, next, plain, cipher, mac);
  const bool data_fault = fault_hits(MEM_DATA, true, line_addr(line));
  const bool mac_fault = fault_hits(MEM_MAC, true, mac_addr(line) & ~uint64_t{15});
  if (data_fault || mac_fault) {
    fail({ERR_MEM_WRITE, static_cast<uint32_t>(line), false, 0});
    lock();
    return;
  }
  image_write(line_addr(line), cipher.data(), 64);
  image_write(mac_addr(line), mac, 8);
  NodeState& node = nodes_[{0, line >> 3}];
  node.counters[line & 7] = next;
  node.dirty = true;
  ++writes_since_check_;
  result.resp = RESP_OKAY;
}

// Zeroize window: the burst was answered before the zeroize (as the model
// before it says), cut by it, or taken after it
ReadResult Model::read_zeroize_window(const Request& request,
                                      const std::vector<ReadBeat>* observed) {
  const size_t count = static_cast<size_t>(request.len) + 1;
  ReadResult normal;
  if (before_zeroize_) normal = before_zeroize_->read(request, observed);
  cnt_reads_ = cnt_reads_ + 1;

  ReadResult result;
  result.ambiguous = true;
  result.beats.assign(count, ReadBeat());
  for (auto& beat : result.beats) beat.resp = RESP_SLVERR;
  if (!observed) {
    count_uncertain(ERR_STATE);
    return result;
  }

  // Beats before the cut match the normal answer, every beat after is SLVERR
  bool cut_ok = observed->size() == count && normal.beats.size() == count;
  bool cut = false;
  for (size_t n = 0; cut_ok && n < count; ++n) {
    const ReadBeat& seen = (*observed)[n];
    const bool zero_data =
        std::all_of(seen.data.begin(), seen.data.end(), [](uint8_t b) { return b == 0; });
    const bool zero_error = seen.resp == RESP_SLVERR && zero_data;
    const bool same = seen.resp == normal.beats[n].resp && seen.data == normal.beats[n].data;
    if (cut) {
      cut_ok = zero_error;
    } else if (!same) {
      cut = zero_error;
      cut_ok = zero_error;
    }
  }
  if (!cut_ok) {
    result.matched = false;
    return result;
  }
  if (!cut) {
    if (normal.error.code != ERR_NONE) count_uncertain(normal.error.code);
    normal.ambiguous = true;
    return normal;
  }
  count_uncertain(ERR_STATE);
  result.beats = *observed;
  return result;
}

WriteResult Model::write_zeroize_window(const Request& request, const std::vector<WriteBeat>& beats,
                                        const uint8_t* observed_resp) {
  WriteResult normal;
  if (before_zeroize_) normal = before_zeroize_->write(request, beats, observed_resp);
  cnt_writes_ = cnt_writes_ + 1;
  if (observed_resp && *observed_resp == normal.resp && normal.resp == RESP_OKAY) {
    normal.ambiguous = true;
    return normal;
  }
  WriteResult result;
  result.ambiguous = true;
  result.resp = RESP_SLVERR;
  err_count_max_[ERR_STATE] = saturating_add(err_count_max_[ERR_STATE]);
  if (normal.error.code != ERR_NONE) {
    err_count_max_[normal.error.code] = saturating_add(err_count_max_[normal.error.code]);
  }
  if (log_.code == ERR_NONE) log_exact_ = false;
  if (observed_resp && *observed_resp != RESP_SLVERR && *observed_resp != normal.resp) {
    result.matched = false;
  }
  return result;
}

namespace {

bool same_beats(const std::vector<ReadBeat>& a, const std::vector<ReadBeat>& b) {
  if (a.size() != b.size()) return false;
  for (size_t n = 0; n < a.size(); ++n) {
    if (a[n].resp != b[n].resp || a[n].data != b[n].data) return false;
  }
  return true;
}

}  // namespace

std::vector<int> Model::variants() const {
  std::vector<int> list = {kPrimary};
  if (!soft_failed_.empty()) list.push_back(kSoftFail);
  if (lock_window_ && !settled_) list.push_back(kLockAnswer);
  return list;
}

ReadResult Model::read(const Request& request, const std::vector<ReadBeat>* observed) {
  if (zeroize_window_) return read_zeroize_window(request, observed);
  const std::vector<int> list = variants();
  ReadResult result;
  if (list.size() == 1 || !observed) {
    serve_read(request, result, kPrimary);
    result.ambiguous = list.size() > 1;
    if (observed && !same_beats(result.beats, *observed)) result.matched = false;
    return result;
  }
  const Model saved(*this);
  for (size_t v = 0; v < list.size(); ++v) {
    if (v > 0) *this = saved;
    serve_read(request, result, list[v]);
    result.ambiguous = true;
    if (same_beats(result.beats, *observed)) return result;
  }
  *this = saved;
  serve_read(request, result, kPrimary);
  result.ambiguous = true;
  result.matched = false;
  return result;
}

WriteResult Model::write(const Request& request, const std::vector<WriteBeat>& beats,
                         const uint8_t* observed_resp) {
  if (zeroize_window_) return write_zeroize_window(request, beats, observed_resp);
  const std::vector<int> list = variants();
  WriteResult result;
  if (list.size() == 1 || !observed_resp) {
    serve_write(request, beats, result, kPrimary);
    result.ambiguous = list.size() > 1;
    if (observed_resp && *observed_resp != result.resp) result.matched = false;
    return result;
  }
  const Model saved(*this);
  for (size_t v = 0; v < list.size(); ++v) {
    if (v > 0) *this = saved;
    serve_write(request, beats, result, list[v]);
    result.ambiguous = true;
    if (result.resp == *observed_resp) return result;
  }
  *this = saved;
  serve_write(request, beats, result, kPrimary);
  result.ambiguous = true;
  result.matched = false;
  return result;
}

// ============================================================================
// Model: attack images
// ============================================================================

Patch Model::forge_line_counter(uint64_t line, uint64_t counter, const Line& plaintext) {
  Patch patch;
  const NodeId node{0, line >> 3};
  if (!keys_live_ || evict_regime_ || cached_.count(node) || line >= lines()) return patch;

  auto counters = node_counters(node);
  counters[line & 7] = counter;
  Chunk node_chunk;
  node_chunk.bytes = seal_node(node, counters.data(), parent_counter(node));
  node_chunk.known = kAllBytes;
  patch.push_back({node_addr(0, node.index), node_chunk});

  Line cipher;
  uint8_t mac[8];
  seal_line(line, counter, plaintext, cipher, mac);
  Chunk data_chunk;
  data_chunk.bytes = cipher;
  data_chunk.known = kAllBytes;
  patch.push_back({line_addr(line), data_chunk});

  Chunk mac_chunk;
  const uint64_t mac_base = mac_addr(line) & ~uint64_t{63};
  const int offset = static_cast<int>(mac_addr(line) & 63);
  std::memcpy(&mac_chunk.bytes[offset], mac, 8);
  mac_chunk.known = byte_mask(offset, 8);
  patch.push_back({mac_base, mac_chunk});

  poke(patch);
  return patch;
}

Patch Model::forge_parent_counter(const NodeId& node, uint64_t counter) {
  Patch patch;
  const bool below_top = node.level < levels() - 1 && node.index < nodes(node.level);
  if (!keys_live_ || evict_regime_ || !below_top) {
    return patch;
  }
  const NodeId parent{node.level + 1, node.index >> 3};
  if (cached_.count(parent) || cached_.count(node)) return patch;

  auto parent_counters = node_counters(parent);
  parent_counters[node.index & 7] = counter;
  Chunk parent_chunk;
  parent_chunk.bytes = seal_node(parent, parent_counters.data(), parent_counter(parent));
  parent_chunk.known = kAllBytes;
  patch.push_back({node_addr(parent.level, parent.index), parent_chunk});

  const auto counters = node_counters(node);
  Chunk node_chunk;
  node_chunk.bytes = seal_node(node, counters.data(), counter);
  node_chunk.known = kAllBytes;
  patch.push_back({node_addr(node.level, node.index), node_chunk});

  poke(patch);
  return patch;
}

// ============================================================================
// Model: image check
// ============================================================================

std::vector<Mismatch> Model::check_image(
    const std::function<void(uint64_t addr, uint8_t out[64])>& read_memory) {
  std::vector<Mismatch> mismatches;
  if (!keys_live_ || state_ == ST_LOCKED) {
    mismatches.push_back({0, "image not defined in this state"});
    return mismatches;
  }

  // Every byte the model defines
  const auto expected_image = image();
  for (const auto& entry : expected_image) {
    uint8_t memory[64];
    read_memory(entry.first, memory);
    for (int i = 0; i < 64; ++i) {
      if (((entry.second.known >> i) & 1) && memory[i] != entry.second.bytes[i]) {
        mismatches.push_back({entry.first + i, "byte differs from the model"});
        break;
      }
    }
  }
  if (!evict_regime_) return mismatches;

  // Node MACs against the parent counters in memory, top level first
  const int top = levels() - 1;
  std::map<NodeId, std::array<uint64_t, 8>> found;
  for (int m = top; m >= 0; --m) {
    for (uint64_t j = 0; j < nodes(m); ++j) {
      const NodeId node{m, j};
      const uint64_t addr = node_addr(m, j);
      uint8_t bytes[64];
      read_memory(addr, bytes);
      std::array<uint64_t, 8> counters;
      for (int k = 0; k < 8; ++k) counters[k] = get_le(bytes + 7 * k, 7);

      uint64_t parent = 0;
      bool verified = false;
      auto verify = [&](uint64_t candidate) {
        uint8_t mac[7];
        crypto_.node_mac(m, j, candidate, bytes, mac);
        return std::memcmp(mac, bytes + 56, 7) == 0;
      };
      if (m == top) {
        const uint64_t low = roots_checked_[j];
        const uint64_t high = std::max(low, roots_[j]) + writes_since_check_ + 1;
        for (uint64_t candidate = low; candidate <= high && !verified; ++candidate) {
          if (verify(candidate)) {
            parent = candidate;
            verified = true;
          }
        }
      } else {
        parent = found[{m + 1, j >> 3}][j & 7];
        verified = verify(parent);
      }
      if (!verified) {
        mismatches.push_back({addr, "node MAC fails under the parent counter in memory"});
        continue;
      }
      if (m == top) roots_[j] = parent;
      found[node] = counters;
    }
  }
  if (!mismatches.empty()) return mismatches;

  // Take the counters found, level 0 stays the model's own
  for (const auto& entry : found) {
    if (entry.first.level == 0) continue;
    NodeState& state = nodes_[entry.first];
    state.counters = entry.second;
    state.dirty = false;
  }
  roots_checked_ = roots_;
  writes_since_check_ = 0;
  return mismatches;
}

}  // namespace mec
