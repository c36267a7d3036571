// ============================================================================
// tb_env.h : DEFLATE engine drivers, monitors and scoreboard
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include <cstddef>

#include "ade_dfl_model.h"

class VerilatedContext;
class Vade_dfl_top;

namespace tb {

// ============================================================================
// Register map
// ============================================================================

enum Reg : uint32_t {
  kRegId = 0x000,
  kRegVersion = 0x004,
  kRegParam = 0x008,
  kRegCtrl = 0x010,
  kRegStatus = 0x014,
  kRegIrqStatus = 0x018,
  kRegCpl0 = 0x020,
  kRegCpl1 = 0x024,
  kRegCpl2 = 0x028,
  kRegCpl3 = 0x02C,
  kRegJobsCmp = 0x030,
  kRegJobsDec = 0x034,
  kRegErrCountBase = 0x040,  // code n at base + 4n, n from 1 to 10
};

constexpr uint32_t kDflId = 0x41444631;
constexpr uint32_t kDflVersion = 0x00010000;

// ============================================================================
// Transactions
// ============================================================================

enum Op { kCompress = 0, kDecompress = 1 };

struct Job {
  int op = kCompress;
  uint16_t tag = 0;
  uint32_t in_len = 0;
  uint32_t out_max = 0;  // decompress only
};

struct Completion {
  uint16_t tag = 0;
  int op = 0;
  int status = 0;
  uint32_t in_bytes = 0;
  uint32_t out_bytes = 0;
  uint32_t crc = 0;
  std::string str() const;
};

// Everything the harness knows of one submitted job. The cycles are those of
// the handshakes, zero until they happen.
struct JobRecord {
  int id = -1;
  Job job;
  std::vector<dfl::Beat> packet;
  dfl::Result expect;
  bool accepted = false;
  bool dropped = false;  // lost to a reset
  bool out_done = false;
  bool cpl_done = false;
  std::vector<uint8_t> out;
  bool out_error = false;
  Completion cpl;
  uint64_t accept_cycle = 0;
  uint64_t first_in_cycle = 0;
  uint64_t last_in_cycle = 0;
  uint64_t first_out_cycle = 0;
  uint64_t last_out_cycle = 0;
  uint64_t cpl_cycle = 0;  // cycle the completion was read, not pushed
};

struct AxiOp {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  bool poll = false;
  std::function<void(uint32_t)> done;
};

// ============================================================================
// Environment
// ============================================================================

class Env {
 public:
  Env(uint64_t seed, const dfl::Params& params, int argc, char** argv);
  ~Env();

  // Knobs, index kCompress for deflate_in/out and kDecompress for inflate_in/out
  double in_valid_probability[2] = {0.8, 0.8};
  double out_ready_probability[2] = {0.8, 0.8};
  double axi_ready_probability = 0.8;  // bready and rready
  int axi_delay_max = 2;               // cycles drawn before awvalid, wvalid and arvalid
  int job_gap_max = 2;                 // idle cycles drawn before each job offer
  int packet_gap_max = 0;              // idle cycles drawn before each input packet
  bool job_free_order = false;         // offer either direction's next job, not submission order
  int job_patience = 16;               // free order: cycles before an untaken offer is withdrawn
  bool hold_jobs = false;
  bool poll_completions = true;
  int poll_gap_max = 8;
  bool check_zlib = true;
  bool axi_external = false;  // the test drives AXI4-Lite through drive_hook
  uint64_t watchdog_cycles = 100000;
  std::function<bool()> out_ready_fn[2];  // replaces the random tready when set
  std::function<void()> sample_hook;      // this cycle's handshakes are visible on dut()
  std::function<void()> drive_hook;       // next cycle's inputs may be changed here

  // Reset, any time: drops every job, packet and completion in flight. Jobs
  // and register accesses queued by before_release are offered from the
  // cycle in which rst_n rises.
  void reset(int cycles = 8, bool wait = true, const std::function<void()>& before_release = nullptr);
  bool wait_ready(uint64_t max_cycles = 1000);

  // Registers, blocking while traffic runs
  uint32_t reg_read(uint32_t address);
  void reg_write(uint32_t address, uint32_t data);
  void axi_queue(const AxiOp& op) { axi_ops_.push_back(op); }
  // Reads CPL0 to CPL3 and checks the entry; false when CPL0 reads not valid
  bool pop_completion();
  // Checks a head entry that a test read and popped with its own accesses
  void take_completion(uint32_t word0, uint32_t word1, uint32_t word2, uint32_t word3) {
    check_completion(word0, word1, word2, word3);
  }
  bool axi_idle() const { return !axi_busy_ && axi_ops_.empty(); }

  // Traffic. A packet ends at its only tlast beat and may break the framing
  // rules. Jobs of a direction are offered, sent and checked in submit order.
  int submit(const Job& job, const std::vector<dfl::Beat>& packet);
  int compress(const std::vector<uint8_t>& input, int tag = -1);
  int decompress(const std::vector<uint8_t>& stream, uint32_t out_max, int tag = -1);
  bool run_until_idle(uint64_t max_cycles = 50000000);
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles);
  void run_cycles(uint64_t count);
  void step();
  bool idle() const;
  size_t outstanding(int op) const;  // accepted or waiting, not yet completed
  const JobRecord& job(int id) const { return jobs_.at(id); }
  size_t job_count() const { return jobs_.size(); }

  // End-of-test register check: STATUS, counters and IRQ_STATUS against the
  // completions seen since the last reset
  void check_final_registers();

  // Results
  void fail(const char* format, ...);
  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t random() { return rng_(); }
  const dfl::Params& params() const { return params_; }
  Vade_dfl_top* dut() { return top_; }
  bool irq() const;
  bool chance(double probability);
  uint64_t job_accepts[2] = {};
  uint64_t completions[2] = {};
  uint64_t err_counts[16] = {};
  uint64_t out_beats[2] = {};
  int packets_checked = 0;
  int completions_checked = 0;

 private:
  struct InStream {
    std::deque<int> ids;  // jobs whose packet is still to send
    size_t beat = 0;
    bool holding = false;
    int gap = -1;
  };

  struct OutStream {
    std::deque<int> ids;  // accepted jobs whose packet is not done
    bool in_packet = false;
    bool last_valid = false;
    bool last_ready = false;
    uint64_t last_data = 0;
    uint8_t last_keep = 0;
    bool last_last = false;
    bool last_user = false;
    bool prev_partial = false;
  };

  void drive_inputs();
  void drive_job_port();
  void drive_in_stream(int op);
  void drive_axi();
  void on_out_beat(int op, uint64_t data, uint8_t keep, bool last, bool user);
  void finish_packet(JobRecord& record);
  void check_independent(JobRecord& record);
  void check_completion(uint32_t word0, uint32_t word1, uint32_t word2, uint32_t word3);
  void check_pair(JobRecord& record);
  void axi_update(bool aw_fire, bool w_fire, bool b_fire, bool ar_fire, bool r_fire, uint32_t rdata);
  void check_quiet_ports(const char* when);
  void check_stable_outputs();

  std::unique_ptr<VerilatedContext> context_;
  Vade_dfl_top* top_ = nullptr;
  dfl::Params params_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool stopped_ = false;
  uint64_t last_progress_ = 0;
  bool in_reset_ = false;
  int reset_quiet_ = 0;
  bool trace_ = false;
  bool irq_written_ = false;
  bool power_up_ = true;

  std::map<int, JobRecord> jobs_;
  int next_id_ = 0;

  // Job port
  std::deque<int> pending_;  // submitted, not yet accepted
  bool job_offering_ = false;
  int job_offer_id_ = -1;
  int job_gap_ = 0;
  int job_wait_ = 0;

  // Streams and completions
  InStream in_[2];
  OutStream out_[2];
  std::deque<int> cpl_wait_[2];  // accepted jobs without a completion, in order

  // AXI4-Lite master
  std::deque<AxiOp> axi_ops_;
  bool axi_busy_ = false;
  bool aw_pending_ = false;
  bool w_pending_ = false;
  int aw_delay_ = 0;
  int w_delay_ = 0;
  bool b_pending_ = false;
  bool ar_pending_ = false;
  bool r_pending_ = false;
  uint32_t read_value_ = 0;
  AxiOp axi_current_;
  uint64_t poll_next_ = 0;
  uint32_t poll_words_[4] = {};
  bool last_rvalid_ = false;
  bool last_rready_ = false;
  uint32_t last_rdata_ = 0;
  bool last_bvalid_ = false;
  bool last_bready_ = false;
  bool last_aw_fire_ = false;
  bool last_w_fire_ = false;
  bool last_ar_fire_ = false;
  bool read_channel_up_ = false;
};

// ============================================================================
// Stimulus helpers
// ============================================================================

std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t length);
std::vector<uint8_t> text_bytes(uint64_t seed, size_t length);
// Random bytes with copies of earlier spans planted at random places
std::vector<uint8_t> planted_bytes(std::mt19937_64& rng, size_t length, int repeats);
// Raw deflate of zlib at a level and strategy
std::vector<uint8_t> zlib_deflate(const std::vector<uint8_t>& input, int level, int strategy = 0);
// Bytes of a packet: the tkeep bytes of every beat, in order
std::vector<uint8_t> packet_bytes(const std::vector<dfl::Beat>& packet);

}  // namespace tb
