// ============================================================================
// tb_tests_reset.cpp : DEFLATE reset tests
// ============================================================================

#include <cstdio>

#include "Vade_dfl_top.h"
#include "tb_tests.h"

namespace tb {

namespace {

void expect_cleared(Env& env, const char* when) {
  const uint32_t checks[][2] = {{kRegCtrl, 0x3},    {kRegStatus, 0x1}, {kRegIrqStatus, 0},
                                {kRegCpl0, 0},      {kRegCpl1, 0},     {kRegCpl2, 0},
                                {kRegJobsCmp, 0},   {kRegJobsDec, 0},  {kRegErrCountBase + 4 * 2, 0},
                                {kRegErrCountBase + 4 * 9, 0}};
  for (const auto& check : checks) {
    const uint32_t value = env.reg_read(check[0]);
    if (value != check[1]) {
      env.fail("%s: register 0x%03x reads 0x%08x, expected 0x%08x", when, check[0], value, check[1]);
    }
  }
}

void traffic(Env& env, int jobs, int salt) {
  for (int i = 0; i < jobs; ++i) {
    const size_t length = env.random() % 20000;
    if (i % 2 == 0) {
      env.compress(i % 4 == 0 ? text_bytes(salt + i, length) : planted_bytes(env.rng(), length, 20));
    } else {
      const std::vector<uint8_t> plain = text_bytes(salt + i, length);
      env.decompress(zlib_deflate(plain, 1 + i % 9), static_cast<uint32_t>(plain.size()));
    }
  }
}

}  // namespace

// ============================================================================
// Reset alone
// ============================================================================

TB_TEST(dfl_reset_alone) {
  expect_cleared(env, "after the first reset");
  for (int cycles : {1, 2, 3, 17}) {
    env.reg_write(kRegCtrl, 0x300);
    env.reset(cycles);
    expect_cleared(env, "after a reset alone");
  }
  env.compress(text_bytes(1, 5000));
  env.decompress(zlib_deflate(text_bytes(2, 5000), 6), 5000);
  env.run_until_idle();
}

// ============================================================================
// Reset in mid-traffic
// ============================================================================

TB_TEST(dfl_reset_mid_traffic) {
  env.job_free_order = true;
  env.packet_gap_max = 3;
  for (int round = 0; round < 5; ++round) {
    env.in_valid_probability[kCompress] = 0.6 + 0.08 * round;
    env.out_ready_probability[kDecompress] = 0.9 - 0.08 * round;
    traffic(env, 8, 100 * round);
    env.run_cycles(200 + env.random() % (2000 + 3000 * round));
    std::printf("round %d: reset at cycle %llu with %zu compress and %zu decompress jobs outstanding\n", round,
                static_cast<unsigned long long>(env.cycle()), env.outstanding(kCompress),
                env.outstanding(kDecompress));
    env.reset(1 + static_cast<int>(env.random() % 10));
    expect_cleared(env, "after a reset in mid-traffic");
    // A short run after the reset must pass in full
    traffic(env, 2, 1000 + 100 * round);
    env.run_until_idle();
  }
}

// ============================================================================
// Accesses in the first cycle after reset
// ============================================================================

// Jobs, input beats and register accesses are offered from the cycle in
// which rst_n rises, so each port's first transfer comes in the first cycle
// its ready is high. The handshake cycles are printed and each transfer must
// then behave normally.
TB_TEST(dfl_reset_first_cycle) {
  env.job_gap_max = 0;
  env.axi_delay_max = 0;
  env.in_valid_probability[kCompress] = 1.0;
  env.in_valid_probability[kDecompress] = 1.0;
  for (int round = 0; round < 6; ++round) {
    const bool compress_first = round % 2 == 0;
    const bool mid_traffic = round >= 2;
    if (mid_traffic) {
      traffic(env, 4, 50 * round);
      env.run_cycles(500 + env.random() % 2000);
    }

    uint64_t release = 0;
    uint64_t first_ready[6] = {};
    bool ctrl_written = false;
    uint32_t id_read = 0;
    env.sample_hook = [&]() {
      Vade_dfl_top* top = env.dut();
      const bool ready[6] = {top->job_ready != 0,      top->deflate_in_tready != 0, top->inflate_in_tready != 0,
                             top->s_axil_awready != 0, top->s_axil_wready != 0,     top->s_axil_arready != 0};
      for (int port = 0; port < 6; ++port) {
        if (ready[port] && first_ready[port] == 0) first_ready[port] = env.cycle() + 1;
      }
    };
    env.reset(2 + round, false, [&]() {
      release = env.cycle();
      const std::vector<uint8_t> plain = text_bytes(round, 3000);
      const std::vector<uint8_t> stream = zlib_deflate(plain, 6);
      if (compress_first) {
        env.compress(text_bytes(round + 10, 2000));
        env.decompress(stream, 3000);
      } else {
        env.decompress(stream, 3000);
        env.compress(text_bytes(round + 10, 2000));
      }
      AxiOp write;
      write.write = true;
      write.address = kRegCtrl;
      write.data = 0x103;
      write.done = [&ctrl_written](uint32_t) { ctrl_written = true; };
      env.axi_queue(write);
      AxiOp read;
      read.address = kRegId;
      read.done = [&id_read](uint32_t value) { id_read = value; };
      env.axi_queue(read);
    });
    env.run_until_idle();
    env.sample_hook = nullptr;

    std::printf("round %d: rst_n rose after cycle %llu; first ready: job +%lld, deflate_in +%lld, inflate_in "
                "+%lld, awready +%lld, wready +%lld, arready +%lld\n",
                round, static_cast<unsigned long long>(release),
                static_cast<long long>(first_ready[0] - release), static_cast<long long>(first_ready[1] - release),
                static_cast<long long>(first_ready[2] - release), static_cast<long long>(first_ready[3] - release),
                static_cast<long long>(first_ready[4] - release), static_cast<long long>(first_ready[5] - release));
    if (id_read != kDflId) env.fail("ID read in the first cycle after reset returned 0x%08x", id_read);
    if (!ctrl_written) env.fail("CTRL write offered from the first cycle after reset did not complete");
    const uint32_t ctrl = env.reg_read(kRegCtrl);
    if (ctrl != 0x103) env.fail("CTRL reads 0x%08x after the first-cycle write of 0x103", ctrl);
    env.reg_write(kRegCtrl, 0x3);

    const JobRecord& first = env.job(static_cast<int>(env.job_count()) - 2);
    if (first.accept_cycle != first_ready[0]) {
      env.fail("first job taken in cycle %llu, job_ready first high in cycle %llu",
               static_cast<unsigned long long>(first.accept_cycle),
               static_cast<unsigned long long>(first_ready[0]));
    }
  }
}

}  // namespace tb
