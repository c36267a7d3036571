// ============================================================================
// limit_search.cpp : most length-limit cycles of a count total
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <vector>

namespace {

const int kSymbols = 286;
const int kLimit = 15;

int total_limit = 16385;
int wanted = 0;
int64_t fib[64];

// One partial tree, from its deepest depth up to the current depth. The
// value is the overflow below the limit, then the limit cycles so far, with
// the overflow still to remove in remaining.
struct State {
  int nodes;
  int heaviest;
  int heaviest_below;
  int used;
  int total;
  int value;
  int remaining;
  int prev;
  int leaves;
};

// ============================================================================
// Dominance
// ============================================================================

std::vector<int> best_value;
std::vector<int> touched;

void staircase_reset() {
  for (int i : touched) best_value[i] = -1;
  touched.clear();
}

void staircase_put(int total, int value) {
  for (int i = total + 1; i < static_cast<int>(best_value.size()); i += i & -i) {
    if (best_value[i] < value) {
      if (best_value[i] < 0) touched.push_back(i);
      best_value[i] = value;
    }
  }
}

int staircase_get(int total) {
  int value = -1;
  for (int i = total + 1; i > 0; i -= i & -i) value = std::max(value, best_value[i]);
  return value;
}

bool same_group(const State& a, const State& b) {
  return a.nodes == b.nodes && a.heaviest == b.heaviest && a.heaviest_below == b.heaviest_below &&
         a.remaining == b.remaining;
}

// Within one group a state is dropped when another uses no more symbols, no
// more count total and has at least its value.
void reduce(std::vector<State>& states) {
  std::sort(states.begin(), states.end(), [](const State& a, const State& b) {
    if (a.nodes != b.nodes) return a.nodes < b.nodes;
    if (a.heaviest != b.heaviest) return a.heaviest < b.heaviest;
    if (a.heaviest_below != b.heaviest_below) return a.heaviest_below < b.heaviest_below;
    if (a.remaining != b.remaining) return a.remaining < b.remaining;
    if (a.used != b.used) return a.used < b.used;
    if (a.total != b.total) return a.total < b.total;
    return a.value > b.value;
  });
  std::vector<State> kept;
  for (size_t i = 0; i < states.size();) {
    staircase_reset();
    size_t j = i;
    for (; j < states.size() && same_group(states[j], states[i]); j++) {
      if (staircase_get(states[j].total) < states[j].value) {
        kept.push_back(states[j]);
        staircase_put(states[j].total, states[j].value);
      }
    }
    i = j;
  }
  states.swap(kept);
}

// ============================================================================
// Limit step
// ============================================================================

// Cycles on count leaves at depth, with no leaf left deeper below the limit
void limit_work(int depth, int count, int overflow, int& cycles, int& left) {
  int bl_count[kLimit + 1] = {0};
  bl_count[depth] = count;
  cycles = 0;
  while (overflow > 0) {
    int k = kLimit - 1;
    while (k >= 1 && bl_count[k] == 0) k--;
    if (k < 1) break;
    int drop;
    if (k == kLimit - 1) {
      int steps = std::min(bl_count[k], (overflow + 1) / 2);
      bl_count[k] -= steps;
      drop = 2 * steps;
    } else if (k == kLimit - 2) {
      int follow = overflow > 4 ? 2 : overflow > 2 ? 1 : 0;
      bl_count[k] -= 1;
      bl_count[k + 1] += 2 - follow;
      drop = 2 * (1 + follow);
    } else {
      bl_count[k] -= 1;
      bl_count[k + 1] += 2;
      drop = 2;
    }
    overflow = overflow > drop ? overflow - drop : 0;
    cycles++;
  }
  left = overflow;
}

// ============================================================================
// Search
// ============================================================================

// Most cycles, capped at wanted, of the trees whose deepest depth is deepest
int search(int deepest, std::vector<int>& profile) {
  int need = wanted - 1;
  std::vector<std::vector<State>> level(deepest + 1);
  for (int leaves = 2; leaves <= kSymbols; leaves += 2)
    level[deepest].push_back({leaves, 1, 0, leaves, leaves, leaves, 0, -1, leaves});

  for (int below = deepest; below >= 2; below--) {
    int depth = below - 1;
    std::vector<State> next;
    for (int index = 0; index < static_cast<int>(level[below].size()); index++) {
      const State& s = level[below][index];
      for (int leaves = 0; s.used + leaves <= kSymbols; leaves++) {
        int nodes = s.nodes / 2 + leaves;
        if (depth >= 2 && (nodes & 1)) continue;
        if (depth == 1 && nodes != 2) {
          if (nodes > 2) break;
          continue;
        }

        // Weight floors
        int64_t total = std::max(s.total + static_cast<int64_t>(leaves) * s.heaviest,
                                 static_cast<int64_t>(nodes) * s.heaviest);
        if (total > total_limit) break;
        int64_t heaviest = std::max<int64_t>(s.heaviest + s.heaviest_below, (total + nodes - 1) / nodes);
        heaviest = std::max<int64_t>(heaviest, (2 * static_cast<int64_t>(s.total) + s.nodes - 1) / s.nodes);
        if (fib[below] * heaviest + fib[depth] * std::max(s.heaviest, 1) > total_limit) continue;

        // Fewest leaves above that fill the tree, each at least the heaviest
        // node one depth down
        int64_t rest = (int64_t{1} << depth) - nodes;
        int64_t floor = heaviest, floor_below = s.heaviest, above = 0;
        int above_leaves = 0;
        for (int bit = 1; bit < depth; bit++) {
          int64_t up = floor + floor_below;
          floor_below = floor;
          floor = up;
          if ((rest >> bit) & 1) {
            above += floor_below;
            above_leaves++;
          }
        }
        if (total + above > total_limit || s.used + leaves + above_leaves > kSymbols) continue;

        State q{nodes, static_cast<int>(heaviest), s.heaviest, s.used + leaves, static_cast<int>(total),
                s.value, s.remaining, index, leaves};
        if (depth > kLimit) {
          q.value = s.value + nodes;
          int64_t more = 0, width = nodes;
          for (int d = depth - 1; d > kLimit; d--) {
            width = width / 2 + (kSymbols - q.used);
            more += width;
          }
          if ((q.value + more + 1) / 2 < need) continue;
        } else {
          if (depth == kLimit) {
            q.remaining = s.value;
            q.value = 0;
          } else {
            int cycles, left;
            limit_work(depth, leaves, s.remaining, cycles, left);
            q.remaining = left;
            q.value = s.value + cycles;
          }
          if (q.value >= need) {
            q.value = need;
            q.remaining = 0;
          } else if (q.value + (q.remaining + 1) / 2 < need) {
            continue;
          }
        }
        next.push_back(q);
      }
    }
    reduce(next);
    level[depth].swap(next);
  }

  int best = -1, best_index = -1;
  for (int i = 0; i < static_cast<int>(level[1].size()); i++) {
    if (level[1][i].value > best) {
      best = level[1][i].value;
      best_index = i;
    }
  }
  if (best_index < 0) return 0;
  profile.assign(deepest, 0);
  for (int d = 1, i = best_index; d <= deepest; d++) {
    profile[d - 1] = level[d][i].leaves;
    i = level[d][i].prev;
  }
  return best + 1;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: %s COUNT_TOTAL CYCLES\n", argv[0]);
    return 2;
  }
  total_limit = std::atoi(argv[1]);
  wanted = std::atoi(argv[2]);
  best_value.assign(total_limit + 2, -1);
  fib[0] = 0;
  fib[1] = 1;
  for (int i = 2; i < 64; i++) fib[i] = fib[i - 1] + fib[i - 2];

  bool reached = false;
  for (int deepest = kLimit + 1; fib[deepest + 1] + fib[deepest] <= total_limit; deepest++) {
    std::vector<int> profile;
    if (search(deepest, profile) >= wanted) {
      reached = true;
      std::printf("count total %d, deepest %d: %d limit cycles, leaves per depth", total_limit, deepest, wanted);
      for (int leaves : profile) std::printf(" %d", leaves);
      std::printf("\n");
    }
  }
  if (!reached) std::printf("count total %d: no depth profile reaches %d limit cycles\n", total_limit, wanted);
  return reached ? 0 : 1;
}
