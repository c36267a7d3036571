// ============================================================================
// tb_tests_zeroize.cpp : key storage read back after a zeroize
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <utility>
#include <vector>

#include "Vade_cte_top.h"
#include "ade_crypto.h"
#include "corpus.h"
#include "tb_data.h"
#include "tb_probe.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr int kZeroizeCycles = 16;  // the specification's bound
constexpr int kRoundKeys = 15;
constexpr int kPowers = 2;
constexpr int kPipeStages = 32;
constexpr int kLaneSets = 4;

using Block = std::array<uint32_t, 4>;

// ============================================================================
// Key material predicted from a load
// ============================================================================

// Byte i of a block sits in bits 8i to 8i+7, as on the key port
Block pack(const uint8_t* bytes) {
  Block block{};
  for (int i = 0; i < 16; ++i) block[i / 4] |= static_cast<uint32_t>(bytes[i]) << (8 * (i % 4));
  return block;
}

uint8_t reverse_bits(uint8_t value) {
  uint8_t result = 0;
  for (int bit = 0; bit < 8; ++bit) {
    if (value & (1u << bit)) result |= static_cast<uint8_t>(0x80u >> bit);
  }
  return result;
}

struct Material {
  ade::KeyLoad load;
  Block round_key[kRoundKeys] = {};
  Block power[kPowers] = {};  // GHASH bit order, index j holds H^(j+1)
  Block hash = {};
  Block key[2] = {};
  Block salt = {};
};

Material material_of(const ade::KeyLoad& load) {
  Material material;
  material.load = load;
  std::array<uint8_t, 32> key = load.key;
  if (!load.aes256) std::fill(key.begin() + 16, key.end(), 0);
  ade::Aes aes;
  aes.set_key(key.data(), load.aes256);
  for (int r = 0; r <= aes.rounds(); ++r) material.round_key[r] = pack(aes.round_keys() + 16 * r);

  const uint8_t zero[16] = {};
  uint8_t h[16];
  aes.encrypt(zero, h);
  material.hash = pack(h);
  uint8_t power[16];
  std::copy(h, h + 16, power);
  for (int j = 0; j < kPowers; ++j) {
    if (j > 0) ade::gf128_mul(power, h);
    uint8_t poly[16];
    for (int i = 0; i < 16; ++i) poly[i] = reverse_bits(power[i]);
    material.power[j] = pack(poly);
  }

  material.key[0] = pack(load.key.data());
  material.key[1] = pack(load.key.data() + 16);
  uint8_t salt[16] = {};
  std::copy(load.salt.begin(), load.salt.end(), salt);
  material.salt = pack(salt);
  return material;
}

std::vector<Block> blocks_of(const Material& material) {
  std::vector<Block> blocks(std::begin(material.round_key), std::end(material.round_key));
  blocks.insert(blocks.end(), std::begin(material.power), std::end(material.power));
  blocks.push_back(material.hash);
  blocks.push_back(material.key[0]);
  blocks.push_back(material.key[1]);
  blocks.push_back(material.salt);
  return blocks;
}

uint32_t rotate_right(uint32_t word, int bits) { return bits == 0 ? word : (word >> bits) | (word << (32 - bits)); }

// Every nonzero word in byte order, swapped, bit-reversed per byte and rotated by bytes
void add_words(std::set<uint32_t>& words, const Block& block) {
  for (uint32_t word : block) {
    if (word == 0) continue;
    uint32_t swapped = 0;
    uint32_t reversed = 0;
    for (int i = 0; i < 4; ++i) {
      const uint8_t byte = static_cast<uint8_t>(word >> (8 * i));
      swapped |= static_cast<uint32_t>(byte) << (8 * (3 - i));
      reversed |= static_cast<uint32_t>(reverse_bits(byte)) << (8 * i);
    }
    words.insert(swapped);
    words.insert(reversed);
    for (int bits = 0; bits < 32; bits += 8) words.insert(rotate_right(word, bits));
  }
}

// Values a register outside the slots may hold: zero or material of a loaded context
struct Allowed {
  std::set<Block> blocks;
  std::set<std::pair<uint32_t, uint32_t>> halves;
  std::set<uint32_t> words;

  void add(const Material& material) {
    for (const Block& block : blocks_of(material)) {
      blocks.insert(block);
      halves.insert({block[0], block[1]});
      halves.insert({block[2], block[3]});
      add_words(words, block);
    }
  }

  bool allows(const uint32_t* value, int count) const {
    if (std::all_of(value, value + count, [](uint32_t word) { return word == 0; })) return true;
    if (count == 4) return blocks.count(Block{value[0], value[1], value[2], value[3]}) != 0;
    if (count == 2) return halves.count({value[0], value[1]}) != 0;
    return words.count(value[0]) != 0;
  }
};

std::string hex(const uint32_t* value, int count) {
  std::string text;
  char word[12];
  for (int i = count - 1; i >= 0; --i) {
    std::snprintf(word, sizeof word, "%08x", value[i]);
    text += word;
  }
  return text;
}

// ============================================================================
// Registers outside the slots
// ============================================================================

struct Register {
  const char* name;
  int storage;
  int unit;
  int entry;
  int words;  // width read
  int chunk;  // words compared as one value with the allowed material
};

std::vector<Register> registers_of(const ProbeFrame& frame) {
  std::vector<Register> list = {
      {"key port key", kPortKey, 0, 0, 8, 4},
      {"key port salt", kPortSalt, 0, 0, 4, 4},
      {"expansion previous key", kExpansion, 0, 0, 4, 4},
      {"expansion current key", kExpansion, 0, 1, 4, 4},
      {"expansion last word", kExpansion, 0, 2, 1, 1},
      {"expansion mixed word", kExpansion, 0, 3, 1, 1},
      {"hash subkey", kHashSubkey, 0, 0, 4, 4},
      {"power base", kPowerSetup, 0, 0, 4, 4},
      {"power current", kPowerSetup, 0, 1, 4, 4},
      {"power accumulator", kPowerSetup, 0, 2, 4, 4},
      {"GHASH power operand", kPowerOperand, 0, 0, 4, 4},
  };
  static const char* const kRoundNames[kRoundKeys] = {
      "round-key read 0",  "round-key read 1",  "round-key read 2",  "round-key read 3",  "round-key read 4",
      "round-key read 5",  "round-key read 6",  "round-key read 7",  "round-key read 8",  "round-key read 9",
      "round-key read 10", "round-key read 11", "round-key read 12", "round-key read 13", "round-key read 14"};
  for (int r = 0; r < kRoundKeys; ++r) list.push_back({kRoundNames[r], kRoundKeyRead, r, 0, 4, 4});

  // A macro build has one output latch per 64-bit tile, a flop build one read register
  const bool tiles = frame.find(kRoundKeyLatch, 0, 1) != nullptr;
  for (int r = 0; r < kRoundKeys; ++r) {
    if (tiles) {
      list.push_back({"round-key cache latch", kRoundKeyLatch, r, 0, 2, 2});
      list.push_back({"round-key cache latch", kRoundKeyLatch, r, 1, 2, 2});
    } else {
      list.push_back({"round-key cache read register", kRoundKeyLatch, r, 0, 4, 4});
    }
  }
  for (int j = 0; j < kPowers; ++j) {
    if (tiles) {
      list.push_back({"power cache latch", kPowerLatch, j, 0, 2, 2});
      list.push_back({"power cache latch", kPowerLatch, j, 1, 2, 2});
    } else {
      list.push_back({"power cache read register", kPowerLatch, j, 0, 4, 4});
    }
  }
  return list;
}

// ============================================================================
// Salt and IV copies of jobs, GHASH multiplier stages
// ============================================================================

std::string copy_name(int storage, int unit) {
  static const char* const kCopies[kJobCopies] = {
      "packer record table IV",  "packer phase IV",          "packer item IV",
      "packer stage 2 IV",       "packer stage 2 counter",   "packer stage 3 IV",
      "packer stage 3 counter",  "packer request counter",   "open input salt",
      "open input IV",           "open issue queue counter", "open request counter",
      "control dispatch IV",     "compressor intake IV"};
  static const char* const kStages[6] = {"GHASH operand a", "GHASH operand b", "GHASH partial product 0",
                                         "GHASH partial product 1", "GHASH partial product 2",
                                         "GHASH partial product 3"};
  if (storage == kJobCopy && unit >= 0 && unit < kJobCopies) return kCopies[unit];
  if (storage == kGhashStage && unit >= 0 && unit < 6) return kStages[unit];
  return "storage " + std::to_string(storage) + "/" + std::to_string(unit);
}

constexpr int kCopyWords = 5;  // 160 bits of data in a tagged word

// ============================================================================
// Checks on one frame
// ============================================================================

class Reader {
 public:
  Reader(Env& env, KeyProbe& probe) : env_(env), probe_(probe) {}

  const ProbeFrame* frame(uint64_t cycle, const char* when) {
    auto found = probe_.frames.find(cycle);
    if (found == probe_.frames.end()) {
      env_.fail("zeroize readback: no probe frame for cycle %llu (%s)", static_cast<unsigned long long>(cycle), when);
      return nullptr;
    }
    return &found->second;
  }

  const ProbeValue* word(const ProbeFrame& frame, int storage, int unit, int entry) {
    const ProbeValue* value = frame.find(storage, unit, entry);
    if (!value) env_.fail("zeroize readback: the probe read no storage %d/%d/%d", storage, unit, entry);
    return value;
  }

  // First per-slot storage of ctx that is not zero, or an empty name
  std::string slot_nonzero(const ProbeFrame& frame, int ctx) {
    for (int r = 0; r < kRoundKeys; ++r) {
      const ProbeValue* value = word(frame, kRoundKeyCache, r, ctx);
      if (!value || !zero(*value, 4)) return "round-key cache " + std::to_string(r);
    }
    for (int j = 0; j < kPowers; ++j) {
      const ProbeValue* value = word(frame, kPowerCache, j, ctx);
      if (!value || !zero(*value, 4)) return "power cache " + std::to_string(j);
    }
    const ProbeValue* salt = word(frame, kContextSalt, 0, ctx);
    if (!salt || !zero(*salt, 3)) return "context salt";
    const ProbeValue* flags = word(frame, kKeyFlags, 0, ctx);
    if (!flags || ((*flags)[0] & 0x1f) != 0) return "key flags and state";
    return "";
  }

  void expect_slot_zero(const ProbeFrame& frame, int ctx, const char* when) {
    for (int r = 0; r < kRoundKeys; ++r) expect_zero(frame, kRoundKeyCache, r, ctx, 4, "round-key cache", when);
    for (int j = 0; j < kPowers; ++j) expect_zero(frame, kPowerCache, j, ctx, 4, "power cache", when);
    expect_zero(frame, kContextSalt, 0, ctx, 3, "context salt", when);
    const ProbeValue* flags = word(frame, kKeyFlags, 0, ctx);
    if (flags && ((*flags)[0] & 0x1f) != 0) {
      env_.fail("%s: context %d state and key flags read 0x%02x, expected EMPTY and clear", when, ctx, (*flags)[0] & 0x1f);
    }
  }

  // A loaded READY context holds exactly its predicted material
  void expect_slot_material(const ProbeFrame& frame, int ctx, const Material& material, const char* when) {
    for (int r = 0; r < kRoundKeys; ++r) {
      expect_block(frame, kRoundKeyCache, r, ctx, material.round_key[r], "round-key cache", when);
    }
    for (int j = 0; j < kPowers; ++j) expect_block(frame, kPowerCache, j, ctx, material.power[j], "power cache", when);
    expect_block(frame, kContextSalt, 0, ctx, material.salt, "context salt", when);
    const uint32_t size = material.load.aes256 ? 1 : 0;
    const uint32_t expected = 1u | (size << 1) | (size << 2) | (2u << 3);
    const ProbeValue* flags = word(frame, kKeyFlags, 0, ctx);
    if (flags && ((*flags)[0] & 0x1f) != expected) {
      env_.fail("%s: context %d state and key flags read 0x%02x, expected 0x%02x", when, ctx, (*flags)[0] & 0x1f, expected);
    }
  }

  void expect_unchanged(const ProbeFrame& now, const ProbeFrame& before, int ctx, const char* when) {
    const int contexts = env_.model().params().num_ctx;
    int changed = 0;
    for (int e = 0; e < contexts; ++e) {
      if (e == ctx) continue;
      auto same = [&](int storage, int unit, const char* name) {
        const ProbeValue* a = word(now, storage, unit, e);
        const ProbeValue* b = word(before, storage, unit, e);
        if (a && b && *a != *b && changed++ < 8) {
          env_.fail("%s: %s %d of context %d changed from %s to %s", when, name, unit, e, hex(b->data(), 4).c_str(),
                    hex(a->data(), 4).c_str());
        }
      };
      for (int r = 0; r < kRoundKeys; ++r) same(kRoundKeyCache, r, "round-key cache");
      for (int j = 0; j < kPowers; ++j) same(kPowerCache, j, "power cache");
      same(kContextSalt, 0, "context salt");
      same(kKeyFlags, 0, "key flags");
    }
  }

  // No register outside the slots holds a word of secret, and each reads zero or loaded material
  void expect_registers_clean(const ProbeFrame& frame, const std::set<uint32_t>& secret, const Allowed& allowed,
                              const char* when) {
    for (const Register& reg : registers_of(frame)) {
      const ProbeValue* value = word(frame, reg.storage, reg.unit, reg.entry);
      if (!value) continue;
      for (int i = 0; i < reg.words; ++i) {
        if ((*value)[i] != 0 && secret.count((*value)[i])) {
          env_.fail("%s: %s %d/%d holds 0x%08x, a word of the zeroized key material", when, reg.name, reg.unit,
                    reg.entry, (*value)[i]);
        }
      }
      for (int i = 0; i < reg.words; i += reg.chunk) {
        if (!allowed.allows(value->data() + i, reg.chunk)) {
          env_.fail("%s: %s %d/%d reads %s, neither zero nor material of a loaded context", when, reg.name, reg.unit,
                    reg.entry, hex(value->data() + i, reg.chunk).c_str());
        }
      }
    }
  }

  // Registers that held a word of secret in any frame before the cycle
  std::set<std::string> registers_holding(const std::set<uint32_t>& secret, uint64_t before) {
    std::set<std::string> names;
    for (const auto& entry : probe_.frames) {
      if (entry.first >= before) break;
      for (const Register& reg : registers_of(entry.second)) {
        const ProbeValue* value = entry.second.find(reg.storage, reg.unit, reg.entry);
        if (!value) continue;
        for (int i = 0; i < reg.words; ++i) {
          if ((*value)[i] != 0 && secret.count((*value)[i])) names.insert(reg.name);
        }
      }
    }
    return names;
  }

  // The tag mask and accumulators of every lane set of the context read zero
  void expect_lanes_clear(const ProbeFrame& frame, int ctx, const char* when) {
    for (int unit = 0; unit < kLaneSets; ++unit) {
      const ProbeValue* status = word(frame, kLaneSet, unit, 0);
      if (!status || static_cast<int>((*status)[0] & 0xffffff) != ctx) continue;
      const ProbeValue* mask = word(frame, kLaneSet, unit, 1);
      const ProbeValue* sums = word(frame, kLaneSet, unit, 2);
      if ((mask && !zero(*mask, 4)) || (sums && !zero(*sums, 8))) {
        env_.fail("%s: %s lane set %d of context %d keeps a tag mask or accumulator", when, unit < 2 ? "seal" : "open",
                  unit % 2, ctx);
      }
    }
  }

  // Copies tagged with a zeroized context read zero, and no copy holds a word of secret
  void expect_copies_clear(const ProbeFrame& frame, const std::set<int>& contexts, const std::set<uint32_t>& secret,
                           const char* when) {
    int read = 0;
    for (const auto& entry : frame.words) {
      const int storage = std::get<0>(entry.first);
      if (storage != kJobCopy && storage != kGhashStage) continue;
      ++read;
      const int unit = std::get<1>(entry.first);
      const int slot = std::get<2>(entry.first);
      const ProbeValue& value = entry.second;
      if (contexts.count(tagged_ctx(value)) && !zero(value, kCopyWords)) {
        env_.fail("%s: %s %d of context %d (%s) reads %s, expected zero", when, copy_name(storage, unit).c_str(), slot,
                  tagged_ctx(value), tagged_valid(value) ? "valid" : "not valid",
                  hex(value.data(), kCopyWords).c_str());
        continue;
      }
      for (int i = 0; i < kCopyWords; ++i) {
        if (value[i] != 0 && secret.count(value[i])) {
          env_.fail("%s: %s %d holds 0x%08x, a word of the zeroized key material", when,
                    copy_name(storage, unit).c_str(), slot, value[i]);
          break;
        }
      }
    }
    if (read == 0) env_.fail("%s: the probe read no salt or IV copy and no GHASH stage", when);
  }

  // Copies tagged with ctx that are not zero, by name
  std::string copies_held(const ProbeFrame& frame, int ctx) {
    std::string names;
    for (const auto& entry : frame.words) {
      const int storage = std::get<0>(entry.first);
      if (storage != kJobCopy && storage != kGhashStage) continue;
      if (tagged_ctx(entry.second) != ctx || zero(entry.second, kCopyWords)) continue;
      names += (names.empty() ? "" : ", ") + copy_name(storage, std::get<1>(entry.first));
    }
    return names.empty() ? "none" : names;
  }

  // Blocks of ctx in the AES pipeline that are valid and not killed. Seal
  // blocks enter on even cycles and open blocks on odd ones, so at any cycle
  // the two streams sit in stages of opposite parity.
  int live_blocks(const ProbeFrame& frame, int ctx, int* seal_blocks = nullptr, int* open_blocks = nullptr,
                  bool with_response = false) {
    int count = 0;
    int seal_parity = -1;
    std::vector<int> stages;
    for (int stage = 0; stage < kPipeStages - (with_response ? 0 : 1); ++stage) {
      const ProbeValue* value = frame.find(kPipeStage, 0, stage);
      if (!value) continue;
      const uint32_t bits = (*value)[0];
      const bool carries_stream = stage < 3 || stage % 2 == 0;
      if (((bits >> 24) & 1) && carries_stream && seal_parity < 0) {
        seal_parity = ((bits >> 26) & 1) ? stage % 2 : 1 - stage % 2;
      }
      if (((bits >> 24) & 3) == 1 && static_cast<int>(bits & 0xffffff) == ctx) {
        ++count;
        stages.push_back(stage);
      }
    }
    for (int stage : stages) {
      if (seal_parity < 0) break;
      if (stage % 2 == seal_parity && seal_blocks) ++*seal_blocks;
      if (stage % 2 != seal_parity && open_blocks) ++*open_blocks;
    }
    return count;
  }

  // Cycle of the zeroize broadcast of ctx among the frames, or 0
  uint64_t broadcast_cycle(int ctx) {
    for (const auto& entry : probe_.frames) {
      const ProbeValue* value = entry.second.find(kBroadcast, 0, 0);
      if (value && ((*value)[0] >> 24) & 1 && static_cast<int>((*value)[0] & 0xffffff) == ctx) return entry.first;
    }
    return 0;
  }

 private:
  static bool zero(const ProbeValue& value, int words) {
    return std::all_of(value.begin(), value.begin() + words, [](uint32_t word) { return word == 0; });
  }

  void expect_zero(const ProbeFrame& frame, int storage, int unit, int ctx, int words, const char* name,
                   const char* when) {
    const ProbeValue* value = word(frame, storage, unit, ctx);
    if (value && !zero(*value, words)) {
      env_.fail("%s: %s %d of context %d reads %s, expected zero", when, name, unit, ctx, hex(value->data(), words).c_str());
    }
  }

  void expect_block(const ProbeFrame& frame, int storage, int unit, int ctx, const Block& expected, const char* name,
                    const char* when) {
    const ProbeValue* value = word(frame, storage, unit, ctx);
    if (value && !std::equal(expected.begin(), expected.end(), value->begin())) {
      env_.fail("%s: %s %d of context %d reads %s, the model gives %s", when, name, unit, ctx,
                hex(value->data(), 4).c_str(), hex(expected.data(), 4).c_str());
    }
  }

  Env& env_;
  KeyProbe& probe_;
};

// ============================================================================
// Zeroize with every cycle read
// ============================================================================

struct Slots {
  std::map<int, Material> loaded;
  std::set<uint32_t> zeroized_words;  // of every zeroize so far
};

Allowed allowed_of(const Slots& slots, int except) {
  Allowed allowed;
  for (const auto& entry : slots.loaded) {
    if (entry.first != except) allowed.add(entry.second);
  }
  return allowed;
}

// Zeroize ctx through the register while the probe reads every cycle, and
// return the acceptance cycle, the cycle after the write handshake.
uint64_t zeroize_read(Env& env, KeyProbe& probe, int ctx, int cut_id) {
  probe.set_mode(kProbeStorage | kProbePipe);
  env.run_cycles(3);
  uint64_t aw = 0;
  uint64_t w = 0;
  env.sample_hook = [&env, &aw, &w]() {
    Vade_cte_top* top = env.dut();
    if (top->s_axil_awvalid && top->s_axil_awready && (top->s_axil_awaddr & 0xffc) == kRegZeroize) aw = env.cycle() + 1;
    if (top->s_axil_wvalid && top->s_axil_wready && (top->s_axil_wdata >> 31)) w = env.cycle() + 1;
  };
  env.zeroize(ctx, false, cut_id);
  env.sample_hook = nullptr;
  if (aw == 0 || w == 0) {
    env.fail("zeroize readback: no handshake of the ZEROIZE write seen");
    probe.set_mode(0);
    return 0;
  }
  const uint64_t accept = std::max(aw, w) + 1;
  env.run_until([&] { return env.cycle() >= accept + kZeroizeCycles + 2; }, 1000);
  probe.set_mode(0);
  env.run_cycles(2);
  return accept;
}

// Checks of one zeroize at acceptance, at the bound and on the frames between
void check_zeroize(Env& env, KeyProbe& probe, Slots& slots, int ctx, const std::vector<Material>& material,
                   bool ready_before, uint64_t accept, const char* what, bool read_copies) {
  Reader reader(env, probe);
  std::set<uint32_t> secret;
  for (const Material& item : material) {
    for (const Block& block : blocks_of(item)) add_words(secret, block);
  }
  slots.loaded.erase(ctx);
  slots.zeroized_words.insert(secret.begin(), secret.end());
  if (accept == 0) return;

  const ProbeFrame* before = reader.frame(accept - 1, what);
  const ProbeFrame* at_accept = reader.frame(accept, what);
  const ProbeFrame* bound = reader.frame(accept + kZeroizeCycles, what);
  if (!before || !at_accept || !bound) return;

  // A context loaded and READY holds its material up to the zeroize
  if (ready_before) reader.expect_slot_material(*before, ctx, material.back(), what);

  const uint64_t broadcast = reader.broadcast_cycle(ctx);
  if (broadcast != accept) {
    env.fail("%s: zeroize broadcast seen at %llu, the write was accepted at %llu", what,
             static_cast<unsigned long long>(broadcast), static_cast<unsigned long long>(accept));
  }

  // The bound
  char when[96];
  std::snprintf(when, sizeof when, "%s, acceptance + %d", what, kZeroizeCycles);
  reader.expect_slot_zero(*bound, ctx, when);
  reader.expect_unchanged(*bound, *before, ctx, when);
  reader.expect_registers_clean(*bound, secret, allowed_of(slots, ctx), when);
  reader.expect_lanes_clear(*bound, ctx, when);
  if (read_copies) {
    reader.expect_copies_clear(*bound, {ctx}, secret, when);
    std::printf("zeroize readback: %s, salt, IV and GHASH stage copies of context %d at acceptance: %s\n", what, ctx,
                reader.copies_held(*at_accept, ctx).c_str());
  }

  // From the cycle after acceptance no block of the context is live in the
  // core, so none reads its round keys after the clear or leaves unkilled
  for (uint64_t cycle = accept + 1; cycle <= accept + kZeroizeCycles; ++cycle) {
    const ProbeFrame* frame = reader.frame(cycle, what);
    if (frame && reader.live_blocks(*frame, ctx, nullptr, nullptr, true) != 0) {
      env.fail("%s: a block of context %d is live in the AES core %llu cycles after acceptance", what, ctx,
               static_cast<unsigned long long>(cycle - accept));
      break;
    }
  }

  // First cycle from which the slot reads zero
  uint64_t cleared = 0;
  for (uint64_t cycle = accept; cycle <= accept + kZeroizeCycles; ++cycle) {
    const ProbeFrame* frame = reader.frame(cycle, what);
    if (!frame) return;
    if (reader.slot_nonzero(*frame, ctx).empty()) {
      if (cleared == 0) cleared = cycle;
    } else {
      cleared = 0;
    }
  }
  const std::string held = reader.slot_nonzero(*before, ctx);
  std::set<std::string> registers = reader.registers_holding(secret, accept);
  std::string names;
  for (const std::string& name : registers) names += (names.empty() ? "" : ", ") + name;
  std::printf("zeroize readback: %s, context %d accepted at %llu, slot %s before, reads zero from +%lld\n", what, ctx,
              static_cast<unsigned long long>(accept), held.empty() ? "read zero" : "held material",
              cleared ? static_cast<long long>(cleared - accept) : -1LL);
  std::printf("zeroize readback: %s, registers seen holding its material before: %s\n", what,
              names.empty() ? "none" : names.c_str());
}

// The last frame read, or null
const ProbeFrame* last_frame(KeyProbe& probe) { return probe.frames.empty() ? nullptr : &probe.frames.rbegin()->second; }

// Poll CTX_STATE until every context has left LOADING and has no load pending
void wait_setups(Env& env, const std::map<int, Material>& loaded) {
  const bool polling = env.poll_completions;
  env.poll_completions = false;
  env.run_until([&] { return env.axi_idle(); }, 1000);
  for (const auto& entry : loaded) {
    env.reg_write(kRegCtxSel, static_cast<uint32_t>(entry.first));
    bool done = false;
    for (int i = 0; i < 2000 && !done; ++i) {
      const uint32_t state = env.reg_read(kRegCtxState);
      done = (state & 3) != 1 && ((state >> 5) & 1) == 0;
    }
    if (!done) env.fail("zeroize readback: context %d still in key setup", entry.first);
  }
  env.poll_completions = polling;
}

// A fresh frame of every storage
const ProbeFrame* read_now(Env& env, KeyProbe& probe) {
  probe.frames.clear();
  probe.set_mode(kProbeStorage | kProbePipe);
  env.run_cycles(3);
  probe.set_mode(0);
  env.run_cycles(1);
  const ProbeFrame* frame = last_frame(probe);
  if (!frame) env.fail("zeroize readback: the probe read nothing (is ade_key_probe built in?)");
  return frame;
}

std::vector<uint8_t> open_record(Env& env, const ade::KeyLoad& key, size_t length, uint64_t seq) {
  return valid_record(key, key.ctx, length, 0x00, random_bytes(env.rng(), length), 64, seq);
}

// ============================================================================
// Zeroize under traffic, in key setup and while idle
// ============================================================================

void zeroize_readback(Env& env, bool read_copies) {
  const ade::Params& params = env.model().params();
  KeyProbe probe(env);
  Reader reader(env, probe);
  Slots slots;

  // Four contexts with both key sizes
  const bool small = params.num_ctx < 64;
  const int busy = small ? 1 : 22;   // zeroized under seal and open traffic
  const int setup = small ? 2 : 41;  // zeroized during key setup
  const int idle = small ? 3 : 9;    // zeroized while loaded and idle
  const int kept = small ? 0 : 63;   // never zeroized
  const size_t seal_length = std::min<size_t>(12000, static_cast<size_t>(params.max_record) - 64);
  const size_t open_length = std::min<size_t>(6000, static_cast<size_t>(params.max_record) / 2);

  const ade::KeyLoad loads[] = {random_key(env, busy, true), random_key(env, setup, false),
                                random_key(env, idle, false), random_key(env, kept, true)};
  for (const ade::KeyLoad& load : loads) {
    env.load_key(load);
    slots.loaded[load.ctx] = material_of(load);
  }
  if (!env.run_until_idle()) return;
  wait_setups(env, slots.loaded);

  // Every loaded slot holds its predicted material and every other slot reads zero
  const ProbeFrame* start = read_now(env, probe);
  if (!start) return;
  for (int ctx = 0; ctx < params.num_ctx; ++ctx) {
    if (slots.loaded.count(ctx)) {
      reader.expect_slot_material(*start, ctx, slots.loaded[ctx], "after the loads");
    } else {
      reader.expect_slot_zero(*start, ctx, "after the loads");
    }
  }
  reader.expect_registers_clean(*start, {}, allowed_of(slots, -1), "after the loads");

  // ==========================================================================
  // Seal and open traffic with blocks of the context in the AES pipeline
  // ==========================================================================

  {
    const Material material = slots.loaded[busy];
    // Only this context runs at the zeroize, so the read registers and
    // latches last held its keys
    env.in_valid_probability = 0.9;
    env.seal(kept, ade::corpus_text(env.rng()(), seal_length / 2), 1);
    env.open(setup, open_record(env, loads[1], open_length / 2, 3));
    const int cut = env.seal(busy, random_bytes(env.rng(), seal_length), 0);
    env.run_until([&] { return env.out_packet_id(true) == cut; }, 400000);
    const int opening = env.open(busy, open_record(env, loads[0], open_length, 17));
    env.run_until([&] { return env.in_packet_id(false) == opening && env.in_packet_beat(false) >= 4; }, 100000);

    probe.frames.clear();
    probe.set_mode(kProbePipe);
    env.run_until([&] {
      const ProbeFrame* frame = last_frame(probe);
      return frame && reader.live_blocks(*frame, busy) > 0;
    }, 2000);
    const bool cutting = env.out_packet_id(true) == cut;
    const bool opening_now = env.in_packet_id(false) == opening;
    probe.frames.clear();
    const uint64_t accept = zeroize_read(env, probe, busy, cutting ? cut : -1);
    if (const ProbeFrame* frame = accept ? reader.frame(accept, "traffic") : nullptr) {
      int seal_blocks = 0;
      int open_blocks = 0;
      const int live = reader.live_blocks(*frame, busy, &seal_blocks, &open_blocks);
      std::printf("zeroize readback: traffic, %d blocks of context %d in the AES pipeline at acceptance "
                  "(%d seal, %d open), seal %s, open %s\n",
                  live, busy, seal_blocks, open_blocks, cutting ? "in its output" : "done",
                  opening_now ? "in its input" : "past its input");
      if (live == 0) env.fail("traffic: no block of context %d in the AES pipeline at acceptance", busy);
    }
    check_zeroize(env, probe, slots, busy, {material}, true, accept, "traffic", read_copies);
    env.open(kept, open_record(env, loads[3], open_length / 2, 5));
    if (!env.run_until_idle()) return;
  }

  // ==========================================================================
  // Key setup, stopped in the expansion and in the power computation
  // ==========================================================================

  for (int phase = 0; phase < 2; ++phase) {
    const char* what = phase == 0 ? "setup, expansion" : "setup, powers";
    std::vector<Material> material;
    if (slots.loaded.count(setup)) material.push_back(slots.loaded[setup]);
    const ade::KeyLoad load = random_key(env, setup, phase == 0);
    material.push_back(material_of(load));

    // Seals of another context keep the pipeline busy
    env.seal(kept, ade::corpus_text(env.rng()(), seal_length / 4), 0);
    probe.frames.clear();
    probe.set_mode(kProbeStorage | kProbePipe);
    env.load_key(load);
    auto in_phase = [&](const ProbeFrame& frame) {
      const ProbeValue* expansion = frame.find(kSetupState, 0, 0);
      const ProbeValue* powers = frame.find(kSetupState, 1, 0);
      if (!expansion || !powers) return false;
      if (phase == 0) {
        return (((*expansion)[0] >> 24) & 1) && static_cast<int>((*expansion)[0] & 0xffffff) == setup &&
               (((*expansion)[0] >> 26) & 0xf) <= 3;
      }
      return (((*powers)[0] >> 24) & 0x3f) != 0 && static_cast<int>((*powers)[0] & 0xffffff) == setup;
    };
    env.run_until([&] {
      const ProbeFrame* frame = last_frame(probe);
      return frame && in_phase(*frame);
    }, 20000);
    const uint64_t accept = zeroize_read(env, probe, setup, -1);
    if (const ProbeFrame* frame = accept ? reader.frame(accept, what) : nullptr) {
      if (!in_phase(*frame) && phase == 1) env.fail("%s: the power computation of context %d had ended at acceptance", what, setup);
      const ProbeValue* expansion = frame->find(kSetupState, 0, 0);
      if (phase == 0 && !(expansion && (((*expansion)[0] >> 24) & 1))) {
        env.fail("%s: the key expansion of context %d was not running at acceptance", what, setup);
      }
      if (expansion) {
        std::printf("zeroize readback: %s, expansion step %u at acceptance\n", what, ((*expansion)[0] >> 26) & 0xf);
      }
    }
    check_zeroize(env, probe, slots, setup, material, false, accept, what, read_copies);
    if (!env.run_until_idle()) return;
  }

  // ==========================================================================
  // Loaded and idle, while another context runs
  // ==========================================================================

  {
    const Material material = slots.loaded[idle];
    env.seal(kept, ade::corpus_text(env.rng()(), seal_length / 2), 2);
    env.open(kept, open_record(env, loads[3], open_length / 2, 9));
    probe.frames.clear();
    probe.set_mode(kProbePipe);
    env.run_until([&] {
      const ProbeFrame* frame = last_frame(probe);
      return frame && reader.live_blocks(*frame, kept) > 2;
    }, 100000);
    probe.frames.clear();
    const uint64_t accept = zeroize_read(env, probe, idle, -1);
    if (const ProbeFrame* frame = accept ? reader.frame(accept, "idle") : nullptr) {
      if (reader.live_blocks(*frame, idle) != 0) env.fail("idle: blocks of context %d in the AES pipeline", idle);
      std::printf("zeroize readback: idle, %d blocks of context %d in the AES pipeline at acceptance\n",
                  reader.live_blocks(*frame, kept), kept);
    }
    check_zeroize(env, probe, slots, idle, {material}, true, accept, "idle", read_copies);
    if (!env.run_until_idle()) return;
  }

  // ==========================================================================
  // Long after, with traffic drained
  // ==========================================================================

  const ProbeFrame* end = read_now(env, probe);
  if (!end) return;
  for (int ctx = 0; ctx < params.num_ctx; ++ctx) {
    if (slots.loaded.count(ctx)) {
      reader.expect_slot_material(*end, ctx, slots.loaded[ctx], "at the end");
    } else {
      reader.expect_slot_zero(*end, ctx, "at the end");
    }
  }
  reader.expect_registers_clean(*end, slots.zeroized_words, allowed_of(slots, -1), "at the end");
  for (int ctx : {busy, setup, idle}) reader.expect_lanes_clear(*end, ctx, "at the end");
  if (read_copies) reader.expect_copies_clear(*end, {busy, setup, idle}, slots.zeroized_words, "at the end");

  // The kept context still seals and opens
  env.seal(kept, ade::corpus_text(env.rng()(), 500), 0);
  env.open(kept, open_record(env, loads[3], 300, 31));
  env.run_until_idle();
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================

// Key storage, key registers, lane sets and the AES pipeline
TB_TEST(zeroize_readback) { zeroize_readback(env, false); }

// The same, and the salt and IV copies of jobs and the GHASH multiplier stages
TB_TEST(zeroize_job_copies) { zeroize_readback(env, true); }

}  // namespace tb
