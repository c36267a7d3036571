// ============================================================================
// tb_dfl_tree.cpp : tree builder unit testbench
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_dfl_tree.h"
#include "ade_dfl_model.h"
#include "unit_known.h"
#include "verilated.h"

#ifndef ADE_DFL_BLOCK_LOG
#define ADE_DFL_BLOCK_LOG 14
#endif

// ============================================================================
// Constants
// ============================================================================

static const int kLitlen = 286;
static const int kDist = 30;
static const int kClen = 19;
static const int kHeaderMax = 1 + kClen + kLitlen + kDist;
static const int kCountBits = ADE_DFL_BLOCK_LOG + 1;
static const uint32_t kBlockBytes = 1u << ADE_DFL_BLOCK_LOG;
static const uint32_t kSeqMax = kBlockBytes / 8 + 1;
static const uint64_t kBudget = 1536;
static const uint64_t kIdleLimit = 20000;

static const int kLengthBase[29] = {3,  4,  5,  6,  7,  8,  9,  10, 11,  13,  15,  17,  19,  23, 27,
                                    31, 35, 43, 51, 59, 67, 83, 99, 115, 131, 163, 195, 227, 258};
static const int kLengthExtra[29] = {0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2,
                                     2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5, 5, 0};

enum Table { TBL_LITLEN = 0, TBL_DIST = 1, TBL_HEADER = 2 };

typedef std::vector<uint32_t> Counts;

// ============================================================================
// Independent figures for coverage
// ============================================================================

// Deepest leaf of the unlimited two-queue Huffman tree, 0 for fewer than two
// used symbols
static int tree_depth(const Counts& counts) {
  std::vector<int> order;
  for (int s = 0; s < (int)counts.size(); s++)
    if (counts[s]) order.push_back(s);
  if (order.size() < 2) return 0;
  std::stable_sort(order.begin(), order.end(),
                   [&](int a, int b) { return counts[a] < counts[b]; });
  struct Node {
    uint64_t weight;
    int depth;
  };
  std::deque<Node> leaves, nodes;
  for (int s : order) leaves.push_back({counts[s], 0});
  auto take = [&]() {
    Node node;
    if (!leaves.empty() && (nodes.empty() || leaves.front().weight <= nodes.front().weight)) {
      node = leaves.front();
      leaves.pop_front();
    } else {
      node = nodes.front();
      nodes.pop_front();
    }
    return node;
  };
  while (leaves.size() + nodes.size() > 1) {
    Node a = take();
    Node b = take();
    nodes.push_back({a.weight + b.weight, std::max(a.depth, b.depth) + 1});
  }
  return nodes.front().depth;
}

// Leaf counts per length, deeper leaves counted at the limit, and the
// overflow of the two-queue tree, with the used symbols in sorted order
struct LimitStart {
  std::vector<int> order;
  std::vector<int> bl_count;
  int overflow = 0;
};

static LimitStart limit_start(const Counts& counts, int limit) {
  LimitStart start;
  start.bl_count.assign(limit + 1, 0);
  std::vector<int>& order = start.order;
  for (int s = 0; s < (int)counts.size(); s++)
    if (counts[s]) order.push_back(s);
  if (order.size() < 2) return start;
  std::stable_sort(order.begin(), order.end(),
                   [&](int a, int b) { return counts[a] < counts[b]; });

  // Two-queue tree; nodes 0..n-1 are the sorted leaves
  int leaves = order.size();
  std::vector<uint64_t> weight;
  std::vector<int> parent(leaves, -1);
  for (int s : order) weight.push_back(counts[s]);
  size_t leaf = 0, node = leaves;
  auto take = [&]() {
    bool use_leaf = leaf < (size_t)leaves && (node >= weight.size() || weight[leaf] <= weight[node]);
    return use_leaf ? int(leaf++) : int(node++);
  };
  while ((leaves - leaf) + (weight.size() - node) > 1) {
    int a = take();
    int b = take();
    parent.push_back(-1);
    parent[a] = parent[b] = weight.size();
    weight.push_back(weight[a] + weight[b]);
  }

  std::vector<int> depth(weight.size(), 0);
  for (int n = weight.size() - 2; n >= 0; n--) depth[n] = depth[parent[n]] + 1;
  for (size_t n = 0; n + 1 < weight.size(); n++) {
    if (depth[n] > limit) start.overflow++;
    if ((int)n < leaves) start.bl_count[std::min(depth[n], limit)]++;
  }
  return start;
}

// Code lengths by the steps of the specification, written apart from the
// model so that the two can be held against each other
static std::vector<uint8_t> spec_lengths(const Counts& counts, int limit) {
  int size = counts.size();
  std::vector<uint8_t> lengths(size, 0);
  LimitStart start = limit_start(counts, limit);
  const std::vector<int>& order = start.order;
  if (order.size() < 2) {
    int other = (order.empty() || order[0] != 0) ? 0 : 1;
    if (order.empty()) {
      lengths[0] = lengths[1] = 1;
    } else {
      lengths[order[0]] = 1;
      lengths[other] = 1;
    }
    return lengths;
  }
  std::vector<int>& bl_count = start.bl_count;
  int overflow = start.overflow;
  while (overflow > 0) {
    int k = limit - 1;
    while (bl_count[k] == 0) k--;
    bl_count[k]--;
    bl_count[k + 1] += 2;
    bl_count[limit]--;
    overflow -= 2;
  }
  size_t at = 0;
  for (int length = limit; length >= 1; length--)
    for (int i = 0; i < bl_count[length]; i++) lengths[order[at++]] = length;
  return lengths;
}

// Cycles of the builder's length-limit phase, the last one included. Steps
// at LIMIT-1 go together, and a step at LIMIT-2 takes up to two more.
static int limit_cycles(const Counts& counts, int limit) {
  LimitStart start = limit_start(counts, limit);
  if (start.order.size() < 2) return 0;
  std::vector<int>& bl = start.bl_count;
  int overflow = start.overflow;
  int cycles = 1;
  while (overflow > 0) {
    int k = limit - 1;
    while (k > 0 && bl[k] == 0) k--;
    if (k == 0) break;
    int drop;
    if (k == limit - 1) {
      int steps = std::min(bl[k], (overflow + 1) / 2);
      bl[k] -= steps;
      bl[limit] += steps;
      drop = 2 * steps;
    } else if (k == limit - 2) {
      int follow = overflow > 4 ? 2 : overflow > 2 ? 1 : 0;
      bl[k]--;
      bl[k + 1] += 2 - follow;
      bl[limit] += follow - 1;
      drop = 2 * (1 + follow);
    } else {
      bl[k]--;
      bl[k + 1] += 2;
      bl[limit]--;
      drop = 2;
    }
    overflow = overflow > drop ? overflow - drop : 0;
    cycles++;
  }
  return cycles;
}

// Code-length symbol counts of the run-length coding of both length lists
static Counts clen_counts(const std::vector<uint8_t>& litlen_len, const std::vector<uint8_t>& dist_len) {
  int hlit = 257, hdist = 1;
  for (int s = 0; s < kLitlen; s++)
    if (litlen_len[s]) hlit = std::max(hlit, s + 1);
  for (int s = 0; s < kDist; s++)
    if (dist_len[s]) hdist = std::max(hdist, s + 1);
  std::vector<int> joined(litlen_len.begin(), litlen_len.begin() + hlit);
  joined.insert(joined.end(), dist_len.begin(), dist_len.begin() + hdist);
  Counts counts(kClen, 0);
  size_t i = 0;
  while (i < joined.size()) {
    int value = joined[i];
    size_t run = 1;
    while (i + run < joined.size() && joined[i + run] == value) run++;
    i += run;
    if (value == 0) {
      while (run >= 11) {
        counts[18]++;
        run -= std::min<size_t>(run, 138);
      }
      if (run >= 3) {
        counts[17]++;
        run = 0;
      }
      counts[0] += run;
    } else {
      counts[value]++;
      run--;
      while (run >= 3) {
        counts[16]++;
        run -= std::min<size_t>(run, 6);
      }
      counts[value] += run;
    }
  }
  return counts;
}

// ============================================================================
// Blocks
// ============================================================================

struct Block {
  std::string kind;
  Counts litlen = Counts(kLitlen, 0);
  Counts dist = Counts(kDist, 0);
  uint32_t bytes = 0;
  uint32_t seq_count = 1;
  bool final_blk = false;
  bool abort = false;
  int buffer = 0;

  // Expected
  int bit_pos = 0;
  dfl::BlockPlan plan;
  bool overflow_litlen = false;
  bool overflow_dist = false;
  bool overflow_clen = false;
  bool model_agrees = true;
  int limit_expected[3] = {0, 0, 0};

  // Seen
  uint64_t accept_cycle = 0;
  int limit_seen[3] = {0, 0, 0};
  uint64_t cycles = 0;
  bool timed = false;
};

class Generator {
 public:
  explicit Generator(uint64_t seed) : rng_(seed) {}

  uint32_t below(uint32_t limit) { return limit ? rng_() % limit : 0; }
  double unit() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  // Index drawn with weight 1 / (rank + 1)^exponent over a shuffled order
  std::vector<double> zipf(int size, double exponent) {
    std::vector<double> weights(size);
    for (int i = 0; i < size; i++) weights[i] = 1.0 / std::pow(i + 1.0, exponent);
    std::shuffle(weights.begin(), weights.end(), rng_);
    return weights;
  }

  int pick(const std::vector<double>& weights) {
    return std::discrete_distribution<int>(weights.begin(), weights.end())(rng_);
  }

  // Literals and matches that fill bytes, drawn from skewed alphabets
  Block skewed(uint32_t bytes, double literal_share, int literal_kinds, double exponent) {
    Block block;
    block.kind = "skewed";
    block.bytes = bytes;
    uint32_t literals = bytes * literal_share;
    std::vector<double> lit_weights = zipf(256, exponent);
    for (int s = literal_kinds; s < 256; s++) lit_weights[s] = 0;
    if (literal_kinds < 256) std::shuffle(lit_weights.begin(), lit_weights.end(), rng_);
    std::vector<double> len_weights = zipf(29, exponent);
    std::vector<double> dist_weights = zipf(kDist, 0.5 + exponent / 2);
    uint32_t rest = bytes - literals;
    uint32_t pieces = 0;
    while (rest >= 3 && pieces + 1 < kSeqMax) {
      int index = pick(len_weights);
      uint32_t length = kLengthBase[index] + below(1u << kLengthExtra[index]);
      if (length > rest) break;
      if (rest - length > 0 && rest - length < 3) continue;
      block.litlen[257 + index]++;
      block.dist[pick(dist_weights)]++;
      rest -= length;
      pieces++;
    }
    literals += rest;
    for (uint32_t i = 0; i < literals; i++) block.litlen[pick(lit_weights)]++;
    block.seq_count = std::min<uint32_t>(kSeqMax, pieces + 1);
    return block;
  }

  Block random_data(uint32_t bytes) {
    Block block;
    block.kind = "random";
    block.bytes = bytes;
    for (uint32_t i = 0; i < bytes; i++) block.litlen[rng_() & 255]++;
    return block;
  }

  // Matches of the shortest length only, with distance counts as given
  Block with_pieces(const Counts& dist, const Counts& literal_counts, const char* kind) {
    Block block;
    block.kind = kind;
    block.dist = dist;
    uint32_t pieces = 0;
    for (uint32_t count : dist) pieces += count;
    uint32_t bytes = 0;
    for (int s = 0; s < 256; s++) {
      block.litlen[s] = literal_counts[s];
      bytes += literal_counts[s];
    }
    // Spread the pieces over every length symbol, the rest on symbol 257
    for (int index = 0; index < 29 && pieces; index++) {
      block.litlen[257 + index]++;
      bytes += kLengthBase[index];
      pieces--;
    }
    block.litlen[257] += pieces;
    bytes += 3 * pieces;
    block.bytes = bytes;
    block.seq_count = std::min<uint32_t>(kSeqMax, 1 + pieces);
    return block;
  }

  // A complete random code over literals and end of block; the counts are
  // powers of two, so the Huffman lengths are the drawn ones
  Block dyadic(int max_len, double deep_bias) {
    std::vector<int> leaves = {0};
    int used = 2 + below(200);
    while ((int)leaves.size() < used) {
      int index;
      if (unit() < deep_bias) {
        index = std::max_element(leaves.begin(), leaves.end()) - leaves.begin();
      } else {
        index = below(leaves.size());
      }
      if (leaves[index] >= max_len) {
        index = std::min_element(leaves.begin(), leaves.end()) - leaves.begin();
        if (leaves[index] >= max_len) break;
      }
      int depth = leaves[index] + 1;
      leaves[index] = depth;
      leaves.push_back(depth);
    }
    std::sort(leaves.begin(), leaves.end());
    Block block;
    block.kind = "dyadic";
    std::vector<int> symbols(256);
    for (int s = 0; s < 256; s++) symbols[s] = s;
    std::shuffle(symbols.begin(), symbols.end(), rng_);
    // The deepest leaf is end of block
    int deepest = leaves.back();
    leaves.pop_back();
    block.litlen[256] = 1;
    uint32_t scale = deepest;
    for (size_t i = 0; i < leaves.size() && i < 256; i++) {
      uint32_t count = 1u << (scale - leaves[i]);
      block.litlen[symbols[i]] = count;
      block.bytes += count;
    }
    return block;
  }

  std::mt19937_64& rng() { return rng_; }

 private:
  std::mt19937_64 rng_;
};

// A Fibonacci run from 1 and second (times scale) on terms symbols drawn from
// the first span, and fill on every other symbol of the span
static Counts fibonacci_counts(int size, int terms, std::mt19937_64& rng, uint32_t fill, int span,
                               uint32_t second, uint32_t scale = 1) {
  Counts counts(size, 0);
  std::vector<int> order(span);
  for (int i = 0; i < span; i++) {
    order[i] = i;
    counts[i] = fill;
  }
  std::shuffle(order.begin(), order.end(), rng);
  uint32_t a = 1, b = second;
  for (int i = 0; i < terms && i < span; i++) {
    counts[order[i]] = a * scale;
    uint32_t next = a + b;
    a = b;
    b = next;
  }
  return counts;
}

// Counts of 1 on flat symbols under a chain of further symbols. Each chain
// count is the least that keeps the chain, since equal counts pair leaves
// first, so the flat part sits as deep as the count total allows.
static Counts flat_chain_counts(int flat, int chain) {
  Counts counts(flat, 1);
  std::deque<uint32_t> leaves(flat, 1), nodes;
  uint32_t larger = 1;
  auto take = [&]() {
    std::deque<uint32_t>& from = !leaves.empty() && (nodes.empty() || leaves.front() <= nodes.front()) ? leaves : nodes;
    uint32_t value = from.front();
    from.pop_front();
    return value;
  };
  while (leaves.size() + nodes.size() > 1) {
    uint32_t a = take();
    uint32_t b = take();
    larger = std::max(a, b);
    nodes.push_back(a + b);
  }
  uint32_t below = flat, node = flat, count = larger + 1;
  for (int i = 0; i < chain; i++) {
    if (i > 0) count = std::max(count, below + 1);
    counts.push_back(count);
    below = node;
    node += count;
  }
  return counts;
}

// The flat and chain counts with the most length-limit cycles of the
// literal/length builder in a full block of literals
static Block limit_litlen_block(std::mt19937_64& rng, std::string& detail) {
  int best_flat = 0, best_chain = 0, best_cycles = 0, best_overflow = 0;
  for (int chain = 1; chain <= 24; chain++) {
    for (int flat = 2; flat - 1 + chain <= 256; flat++) {
      Counts counts = flat_chain_counts(flat, chain);
      uint64_t total = 0;
      for (uint32_t count : counts) total += count;
      if (total > kBlockBytes + 1) break;
      int cycles = limit_cycles(counts, 15);
      int overflow = limit_start(counts, 15).overflow;
      if (std::make_pair(cycles, overflow) > std::make_pair(best_cycles, best_overflow)) {
        best_flat = flat;
        best_chain = chain;
        best_cycles = cycles;
        best_overflow = overflow;
      }
    }
  }

  // End of block is one of the flat symbols, literals are all the others
  Counts counts = flat_chain_counts(best_flat, best_chain);
  std::vector<int> symbols(256);
  for (int s = 0; s < 256; s++) symbols[s] = s;
  std::shuffle(symbols.begin(), symbols.end(), rng);
  Block block;
  block.kind = "limit_litlen";
  block.litlen[256] = 1;
  for (size_t i = 1; i < counts.size(); i++) {
    block.litlen[symbols[i - 1]] = counts[i];
    block.bytes += counts[i];
  }
  detail = "flat " + std::to_string(best_flat) + " chain " + std::to_string(best_chain) + ", count total " +
           std::to_string(block.bytes + 1) + ", overflow " + std::to_string(best_overflow) +
           ", limit cycles " + std::to_string(best_cycles);
  return block;
}

// ============================================================================
// Stimulus
// ============================================================================

// Jobs of blocks, each job ending with a final block or an abort
static std::vector<Block> make_blocks(uint64_t seed, std::vector<Block>& directed) {
  Generator gen(seed);
  std::vector<Block> blocks;
  auto job = [&](std::vector<Block> list, bool abort_end) {
    for (size_t i = 0; i < list.size(); i++) {
      list[i].final_blk = !abort_end && i + 1 == list.size();
      blocks.push_back(list[i]);
    }
    if (abort_end) {
      Block abort;
      abort.kind = "abort";
      abort.abort = true;
      abort.bytes = gen.below(kBlockBytes);
      blocks.push_back(abort);
    }
  };

  // Directed blocks, one job each and one job of all
  for (Block& block : directed) job({block}, false);
  job(directed, false);

  // Random jobs of mixed blocks
  for (int j = 0; j < 40; j++) {
    std::vector<Block> list;
    int count = 1 + gen.below(5);
    for (int i = 0; i < count; i++) {
      uint32_t choice = gen.below(10);
      uint32_t bytes = i + 1 < count ? kBlockBytes : 1 + gen.below(kBlockBytes);
      if (choice < 2) {
        list.push_back(gen.random_data(bytes));
      } else if (choice < 4) {
        Block small = gen.skewed(1 + gen.below(60), 0.8, 1 + gen.below(20), 1.0);
        list.push_back(small);
      } else {
        list.push_back(gen.skewed(bytes, 0.2 + 0.8 * gen.unit(), 1 + gen.below(256),
                                  0.3 + 2.0 * gen.unit()));
      }
    }
    job(list, gen.below(6) == 0);
  }

  // Blocks whose type follows the bit position: after a block that leaves
  // the position there, after an abort and after a final block
  Generator pick(seed ^ 0xB17);
  int sensitive = 0;
  for (int tries = 0; tries < 20000 && sensitive < 12; tries++) {
    Block prefix = pick.skewed(1 + pick.below(12), 1.0, 1 + pick.below(6), 1.0);
    prefix.litlen[256] = 1;
    dfl::BlockPlan first = dfl::plan_block(prefix.litlen, prefix.dist, prefix.bytes, 0);
    uint64_t bits = first.btype == 0 ? first.stored_bits : first.btype == 1 ? first.fixed_bits : first.dynamic_bits;
    int bit_pos = bits % 8;
    Block block;
    block.kind = "bit_position";
    block.bytes = 20 + pick.below(20);
    for (uint32_t i = 0; i < block.bytes; i++) block.litlen[144 + pick.below(112)]++;
    block.litlen[256] = 1;
    int at_zero = dfl::plan_block(block.litlen, block.dist, block.bytes, 0).btype;
    int at_pos = dfl::plan_block(block.litlen, block.dist, block.bytes, bit_pos).btype;
    if (at_zero == at_pos) continue;
    prefix.kind = "bit_prefix";
    switch (sensitive++ % 3) {
      case 0:
        job({prefix, block}, false);
        break;
      case 1:
        job({prefix}, true);
        job({block}, false);
        break;
      default:
        job({prefix}, false);
        job({block}, false);
        break;
    }
  }

  // Aborts alone and back to back
  job({}, true);
  job({}, true);
  job({gen.skewed(100, 0.5, 10, 1.0)}, true);
  return blocks;
}

static std::vector<Block> directed_blocks(uint64_t seed) {
  Generator gen(seed ^ 0x5EED);
  std::vector<Block> list;

  // One used symbol, and none at all besides end of block
  Block empty;
  empty.kind = "eob_only";
  list.push_back(empty);
  Block one;
  one.kind = "one_literal";
  one.litlen['a'] = kBlockBytes;
  one.bytes = kBlockBytes;
  list.push_back(one);
  Block one_match = gen.with_pieces(Counts(kDist, 0), Counts(256, 0), "one_match");
  one_match.dist[7] = 1;
  one_match.litlen.assign(kLitlen, 0);
  one_match.litlen[270] = 1;
  one_match.bytes = 23;
  one_match.seq_count = 2;
  list.push_back(one_match);

  // No distances, text-like and flat
  Block literal_only = gen.skewed(kBlockBytes, 1.0, 90, 1.1);
  literal_only.kind = "literal_only";
  list.push_back(literal_only);
  Block one_distance = gen.skewed(kBlockBytes - 6, 1.0, 90, 1.1);
  one_distance.kind = "one_distance";
  one_distance.litlen[260]++;
  one_distance.dist[5] = 1;
  one_distance.bytes += 6;
  one_distance.seq_count = 2;
  list.push_back(one_distance);
  Block flat = gen.skewed(kBlockBytes / 2, 1.0, 256, 0.0);
  flat.kind = "flat_literals";
  list.push_back(flat);

  // Counts that pass the length limit. Literals alone on a Fibonacci run
  // that end of block starts; every symbol of both alphabets with the
  // distances on a scaled Fibonacci run; and every symbol with the
  // literal/length alphabet past the limit, which needs more pieces than a
  // block can hold, so its byte count is the block size.
  for (int terms : {16, 17, 18}) {
    Block deep_litlen;
    deep_litlen.kind = "deep_litlen_" + std::to_string(terms);
    deep_litlen.litlen = fibonacci_counts(kLitlen, terms, gen.rng(), 0, 256, 2);
    for (int s = 0; s < 256; s++) deep_litlen.bytes += deep_litlen.litlen[s];
    if (deep_litlen.bytes <= kBlockBytes) list.push_back(deep_litlen);
  }

  std::string limit_detail;
  list.push_back(limit_litlen_block(gen.rng(), limit_detail));
  printf("worst length limit: %s\n", limit_detail.c_str());

  Block deep_dist;
  deep_dist.kind = "deep_dist_all";
  Counts dist = fibonacci_counts(kDist, 11, gen.rng(), 1, kDist, 2, 12);
  uint32_t pieces = 0;
  for (uint32_t count : dist) pieces += count;
  deep_dist.dist = dist;
  for (int s = 0; s < 256; s++) deep_dist.litlen[s] = 1;
  for (int index = 0; index < 29; index++) deep_dist.litlen[257 + index] = pieces / 29;
  deep_dist.litlen[257] += pieces % 29;
  deep_dist.bytes = 256 + 3 * pieces;
  deep_dist.seq_count = kSeqMax;
  if (deep_dist.bytes <= kBlockBytes) list.push_back(deep_dist);

  Block deep_all;
  deep_all.kind = "deep_litlen_all";
  deep_all.litlen = fibonacci_counts(kLitlen, 8, gen.rng(), 55, 256, 2);
  for (int index = 0; index < 29; index++) deep_all.litlen[257 + index] = 44;
  deep_all.dist.assign(kDist, 1);
  deep_all.dist[0] += 29 * 44 - kDist;
  deep_all.bytes = kBlockBytes;
  deep_all.seq_count = kSeqMax;
  list.push_back(deep_all);

  // Equal counts
  Block ties = gen.with_pieces(Counts(kDist, 4), Counts(256, 4), "ties_all");
  list.push_back(ties);
  Counts groups(256, 0);
  for (int s = 0; s < 256; s++) groups[s] = 1 + (s % 4) * 3;
  Block tie_groups = gen.with_pieces(Counts(kDist, 0), groups, "ties_groups");
  list.push_back(tie_groups);
  Block two = gen.with_pieces(Counts(kDist, 0), Counts(256, 0), "two_equal");
  two.litlen['x'] = 1;
  two.bytes = 1;
  list.push_back(two);

  // Small blocks that fixed coding wins
  for (int bytes : {1, 2, 5, 17}) {
    Block small = gen.skewed(bytes, 1.0, 3, 1.0);
    small.kind = "small";
    list.push_back(small);
  }

  // Code-length alphabet past its limit: keep the dyadic draws whose
  // run-length symbols need more than 7 bits before the limit
  int found = 0;
  for (int tries = 0; tries < 4000 && found < 6; tries++) {
    int max_len = std::min(13, ADE_DFL_BLOCK_LOG - 1);
    Block block = gen.dyadic(max_len, 0.3 + 0.6 * gen.unit());
    if (block.bytes > kBlockBytes) continue;
    Counts litlen = block.litlen;
    std::vector<uint8_t> ll = dfl::code_lengths(litlen, 15);
    std::vector<uint8_t> dl = dfl::code_lengths(block.dist, 15);
    if (tree_depth(clen_counts(ll, dl)) <= 7) continue;
    block.kind = "clen_limit";
    list.push_back(block);
    found++;
  }
  return list;
}

// ============================================================================
// Bench
// ============================================================================

struct Entry {
  uint16_t code = 0;
  uint8_t bits = 0;
  bool written = false;
};

struct TableSet {
  Entry litlen[kLitlen];
  Entry dist[kDist];
  Entry header[kHeaderMax];
};

template <typename Wide>
static void put_field(Wide& wide, int offset, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = offset + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      wide[bit / 32] |= mask;
    else
      wide[bit / 32] &= ~mask;
  }
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_dfl_tree(context)), rng_(seed) {}

  ~Bench() { top_->final(); }

  // A descriptor stays offered through the reset. The block buffer is in
  // reset as well, so only the tree builder's own transfers are checked.
  //
  // The clock starts low and rst_n is evaluated high, then low, so the
  // asserting edge reaches every flop with an asynchronous reset before the
  // outputs are checked. A random initial clock of 1 would hide the first
  // rising edge, and a random rst_n of 0 would hide the falling edge.
  void reset() {
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->blk_tree_valid = 1;
    top_->tree_enc_ready = 1;
    top_->enc_tree_set_free = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) {
      if (top_->tree_enc_valid) fail("tree_enc_valid high in reset");
      if (top_->tree_enc_wr_en) fail("tree_enc_wr_en high in reset, cycle " + std::to_string(i + 1) + " of the reset");
      tick();
    }
    top_->blk_tree_valid = 0;
    top_->tree_enc_ready = 0;
    top_->rst_n = 1;
    for (int i = 0; i < 3; i++) tick();
    expect_set_ = -1;
    busy_[0] = busy_[1] = 0;
    for (TableSet& set : sets_) clear_written(set);
  }

  // Runs the blocks through, or for stop_after cycles when that is not zero;
  // returns false on a hang
  bool run(std::vector<Block>& blocks, double ready_p, int free_delay_max, uint64_t stop_after = 0) {
    const uint64_t first_cycle = cycle_;
    std::uniform_real_distribution<double> coin(0.0, 1.0);
    size_t next_desc = 0;  // offered to the tree
    size_t next_enc = 0;   // expected from the tree
    int holder[2] = {-1, -1};
    struct Release {
      uint64_t due;
      int set;
      int buffer;
    };
    std::deque<Release> releases;
    int busy[2] = {busy_[0], busy_[1]};
    uint64_t set_free_cycle[2] = {0, 0};
    bool valid_seen = false;
    uint64_t valid_cycle = 0;
    uint64_t idle = 0;

    while (next_enc < blocks.size() || !releases.empty()) {
      // Block buffer side
      bool offer = false;
      if (next_desc < blocks.size()) {
        Block& block = blocks[next_desc];
        if (block.abort || holder[block.buffer] < 0 || holder[block.buffer] == (int)next_desc) {
          if (!block.abort) holder[block.buffer] = next_desc;
          offer = true;
        }
      }
      top_->blk_tree_valid = offer;
      if (offer) {
        Block& block = blocks[next_desc];
        top_->blk_desc_buffer = block.buffer;
        top_->blk_desc_final = block.final_blk;
        top_->blk_desc_abort = block.abort;
        top_->blk_desc_bytes = block.bytes;
        top_->blk_desc_seq_count = block.seq_count;
      }

      // Encoder side
      top_->tree_enc_ready = coin(rng_) < ready_p;
      bool free_now = !releases.empty() && releases.front().due <= cycle_;
      top_->enc_tree_set_free = free_now;
      top_->enc_tree_set_free_id = free_now ? releases.front().set : 0;

      // Count view follows the buffer that the tree names in this cycle
      int shown = -1;
      for (int settle = 0; settle < 4; settle++) {
        top_->eval();
        int want = top_->tree_blk_count_buf;
        if (want == shown) break;
        shown = want;
        show_counts(blocks, holder[shown]);
      }

      // Sample
      bool progress = false;
      if (offer && top_->blk_tree_ready) {
        blocks[next_desc].accept_cycle = cycle_;
        next_desc++;
        progress = true;
      }
      if (top_->tree_enc_wr_en) {
        progress = true;
        take_write(busy);
      }
      if (next_enc < next_desc && next_enc < blocks.size()) {
        Block& block = blocks[next_enc];
        block.limit_seen[0] += top_->lit_limit;
        block.limit_seen[1] += top_->dist_limit;
        block.limit_seen[2] += top_->clen_limit;
      }
      if (top_->tree_enc_valid && !valid_seen && next_enc < blocks.size()) {
        valid_seen = true;
        valid_cycle = cycle_;
      }
      if (top_->tree_enc_valid && top_->tree_enc_ready) {
        progress = true;
        if (next_enc >= blocks.size() || next_enc >= next_desc) {
          fail("encoder descriptor with no block descriptor taken");
        } else {
          Block& block = blocks[next_enc];
          int set = top_->enc_desc_set;
          check_desc(block, next_enc);
          uint64_t start = std::max(block.accept_cycle, set_free_cycle[set]);
          if (valid_cycle >= start) {
            block.cycles = valid_cycle - start;
            block.timed = true;
          }
          busy[set]++;
          uint64_t delay = 1 + (free_delay_max ? rng_() % free_delay_max : 0);
          releases.push_back({cycle_ + delay, set, block.abort ? -1 : block.buffer});
          next_enc++;
        }
        valid_seen = false;
      }
      if (free_now) {
        Release release = releases.front();
        releases.pop_front();
        busy[release.set]--;
        set_free_cycle[release.set] = cycle_ + 1;
        if (release.buffer >= 0) holder[release.buffer] = -1;
        progress = true;
      }
      tick();
      if (stop_after && cycle_ - first_cycle >= stop_after) return true;
      idle = progress ? 0 : idle + 1;
      if (idle > kIdleLimit) {
        fail("hang: no transfer in " + std::to_string(kIdleLimit) + " cycles at block " +
             std::to_string(next_enc) + " of " + std::to_string(blocks.size()));
        busy_[0] = busy[0];
        busy_[1] = busy[1];
        return false;
      }
    }
    busy_[0] = busy[0];
    busy_[1] = busy[1];
    return true;
  }

  int failures() const { return failures_; }
  uint64_t cycle() const { return cycle_; }

 private:
  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
  }

  void fail(const std::string& text) {
    failures_++;
    if (failures_ <= 40) printf("FAIL %s\n", text.c_str());
  }

  // A buffer with no block shows changing values, as a filling buffer would
  void show_counts(const std::vector<Block>& blocks, int holder) {
    for (int s = 0; s < kLitlen; s++) {
      uint32_t value = holder >= 0 ? blocks[holder].litlen[s] : uint32_t(rng_());
      put_field(top_->litlen_count_flat, s * kCountBits, kCountBits, value);
    }
    for (int s = 0; s < kDist; s++) {
      uint32_t value = holder >= 0 ? blocks[holder].dist[s] : uint32_t(rng_());
      put_field(top_->dist_count_flat, s * kCountBits, kCountBits, value);
    }
  }

  void take_write(const int* busy) {
    int set = top_->tree_enc_wr_set;
    int table = top_->tree_enc_wr_table;
    int addr = top_->tree_enc_wr_addr;
    Entry entry;
    entry.code = top_->tree_enc_wr_code;
    entry.bits = top_->tree_enc_wr_bits;
    entry.written = true;
    if (busy[set]) fail("write to table set " + std::to_string(set) + " while the encoder uses it");
    if (table == TBL_LITLEN && addr < kLitlen) {
      sets_[set].litlen[addr] = entry;
    } else if (table == TBL_DIST && addr < kDist) {
      sets_[set].dist[addr] = entry;
    } else if (table == TBL_HEADER && addr < kHeaderMax) {
      sets_[set].header[addr] = entry;
    } else {
      fail("write to table " + std::to_string(table) + " address " + std::to_string(addr));
    }
  }

  void check_entries(const std::string& where, const Entry* entries, int size,
                     const std::vector<uint8_t>& lengths, const std::vector<uint16_t>& codes,
                     bool dynamic) {
    int first = -1;
    std::string lengths_differ;
    for (int s = 0; s < size; s++) {
      const Entry& entry = entries[s];
      uint8_t length = s < (int)lengths.size() ? lengths[s] : 0;
      uint16_t code = s < (int)codes.size() ? codes[s] : 0;
      bool ok = length ? entry.written && entry.bits == length && entry.code == code
                       : !entry.written || entry.bits == 0;
      if (!ok && first < 0) first = s;
      uint8_t bits = entry.written ? entry.bits : 0;
      if (bits != length && lengths_differ.size() < 120)
        lengths_differ += " " + std::to_string(s) + ":" + std::to_string(bits) + "/" + std::to_string(length);
    }
    // A dynamic code with two or more lengths must fill the code space exactly
    uint64_t space = 0;
    int used = 0;
    for (int s = 0; s < size; s++)
      if (entries[s].written && entries[s].bits) {
        space += 1ull << (15 - std::min<int>(entries[s].bits, 15));
        used++;
      }
    if (dynamic && used > 1 && space != (1ull << 15))
      fail(where + ": the lengths written are " + (space > (1ull << 15) ? "over-subscribed" : "incomplete") +
           " (" + std::to_string(space) + " of 32768)");
    if (first < 0) return;
    const Entry& entry = entries[first];
    char text[200];
    snprintf(text, sizeof(text), "%s symbol %d: code %04x bits %d%s, expected %04x bits %d", where.c_str(),
             first, entry.code, entry.bits, entry.written ? "" : " (not written)",
             first < (int)codes.size() ? codes[first] : 0, first < (int)lengths.size() ? lengths[first] : 0);
    fail(text);
    if (!lengths_differ.empty()) printf("  lengths seen/expected:%s\n", lengths_differ.c_str());
  }

  void check_desc(Block& block, size_t index) {
    std::string where = "block " + std::to_string(index) + " (" + block.kind + ")";
    int set = top_->enc_desc_set;
    if (expect_set_ >= 0 && set != expect_set_) fail(where + ": set " + std::to_string(set) + " out of turn");
    expect_set_ = !set;
    if ((int)top_->enc_desc_buffer != block.buffer) fail(where + ": buffer differs");
    if ((bool)top_->enc_desc_final != block.final_blk) fail(where + ": BFINAL differs");
    if ((bool)top_->enc_desc_abort != block.abort) fail(where + ": abort differs");
    if (top_->enc_desc_bytes != block.bytes) fail(where + ": byte count differs");
    if (top_->enc_desc_seq_count != block.seq_count) fail(where + ": sequence count differs");
    TableSet& tables = sets_[set];
    static const char* const alphabets[3] = {"LITLEN", "DIST", "CLEN"};
    for (int a = 0; a < 3 && !block.abort; a++)
      if (block.limit_seen[a] != block.limit_expected[a])
        fail(where + ": " + alphabets[a] + " length limit took " + std::to_string(block.limit_seen[a]) +
             " cycles, expected " + std::to_string(block.limit_expected[a]));
    if (!block.abort) {
      int btype = top_->enc_desc_btype;
      if (btype != block.plan.btype) {
        char text[200];
        snprintf(text, sizeof(text),
                 "%s: block type %d, expected %d (stored %llu, fixed %llu, dynamic %llu bits, "
                 "bit position %d)",
                 where.c_str(), btype, block.plan.btype, (unsigned long long)block.plan.stored_bits,
                 (unsigned long long)block.plan.fixed_bits,
                 (unsigned long long)block.plan.dynamic_bits, block.bit_pos);
        fail(text);
      } else if (btype != 0) {
        check_entries(where + " LITLEN", tables.litlen, kLitlen, block.plan.litlen_len,
                      block.plan.litlen_code, btype == 2);
        check_entries(where + " DIST", tables.dist, kDist, block.plan.dist_len, block.plan.dist_code,
                      btype == 2);
      }
      if (btype == 2 && block.plan.btype == 2) {
        size_t count = top_->enc_desc_hdr_count;
        if (count != block.plan.header.size())
          fail(where + ": " + std::to_string(count) + " header entries, expected " +
               std::to_string(block.plan.header.size()));
        for (size_t i = 0; i < block.plan.header.size() && i < (size_t)kHeaderMax; i++) {
          const Entry& entry = tables.header[i];
          const dfl::HeaderEntry& want = block.plan.header[i];
          if (!entry.written || entry.code != want.value || entry.bits != want.bits) {
            char text[160];
            snprintf(text, sizeof(text), "%s HEADER entry %zu: %04x bits %d%s, expected %04x bits %d",
                     where.c_str(), i, entry.code, entry.bits, entry.written ? "" : " (not written)",
                     want.value, want.bits);
            fail(text);
            break;
          }
        }
      }
    }
    clear_written(tables);
  }

  static void clear_written(TableSet& tables) {
    for (Entry& entry : tables.litlen) entry.written = false;
    for (Entry& entry : tables.dist) entry.written = false;
    for (Entry& entry : tables.header) entry.written = false;
  }

  std::unique_ptr<Vtb_dfl_tree> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  int expect_set_ = -1;
  int busy_[2] = {0, 0};
  TableSet sets_[2];
};

// ============================================================================
// Main
// ============================================================================

static uint64_t plusarg(int argc, char** argv, const char* name, uint64_t fallback) {
  size_t size = strlen(name);
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], name, size)) return strtoull(argv[i] + size, nullptr, 0);
  return fallback;
}

// Buffers in turn, bit positions and plans in stream order
static void plan_blocks(std::vector<Block>& blocks) {
  int buffer = 0;
  int bit_pos = 0;
  for (Block& block : blocks) {
    block.buffer = buffer;
    if (block.abort) {
      bit_pos = 0;
      continue;
    }
    buffer = !buffer;
    block.litlen[256] = 1;
    block.bit_pos = bit_pos;
    block.plan = dfl::plan_block(block.litlen, block.dist, block.bytes, bit_pos);
    uint64_t bits = block.plan.btype == 0   ? block.plan.stored_bits
                    : block.plan.btype == 1 ? block.plan.fixed_bits
                                            : block.plan.dynamic_bits;
    bit_pos = block.final_blk ? 0 : int((bit_pos + bits) % 8);
    block.overflow_litlen = tree_depth(block.litlen) > 15;
    block.overflow_dist = tree_depth(block.dist) > 15;
    std::vector<uint8_t> ll = dfl::code_lengths(block.litlen, 15);
    std::vector<uint8_t> dl = dfl::code_lengths(block.dist, 15);
    block.overflow_clen = tree_depth(clen_counts(ll, dl)) > 7;
    block.model_agrees = ll == spec_lengths(block.litlen, 15) && dl == spec_lengths(block.dist, 15);
    std::vector<uint32_t> clen = clen_counts(ll, dl);
    block.model_agrees = block.model_agrees && dfl::code_lengths(clen, 7) == spec_lengths(clen, 7);
    block.limit_expected[0] = limit_cycles(block.litlen, 15);
    block.limit_expected[1] = limit_cycles(block.dist, 15);
    block.limit_expected[2] = limit_cycles(clen, 7);
  }
}

int main(int argc, char** argv) {
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  uint64_t seed = plusarg(argc, argv, "+seed=", 1);

  std::vector<Block> directed = directed_blocks(seed);
  std::vector<Block> blocks = make_blocks(seed, directed);
  plan_blocks(blocks);

  // Coverage of the stimulus, counted on blocks sent as dynamic
  int types[3] = {0, 0, 0};
  int aborts = 0, deep_litlen = 0, deep_dist = 0, deep_clen = 0, no_dist = 0, single = 0;
  for (const Block& block : blocks) {
    if (block.abort) {
      aborts++;
      continue;
    }
    types[block.plan.btype]++;
    if (block.plan.btype != 2) continue;
    deep_litlen += block.overflow_litlen;
    deep_dist += block.overflow_dist;
    deep_clen += block.overflow_clen;
    int used_dist = 0, used_litlen = 0;
    for (uint32_t count : block.dist) used_dist += count > 0;
    for (uint32_t count : block.litlen) used_litlen += count > 0;
    no_dist += used_dist == 0;
    single += used_dist == 1 || used_litlen == 1;
  }
  int bit_position = 0;
  for (const Block& block : blocks) bit_position += block.kind == "bit_position";
  printf("blocks %zu: stored %d fixed %d dynamic %d abort %d; dynamic with limit passed: "
         "litlen %d dist %d clen %d; no distance %d; one used symbol %d; type set by the bit "
         "position %d\n",
         blocks.size(), types[0], types[1], types[2], aborts, deep_litlen, deep_dist, deep_clen,
         no_dist, single, bit_position);
  int model_disagree = 0;
  for (const Block& block : blocks)
    if (!block.abort && !block.model_agrees) {
      if (model_disagree++ < 5)
        printf("FAIL model: block %s, the model's code lengths differ from the specification's steps\n",
               block.kind.c_str());
    }
  if (plusarg(argc, argv, "+verbose=", 0))
    for (const Block& block : blocks)
      if (!block.abort)
        printf("  %-14s bytes %5u type %d depth litlen %d dist %d final %d\n", block.kind.c_str(),
               block.bytes, block.plan.btype, tree_depth(block.litlen), tree_depth(block.dist),
               block.final_blk);
  // A distance tree deeper than 15 needs a count total of F(18) = 2584 or
  // more, at least 3 bytes a piece, so a small build has no such block.
  bool dist_can_pass = kBlockBytes >= 3 * 2584;
  int missing = 0;
  for (int count : {types[0], types[1], types[2], aborts, deep_litlen, dist_can_pass ? deep_dist : 1,
                    deep_clen, no_dist, single, bit_position})
    missing += count == 0;
  if (missing) printf("FAIL %d coverage items have no block\n", missing);

  std::set<std::string> known;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+known=", 7)) known = read_known_failures(argv[i] + 7);
  int unexpected = (missing ? 1 : 0) + (model_disagree ? 1 : 0);
  int expected = 0;
  auto verdict = [&](const char* name, int failed, const std::string& detail) {
    bool listed = known.count(name) > 0;
    printf("%-6s %-24s %s\n", failed ? (listed ? "XFAIL" : "FAIL") : (listed ? "XPASS" : "PASS"), name,
           detail.c_str());
    if (failed && listed)
      expected++;
    else if (failed)
      unexpected++;
  };

  // The reset test takes the failures of this first reset from a random
  // state as well
  Bench bench(context.get(), seed);
  bench.reset();
  int startup_failures = bench.failures();
  int failures = bench.failures();

  // Backpressure and slow set release
  std::vector<Block> slow = blocks;
  bool finished = bench.run(slow, 0.4, 300);
  verdict("dfl_unit_tree_slow", bench.failures() - failures + !finished,
          std::to_string(slow.size()) + " blocks");
  failures = bench.failures();

  // Full rate for the cycle budget
  std::vector<Block> fast = blocks;
  finished = bench.run(fast, 1.0, 2);
  uint64_t worst = 0, total = 0;
  size_t timed = 0;
  std::string worst_kind;
  for (const Block& block : fast) {
    if (block.abort || !block.timed) continue;
    timed++;
    total += block.cycles;
    if (block.cycles > worst) {
      worst = block.cycles;
      worst_kind = block.kind;
    }
  }
  printf("cycles per block: worst %llu (%s), mean %.1f over %zu blocks, budget %llu\n",
         (unsigned long long)worst, worst_kind.c_str(), timed ? double(total) / timed : 0.0, timed,
         (unsigned long long)kBudget);
  bool over = worst > kBudget || timed == 0;
  if (over) printf("FAIL cycles per block above the budget or not measured\n");
  verdict("dfl_unit_tree_fast", bench.failures() - failures + !finished + over,
          std::to_string(fast.size()) + " blocks");
  failures = bench.failures();

  // Reset in the middle of a run, then the first jobs again
  std::vector<Block> cut = blocks;
  bench.run(cut, 0.7, 20, 2500);
  bench.reset();
  std::vector<Block> again;
  for (const Block& block : blocks) {
    again.push_back(block);
    if (again.size() >= 30 && (block.final_blk || block.abort)) break;
  }
  finished = bench.run(again, 0.7, 20);
  verdict("dfl_unit_tree_reset", bench.failures() - failures + startup_failures + !finished,
          std::to_string(again.size()) + " blocks");

  printf("%d unexpected and %d expected failures, %llu cycles\n%s\n", unexpected, expected,
         (unsigned long long)bench.cycle(), unexpected ? "FAIL" : "PASS");
  return unexpected ? 1 : 0;
}
