// ============================================================================
// tb_tests_attack.cpp : tampered, replayed and spliced memory images
// ============================================================================

#include <cstdio>
#include <cstring>
#include <set>

#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint32_t kIrqAll = 0x1f;

// A region with four node levels where the build allows it
int attack_lines_log(Env& env) { return largest_lines_log(env, 13); }

void begin(Env& env, const Layout& layout, bool lock) {
  if (env.state() != kStateOff) env.zeroize();
  env.start(layout, env.chance(0.5), lock);
  // Zeroize and INIT leave the log, so each round clears it for its own error
  env.reg_write(kRegCmd, kCmdErrClear);
  env.reg_write(kRegIrqEnable, kIrqAll);
}

// After the failing request: the block is LOCKED with its interrupt, or
// still serves other lines
void after_failure(Env& env, bool lock, uint64_t good_line) {
  settle(env);
  const uint32_t state = env.state();
  if (lock) {
    if (state != kStateLocked) env.fail("STATE %u after a MAC failure with LOCK_ON_FAIL set, expected LOCKED", state);
    if (!(env.reg_read(kRegIrqStatus) & kIrqLocked)) env.fail("IRQ_STATUS.LOCKED clear after the lock");
    if (!env.irq()) env.fail("irq low with LOCKED enabled and set");
    // Requests in LOCKED are refused with STATE and reach no memory
    const uint64_t reads = env.memory().reads_taken[kKindData] + env.memory().reads_taken[kKindNode];
    env.read_line(0x50, good_line);
    env.write_random_line(0x51, good_line);
    settle(env);
    const uint64_t after = env.memory().reads_taken[kKindData] + env.memory().reads_taken[kKindNode];
    if (after != reads) env.fail("%llu memory reads in LOCKED", static_cast<unsigned long long>(after - reads));
  } else {
    if (state != kStateReady) env.fail("STATE %u after a MAC failure with LOCK_ON_FAIL clear, expected READY", state);
    env.read_line(0x52, good_line);
    settle(env);
  }
  env.check_registers();
}

// First line below node j of level m
uint64_t first_line(int level, uint64_t node) { return node << (3 * (level + 1)); }

// A node of the level none of whose lines has been looked up, walking from
// a random start
uint64_t fresh_node(Env& env, int level, const std::set<uint64_t>& used_lines) {
  const uint64_t count = env.layout().nodes(level);
  const uint64_t start = env.random() % count;
  for (uint64_t step = 0; step < count; ++step) {
    const uint64_t node = (start + step) % count;
    bool used = false;
    for (uint64_t line : used_lines) used = used || (line >> (3 * (level + 1))) == node;
    if (!used) return node;
  }
  env.fail("test error: no fresh node at level %d", level);
  return 0;
}

// ============================================================================
// Data line and MAC
// ============================================================================

// A flipped bit in a data line or its MAC fails the read and a partial write,
// and a full-line write replaces the line
void attack_line(Env& env, bool lock, bool in_mac) {
  begin(env, random_layout(env, 9), lock);
  for (uint64_t line = 0; line < 8; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
  settle(env);
  const uint64_t target = 3;
  const uint64_t address = in_mac ? env.layout().mac_address(target) + env.random() % 8
                                  : env.layout().data_address(target) + env.random() % 64;
  env.flip_bit(address, static_cast<int>(env.random() % 8));
  env.read_line(0x10, target);
  settle(env);
  expect_error_log(env, kErrDataMac, static_cast<uint32_t>(target), 0);
  if (!lock) {
    const Bytes bytes = random_bytes(env.rng(), 64);
    write_mask(env, 0x11, target, bytes.data(), 0xff00ff00ff00ff00ull);
    settle(env);
    env.write_random_line(0x12, target);
    env.read_line(0x13, target);
    settle(env);
    env.flush();
    env.check_image();
  }
  after_failure(env, lock, 5);
}

// A line and its MAC from an earlier write, put back
void attack_replay_line(Env& env, bool lock) {
  begin(env, random_layout(env, 9), lock);
  const uint64_t target = env.random() % 16;
  env.write_random_line(1, target);
  settle(env);
  uint8_t old_data[64];
  uint8_t old_mac[8];
  env.memory().image.read(env.layout().data_address(target), old_data, 64);
  env.memory().image.read(env.layout().mac_address(target), old_mac, 8);
  env.write_random_line(2, target);
  settle(env);
  env.poke(env.layout().data_address(target), old_data, 64);
  env.poke(env.layout().mac_address(target), old_mac, 8);
  env.read_line(3, target);
  settle(env);
  expect_error_log(env, kErrDataMac, static_cast<uint32_t>(target), 0);
  after_failure(env, lock, (target + 1) % 16);
}

// Line A and its MAC copied over line B, both written once, so they carry
// the same counter and differ only in the index
void attack_splice(Env& env, bool lock) {
  begin(env, random_layout(env, 9), lock);
  const uint64_t a = 2 + env.random() % 8;
  const uint64_t b = 20 + env.random() % 8;
  env.write_random_line(1, a);
  env.write_random_line(2, b);
  settle(env);
  const Layout& layout = env.layout();
  uint8_t data[64];
  uint8_t mac[8];
  env.memory().image.read(layout.data_address(a), data, 64);
  env.memory().image.read(layout.mac_address(a), mac, 8);
  env.poke(layout.data_address(b), data, 64);
  env.poke(layout.mac_address(b), mac, 8);
  env.read_line(3, b);
  env.read_line(4, a);
  settle(env);
  expect_error_log(env, kErrDataMac, static_cast<uint32_t>(b), 0);
  after_failure(env, lock, a);
}

// ============================================================================
// Nodes at every level
// ============================================================================

// A flipped bit in a node's counters or MAC, at every level, on a node none
// of whose lines has been looked up since INIT. The request below fails with
// NODE_MAC, and so does the next one, because a failed node is not cached.
// With the bit flipped back the node verifies. A flip of byte 63 is ignored.
void attack_node(Env& env, bool lock, bool in_mac) {
  const Layout layout = random_layout(env, attack_lines_log(env));
  begin(env, layout, lock);
  std::set<uint64_t> used;
  for (int level = env.layout().levels() - 1; level >= 0; --level) {
    if (lock && env.state() != kStateReady) begin(env, layout, lock);
    if (lock) used.clear();
    const uint64_t node = fresh_node(env, level, used);
    const uint64_t line = first_line(level, node) + env.random() % (uint64_t{1} << (3 * (level + 1)));
    const uint64_t address = env.layout().node_address(level, node);
    const uint64_t byte = in_mac ? 56 + env.random() % 7 : env.random() % 56;
    const int bit = static_cast<int>(env.random() % 8);
    env.note("level %d node %llu, flipped byte %llu bit %d, read of line %llu", level,
             static_cast<unsigned long long>(node), static_cast<unsigned long long>(byte), bit,
             static_cast<unsigned long long>(line));
    env.flip_bit(address + byte, bit);
    env.memory().log_accesses = true;
    env.memory().clear_log();
    const uint64_t since = env.cycle();
    env.read_line(0x20, line);
    settle(env);
    if (!env.memory().was_read(address, since)) env.fail("node %llu of level %d was not fetched",
                                                         static_cast<unsigned long long>(node), level);
    expect_error_log(env, kErrNodeMac, static_cast<uint32_t>(node), 0x10u | static_cast<uint32_t>(level));
    used.insert(line);
    if (lock) {
      after_failure(env, true, line ^ 1);
      continue;
    }
    env.write_random_line(0x21, line);
    settle(env);
    env.flip_bit(address + byte, bit);
    env.flip_bit(address + 63, static_cast<int>(env.random() % 8));
    env.write_random_line(0x22, line);
    env.read_line(0x23, line);
    settle(env);
    env.reg_write(kRegCmd, kCmdErrClear);
  }
  if (!lock) {
    env.flush();
    env.check_image();
    after_failure(env, false, 1);
  }
}

// Two nodes of one level swapped right after INIT: same counters, so only
// the index in the IV tells them apart
void attack_swap_nodes(Env& env, bool lock) {
  const Layout layout = random_layout(env, attack_lines_log(env));
  begin(env, layout, lock);
  std::set<uint64_t> used;
  for (int level : {0, env.layout().levels() > 2 ? 1 : 0}) {
    if (env.state() != kStateReady) {
      begin(env, layout, lock);
      used.clear();
    }
    const uint64_t a = fresh_node(env, level, used);
    used.insert(first_line(level, a));
    const uint64_t b = fresh_node(env, level, used);
    used.insert(first_line(level, b));
    env.swap(env.layout().node_address(level, a), env.layout().node_address(level, b), 64);
    const uint64_t line = first_line(level, a);
    env.read_line(0x30, line);
    settle(env);
    expect_error_log(env, kErrNodeMac, static_cast<uint32_t>(a), 0x10u | static_cast<uint32_t>(level));
    if (lock) {
      after_failure(env, true, line ^ 1);
    } else {
      env.swap(env.layout().node_address(level, a), env.layout().node_address(level, b), 64);
      env.write_random_line(0x31, line);
      env.read_line(0x32, line);
      settle(env);
      env.reg_write(kRegCmd, kCmdErrClear);
    }
  }
  if (!lock) {
    env.flush();
    env.check_image();
    after_failure(env, false, 1);
  }
}

// A level-0 node written back twice, its first version put back once the
// cache has evicted it. The model does not track the evicted cache, so the
// harness judges the read: SLVERR, NODE_MAC at level 0.
void attack_replay_node(Env& env, bool lock) {
  const int lines_log = largest_lines_log(env, 13);
  begin(env, random_layout(env, lines_log), lock);
  const Layout& layout = env.layout();
  const uint64_t target_line = env.random() % 64;
  const uint64_t node = target_line / 8;
  const uint64_t address = layout.node_address(0, node);

  env.write_random_line(1, target_line);
  settle(env);
  env.flush();
  uint8_t first_version[64];
  env.memory().image.read(address, first_version, 64);
  env.write_random_line(2, target_line);
  settle(env);
  env.flush();
  env.check_image();

  // Reads of fresh lines far away evict the node, clean
  set_pressure(env, 0);
  const uint64_t entries = static_cast<uint64_t>(env.build().meta_entries);
  const uint64_t stride = 64;
  const uint64_t half = layout.lines() / 2;
  for (uint64_t i = 0; i < 6 * entries; ++i) {
    const uint64_t line = half + (i * stride) % half + env.random() % 8 * 8;
    env.read_line(static_cast<uint8_t>(i), line);
  }
  settle(env);

  env.poke(address, first_version, 64);
  env.memory().log_accesses = true;
  env.memory().clear_log();
  const uint64_t since = env.cycle();
  HostRequest read;
  read.id = 0x40;
  read.address = 64 * target_line;
  read.len = 3;
  read.judged = true;
  read.judged_error = kErrNodeMac;
  read.judged_irq = kIrqError | (lock ? kIrqLocked : 0u);
  env.submit(read);
  settle(env);
  if (!env.memory().was_read(address, since)) {
    env.fail("node %llu was still cached after %llu reads elsewhere, so the replay was not fetched",
             static_cast<unsigned long long>(node), static_cast<unsigned long long>(6 * entries));
  }
  expect_error_log(env, kErrNodeMac, static_cast<uint32_t>(node), 0x10);
  const uint32_t state = env.state();
  if (state != (lock ? kStateLocked : kStateReady)) env.fail("STATE %u after the replayed node", state);
  if (lock) env.zeroize();
  env.check_registers();
}

}  // namespace

TB_TEST(mec_attack_data_bit) { attack_line(env, false, false); }
TB_TEST(mec_attack_data_bit_lock) { attack_line(env, true, false); }
TB_TEST(mec_attack_mac_bit) { attack_line(env, false, true); }
TB_TEST(mec_attack_mac_bit_lock) { attack_line(env, true, true); }
TB_TEST(mec_attack_replay_line) { attack_replay_line(env, false); }
TB_TEST(mec_attack_replay_line_lock) { attack_replay_line(env, true); }
TB_TEST(mec_attack_splice) { attack_splice(env, false); }
TB_TEST(mec_attack_splice_lock) { attack_splice(env, true); }
TB_TEST(mec_attack_node_counter) { attack_node(env, false, false); }
TB_TEST(mec_attack_node_counter_lock) { attack_node(env, true, false); }
TB_TEST(mec_attack_node_mac) { attack_node(env, false, true); }
TB_TEST(mec_attack_node_mac_lock) { attack_node(env, true, true); }
TB_TEST(mec_attack_swap_nodes) { attack_swap_nodes(env, false); }
TB_TEST(mec_attack_swap_nodes_lock) { attack_swap_nodes(env, true); }
TB_TEST(mec_attack_replay_node) { attack_replay_node(env, false); }
TB_TEST(mec_attack_replay_node_lock) { attack_replay_node(env, true); }

}  // namespace tb
