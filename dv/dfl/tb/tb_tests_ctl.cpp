// ============================================================================
// tb_tests_ctl.cpp : DEFLATE register, queue and completion tests
// ============================================================================

#include <cstdio>
#include <cstdlib>

#include "Vade_dfl_top.h"
#include "tb_tests.h"

namespace tb {

namespace {

// Raw deflate bit writer, LSB first
class BitWriter {
 public:
  void put(uint32_t value, int bits) {
    for (int i = 0; i < bits; ++i) put_bit((value >> i) & 1);
  }
  // A Huffman code goes out from its most significant bit
  void put_code(uint32_t code, int bits) {
    for (int i = bits - 1; i >= 0; --i) put_bit((code >> i) & 1);
  }
  std::vector<uint8_t> bytes() const { return bytes_; }

 private:
  void put_bit(uint32_t bit) {
    if (count_ % 8 == 0) bytes_.push_back(0);
    bytes_.back() |= static_cast<uint8_t>(bit << (count_ % 8));
    ++count_;
  }
  std::vector<uint8_t> bytes_;
  size_t count_ = 0;
};

// A decompress job of these stream bytes, or of a null packet for no byte
int decompress_raw(Env& env, const std::vector<uint8_t>& stream, uint32_t out_max) {
  Job job;
  job.op = kDecompress;
  job.tag = static_cast<uint16_t>(0xd000 + env.job_count());
  job.in_len = static_cast<uint32_t>(stream.size());
  job.out_max = out_max;
  return env.submit(job, dfl::make_packet(stream));
}

// One stream per status code of a decompress job, and its job_out_max
struct ErrorCase {
  int status;
  std::vector<uint8_t> stream;
  uint32_t out_max;
};

std::vector<ErrorCase> error_cases() {
  std::vector<ErrorCase> cases;
  cases.push_back({dfl::ST_LENGTH, {}, 100});
  cases.push_back({dfl::ST_BLOCK_TYPE, {0x07}, 100});
  cases.push_back({dfl::ST_STORED, {0x01, 0x05, 0x00, 0x00, 0x00, 'a', 'b', 'c', 'd', 'e'}, 100});
  {
    // HLIT 287
    BitWriter bits;
    bits.put(1, 1);
    bits.put(2, 2);
    bits.put(30, 5);
    bits.put(0, 5);
    bits.put(0, 4);
    bits.put(0, 32);
    cases.push_back({dfl::ST_HEADER, bits.bytes(), 100});
  }
  {
    // Fixed block, literal/length symbol 286
    BitWriter bits;
    bits.put(1, 1);
    bits.put(1, 2);
    bits.put_code(0xc0 + 6, 8);
    bits.put(0, 8);
    cases.push_back({dfl::ST_SYMBOL, bits.bytes(), 100});
  }
  {
    // Fixed block, a match of length 3 at distance 1 before any byte
    BitWriter bits;
    bits.put(1, 1);
    bits.put(1, 2);
    bits.put_code(1, 7);
    bits.put_code(0, 5);
    bits.put_code(0, 7);
    cases.push_back({dfl::ST_DISTANCE, bits.bytes(), 100});
  }
  {
    // Fixed block, two literals into a limit of one byte
    BitWriter bits;
    bits.put(1, 1);
    bits.put(1, 2);
    bits.put_code(0x30 + 'a', 8);
    bits.put_code(0x30 + 'b', 8);
    bits.put_code(0, 7);
    cases.push_back({dfl::ST_OVERRUN, bits.bytes(), 1});
  }
  cases.push_back({dfl::ST_TRUNCATED, {0x01, 0x05}, 100});
  cases.push_back({dfl::ST_TRAILING, {0x03, 0x00, 0x00}, 100});
  return cases;
}

void read_expect(Env& env, uint32_t address, uint32_t expect, const char* name) {
  const uint32_t value = env.reg_read(address);
  if (value != expect) env.fail("%s (0x%03x) reads 0x%08x, expected 0x%08x", name, address, value, expect);
}

uint32_t param_word(Env& env) {
  const dfl::Params& params = env.params();
  return static_cast<uint32_t>(params.hash_log) | static_cast<uint32_t>(params.block_log) << 8 |
         static_cast<uint32_t>(params.def_window_log) << 16 | static_cast<uint32_t>(params.inf_window_log) << 24;
}

void check_reset_values(Env& env) {
  read_expect(env, kRegId, kDflId, "ID");
  read_expect(env, kRegVersion, kDflVersion, "VERSION");
  read_expect(env, kRegParam, param_word(env), "PARAM");
  read_expect(env, kRegCtrl, 0x3, "CTRL");
  read_expect(env, kRegStatus, 0x1, "STATUS");
  read_expect(env, kRegIrqStatus, 0x0, "IRQ_STATUS");
  for (uint32_t address = kRegCpl0; address <= kRegCpl3; address += 4) read_expect(env, address, 0, "CPL");
  read_expect(env, kRegJobsCmp, 0, "JOBS_CMP");
  read_expect(env, kRegJobsDec, 0, "JOBS_DEC");
  for (int code = 1; code <= 10; ++code) read_expect(env, kRegErrCountBase + 4 * code, 0, "ERR_COUNT");
}

uint32_t status_field(uint32_t status, int shift, int bits) { return (status >> shift) & ((1u << bits) - 1); }

}  // namespace

// ============================================================================
// Reset values and the address map
// ============================================================================

TB_TEST(dfl_regs_reset) {
  env.poll_completions = false;
  check_reset_values(env);

  // Address bits [1:0] are ignored
  for (uint32_t offset = 1; offset < 4; ++offset) {
    read_expect(env, kRegId + offset, kDflId, "ID, unaligned");
    read_expect(env, kRegParam + offset, param_word(env), "PARAM, unaligned");
  }

  // Undefined addresses read zero, before and after a write
  const uint32_t holes[] = {0x00C, 0x01C, 0x038, 0x03C, 0x040, 0x06C, 0x070, 0x100, 0x800, 0xFFC};
  for (uint32_t address : holes) {
    read_expect(env, address, 0, "undefined address");
    env.reg_write(address, 0xffffffff);
    read_expect(env, address, 0, "undefined address after a write");
  }

  // Read-only registers ignore writes
  const uint32_t read_only[] = {kRegId, kRegVersion, kRegParam, kRegStatus, kRegCpl0, kRegCpl1,
                                kRegCpl2, kRegCpl3, kRegJobsCmp, kRegJobsDec, kRegErrCountBase + 4};
  for (uint32_t address : read_only) env.reg_write(address, 0xa5a5a5a5);
  check_reset_values(env);

  // CTRL keeps its defined bits only
  env.reg_write(kRegCtrl, 0xffffffff);
  read_expect(env, kRegCtrl, 0x303, "CTRL after writing ones");
  env.reg_write(kRegCtrl, 0x0);
  read_expect(env, kRegCtrl, 0x0, "CTRL after writing zero");
  env.reg_write(kRegCtrl, 0x3);

  // A write of IRQ_STATUS with nothing set leaves it clear
  env.reg_write(kRegIrqStatus, 0x3);
  read_expect(env, kRegIrqStatus, 0x0, "IRQ_STATUS");
  if (env.irq()) env.fail("irq high after reset");
}

// ============================================================================
// Enables and queue levels
// ============================================================================

TB_TEST(dfl_regs_enables) {
  env.job_free_order = true;

  // Compress stopped: jobs queue, decompress jobs still run
  env.reg_write(kRegCtrl, 0x2);
  std::vector<int> held;
  for (int i = 0; i < 10; ++i) held.push_back(env.compress(text_bytes(200 + i, 500 + 100 * i)));
  for (int i = 0; i < 4; ++i) {
    const std::vector<uint8_t> plain = text_bytes(300 + i, 2000);
    env.decompress(zlib_deflate(plain, 6), 2000);
  }
  if (!env.run_until([&env] { return env.outstanding(kDecompress) == 0; }, 400000)) {
    env.fail("decompress jobs did not finish while the compress queue was full");
  }
  env.run_cycles(500);
  uint32_t status = env.reg_read(kRegStatus);
  if (status_field(status, 16, 4) != 8 || status_field(status, 1, 1) != 0) {
    env.fail("compress stopped with 10 jobs offered: STATUS 0x%08x, expected CMP_QUEUE 8 and CMP_BUSY 0", status);
  }
  for (int id : held) {
    if (env.job(id).first_in_cycle != 0) env.fail("job %d took input while CMP_EN was clear", id);
  }

  // Decompress stopped as well
  env.reg_write(kRegCtrl, 0x0);
  for (int i = 0; i < 3; ++i) env.decompress(zlib_deflate(text_bytes(400 + i, 3000), 1), 3000);
  env.run_cycles(600);
  status = env.reg_read(kRegStatus);
  if (status_field(status, 24, 4) != 3 || status_field(status, 2, 1) != 0) {
    env.fail("decompress stopped with 3 jobs: STATUS 0x%08x, expected DEC_QUEUE 3 and DEC_BUSY 0", status);
  }

  // Both running again, with a busy bit seen while a long job runs
  env.reg_write(kRegCtrl, 0x1);
  bool busy_seen = false;
  for (int i = 0; i < 200 && !busy_seen; ++i) busy_seen = status_field(env.reg_read(kRegStatus), 1, 1) != 0;
  if (!busy_seen) env.fail("CMP_BUSY never read 1 while compress jobs ran");
  env.reg_write(kRegCtrl, 0x3);
  env.run_until_idle();
  status = env.reg_read(kRegStatus);
  if (status != 0x1) env.fail("STATUS 0x%08x after the queues drained", status);
}

// A job that has started runs to its end when its enable is cleared, and the
// next one waits
TB_TEST(dfl_regs_enable_running) {
  for (int op : {kDecompress, kCompress}) {
    const std::vector<uint8_t> first = text_bytes(500, 40000);
    const std::vector<uint8_t> second = text_bytes(501, 1000);
    const int running = op == kCompress ? env.compress(first) : env.decompress(zlib_deflate(first, 6), 40000);
    const int waiting = op == kCompress ? env.compress(second) : env.decompress(zlib_deflate(second, 6), 1000);
    env.run_until([&env, running] { return env.job(running).first_in_cycle != 0; }, 10000);
    env.reg_write(kRegCtrl, op == kCompress ? 0x2 : 0x1);
    if (!env.run_until([&env, running] { return env.job(running).cpl_done; }, 200000)) {
      env.fail("%s: a started job did not finish after its enable was cleared", op == kCompress ? "compress" : "decompress");
    }
    env.run_cycles(2000);
    if (env.job(waiting).first_in_cycle != 0) {
      env.fail("%s: a queued job started while its enable was clear", op == kCompress ? "compress" : "decompress");
    }
    env.reg_write(kRegCtrl, 0x3);
    env.run_until_idle();
    std::printf("%s: the started job finished and the queued one waited for its enable\n",
                op == kCompress ? "compress" : "decompress");
  }
}

// ============================================================================
// Interrupt
// ============================================================================

TB_TEST(dfl_regs_irq) {
  auto check_irq = [&env](const char* when) {
    const uint32_t irq_status = env.reg_read(kRegIrqStatus);
    const uint32_t ctrl = env.reg_read(kRegCtrl);
    const bool expect = (irq_status & (ctrl >> 8) & 3) != 0;
    if (env.irq() != expect) {
      env.fail("%s: irq %d with IRQ_STATUS 0x%x and IRQ_EN 0x%x", when, env.irq() ? 1 : 0, irq_status,
               (ctrl >> 8) & 3);
    }
    return irq_status;
  };

  env.compress(text_bytes(1, 300));
  env.run_until_idle();
  if (check_irq("completion, interrupt disabled") != 0x1) env.fail("IRQ_STATUS.CPL not set by a completion");
  if (env.irq()) env.fail("irq high with IRQ_EN clear");
  env.reg_write(kRegCtrl, 0x103);
  check_irq("CPL enabled");
  if (!env.irq()) env.fail("irq low with CPL set and enabled");
  env.reg_write(kRegIrqStatus, 0x0);
  if (check_irq("write of zero") != 0x1) env.fail("a write of zero changed IRQ_STATUS");
  env.reg_write(kRegIrqStatus, 0x1);
  if (check_irq("CPL cleared") != 0x0) env.fail("IRQ_STATUS.CPL not cleared by a write of one");

  // An error sets both bits
  decompress_raw(env, {0x07}, 10);
  env.run_until_idle();
  if (check_irq("error completion") != 0x3) env.fail("IRQ_STATUS not 0x3 after an error completion");
  env.reg_write(kRegCtrl, 0x203);
  env.reg_write(kRegIrqStatus, 0x1);
  if (check_irq("ERR enabled, CPL cleared") != 0x2) env.fail("IRQ_STATUS.ERR not kept when CPL is cleared");
  if (!env.irq()) env.fail("irq low with ERR set and enabled");
  env.reg_write(kRegCtrl, 0x103);
  check_irq("ERR set, only CPL enabled");
  env.reg_write(kRegIrqStatus, 0x2);
  check_irq("all cleared");

  // Completions while the host keeps clearing, then one more that stays set
  env.reg_write(kRegCtrl, 0x303);
  for (int i = 0; i < 6; ++i) env.compress(text_bytes(10 + i, 2000));
  while (!env.idle() && env.errors() == 0) {
    env.reg_write(kRegIrqStatus, 0x3);
    env.run_cycles(env.random() % 50);
  }
  env.run_until_idle();
  env.reg_write(kRegIrqStatus, 0x3);
  env.compress(text_bytes(20, 100));
  env.run_until_idle();
  if (check_irq("after the last completion") != 0x1) env.fail("IRQ_STATUS not 0x1 after the last completion");
  if (!env.irq()) env.fail("irq low after the last completion");
}

// ============================================================================
// Error counters and job counters
// ============================================================================

TB_TEST(dfl_regs_counters) {
  env.job_free_order = true;
  const std::vector<ErrorCase> cases = error_cases();
  for (int round = 0; round < 3; ++round) {
    for (const ErrorCase& entry : cases) {
      const int id = decompress_raw(env, entry.stream, entry.out_max);
      if (env.job(id).expect.status != entry.status) {
        env.fail("test case for %s: the model gives %s", dfl::status_name(entry.status),
                 dfl::status_name(env.job(id).expect.status));
      }
    }
    // FRAMING from the compress side, and successes between
    Job job;
    job.op = kCompress;
    job.tag = static_cast<uint16_t>(0xc000 + round);
    job.in_len = 40;
    env.submit(job, dfl::make_packet(text_bytes(round, 24)));
    env.compress(text_bytes(round + 5, 100 * (round + 1)));
    env.decompress(zlib_deflate(text_bytes(round, 500), 9), 500);
  }
  env.run_until_idle();

  // The end-of-test check compares every counter with the completions
  for (int code = 1; code <= 10; ++code) {
    if (env.err_counts[code] != 3) {
      env.fail("%llu completions with %s, expected 3", static_cast<unsigned long long>(env.err_counts[code]),
               dfl::status_name(code));
    }
  }
}

// ============================================================================
// Completion queue
// ============================================================================

TB_TEST(dfl_regs_cpl_pop) {
  env.poll_completions = false;

  // Empty queue: every CPL word reads zero and a CPL3 read pops nothing
  for (uint32_t address = kRegCpl0; address <= kRegCpl3; address += 4) read_expect(env, address, 0, "empty CPL");
  read_expect(env, kRegCpl3, 0, "CPL3 read twice");

  env.compress(text_bytes(1, 1000));
  env.decompress(zlib_deflate(text_bytes(2, 3000), 6), 3000);
  env.compress({});
  if (!env.run_until([&env] { return status_field(env.reg_read(kRegStatus), 8, 5) == 3; }, 200000)) {
    env.fail("CPL_COUNT did not reach 3");
  }
  env.run_cycles(20);

  // Reads of CPL0 to CPL2 leave the head in place
  const uint32_t word0 = env.reg_read(kRegCpl0);
  const uint32_t word1 = env.reg_read(kRegCpl1);
  const uint32_t word2 = env.reg_read(kRegCpl2);
  if (env.reg_read(kRegCpl0) != word0 || env.reg_read(kRegCpl1) != word1 || env.reg_read(kRegCpl2) != word2) {
    env.fail("CPL0 to CPL2 changed without a CPL3 read");
  }
  if (status_field(env.reg_read(kRegStatus), 8, 5) != 3) env.fail("CPL_COUNT changed without a CPL3 read");

  for (int popped = 0; popped < 3; ++popped) {
    if (!env.pop_completion()) env.fail("completion %d missing", popped);
    const uint32_t count = status_field(env.reg_read(kRegStatus), 8, 5);
    if (count != static_cast<uint32_t>(2 - popped)) env.fail("CPL_COUNT %u after %d pops", count, popped + 1);
  }
  for (uint32_t address = kRegCpl0; address <= kRegCpl3; address += 4) read_expect(env, address, 0, "drained CPL");

  // A pop of the empty queue loses nothing that arrives later
  env.compress(text_bytes(3, 200));
  env.run_until([&env] { return status_field(env.reg_read(kRegStatus), 8, 5) == 1; }, 100000);
  if (!env.pop_completion()) env.fail("completion after an empty pop missing");
  env.poll_completions = true;
  env.run_until_idle();
}

// A host that pops nothing stalls the job port at CPL_DEPTH outstanding jobs,
// and every completion is still there when it drains the queue.
TB_TEST(dfl_regs_credit) {
  env.poll_completions = false;
  env.job_free_order = true;
  for (int i = 0; i < 24; ++i) {
    if (i % 3 == 2) {
      env.decompress(zlib_deflate(text_bytes(i, 400), 1), 400);
    } else {
      env.compress(text_bytes(i, 50 + 10 * i));
    }
  }
  env.run_until([&env] { return env.job_accepts[0] + env.job_accepts[1] >= 16; }, 400000);
  if (!env.run_until([&env] { return status_field(env.reg_read(kRegStatus), 8, 5) == 16; }, 400000)) {
    env.fail("CPL_COUNT did not reach 16");
  }
  const uint64_t accepted = env.job_accepts[0] + env.job_accepts[1];
  env.run_cycles(3000);
  const uint64_t later = env.job_accepts[0] + env.job_accepts[1];
  const uint32_t status = env.reg_read(kRegStatus);
  std::printf("credit: %llu jobs accepted, %llu after 3,000 more cycles, CPL_COUNT %u\n",
              static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(later),
              status_field(status, 8, 5));
  if (accepted != 16 || later != 16) env.fail("job port took %llu jobs against a completion queue of 16",
                                              static_cast<unsigned long long>(later));
  if (status_field(status, 8, 5) != 16) env.fail("CPL_COUNT %u with the queue full", status_field(status, 8, 5));
  if (env.dut()->job_ready) env.fail("job_ready high with 16 unread completions");

  env.poll_completions = true;
  env.run_until_idle();
  if (env.completions_checked != 24) env.fail("%d completions read, 24 jobs", env.completions_checked);
}

// ============================================================================
// Read and write of one register in one cycle
// ============================================================================

// Address, data and read address are offered together on CTRL, with the
// read offer delayed by up to three cycles. A write takes effect in the cycle
// after its last channel is taken, and a read taken in that cycle or earlier
// meets the write and returns the old value. A later read returns the new
// value.
TB_TEST(dfl_regs_same_cycle) {
  env.poll_completions = false;
  env.run_until([&env] { return env.axi_idle(); }, 1000);
  env.axi_external = true;
  Vade_dfl_top* top = env.dut();

  uint32_t value = 0x3;
  const uint32_t writes[] = {0x301, 0x102, 0x203, 0x000, 0x303, 0x003, 0x101, 0x003};
  for (int trial = 0; trial < 8; ++trial) {
    const uint32_t next = writes[trial];
    const int read_delay = trial % 4;  // cycles between the write offer and the read offer
    bool aw_done = false, w_done = false, ar_done = false, b_done = false, r_done = false;
    uint64_t write_cycle = 0, read_cycle = 0;
    uint32_t read_value = 0;
    uint64_t start = env.cycle();
    env.sample_hook = [&]() {
      const uint64_t now = env.cycle();
      if (top->s_axil_awvalid && top->s_axil_awready) aw_done = true;
      if (top->s_axil_wvalid && top->s_axil_wready) w_done = true;
      if ((top->s_axil_awvalid && top->s_axil_awready) || (top->s_axil_wvalid && top->s_axil_wready)) {
        if (aw_done && w_done) write_cycle = now;
      }
      if (top->s_axil_arvalid && top->s_axil_arready) {
        ar_done = true;
        read_cycle = now;
      }
      if (top->s_axil_bvalid && top->s_axil_bready) b_done = true;
      if (top->s_axil_rvalid && top->s_axil_rready) {
        r_done = true;
        read_value = top->s_axil_rdata;
      }
      if (std::getenv("ADE_TB_TRACE")) {
        std::printf("trace @%llu: aw %d%d w %d%d ar %d%d b %d%d r %d%d %03x\n", static_cast<unsigned long long>(now - start),
                    top->s_axil_awvalid, top->s_axil_awready, top->s_axil_wvalid, top->s_axil_wready,
                    top->s_axil_arvalid, top->s_axil_arready, top->s_axil_bvalid, top->s_axil_bready,
                    top->s_axil_rvalid, top->s_axil_rready, top->s_axil_rdata);
      }
    };
    env.drive_hook = [&]() {
      top->s_axil_awvalid = !aw_done;
      top->s_axil_awaddr = kRegCtrl;
      top->s_axil_wvalid = !w_done;
      top->s_axil_wdata = next;
      top->s_axil_wstrb = 0xf;
      top->s_axil_arvalid = !ar_done && env.cycle() >= start + read_delay;
      top->s_axil_araddr = kRegCtrl;
      top->s_axil_bready = 1;
      top->s_axil_rready = 1;
    };
    env.drive_hook();
    env.run_until([&] { return b_done && r_done; }, 200);
    env.sample_hook = nullptr;
    env.drive_hook = [top]() {
      top->s_axil_awvalid = 0;
      top->s_axil_wvalid = 0;
      top->s_axil_arvalid = 0;
    };
    env.drive_hook();
    env.run_cycles(3);
    if (!b_done || !r_done) {
      env.fail("trial %d: the write or the read was not served", trial);
      break;
    }
    const uint32_t expect = read_cycle <= write_cycle + 1 ? value : next;
    std::printf("trial %d: write taken in cycle %llu, read in cycle %llu, read 0x%03x\n", trial,
                static_cast<unsigned long long>(write_cycle - start), static_cast<unsigned long long>(read_cycle - start),
                read_value);
    if (read_value != expect) {
      env.fail("trial %d: CTRL read 0x%03x, expected 0x%03x (write taken in cycle %llu, read in cycle %llu)", trial,
               read_value, expect, static_cast<unsigned long long>(write_cycle),
               static_cast<unsigned long long>(read_cycle));
    }
    value = next;
  }
  env.drive_hook = nullptr;
  env.axi_external = false;
  env.reg_write(kRegCtrl, 0x3);
  env.poll_completions = true;
  env.compress(text_bytes(7, 500));
  env.run_until_idle();
}

// Enables toggled at random under traffic in both directions. Every job
// still ends as predicted once its enable is back.
static void toggle_enables(Env& env, uint32_t toggled) {
  env.job_free_order = true;
  for (int i = 0; i < 24; ++i) {
    const std::vector<uint8_t> plain = text_bytes(600 + i, 200 + env.random() % 6000);
    if (i % 2 == 0) {
      env.compress(plain);
    } else {
      env.decompress(zlib_deflate(plain, 1 + i % 9), static_cast<uint32_t>(plain.size()));
    }
  }
  while (!env.idle() && env.errors() == 0) {
    env.reg_write(kRegCtrl, 0x3 & ~(static_cast<uint32_t>(env.random()) & toggled));
    env.run_cycles(env.random() % 600);
    env.reg_write(kRegCtrl, 0x3);
    env.run_cycles(env.random() % 900);
  }
  env.run_until_idle();
}

TB_TEST(dfl_regs_enable_toggle) { toggle_enables(env, 0x3); }

TB_TEST(dfl_regs_dec_enable_toggle) { toggle_enables(env, 0x2); }

}  // namespace tb
