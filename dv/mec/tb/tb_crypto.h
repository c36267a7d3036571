// ============================================================================
// tb_crypto.h : OpenSSL checks of the protected memory image
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

namespace tb {

using Bytes = std::vector<uint8_t>;
using LineBytes = std::array<uint8_t, 64>;
using Tag = std::array<uint8_t, 16>;
using Iv = std::array<uint8_t, 12>;

constexpr uint64_t kCounterLimit = (uint64_t{1} << 56) - 1;
constexpr int kDataMacBytes = 8;
constexpr int kNodeMacBytes = 7;
constexpr int kArity = 8;

// ============================================================================
// Keys and geometry
// ============================================================================

struct KeySet {
  bool k256 = false;
  Bytes k1;     // 16 or 32 bytes, byte 0 first
  Bytes k2;
  Bytes k3;
  Bytes nonce;  // 16 bytes
};

struct Layout {
  uint64_t data_base = 0;
  uint64_t meta_base = 0;
  int lines_log = 9;

  uint64_t lines() const { return uint64_t{1} << lines_log; }
  int levels() const { return (lines_log - 3 + 2) / 3; }
  uint64_t nodes(int level) const { return uint64_t{1} << (lines_log - 3 * (level + 1)); }
  uint64_t data_address(uint64_t line) const { return data_base + 64 * line; }
  uint64_t mac_address(uint64_t line) const { return meta_base + 8 * line; }
  uint64_t level_base(int level) const;
  uint64_t node_address(int level, uint64_t node) const { return level_base(level) + 64 * node; }
  uint64_t meta_end() const { return level_base(levels()); }

  // Memory address to item, false outside the region's areas
  enum Area { kData, kMac, kNode, kNone };
  Area locate(uint64_t address, int& level, uint64_t& index) const;
};

// ============================================================================
// Primitives
// ============================================================================

Bytes derive_km(const KeySet& keys);
LineBytes xts_encrypt(const KeySet& keys, uint64_t line, const uint8_t* plaintext);
LineBytes xts_decrypt(const KeySet& keys, uint64_t line, const uint8_t* ciphertext);
Iv mac_iv(uint64_t counter, int kind, uint64_t index);
Tag gmac(const Bytes& km, const Iv& iv, const uint8_t* aad, size_t length);
Bytes aes_block(const Bytes& key, const uint8_t* block);

uint64_t node_counter(const uint8_t* node, int slot);
void set_node_counter(uint8_t* node, int slot, uint64_t counter);
std::string hex(const uint8_t* bytes, size_t length);

// Data line and MAC as the design must write them after `counter` writes
LineBytes data_mac_entry(const KeySet& keys, const Bytes& km, uint64_t line, uint64_t counter,
                         const uint8_t* plaintext, std::array<uint8_t, kDataMacBytes>& mac);
// Node with its MAC under the parent counter, byte 63 zero
void sign_node(const Bytes& km, int level, uint64_t node, uint64_t parent_counter, uint8_t* bytes);

// ============================================================================
// Write-by-write check of the image
// ============================================================================

// Every write the design sends to memory is checked when its last beat
// lands. Counters start at zero at INIT and step by one per write of an
// item, so the n-th write of line i must carry the MAC of IV {n, 0, i}, and
// the n-th write-back of node j at level m that of IV {n, m + 1, j}, with
// the INIT write as the 0th. After a flush the counters held in the nodes
// must equal these counts.
class ImageCheck {
 public:
  using Report = std::function<void(const std::string&)>;
  using Reader = std::function<void(uint64_t address, uint8_t* bytes, size_t length)>;
  using Plaintext = std::function<bool(uint64_t line, uint8_t* bytes)>;

  explicit ImageCheck(Report report) : report_(std::move(report)) {}

  bool active() const { return active_; }
  const Layout& layout() const { return layout_; }
  const KeySet& keys() const { return keys_; }
  const Bytes& km() const { return km_; }

  // INIT accepted: every node is to be written once with zero counters
  void begin_init(const KeySet& keys, const Layout& layout);
  // READY reached: false and a report if a node was not written
  bool end_init();
  // Keys and counts are lost (zeroize, reset)
  void stop() { active_ = false; }

  // Planted images start their counts where the planted counters are
  void set_line_count(uint64_t line, uint64_t count) { line_count_[line] = count; }
  void set_node_count(int level, uint64_t node, uint64_t count) { node_count_[key(level, node)] = count; }
  uint64_t line_count(uint64_t line) const;
  uint64_t node_count(int level, uint64_t node) const;
  uint64_t writebacks() const { return writebacks_; }
  uint64_t data_writes() const { return data_writes_; }
  uint64_t init_writes() const { return init_writes_; }
  uint64_t abandoned() const { return abandoned_; }
  bool in_init() const { return in_init_; }

  // A memory write whose beats have all landed, with its strobes
  void on_write(uint64_t address, const std::vector<std::array<uint8_t, 16>>& data,
                const std::vector<uint16_t>& strobes, bool error, uint64_t cycle);
  // A data read of a line never written since INIT breaks the rule that such
  // lines read as zeros without a memory access
  void on_read(uint64_t address, int beats, uint64_t cycle);

  // Image after a flush: every data line written decrypts to its plaintext
  // and carries its MAC, every node holds the counts and its MAC. The count
  // of checked items goes to the log line.
  bool check_image(const Reader& read, const Plaintext& plaintext, std::string& summary);
  // A data or MAC write still waiting for its partner
  size_t unpaired() const { return pending_.size(); }

 private:
  struct Pending {
    bool have_data = false;
    bool have_mac = false;
    LineBytes data{};
    std::array<uint8_t, kDataMacBytes> mac{};
    uint64_t cycle = 0;
  };

  static uint64_t key(int level, uint64_t node) { return (static_cast<uint64_t>(level) << 56) | node; }
  void check_pair(uint64_t line, Pending& pending);
  void check_node(int level, uint64_t node, const uint8_t* bytes, uint64_t cycle);
  void fail(const char* format, ...);

  Report report_;
  bool active_ = false;
  bool in_init_ = false;
  KeySet keys_;
  Bytes km_;
  Layout layout_;
  std::unordered_map<uint64_t, uint64_t> line_count_;
  std::unordered_map<uint64_t, uint64_t> node_count_;       // absent: zero
  std::unordered_map<uint64_t, bool> init_written_;          // nodes written in INIT
  std::unordered_map<uint64_t, std::array<uint64_t, kArity>> node_last_;  // counters of the last write
  std::map<uint64_t, Pending> pending_;
  uint64_t writebacks_ = 0;
  uint64_t data_writes_ = 0;
  uint64_t init_writes_ = 0;
  uint64_t abandoned_ = 0;
};

}  // namespace tb
