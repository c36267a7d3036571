// ============================================================================
// tb_tests_reset.cpp : zeroize and reset, alone, in traffic and after
// ============================================================================

#include <cstdio>

#include "Vade_mec_top.h"
#include "tb_tests.h"

namespace tb {

namespace {

// Cycle the ZEROIZE write takes effect and the first cycle irq is high with
// only ZEROIZE_DONE enabled
struct ZeroizeTiming {
  uint64_t effect = 0;
  uint64_t done = 0;
};

ZeroizeTiming timed_zeroize(Env& env) {
  env.reg_write(kRegIrqStatus, kIrqZeroizeDone);
  env.reg_write(kRegIrqEnable, kIrqZeroizeDone);
  ZeroizeTiming timing;
  const uint64_t before = env.zeroize_effect_cycle;
  const uint64_t issued = env.cycle();
  env.sample_hook = [&env, &timing, issued]() {
    if (timing.done == 0 && env.cycle() > issued && env.dut()->irq) timing.done = env.cycle() + 1;
  };
  env.reg_write(kRegCmd, kCmdZeroize);
  env.run_until([&env, before] { return env.zeroize_effect_cycle != before; }, 16);
  timing.effect = env.zeroize_effect_cycle;
  const uint64_t bound = static_cast<uint64_t>(env.build().zeroize_cycles());
  env.run_until([&timing] { return timing.done != 0; }, bound + 64);
  env.sample_hook = nullptr;
  if (timing.done == 0) {
    env.fail("ZEROIZE_DONE not raised within %llu cycles of the command", static_cast<unsigned long long>(bound + 64));
  } else if (timing.done - timing.effect > bound + 1) {
    // irq follows IRQ_STATUS one cycle after the bit is set
    env.fail("ZEROIZE_DONE seen on irq %llu cycles after the command took effect, bound %llu",
             static_cast<unsigned long long>(timing.done - timing.effect), static_cast<unsigned long long>(bound));
  }
  std::printf("zeroize: ZEROIZE_DONE on irq %llu cycles after the command took effect (ZEROIZE_CYCLES %llu)\n",
              static_cast<unsigned long long>(timing.done - timing.effect), static_cast<unsigned long long>(bound));
  const uint64_t end = env.cycle() + 100000;
  while (env.cycle() < end) {
    const uint32_t state = env.reg_read(kRegState);
    if ((state & 7) == kStateOff && !(state & 8)) break;
  }
  const uint32_t state = env.reg_read(kRegState);
  if (state != 0) env.fail("STATE 0x%03x after zeroize, expected OFF with no key marked", state);
  env.reg_write(kRegIrqEnable, 0);
  return timing;
}

void expect_reset_values(Env& env, const char* when) {
  const uint32_t checks[][2] = {{kRegState, 0},      {kRegLinesLog, 9},  {kRegLockOnFail, 0}, {kRegDataBaseLo, 0},
                                {kRegMetaBaseLo, 0}, {kRegIrqStatus, 0}, {kRegIrqEnable, 0},  {kRegErrCode, 0},
                                {kRegCntReads, 0},   {kRegCntWrites, 0}, {kRegErrCountBase, 0}};
  for (const auto& check : checks) {
    const uint32_t value = env.reg_read(check[0]);
    if (value != check[1]) env.fail("%s: register 0x%03x reads 0x%08x, expected 0x%08x", when, check[0], value, check[1]);
  }
  if (env.irq()) env.fail("%s: irq high", when);
}

// Traffic that keeps memory busy
void busy_traffic(Env& env, int bursts) {
  random_traffic(env, bursts, 0, env.layout().lines(), 0.6);
}

// New keys, INIT, a short run and the full image check
void prove_usable(Env& env, const Layout& layout) {
  env.start(layout, env.chance(0.5));
  set_pressure(env, 1);
  busy_traffic(env, 60);
  settle(env);
  env.flush();
  env.check_image();
  env.check_registers();
}

}  // namespace

// ============================================================================
// Zeroize
// ============================================================================

// Zeroize in OFF with keys loaded, in READY, in LOCKED and while INIT runs.
// Each ends in OFF within the bound with every key mark cleared, and INIT
// then needs every key again.
TB_TEST(mec_zeroize_alone) {
  const Layout layout = random_layout(env, 10);
  env.load_keys(env.random_keys(false));
  timed_zeroize(env);
  env.configure(layout, false);
  env.reg_write(kRegCmd, kCmdInit);
  if (env.state() != kStateOff) env.fail("INIT accepted after a zeroize with no keys loaded again");

  env.start(layout, true);
  env.write_random_line(1, 1);
  settle(env);
  timed_zeroize(env);
  env.load_key(kKeyNonce, false, env.random_nonce());
  env.reg_write(kRegCmd, kCmdInit);
  if (env.state() != kStateOff) env.fail("INIT accepted with a nonce alone after a zeroize");

  // LOCKED
  env.start(layout, false, true);
  env.write_random_line(2, 2);
  settle(env);
  env.flip_bit(env.layout().data_address(2), 0);
  env.read_line(3, 2);
  settle(env);
  if (env.state() != kStateLocked) env.fail("no lock after a MAC failure with LOCK_ON_FAIL set");
  timed_zeroize(env);

  // While the init engine writes nodes; no memory transaction starts after
  // the command takes effect, which the memory port checks
  env.load_keys(env.random_keys(true));
  Layout large = layout;
  large.lines_log = largest_lines_log(env, 12);
  env.configure(large, false);
  env.reg_write(kRegCmd, kCmdInit);
  env.run_cycles(200 + env.random() % 400);
  if (env.state() != kStateInit) env.fail("INIT ended within 600 cycles, so the zeroize does not meet it");
  timed_zeroize(env);

  // A second ZEROIZE during a zeroize changes nothing
  env.reg_write(kRegCmd, kCmdZeroize);
  env.reg_write(kRegCmd, kCmdZeroize);
  env.zeroize();
  prove_usable(env, layout);
}

// Zeroize with host bursts and memory transactions in flight. Bursts
// answered before it took effect match the model, every beat from then on is
// SLVERR with zeros, and no memory transaction starts after it.
TB_TEST(mec_zeroize_mid_traffic) {
  const Layout layout = random_layout(env, 12);
  for (int round = 0; round < 4; ++round) {
    env.start(layout, env.chance(0.5));
    set_pressure(env, 1 + round % 3);
    for (uint64_t line = 0; line < 32; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
    busy_traffic(env, 120);
    env.run_cycles(100 + env.random() % 800);
    std::printf("round %d: zeroize at cycle %llu with %zu host bursts and %zu memory transactions in flight\n", round,
                static_cast<unsigned long long>(env.cycle()), env.outstanding(),
                env.memory().reads_in_flight() + env.memory().writes_in_flight());
    env.zeroize(false);
    busy_traffic(env, 20);
    settle(env);
    env.zeroize();
    env.check_registers();
  }
  prove_usable(env, layout);
}

// A host read, a host write and a key write offered so that they are taken
// in the cycle the ZEROIZE takes effect: the bursts are answered SLVERR and
// the key is cleared with the others
TB_TEST(mec_zeroize_first_cycle) {
  const Layout layout = random_layout(env, 9);
  for (int round = 0; round < 4; ++round) {
    env.start(layout, env.chance(0.5));
    env.write_random_line(1, 1);
    settle(env);
    env.axi_delay_max = 0;
    bool queued = false;
    uint64_t both_taken = 0;
    env.sample_hook = [&]() {
      Vade_mec_top* top = env.dut();
      const bool aw = top->s_axil_awvalid && top->s_axil_awready;
      const bool w = top->s_axil_wvalid && top->s_axil_wready;
      if (!queued && (aw || w) && (top->s_axil_awaddr & 0xffc) == kRegCmd && top->s_axil_wdata == kCmdZeroize) {
        // Address and data go out together with no delay drawn
        queued = true;
        both_taken = env.cycle() + 1;
        if (round % 2 == 0) env.read_line(0x61, 1);
        if (round % 2 == 1) env.write_random_line(0x62, 1);
        env.key_queue(kKeyK1, false, random_bytes(env.rng(), 16));
      }
    };
    env.reg_write(kRegCmd, kCmdZeroize);
    env.sample_hook = nullptr;
    settle(env);
    env.zeroize();
    const uint32_t state = env.reg_read(kRegState);
    if (state & 0x10) env.fail("K1 taken in the cycle the ZEROIZE took effect is still marked loaded");
    std::printf("round %d: command taken in cycle %llu, took effect in %llu\n", round,
                static_cast<unsigned long long>(both_taken), static_cast<unsigned long long>(env.zeroize_effect_cycle));
    env.check_registers();
    env.axi_delay_max = 2;
  }
  prove_usable(env, layout);
}

// ============================================================================
// Reset
// ============================================================================

// Reset in OFF, READY, LOCKED and while INIT runs: every register back to
// its reset value, keys lost, and the region needs a new INIT
TB_TEST(mec_reset_alone) {
  const Layout layout = random_layout(env, 10);
  expect_reset_values(env, "after the first reset");
  for (int round = 0; round < 4; ++round) {
    if (round >= 1) env.start(layout, env.chance(0.5), round == 2);
    if (round == 1) {
      env.write_random_line(1, 1);
      settle(env);
    }
    if (round == 2) {
      env.write_random_line(1, 1);
      settle(env);
      env.flip_bit(env.layout().data_address(1), 3);
      env.read_line(2, 1);
      settle(env);
      if (env.state() != kStateLocked) env.fail("no lock after a MAC failure with LOCK_ON_FAIL set");
    }
    if (round == 3) {
      env.zeroize();
      env.load_keys(env.random_keys(false));
      env.configure(layout, false);
      env.reg_write(kRegCmd, kCmdInit);
      env.run_cycles(100);
    }
    env.reset(1 + static_cast<int>(env.random() % 8));
    expect_reset_values(env, "after a reset alone");
    env.configure(layout, false);
    env.reg_write(kRegCmd, kCmdInit);
    if (env.state() != kStateOff) env.fail("INIT accepted after a reset with no key loaded");
    env.check_registers();
  }
  prove_usable(env, layout);
}

// Reset with host bursts, walks, write-backs and memory transactions in
// flight, then a full run on the same memory
TB_TEST(mec_reset_mid_traffic) {
  const Layout layout = random_layout(env, 12);
  for (int round = 0; round < 3; ++round) {
    env.start(layout, env.chance(0.5));
    set_pressure(env, 1 + round % 3);
    busy_traffic(env, 100);
    env.run_cycles(200 + env.random() % 1500);
    if (round % 2 == 1) env.reg_write(kRegCmd, kCmdFlush);
    std::printf("round %d: reset at cycle %llu with %zu host bursts and %zu memory transactions in flight\n", round,
                static_cast<unsigned long long>(env.cycle()), env.outstanding(),
                env.memory().reads_in_flight() + env.memory().writes_in_flight());
    env.reset(1 + static_cast<int>(env.random() % 8));
    expect_reset_values(env, "after a reset in mid-traffic");
    env.check_registers();
  }
  prove_usable(env, layout);
}

// Host bursts, a key write and register accesses offered from the cycle
// rst_n rises. The ready outputs rise within 2 cycles, the bursts are
// answered SLVERR with STATE, the key is stored and the registers answer.
TB_TEST(mec_reset_first_cycle) {
  const Layout layout = random_layout(env, 9);
  for (int round = 0; round < 4; ++round) {
    if (round >= 2) {
      env.start(layout, env.chance(0.5));
      busy_traffic(env, 60);
      env.run_cycles(300 + env.random() % 500);
    }
    uint64_t first_ready[5] = {};
    uint32_t id_read = 0;
    env.axi_delay_max = 0;
    env.sample_hook = [&]() {
      Vade_mec_top* top = env.dut();
      if (env.cycle() < env.release_cycle()) return;
      const bool ready[5] = {top->host_arready != 0, top->host_awready != 0, top->key_ready != 0,
                             top->s_axil_arready != 0, top->s_axil_awready != 0};
      for (int port = 0; port < 5; ++port) {
        if (ready[port] && first_ready[port] == 0) first_ready[port] = env.cycle() + 1;
      }
    };
    env.reset(2 + round, [&]() {
      env.read(0x71, 64 * (env.random() % 8));
      env.write_random_line(0x72, env.random() % 8);
      env.key_queue(kKeyK3, false, random_bytes(env.rng(), 16));
      AxiOp read;
      read.address = kRegId;
      read.done = [&id_read](uint32_t value) { id_read = value; };
      env.axi_queue(read);
      AxiOp write;
      write.write = true;
      write.address = kRegIrqEnable;
      write.data = kIrqError;
      env.axi_queue(write);
    });
    settle(env);
    env.sample_hook = nullptr;
    const uint64_t release = env.release_cycle();
    std::printf("round %d: first ready after the release: host AR +%lld, host AW +%lld, key +%lld, "
                "register AR +%lld, register AW +%lld\n",
                round, static_cast<long long>(first_ready[0] - release), static_cast<long long>(first_ready[1] - release),
                static_cast<long long>(first_ready[2] - release), static_cast<long long>(first_ready[3] - release),
                static_cast<long long>(first_ready[4] - release));
    static const char* const names[] = {"host_arready", "host_awready", "key_ready", "s_axil_arready",
                                        "s_axil_awready"};
    for (int port = 0; port < 5; ++port) {
      if (first_ready[port] == 0 || first_ready[port] > release + 2) {
        env.fail("%s first high %lld cycles after the release, the datasheet allows 2", names[port],
                 static_cast<long long>(first_ready[port] - release));
      }
    }
    if (id_read != kMecId) env.fail("ID read offered at the release returned 0x%08x", id_read);
    const uint32_t state = env.reg_read(kRegState);
    if (state != 0x40) env.fail("STATE 0x%03x after a K3 write at the release, expected K3 marked", state);
    env.axi_delay_max = 2;
    env.check_registers();
  }
  prove_usable(env, layout);
}

}  // namespace tb
