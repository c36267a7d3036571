// ============================================================================
// tb_memory.h : memory AXI4 slave, image, attacker and port checker
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_crypto.h"

namespace tb {

using Beat = std::array<uint8_t, 16>;

constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespExOkay = 1;
constexpr uint8_t kRespSlverr = 2;
constexpr uint8_t kRespDecerr = 3;

// Memory ID fields: {kind[1:0], index[5:0]}
enum MemoryKind { kKindData = 0, kKindMac = 1, kKindNode = 2, kKindNone = 3 };

// ============================================================================
// Image
// ============================================================================

// Sparse 40-bit byte image in 64-byte lines. A line never stored reads as a
// pattern drawn from the seed and its address, as memory holds after power-up.
class MemoryImage {
 public:
  explicit MemoryImage(uint64_t seed = 1) : seed_(seed) {}

  void read(uint64_t address, uint8_t* bytes, size_t length) const;
  void write(uint64_t address, const uint8_t* bytes, size_t length);
  LineBytes line(uint64_t address) const;
  void set_line(uint64_t address, const LineBytes& bytes);
  size_t stored_lines() const { return lines_.size(); }

  using Snapshot = std::unordered_map<uint64_t, LineBytes>;
  Snapshot snapshot() const { return lines_; }
  void restore(const Snapshot& snapshot) { lines_ = snapshot; }

 private:
  LineBytes fill(uint64_t line_address) const;
  uint64_t seed_;
  std::unordered_map<uint64_t, LineBytes> lines_;
};

// ============================================================================
// Port signals, copied to and from the design each cycle
// ============================================================================

struct MemoryRequests {
  bool arvalid = false;
  uint8_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  bool awvalid = false;
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  bool wvalid = false;
  Beat wdata{};
  uint16_t wstrb = 0;
  bool wlast = false;
  bool rready = false;
  bool bready = false;
};

struct MemoryResponses {
  bool arready = false;
  bool awready = false;
  bool wready = false;
  bool rvalid = false;
  uint8_t rid = 0;
  Beat rdata{};
  uint8_t rresp = 0;
  bool rlast = false;
  bool bvalid = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
};

// ============================================================================
// Slave
// ============================================================================

struct MemoryKnobs {
  int read_latency = 64;    // AR handshake to first R beat offered
  int write_latency = 64;   // last W beat to B offered
  int latency_jitter = 0;   // extra cycles drawn per transaction
  double ar_ready = 1.0;
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double r_offer = 1.0;     // chance that a due R beat is offered in a cycle
  double b_offer = 1.0;
  bool reorder = true;      // complete different IDs in any order
  bool interleave = true;   // interleave R beats of different IDs
  bool w_before_aw = true;  // wready may be high with no AW waiting for beats
  bool aw_waits_for_w = false;  // awready only in a cycle in which wvalid is high
  int r_wait_limit = 64;    // cycles an offered R beat may wait for rready
};

// An error answer for matching accesses
struct MemoryFault {
  bool write = false;
  int kind = -1;                 // MemoryKind, -1 any
  uint64_t first = 0;            // address range, last inclusive
  uint64_t last = ~uint64_t{0};
  int count = 1;                 // accesses to answer, then the fault is spent
  uint8_t resp = kRespSlverr;
  int hits = 0;
};

struct MemoryAccess {
  uint64_t cycle = 0;
  bool write = false;
  uint8_t id = 0;
  uint64_t address = 0;
  int beats = 0;
  uint8_t resp = 0;  // the answer given (faults)
};

class MemorySlave {
 public:
  using Report = std::function<void(const std::string&)>;
  using WriteObserver = std::function<void(uint64_t address, const std::vector<Beat>& data,
                                           const std::vector<uint16_t>& strobes, bool error, uint64_t cycle)>;
  using ReadObserver = std::function<void(uint64_t address, int beats, uint64_t cycle)>;

  MemorySlave(uint64_t seed, Report report);

  MemoryKnobs knobs;
  MemoryImage image;
  WriteObserver on_write;
  ReadObserver on_read;
  // Index limits of the ID kinds (request entries, tree slots)
  int id_index_limit[3] = {64, 64, 64};
  // Areas the design may address, empty to skip the check
  std::function<bool(uint64_t address, int kind, int beats)> address_check;
  // False for a cycle in which the block may offer no new transaction (OFF,
  // LOCKED, zeroize). An address offered earlier may be taken later.
  std::function<bool(uint64_t cycle)> requests_allowed;

  // Called in each cycle with the design's outputs before the clock edge,
  // then after it for the inputs of the next cycle
  void sample(const MemoryRequests& requests, uint64_t cycle);
  const MemoryResponses& drive(uint64_t cycle);
  // The design's wvalid of the cycle drive() prepared, settled with its
  // inputs. Returns awready, low without wvalid when aw_waits_for_w is set.
  bool gate_awready(bool wvalid);
  const MemoryResponses& current() const { return responses_; }

  // Reset with the block: every transaction in flight is dropped
  void reset();

  void inject(const MemoryFault& fault) { faults_.push_back(fault); }
  void clear_faults() { faults_.clear(); }
  int fault_hits() const;
  const std::vector<MemoryAccess>& fault_log() const { return fault_log_; }

  bool trace = false;

  // Access log: every AR and AW taken, oldest first, while logging is on
  bool log_accesses = false;
  const std::vector<MemoryAccess>& accesses() const { return accesses_; }
  void clear_log() { accesses_.clear(); }
  bool was_read(uint64_t address, uint64_t since) const;

  // Attacker
  void flip_bit(uint64_t address, int bit);
  void swap(uint64_t first, uint64_t second, size_t length);
  void copy(uint64_t from, uint64_t to, size_t length);

  // Traffic and state
  bool idle() const { return transactions_.empty() && early_beats_.empty(); }
  size_t reads_in_flight() const;
  size_t writes_in_flight() const;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  uint64_t reads_taken[4] = {};
  uint64_t writes_taken[4] = {};
  uint64_t last_activity = 0;
  uint64_t aw_held_for_w = 0;  // cycles an AW waited because wvalid was low
  uint64_t unresolved_mac_pairs = 0;  // ordering pairs left undecided on MAC halves

 private:
  // One transaction from its address handshake until its last R beat or B
  struct Transaction {
    bool write = false;
    uint8_t id = 0;
    uint64_t address = 0;
    int beats = 0;
    int sent = 0;          // R beats sent
    uint64_t due = 0;      // first R beat, or B, may be offered from this cycle
    uint64_t serial = 0;
    uint8_t resp = 0;
    bool complete = false; // write: every W beat landed
    std::vector<Beat> data;
    std::vector<uint16_t> strobes;
    uint64_t cover_first = 0;  // bytes written, or used by a read
    uint64_t cover_last = 0;
    bool exact = true;         // false while a MAC access's half is unknown
    bool empty = false;        // a cut write whose strobes are all low
    uint64_t cycle = 0;
  };
  // Two transactions that may break the ordering rule once both halves are known
  struct Conflict {
    Transaction* later = nullptr;
    Transaction* earlier = nullptr;
    uint64_t cycle = 0;
  };
  struct WBeat {
    Beat data{};
    uint16_t strobe = 0;
    bool last = false;
  };

  void fail(const char* format, ...);
  bool chance(double probability);
  int jitter();
  Transaction* accept(bool write, uint8_t id, uint64_t address, uint8_t len, uint8_t size, uint8_t burst,
                      uint64_t cycle, uint64_t offered);
  void take_write_beat(const WBeat& beat, uint64_t cycle, const MemoryRequests& requests);
  void attach_beats(uint64_t cycle);
  void finish_write(Transaction& write, uint64_t cycle);
  bool check_request(const char* channel, uint8_t id, uint64_t address, uint8_t len, uint8_t size, uint8_t burst,
                     uint64_t cycle, uint64_t offered);
  void resolve_mac_reads(Transaction& data_read);
  void check_ordering(Transaction& later, uint64_t cycle);
  void settle_conflicts();
  void remove(Transaction* transaction);
  uint8_t match_fault(bool write, uint8_t id, uint64_t address, int beats, uint64_t cycle);

  Report report_;
  std::mt19937_64 rng_;
  uint64_t serial_ = 0;
  MemoryResponses responses_;
  MemoryRequests last_requests_;
  bool have_last_ = false;
  bool last_ar_taken_ = false;
  bool last_aw_taken_ = false;
  bool last_w_taken_ = false;
  uint64_t ar_offered_ = 0;  // first cycle of the AR or AW on offer
  uint64_t aw_offered_ = 0;
  bool bready_seen_ = false;
  bool awready_gated_ = false;  // this cycle's awready followed wvalid
  uint64_t r_wait_ = 0;

  std::vector<std::unique_ptr<Transaction>> transactions_;  // acceptance order
  std::vector<Conflict> conflicts_;
  std::deque<WBeat> early_beats_;
  Transaction* r_current_ = nullptr;  // burst being sent without interleave
  Transaction* r_offered_ = nullptr;
  Transaction* b_offered_ = nullptr;
  std::vector<MemoryFault> faults_;
  std::vector<MemoryAccess> fault_log_;
  std::vector<MemoryAccess> accesses_;
};

}  // namespace tb
