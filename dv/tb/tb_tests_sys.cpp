// ============================================================================
// tb_tests_sys.cpp : registers, keys, reset and zeroize timing
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>

#include "Vade_cte_top.h"
#include "corpus.h"
#include "tb_check.h"
#include "tb_data.h"
#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Shared steps
// ============================================================================

constexpr uint32_t kCtrlMask = 0x00000f03;

bool defined_register(uint32_t address) {
  static const uint32_t kDefined[] = {kRegId,       kRegVersion,  kRegParam0,   kRegParam1,   kRegCtrl,
                                      kRegStatus,   kRegIrqStatus, kRegCpl0,    kRegCpl1,     kRegCtxSel,
                                      kRegCtxGran,  kRegCtxState, kRegCtxSeqLo, kRegCtxSeqHi, kRegZeroize};
  for (uint32_t defined : kDefined) {
    if (address == defined) return true;
  }
  return address >= kRegErrCount0 + 4 && address <= kRegErrCount0 + 36;
}

uint32_t read_ctx(Env& env, int ctx, uint32_t address) {
  env.reg_write(kRegCtxSel, static_cast<uint32_t>(ctx));
  return env.reg_read(address);
}

// Poll CTX_STATE until no load is pending or in setup
void wait_setup(Env& env, int ctx) {
  const bool polling = env.poll_completions;
  env.poll_completions = false;
  env.run_until([&] { return env.axi_idle(); }, 1000);
  env.reg_write(kRegCtxSel, static_cast<uint32_t>(ctx));
  for (int i = 0; i < 5000; ++i) {
    const uint32_t state = env.reg_read(kRegCtxState);
    if ((state & 3) != 1 && ((state >> 5) & 1) == 0) break;
  }
  env.poll_completions = polling;
}

// Wait for the completion poll to drain and stop it
void quiet_axi(Env& env) {
  env.poll_completions = false;
  env.run_until([&] { return env.axi_idle(); }, 1000);
}

// One AXI4-Lite write driven by the test, so its handshake cycle is known
struct TimedWrite {
  uint32_t address = 0;
  uint32_t data = 0;
  uint64_t offer_cycle = 0;  // first cycle AW and W are valid
  uint64_t aw_cycle = 0;
  uint64_t w_cycle = 0;
  uint64_t b_cycle = 0;
  bool aw_done = false;
  bool w_done = false;
  bool b_done = false;

  uint64_t handshake() const { return std::max(aw_cycle, w_cycle); }
};

// Hooks that drive one timed write, with extra called for every cycle being prepared
void install_timed_write(Env& env, std::shared_ptr<TimedWrite> write,
                         std::function<void(uint64_t)> on_handshake = nullptr,
                         std::function<void(uint64_t)> extra = nullptr) {
  env.axi_external = true;
  env.sample_hook = [&env, write, on_handshake]() {
    Vade_cte_top* top = env.dut();
    const uint64_t cycle = env.cycle() + 1;
    const bool was_done = write->aw_done && write->w_done;
    if (top->s_axil_awvalid && top->s_axil_awready && !write->aw_done) {
      write->aw_done = true;
      write->aw_cycle = cycle;
    }
    if (top->s_axil_wvalid && top->s_axil_wready && !write->w_done) {
      write->w_done = true;
      write->w_cycle = cycle;
    }
    if (!was_done && write->aw_done && write->w_done && on_handshake) on_handshake(write->handshake());
    if (top->s_axil_bvalid && top->s_axil_bready) {
      write->b_done = true;
      write->b_cycle = cycle;
    }
  };
  env.drive_hook = [&env, write, extra]() {
    Vade_cte_top* top = env.dut();
    const uint64_t next = env.cycle() + 1;
    const bool offering = next >= write->offer_cycle;
    top->s_axil_awvalid = offering && !write->aw_done;
    top->s_axil_awaddr = static_cast<uint16_t>(write->address);
    top->s_axil_wvalid = offering && !write->w_done;
    top->s_axil_wdata = write->data;
    top->s_axil_wstrb = 0xf;
    top->s_axil_bready = 1;
    top->s_axil_arvalid = 0;
    top->s_axil_rready = 1;
    if (extra) extra(next);
  };
}

void remove_hooks(Env& env) {
  env.sample_hook = nullptr;
  env.drive_hook = nullptr;
  env.axi_external = false;
  Vade_cte_top* top = env.dut();
  top->s_axil_awvalid = 0;
  top->s_axil_wvalid = 0;
  top->s_axil_arvalid = 0;
  top->s_axil_bready = 0;
  top->s_axil_rready = 0;
}

}  // namespace

// ============================================================================
// Registers
// ============================================================================

// Every undefined address reads zero, and writes there change nothing
TB_TEST(regs_undefined) {
  const ade::Params& params = env.model().params();
  quiet_axi(env);
  if (env.reg_read(kRegCtxSel) != 0) env.fail("CTX_SEL does not reset to 0");
  for (uint32_t address = 0; address < 0x1000; address += 4) {
    if (defined_register(address)) continue;
    const uint32_t value = env.reg_read(address);
    if (value != 0) env.fail("undefined address 0x%03x reads 0x%08x", address, value);
  }
  for (uint32_t address = 0; address < 0x1000; address += 4) {
    if (!defined_register(address)) env.reg_write(address, static_cast<uint32_t>(env.rng()()) | 1u);
  }

  // Writes to read-only registers are ignored
  const uint32_t read_only[] = {kRegId,     kRegVersion,  kRegParam0,   kRegParam1,  kRegStatus,
                                kRegCpl0,   kRegCpl1,     kRegCtxState, kRegCtxSeqLo, kRegCtxSeqHi};
  for (uint32_t address : read_only) env.reg_write(address, 0xffffffffu);
  for (int code = 1; code <= 9; ++code) env.reg_write(kRegErrCount0 + 4 * code, 0x12345678u);

  const uint32_t param0 = static_cast<uint32_t>(params.num_ctx) | (static_cast<uint32_t>(params.hash_log) << 8) |
                          (2u << 16) | (16u << 24);
  const std::pair<uint32_t, uint32_t> expected[] = {
      {kRegId, 0x41444531},   {kRegVersion, 0x00010000}, {kRegParam0, param0},
      {kRegParam1, static_cast<uint32_t>(params.max_record)}, {kRegCtrl, 0x3}, {kRegStatus, 0x1},
      {kRegIrqStatus, 0},     {kRegCpl0, 0},             {kRegCtxSel, 0},
      {kRegCtxGran, 0},       {kRegCtxState, 0},         {kRegCtxSeqLo, 0},
      {kRegCtxSeqHi, 0}};
  for (const auto& item : expected) {
    const uint32_t value = env.reg_read(item.first);
    if (value != item.second) {
      env.fail("register 0x%03x reads 0x%08x after stray writes, expected 0x%08x", item.first, value, item.second);
    }
  }
  for (int code = 1; code <= 9; ++code) {
    const uint32_t value = env.reg_read(kRegErrCount0 + 4 * code);
    if (value != 0) env.fail("ERR_COUNT%d reads 0x%08x after a write", code, value);
  }
  for (uint32_t address = 0x044; address < 0x1000; address += 0x1b4) {
    if (!defined_register(address) && env.reg_read(address) != 0) env.fail("address 0x%03x kept a write", address);
  }
  env.poll_completions = true;
}

// A read and a write of one register in the same cycle return the old value
TB_TEST(regs_same_cycle) {
  quiet_axi(env);
  uint64_t aw = 0;
  uint64_t w = 0;
  uint64_t ar = 0;
  env.sample_hook = [&]() {
    Vade_cte_top* top = env.dut();
    if (top->s_axil_awvalid && top->s_axil_awready) aw = env.cycle() + 1;
    if (top->s_axil_wvalid && top->s_axil_wready) w = env.cycle() + 1;
    if (top->s_axil_arvalid && top->s_axil_arready) ar = env.cycle() + 1;
  };
  auto same_cycle = [&](uint32_t address, uint32_t data, uint32_t old_value, uint32_t new_value) {
    const uint32_t read = env.reg_write_read(address, data);
    if (aw != w || aw != ar) {
      std::printf("same cycle: 0x%03x handshakes AW %llu W %llu AR %llu\n", address,
                  static_cast<unsigned long long>(aw), static_cast<unsigned long long>(w),
                  static_cast<unsigned long long>(ar));
    }
    if (read != old_value) env.fail("0x%03x read with a same-cycle write returns 0x%08x, expected 0x%08x", address, read, old_value);
    const uint32_t after = env.reg_read(address);
    if (after != new_value) env.fail("0x%03x reads 0x%08x after the write, expected 0x%08x", address, after, new_value);
  };

  same_cycle(kRegCtrl, 0x00000502, 0x3, 0x502);
  same_cycle(kRegCtrl, 0xffffffff, 0x502, 0xf03);
  env.reg_write(kRegCtrl, 0x3);
  same_cycle(kRegCtxSel, 7, 0, 7);
  same_cycle(kRegCtxGran, 2, 0, 2);
  same_cycle(kRegCtxGran, 0xfffffff1, 2, 1);
  same_cycle(kRegCtxSel, 9, 7, 9);
  env.reg_write(kRegCtxSel, 7);
  if (env.reg_read(kRegCtxGran) != 1) env.fail("CTX_GRAN of context 7 lost after a change of CTX_SEL");
  env.reg_write(kRegCtxGran, 0);
  env.model().set_granule_floor(7, 0);

  // Same-cycle read of the IRQ_STATUS bits being cleared
  env.sample_hook = nullptr;
  env.poll_completions = true;
  env.load_key(random_key(env, 3, false));
  env.seal(3, random_bytes(env.rng(), 20), 0);
  env.seal(4, random_bytes(env.rng(), 20), 0);
  if (!env.run_until_idle()) return;
  quiet_axi(env);
  env.sample_hook = [&]() {
    Vade_cte_top* top = env.dut();
    if (top->s_axil_awvalid && top->s_axil_awready) aw = env.cycle() + 1;
    if (top->s_axil_wvalid && top->s_axil_wready) w = env.cycle() + 1;
    if (top->s_axil_arvalid && top->s_axil_arready) ar = env.cycle() + 1;
  };
  same_cycle(kRegIrqStatus, 0x1, 0xb, 0xa);
  same_cycle(kRegIrqStatus, 0xa, 0xa, 0x0);
  env.sample_hook = nullptr;

  // Put the interrupt bits back for the closing check
  env.poll_completions = true;
  env.seal(5, random_bytes(env.rng(), 20), 0);
  env.load_key(random_key(env, 3, true));
  env.seal(3, random_bytes(env.rng(), 20), 0);
  env.run_until_idle();
}

// ============================================================================
// AXI4-Lite traffic on both channels with B and R backpressure
// ============================================================================

namespace {

struct StressWrite {
  uint32_t address;
  uint32_t data;
  uint64_t aw_cycle = 0;
  uint64_t w_cycle = 0;
  uint64_t b_cycle = ~uint64_t{0};
};

struct StressRead {
  uint32_t address;
  uint64_t ar_cycle = 0;
};

// Value a register holds after a write of data
uint32_t stored_value(uint32_t address, uint32_t data) {
  if (address == kRegCtrl) return data & kCtrlMask;
  if (address == kRegCtxGran) return data & 0x3;
  return 0;
}

class AxiStress {
 public:
  AxiStress(Env& env, int count) : env_(env) {
    std::mt19937_64& rng = env.rng();
    for (int i = 0; i < count; ++i) {
      const uint64_t pick = rng() % 10;
      const uint32_t address = pick < 5 ? kRegCtrl : pick < 8 ? kRegCtxGran : 0x100 + 4 * static_cast<uint32_t>(rng() % 16);
      writes_.push_back({address, static_cast<uint32_t>(rng())});
      const uint32_t reads[] = {kRegCtrl, kRegCtxGran, kRegCtrl, kRegCtxGran, kRegId, kRegParam1, 0x104, kRegCtxSel};
      reads_.push_back({reads[rng() % 8]});
    }
    initial_[kRegCtrl] = 0x3;
    initial_[kRegCtxGran] = 0;
  }

  bool done() const { return b_count_ == writes_.size() && r_count_ == reads_.size(); }

  void sample() {
    Vade_cte_top* top = env_.dut();
    const uint64_t cycle = env_.cycle() + 1;
    auto single = [&](bool fire, uint64_t& last, const char* name) {
      if (!fire) return;
      if (last != 0 && cycle == last + 1) {
        env_.fail("AXI4-Lite %s took transfers in two cycles in a row", name);
      }
      last = cycle;
    };
    const bool aw = top->s_axil_awvalid && top->s_axil_awready;
    const bool w = top->s_axil_wvalid && top->s_axil_wready;
    const bool b = top->s_axil_bvalid && top->s_axil_bready;
    const bool ar = top->s_axil_arvalid && top->s_axil_arready;
    const bool r = top->s_axil_rvalid && top->s_axil_rready;
    // The write channels take a transfer at most every other cycle, reads may run at full rate
    single(aw, last_aw_, "AW");
    single(w, last_w_, "W");
    if (aw) writes_[aw_count_++].aw_cycle = cycle;
    if (w) writes_[w_count_++].w_cycle = cycle;
    if (b) {
      if (b_count_ >= std::min(aw_count_, w_count_)) env_.fail("AXI4-Lite B before its address and data");
      if (top->s_axil_bresp != 0) env_.fail("AXI4-Lite BRESP %u", top->s_axil_bresp);
      writes_[b_count_++].b_cycle = cycle;
    }
    if (ar) reads_[ar_count_++].ar_cycle = cycle;
    if (r) {
      if (r_count_ >= ar_count_) env_.fail("AXI4-Lite R before its address");
      if (top->s_axil_rresp != 0) env_.fail("AXI4-Lite RRESP %u", top->s_axil_rresp);
      check_read(reads_[r_count_++], top->s_axil_rdata, cycle);
    }
  }

  void drive() {
    Vade_cte_top* top = env_.dut();
    std::mt19937_64& rng = env_.rng();
    if (!aw_valid_ && aw_count_ < writes_.size() && rng() % 3 != 0) aw_valid_ = true;
    if (!w_valid_ && w_count_ < writes_.size() && rng() % 3 != 0) w_valid_ = true;
    if (!ar_valid_ && ar_count_ < reads_.size() && rng() % 4 != 0) ar_valid_ = true;
    if (aw_valid_ && aw_count_ >= writes_.size()) aw_valid_ = false;
    if (w_valid_ && w_count_ >= writes_.size()) w_valid_ = false;
    if (ar_valid_ && ar_count_ >= reads_.size()) ar_valid_ = false;

    // Long stretches of bready and rready low
    auto stretch = [&](int& left, bool& level) {
      if (left-- > 0) return level;
      level = !level;
      left = level ? static_cast<int>(rng() % 6) : static_cast<int>(rng() % 3 == 0 ? rng() % 60 : rng() % 4);
      return level;
    };
    top->s_axil_awvalid = aw_valid_;
    top->s_axil_awaddr = static_cast<uint16_t>(aw_count_ < writes_.size() ? writes_[aw_count_].address : 0);
    top->s_axil_wvalid = w_valid_;
    top->s_axil_wdata = w_count_ < writes_.size() ? writes_[w_count_].data : 0;
    top->s_axil_wstrb = 0xf;
    top->s_axil_arvalid = ar_valid_;
    top->s_axil_araddr = static_cast<uint16_t>(ar_count_ < reads_.size() ? reads_[ar_count_].address : 0);
    top->s_axil_bready = stretch(b_left_, b_level_);
    top->s_axil_rready = stretch(r_left_, r_level_);
  }

  // A handshake lowers valid for the next cycle unless another transfer waits
  void after_sample() {
    Vade_cte_top* top = env_.dut();
    if (top->s_axil_awvalid && top->s_axil_awready) aw_valid_ = false;
    if (top->s_axil_wvalid && top->s_axil_wready) w_valid_ = false;
    if (top->s_axil_arvalid && top->s_axil_arready) ar_valid_ = false;
  }

  uint32_t final_value(uint32_t address) const {
    uint32_t value = initial_.at(address);
    for (const StressWrite& write : writes_) {
      if (write.address == address) value = stored_value(address, write.data);
    }
    return value;
  }

  size_t transfers() const { return b_count_ + r_count_; }

 private:
  // Any value the register held between AR and R is accepted
  void check_read(const StressRead& read, uint32_t data, uint64_t r_cycle) {
    const ade::Params& params = env_.model().params();
    std::set<uint32_t> allowed;
    if (read.address == kRegCtrl || read.address == kRegCtxGran) {
      uint32_t base = initial_.at(read.address);
      for (const StressWrite& write : writes_) {
        if (write.address != read.address) continue;
        const uint64_t performed = std::max(write.aw_cycle, write.w_cycle);
        if (write.aw_cycle == 0 || write.w_cycle == 0) break;
        if (write.b_cycle < read.ar_cycle) {
          base = stored_value(read.address, write.data);
        } else if (performed <= r_cycle) {
          allowed.insert(stored_value(read.address, write.data));
        }
      }
      allowed.insert(base);
    } else if (read.address == kRegId) {
      allowed.insert(0x41444531);
    } else if (read.address == kRegParam1) {
      allowed.insert(static_cast<uint32_t>(params.max_record));
    } else if (read.address == kRegCtxSel) {
      allowed.insert(kStressContext);
    } else {
      allowed.insert(0);
    }
    if (!allowed.count(data)) {
      env_.fail("AXI4-Lite read of 0x%03x (AR %llu, R %llu) returned 0x%08x, not a value it held", read.address,
                static_cast<unsigned long long>(read.ar_cycle), static_cast<unsigned long long>(r_cycle), data);
    }
  }

 public:
  static constexpr uint32_t kStressContext = 6;

 private:
  Env& env_;
  std::vector<StressWrite> writes_;
  std::vector<StressRead> reads_;
  std::map<uint32_t, uint32_t> initial_;
  size_t aw_count_ = 0;
  size_t w_count_ = 0;
  size_t b_count_ = 0;
  size_t ar_count_ = 0;
  size_t r_count_ = 0;
  bool aw_valid_ = false;
  bool w_valid_ = false;
  bool ar_valid_ = false;
  uint64_t last_aw_ = 0;
  uint64_t last_w_ = 0;
  int b_left_ = 0;
  int r_left_ = 0;
  bool b_level_ = false;
  bool r_level_ = false;
};

}  // namespace

TB_TEST(regs_axi_stress) {
  quiet_axi(env);
  env.reg_write(kRegCtxSel, AxiStress::kStressContext);
  auto stress = std::make_shared<AxiStress>(env, 400);
  env.axi_external = true;
  env.sample_hook = [stress]() {
    stress->sample();
    stress->after_sample();
  };
  env.drive_hook = [stress]() { stress->drive(); };
  if (!env.run_until([&] { return stress->done(); }, 200000)) {
    env.fail("AXI4-Lite stress did not finish, %zu transfers", stress->transfers());
  }
  remove_hooks(env);
  env.run_cycles(2);

  const uint32_t ctrl = env.reg_read(kRegCtrl);
  const uint32_t granule = env.reg_read(kRegCtxGran);
  if (ctrl != stress->final_value(kRegCtrl)) env.fail("CTRL ends 0x%08x, last write gives 0x%08x", ctrl, stress->final_value(kRegCtrl));
  if (granule != stress->final_value(kRegCtxGran)) env.fail("CTX_GRAN ends %u, last write gives %u", granule, stress->final_value(kRegCtxGran));
  env.model().set_granule_floor(AxiStress::kStressContext, static_cast<int>(granule));
  env.reg_write(kRegCtrl, 0x3);
  env.poll_completions = true;

  // The engines still run with the floor that was left
  env.load_key(random_key(env, AxiStress::kStressContext, false));
  env.seal(AxiStress::kStressContext, ade::corpus_text(env.rng()(), 300), 0);
  env.run_until_idle();
}

// ============================================================================
// Interrupts and error counters
// ============================================================================

TB_TEST(regs_irq) {
  const int ctx = 2;
  if (env.irq()) env.fail("irq high after reset");
  env.load_key(random_key(env, ctx, true));
  env.seal(ctx, random_bytes(env.rng(), 30), 0);
  env.seal(ctx + 1, random_bytes(env.rng(), 30), 0);
  if (!env.run_until_idle()) return;
  env.zeroize(ctx, false);
  env.run_cycles(40);
  if (!env.run_until_idle()) return;
  quiet_axi(env);

  uint32_t status = env.reg_read(kRegIrqStatus);
  if (status != 0xf) env.fail("IRQ_STATUS 0x%x after a load, a pass, a failure and a zeroize, expected 0xf", status);
  if (env.irq()) env.fail("irq high with IRQ_EN clear");

  // irq against every enable mask, then as each bit is cleared
  auto check_masks = [&](uint32_t expected_status) {
    for (uint32_t enable = 0; enable < 16; ++enable) {
      env.reg_write(kRegCtrl, 0x3 | (enable << 8));
      env.run_cycles(1);
      const bool expected = (expected_status & enable) != 0;
      if (env.irq() != expected) {
        env.fail("irq %d with IRQ_STATUS 0x%x and IRQ_EN 0x%x", env.irq(), expected_status, enable);
      }
    }
    env.reg_write(kRegCtrl, 0x3);
  };
  check_masks(0xf);
  env.reg_write(kRegIrqStatus, 0x0);
  if (env.reg_read(kRegIrqStatus) != 0xf) env.fail("writing zero to IRQ_STATUS changed it");
  uint32_t remaining = 0xf;
  const int order[] = {2, 0, 3, 1};
  for (int bit : order) {
    env.reg_write(kRegIrqStatus, 1u << bit);
    remaining &= ~(1u << bit);
    status = env.reg_read(kRegIrqStatus);
    if (status != remaining) env.fail("IRQ_STATUS 0x%x after clearing bit %d, expected 0x%x", status, bit, remaining);
    check_masks(remaining);
  }

  // An event sets its bit again and raises irq at once when enabled
  env.reg_write(kRegCtrl, 0x3 | (0x1 << 8));
  env.poll_completions = true;
  env.seal(ctx + 1, random_bytes(env.rng(), 30), 0);
  if (!env.run_until_idle()) return;
  if (!env.irq()) env.fail("irq low after a completion with CPL enabled");
  env.reg_write(kRegCtrl, 0x3);
  env.load_key(random_key(env, ctx, false));
  env.seal(ctx, random_bytes(env.rng(), 30), 0);
  env.run_until_idle();
}

TB_TEST(regs_err_counts) {
  const ade::Params& params = env.model().params();
  const ade::KeyLoad key = random_key(env, 1, false);
  env.load_key(key);
  env.load_key(random_key(env, 2, true, true));
  ade::Model shadow(params);
  shadow.key_load(key);

  for (int i = 0; i < 3; ++i) env.seal(5, random_bytes(env.rng(), 10), 0);
  for (int i = 0; i < 2; ++i) env.seal(2, random_bytes(env.rng(), 10), 0);
  env.submit(make_seal_job(1, params.max_record + 1, 0), make_packet(random_bytes(env.rng(), params.max_record + 1)));
  env.submit(make_open_job(1, 100), make_packet(random_bytes(env.rng(), 100)));
  env.submit(make_seal_job(1, 20, 0), make_packet(random_bytes(env.rng(), 21)));
  env.submit(make_seal_job(1, 20, 0), make_packet(random_bytes(env.rng(), 12)));
  std::vector<uint8_t> record = shadow.seal(make_seal_job(1, 50, 0), make_packet(random_bytes(env.rng(), 50))).bytes;
  std::vector<uint8_t> header = record;
  header[4] = 1;
  env.open(1, header);
  for (int i = 0; i < 2; ++i) {
    std::vector<uint8_t> tampered = record;
    tampered[20 + i] ^= 0x80;
    env.open(1, tampered);
  }
  env.open(1, valid_record(key, 1, 20, 0x07, random_bytes(env.rng(), 20), 64, 1));
  for (int i = 0; i < 3; ++i) env.open(1, valid_record(key, 1, 9, 0x01, {0x14, 'a', 0x00, 0x00, 0x00}, 64, 2 + i));
  env.open(1, record);
  if (!env.run_until_idle()) return;

  // Two seals queued behind disabled dispatch, then zeroized
  env.reg_write(kRegCtrl, 0x2);
  const int accepted = env.jobs_accepted;
  env.seal(1, random_bytes(env.rng(), 10), 0);
  env.seal(1, random_bytes(env.rng(), 10), 0);
  env.run_until([&] { return env.jobs_accepted >= accepted + 2; }, 5000);
  env.zeroize(1, false);
  env.reg_write(kRegCtrl, 0x3);
  if (!env.run_until_idle()) return;

  const int expected[10] = {0, 3, 2, 2, 2, 1, 2, 1, 3, 2};
  for (int code = 1; code <= 9; ++code) {
    const uint32_t value = env.reg_read(kRegErrCount0 + 4 * code);
    if (value != static_cast<uint32_t>(expected[code]) || env.err_counts[code] != expected[code]) {
      env.fail("ERR_COUNT%d reads %u, %d completions seen, %d planned", code, value, env.err_counts[code], expected[code]);
    }
  }
}

// ============================================================================
// Interrupt event against a clear of its bit
// ============================================================================

// A completion sets IRQ_STATUS.CPL in the cycle irq rises. The clear is placed
// around that cycle, after its own latency was measured on the falling irq.
TB_TEST(irq_w1c_race) {
  const int ctx = 42;
  env.job_gap_max = 0;
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  env.load_key(random_key(env, ctx, false));
  if (!env.run_until_idle()) return;
  wait_setup(env, ctx);
  quiet_axi(env);
  env.reg_write(kRegCtrl, 0x3 | (0x1 << 8));
  env.reg_write(kRegIrqStatus, 0xf);

  // First beat to the rise of irq, and the clear's own latency
  const int first = env.seal(ctx, random_bytes(env.rng(), 200), 0);
  env.run_until([&] { return env.irq(); }, 20000);
  const uint64_t event = env.cycle();
  env.run_until([&] { return env.accept_cycle.count(first) && env.completions_pending() == 1; }, 100);
  const long to_event = static_cast<long>(event) - static_cast<long>(env.first_in_cycle[first]);
  auto clear = std::make_shared<TimedWrite>();
  clear->address = kRegIrqStatus;
  clear->data = 0x1;
  clear->offer_cycle = env.cycle() + 2;
  install_timed_write(env, clear);
  uint64_t fall = 0;
  env.run_until([&] {
    if (!env.irq() && fall == 0) fall = env.cycle();
    return clear->b_done && fall != 0;
  }, 200);
  remove_hooks(env);
  const long clear_latency = static_cast<long>(fall) - static_cast<long>(clear->handshake());
  std::printf("irq: completion %ld cycles after the first beat, a clear counts %ld cycles after its handshake\n",
              to_event, clear_latency);
  env.poll_completions = true;
  if (!env.run_until_idle()) return;
  quiet_axi(env);

  std::map<long, bool> outcome;
  for (long shift = -2; shift <= 2; ++shift) {
    env.reg_write(kRegIrqStatus, 0xf);
    const int id = env.seal(ctx, random_bytes(env.rng(), 200), 0);
    env.run_until([&] { return env.first_in_cycle.count(id) != 0; }, 20000);
    auto write = std::make_shared<TimedWrite>();
    write->address = kRegIrqStatus;
    write->data = 0x1;
    write->offer_cycle = env.first_in_cycle[id] + to_event - clear_latency + shift;
    uint64_t rise = 0;
    install_timed_write(env, write);
    env.run_until([&] {
      if (env.irq() && rise == 0) rise = env.cycle();
      return write->b_done && env.completions_pending() == 1 && env.cycle() > write->offer_cycle + 20;
    }, 20000);
    remove_hooks(env);
    const uint32_t status = env.reg_read(kRegIrqStatus);
    const long seen = static_cast<long>(write->handshake()) + clear_latency - static_cast<long>(rise);
    const bool kept = (status & 1) != 0;
    std::printf("irq: clear %+ld cycles from the event leaves CPL %d\n", seen, kept);
    if (rise == 0) {
      env.fail("irq: no rise for the completion of job %d", id);
    } else if (kept != (seen <= 0)) {
      env.fail("irq: a clear %+ld cycles from the event left CPL %d", seen, kept);
    }
    outcome[seen] = kept;
    env.poll_completions = true;
    if (!env.run_until_idle()) return;
    quiet_axi(env);
  }
  if (!outcome.count(0)) env.fail("irq: no clear landed in the cycle of the event");
  env.reg_write(kRegCtrl, 0x3);
  env.poll_completions = true;
  env.load_key(random_key(env, ctx, true));
  env.seal(ctx, random_bytes(env.rng(), 20), 0);
  env.run_until_idle();
}

// ============================================================================
// Granule floor read at dispatch
// ============================================================================

TB_TEST(granule_at_dispatch) {
  const int ctx = 43;
  const ade::Params params = env.model().params();
  env.load_key(random_key(env, ctx, true));
  if (!env.run_until_idle()) return;

  const int floors[] = {3, 1, 0};
  for (int floor : floors) {
    env.reg_write(kRegCtrl, 0x2);
    const int accepted = env.jobs_accepted;
    for (int i = 0; i < 3; ++i) env.seal(ctx, random_bytes(env.rng(), 40 + 100 * i), i % 2);
    env.run_until([&] { return env.jobs_accepted >= accepted + 3; }, 5000);
    env.set_granule_floor(ctx, floor);

    // The queued seals take the new floor when they are dispatched
    env.repredict(true, [&](Expect& expect) {
      if (expect.job.ctx != ctx) return;
      ade::Model model(params);
      ade::KeyLoad key = expect.key;
      key.seq = expect.outcome.seq;
      model.key_load(key);
      model.set_granule_floor(ctx, floor);
      ade::Packet packet;
      packet.bytes = expect.outcome.plaintext;
      expect.outcome = model.seal(expect.job, packet);
    });
    env.reg_write(kRegCtrl, 0x3);
    if (!env.run_until_idle()) return;
  }
}

// ============================================================================
// Keys never readable
// ============================================================================

namespace {

void add_words(std::set<uint32_t>& words, const uint8_t* bytes, size_t length) {
  for (size_t i = 0; i + 4 <= length; i += 4) {
    const uint32_t little = static_cast<uint32_t>(bytes[i]) | (static_cast<uint32_t>(bytes[i + 1]) << 8) |
                            (static_cast<uint32_t>(bytes[i + 2]) << 16) | (static_cast<uint32_t>(bytes[i + 3]) << 24);
    const uint32_t big = static_cast<uint32_t>(bytes[i + 3]) | (static_cast<uint32_t>(bytes[i + 2]) << 8) |
                         (static_cast<uint32_t>(bytes[i + 1]) << 16) | (static_cast<uint32_t>(bytes[i]) << 24);
    if (little != 0) words.insert(little);
    if (big != 0) words.insert(big);
  }
}

// Key, round keys, H and H^2 of one load
void secret_words(const ade::KeyLoad& load, std::set<uint32_t>& words) {
  const size_t key_length = load.aes256 ? 32 : 16;
  add_words(words, load.key.data(), key_length);
  std::array<uint8_t, 32> key = load.key;
  if (!load.aes256) std::fill(key.begin() + 16, key.end(), 0);
  ade::Aes aes;
  aes.set_key(key.data(), load.aes256);
  add_words(words, aes.round_keys(), 16 * static_cast<size_t>(aes.rounds() + 1));
  const uint8_t zero[16] = {};
  uint8_t h[16];
  aes.encrypt(zero, h);
  add_words(words, h, 16);
  uint8_t square[16];
  std::copy(h, h + 16, square);
  ade::gf128_mul(square, h);
  add_words(words, square, 16);
}

}  // namespace

TB_TEST(keys_unreadable) {
  const ade::Params& params = env.model().params();
  const int contexts[] = {0, 1, 5, params.num_ctx / 2 + 1, params.num_ctx - 1};
  std::set<uint32_t> secrets;
  std::map<int, ade::KeyLoad> keys;
  int index = 0;
  for (int ctx : contexts) {
    if (keys.count(ctx)) continue;
    keys[ctx] = random_key(env, ctx, index++ & 1);
    env.load_key(keys[ctx]);
    secret_words(keys[ctx], secrets);
  }
  if (!env.run_until_idle()) return;
  quiet_axi(env);
  std::printf("keys: %zu secret words from %zu loads\n", secrets.size(), keys.size());

  int reads = 0;
  auto check = [&](uint32_t address, uint32_t value, int selected) {
    ++reads;
    if (value != 0 && secrets.count(value)) {
      env.fail("address 0x%03x with CTX_SEL %d reads 0x%08x, a word of key material", address, selected, value);
    }
  };

  // Every address with a loaded, an empty and an absent context selected
  std::vector<int> selections;
  for (const auto& entry : keys) selections.push_back(entry.first);
  selections.push_back(2);
  selections.push_back(params.num_ctx);
  for (int selected : selections) {
    env.reg_write(kRegCtxSel, static_cast<uint32_t>(selected));
    for (uint32_t address = 0; address < 0x1000; address += 4) check(address, env.reg_read(address), selected);
  }

  // The context window of every context
  for (int selected = 0; selected < 256; ++selected) {
    if (selected >= params.num_ctx && selected != 128 && selected != 255) continue;
    env.reg_write(kRegCtxSel, static_cast<uint32_t>(selected));
    for (uint32_t address = kRegCtxSel; address <= 0x04c; address += 4) check(address, env.reg_read(address), selected);
  }

  // Again while seals and opens of those contexts are running, without popping completions
  ade::Model shadow(params);
  for (const auto& entry : keys) shadow.key_load(entry.second);
  for (const auto& entry : keys) {
    env.seal(entry.first, ade::corpus_text(env.rng()(), 3000), 0);
    const auto data = random_bytes(env.rng(), 2000);
    env.open(entry.first, shadow.seal(make_seal_job(entry.first, data.size(), 0), make_packet(data)).bytes);
  }
  env.run_cycles(200);
  for (const auto& entry : keys) {
    env.reg_write(kRegCtxSel, static_cast<uint32_t>(entry.first));
    for (uint32_t address = 0; address < 0x100; address += 4) {
      if (address != kRegCpl1) check(address, env.reg_read(address), entry.first);
    }
  }
  std::printf("keys: %d reads checked\n", reads);
  env.poll_completions = true;
  env.run_until_idle();
}

// ============================================================================
// Reset
// ============================================================================

namespace {

// First cycle each ready is seen high after a reset release
struct ReadyWatch {
  uint64_t release = 0;
  uint64_t job = 0;
  uint64_t key = 0;
  uint64_t aw = 0;
  uint64_t w = 0;
  uint64_t ar = 0;
  uint64_t seal_in = 0;
  uint64_t open_in = 0;
  uint64_t first_valid_out = 0;
};

void watch_readies(Env& env, std::shared_ptr<ReadyWatch> watch) {
  env.sample_hook = [&env, watch]() {
    Vade_cte_top* top = env.dut();
    const uint64_t cycle = env.cycle() + 1;
    auto first = [&](bool level, uint64_t& at) {
      if (level && at == 0) at = cycle;
    };
    first(top->job_ready, watch->job);
    first(top->key_ready, watch->key);
    first(top->s_axil_awready, watch->aw);
    first(top->s_axil_wready, watch->w);
    first(top->s_axil_arready, watch->ar);
    first(top->seal_in_tready, watch->seal_in);
    first(top->open_in_tready, watch->open_in);
    first(top->seal_out_tvalid || top->open_out_tvalid || top->s_axil_bvalid || top->s_axil_rvalid,
          watch->first_valid_out);
  };
}

// Reset with traffic left in flight, then every port offered in the first cycle
void reset_round(Env& env, int round, const char* what) {
  const ade::Params& params = env.model().params();
  env.reset(3 + round, false);
  env.poll_completions = false;
  env.job_gap_max = 0;
  env.in_valid_probability = 1.0;
  env.free_order = true;

  auto watch = std::make_shared<ReadyWatch>();
  watch->release = env.cycle();
  watch_readies(env, watch);

  const int ctx = 1 + round % (params.num_ctx - 1);
  const ade::KeyLoad key = random_key(env, ctx, round & 1);
  env.load_key(key);
  const int empty_job = env.seal(0, random_bytes(env.rng(), 24), 0);
  uint32_t old_select = 0xdead;
  uint32_t status = 0;
  AxiOp first;
  first.write = true;
  first.read_too = true;
  first.address = kRegCtxSel;
  first.data = 3;
  first.done = [&](uint32_t value) { old_select = value; };
  env.axi_queue(first);
  AxiOp second;
  second.address = kRegStatus;
  second.done = [&](uint32_t value) { status = value; };
  env.axi_queue(second);
  env.redrive();

  if (!env.run_until([&] { return env.axi_idle() && env.jobs_accepted == 1 && env.key_loads_accepted == 1; }, 50000)) {
    env.fail("reset %s: ports did not open after the release", what);
    return;
  }
  const uint64_t sweep = watch->job;
  std::printf("reset %s: release at %llu, job %llu key %llu AW %llu W %llu AR %llu, sweep %llu cycles\n", what,
              static_cast<unsigned long long>(watch->release), static_cast<unsigned long long>(watch->job),
              static_cast<unsigned long long>(watch->key), static_cast<unsigned long long>(watch->aw),
              static_cast<unsigned long long>(watch->w), static_cast<unsigned long long>(watch->ar),
              static_cast<unsigned long long>(sweep - watch->release));
  if (watch->key != sweep || watch->aw != sweep || watch->w != sweep || watch->ar != sweep) {
    env.fail("reset %s: the readies did not rise together at the end of the sweep", what);
  }
  if (env.accept_cycle[empty_job] != sweep || env.key_accept_cycles.back() != sweep) {
    env.fail("reset %s: a job or key offered since the release was not taken in the first ready cycle", what);
  }
  if ((watch->seal_in != 0 && watch->seal_in < sweep) || (watch->open_in != 0 && watch->open_in < sweep)) {
    env.fail("reset %s: an input stream was ready before the sweep ended", what);
  }
  if (watch->first_valid_out != 0 && watch->first_valid_out < sweep) {
    env.fail("reset %s: an output valid was high before the sweep ended", what);
  }
  if (old_select != 0) env.fail("reset %s: CTX_SEL read in the first cycle returns 0x%x, expected 0", what, old_select);
  if ((status & 1) == 0) env.fail("reset %s: STATUS 0x%08x without READY once registers answer", what, status);
  env.sample_hook = nullptr;
  env.free_order = false;
  env.poll_completions = true;
  env.reg_write(kRegCtxSel, 0);

  // Jobs after the new load pass
  env.seal(ctx, ade::corpus_text(env.rng()(), 200), 0);
  env.run_until_idle();

  // Every port again in the first cycle after STATUS.READY reads back
  env.reset(4, false);
  quiet_axi(env);
  env.free_order = true;
  uint64_t ready_cycle = 0;
  for (int i = 0; i < 20000 && ready_cycle == 0; ++i) {
    if (env.reg_read(kRegStatus) & 1) ready_cycle = env.cycle();
  }
  const ade::KeyLoad again = random_key(env, ctx, false);
  env.load_key(again);
  const int job = env.seal(ctx, random_bytes(env.rng(), 16), 1);
  env.open(0, random_bytes(env.rng(), 96));
  env.offer_now();
  env.run_until([&] { return env.jobs_accepted == 2; }, 10000);
  if (env.key_accept_cycles.empty() || env.key_accept_cycles.back() != ready_cycle + 1 ||
      env.accept_cycle[job] != ready_cycle + 1) {
    env.fail("reset %s: key or job offered right after STATUS.READY was not taken at once", what);
  }
  env.free_order = false;
  env.poll_completions = true;
  env.run_until_idle();
}

}  // namespace

TB_TEST(reset_ports) {
  const ade::Params& params = env.model().params();
  ade::Model shadow(params);

  // Seal traffic
  env.load_key(random_key(env, 3, false));
  for (int i = 0; i < 4; ++i) env.seal(3, make_data(env.rng(), i, 3000), 0);
  env.run_cycles(900);
  reset_round(env, 0, "mid seal");

  // Open traffic
  const ade::KeyLoad key = random_key(env, 4, true);
  env.load_key(key);
  shadow.key_load(key);
  for (int i = 0; i < 4; ++i) {
    const auto data = ade::corpus_text(env.rng()(), 4000);
    env.open(4, shadow.seal(make_seal_job(4, data.size(), 0), make_packet(data)).bytes);
  }
  const uint64_t open_beats = env.out_beats[1];
  env.run_until([&] { return env.out_beats[1] > open_beats + 100; }, 50000);
  reset_round(env, 1, "mid open");

  // Key setup, then the slot must read EMPTY
  env.load_key(random_key(env, 5, true));
  const size_t loads = env.key_accept_cycles.size();
  env.run_until([&] { return env.key_accept_cycles.size() > loads; }, 10000);
  env.run_cycles(2);
  reset_round(env, 2, "in key setup");
  if ((read_ctx(env, 5, kRegCtxState) & 3) != 0) env.fail("reset in key setup: context 5 is not EMPTY");
  env.seal(5, random_bytes(env.rng(), 20), 0);
  env.run_until_idle();

  // Both paths and a register write at once
  env.load_key(random_key(env, 6, false));
  env.seal(6, make_data(env.rng(), 0, 8000), 2);
  env.open(6, random_bytes(env.rng(), 4128));
  env.run_cycles(400);
  env.reg_write(kRegCtrl, 0x1);
  reset_round(env, 3, "mid both");
  if (env.reg_read(kRegCtrl) != 0x3) env.fail("CTRL not back to 0x3 after reset");
}

// ============================================================================
// Zeroize against a job acceptance in the same cycle
// ============================================================================

TB_TEST(zeroize_accept_race) {
  const int ctx = 24;
  env.job_gap_max = 0;
  env.load_key(random_key(env, ctx, false));
  if (!env.run_until_idle()) return;
  wait_setup(env, ctx);
  quiet_axi(env);

  // Latency of a register write to the irq output, with SETUP_DONE set
  {
    auto write = std::make_shared<TimedWrite>();
    write->address = kRegCtrl;
    write->data = 0x3 | (0x8 << 8);
    write->offer_cycle = env.cycle() + 2;
    uint64_t irq_cycle = 0;
    install_timed_write(env, write);
    env.run_until([&] {
      if (env.irq() && irq_cycle == 0) irq_cycle = env.cycle();
      return write->b_done && irq_cycle != 0;
    }, 200);
    remove_hooks(env);
    std::printf("zeroize: CTRL write handshake at %llu, irq high from %llu, response %llu\n",
                static_cast<unsigned long long>(write->handshake()), static_cast<unsigned long long>(irq_cycle),
                static_cast<unsigned long long>(write->b_cycle));
    env.reg_write(kRegCtrl, 0x3);
  }

  // A key load taken before the zeroize counts is dropped, and one taken from
  // that cycle on survives, which shows the cycle
  std::map<long, bool> survives;
  for (long delta = -3; delta <= 5; ++delta) {
    env.load_key(random_key(env, ctx, false));
    if (!env.run_until_idle()) return;
    wait_setup(env, ctx);
    quiet_axi(env);
    env.hold_keys = true;
    env.load_key(random_key(env, ctx, true));
    auto write = std::make_shared<TimedWrite>();
    write->address = kRegZeroize;
    write->data = 0x80000000u | ctx;
    write->offer_cycle = env.cycle() + 6;
    install_timed_write(env, write, nullptr, [&env, write, delta](uint64_t next) {
      if (static_cast<long>(next) == static_cast<long>(write->offer_cycle) + delta) {
        env.hold_keys = false;
        env.offer_now();
      }
    });
    const size_t loads = env.key_accept_cycles.size();
    env.run_until([&] { return write->b_done && env.key_accept_cycles.size() > loads; }, 2000);
    remove_hooks(env);
    env.hold_keys = false;
    env.run_cycles(200);
    const long seen = static_cast<long>(env.key_accept_cycles.back()) - static_cast<long>(write->handshake());
    const uint32_t state = read_ctx(env, ctx, kRegCtxState) & 3;
    survives[seen] = state != 0;
    std::printf("zeroize: key load %+ld cycles from the write handshake leaves the context %s\n", seen,
                state ? "loaded" : "EMPTY");
    env.zeroize(ctx, false);
  }
  long first_survivor = 1000;
  for (const auto& entry : survives) {
    if (entry.second) first_survivor = std::min(first_survivor, entry.first);
  }
  for (const auto& entry : survives) {
    if (entry.second != (entry.first >= first_survivor)) {
      env.fail("zeroize: key loads survive at %+ld but not at %+ld", first_survivor, entry.first);
    }
  }
  if (first_survivor == 1000 || survives.begin()->second) {
    env.fail("zeroize: the key race did not show both outcomes");
    return;
  }
  const long zeroize_at = first_survivor;
  std::printf("zeroize: the write counts %ld cycles after its handshake\n", zeroize_at);

  // Jobs taken before that cycle are killed, and from it on they see EMPTY
  for (long delta = -3; delta <= 3; ++delta) {
    for (int op = 0; op < 2; ++op) {
      const ade::KeyLoad key = random_key(env, ctx, op == 1);
      env.load_key(key);
      if (!env.run_until_idle()) return;
      wait_setup(env, ctx);
      quiet_axi(env);
      env.hold_jobs = true;
      const int id = op == 0 ? env.seal(ctx, random_bytes(env.rng(), 100), 0)
                             : env.open(ctx, valid_record(key, ctx, 40, 0x00, random_bytes(env.rng(), 40), 64, 9));
      auto write = std::make_shared<TimedWrite>();
      write->address = kRegZeroize;
      write->data = 0x80000000u | ctx;
      write->offer_cycle = env.cycle() + 6;
      install_timed_write(
          env, write, [&env, ctx, zeroize_at](uint64_t handshake) { env.schedule_zeroize(ctx, handshake + zeroize_at); },
          [&env, write, delta, zeroize_at](uint64_t next) {
            if (static_cast<long>(next) == static_cast<long>(write->offer_cycle) + zeroize_at + delta) {
              env.hold_jobs = false;
              env.offer_now();
            }
          });
      env.run_until([&] { return write->b_done && env.accept_cycle.count(id); }, 2000);
      remove_hooks(env);
      env.hold_jobs = false;
      env.poll_completions = true;
      if (!env.run_until_idle()) return;
      const long seen = static_cast<long>(env.accept_cycle[id]) - static_cast<long>(write->handshake()) - zeroize_at;
      if (seen != delta) {
        std::printf("zeroize: %s job meant for %+ld was taken at %+ld\n", op ? "open" : "seal", delta, seen);
      }
    }
  }
  quiet_axi(env);
  env.poll_completions = true;
  env.load_key(random_key(env, ctx, false));
  env.seal(ctx, random_bytes(env.rng(), 50), 0);
  env.run_until_idle();
}

// ============================================================================
// Zeroize at every stage of a job
// ============================================================================

TB_TEST(zeroize_stages) {
  const int ctx = 26;
  const int other = 27;
  ade::Model shadow(env.model().params());
  const ade::KeyLoad other_key = random_key(env, other, true);
  env.load_key(other_key);
  shadow.key_load(other_key);
  ade::KeyLoad key = random_key(env, ctx, false);
  env.load_key(key);
  env.set_granule_floor(ctx, 1);
  if (!env.run_until_idle()) return;

  // Queued
  env.reg_write(kRegCtrl, 0x0);
  env.seal(ctx, random_bytes(env.rng(), 100), 0);
  env.open(ctx, valid_record(key, ctx, 30, 0x00, random_bytes(env.rng(), 30), 64, 1));
  env.seal(other, random_bytes(env.rng(), 100), 0);
  env.run_until([&] { return env.jobs_accepted >= 3; }, 2000);
  env.zeroize(ctx, false);
  env.reg_write(kRegCtrl, 0x3);
  if (!env.run_until_idle()) return;

  // Dispatched, with no input beat taken yet
  key = random_key(env, ctx, true);
  env.load_key(key);
  env.hold_seal_in = true;
  env.seal(ctx, random_bytes(env.rng(), 500), 1);
  env.run_until([&] { return env.jobs_accepted >= 4 && env.dut()->seal_in_tready; }, 20000);
  env.zeroize(ctx, false);
  env.hold_seal_in = false;
  if (!env.run_until_idle()) return;

  // Compressing
  key = random_key(env, ctx, false);
  env.load_key(key);
  env.in_valid_probability = 1.0;
  const int compressing = env.seal(ctx, ade::corpus_text(env.rng()(), 16000), 0);
  env.run_until([&] { return env.in_packet_id(true) == compressing && env.in_packet_beat(true) >= 400; }, 50000);
  env.zeroize(ctx, false);
  if (!env.run_until_idle()) return;

  // Output phase, where the packet is cut and later jobs of the context send nothing
  key = random_key(env, ctx, true);
  env.load_key(key);
  env.out_ready_probability = 0.7;
  const uint64_t beats_before = env.out_beats[0];
  const int cut = env.seal(ctx, random_bytes(env.rng(), 16384), 0);
  env.seal(ctx, random_bytes(env.rng(), 100), 0);
  env.seal(other, random_bytes(env.rng(), 300), 1);
  env.run_until([&] { return env.out_packet_id(true) == cut; }, 50000);
  const uint64_t at_zeroize = env.out_beats[0];
  env.zeroize(ctx, false, cut);
  const uint64_t after_write = env.out_beats[0];
  if (!env.run_until_idle()) return;
  std::printf("zeroize: cut packet had %llu beats at the write, %llu at its response\n",
              static_cast<unsigned long long>(at_zeroize - beats_before),
              static_cast<unsigned long long>(after_write - beats_before));

  // The zeroizes left the granule floor alone
  if (read_ctx(env, ctx, kRegCtxGran) != 1) env.fail("zeroize changed the granule floor of context %d", ctx);

  // Open after decryption began, then opens in both buffers pass
  key = random_key(env, ctx, false);
  env.load_key(key);
  env.in_valid_probability = 0.8;
  const auto text = ade::corpus_text(env.rng()(), 12000);
  const std::vector<uint8_t> long_record =
      valid_record(key, ctx, text.size(), 0x01, lz4_reference_block(text, Lz4Mode::kDefault), 256, 77);
  const int opening = env.open(ctx, long_record);
  env.open(other, shadow.seal(make_seal_job(other, 500, 0), make_packet(random_bytes(env.rng(), 500))).bytes);
  env.run_until([&] { return env.in_packet_id(false) == opening && env.in_packet_beat(false) >= 100; }, 50000);
  env.zeroize(ctx, false);
  if (!env.run_until_idle()) return;
  key = random_key(env, ctx, true);
  env.load_key(key);
  for (int i = 0; i < 3; ++i) {
    const auto data = ade::corpus_text(env.rng()(), 3000 + 2000 * i);
    env.open(ctx, valid_record(key, ctx, data.size(), 0x01, lz4_reference_block(data, Lz4Mode::kHc), 64, 80 + i));
  }
  env.run_until_idle();
}

// Killed jobs skip the NO_KEY and LOCKED checks but keep LENGTH
TB_TEST(zeroize_dispatch_order) {
  const ade::Params& params = env.model().params();
  const int empty = 35;
  const int locked = 36;
  const int untouched = 37;
  const int untouched_locked = 38;
  env.load_key(random_key(env, locked, true, true));
  env.load_key(random_key(env, untouched_locked, false, true));
  if (!env.run_until_idle()) return;

  const size_t too_long = static_cast<size_t>(params.max_record) + 1;
  const int pairs[2][2] = {{empty, untouched}, {locked, untouched_locked}};
  for (const auto& pair : pairs) {
    env.reg_write(kRegCtrl, 0x0);
    const int accepted = env.jobs_accepted;
    for (int ctx : pair) {
      env.seal(ctx, random_bytes(env.rng(), 20), 0);
      env.submit(make_seal_job(ctx, too_long, 0), make_packet(random_bytes(env.rng(), too_long)));
      env.submit(make_open_job(ctx, 100), make_packet(random_bytes(env.rng(), 100)));
      env.submit(make_open_job(ctx, 96), make_packet(random_bytes(env.rng(), 96)));
    }
    env.seal(pair[0] + params.num_ctx, random_bytes(env.rng(), 20), 0);
    env.run_until([&] { return env.jobs_accepted >= accepted + 9; }, 20000);
    env.zeroize(pair[0], false);
    env.reg_write(kRegCtrl, 0x3);
    if (!env.run_until_idle()) return;
  }
}

// Zeroize while a load is set up, and while a load is held behind a job
TB_TEST(zeroize_key_setup) {
  const int ctx = 33;
  const int other = 34;
  env.load_key(random_key(env, other, false));
  if (!env.run_until_idle()) return;

  // Setup time, seen through CTX_STATE
  quiet_axi(env);
  env.reg_write(kRegCtxSel, ctx);
  env.load_key(random_key(env, ctx, true));
  const size_t loads = env.key_accept_cycles.size();
  env.run_until([&] { return env.key_accept_cycles.size() > loads; }, 2000);
  const uint64_t start = env.key_accept_cycles.back();
  uint64_t ready = 0;
  for (int i = 0; i < 2000 && ready == 0; ++i) {
    const uint32_t state = env.reg_read(kRegCtxState);
    if ((state & 3) == 2) ready = env.cycle();
  }
  std::printf("zeroize: key setup took at most %llu cycles\n", static_cast<unsigned long long>(ready - start));
  env.poll_completions = true;

  for (int round = 0; round < 3; ++round) {
    env.zeroize(ctx, false);
    env.run_cycles(20);
    quiet_axi(env);
    const bool open_only = round == 2;
    env.load_key(random_key(env, ctx, round & 1, open_only));
    const size_t before = env.key_accept_cycles.size();
    env.run_until([&] { return env.key_accept_cycles.size() > before; }, 2000);
    const uint64_t accepted = env.key_accept_cycles.back();
    env.zeroize(ctx, false);
    std::printf("zeroize: written %llu cycles after the load\n", static_cast<unsigned long long>(env.cycle() - accepted));
    env.run_cycles(20);
    const uint32_t state = read_ctx(env, ctx, kRegCtxState);
    if ((state & 0x33) != 0) env.fail("zeroize during setup: CTX_STATE 0x%x, expected EMPTY", state);
    env.poll_completions = true;
    env.seal(ctx, random_bytes(env.rng(), 30), 0);
    if (!env.run_until_idle()) return;
  }

  // A load held behind a dispatched job is dropped by the zeroize
  const ade::KeyLoad first = random_key(env, ctx, false);
  const int loads_before = env.key_loads_accepted;
  const int jobs_before = env.jobs_accepted;
  env.load_key(first);
  env.hold_seal_in = true;
  env.seal(ctx, random_bytes(env.rng(), 200), 0);
  env.load_key(random_key(env, ctx, true));
  env.run_until([&] { return env.key_loads_accepted >= loads_before + 2 && env.jobs_accepted >= jobs_before + 1; },
                20000);
  env.run_cycles(50);
  const uint32_t pending = read_ctx(env, ctx, kRegCtxState);
  if (((pending >> 5) & 1) == 0) env.fail("CTX_STATE 0x%x with a load held behind a job, LOAD_PENDING clear", pending);
  env.zeroize(ctx, false);
  env.hold_seal_in = false;
  if (!env.run_until_idle()) return;
  const uint32_t state = read_ctx(env, ctx, kRegCtxState);
  if ((state & 0x33) != 0) env.fail("held load survived a zeroize: CTX_STATE 0x%x", state);

  // A later load works
  const ade::KeyLoad last = random_key(env, ctx, true);
  env.load_key(last);
  const int sealed = env.seal(ctx, ade::corpus_text(env.rng()(), 900), 0);
  if (!env.run_until_idle()) return;
  if (env.sealed_records.count(sealed)) env.open(ctx, env.sealed_records[sealed]);
  env.run_until_idle();
}

// ============================================================================
// Repeated zeroizes and a key load while an old job waits
// ============================================================================

TB_TEST(dr21_zeroize_repeat) {
  const int ctx = 28;
  const int blocker = 29;
  env.load_key(random_key(env, ctx, false));
  env.load_key(random_key(env, blocker, true));
  if (!env.run_until_idle()) return;

  bool release = false;
  env.seal_out_ready_fn = [&release]() { return release; };
  env.in_valid_probability = 1.0;
  env.seal(blocker, random_bytes(env.rng(), 16384), 3);
  const int old_job = env.seal(ctx, ade::corpus_text(env.rng()(), 2000), 0);
  env.run_until([&] { return env.accept_cycle.count(old_job) != 0; }, 10000);
  env.run_cycles(3000);
  for (int i = 0; i < 20; ++i) env.zeroize(ctx, false);

  const ade::KeyLoad fresh = random_key(env, ctx, true);
  env.load_key(fresh);
  const int new_job = env.seal(ctx, ade::corpus_text(env.rng()(), 2000), 0);
  env.run_cycles(2000);
  release = true;
  env.seal_out_ready_fn = nullptr;
  if (!env.run_until_idle()) return;
  if (env.sealed_records.count(old_job)) env.fail("dr21: the zeroized job was sealed");
  if (!env.sealed_records.count(new_job)) env.fail("dr21: the job after the new load did not seal");
  if (env.sealed_records.count(new_job) && record_seq(env.sealed_records[new_job]) != fresh.seq) {
    env.fail("dr21: the job after the load took sequence %llx, the load set %llx",
             static_cast<unsigned long long>(record_seq(env.sealed_records[new_job])),
             static_cast<unsigned long long>(fresh.seq));
  }
}

// ============================================================================
// Key loads between queued, dispatched and running jobs
// ============================================================================

TB_TEST(dr04_key_interleave) {
  const int ctx = 30;
  const int other = 31;
  std::vector<ade::KeyLoad> keys;
  for (int i = 0; i < 4; ++i) keys.push_back(random_key(env, ctx, i & 1));
  const ade::KeyLoad other_key = random_key(env, other, false);
  env.load_key(keys[0]);
  env.load_key(other_key);
  if (!env.run_until_idle()) return;
  auto record = [&](const ade::KeyLoad& key, int context, size_t length) {
    const auto data = ade::corpus_text(env.rng()(), length);
    return valid_record(key, context, data.size(), 0x01, lz4_reference_block(data, Lz4Mode::kDefault), 64,
                        env.rng()());
  };

  // Queued behind disabled dispatch
  env.reg_write(kRegCtrl, 0x0);
  env.seal(ctx, random_bytes(env.rng(), 300), 0);
  env.open(ctx, record(keys[0], ctx, 400));
  env.load_key(keys[1]);
  env.seal(ctx, random_bytes(env.rng(), 300), 0);
  env.open(ctx, record(keys[0], ctx, 400));
  env.open(ctx, record(keys[1], ctx, 400));
  env.seal(other, random_bytes(env.rng(), 100), 0);
  env.run_until([&] { return env.jobs_accepted >= 6; }, 5000);
  env.reg_write(kRegCtrl, 0x3);
  if (!env.run_until_idle()) return;

  // Dispatched, where the load waits for the old seal and other contexts keep flowing
  env.hold_seal_in = true;
  env.seal(ctx, random_bytes(env.rng(), 200), 1);
  env.load_key(keys[2]);
  const int flowing = env.open(other, record(other_key, other, 800));
  env.open(ctx, record(keys[2], ctx, 300));
  env.run_until([&] { return env.last_out_cycle.count(flowing) != 0; }, 30000);
  if (!env.last_out_cycle.count(flowing)) env.fail("dr04: an open of another context waited for the held load");
  env.hold_seal_in = false;
  if (!env.run_until_idle()) return;

  // Mid-record, with a seal taking its input when the load arrives
  env.in_valid_probability = 1.0;
  const int running = env.seal(ctx, ade::corpus_text(env.rng()(), 12000), 0);
  env.open(ctx, record(keys[2], ctx, 600));
  env.run_until([&] { return env.in_packet_id(true) == running && env.in_packet_beat(true) >= 300; }, 50000);
  env.load_key(keys[3]);
  env.seal(ctx, random_bytes(env.rng(), 100), 2);
  env.open(ctx, record(keys[2], ctx, 500));
  env.open(ctx, record(keys[3], ctx, 500));
  env.seal(other, ade::corpus_text(env.rng()(), 700), 0);
  if (!env.run_until_idle()) return;

  // Loads of other contexts between jobs of this one
  for (int i = 0; i < 6; ++i) {
    env.seal(ctx, ade::corpus_text(env.rng()(), 200 + 300 * i), i % 4);
    if (i % 2 == 0) env.load_key(random_key(env, other, i & 2));
    env.open(ctx, record(keys[3], ctx, 300));
  }
  env.run_until_idle();
}

// ============================================================================
// Completion credit with both directions
// ============================================================================

// The host reads no completion until the job port has been stalled for a while
TB_TEST(dr14_cpl_credit) {
  const ade::KeyLoad key = random_key(env, 40, true);
  env.load_key(key);
  env.load_key(random_key(env, 41, false));
  if (!env.run_until_idle()) return;
  quiet_axi(env);
  env.in_valid_probability = 1.0;
  env.job_gap_max = 0;

  for (int i = 0; i < 12; ++i) {
    env.seal(41, random_bytes(env.rng(), 40 + 30 * i), i % 4);
    env.open(40, valid_record(key, 40, 100, 0x00, random_bytes(env.rng(), 100), 64, i));
  }
  uint64_t ready_cycles = 0;
  env.sample_hook = [&]() { ready_cycles += env.dut()->job_ready; };
  env.run_cycles(20000);
  const uint64_t stalled_from = env.cycle();
  ready_cycles = 0;
  env.run_cycles(2000);
  env.sample_hook = nullptr;
  if (env.jobs_accepted != 16) env.fail("dr14: %d jobs accepted with no completion read, expected 16", env.jobs_accepted);
  if (ready_cycles != 0) env.fail("dr14: job_ready high in %llu cycles after credit ran out", static_cast<unsigned long long>(ready_cycles));
  const uint32_t status = env.reg_read(kRegStatus);
  if (((status >> 8) & 0x1f) != 16) env.fail("dr14: STATUS.CPL_COUNT %u, expected 16", (status >> 8) & 0x1f);

  // Each popped completion returns one credit
  env.poll_completions = true;
  const int read_before = env.completions_checked;
  env.run_until([&] { return env.completions_checked > read_before; }, 2000);
  const uint64_t popped = env.cycle();
  env.run_until([&] { return env.jobs_accepted > 16; }, 2000);
  std::printf("dr14: stalled from %llu, first pop at %llu, next job taken at %llu\n",
              static_cast<unsigned long long>(stalled_from), static_cast<unsigned long long>(popped),
              static_cast<unsigned long long>(env.cycle()));
  if (env.jobs_accepted <= 16) env.fail("dr14: no job accepted after a completion was popped");
  env.run_until_idle();
}

}  // namespace tb
