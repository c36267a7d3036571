// ============================================================================
// tb_tests_init.cpp : INIT refusals, key freshness and the INIT nonce
// ============================================================================

#include <cstdio>
#include <cstring>

#include "tb_tests.h"

namespace tb {

namespace {

// Keys and nonce of one period
struct Period {
  KeySet keys;
  Layout layout;
};

void expect_refused(Env& env, const char* why) {
  const uint32_t before = err_count(env, kErrKey);
  if (env.init()) {
    env.fail("INIT accepted with %s", why);
    env.zeroize();
    return;
  }
  const uint32_t after = err_count(env, kErrKey);
  if (after != before + 1) env.fail("INIT refused with %s: ERR_COUNT_9 went from %u to %u", why, before, after);
  const uint32_t state = env.reg_read(kRegState);
  if ((state & 7) != kStateOff) env.fail("STATE 0x%03x after INIT refused with %s", state, why);
}

void expect_accepted(Env& env, const char* what) {
  if (!env.init()) env.fail("INIT refused with %s", what);
}

uint32_t loaded_bits(Env& env) { return (env.reg_read(kRegState) >> 4) & 0xf; }

}  // namespace

// ============================================================================
// Refusals
// ============================================================================

TB_TEST(mec_init_refused) {
  Layout layout = random_layout(env, 9);
  env.configure(layout, false);

  // Nothing loaded, then keys without a nonce
  expect_refused(env, "no key loaded");
  KeySet keys = env.random_keys(false);
  env.load_key(kKeyK1, false, keys.k1);
  env.load_key(kKeyK2, false, keys.k2);
  env.load_key(kKeyK3, false, keys.k3);
  if (loaded_bits(env) != 0x7) env.fail("STATE key marks 0x%x after K1 to K3", loaded_bits(env));
  expect_refused(env, "no nonce loaded");

  // A refusal leaves the marks, so the nonce alone completes the set
  env.load_key(kKeyNonce, false, keys.nonce);
  expect_accepted(env, "K1 to K3 and a nonce of 128 bits");
  if (loaded_bits(env) != 0) env.fail("STATE key marks 0x%x after an accepted INIT", loaded_bits(env));

  // Outside OFF: INIT and key writes log KEY and change nothing
  env.load_key(kKeyK1, false, keys.k2);
  expect_reg(env, kRegErrCode, kErrKey, "ERR_CODE after a key write in READY");
  env.reg_write(kRegCmd, kCmdErrClear);
  const uint32_t key_errors = err_count(env, kErrKey);
  env.reg_write(kRegCmd, kCmdInit);
  if (err_count(env, kErrKey) != key_errors + 1) env.fail("INIT in READY did not log KEY");
  if (env.state() != kStateReady) env.fail("INIT in READY left READY");
  env.write_random_line(1, 3);
  env.read_line(2, 3);
  settle(env);

  // Stale keys: zeroize clears the marks, so a nonce alone is refused
  env.zeroize();
  if (loaded_bits(env) != 0) env.fail("STATE key marks 0x%x after zeroize", loaded_bits(env));
  env.load_key(kKeyNonce, false, env.random_nonce());
  expect_refused(env, "keys not loaded since the zeroize");

  // Mixed sizes
  keys = env.random_keys(true);
  env.load_key(kKeyK1, true, keys.k1);
  env.load_key(kKeyK2, false, Bytes(keys.k2.begin(), keys.k2.begin() + 16));
  env.load_key(kKeyK3, true, keys.k3);
  env.load_key(kKeyNonce, false, keys.nonce);
  expect_refused(env, "K2 of 128 bits beside 256-bit K1 and K3");
  env.load_key(kKeyK2, true, keys.k3);
  env.load_key(kKeyK3, false, Bytes(keys.k3.begin(), keys.k3.begin() + 16));
  expect_refused(env, "K3 of 128 bits beside 256-bit K1 and K2");

  // K1 equal to K2, at both sizes
  env.load_key(kKeyK2, true, keys.k1);
  env.load_key(kKeyK3, true, keys.k3);
  expect_refused(env, "256-bit K1 equal to K2");
  KeySet small = env.random_keys(false);
  env.load_keys(small);
  env.load_key(kKeyK2, false, small.k1);
  expect_refused(env, "128-bit K1 equal to K2");
  env.load_key(kKeyK2, false, small.k2);

  // Configurations: LINES_LOG out of range, overlapping areas, areas past 2^40
  const auto with_config = [&env](const Layout& bad, const char* why) {
    env.configure(bad, false);
    expect_refused(env, why);
  };
  Layout bad = layout;
  bad.lines_log = 8;
  with_config(bad, "LINES_LOG 8");
  bad.lines_log = env.build().max_lines_log + 1;
  with_config(bad, "LINES_LOG above MAX_LINES_LOG");
  bad.lines_log = 31;
  with_config(bad, "LINES_LOG 31");
  bad = layout;
  bad.meta_base = bad.data_base + 4096;
  with_config(bad, "the metadata inside the data area");
  bad = layout;
  bad.data_base = bad.meta_base;
  with_config(bad, "both areas at one base");
  bad = layout;
  bad.data_base = bad.meta_base + ((bad.meta_end() - bad.meta_base) / 4096) * 4096;
  if (bad.data_base < bad.meta_end()) with_config(bad, "the data area starting in the last metadata page");
  bad = layout;
  bad.data_base = (uint64_t{1} << 40) - 4096;
  bad.meta_base = 0;
  with_config(bad, "the data area past 2^40");
  bad = layout;
  bad.data_base = 0x100000;
  bad.meta_base = (uint64_t{1} << 40) - 4096;
  with_config(bad, "the metadata area past 2^40");

  // Areas that touch are accepted, and so is a data area ending at 2^40
  Layout touch = layout;
  touch.lines_log = 9;
  touch.data_base = 0x40000000ull + 4096 * (env.random() % 1024);
  touch.meta_base = touch.data_base + 64 * touch.lines();
  env.configure(touch, false);
  expect_accepted(env, "a metadata area starting at the end of the data area");
  env.write_random_line(3, touch.lines() - 1);
  env.read_line(4, touch.lines() - 1);
  settle(env);
  env.flush();
  env.check_image();

  env.zeroize();
  env.load_keys(env.random_keys(env.chance(0.5)));
  Layout edge = touch;
  edge.data_base = (uint64_t{1} << 40) - 64 * edge.lines();
  const uint64_t meta_bytes = edge.meta_end() - edge.meta_base;
  edge.meta_base = edge.data_base - (meta_bytes + 4095) / 4096 * 4096;
  env.configure(edge, false);
  expect_accepted(env, "the data area ending at 2^40");
  env.write_random_line(5, edge.lines() - 1);
  env.read_line(6, edge.lines() - 1);
  settle(env);
  env.flush();
  env.check_image();
  env.check_registers();
}

// ============================================================================
// Nonce
// ============================================================================

// Two periods under the same K1 to K3 with different nonces, a reset
// between them. Line 5 is written three times in each, so both periods sign
// IV {3, 0, 5}. The first period's line and MAC, and its level-0 node, fail
// in the second. INIT is refused when the nonce is stale.
TB_TEST(mec_mc03_nonce_replay) {
  Period first;
  first.keys = env.random_keys(env.chance(0.5));
  first.layout = random_layout(env, 9);
  env.load_keys(first.keys);
  env.configure(first.layout, false);
  expect_accepted(env, "the first period");
  for (int round = 0; round < 3; ++round) env.write_random_line(static_cast<uint8_t>(round), 5);
  for (uint64_t line = 16; line < 24; ++line) env.write_random_line(9, line);
  settle(env);
  env.flush();
  env.check_image();
  const MemoryImage::Snapshot old_image = env.memory().image.snapshot();
  const Layout& layout = first.layout;

  // Second period after a reset: same keys, new nonce
  env.reset();
  KeySet second = first.keys;
  do {
    second.nonce = env.random_nonce();
  } while (second.nonce == first.keys.nonce);
  env.load_keys(second);
  env.configure(layout, false);
  expect_accepted(env, "the same keys and a new nonce");

  // The old level-0 node of lines 16 to 23, put back before any lookup
  MemoryImage old_memory;
  old_memory.restore(old_image);
  uint8_t node[64];
  old_memory.read(layout.node_address(0, 2), node, 64);
  env.poke(layout.node_address(0, 2), node, 64);
  env.read_line(1, 17);
  settle(env);
  expect_error_log(env, kErrNodeMac, 2, 0x10);
  env.reg_write(kRegCmd, kCmdErrClear);

  for (int round = 0; round < 3; ++round) env.write_random_line(static_cast<uint8_t>(round), 5);
  settle(env);
  uint8_t data[64];
  uint8_t mac[8];
  old_memory.read(layout.data_address(5), data, 64);
  old_memory.read(layout.mac_address(5), mac, 8);
  env.poke(layout.data_address(5), data, 64);
  env.poke(layout.mac_address(5), mac, 8);
  env.read_line(2, 5);
  settle(env);
  expect_error_log(env, kErrDataMac, 5, 0);
  env.check_registers();

  // A nonce not loaded since the last INIT is stale
  env.zeroize();
  env.key_queue(kKeyK1, second.k256, second.k1);
  env.key_queue(kKeyK2, second.k256, second.k2);
  env.key_queue(kKeyK3, second.k256, second.k3);
  env.run_until([&env] { return env.key_idle(); }, 1000);
  expect_refused(env, "a stale nonce");
  env.load_key(kKeyNonce, false, env.random_nonce());
  expect_accepted(env, "a fresh nonce");
  env.check_registers();
}

// A second INIT under the same keys after a zeroize, the image of the first
// period replayed whole: every line read fails
TB_TEST(mec_init_second_period) {
  const KeySet keys = env.random_keys(env.chance(0.5));
  const Layout layout = random_layout(env, 9);
  env.load_keys(keys);
  env.configure(layout, false);
  expect_accepted(env, "the first period");
  for (uint64_t line = 0; line < 16; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
  settle(env);
  env.flush();
  const MemoryImage::Snapshot old_image = env.memory().image.snapshot();

  env.zeroize();
  KeySet again = keys;
  again.nonce = env.random_nonce();
  env.load_keys(again);
  env.configure(layout, false);
  expect_accepted(env, "the same keys and a new nonce");
  for (uint64_t line = 0; line < 16; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
  settle(env);
  env.flush();
  env.check_image();

  // Every line and MAC of the first period, put back
  MemoryImage old_memory;
  old_memory.restore(old_image);
  for (uint64_t line = 0; line < 16; ++line) {
    uint8_t data[64];
    uint8_t mac[8];
    old_memory.read(layout.data_address(line), data, 64);
    old_memory.read(layout.mac_address(line), mac, 8);
    env.poke(layout.data_address(line), data, 64);
    env.poke(layout.mac_address(line), mac, 8);
  }
  for (uint64_t line = 0; line < 16; ++line) env.read_line(static_cast<uint8_t>(line), line);
  settle(env);
  if (err_count(env, kErrDataMac) != 16) env.fail("ERR_COUNT_1 is %u after 16 replayed lines", err_count(env, kErrDataMac));
  env.check_registers();
}

}  // namespace tb
