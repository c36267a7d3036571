// ============================================================================
// tb_probe.cpp : DPI side of the key storage probe
// ============================================================================

#include "tb_probe.h"

#include "svdpi.h"
#include "tb_env.h"

namespace tb {

namespace {

KeyProbe* active_probe = nullptr;

}  // namespace

KeyProbe::KeyProbe(Env& env) : env_(env) { active_probe = this; }

KeyProbe::~KeyProbe() {
  if (active_probe == this) active_probe = nullptr;
}

// Called at the rising edge, for the frame two cycles on
int KeyProbe::mode() const {
  return mode_ | (open_reads_.count(env_.cycle() + 2) ? static_cast<int>(kProbeOpenDump) : 0);
}

// Called at the falling edge, before the cycle counter moves on
void KeyProbe::record(int storage, int unit, int entry, const uint32_t* value) {
  ProbeValue& word = frames[env_.cycle() + 1].words[ProbeKey(storage, unit, entry)];
  for (size_t i = 0; i < word.size(); ++i) word[i] = value[i];
}

// Tiles of one word arrive one by one, each shifted to its place
void KeyProbe::record_part(int storage, int unit, int entry, const uint32_t* value) {
  ProbeValue& word = frames[env_.cycle() + 1].words[ProbeKey(storage, unit, entry)];
  for (size_t i = 0; i < word.size(); ++i) word[i] |= value[i];
}

}  // namespace tb

// ============================================================================
// DPI imports of ade_key_probe
// ============================================================================

extern "C" int ade_probe_mode() { return tb::active_probe ? tb::active_probe->mode() : 0; }

extern "C" void ade_probe_word(int storage, int unit_index, int entry, const svBitVecVal* value) {
  if (tb::active_probe) tb::active_probe->record(storage, unit_index, entry, value);
}

extern "C" void ade_probe_part(int storage, int unit_index, int entry, const svBitVecVal* value) {
  if (tb::active_probe) tb::active_probe->record_part(storage, unit_index, entry, value);
}
