// ============================================================================
// ade_mec_model.h : memory-encryption controller reference model
// ============================================================================

#ifndef ADE_MEC_MODEL_H
#define ADE_MEC_MODEL_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

namespace mec {

// ============================================================================
// Build and codes
// ============================================================================

struct Build {
  int max_lines_log = 27;
  int req_depth = 32;
  int meta_entries = 64;
  int walks = 4;

  static Build default_build() { return Build(); }
  static Build min_build() { return Build{12, 8, 16, 2}; }
  uint32_t zeroize_cycles() const { return 4u * static_cast<uint32_t>(req_depth) + 64u; }
  uint32_t build_word() const;
};

enum Resp : uint8_t { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };
enum Burst : uint8_t { BURST_FIXED = 0, BURST_INCR = 1, BURST_WRAP = 2, BURST_RSVD = 3 };
enum State : int { ST_OFF = 0, ST_INIT = 1, ST_READY = 2, ST_FLUSH = 3, ST_LOCKED = 4 };
enum KeySel : int { KEY_K1 = 0, KEY_K2 = 1, KEY_K3 = 2, KEY_NONCE = 3 };

enum Error : int {
  ERR_NONE = 0,
  ERR_DATA_MAC = 1,
  ERR_NODE_MAC = 2,
  ERR_COUNTER = 3,
  ERR_PARENT = 4,
  ERR_MEM_READ = 5,
  ERR_MEM_WRITE = 6,
  ERR_BURST = 7,
  ERR_STATE = 8,
  ERR_KEY = 9
};

const char* error_name(int code);

// Register offsets
enum Reg : uint32_t {
  REG_ID = 0x000,
  REG_BUILD = 0x004,
  REG_ZEROIZE_BOUND = 0x008,
  REG_DATA_BASE_LO = 0x010,
  REG_DATA_BASE_HI = 0x014,
  REG_META_BASE_LO = 0x018,
  REG_META_BASE_HI = 0x01C,
  REG_LINES_LOG = 0x020,
  REG_LOCK_ON_FAIL = 0x024,
  REG_CMD = 0x030,
  REG_STATE = 0x034,
  REG_ERR_CODE = 0x040,
  REG_ERR_INDEX = 0x044,
  REG_ERR_LEVEL = 0x048,
  REG_ERR_COUNT = 0x050,  // code c at 0x050 + 4 (c - 1)
  REG_DECERR_COUNT = 0x074,
  REG_CNT_READS = 0x080,
  REG_CNT_WRITES = 0x084,
  REG_CNT_WALKS = 0x088,
  REG_CNT_WRITEBACKS = 0x08C,
  REG_CNT_HITS = 0x090,
  REG_IRQ_ENABLE = 0x0A0,
  REG_IRQ_STATUS = 0x0A4
};

enum Cmd : uint32_t { CMD_INIT = 1u, CMD_FLUSH = 2u, CMD_ZEROIZE = 4u, CMD_ERR_CLEAR = 8u };

enum Irq : uint32_t {
  IRQ_ERROR = 1u,
  IRQ_INIT_DONE = 2u,
  IRQ_FLUSH_DONE = 4u,
  IRQ_ZEROIZE_DONE = 8u,
  IRQ_LOCKED = 16u
};

constexpr uint64_t kCounterMax = (uint64_t{1} << 56) - 1;

using Block = std::array<uint8_t, 16>;
using Line = std::array<uint8_t, 64>;

// ============================================================================
// Host transfers
// ============================================================================

struct Request {
  uint8_t id = 0;
  uint64_t addr = 0;  // region-relative
  uint8_t len = 0;
  uint8_t size = 4;
  uint8_t burst = BURST_INCR;
  bool lock = false;  // ignored by the block
};

struct WriteBeat {
  Block data{};
  uint16_t strb = 0xFFFF;
};

struct ReadBeat {
  Block data{};
  uint8_t resp = RESP_OKAY;
};

// Error event as the log shows it
struct ErrorEvent {
  int code = ERR_NONE;
  uint32_t index = 0;
  bool node = false;
  int level = 0;
};

// Beat address and active lanes of beat n
struct BeatLanes {
  uint64_t addr = 0;
  uint16_t lanes = 0;
};

std::vector<BeatLanes> beat_lanes(const Request& request);
bool burst_valid(const Request& request);

// Prediction of one host burst. When an observed response is given to
// Model::read or Model::write and the specification allows more than one
// outcome, the model takes the outcome that matches it; matched is false when
// none does. ambiguous tells that more than one outcome was allowed.
struct ReadResult {
  std::vector<ReadBeat> beats;
  ErrorEvent error;
  bool matched = true;
  bool ambiguous = false;
};

struct WriteResult {
  uint8_t resp = RESP_OKAY;
  ErrorEvent error;
  bool matched = true;
  bool ambiguous = false;
};

// Register expectation: the hardware value must lie in [min, max] when
// checked. value is the model's own value.
struct RegExpect {
  uint32_t value = 0;
  uint32_t min = 0;
  uint32_t max = 0;
  bool checked = true;
  bool accepts(uint32_t hardware) const {
    return !checked || (hardware >= min && hardware <= max);
  }
};

// ============================================================================
// Memory image
// ============================================================================

// One 64-byte aligned piece of memory; bit n of known is set when byte n is
// defined by the model
struct Chunk {
  Line bytes{};
  uint64_t known = 0;
};

using Patch = std::vector<std::pair<uint64_t, Chunk>>;

enum MemKind : int { MEM_DATA = 0, MEM_MAC = 1, MEM_NODE = 2 };

// A memory error the harness injects; it hits the first access of the kind,
// direction and memory address (of the burst) in the model's order, or every
// such access when persistent
struct MemFault {
  int kind = MEM_DATA;
  bool write = false;
  uint64_t addr = 0;
  bool persistent = false;
};

// Node position
struct NodeId {
  int level = 0;
  uint64_t index = 0;
  bool operator<(const NodeId& other) const {
    return level != other.level ? level < other.level : index < other.index;
  }
  bool operator==(const NodeId& other) const {
    return level == other.level && index == other.index;
  }
};

struct Mismatch {
  uint64_t addr = 0;
  std::string what;
};

// ============================================================================
// Cryptography of the specification (own AES and GHASH)
// ============================================================================

class Aes {
 public:
  void set_key(const uint8_t* key, bool aes256);
  void encrypt(const uint8_t in[16], uint8_t out[16]) const;
  void decrypt(const uint8_t in[16], uint8_t out[16]) const;

 private:
  int rounds_ = 10;
  uint8_t round_keys_[240] = {};
};

// key_data bytes: K1, K2, K3 of one size, and the nonce
struct KeySet {
  bool aes256 = false;
  std::array<uint8_t, 32> k1{};
  std::array<uint8_t, 32> k2{};
  std::array<uint8_t, 32> k3{};
  std::array<uint8_t, 16> nonce{};
};

class Crypto {
 public:
  void setup(const KeySet& keys);
  const uint8_t* km() const { return km_.data(); }
  const Block& h() const { return h_; }

  void xts_encrypt(uint64_t line, const uint8_t plain[64], uint8_t cipher[64]) const;
  void xts_decrypt(uint64_t line, const uint8_t cipher[64], uint8_t plain[64]) const;

  // Full 16-byte GCM tag over additional data only
  void tag(const uint8_t iv[12], const uint8_t* aad, size_t length, uint8_t out[16]) const;
  void data_mac(uint64_t line, uint64_t counter, const uint8_t cipher[64], uint8_t mac[8]) const;
  void node_mac(int level, uint64_t index, uint64_t parent_counter, const uint8_t node[56],
                uint8_t mac[7]) const;

 private:
  void xts(uint64_t line, const uint8_t* in, uint8_t* out, bool encrypt) const;

  bool aes256_ = false;
  Aes k1_;
  Aes k2_;
  Aes km_aes_;
  std::array<uint8_t, 32> km_{};
  Block h_{};
};

void make_iv(uint64_t counter, int kind, uint64_t index, uint8_t iv[12]);
void gf128_mul(uint8_t x[16], const uint8_t y[16]);

// ============================================================================
// Model
// ============================================================================

class Model {
 public:
  explicit Model(const Build& build = Build());

  const Build& build() const { return build_; }

  // Ports, called in the order of the serialization: host bursts in join
  // order, key writes and register writes where they take effect. Commands
  // run to their end at once (INIT to READY, FLUSH to READY, ZEROIZE to OFF).
  void reset();
  void key(int sel, bool aes256, const uint8_t data[32]);
  void reg_write(uint32_t offset, uint32_t value);
  RegExpect reg_read(uint32_t offset) const;

  ReadResult read(const Request& request, const std::vector<ReadBeat>* observed = nullptr);
  WriteResult write(const Request& request, const std::vector<WriteBeat>& beats,
                    const uint8_t* observed_resp = nullptr);

  // Call once STATE has been read with STATE[3] clear and the state the model
  // holds (LOCKED, or OFF after a zeroize). The window after a lock or a
  // zeroize, in which a burst may still have been answered as before, then
  // ends, and later bursts get SLVERR with STATE. note_locked is the same.
  void note_settled();
  void note_locked();
  bool irq() const;

  // Memory errors
  void arm_fault(const MemFault& fault);
  void clear_faults();

  // State and layout
  int state() const { return state_; }
  bool locked() const { return state_ == ST_LOCKED; }
  bool keys_live() const { return keys_live_; }
  uint64_t lines() const { return uint64_t{1} << cfg_.lines_log; }
  int levels() const;
  uint64_t nodes(int level) const;
  uint64_t line_addr(uint64_t line) const;
  uint64_t mac_addr(uint64_t line) const;  // address of the 8 MAC bytes
  uint64_t node_addr(int level, uint64_t index) const;
  uint64_t meta_end() const;
  uint64_t line_counter(uint64_t line) const;
  uint64_t parent_counter(const NodeId& node) const;
  const Crypto& crypto() const { return crypto_; }

  // True while no node can have been evicted since INIT
  bool exact_tree() const { return !evict_regime_; }

  // Memory image of the model. expected() gives the 64-byte piece at a
  // 64-byte aligned address; image() gives every piece the model defines.
  // Both are valid after FLUSH_DONE or INIT_DONE, not while the block is
  // LOCKED.
  bool expected(uint64_t addr, Chunk& out) const;
  std::map<uint64_t, Chunk> image() const;

  // FLUSH command, then image()
  std::map<uint64_t, Chunk> flush_image();

  // Compares the harness memory with the image after FLUSH_DONE. With an
  // exact tree every defined byte must match. Otherwise data lines, the MAC
  // area and level-0 counters must match, every node must pass its MAC under
  // the parent counter read from memory (root counters are searched within
  // their bound), and the model then takes the parent counters it found.
  std::vector<Mismatch> check_image(
      const std::function<void(uint64_t addr, uint8_t out[64])>& read_memory);

  // Attacker access: poke writes the model image (the harness writes the same
  // bytes into its memory), peek reads it.
  void poke(uint64_t addr, const uint8_t* bytes, size_t length);
  void poke(const Patch& patch);
  Chunk peek(uint64_t addr) const;

  // Attack images, built with the model's keys and applied to the model
  // image. They need the nodes they change to be uncached (right after INIT,
  // or nodes whose lines have not been accessed since INIT), and they return
  // an empty patch otherwise. The harness writes the patch into its memory.
  //   line counter: line gets counter and plaintext, its level-0 node the
  //     counter, signed under that node's parent counter
  //   parent counter: the parent counter of node (below the top level) is
  //     set, its parent re-signed, and the node re-signed under it
  Patch forge_line_counter(uint64_t line, uint64_t counter, const Line& plaintext);
  Patch forge_parent_counter(const NodeId& node, uint64_t counter);

  // Bytes the model would store for a line or a node (for attack tests)
  void seal_line(uint64_t line, uint64_t counter, const Line& plaintext, Line& cipher,
                 uint8_t mac[8]) const;
  Line seal_node(const NodeId& node, const uint64_t counters[8], uint64_t parent) const;

  // Error log and counters, as the registers show them
  const ErrorEvent& logged_error() const { return log_; }
  uint32_t error_count(int code) const { return err_count_[code]; }

 private:
  struct Config {
    uint64_t data_base = 0;
    uint64_t meta_base = 0;
    int lines_log = 9;
    bool lock_on_fail = false;
  };

  struct KeySlot {
    std::array<uint8_t, 32> bytes{};
    bool aes256 = false;
    bool loaded = false;
  };

  struct NodeState {
    std::array<uint64_t, 8> counters{};
    bool dirty = false;
  };

  // Outcomes the specification allows for one burst
  enum Variant : int { kPrimary = 0, kSoftFail = 1, kLockAnswer = 2 };

  // Requests
  std::vector<int> variants() const;
  void serve_read(const Request& request, ReadResult& result, int variant);
  void serve_write(const Request& request, const std::vector<WriteBeat>& beats,
                   WriteResult& result, int variant);
  ReadResult read_zeroize_window(const Request& request, const std::vector<ReadBeat>* observed);
  WriteResult write_zeroize_window(const Request& request, const std::vector<WriteBeat>& beats,
                                   const uint8_t* observed_resp);
  bool admit(const Request& request, int variant, uint8_t& resp, ErrorEvent& error);
  void count_uncertain(int code);
  int check_request(const Request& request, bool as_ready) const;
  void fail_request(int code, const Request& request, uint8_t& resp);
  bool load_line(uint64_t line, uint64_t counter, Line& plain, ErrorEvent& error);

  // Tree
  bool lookup(uint64_t line, bool soft_fail, ErrorEvent& error);
  bool fetch(const NodeId& node, bool soft_fail, ErrorEvent& error);
  std::array<uint64_t, 8> node_counters(const NodeId& node) const;
  void flush_tree();
  void write_node_image(const NodeId& node);
  bool fault_hits(int kind, bool write, uint64_t addr);
  void clear_tree();
  void wipe_keys();

  // Memory image
  bool node_at(uint64_t addr, NodeId& node) const;
  Chunk& chunk_for_write(uint64_t addr);
  void image_write(uint64_t addr, const uint8_t* bytes, size_t length);
  void image_read(uint64_t addr, uint8_t* bytes, size_t length) const;
  Line init_node_image(const NodeId& node) const;

  // Control
  void command(uint32_t value);
  void init();
  void zeroize();
  void raise(const ErrorEvent& error);
  void clear_errors();
  void lock();
  bool config_valid() const;

  Build build_;
  Config regs_;
  Config cfg_;
  int state_ = ST_OFF;
  KeySlot keys_[4];
  bool key256_in_use_ = false;
  bool keys_live_ = false;
  Crypto crypto_;

  // Tree as the block holds it
  std::map<NodeId, NodeState> nodes_;
  std::vector<uint64_t> roots_;
  std::vector<uint64_t> roots_checked_;
  std::set<NodeId> cached_;
  std::set<NodeId> fetched_;
  std::map<NodeId, int> soft_failed_;
  bool evict_regime_ = false;
  uint64_t writes_since_check_ = 0;

  std::map<uint64_t, Chunk> image_;
  bool init_image_ = false;
  std::vector<MemFault> faults_;

  // Windows after a lock or a zeroize in which more than one outcome is allowed
  bool lock_window_ = false;
  bool zeroize_window_ = false;
  bool settled_ = true;
  bool in_window_ = false;
  std::shared_ptr<Model> before_zeroize_;

  ErrorEvent log_;
  bool log_exact_ = true;
  uint32_t err_count_[10] = {};
  uint32_t err_count_max_[10] = {};
  uint32_t decerr_count_ = 0;
  uint32_t decerr_count_max_ = 0;
  uint32_t cnt_reads_ = 0;
  uint32_t cnt_writes_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t irq_status_ = 0;
};

}  // namespace mec

#endif
