// ============================================================================
// tb_tests_errors.cpp : memory errors and counters at their limits
// ============================================================================

#include <cstdio>
#include <cstring>

#include "tb_tests.h"

namespace tb {

namespace {

uint8_t memory_resp(Env& env) { return env.chance(0.5) ? kRespSlverr : kRespDecerr; }

void clear_log(Env& env) { env.reg_write(kRegCmd, kCmdErrClear); }

// Zeroize and INIT leave the log, so each round clears it for its own error
void restart(Env& env, const Layout& layout) {
  if (env.state() != kStateOff) env.zeroize();
  env.start(layout, env.chance(0.5), false);
  clear_log(env);
}

void expect_state(Env& env, uint32_t state, const char* when) {
  const uint32_t value = env.state();
  if (value != state) env.fail("STATE %u %s, expected %u", value, when, state);
}

}  // namespace

// ============================================================================
// Memory errors on reads
// ============================================================================

// An error answer on the data line, the MAC, a node fetch at two levels and
// the read of a partial write fails the request that needed it with
// MEM_READ, and the next access finds the memory well again
TB_TEST(mec_mem_error_reads) {
  const int lines_log = largest_lines_log(env, 12);
  env.start(random_layout(env, lines_log), env.chance(0.5));
  set_pressure(env, 1);
  const Layout& layout = env.layout();
  for (uint64_t line = 0; line < 8; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
  settle(env);

  // Data line
  env.arm_fault(kKindData, false, layout.data_address(2), false, memory_resp(env));
  env.read_line(0x10, 2);
  settle(env);
  expect_error_log(env, kErrMemRead, 2, 0);
  env.read_line(0x11, 2);
  settle(env);
  clear_log(env);

  // MAC beat, shared by lines 4 and 5
  env.arm_fault(kKindMac, false, layout.mac_address(4) & ~uint64_t{15}, false, memory_resp(env));
  env.read_line(0x12, 4);
  settle(env);
  expect_error_log(env, kErrMemRead, 4, 0);
  env.read_line(0x13, 5);
  env.read_line(0x14, 4);
  settle(env);
  clear_log(env);

  // The read of a partial write: no change to the line
  env.arm_fault(kKindData, false, layout.data_address(6), false, memory_resp(env));
  const Bytes bytes = random_bytes(env.rng(), 64);
  write_mask(env, 0x15, 6, bytes.data(), 0x0000ffff0000ffffull);
  settle(env);
  expect_error_log(env, kErrMemRead, 6, 0);
  env.read_line(0x16, 6);
  settle(env);
  clear_log(env);

  // Node fetches of nodes not looked up since INIT, at level 0 and level 1
  for (int level = 0; level < 2 && level < layout.levels(); ++level) {
    const uint64_t node = layout.nodes(level) / 2 + static_cast<uint64_t>(level);
    const uint64_t line = node << (3 * (level + 1));
    env.arm_fault(kKindNode, false, layout.node_address(level, node), false, memory_resp(env));
    env.read_line(0x17, line);
    settle(env);
    expect_error_log(env, kErrMemRead, static_cast<uint32_t>(node), 0x10u | static_cast<uint32_t>(level));
    env.write_random_line(0x18, line);
    env.read_line(0x19, line);
    settle(env);
    clear_log(env);
  }

  // A persistent error fails every read of the line until it is cleared
  env.arm_fault(kKindData, false, layout.data_address(7), true, memory_resp(env));
  for (int i = 0; i < 3; ++i) env.read_line(static_cast<uint8_t>(0x1a + i), 7);
  settle(env);
  if (err_count(env, kErrMemRead) != 3) env.fail("ERR_COUNT_5 is %u after three failed reads", err_count(env, kErrMemRead));
  env.clear_faults();
  env.read_line(0x1d, 7);
  settle(env);
  expect_state(env, kStateReady, "after read errors");
  env.flush();
  env.check_image();
  env.check_registers();
}

// ============================================================================
// Memory errors on writes
// ============================================================================

// An error answer on a data write, a MAC write, a node write-back and a node
// write of INIT locks the block with MEM_WRITE
TB_TEST(mec_mem_error_writes) {
  const Layout layout = random_layout(env, 9);
  env.reg_write(kRegIrqEnable, kIrqLocked);

  for (int kind : {kKindData, kKindMac}) {
    restart(env, layout);
    env.write_random_line(1, 1);
    settle(env);
    const uint64_t address =
        kind == kKindData ? env.layout().data_address(2) : env.layout().mac_address(2) & ~uint64_t{15};
    env.arm_fault(kind, true, address, false, memory_resp(env));
    env.write_random_line(2, 2);
    settle(env);
    expect_state(env, kStateLocked, kind == kKindData ? "after a data write error" : "after a MAC write error");
    expect_error_log(env, kErrMemWrite, 2, 0);
    if (!env.irq()) env.fail("irq low in LOCKED with its enable set");
    env.read_line(3, 1);
    settle(env);
    env.check_registers();
  }

  // Write-back in a flush
  restart(env, layout);
  env.write_random_line(1, 9);
  settle(env);
  env.arm_fault(kKindNode, true, env.layout().node_address(0, 1), false, memory_resp(env));
  const uint32_t state = env.flush_to_end();
  if (state != kStateLocked) env.fail("FLUSH with a node write error ended in STATE %u", state);
  expect_error_log(env, kErrMemWrite, 1, 0x10);
  env.check_registers();

  // Node write of INIT
  env.zeroize();
  clear_log(env);
  env.arm_fault(kKindNode, true, layout.node_address(1, 3), false, memory_resp(env));
  env.load_keys(env.random_keys(env.chance(0.5)));
  env.configure(layout, false);
  if (env.init()) env.fail("INIT reached READY with a node write error");
  expect_state(env, kStateLocked, "after a node write error in INIT");
  expect_error_log(env, kErrMemWrite, 3, 0x11);
  env.zeroize();
  env.check_registers();
}

// ============================================================================
// Counters at their limits
// ============================================================================

// A line one below the limit takes one more write, then refuses writes with
// COUNTER and keeps its data
TB_TEST(mec_line_counter_limit) {
  env.start(random_layout(env, 9), env.chance(0.5));
  const uint64_t line = 8 * (env.random() % 32) + env.random() % 8;
  LineBytes plaintext;
  const Bytes bytes = random_bytes(env.rng(), 64);
  std::memcpy(plaintext.data(), bytes.data(), 64);
  env.plant_line_counter(line, kCounterLimit - 1, plaintext);
  env.read_line(1, line);
  env.write_random_line(2, line);
  settle(env);
  env.write_random_line(3, line);
  const Bytes more = random_bytes(env.rng(), 64);
  write_mask(env, 4, line, more.data(), 0xff);
  settle(env);
  expect_error_log(env, kErrCounter, static_cast<uint32_t>(line), 0);
  env.read_line(5, line);
  env.write_random_line(6, line ^ 1);
  env.read_line(7, line ^ 1);
  settle(env);
  env.flush();
  env.check_image();
  env.check_registers();
}

// A node whose parent counter is one below the limit is written back once
// more, and the next write-back locks with PARENT. Run at level 0 and 1.
TB_TEST(mec_parent_counter_limit) {
  const Layout layout = random_layout(env, largest_lines_log(env, 12));
  for (int level = 0; level < 2; ++level) {
    if (env.state() != kStateOff) env.zeroize();
    env.start(layout, env.chance(0.5), false);
    clear_log(env);
    const uint64_t node = env.random() % env.layout().nodes(level);
    const uint64_t line = (node << (3 * (level + 1))) + env.random() % (uint64_t{1} << (3 * (level + 1)));
    env.plant_parent_counter(level, node, kCounterLimit - 1);
    env.write_random_line(1, line);
    settle(env);
    env.flush();
    env.check_image();
    env.write_random_line(2, line);
    settle(env);
    const uint32_t state = env.flush_to_end();
    if (state != kStateLocked) env.fail("level %d: FLUSH past the parent counter limit ended in STATE %u", level, state);
    expect_error_log(env, kErrParent, static_cast<uint32_t>(node), 0x10u | static_cast<uint32_t>(level));
    env.check_registers();
  }
}

}  // namespace tb
