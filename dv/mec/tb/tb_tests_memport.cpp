// ============================================================================
// tb_tests_memport.cpp : memory port against a memory that waits for WVALID
// ============================================================================

#include <cstdio>

#include "Vade_mec_top.h"
#include "tb_tests.h"

namespace tb {

namespace {

// No bound is given for INIT when awready waits for W, so a generous limit
constexpr uint64_t kInitLimit = 50000;

// AW taken only with wvalid high, W only for AWs taken, one beat per cycle on
// each channel and 64 cycles of latency
void wait_for_w(Env& env) {
  MemoryKnobs& memory = env.memory().knobs;
  memory.aw_waits_for_w = true;
  memory.w_before_aw = false;
  memory.aw_ready = 1.0;
  memory.w_ready = 1.0;
}

bool start_waiting(Env& env, const Layout& layout, bool k256) {
  env.load_keys(env.random_keys(k256));
  env.configure(layout, false);
  env.reg_write(kRegIrqStatus, kIrqInitDone);
  if (!env.init(kInitLimit)) {
    env.fail("INIT with a memory that waits for WVALID did not reach READY: mem_awvalid %d, mem_wvalid %d, "
             "%llu W beats and %llu node writes taken",
             env.dut()->mem_awvalid, env.dut()->mem_wvalid,
             static_cast<unsigned long long>(env.memory().write_beats),
             static_cast<unsigned long long>(env.memory().writes_taken[kKindNode]));
    return false;
  }
  const uint32_t irq_status = env.reg_read(kRegIrqStatus);
  if (!(irq_status & kIrqInitDone)) env.fail("READY after INIT with IRQ_STATUS 0x%02x, INIT_DONE clear", irq_status);
  std::printf("INIT: %llu node writes in %llu cycles\n", static_cast<unsigned long long>(env.image().init_writes()),
              static_cast<unsigned long long>(env.init_cycles()));
  return true;
}

// Full and partial writes, reads of written and fresh lines, random bursts
void write_read_traffic(Env& env) {
  for (uint64_t line = 0; line < 24; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
  for (uint64_t line = 24; line < 40; ++line) {
    const Bytes bytes = random_bytes(env.rng(), 64);
    write_mask(env, static_cast<uint8_t>(line), line, bytes.data(), env.random());
  }
  settle(env);
  for (uint64_t line = 0; line < 48; ++line) env.read_line(static_cast<uint8_t>(0x40 + line % 32), line);
  for (uint64_t line = 0; line < 16; ++line) {
    const Bytes bytes = random_bytes(env.rng(), 64);
    write_mask(env, static_cast<uint8_t>(line), line, bytes.data(), env.random() & env.random());
  }
  random_traffic(env, 80, 0, 64);
  settle(env);
}

void finish_with_image(Env& env) {
  settle(env);
  env.flush();
  env.check_image();
  env.check_registers();
  std::printf("memory: %llu node and %llu data writes taken, AW held %llu cycles for wvalid\n",
              static_cast<unsigned long long>(env.memory().writes_taken[kKindNode]),
              static_cast<unsigned long long>(env.memory().writes_taken[kKindData]),
              static_cast<unsigned long long>(env.memory().aw_held_for_w));
}

}  // namespace

// ============================================================================
// AWREADY waits for WVALID
// ============================================================================

TB_TEST(mec_mem_aw_waits_for_w) {
  wait_for_w(env);
  if (!start_waiting(env, random_layout(env, 9), false)) return;
  write_read_traffic(env);
  finish_with_image(env);
}

// AES-256 keys, with random backpressure on every other channel
TB_TEST(mec_mem_aw_waits_for_w_256) {
  set_pressure(env, 2);
  wait_for_w(env);
  if (!start_waiting(env, random_layout(env, 9), true)) return;
  write_read_traffic(env);
  finish_with_image(env);
}

// A zeroize amid writes: the W beats the AWs owe still go out, then a second
// INIT on fresh keys must finish and the region must work
TB_TEST(mec_mem_aw_waits_for_w_zeroize) {
  wait_for_w(env);
  const Layout layout = random_layout(env, 9);
  for (int round = 0; round < 3; ++round) {
    if (!start_waiting(env, layout, round == 1)) return;
    for (uint64_t line = 0; line < 32; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
    random_traffic(env, 40, 0, env.layout().lines(), 0.8);
    env.run_cycles(50 + env.random() % 300);
    std::printf("round %d: zeroize at cycle %llu with %zu host bursts and %zu memory writes in flight\n", round,
                static_cast<unsigned long long>(env.cycle()), env.outstanding(), env.memory().writes_in_flight());
    env.zeroize(false);
    random_traffic(env, 10, 0, env.layout().lines(), 0.8);
    settle(env);
    env.zeroize();
    env.check_registers();
  }
  if (!start_waiting(env, layout, false)) return;
  write_read_traffic(env);
  finish_with_image(env);
}

}  // namespace tb
