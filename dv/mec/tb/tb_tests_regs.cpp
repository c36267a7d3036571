// ============================================================================
// tb_tests_regs.cpp : register values, access and same-cycle outcomes
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <memory>
#include <vector>

#include "Vade_mec_top.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint64_t kUnset = 0;

// ============================================================================
// Register accesses placed in chosen cycles
// ============================================================================

struct LiteAccess {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint64_t offer = 0;  // first cycle offered
  uint64_t ar = kUnset;
  uint64_t aw = kUnset;
  uint64_t w = kUnset;
  bool done = false;
  uint32_t value = 0;
  uint64_t effect() const { return std::max(aw, w) + 1; }
};

// Drives AXI4-Lite from the hooks: one write and one read at a time, each
// from its offer cycle, with bready and rready high. Writes reach the
// harness's model where they take effect. irq is recorded in every cycle.
class LitePort {
 public:
  explicit LitePort(Env& env) : env_(env) {}
  ~LitePort() { detach(); }

  std::vector<LiteAccess> accesses;
  std::vector<uint64_t> irq_high;  // cycles with irq high
  std::function<void()> extra_drive;

  size_t add(bool write, uint32_t address, uint32_t data, uint64_t offer) {
    LiteAccess access;
    access.write = write;
    access.address = address;
    access.data = data;
    access.offer = offer;
    accesses.push_back(access);
    return accesses.size() - 1;
  }

  void attach() {
    env_.run_until([this] { return env_.axi_idle(); }, 1000);
    env_.axi_external = true;
    env_.sample_hook = [this]() { sample(); };
    env_.drive_hook = [this]() { drive(); };
    drive();
  }

  void detach() {
    if (!env_.axi_external) return;
    env_.sample_hook = nullptr;
    env_.drive_hook = nullptr;
    env_.axi_external = false;
    Vade_mec_top* top = env_.dut();
    top->s_axil_arvalid = 0;
    top->s_axil_awvalid = 0;
    top->s_axil_wvalid = 0;
  }

  bool all_done() const {
    for (const LiteAccess& access : accesses) {
      if (!access.done) return false;
    }
    return true;
  }

  uint64_t first_irq(uint64_t from) const {
    for (uint64_t cycle : irq_high) {
      if (cycle >= from) return cycle;
    }
    return kUnset;
  }

 private:
  LiteAccess* current(bool write) {
    for (LiteAccess& access : accesses) {
      if (access.write == write && !access.done) return &access;
    }
    return nullptr;
  }

  void sample() {
    Vade_mec_top* top = env_.dut();
    const uint64_t cycle = env_.cycle() + 1;
    if (top->irq) irq_high.push_back(cycle);
    LiteAccess* write = current(true);
    if (write != nullptr) {
      const bool both_before = write->aw != kUnset && write->w != kUnset;
      if (top->s_axil_awvalid && top->s_axil_awready) write->aw = cycle;
      if (top->s_axil_wvalid && top->s_axil_wready) write->w = cycle;
      if (!both_before && write->aw != kUnset && write->w != kUnset) {
        env_.note_reg_write(write->address, write->data, write->effect());
      }
      if (top->s_axil_bvalid && top->s_axil_bready) write->done = true;
    }
    LiteAccess* read = current(false);
    if (read != nullptr) {
      if (top->s_axil_arvalid && top->s_axil_arready) read->ar = cycle;
      if (top->s_axil_rvalid && top->s_axil_rready) {
        read->value = top->s_axil_rdata;
        read->done = true;
        env_.note_reg_read(read->address, read->value, read->ar);
      }
    }
  }

  void drive() {
    Vade_mec_top* top = env_.dut();
    const uint64_t next = env_.cycle() + 1;
    LiteAccess* write = current(true);
    LiteAccess* read = current(false);
    const bool write_on = write != nullptr && next >= write->offer;
    const bool read_on = read != nullptr && next >= read->offer;
    top->s_axil_awvalid = write_on && write->aw == kUnset;
    top->s_axil_wvalid = write_on && write->w == kUnset;
    top->s_axil_awaddr = static_cast<uint16_t>(write != nullptr ? write->address : 0);
    top->s_axil_wdata = write != nullptr ? write->data : 0;
    top->s_axil_wstrb = 0xf;
    top->s_axil_arvalid = read_on && read->ar == kUnset;
    top->s_axil_araddr = static_cast<uint16_t>(read != nullptr ? read->address : 0);
    top->s_axil_bready = 1;
    top->s_axil_rready = 1;
    if (extra_drive) extra_drive();
  }

  Env& env_;
};

bool run_port(Env& env, LitePort& port, uint64_t tail = 8) {
  port.attach();
  const bool done = env.run_until([&port] { return port.all_done(); }, 20000);
  env.run_cycles(tail);
  port.detach();
  if (!done) env.fail("timed register accesses did not complete");
  return done;
}

// ============================================================================
// Reset values and fields
// ============================================================================

struct RegValue {
  uint32_t address;
  uint32_t value;
  const char* name;
};

std::vector<RegValue> reset_values(const Env& env) {
  const Build& build = env.build();
  return {{kRegId, kMecId, "ID"},
          {kRegBuild, build.build_word(), "BUILD"},
          {kRegZeroizeBound, static_cast<uint32_t>(build.zeroize_cycles()), "ZEROIZE_BOUND"},
          {kRegDataBaseLo, 0, "DATA_BASE_LO"},
          {kRegDataBaseHi, 0, "DATA_BASE_HI"},
          {kRegMetaBaseLo, 0, "META_BASE_LO"},
          {kRegMetaBaseHi, 0, "META_BASE_HI"},
          {kRegLinesLog, 9, "LINES_LOG"},
          {kRegLockOnFail, 0, "LOCK_ON_FAIL"},
          {kRegCmd, 0, "CMD"},
          {kRegState, 0, "STATE"},
          {kRegErrCode, 0, "ERR_CODE"},
          {kRegErrIndex, 0, "ERR_INDEX"},
          {kRegErrLevel, 0, "ERR_LEVEL"},
          {kRegErrCountBase + 0, 0, "ERR_COUNT_1"},
          {kRegErrCountBase + 4, 0, "ERR_COUNT_2"},
          {kRegErrCountBase + 8, 0, "ERR_COUNT_3"},
          {kRegErrCountBase + 12, 0, "ERR_COUNT_4"},
          {kRegErrCountBase + 16, 0, "ERR_COUNT_5"},
          {kRegErrCountBase + 20, 0, "ERR_COUNT_6"},
          {kRegErrCountBase + 24, 0, "ERR_COUNT_7"},
          {kRegErrCountBase + 28, 0, "ERR_COUNT_8"},
          {kRegErrCountBase + 32, 0, "ERR_COUNT_9"},
          {kRegDecerrCount, 0, "DECERR_COUNT"},
          {kRegCntReads, 0, "CNT_READS"},
          {kRegCntWrites, 0, "CNT_WRITES"},
          {kRegCntWalks, 0, "CNT_WALKS"},
          {kRegCntWritebacks, 0, "CNT_WRITEBACKS"},
          {kRegCntHits, 0, "CNT_HITS"},
          {kRegIrqEnable, 0, "IRQ_ENABLE"},
          {kRegIrqStatus, 0, "IRQ_STATUS"}};
}

const uint32_t kUnmapped[] = {0x00C, 0x028, 0x02C, 0x038, 0x03C, 0x04C, 0x078, 0x07C,
                              0x094, 0x098, 0x09C, 0x0A8, 0x0AC, 0x100, 0x800, 0xFFC};

}  // namespace

TB_TEST(mec_regs_reset) {
  for (const RegValue& reg : reset_values(env)) expect_reg(env, reg.address, reg.value, reg.name);
  for (uint32_t address : kUnmapped) expect_reg(env, address, 0, "unmapped offset");
  // Address bits 1:0 are ignored
  expect_reg(env, kRegId | 1, kMecId, "ID at offset 0x001");
  expect_reg(env, kRegLinesLog | 3, 9, "LINES_LOG at offset 0x023");
  if (env.irq()) env.fail("irq high after reset");
  env.check_registers();
}

// Every writable field and its mask, read-only registers and unmapped
// offsets ignoring writes, configuration locked outside OFF, write-one-to-
// clear, the interrupt output, ERR_CLEAR and the traffic counters at INIT
TB_TEST(mec_regs_access) {
  const struct {
    uint32_t address;
    uint32_t mask;
    const char* name;
  } fields[] = {{kRegDataBaseLo, 0xfffff000u, "DATA_BASE_LO"}, {kRegDataBaseHi, 0xffu, "DATA_BASE_HI"},
                {kRegMetaBaseLo, 0xfffff000u, "META_BASE_LO"}, {kRegMetaBaseHi, 0xffu, "META_BASE_HI"},
                {kRegLinesLog, 0x1fu, "LINES_LOG"},            {kRegLockOnFail, 0x1u, "LOCK_ON_FAIL"},
                {kRegIrqEnable, 0x1fu, "IRQ_ENABLE"}};
  for (const auto& field : fields) {
    for (uint32_t pattern : {0xffffffffu, 0x00000000u, 0xa5a5a5a5u, 0x5a5a5a5au, static_cast<uint32_t>(env.random())}) {
      env.reg_write(field.address, pattern);
      expect_reg(env, field.address, pattern & field.mask, field.name);
    }
  }
  env.reg_write(kRegIrqEnable, 0);

  // Read-only registers and unmapped offsets
  for (const RegValue& reg : reset_values(env)) {
    if (reg.address == kRegCmd || (reg.address >= kRegDataBaseLo && reg.address <= kRegLockOnFail) ||
        reg.address == kRegIrqEnable || reg.address == kRegIrqStatus) {
      continue;
    }
    env.reg_write(reg.address, 0xffffffffu);
    const uint32_t value = env.reg_read(reg.address);
    if (reg.address != kRegState && reg.address < kRegErrCountBase && value != reg.value) {
      env.fail("%s reads 0x%08x after a write to it", reg.name, value);
    }
  }
  for (uint32_t address : kUnmapped) {
    env.reg_write(address, 0xffffffffu);
    expect_reg(env, address, 0, "unmapped offset after a write");
  }
  expect_reg(env, kRegCmd, 0, "CMD");
  env.check_registers();

  // Configuration ignored outside OFF
  const Layout layout = random_layout(env, 9);
  env.start(layout, env.chance(0.5));
  env.reg_write(kRegDataBaseLo, 0x12345000u);
  env.reg_write(kRegLinesLog, 12);
  env.reg_write(kRegLockOnFail, 1);
  expect_reg(env, kRegDataBaseLo, static_cast<uint32_t>(layout.data_base) & 0xfffff000u, "DATA_BASE_LO in READY");
  expect_reg(env, kRegLinesLog, 9, "LINES_LOG in READY");
  expect_reg(env, kRegLockOnFail, 0, "LOCK_ON_FAIL in READY");

  // IRQ_STATUS: INIT_DONE set, a write of zero keeps it, one clears it
  expect_reg(env, kRegIrqStatus, kIrqInitDone, "IRQ_STATUS after INIT");
  env.reg_write(kRegIrqEnable, kIrqInitDone);
  if (!env.irq()) env.fail("irq low with INIT_DONE set and enabled");
  env.reg_write(kRegIrqStatus, 0);
  expect_reg(env, kRegIrqStatus, kIrqInitDone, "IRQ_STATUS after a write of zero");
  env.reg_write(kRegIrqEnable, kIrqError);
  if (env.irq()) env.fail("irq high with INIT_DONE set and only ERROR enabled");
  env.reg_write(kRegIrqStatus, kIrqInitDone);
  expect_reg(env, kRegIrqStatus, 0, "IRQ_STATUS after a write of one");

  // Errors, DECERR and ERR_CLEAR
  env.read(1, 64 * 3 + 60, 1, 2, kBurstIncr);
  env.read(2, 64 * env.layout().lines(), 3, 4, kBurstIncr);
  env.read_line(3, 1);
  env.write_random_line(4, 2);
  settle(env);
  if (!env.irq()) env.fail("irq low after a BURST error with ERROR enabled");
  expect_reg(env, kRegErrCode, kErrBurst, "ERR_CODE after a line-crossing read");
  expect_reg(env, kRegErrIndex, 3, "ERR_INDEX after a line-crossing read of line 3");
  expect_reg(env, kRegDecerrCount, 1, "DECERR_COUNT");
  expect_reg(env, kRegCntReads, 3, "CNT_READS");
  expect_reg(env, kRegCntWrites, 1, "CNT_WRITES");
  env.check_registers();
  env.reg_write(kRegCmd, kCmdErrClear);
  expect_reg(env, kRegErrCode, 0, "ERR_CODE after ERR_CLEAR");
  expect_reg(env, kRegErrCountBase + 24, 0, "ERR_COUNT_7 after ERR_CLEAR");
  expect_reg(env, kRegDecerrCount, 0, "DECERR_COUNT after ERR_CLEAR");
  expect_reg(env, kRegIrqStatus, kIrqError, "IRQ_STATUS after ERR_CLEAR");
  env.check_registers();

  // INIT clears the traffic counters, not the error counters
  env.read(5, 64 * 3 + 60, 1, 2, kBurstIncr);
  settle(env);
  env.zeroize();
  env.read_line(6, 1);
  settle(env);
  env.load_keys(env.random_keys(false));
  env.configure(layout, false);
  env.init();
  expect_reg(env, kRegCntReads, 0, "CNT_READS after INIT");
  expect_reg(env, kRegErrCountBase + 24, 1, "ERR_COUNT_7 after INIT");
  expect_reg(env, kRegErrCountBase + 28, 1, "ERR_COUNT_8 after INIT");
  env.check_registers();
}

// ============================================================================
// Same-cycle outcomes
// ============================================================================

// A read and a write of one register meeting in the cycle the write takes
// effect: the read returns the value before the write
TB_TEST(mec_regs_same_cycle_read_write) {
  uint32_t value = 0;
  for (int offset = -3; offset <= 3; ++offset) {
    const uint32_t next = (value + 7) & 0x1f;
    LitePort port(env);
    const uint64_t start = env.cycle() + 4;
    port.add(true, kRegIrqEnable, next, start);
    port.add(false, kRegIrqEnable, 0, start + 1 + static_cast<uint64_t>(offset + 3));
    run_port(env, port);
    const LiteAccess& write = port.accesses[0];
    const LiteAccess& read = port.accesses[1];
    const uint32_t expect = read.ar <= write.effect() ? value : next;
    std::printf("offset %+d: write took effect in cycle %+lld, read taken in %+lld, read 0x%02x\n", offset,
                static_cast<long long>(write.effect() - start), static_cast<long long>(read.ar - start), read.value);
    if (read.value != expect) {
      env.fail("IRQ_ENABLE read in cycle %llu returned 0x%02x, the write of 0x%02x took effect in cycle %llu",
               static_cast<unsigned long long>(read.ar), read.value, next,
               static_cast<unsigned long long>(write.effect()));
    }
    value = next;
  }
  env.check_registers();
}

// CNT_READS and CNT_WRITES read back to back while bursts are answered: each
// read returns the count of bursts whose last beat or B was taken before the
// cycle of its address
TB_TEST(mec_regs_same_cycle_counters) {
  env.start(random_layout(env, 9), env.chance(0.5));
  set_pressure(env, 1);
  for (int reg = 0; reg < 2; ++reg) {
    const bool reads = reg == 0;
    const uint64_t base = reads ? env.reads_answered : env.writes_answered;
    const int first = static_cast<int>(env.request_count());
    for (int i = 0; i < 40; ++i) {
      if (reads) {
        env.read_line(static_cast<uint8_t>(i), env.random() % 16);
      } else {
        env.write_random_line(static_cast<uint8_t>(i), env.random() % 16);
      }
    }
    LitePort port(env);
    const uint64_t start = env.cycle() + 1;
    for (int i = 0; i < 400; ++i) port.add(false, reads ? kRegCntReads : kRegCntWrites, 0, start);
    run_port(env, port);
    settle(env);
    int checked = 0;
    for (const LiteAccess& access : port.accesses) {
      uint64_t expect = base;
      for (int serial = first; serial < static_cast<int>(env.request_count()); ++serial) {
        const HostRequest& request = env.request(serial);
        if (request.done && request.done_cycle < access.ar) ++expect;
      }
      ++checked;
      if (access.value != static_cast<uint32_t>(expect)) {
        env.fail("%s read in cycle %llu returned %u, %llu bursts were answered before that cycle",
                 reads ? "CNT_READS" : "CNT_WRITES", static_cast<unsigned long long>(access.ar), access.value,
                 static_cast<unsigned long long>(expect));
        break;
      }
    }
    std::printf("%s: %d reads checked against the answer cycles\n", reads ? "CNT_READS" : "CNT_WRITES", checked);
  }
  env.check_registers();
}

// A BURST error, and an ERR_CLEAR or a write-one-to-clear of IRQ_STATUS
// taking effect around the cycle the error is raised. The raise cycle is the
// cycle before irq first rises with ERROR enabled. A clear in that cycle acts
// first, so the error is counted and its bit set afresh.
TB_TEST(mec_regs_same_cycle_error_clear) {
  env.start(random_layout(env, 9), env.chance(0.5));
  env.reg_write(kRegIrqEnable, kIrqError);

  // The error's raise cycle, counted from the cycle its read is submitted
  const auto bad_read = [&env]() { return env.read(0x7e, 64 * 2 + 56, 3, 2, kBurstIncr); };
  env.reg_write(kRegIrqStatus, kIrqError);
  int64_t raise = -1;
  {
    LitePort port(env);
    const uint64_t start = env.cycle() + 1;
    bad_read();
    port.add(false, kRegId, 0, start + 200);
    run_port(env, port);
    const uint64_t rise = port.first_irq(start);
    if (rise == kUnset) {
      env.fail("irq did not rise after a BURST error with ERROR enabled");
      return;
    }
    raise = static_cast<int64_t>(rise - 1 - start);
    std::printf("BURST error raised %lld cycles after the read was offered\n", static_cast<long long>(raise));
  }

  for (int kind = 0; kind < 2; ++kind) {
    const bool clear_log = kind == 0;
    for (int offset = -2; offset <= 2; ++offset) {
      env.reg_write(kRegCmd, kCmdErrClear);
      env.reg_write(kRegIrqStatus, kIrqError);
      settle(env);
      LitePort port(env);
      const uint64_t start = env.cycle() + 1;
      const uint64_t effect = start + static_cast<uint64_t>(raise + offset);
      bad_read();
      // Address and data offered together in the cycle before the effect
      port.add(true, clear_log ? kRegCmd : kRegIrqStatus, clear_log ? static_cast<uint32_t>(kCmdErrClear) : static_cast<uint32_t>(kIrqError), effect - 1);
      run_port(env, port, 200);
      settle(env);
      const LiteAccess& write = port.accesses[0];
      if (write.effect() != effect) {
        env.fail("the clear took effect in cycle %llu, aimed at %llu", static_cast<unsigned long long>(write.effect()),
                 static_cast<unsigned long long>(effect));
        continue;
      }
      const bool counted = offset <= 0;
      if (clear_log) {
        const uint32_t count = err_count(env, kErrBurst);
        const uint32_t code = env.reg_read(kRegErrCode);
        std::printf("ERR_CLEAR at raise %+d: ERR_COUNT_7 %u, ERR_CODE %u\n", offset, count, code);
        if (count != (counted ? 1u : 0u) || code != (counted ? static_cast<uint32_t>(kErrBurst) : 0u)) {
          env.fail("ERR_CLEAR taking effect %+d cycles from the raise: ERR_COUNT_7 %u, ERR_CODE %u", offset, count,
                   code);
        }
      } else {
        const uint32_t status = env.reg_read(kRegIrqStatus) & kIrqError;
        std::printf("IRQ_STATUS.ERROR cleared at raise %+d: reads %u\n", offset, status);
        if (status != (counted ? kIrqError : 0u)) {
          env.fail("IRQ_STATUS.ERROR cleared %+d cycles from the raise reads %u", offset, status);
        }
      }
    }
  }
  env.reg_write(kRegIrqStatus, kIrqError);
  env.check_registers();
}

// A KEY error and a BURST error raised in one cycle: both are counted and the
// lower code is logged. The key error a cycle earlier is logged instead.
TB_TEST(mec_regs_same_cycle_two_errors) {
  env.start(random_layout(env, 9), env.chance(0.5));
  env.reg_write(kRegIrqEnable, kIrqError);
  const auto bad_write = [&env]() {
    std::vector<HostBeat> beats(2);
    for (HostBeat& beat : beats) beat.strobe = 0xffff;
    return env.write(0x7d, 64 * 1 + 48, beats, 4, kBurstIncr);
  };

  // Raise cycles of each error alone, from the cycle it is offered
  int64_t raise[2] = {-1, -1};
  for (int which = 0; which < 2; ++which) {
    env.reg_write(kRegIrqStatus, kIrqError);
    LitePort port(env);
    const uint64_t start = env.cycle() + 1;
    if (which == 0) {
      bad_write();
    } else {
      env.key_queue(kKeyK1, false, random_bytes(env.rng(), 16));
    }
    port.add(false, kRegId, 0, start + 200);
    run_port(env, port);
    const uint64_t rise = port.first_irq(start);
    if (rise == kUnset) {
      env.fail("irq did not rise after a %s error", which == 0 ? "BURST" : "KEY");
      return;
    }
    raise[which] = static_cast<int64_t>(rise - 1 - start);
  }
  std::printf("BURST error raised %lld cycles after its write is offered, KEY error %lld after its key write\n",
              static_cast<long long>(raise[0]), static_cast<long long>(raise[1]));

  for (int offset = -1; offset <= 1; ++offset) {
    env.reg_write(kRegCmd, kCmdErrClear);
    env.reg_write(kRegIrqStatus, kIrqError);
    settle(env);
    const uint64_t start = env.cycle() + 2;
    const int64_t key_delay = raise[0] - raise[1] + offset;
    if (key_delay < 0) {
      env.fail("test error: the KEY error cannot be placed %+d cycles from the BURST error", offset);
      continue;
    }
    bool keyed = false;
    env.drive_hook = [&]() {
      if (!keyed && env.cycle() + 1 == start + static_cast<uint64_t>(key_delay)) {
        keyed = true;
        env.key_queue(kKeyK1, false, random_bytes(env.rng(), 16));
      }
    };
    env.run_until([&env, start] { return env.cycle() + 1 >= start; }, 10);
    bad_write();
    env.run_cycles(static_cast<uint64_t>(std::max(raise[0], key_delay + raise[1])) + 40);
    env.drive_hook = nullptr;
    settle(env);
    const uint32_t code = env.reg_read(kRegErrCode);
    const uint32_t bursts = err_count(env, kErrBurst);
    const uint32_t keys = err_count(env, kErrKey);
    // The key write goes out one cycle after it is queued
    const uint32_t expect = offset < 0 ? kErrKey : kErrBurst;
    std::printf("KEY error %+d cycles from the BURST error: ERR_CODE %u, counts %u and %u\n", offset, code, bursts,
                keys);
    if (code != expect || bursts != 1 || keys != 1) {
      env.fail("KEY error %+d cycles from the BURST error: ERR_CODE %u (expected %u), ERR_COUNT_7 %u, ERR_COUNT_9 %u",
               offset, code, expect, bursts, keys);
    }
  }
  env.check_registers();
}

// CMD INIT taking effect around the last R beat of a burst refused in OFF:
// the clear acts first, so a burst answered in the INIT cycle is counted
TB_TEST(mec_regs_same_cycle_init_count) {
  const Layout layout = random_layout(env, 9);
  for (int offset = -2; offset <= 2; ++offset) {
    if (env.state() != kStateOff) env.zeroize();
    env.load_keys(env.random_keys(false));
    env.configure(layout, false);
    settle(env);

    // The burst's answer cycle on an idle block, then the INIT aimed at it
    LitePort port(env);
    const uint64_t start = env.cycle() + 1;
    const int serial = env.read_line(0x11, 1);
    port.add(false, kRegId, 0, start + 40);
    run_port(env, port);
    settle(env);
    const int64_t answer = static_cast<int64_t>(env.request(serial).done_cycle - start);

    LitePort init_port(env);
    const uint64_t again = env.cycle() + 1;
    const int second = env.read_line(0x12, 1);
    const uint64_t effect = again + static_cast<uint64_t>(answer + offset);
    init_port.add(true, kRegCmd, kCmdInit, effect - 1);
    run_port(env, init_port, 16);
    settle(env);
    const uint64_t done = env.request(second).done_cycle;
    const LiteAccess& write = init_port.accesses[0];
    const uint32_t count = env.reg_read(kRegCntReads);
    const uint32_t expect = done >= write.effect() ? 1u : 0u;
    std::printf("INIT effect %+lld from the last beat: CNT_READS %u\n",
                static_cast<long long>(write.effect()) - static_cast<long long>(done), count);
    if (count != expect) {
      env.fail("INIT taking effect in cycle %llu, last beat in cycle %llu: CNT_READS %u, expected %u",
               static_cast<unsigned long long>(write.effect()), static_cast<unsigned long long>(done), count, expect);
    }
    env.wait_state(kStateReady, 100000);
  }
}

// A nonce taken in the cycle INIT takes effect counts for it, one taken a
// cycle later does not
TB_TEST(mec_regs_same_cycle_key_init) {
  const Layout layout = random_layout(env, 9);
  for (int offset = 0; offset <= 1; ++offset) {
    if (env.state() != kStateOff) env.zeroize();
    const KeySet keys = env.random_keys(env.chance(0.5));
    env.load_key(kKeyK1, keys.k256, keys.k1);
    env.load_key(kKeyK2, keys.k256, keys.k2);
    env.load_key(kKeyK3, keys.k256, keys.k3);
    env.configure(layout, false);
    settle(env);
    LitePort port(env);
    const uint64_t effect = env.cycle() + 6;
    port.add(true, kRegCmd, kCmdInit, effect - 1);
    bool queued = false;
    port.extra_drive = [&]() {
      // Queued in the cycle before it goes out
      if (!queued && env.cycle() + 2 == effect + static_cast<uint64_t>(offset)) {
        queued = true;
        env.key_queue(kKeyNonce, false, keys.nonce);
      }
    };
    run_port(env, port, 8);
    const uint32_t state = env.reg_read(kRegState);
    std::printf("nonce %+d from the INIT: STATE 0x%03x\n", offset, state);
    if (offset == 0 && (state & 7) == kStateOff) env.fail("nonce taken with the INIT did not count for it");
    if (offset == 1 && (state & 7) != kStateOff) env.fail("nonce taken after the INIT counted for it");
    if (offset == 1 && !(state & 0x80)) env.fail("nonce after a refused INIT is not marked loaded");
    env.wait_state(offset == 0 ? kStateReady : kStateOff, 100000);
  }
  env.check_registers();
}

// A key write and a configuration write around the cycle a zeroize ends. The
// end is found from STATE read in every cycle; a write in the cycle before
// STATE first reads OFF is refused or ignored, one in that cycle is taken.
TB_TEST(mec_regs_same_cycle_zeroize_end) {
  const Layout layout = random_layout(env, 9);
  // The port takes a read every two cycles, so two runs with reads one cycle
  // apart cover every cycle. Cycles count from the zeroize's effect.
  int64_t last_busy = -1;
  int64_t first_off = -1;
  for (int phase = 0; phase < 2; ++phase) {
    env.start(layout, false);
    settle(env);
    LitePort port(env);
    const uint64_t start = env.cycle() + 2;
    port.add(true, kRegCmd, kCmdZeroize, start);
    for (int i = 0; i < 600; ++i) port.add(false, kRegState, 0, start + 1 + static_cast<uint64_t>(phase));
    run_port(env, port);
    const uint64_t effect = port.accesses[0].effect();
    int64_t phase_busy = -1;
    int64_t phase_off = -1;
    for (size_t i = 1; i < port.accesses.size(); ++i) {
      const LiteAccess& read = port.accesses[i];
      if (read.ar == kUnset || read.ar <= effect) continue;
      const int64_t at = static_cast<int64_t>(read.ar - effect);
      if (read.value & 8) phase_busy = at;
      if (phase_off < 0 && (read.value & 0xf) == kStateOff) phase_off = at;
    }
    std::printf("phase %d: STATE busy last read %lld and OFF first read %lld cycles after the zeroize took effect\n",
                phase, static_cast<long long>(phase_busy), static_cast<long long>(phase_off));
    if (phase_busy < 0 || phase_off < 0) {
      env.fail("phase %d did not see the zeroize both running and ended", phase);
      return;
    }
    last_busy = std::max(last_busy, phase_busy);
    first_off = first_off < 0 ? phase_off : std::min(first_off, phase_off);
  }
  if (first_off != last_busy + 1) {
    env.fail("STATE read busy last %lld and OFF first %lld cycles after the zeroize took effect, expected adjacent "
             "cycles", static_cast<long long>(last_busy), static_cast<long long>(first_off));
    return;
  }
  const int64_t end = first_off;

  for (int offset = -1; offset <= 0; ++offset) {
    env.start(layout, false);
    settle(env);
    LitePort port(env);
    const uint64_t start = env.cycle() + 2;
    port.add(true, kRegCmd, kCmdZeroize, start);
    const size_t config = port.add(true, kRegLinesLog, 11, 0);
    bool queued = false;
    port.extra_drive = [&]() {
      const LiteAccess& zeroize = port.accesses[0];
      if (zeroize.aw == kUnset || zeroize.w == kUnset) return;
      const uint64_t target = zeroize.effect() + static_cast<uint64_t>(end + offset);
      port.accesses[config].offer = target - 1;
      if (!queued && env.cycle() + 2 == target) {
        queued = true;
        env.key_queue(kKeyK2, false, random_bytes(env.rng(), 16));
      }
    };
    run_port(env, port, 16);
    const LiteAccess& write = port.accesses[config];
    // No STATE read places the end here, so the harness takes the measured one
    env.expect_zeroize_end(port.accesses[0].effect() + static_cast<uint64_t>(end));
    const uint32_t state = env.reg_read(kRegState);
    const uint32_t lines_log = env.reg_read(kRegLinesLog);
    const bool taken = offset == 0;
    std::printf("writes %+d from the first OFF cycle: configuration effect %+lld, STATE 0x%03x, LINES_LOG %u\n",
                offset, static_cast<long long>(write.effect()) -
                            static_cast<long long>(port.accesses[0].effect() + static_cast<uint64_t>(end)),
                state, lines_log);
    if (taken != ((state & 0x20) != 0)) env.fail("K2 written %+d cycles from the zeroize end: STATE 0x%03x", offset, state);
    if (taken != (lines_log == 11)) env.fail("LINES_LOG written %+d cycles from the zeroize end reads %u", offset, lines_log);
  }
  env.check_registers();
}

}  // namespace tb
