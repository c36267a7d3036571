// ============================================================================
// tb_probe.h : key storage read through the simulation models
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <tuple>

namespace tb {

class Env;

// ============================================================================
// Storage numbers, the same as in ade_key_probe.sv
// ============================================================================

enum ProbeStorage : int {
  kRoundKeyCache = 0,  // unit: round, entry: context
  kPowerCache = 1,     // unit: power index, entry: context
  kContextSalt = 2,    // entry: context
  kKeyFlags = 3,       // entry: context; {state, table size, core size, loaded}
  kRoundKeyRead = 10,  // unit: round
  kRoundKeyLatch = 11, // unit: round, entry: tile
  kPowerLatch = 12,    // unit: power index, entry: tile
  kPowerOperand = 13,
  kPortKey = 14,
  kPortSalt = 15,
  kExpansion = 16,     // entry: previous, current, last word, mixed word
  kHashSubkey = 17,
  kPowerSetup = 18,    // entry: base, current, accumulator
  kLaneSet = 19,       // unit: stream * 2 + set, entry: status, mask, accumulators
  kPipeStage = 20,     // entry: stage
  kBroadcast = 21,
  kSetupState = 22,    // unit: 0 expansion, 1 powers
  kOpenBuffer = 23,    // unit: buffer, entry: word
  kOpenWatch = 24,     // unit: buffer; {write, failed, killed, sweep, busy, allocated, context}, address
  kJobCopy = 25,       // unit: copy (kPack* and kOpen*), entry: slot; tagged
  kGhashStage = 26,    // unit: 0 operand a, 1 operand b, 2 to 5 partial products; tagged
};

// Salt and IV copies of jobs read as kJobCopy units
enum ProbeCopy : int {
  kPackTableIv = 0,  // entry: record slot
  kPackPhaseIv = 1,
  kPackItemIv = 2,
  kPackStage2Iv = 3,
  kPackStage2Counter = 4,
  kPackStage3Iv = 5,
  kPackStage3Counter = 6,
  kPackRequestCounter = 7,
  kOpenSalt = 8,
  kOpenIv = 9,
  kOpenQueueCounter = 10,  // entry: queue slot
  kOpenRequestCounter = 11,
  kCtlDispatchIv = 12,
  kCompressorIntakeIv = 13,
  kJobCopies = 14,
};

// A tagged word holds 160 bits of data in words 0 to 4, the context in word 6
// and a valid bit in word 7
inline int tagged_ctx(const std::array<uint32_t, 8>& value) { return static_cast<int>(value[6] & 0xffffff); }
inline bool tagged_valid(const std::array<uint32_t, 8>& value) { return value[7] & 1; }

enum ProbeMode : int {
  kProbeStorage = 1,
  kProbePipe = 2,
  kProbeOpenWatch = 4,
  kProbeOpenDump = 8,
};

using ProbeValue = std::array<uint32_t, 8>;
using ProbeKey = std::tuple<int, int, int>;

struct ProbeFrame {
  std::map<ProbeKey, ProbeValue> words;

  const ProbeValue* find(int storage, int unit, int entry) const {
    auto found = words.find(ProbeKey(storage, unit, entry));
    return found == words.end() ? nullptr : &found->second;
  }
};

// ============================================================================
// Probe
// ============================================================================

// One probe is active at a time. A mode set now takes effect from the frame
// of cycle env.cycle() + 2, and each frame is labelled with the cycle whose
// register values it holds, as the handshakes are.
class KeyProbe {
 public:
  explicit KeyProbe(Env& env);
  ~KeyProbe();

  void set_mode(int mode) { mode_ = mode; }
  int mode() const;

  // Both open buffers in full in the frame of that cycle, env.cycle() + 2 at the earliest
  void read_open_buffers_at(uint64_t cycle) { open_reads_.insert(cycle); }
  void record(int storage, int unit, int entry, const uint32_t* value);
  void record_part(int storage, int unit, int entry, const uint32_t* value);

  std::map<uint64_t, ProbeFrame> frames;

 private:
  Env& env_;
  int mode_ = 0;
  std::set<uint64_t> open_reads_;
};

}  // namespace tb
