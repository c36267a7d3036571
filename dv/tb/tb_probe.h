// ============================================================================
// tb_probe.h : key storage read through the simulation models
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <map>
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
};

enum ProbeMode : int {
  kProbeStorage = 1,
  kProbePipe = 2,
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
  int mode() const { return mode_; }
  void record(int storage, int unit, int entry, const uint32_t* value);

  std::map<uint64_t, ProbeFrame> frames;

 private:
  Env& env_;
  int mode_ = 0;
};

}  // namespace tb
