// ============================================================================
// tb_tests_tree.cpp : walks, cache thrash and write-backs under pressure
// ============================================================================

#include <cstdio>

#include "tb_tests.h"

namespace tb {

namespace {

// A region 64 times the cache's reach where the build allows it
int thrash_lines_log(Env& env) {
  int lines_log = 9;
  while (lines_log < env.build().max_lines_log &&
         (uint64_t{1} << lines_log) < 64ull * 8 * static_cast<uint64_t>(env.build().meta_entries)) {
    ++lines_log;
  }
  return lines_log;
}

void report_tree(Env& env, const char* name) {
  const uint32_t walks = env.reg_read(kRegCntWalks);
  const uint32_t writebacks = env.reg_read(kRegCntWritebacks);
  const uint32_t hits = env.reg_read(kRegCntHits);
  std::printf("%s: %u walks, %u write-backs, %u hits; %llu node write-backs checked with OpenSSL\n", name, walks,
              writebacks, hits, static_cast<unsigned long long>(env.image().writebacks()));
}

// Write-backs counted by the block and seen at the memory port agree
void expect_writebacks(Env& env) {
  const uint32_t counted = env.reg_read(kRegCntWritebacks);
  const uint64_t seen = env.image().writebacks();
  if (counted != static_cast<uint32_t>(seen)) {
    env.fail("CNT_WRITEBACKS reads %u, %llu node write-backs reached the memory port", counted,
             static_cast<unsigned long long>(seen));
  }
}

}  // namespace

// ============================================================================
// Thrash
// ============================================================================

namespace {

// Random traffic over a region far larger than the cache, so walks,
// evictions and write-backs overlap
void thrash(Env& env, int rounds) {
  env.start(random_layout(env, thrash_lines_log(env)), env.chance(0.5));
  const uint64_t lines = env.layout().lines();
  for (int round = 0; round < rounds; ++round) {
    set_pressure(env, 1 + round % 3);
    random_traffic(env, 300, 0, lines, 0.6);
    settle(env);
  }
  env.flush();
  env.check_image();
  expect_writebacks(env);
  report_tree(env, "thrash");
  env.check_registers();
}

}  // namespace

TB_TEST(mec_thrash) { thrash(env, 1); }
TB_TEST(mec_thrash_long) { thrash(env, 8); }

namespace {

// ============================================================================
// Review findings
// ============================================================================

// Walks that start together on an empty cache need the same ancestors.
// Reads of lines 0, 8, 16, ... right after INIT, so WALKS walks run at once,
// then writes of the same lines, a flush and the full image check. Strides
// of 8, 64 and 512 lines share the ancestors from level 1, 2 and 3 up.
TB_TEST(mec_mc01_walk_sharing) {
  const Layout layout = random_layout(env, largest_lines_log(env, 13));
  for (uint64_t stride : {8ull, 64ull, 512ull}) {
    if (env.state() != kStateOff) env.zeroize();
    env.start(layout, env.chance(0.5));
    set_pressure(env, stride == 64 ? 1 : 0);
    const uint64_t count = 4 * static_cast<uint64_t>(env.build().walks);
    const uint64_t base = (env.random() % 8) * 8 * stride % env.layout().lines();
    for (uint64_t i = 0; i < count; ++i) {
      env.read_line(static_cast<uint8_t>(i), (base + i * stride) % env.layout().lines());
    }
    settle(env);
    for (uint64_t i = 0; i < count; ++i) {
      env.write_random_line(static_cast<uint8_t>(i), (base + i * stride + i % 8) % env.layout().lines());
    }
    for (uint64_t i = 0; i < count; ++i) {
      env.read_line(static_cast<uint8_t>(0x80 + i), (base + i * stride + i % 8) % env.layout().lines());
    }
    settle(env);
    env.flush();
    env.check_image();
    env.check_registers();
  }
}

// Sequential full-line writes over a region far larger than the cache, so
// every eighth line starts a walk and dirty nodes are evicted while their
// counters are updated. Every write-back is checked as it reaches memory.
void thrash_writes(Env& env, uint64_t nodes, int passes) {
  env.start(random_layout(env, thrash_lines_log(env)), env.chance(0.5));
  const uint64_t lines = env.layout().lines();
  const uint64_t count = std::min<uint64_t>(lines, 8 * nodes);
  for (int pass = 0; pass < passes; ++pass) {
    set_pressure(env, pass);
    const uint64_t start = env.random() % lines;
    for (uint64_t i = 0; i < count; ++i) env.write_random_line(static_cast<uint8_t>(i), (start + i) % lines);
    // A second stream behind the first rewrites lines whose nodes were just evicted
    for (uint64_t i = 0; i < count / 4; ++i) {
      env.write_random_line(static_cast<uint8_t>(0x40 + i), (start + 8 * i) % lines);
    }
    settle(env);
  }
  env.flush();
  env.check_image();
  expect_writebacks(env);
  report_tree(env, "sequential writes under thrash");
  env.check_registers();
}

}  // namespace

// Twice the cache's entries of level-0 nodes, and 32 times that in the long run
TB_TEST(mec_mc02_thrash_writes) { thrash_writes(env, 2 * static_cast<uint64_t>(env.build().meta_entries), 1); }
TB_TEST(mec_mc02_thrash_writes_long) {
  thrash_writes(env, 32 * static_cast<uint64_t>(env.build().meta_entries), 2);
}

namespace {

// Thrash with heavy memory write backpressure and long write latency, so
// evicted dirty nodes wait in the write-back buffer while their entries take
// new fetches
void writeback_backpressure(Env& env, int rounds) {
  env.start(random_layout(env, thrash_lines_log(env)), env.chance(0.5));
  const uint64_t lines = env.layout().lines();
  set_pressure(env, 1);
  MemoryKnobs& memory = env.memory().knobs;
  memory.aw_ready = 0.3;
  memory.w_ready = 0.25;
  memory.write_latency = 400;
  memory.latency_jitter = 300;
  memory.b_offer = 0.5;
  env.watchdog_cycles = 60000;
  for (int round = 0; round < rounds; ++round) {
    random_traffic(env, 150, 0, lines, 0.7);
    for (int i = 0; i < 64; ++i) env.write_random_line(static_cast<uint8_t>(i), env.random() % lines);
    settle(env);
  }
  env.flush();
  env.check_image();
  expect_writebacks(env);
  report_tree(env, "write-backs under write backpressure");
  env.check_registers();
}

}  // namespace

TB_TEST(mec_mc05_writeback_backpressure) { writeback_backpressure(env, 1); }
TB_TEST(mec_mc05_writeback_backpressure_long) { writeback_backpressure(env, 6); }

}  // namespace tb
