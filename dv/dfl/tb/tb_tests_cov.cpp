// ============================================================================
// tb_tests_cov.cpp : DEFLATE tests for coverage holes
// ============================================================================

#include <cstdio>
#include <map>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Block type ties
// ============================================================================

enum Tie { kTieStoredFixed, kTieStoredDynamic, kTieFixedDynamic, kTies };

const char* const kTieNames[kTies] = {"stored and fixed", "stored and dynamic", "fixed and dynamic"};

// The tie of a block whose tied sizes are also the smallest, or kTies
int tie_of(const dfl::BlockPlan& plan) {
  const uint64_t stored = plan.stored_bits;
  const uint64_t fixed = plan.fixed_bits;
  const uint64_t dynamic = plan.dynamic_bits;
  if (stored == fixed && stored <= dynamic) return kTieStoredFixed;
  if (stored == dynamic && stored <= fixed) return kTieStoredDynamic;
  if (fixed == dynamic && fixed < stored) return kTieFixedDynamic;
  return kTies;
}

// Short inputs over a few byte ranges, where the three sizes lie close
std::vector<uint8_t> tie_candidate(Env& env, int range) {
  const size_t length = 20 + env.random() % 400;
  std::vector<uint8_t> bytes(length);
  for (uint8_t& byte : bytes) {
    switch (range) {
      case 0:
        byte = static_cast<uint8_t>(env.random());
        break;
      case 1:
        byte = static_cast<uint8_t>(144 + env.random() % 112);
        break;
      default:
        byte = static_cast<uint8_t>('a' + env.random() % 20);
        break;
    }
  }
  return bytes;
}

// BTYPE of the first block of a compressed stream
int first_btype(const std::vector<uint8_t>& stream) { return stream.empty() ? -1 : (stream[0] >> 1) & 3; }

// ============================================================================
// Match lengths
// ============================================================================

// Random bytes, then a copy of the first length of them after a random gap
std::vector<uint8_t> repeat_candidate(Env& env, size_t length) {
  std::vector<uint8_t> source = random_bytes(env.rng(), length + 16);
  std::vector<uint8_t> bytes = source;
  const std::vector<uint8_t> gap = random_bytes(env.rng(), 24 + env.random() % 40);
  bytes.insert(bytes.end(), gap.begin(), gap.end());
  bytes.insert(bytes.end(), source.begin(), source.begin() + static_cast<long>(length));
  const std::vector<uint8_t> tail = random_bytes(env.rng(), 16 + env.random() % 40);
  bytes.insert(bytes.end(), tail.begin(), tail.end());
  return bytes;
}

bool has_match_length(const std::vector<dfl::BlockTrace>& blocks, uint32_t length) {
  for (const dfl::BlockTrace& block : blocks) {
    for (const dfl::Sequence& sequence : block.sequences) {
      if (sequence.match_length == length) return true;
    }
  }
  return false;
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================

// One-block inputs whose sizes tie, found with the model. The stream must
// open with the type that the tie rule picks: stored over fixed and
// dynamic, fixed over dynamic.
TB_TEST(dfl_cov_block_ties) {
  const int wanted = 2;
  const int draws = 200000;
  int found[kTies] = {};
  std::map<int, int> expected_btype;

  for (int draw = 0; draw < draws; ++draw) {
    if (found[kTieStoredFixed] >= wanted && found[kTieStoredDynamic] >= wanted &&
        found[kTieFixedDynamic] >= wanted) {
      break;
    }
    const std::vector<uint8_t> input = tie_candidate(env, draw % 3);
    const std::vector<dfl::BlockTrace> blocks = dfl::compress_blocks(env.params(), input);
    if (blocks.size() != 1) continue;
    const int tie = tie_of(blocks.front().plan);
    if (tie == kTies || found[tie] >= wanted) continue;
    ++found[tie];
    expected_btype[env.compress(input)] = (tie == kTieFixedDynamic) ? 1 : 0;
  }
  for (int tie = 0; tie < kTies; ++tie) {
    if (found[tie] < wanted) env.fail("%d of %d inputs with a tie of %s found", found[tie], wanted, kTieNames[tie]);
  }

  env.run_until_idle();
  for (const auto& entry : expected_btype) {
    const int btype = first_btype(env.job(entry.first).out);
    if (btype != entry.second) env.fail("job %d: BTYPE %d, the tie rule gives %d", entry.first, btype, entry.second);
  }
}

// Matches at the edges of the split into pieces of 3 to 258 bytes: one whole
// piece, a rest of 259 or 260 sent as r - 3 and 3, and the same past a
// first piece of 258. The model's parse must hold the exact length.
TB_TEST(dfl_cov_match_lengths) {
  const uint32_t lengths[] = {258, 259, 260, 261, 516, 517, 518, 519};
  for (uint32_t length : lengths) {
    bool found = false;
    for (int draw = 0; draw < 20 && !found; ++draw) {
      const std::vector<uint8_t> input = repeat_candidate(env, length);
      if (!has_match_length(dfl::compress_blocks(env.params(), input), length)) continue;
      env.compress(input);
      found = true;
    }
    if (!found) env.fail("no input with a match of %u bytes in 20 draws", length);
  }
  env.run_until_idle();
}

}  // namespace tb
