// ============================================================================
// tb_env.h : drivers, monitors and scoreboard around the top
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

#include "ade_model.h"

class VerilatedContext;
class Vade_cte_top;

namespace tb {

// ============================================================================
// Register map
// ============================================================================

enum Reg : uint32_t {
  kRegId = 0x000,
  kRegVersion = 0x004,
  kRegParam0 = 0x008,
  kRegParam1 = 0x00C,
  kRegCtrl = 0x010,
  kRegStatus = 0x014,
  kRegIrqStatus = 0x018,
  kRegCpl0 = 0x020,
  kRegCpl1 = 0x024,
  kRegCtxSel = 0x030,
  kRegCtxGran = 0x034,
  kRegCtxState = 0x038,
  kRegCtxSeqLo = 0x03C,
  kRegCtxSeqHi = 0x040,
  kRegZeroize = 0x050,
  kRegErrCount0 = 0x060,
};

// ============================================================================
// Transactions
// ============================================================================

struct TbJob {
  ade::Job job;
  ade::Packet packet;
  int id = -1;
  uint64_t order = 0;
};

struct Expect {
  int id = -1;
  bool zeroize_race = false;  // a full result or a ZEROIZED prefix are both right
  bool must_cut = false;      // cut off by a zeroize in its output phase
  ade::Job job;
  ade::Outcome outcome;
  ade::KeyLoad key;
};

struct StreamPacket {
  std::vector<uint8_t> bytes;
  bool error = false;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

struct CplExpect {
  ade::Completion cpl;
  int id = -1;
  int alternative = -1;  // a second code that is also right, after a racing zeroize
};

struct AxiOp {
  bool write = false;
  bool read_too = false;  // a read of the same address issued in the same cycle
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
  Env(uint64_t seed, const ade::Params& params, int argc, char** argv);
  ~Env();

  // Knobs
  double in_valid_probability = 0.8;
  double out_ready_probability = 0.8;
  int job_gap_max = 2;
  uint64_t watchdog_cycles = 200000;
  bool check_independent = true;
  bool poll_completions = true;
  bool hold_seal_in = false;
  bool hold_open_in = false;
  int packet_gap_max = 0;  // idle cycles drawn before the first beat of each input packet
  bool hold_jobs = false;
  bool hold_keys = false;
  bool free_order = false;                   // offer keys and jobs at once, not in submission order
  bool axi_external = false;                 // the test drives AXI4-Lite through the hooks
  std::function<bool()> seal_out_ready_fn;  // replaces the random ready when set
  std::function<bool()> open_out_ready_fn;
  std::function<void()> sample_hook;  // this cycle's handshakes are visible on dut()
  std::function<void()> drive_hook;   // next cycle's inputs may be changed here

  // Reset and registers
  void reset(int cycles = 8, bool wait = true);
  void wait_ready();
  uint32_t reg_read(uint32_t address);
  void reg_write(uint32_t address, uint32_t data);
  uint32_t reg_write_read(uint32_t address, uint32_t data);
  // Checks a head entry that a test read and popped with its own accesses
  void take_completion(uint32_t word0, uint32_t word1) { check_completion(word0, word1); }

  // Traffic
  void load_key(const ade::KeyLoad& load);
  int submit(const ade::Job& job, const ade::Packet& packet);
  int seal(int ctx, const std::vector<uint8_t>& plaintext, int granule, int tag = -1);
  int open(int ctx, const std::vector<uint8_t>& record, int tag = -1);
  bool run_until_idle(uint64_t max_cycles = 5000000);
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles);
  void zeroize(int ctx, bool race, int cut_id = -1);
  void apply_zeroize(int ctx, bool race, int cut_id = -1);
  void schedule_zeroize(int ctx, uint64_t at_cycle);
  void offer_now();
  void redrive() { drive_inputs(); }
  void axi_queue(const AxiOp& op) { axi_ops_.push_back(op); }
  bool axi_idle() const { return !axi_busy_ && axi_ops_.empty(); }
  int in_packet_id(bool seal) const;
  size_t in_packet_beat(bool seal) const;
  int out_packet_id(bool seal) const;
  size_t outstanding(bool seal) const { return seal ? seal_expect_.size() : open_expect_.size(); }
  size_t completions_pending() const { return cpl_expect_[0].size() + cpl_expect_[1].size(); }
  // Change the prediction of outstanding jobs, and their completions with them
  void repredict(bool seal, const std::function<void(Expect&)>& change);
  void set_granule_floor(int ctx, int granule);
  void check_final_registers();
  int jobs_accepted = 0;
  int key_loads_accepted = 0;
  int err_counts[16] = {};
  void run_cycles(uint64_t count);
  void step();
  bool idle() const;

  // Results
  void fail(const char* format, ...);
  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }
  ade::Model& model() { return model_; }
  std::mt19937_64& rng() { return rng_; }
  const ade::KeyLoad& key_of(int ctx) const { return keys_.at(ctx); }
  std::map<int, std::vector<uint8_t>> sealed_records;  // by job id
  std::map<int, uint64_t> seal_latency;                 // by job id
  std::map<int, int> seal_bucket;                       // by job id
  std::map<int, uint64_t> first_in_cycle;               // by job id
  std::map<int, uint64_t> last_in_cycle;                // by job id
  std::map<int, uint64_t> first_out_cycle;              // by job id
  std::map<int, uint64_t> last_out_cycle;               // by job id
  std::map<int, uint64_t> accept_cycle;                 // by job id
  std::vector<uint64_t> key_accept_cycles;
  uint64_t out_beats[2] = {};                           // seal_out, open_out
  int completions_checked = 0;
  int packets_checked = 0;

  Vade_cte_top* dut() { return top_; }
  bool irq() const;

 private:
  struct InStream {
    std::deque<std::pair<ade::Packet, int>> packets;
    size_t beat = 0;
    bool holding = false;
    uint64_t first_cycle = 0;
    int gap = -1;
  };

  struct OutStream {
    StreamPacket current;
    bool in_packet = false;
  };

  void drive_inputs();
  void drive_key_port();
  void drive_job_port();
  void drive_in_stream(InStream& stream, bool is_seal);
  void beat_of(const ade::Packet& packet, size_t beat, uint64_t& data, uint8_t& keep, bool& last) const;
  static size_t beat_count(const ade::Packet& packet);
  void on_job_accept(const TbJob& job);
  void on_out_beat(bool is_seal, uint64_t data, uint8_t keep, bool last, bool user);
  void check_packet(bool is_seal, const StreamPacket& packet);
  void check_completion(uint32_t word0, uint32_t word1);
  void axi_update(bool aw_fire, bool w_fire, bool b_fire, bool ar_fire, bool r_fire, uint32_t rdata);
  bool chance(double probability);
  void check_quiet_ports(const char* when);

  std::unique_ptr<VerilatedContext> context_;
  Vade_cte_top* top_ = nullptr;
  ade::Model model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int next_id_ = 0;
  uint64_t last_progress_ = 0;
  bool in_reset_ = false;
  bool hold_ports_ = false;
  bool trace_ = false;

  // Job and key ports
  std::deque<TbJob> jobs_;
  bool job_offering_ = false;
  int job_gap_ = 0;
  std::deque<std::pair<ade::KeyLoad, uint64_t>> key_loads_;
  uint64_t next_order_ = 0;
  bool key_offering_ = false;
  std::map<int, ade::KeyLoad> keys_;

  // Streams
  InStream seal_in_;
  InStream open_in_;
  OutStream seal_out_;
  OutStream open_out_;
  std::deque<Expect> seal_expect_;
  std::deque<Expect> open_expect_;
  std::map<int, uint64_t> seal_first_beat_;

  // Completions
  std::deque<CplExpect> cpl_expect_[2];
  int scheduled_ctx_ = -1;
  uint64_t scheduled_cycle_ = 0;

  // AXI4-Lite master
  std::deque<AxiOp> axi_ops_;
  bool axi_busy_ = false;
  bool aw_pending_ = false;
  bool w_pending_ = false;
  bool b_pending_ = false;
  bool ar_pending_ = false;
  bool r_pending_ = false;
  bool write_done_ = false;
  bool read_done_ = false;
  uint32_t read_value_ = 0;
  AxiOp axi_current_;
  uint64_t poll_next_ = 0;
};

}  // namespace tb
