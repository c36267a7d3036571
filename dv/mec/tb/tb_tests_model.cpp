// ============================================================================
// tb_tests_model.cpp : cases of the Murphi model runs at the top level
// ============================================================================

#include <algorithm>
#include <cstdio>

#include "tb_tests.h"

namespace tb {

namespace {

int region_over_cache(Env& env) {
  int lines_log = 9;
  while (lines_log < env.build().max_lines_log &&
         (uint64_t{1} << lines_log) < 16ull * 8 * static_cast<uint64_t>(env.build().meta_entries)) {
    ++lines_log;
  }
  return lines_log;
}

void finish(Env& env) {
  settle(env);
  env.flush();
  env.check_image();
  env.check_registers();
}

// Host channels ready, memory in order with a fixed latency, so the spacing
// of the bursts sets the spacing of their counter updates
void steady_ports(Env& env) {
  set_pressure(env, 0);
  env.host.aw_valid = 1.0;
  env.host.w_valid = 1.0;
}

// Writes offered a set number of cycles apart
void spaced_writes(Env& env, const std::vector<uint64_t>& lines, int gap) {
  for (uint64_t line : lines) {
    env.write_random_line(static_cast<uint8_t>(line), line);
    env.run_cycles(static_cast<uint64_t>(gap));
  }
}

}  // namespace

// Counter updates of one node entry in cycles t and t + 2, so the second
// reads the counter RAM in the cycle the first writes it. Writes to the
// lines of one node with gaps of 0 to 3 cycles, rewrites of one line as soon
// as its hazard allows, then reads and the image check, which fails on a
// counter signed twice.
TB_TEST(mec_model_fwd_gap) {
  env.start(random_layout(env, 9), env.chance(0.5));
  steady_ports(env);
  for (int gap = 0; gap <= 3; ++gap) {
    const uint64_t node = static_cast<uint64_t>(gap) * 3;
    std::vector<uint64_t> lines;
    for (int i = 0; i < 16; ++i) lines.push_back(8 * node + static_cast<uint64_t>(i % 3));
    spaced_writes(env, lines, gap);
    std::vector<uint64_t> one(6, 8 * node + 5);
    spaced_writes(env, one, gap);
    settle(env);
    for (uint64_t line = 8 * node; line < 8 * node + 8; ++line) env.read_line(static_cast<uint8_t>(line), line);
  }
  finish(env);
}

// Two walks under one missing parent right after INIT: reads of lines 0 and
// 8 at once (one level-1 parent), then 0 and 64 (one level-2 parent), then
// writes and the image check
TB_TEST(mec_model_shared_parent_fetch) {
  const Layout layout = random_layout(env, largest_lines_log(env, 12));
  for (uint64_t apart : {8ull, 64ull}) {
    if (env.state() != kStateOff) env.zeroize();
    env.start(layout, env.chance(0.5));
    steady_ports(env);
    const uint64_t base = 512 * (env.random() % (env.layout().lines() / 512));
    env.read_line(1, base);
    env.read_line(2, base + apart);
    settle(env);
    env.write_random_line(3, base + 1);
    env.write_random_line(4, base + apart + 1);
    finish(env);
  }
}

// A dirty node evicted by another walk and wanted again at once: a write, an
// eviction of its node while memory writes answer slowly, and a write to the
// same line. The fetch must wait for the write-back, which the memory port's
// ordering check and the IV check both see.
TB_TEST(mec_model_fetch_after_writeback) {
  env.start(random_layout(env, region_over_cache(env)), env.chance(0.5));
  set_pressure(env, 1);
  env.memory().knobs.write_latency = 300;
  const uint64_t lines = env.layout().lines();
  const uint64_t entries = static_cast<uint64_t>(env.build().meta_entries);
  for (int round = 0; round < 3; ++round) {
    const uint64_t target = env.random() % (lines / 2);
    env.write_random_line(1, target);
    settle(env);
    for (uint64_t i = 0; i < 2 * entries; ++i) {
      env.read_line(static_cast<uint8_t>(i), lines / 2 + (i * 64 + env.random() % 64) % (lines / 2));
      if (i == entries + static_cast<uint64_t>(round) * 4) env.write_random_line(2, target);
    }
    env.write_random_line(3, target);
    env.read_line(4, target);
    settle(env);
  }
  finish(env);
}

// A write and a read of one line without waiting for B, with slow memory
// write responses, so the read meets the write's completion record
TB_TEST(mec_model_wcq_hazard) {
  env.start(random_layout(env, 9), env.chance(0.5));
  set_pressure(env, 1);
  env.memory().knobs.write_latency = 200;
  env.memory().knobs.b_offer = 0.3;
  for (int round = 0; round < 24; ++round) {
    const uint64_t line = env.random() % 8;
    if (round % 3 == 0) {
      const Bytes bytes = random_bytes(env.rng(), 64);
      write_mask(env, 1, line, bytes.data(), env.random());
    } else {
      env.write_random_line(1, line);
    }
    env.read_line(2, line);
    if (round % 4 == 3) env.read_line(3, line ^ 1);
    if (round % 6 == 5) settle(env);
  }
  finish(env);
}

// Thrash with every level-0 node dirty and the counter pipeline busy: a
// stream of writes spread over every node of a region larger than the cache
TB_TEST(mec_model_parent_kept) {
  env.start(random_layout(env, region_over_cache(env)), env.chance(0.5));
  set_pressure(env, 1);
  const uint64_t nodes = std::min<uint64_t>(env.layout().nodes(0), 4ull * static_cast<uint64_t>(env.build().meta_entries));
  for (int pass = 0; pass < 2; ++pass) {
    for (uint64_t node = 0; node < nodes; ++node) {
      const uint64_t spread = (node * 37 + static_cast<uint64_t>(pass) * 11) % nodes;
      env.write_random_line(static_cast<uint8_t>(node), 8 * spread + env.random() % 8);
    }
    settle(env);
  }
  finish(env);
}

// A write stream on one node while walks elsewhere evict: the node's entry
// must never be a victim with an update in flight
TB_TEST(mec_model_evict_pinned) {
  env.start(random_layout(env, region_over_cache(env)), env.chance(0.5));
  set_pressure(env, 1);
  const uint64_t lines = env.layout().lines();
  const uint64_t hot = 8 * (env.random() % 16);
  for (int round = 0; round < 8; ++round) {
    for (int i = 0; i < 48; ++i) {
      env.write_random_line(static_cast<uint8_t>(i), hot + static_cast<uint64_t>(i % 8));
      env.read_line(static_cast<uint8_t>(0x40 + i), lines / 2 + env.random() % (lines / 2));
    }
    settle(env);
  }
  finish(env);
}

}  // namespace tb
