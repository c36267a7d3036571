// ============================================================================
// tb_env.h : memory-encryption controller drivers, monitors and scoreboard
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "ade_mec_model.h"
#include "tb_crypto.h"
#include "tb_memory.h"

class VerilatedContext;
class Vade_mec_top;

namespace tb {

// ============================================================================
// Register map
// ============================================================================

enum Reg : uint32_t {
  kRegId = 0x000,
  kRegBuild = 0x004,
  kRegZeroizeBound = 0x008,
  kRegDataBaseLo = 0x010,
  kRegDataBaseHi = 0x014,
  kRegMetaBaseLo = 0x018,
  kRegMetaBaseHi = 0x01C,
  kRegLinesLog = 0x020,
  kRegLockOnFail = 0x024,
  kRegCmd = 0x030,
  kRegState = 0x034,
  kRegErrCode = 0x040,
  kRegErrIndex = 0x044,
  kRegErrLevel = 0x048,
  kRegErrCountBase = 0x050,  // code c at base + 4 (c - 1), c from 1 to 9
  kRegDecerrCount = 0x074,
  kRegCntReads = 0x080,
  kRegCntWrites = 0x084,
  kRegCntWalks = 0x088,
  kRegCntWritebacks = 0x08C,
  kRegCntHits = 0x090,
  kRegIrqEnable = 0x0A0,
  kRegIrqStatus = 0x0A4,
};

constexpr uint32_t kMecId = 0x4D450100;

enum Cmd : uint32_t { kCmdInit = 1, kCmdFlush = 2, kCmdZeroize = 4, kCmdErrClear = 8 };
enum State : uint32_t { kStateOff = 0, kStateInit = 1, kStateReady = 2, kStateFlush = 3, kStateLocked = 4 };
enum Irq : uint32_t { kIrqError = 1, kIrqInitDone = 2, kIrqFlushDone = 4, kIrqZeroizeDone = 8, kIrqLocked = 16 };
enum ErrCode {
  kErrNone = 0,
  kErrDataMac = 1,
  kErrNodeMac = 2,
  kErrCounter = 3,
  kErrParent = 4,
  kErrMemRead = 5,
  kErrMemWrite = 6,
  kErrBurst = 7,
  kErrState = 8,
  kErrKey = 9,
};
const char* err_name(int code);

enum KeySel { kKeyK1 = 0, kKeyK2 = 1, kKeyK3 = 2, kKeyNonce = 3 };
enum Burst { kBurstFixed = 0, kBurstIncr = 1, kBurstWrap = 2 };

// Build parameters, from the file list defines
struct Build {
  int max_lines_log = 27;
  int req_depth = 32;
  int meta_entries = 64;
  int walks = 4;
  int zeroize_cycles() const { return 4 * req_depth + 64; }
  uint32_t build_word() const {
    return static_cast<uint32_t>(max_lines_log) | static_cast<uint32_t>(req_depth) << 8 |
           static_cast<uint32_t>(meta_entries) << 16 | static_cast<uint32_t>(walks) << 24;
  }
  int haddr_bits() const { return max_lines_log + 6; }
};

// ============================================================================
// Host transactions
// ============================================================================

struct HostBeat {
  Beat data{};
  uint16_t strobe = 0;
};

struct ReadBeat {
  Beat data{};
  uint8_t resp = 0;
};

struct HostRequest {
  int serial = -1;
  bool write = false;
  uint8_t id = 0;
  uint64_t address = 0;
  uint8_t len = 0;
  uint8_t size = 4;
  uint8_t burst = kBurstIncr;
  bool lock = false;
  std::vector<HostBeat> beats;  // write data, len + 1 beats
  bool wlast_wrong = false;     // wlast on the wrong beat, which the block ignores

  // Observed
  std::vector<ReadBeat> got_beats;
  std::vector<uint64_t> beat_cycles;
  uint8_t got_resp = 0;
  bool done = false;
  bool dropped = false;  // lost to a reset
  bool modelled = false; // passed through the model
  bool outside_model = false;  // joined while INIT ran, judged by the harness
  // Set by a test where the model cannot know the outcome (an attack on an
  // evicted node): SLVERR with zeros, the error code raised and IRQ_STATUS
  // bits set by it
  bool judged = false;
  int judged_error = 0;
  uint32_t judged_irq = 0;
  bool judged_maybe_state = false;  // taken in the cycle a zeroize may have ended

  // Prediction
  std::vector<ReadBeat> expect_beats;
  uint8_t expect_resp = 0;
  int expect_error = 0;

  uint64_t submit_cycle = 0;
  uint64_t accept_cycle = 0;  // AR or AW
  uint64_t first_w_cycle = 0;
  uint64_t last_w_cycle = 0;
  uint64_t join_cycle = 0;
  uint64_t first_r_cycle = 0;
  uint64_t done_cycle = 0;  // last R beat or B

  uint64_t line() const { return address / 64; }
  mec::Request model_request() const;
  std::string str() const;
};

struct AxiOp {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  std::function<void(uint32_t)> done;
  bool poll = false;  // STATE read of the harness while a zeroize runs
};

struct KeyLoad {
  int sel = kKeyK1;
  bool k256 = false;
  Bytes data;  // 16 or 32 bytes
  bool accepted = false;
  uint64_t accept_cycle = 0;
};

// Host master knobs
struct HostKnobs {
  double ar_valid = 1.0;   // chance to offer a waiting AR in a cycle
  double aw_valid = 1.0;
  double w_valid = 1.0;
  double r_ready = 1.0;
  double b_ready = 1.0;
  bool w_early = false;    // offer W beats before their AW has been taken
  int max_reads = 64;      // outstanding bursts of the master
  int max_writes = 64;
};

// ============================================================================
// Environment
// ============================================================================

class Env {
 public:
  Env(uint64_t seed, const Build& build, int argc, char** argv);
  ~Env();

  HostKnobs host;
  int axi_delay_max = 2;      // AXI4-Lite cycles drawn before each valid
  double axi_ready = 1.0;     // AXI4-Lite bready and rready
  double key_valid = 1.0;     // chance to offer a waiting key write in a cycle
  uint64_t watchdog_cycles = 30000;
  bool trace = false;
  std::function<void()> sample_hook;  // this cycle's handshakes are visible on dut()
  std::function<void()> drive_hook;   // next cycle's inputs may be changed here
  bool axi_external = false;          // the test drives AXI4-Lite through drive_hook

  // ---------------------------------------------------------------------------
  // Reset and clock
  // ---------------------------------------------------------------------------

  // Drops every request in flight. Accesses queued by before_release are
  // offered from the cycle in which rst_n rises.
  void reset(int cycles = 4, const std::function<void()>& before_release = nullptr);
  void step();
  void run_cycles(uint64_t count);
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles);
  bool run_until_idle(uint64_t max_cycles = 4000000);
  bool idle() const;
  uint64_t cycle() const { return cycle_; }
  uint64_t release_cycle() const { return release_cycle_; }
  bool stopped() const { return stopped_; }

  // ---------------------------------------------------------------------------
  // Registers, keys and commands
  // ---------------------------------------------------------------------------

  uint32_t reg_read(uint32_t address);
  void reg_write(uint32_t address, uint32_t data);
  void axi_queue(const AxiOp& op) { axi_ops_.push_back(op); }
  bool axi_idle() const { return !axi_busy_ && axi_ops_.empty(); }
  // Register write placed by the test's own AXI4-Lite driving
  void note_reg_write(uint32_t address, uint32_t data, uint64_t effect_cycle);
  // ar_cycle is the cycle of the read's address handshake
  void note_reg_read(uint32_t address, uint32_t value, uint64_t ar_cycle);
  // First cycle in which STATE reads OFF after the running zeroize, where a
  // test has measured it; used when the STATE reads leave the end open
  void expect_zeroize_end(uint64_t first_off_cycle) { zeroize_end_hint_ = first_off_cycle; }

  void key_queue(int sel, bool k256, const Bytes& data);
  bool key_idle() const { return key_loads_.empty(); }
  void load_key(int sel, bool k256, const Bytes& data);
  void load_keys(const KeySet& keys);
  KeySet random_keys(bool k256);
  Bytes random_nonce();

  void configure(const Layout& layout, bool lock_on_fail);
  // CMD INIT. Returns true when the block reaches READY, false when it stays OFF.
  bool init(uint64_t max_cycles = 2000000);
  // Keys, configuration and INIT in one call
  bool start(const Layout& layout, bool k256, bool lock_on_fail = false);
  // CMD FLUSH, then waits for FLUSH_DONE
  bool flush(uint64_t max_cycles = 1000000);
  // CMD FLUSH that may end in LOCKED; returns the state it ends in
  uint32_t flush_to_end(uint64_t max_cycles = 1000000);
  // CMD ZEROIZE, then waits for STATE OFF
  void zeroize(bool wait = true);
  uint32_t state() { return reg_read(kRegState) & 7; }
  bool wait_state(uint32_t state, uint64_t max_cycles);
  uint64_t init_cycles() const { return init_cycles_; }

  // ---------------------------------------------------------------------------
  // Host traffic
  // ---------------------------------------------------------------------------

  int submit(const HostRequest& request);
  int read(uint8_t id, uint64_t address, int len = 3, int size = 4, int burst = kBurstIncr);
  int write(uint8_t id, uint64_t address, const std::vector<HostBeat>& beats, int size = 4, int burst = kBurstIncr);
  int read_line(uint8_t id, uint64_t line) { return read(id, 64 * line); }
  int write_line(uint8_t id, uint64_t line, const uint8_t* bytes);
  int write_random_line(uint8_t id, uint64_t line);
  const HostRequest& request(int serial) const { return requests_.at(serial); }
  HostRequest& request(int serial) { return requests_.at(serial); }
  size_t request_count() const { return requests_.size(); }
  size_t outstanding() const;
  // Requests whose responses have not all been seen, or not yet modelled
  bool host_quiet() const;

  // ---------------------------------------------------------------------------
  // Attacker and memory errors, kept in step with the model
  // ---------------------------------------------------------------------------

  void poke(uint64_t address, const uint8_t* bytes, size_t length);
  void flip_bit(uint64_t address, int bit);
  void swap(uint64_t first, uint64_t second, size_t length);
  void apply_patch(const mec::Patch& patch);
  // Images built by the model: a line at a counter with its plaintext, and a
  // node's parent counter. Both need the nodes involved uncached.
  bool plant_line_counter(uint64_t line, uint64_t counter, const LineBytes& plaintext);
  bool plant_parent_counter(int level, uint64_t node, uint64_t counter);
  void arm_fault(int kind, bool write, uint64_t address, bool persistent = false,
                 uint8_t resp = kRespSlverr);
  void clear_faults();

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // Flushed image against OpenSSL and the model
  bool check_image();
  // Registers against the model at a quiet point
  void check_registers();
  void read_state_for_lock();

  void fail(const char* format, ...);
  void note(const char* format, ...);
  int errors() const { return errors_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t random() { return rng_(); }
  bool chance(double probability);
  const Build& build() const { return build_; }
  const Layout& layout() const { return layout_; }
  const KeySet& keys() const { return keys_; }
  Vade_mec_top* dut() { return top_; }
  MemorySlave& memory() { return memory_; }
  ImageCheck& image() { return image_; }
  mec::Model& model() { return model_; }
  bool irq() const;

  // Counts since the last reset
  uint64_t reads_answered = 0;
  uint64_t writes_answered = 0;
  uint64_t bytes_read = 0;
  uint64_t bytes_written = 0;
  uint64_t responses_checked = 0;
  uint64_t beats_checked = 0;
  uint64_t zeroize_effect_cycle = 0;  // 0 when none since reset or INIT

 private:
  // One entry of the model's order: a host burst at its join, a key write at
  // its handshake, a register write where it takes effect
  struct Event {
    enum Type { kRequest, kKey, kRegWrite, kSettled } type = kRequest;
    // Key and register writes that arrive while a zeroize runs wait until its
    // end is known, which places them before or after it
    enum Side { kUnknown, kDuring, kUnsure, kAfter };
    bool deferred = false;
    Side side = kUnknown;
    int serial = -1;
    KeyLoad key;
    uint32_t address = 0;
    uint32_t data = 0;
    uint64_t cycle = 0;
    std::vector<int> flush_waits;  // writes with their AW before this FLUSH
  };

  void drive_inputs();
  void drive_reset_inputs();
  void drive_axi();
  void drive_keys();
  void drive_host();
  void axi_update(bool aw_fire, bool w_fire, bool b_fire, bool ar_fire, bool r_fire, uint32_t rdata);
  void on_key(const KeyLoad& load);
  void join(HostRequest& request);
  void on_r_beat(uint8_t id, const Beat& data, uint8_t resp, bool last);
  void on_b(uint8_t id, uint8_t resp);
  void process_order();
  void model_request(HostRequest& request);
  void judge_outside(HostRequest& request);
  void judge_override(HostRequest& request);
  void model_event(const Event& event);
  void apply_reg_write(uint32_t address, uint32_t data, uint64_t effect);
  void decide_reg_write(uint32_t offset, uint32_t data, uint64_t effect);
  void store_key(const KeyLoad& load);
  void model_deferred(const Event& event);
  void start_zeroize(uint32_t data, uint64_t effect);
  void end_zeroize(uint64_t ar_cycle);
  void judge_zeroize_side(HostRequest& request, bool after_end_event);
  bool waits_for_zeroize_end(const Event& event) const;
  bool init_acceptable() const;
  void push_event(const Event& event);
  void check_quiet_outputs(const char* when);
  void check_host_outputs(uint64_t cycle);

  std::unique_ptr<VerilatedContext> context_;
  Vade_mec_top* top_ = nullptr;
  Build build_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool stopped_ = false;
  uint64_t last_progress_ = 0;
  bool in_reset_ = false;
  bool power_up_ = true;
  uint64_t release_cycle_ = 0;
  bool key_ready_seen_ = false;

  MemorySlave memory_;
  ImageCheck image_;
  mec::Model model_;
  Layout layout_;
  KeySet keys_;
  bool lock_on_fail_ = false;

  // Windows in which the model is not asked about host bursts
  bool init_window_ = false;      // INIT accepted, READY not yet seen
  bool zeroize_window_ = false;   // ZEROIZE took effect, its end not yet placed
  uint64_t zeroize_last_busy_ = 0;  // last STATE read with STATE[3] set
  uint64_t zeroize_end_hint_ = 0;
  // The end of the last zeroize lies in [end_first, end_last]: a STATE read in
  // end_last reads OFF, one before end_first reads the zeroize
  uint64_t zeroize_end_first_ = 0;
  uint64_t zeroize_end_last_ = 0;
  uint32_t extra_state_maybe_ = 0;  // bursts that may have logged STATE
  uint64_t init_start_cycle_ = 0;
  uint64_t init_cycles_ = 0;
  uint32_t extra_errors_[10] = {};  // errors of bursts judged outside the model
  uint32_t extra_reads_ = 0;
  uint32_t extra_writes_ = 0;
  uint32_t extra_irq_ = 0;
  uint64_t memory_quiet_from_ = 0;  // first cycle in which no memory transaction may start
  bool state_off_ = true;     // the block is OFF as far as the harness knows
  bool key_loaded_[4] = {};   // loaded since reset, zeroize or accepted INIT
  bool key_size_[3] = {};
  Layout config_;             // configuration registers as written
  bool init_expected_ = false;
  std::map<uint64_t, LineBytes> shadow_;  // plaintext of every line written OKAY

  // Model order
  std::deque<Event> order_;

  // Host master
  std::map<int, HostRequest> requests_;
  int next_serial_ = 0;
  std::deque<int> ar_wait_;   // submitted reads, AR not taken
  std::deque<int> aw_wait_;   // submitted writes, AW not taken
  std::deque<int> w_wait_;    // writes with W beats still to send, in AW order
  std::deque<int> r_order_;   // reads accepted, answered in this order
  std::deque<int> b_order_;   // writes accepted, answered in this order
  size_t w_beat_ = 0;         // next beat of w_wait_.front()
  bool ar_offer_ = false;
  bool aw_offer_ = false;
  bool w_offer_ = false;
  size_t reads_out_ = 0;
  size_t writes_out_ = 0;
  struct HostOutputs {
    bool rvalid = false;
    bool rready = false;
    uint8_t rid = 0;
    Beat rdata{};
    uint8_t rresp = 0;
    bool rlast = false;
    bool bvalid = false;
    bool bready = false;
    uint8_t bid = 0;
    uint8_t bresp = 0;
  } host_last_;
  uint64_t r_offered_ = 0;  // first cycle of the R beat or B on offer
  uint64_t b_offered_ = 0;

  // Keys
  std::deque<KeyLoad> key_loads_;
  bool key_offer_ = false;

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
  struct PendingWrite {
    bool valid = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint64_t effect = 0;
  } pending_write_;
  AxiOp axi_current_;
  uint64_t aw_cycle_ = 0;
  uint64_t w_cycle_ = 0;
  uint64_t ar_cycle_ = 0;
};

// ============================================================================
// Stimulus helpers
// ============================================================================

Bytes random_bytes(std::mt19937_64& rng, size_t length);
// Beats of a burst with their addresses and active lanes, by the datasheet
struct BeatPlace {
  uint64_t address = 0;  // A(n)
  uint16_t lanes = 0;    // active byte lanes
};
std::vector<BeatPlace> burst_places(uint64_t address, int len, int size, int burst);
bool burst_valid(uint64_t address, int len, int size, int burst);
// Write beats that put bytes (64, the whole line image) through a burst,
// with strobes set on the active lanes where mask has a bit
std::vector<HostBeat> beats_for(uint64_t address, int len, int size, int burst, const uint8_t* line_bytes,
                                uint64_t byte_mask);

}  // namespace tb
