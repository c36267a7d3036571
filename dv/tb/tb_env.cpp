// ============================================================================
// tb_env.cpp : drivers, monitors and scoreboard around the top
// ============================================================================

#include "tb_env.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vade_cte_top.h"
#include "tb_check.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kMaxReported = 30;
constexpr int kMaxErrors = 2000;

std::string hex_prefix(const std::vector<uint8_t>& bytes, size_t from, size_t count) {
  std::string text;
  char byte_text[4];
  for (size_t i = from; i < bytes.size() && i < from + count; ++i) {
    std::snprintf(byte_text, sizeof(byte_text), "%02x", bytes[i]);
    text += byte_text;
  }
  return text;
}

size_t first_difference(const std::vector<uint8_t>& a, const std::vector<uint8_t>& b) {
  size_t i = 0;
  while (i < a.size() && i < b.size() && a[i] == b[i]) ++i;
  return i;
}

}  // namespace

// ============================================================================
// Construction and reset
// ============================================================================

Env::Env(uint64_t seed, const ade::Params& params, int argc, char** argv)
    : context_(new VerilatedContext), model_(params), rng_(seed) {
  context_->commandArgs(argc, argv);
  trace_ = std::getenv("ADE_TB_TRACE") != nullptr;
  // A reset seed of its own gives another random initial state for the same traffic
  uint64_t reset_seed = seed;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+reset_seed=", 12) == 0) reset_seed = std::strtoull(argv[i] + 12, nullptr, 0);
  }
  context_->randReset(2);
  context_->randSeed(static_cast<int>(reset_seed & 0x7fffffff));
  top_ = new Vade_cte_top{context_.get(), "TOP"};

  top_->clk = 0;
  top_->rst_n = 1;
  top_->s_axil_awvalid = 0;
  top_->s_axil_wvalid = 0;
  top_->s_axil_wstrb = 0xf;
  top_->s_axil_bready = 0;
  top_->s_axil_arvalid = 0;
  top_->s_axil_rready = 0;
  top_->job_valid = 0;
  top_->key_valid = 0;
  top_->seal_in_tvalid = 0;
  top_->open_in_tvalid = 0;
  top_->seal_out_tready = 0;
  top_->open_out_tready = 0;
  top_->eval();
}

Env::~Env() {
  top_->final();
  delete top_;
}

void Env::fail(const char* format, ...) {
  ++errors_;
  if (errors_ > kMaxReported) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  std::printf("ERROR @%llu: %s\n", static_cast<unsigned long long>(cycle_), text);
  std::fflush(stdout);
}

bool Env::irq() const { return top_->irq != 0; }

bool Env::chance(double probability) {
  if (probability >= 1.0) return true;
  return static_cast<double>(rng_() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

void Env::check_quiet_ports(const char* when) {
  if (top_->job_ready || top_->key_ready || top_->seal_in_tready || top_->open_in_tready ||
      top_->seal_out_tvalid || top_->open_out_tvalid || top_->s_axil_awready || top_->s_axil_wready ||
      top_->s_axil_arready || top_->s_axil_bvalid || top_->s_axil_rvalid) {
    fail("a ready or valid output is high %s", when);
  }
}

void Env::reset(int cycles, bool wait) {
  in_reset_ = true;
  top_->rst_n = 0;
  jobs_.clear();
  key_loads_.clear();
  job_offering_ = false;
  key_offering_ = false;
  seal_in_ = InStream{};
  open_in_ = InStream{};
  seal_out_ = OutStream{};
  open_out_ = OutStream{};
  seal_expect_.clear();
  open_expect_.clear();
  seal_first_beat_.clear();
  cpl_expect_[0].clear();
  cpl_expect_[1].clear();
  scheduled_ctx_ = -1;
  std::fill(std::begin(err_counts), std::end(err_counts), 0);
  jobs_accepted = 0;
  key_loads_accepted = 0;
  axi_ops_.clear();
  axi_busy_ = aw_pending_ = w_pending_ = b_pending_ = ar_pending_ = r_pending_ = false;
  keys_.clear();
  model_.reset();
  for (int i = 0; i < cycles; ++i) {
    step();
    check_quiet_ports("in reset");
  }
  top_->rst_n = 1;
  in_reset_ = false;
  if (wait) wait_ready();
}

void Env::wait_ready() {
  const uint64_t start = cycle_;
  for (;;) {
    const uint32_t status = reg_read(kRegStatus);
    if (status & 1) break;
    check_quiet_ports("before STATUS.READY");
    if (cycle_ - start > 20000) {
      fail("STATUS.READY did not rise within 20000 cycles");
      return;
    }
  }
  last_progress_ = cycle_;
}

// ============================================================================
// Register access
// ============================================================================

uint32_t Env::reg_read(uint32_t address) {
  uint32_t value = 0;
  bool done = false;
  AxiOp op;
  op.address = address;
  op.done = [&](uint32_t data) {
    value = data;
    done = true;
  };
  axi_ops_.push_back(op);
  const uint64_t start = cycle_;
  while (!done) {
    step();
    if (cycle_ - start > 10000) {
      fail("register read of 0x%03x got no response", address);
      axi_ops_.clear();
      axi_busy_ = false;
      return 0;
    }
  }
  return value;
}

void Env::reg_write(uint32_t address, uint32_t data) {
  bool done = false;
  AxiOp op;
  op.write = true;
  op.address = address;
  op.data = data;
  op.done = [&](uint32_t) { done = true; };
  axi_ops_.push_back(op);
  const uint64_t start = cycle_;
  while (!done) {
    step();
    if (cycle_ - start > 10000) {
      fail("register write of 0x%03x got no response", address);
      axi_ops_.clear();
      axi_busy_ = false;
      return;
    }
  }
}

uint32_t Env::reg_write_read(uint32_t address, uint32_t data) {
  uint32_t value = 0;
  bool done = false;
  AxiOp op;
  op.write = true;
  op.read_too = true;
  op.address = address;
  op.data = data;
  op.done = [&](uint32_t read) {
    value = read;
    done = true;
  };
  axi_ops_.push_back(op);
  const uint64_t start = cycle_;
  while (!done) {
    step();
    if (cycle_ - start > 10000) {
      fail("register write and read of 0x%03x got no response", address);
      axi_ops_.clear();
      axi_busy_ = false;
      return 0;
    }
  }
  return value;
}

// ============================================================================
// Traffic
// ============================================================================

void Env::load_key(const ade::KeyLoad& load) { key_loads_.emplace_back(load, next_order_++); }

int Env::submit(const ade::Job& job, const ade::Packet& packet) {
  TbJob entry;
  entry.job = job;
  entry.packet = packet;
  entry.id = next_id_++;
  entry.order = next_order_++;
  if (entry.job.tag < 0) entry.job.tag = entry.id & 0xff;
  jobs_.push_back(entry);
  return entry.id;
}

int Env::seal(int ctx, const std::vector<uint8_t>& plaintext, int granule, int tag) {
  ade::Job job;
  job.op = ade::kSeal;
  job.ctx = ctx;
  job.tag = tag;
  job.length = static_cast<int>(plaintext.size());
  job.granule = granule;
  ade::Packet packet;
  packet.bytes = plaintext;
  return submit(job, packet);
}

int Env::open(int ctx, const std::vector<uint8_t>& record, int tag) {
  ade::Job job;
  job.op = ade::kOpen;
  job.ctx = ctx;
  job.tag = tag;
  job.length = static_cast<int>(record.size());
  ade::Packet packet;
  packet.bytes = record;
  return submit(job, packet);
}

bool Env::idle() const {
  return jobs_.empty() && !job_offering_ && key_loads_.empty() && !key_offering_ &&
         seal_in_.packets.empty() && open_in_.packets.empty() && seal_expect_.empty() &&
         open_expect_.empty() && cpl_expect_[0].empty() && cpl_expect_[1].empty() &&
         axi_ops_.empty() && !axi_busy_;
}

bool Env::run_until_idle(uint64_t max_cycles) {
  const uint64_t start = cycle_;
  last_progress_ = cycle_;
  while (!idle()) {
    step();
    if (errors_ > kMaxErrors) return false;
    if (cycle_ - last_progress_ > watchdog_cycles) {
      fail("watchdog: no progress for %llu cycles (jobs %zu, seal in %zu, open in %zu, seal out %zu, "
           "open out %zu, completions %zu/%zu, key loads %zu)",
           static_cast<unsigned long long>(watchdog_cycles), jobs_.size(), seal_in_.packets.size(),
           open_in_.packets.size(), seal_expect_.size(), open_expect_.size(), cpl_expect_[0].size(),
           cpl_expect_[1].size(), key_loads_.size());
      return false;
    }
    if (cycle_ - start > max_cycles) {
      fail("run did not finish within %llu cycles", static_cast<unsigned long long>(max_cycles));
      return false;
    }
  }
  return true;
}

bool Env::run_until(const std::function<bool()>& done, uint64_t max_cycles) {
  const uint64_t start = cycle_;
  while (!done()) {
    step();
    if (errors_ > kMaxErrors) return false;
    if (cycle_ - start > max_cycles) return false;
  }
  return true;
}

// Zeroize through the register. Jobs of the context still outstanding end
// ZEROIZED. With race set, a job may also finish normally first.
void Env::zeroize(int ctx, bool race, int cut_id) {
  // Hold the job and key ports until the model has seen the zeroize
  hold_ports_ = true;
  run_until([this] { return !job_offering_ && !key_offering_; }, 100000);
  reg_write(kRegZeroize, 0x80000000u | static_cast<uint32_t>(ctx & 0xff));
  hold_ports_ = false;
  if (trace_) std::printf("trace @%llu: zeroize ctx=%d written\n", static_cast<unsigned long long>(cycle_), ctx);
  apply_zeroize(ctx, race, cut_id);
}

namespace {

// A killed job skips the NO_KEY and LOCKED checks but not LENGTH
int killed_code(const ade::Job& job, const ade::Params& params) {
  if (job.op == ade::kSeal) return job.length > params.max_record ? ade::kErrLength : ade::kErrZeroized;
  const int sealed = job.length;
  const bool bad = sealed < 96 || (sealed - 32) % 64 != 0 || (sealed - 32) / 64 > params.bucket_code_max();
  return bad ? ade::kErrLength : ade::kErrZeroized;
}

}  // namespace

// Model side of a zeroize: the context empties and its outstanding jobs end
void Env::apply_zeroize(int ctx, bool race, int cut_id) {
  if (ctx < 0 || ctx >= model_.params().num_ctx) return;
  model_.zeroize(ctx);
  keys_.erase(ctx);
  for (int direction = 0; direction < 2; ++direction) {
    std::deque<Expect>& queue = direction == 0 ? seal_expect_ : open_expect_;
    std::map<int, int> killed;
    for (Expect& expect : queue) {
      if (expect.job.ctx != ctx) continue;
      const int code = killed_code(expect.job, model_.params());
      killed[expect.id] = code;
      if (expect.id == cut_id) {
        expect.must_cut = true;
        expect.outcome.error = true;
        expect.outcome.prefix_min = 0;
        expect.outcome.prefix_max = expect.outcome.bytes.size();
        continue;
      }
      if (race) {
        expect.zeroize_race = true;
        continue;
      }
      expect.outcome.error = true;
      expect.outcome.prefix_min = 0;
      expect.outcome.prefix_max = 0;
      expect.outcome.bytes.clear();
    }

    // Completions of jobs whose packet has already ended are left as they are
    for (CplExpect& entry : cpl_expect_[direction]) {
      auto code = killed.find(entry.id);
      if (code == killed.end()) continue;
      if (race && entry.id != cut_id) {
        if (entry.cpl.err != code->second) entry.alternative = code->second;
      } else {
        entry.cpl.err = code->second;
        entry.cpl.length = 0;
      }
    }
  }
}

// The model takes the zeroize before any job or key accepted from that cycle on
void Env::schedule_zeroize(int ctx, uint64_t at_cycle) {
  scheduled_ctx_ = ctx;
  scheduled_cycle_ = at_cycle;
}

void Env::repredict(bool seal, const std::function<void(Expect&)>& change) {
  std::deque<Expect>& queue = seal ? seal_expect_ : open_expect_;
  for (Expect& expect : queue) {
    change(expect);
    for (CplExpect& entry : cpl_expect_[seal ? 0 : 1]) {
      if (entry.id == expect.id) entry.cpl = expect.outcome.cpl;
    }
  }
}

void Env::offer_now() {
  drive_key_port();
  drive_job_port();
}

int Env::in_packet_id(bool seal) const {
  const InStream& stream = seal ? seal_in_ : open_in_;
  return stream.packets.empty() ? -1 : stream.packets.front().second;
}

size_t Env::in_packet_beat(bool seal) const { return (seal ? seal_in_ : open_in_).beat; }

int Env::out_packet_id(bool seal) const {
  const OutStream& stream = seal ? seal_out_ : open_out_;
  const std::deque<Expect>& queue = seal ? seal_expect_ : open_expect_;
  return stream.in_packet && !queue.empty() ? queue.front().id : -1;
}

void Env::set_granule_floor(int ctx, int granule) {
  reg_write(kRegCtxSel, static_cast<uint32_t>(ctx));
  reg_write(kRegCtxGran, static_cast<uint32_t>(granule));
  model_.set_granule_floor(ctx, granule);
}

void Env::check_final_registers() {
  poll_completions = false;
  run_until([this] { return !axi_busy_ && axi_ops_.empty(); }, 1000);
  for (int code = 1; code <= 9; ++code) {
    const uint32_t value = reg_read(kRegErrCount0 + 4 * code);
    if (value != static_cast<uint32_t>(err_counts[code])) {
      fail("ERR_COUNT%d reads %u, %d completions had that code", code, value, err_counts[code]);
    }
  }
  const uint32_t status = reg_read(kRegStatus);
  if ((status & 1) == 0 || ((status >> 8) & 0x1f) != 0 || ((status >> 16) & 0xf) != 0 ||
      ((status >> 24) & 0xf) != 0) {
    fail("STATUS 0x%08x at the end: expected READY with empty queues", status);
  }
  const uint32_t irq_status = reg_read(kRegIrqStatus);
  int completions = 0;
  int failures = 0;
  for (int code = 0; code < 16; ++code) {
    completions += err_counts[code];
    if (code != 0) failures += err_counts[code];
  }
  if (((irq_status & 1) != 0) != (completions > 0)) fail("IRQ_STATUS.CPL %u after %d completions", irq_status & 1, completions);
  if (((irq_status & 2) != 0) != (failures > 0)) fail("IRQ_STATUS.ERR %u after %d failed jobs", (irq_status >> 1) & 1, failures);
  if (key_loads_accepted > 0 && (irq_status & 8) == 0) fail("IRQ_STATUS.SETUP_DONE clear after %d key loads", key_loads_accepted);
  poll_completions = true;
}

void Env::run_cycles(uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) step();
}

// ============================================================================
// Cycle
// ============================================================================

void Env::step() {
  // Settle with this cycle's inputs and sample the handshakes
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);

  const bool job_fire = top_->job_valid && top_->job_ready;
  const bool key_fire = top_->key_valid && top_->key_ready;
  const bool seal_in_fire = top_->seal_in_tvalid && top_->seal_in_tready;
  const bool open_in_fire = top_->open_in_tvalid && top_->open_in_tready;
  const bool seal_out_fire = top_->seal_out_tvalid && top_->seal_out_tready;
  const bool open_out_fire = top_->open_out_tvalid && top_->open_out_tready;
  const bool aw_fire = top_->s_axil_awvalid && top_->s_axil_awready;
  const bool w_fire = top_->s_axil_wvalid && top_->s_axil_wready;
  const bool b_fire = top_->s_axil_bvalid && top_->s_axil_bready;
  const bool ar_fire = top_->s_axil_arvalid && top_->s_axil_arready;
  const bool r_fire = top_->s_axil_rvalid && top_->s_axil_rready;
  const uint32_t rdata = top_->s_axil_rdata;
  const uint64_t seal_out_data = top_->seal_out_tdata;
  const uint8_t seal_out_keep = top_->seal_out_tkeep;
  const bool seal_out_last = top_->seal_out_tlast;
  const bool seal_out_user = top_->seal_out_tuser;
  const uint64_t open_out_data = top_->open_out_tdata;
  const uint8_t open_out_keep = top_->open_out_tkeep;
  const bool open_out_last = top_->open_out_tlast;
  const bool open_out_user = top_->open_out_tuser;

  if (b_fire && top_->s_axil_bresp != 0) fail("write response is not OKAY");
  if (r_fire && top_->s_axil_rresp != 0) fail("read response is not OKAY");
  if (sample_hook) sample_hook();

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if (in_reset_) {
    drive_inputs();
    return;
  }

  if (scheduled_ctx_ >= 0 && cycle_ >= scheduled_cycle_) {
    apply_zeroize(scheduled_ctx_, false);
    scheduled_ctx_ = -1;
  }

  // Key loads count before jobs of the same cycle
  if (key_fire) {
    key_accept_cycles.push_back(cycle_);
    const ade::KeyLoad load = key_loads_.front().first;
    key_loads_.pop_front();
    key_offering_ = false;
    model_.key_load(load);
    keys_[load.ctx] = load;
    ++key_loads_accepted;
    last_progress_ = cycle_;
  }
  if (job_fire) {
    const TbJob job = jobs_.front();
    jobs_.pop_front();
    job_offering_ = false;
    job_gap_ = job_gap_max > 0 ? static_cast<int>(rng_() % (job_gap_max + 1)) : 0;
    accept_cycle[job.id] = cycle_;
    on_job_accept(job);
    ++jobs_accepted;
    last_progress_ = cycle_;
  }

  // Input streams
  for (int direction = 0; direction < 2; ++direction) {
    InStream& stream = direction == 0 ? seal_in_ : open_in_;
    const bool fire = direction == 0 ? seal_in_fire : open_in_fire;
    if (!fire) continue;
    last_progress_ = cycle_;
    if (stream.beat == 0) {
      stream.gap = -1;
      first_in_cycle[stream.packets.front().second] = cycle_;
      if (direction == 0) seal_first_beat_[stream.packets.front().second] = cycle_;
    }
    stream.holding = false;
    ++stream.beat;
    if (stream.beat == beat_count(stream.packets.front().first)) {
      last_in_cycle[stream.packets.front().second] = cycle_;
      stream.packets.pop_front();
      stream.beat = 0;
    }
  }

  // Output streams
  if (seal_out_fire) {
    ++out_beats[0];
    on_out_beat(true, seal_out_data, seal_out_keep, seal_out_last, seal_out_user);
  }
  if (open_out_fire) {
    ++out_beats[1];
    on_out_beat(false, open_out_data, open_out_keep, open_out_last, open_out_user);
  }

  if (!axi_external) axi_update(aw_fire, w_fire, b_fire, ar_fire, r_fire, rdata);
  drive_inputs();
}

// ============================================================================
// Drivers
// ============================================================================

size_t Env::beat_count(const ade::Packet& packet) {
  return packet.bytes.empty() ? 1 : (packet.bytes.size() + 7) / 8;
}

void Env::beat_of(const ade::Packet& packet, size_t beat, uint64_t& data, uint8_t& keep,
                  bool& last) const {
  const size_t count = beat_count(packet);
  data = 0;
  keep = 0;
  for (size_t i = 0; i < 8; ++i) {
    const size_t index = 8 * beat + i;
    if (index < packet.bytes.size()) {
      data |= static_cast<uint64_t>(packet.bytes[index]) << (8 * i);
      keep |= static_cast<uint8_t>(1u << i);
    }
  }
  last = beat + 1 == count;
  if (packet.bad_keep && beat == packet.bad_keep_beat) {
    keep = packet.bad_keep_value != 0 ? packet.bad_keep_value : (last ? 0x05 : 0x7f);
  }
}

void Env::drive_in_stream(InStream& stream, bool is_seal) {
  bool held = is_seal ? hold_seal_in : hold_open_in;
  if (!stream.holding && !held && !stream.packets.empty() && stream.beat == 0) {
    if (stream.gap < 0) stream.gap = packet_gap_max > 0 ? static_cast<int>(rng_() % (packet_gap_max + 1)) : 0;
    if (stream.gap > 0) {
      --stream.gap;
      held = true;
    }
  }
  if (!stream.holding && !held && !stream.packets.empty() && chance(in_valid_probability)) {
    stream.holding = true;
  }
  uint64_t data = 0;
  uint8_t keep = 0;
  bool last = false;
  if (stream.holding) beat_of(stream.packets.front().first, stream.beat, data, keep, last);
  if (is_seal) {
    top_->seal_in_tvalid = stream.holding;
    top_->seal_in_tdata = data;
    top_->seal_in_tkeep = keep;
    top_->seal_in_tlast = last;
  } else {
    top_->open_in_tvalid = stream.holding;
    top_->open_in_tdata = data;
    top_->open_in_tkeep = keep;
    top_->open_in_tlast = last;
  }
}

// Key port, in submission order with the jobs
void Env::drive_key_port() {
  if (in_reset_) return;
  if (!key_offering_ && !key_loads_.empty() && !hold_ports_ && !hold_keys &&
      (free_order || jobs_.empty() || jobs_.front().order > key_loads_.front().second)) {
    key_offering_ = true;
  }
  top_->key_valid = key_offering_;
  if (key_offering_) {
    const ade::KeyLoad& load = key_loads_.front().first;
    top_->key_ctx = static_cast<uint8_t>(load.ctx);
    top_->key_size = load.aes256;
    top_->key_open_only = load.open_only;
    for (int word = 0; word < 8; ++word) {
      uint32_t value = 0;
      for (int i = 0; i < 4; ++i) value |= static_cast<uint32_t>(load.key[4 * word + i]) << (8 * i);
      top_->key_data[word] = value;
    }
    for (int word = 0; word < 3; ++word) {
      uint32_t value = 0;
      for (int i = 0; i < 4; ++i) value |= static_cast<uint32_t>(load.salt[4 * word + i]) << (8 * i);
      top_->key_salt[word] = value;
    }
    top_->key_seq = load.seq;
  }
}

void Env::drive_job_port() {
  if (in_reset_) return;
  if (!job_offering_ && !jobs_.empty() && !hold_ports_ && !hold_jobs &&
      (free_order || key_loads_.empty() || key_loads_.front().second > jobs_.front().order)) {
    if (job_gap_ > 0) {
      --job_gap_;
    } else {
      job_offering_ = true;
    }
  }
  top_->job_valid = job_offering_;
  if (job_offering_) {
    const ade::Job& job = jobs_.front().job;
    top_->job_op = job.op;
    top_->job_ctx = static_cast<uint8_t>(job.ctx);
    top_->job_tag = static_cast<uint8_t>(job.tag);
    top_->job_len = static_cast<uint16_t>(job.length);
    top_->job_gran = static_cast<uint8_t>(job.granule & 3);
  }
}

void Env::drive_inputs() {
  if (in_reset_) {
    top_->job_valid = 0;
    top_->key_valid = 0;
    top_->seal_in_tvalid = 0;
    top_->open_in_tvalid = 0;
    top_->seal_out_tready = chance(0.5);
    top_->open_out_tready = chance(0.5);
    top_->s_axil_awvalid = 0;
    top_->s_axil_wvalid = 0;
    top_->s_axil_arvalid = 0;
    top_->s_axil_bready = 0;
    top_->s_axil_rready = 0;
    return;
  }

  drive_key_port();
  drive_job_port();

  drive_in_stream(seal_in_, true);
  drive_in_stream(open_in_, false);
  top_->seal_out_tready = seal_out_ready_fn ? seal_out_ready_fn() : chance(out_ready_probability);
  top_->open_out_tready = open_out_ready_fn ? open_out_ready_fn() : chance(out_ready_probability);
  if (axi_external) {
    if (drive_hook) drive_hook();
    return;
  }

  // AXI4-Lite: completion poll when nothing else waits
  if (poll_completions && !axi_busy_ && axi_ops_.empty() && cycle_ >= poll_next_) {
    AxiOp poll;
    poll.address = kRegCpl0;
    poll.poll = true;
    poll.done = [this](uint32_t word0) {
      if (!(word0 & 1)) return;
      AxiOp pop;
      pop.address = kRegCpl1;
      pop.poll = true;
      pop.done = [this, word0](uint32_t word1) { check_completion(word0, word1); };
      axi_ops_.push_front(pop);
    };
    axi_ops_.push_back(poll);
    poll_next_ = cycle_ + 4;
  }
  if (!axi_busy_ && !axi_ops_.empty()) {
    axi_current_ = axi_ops_.front();
    axi_ops_.pop_front();
    axi_busy_ = true;
    write_done_ = !axi_current_.write;
    read_done_ = axi_current_.write && !axi_current_.read_too;
    if (axi_current_.write) {
      aw_pending_ = w_pending_ = true;
      b_pending_ = false;
    }
    if (!read_done_) {
      ar_pending_ = true;
      r_pending_ = false;
    }
  }
  top_->s_axil_awvalid = aw_pending_;
  top_->s_axil_awaddr = static_cast<uint16_t>(axi_current_.address);
  top_->s_axil_wvalid = w_pending_;
  top_->s_axil_wdata = axi_current_.data;
  top_->s_axil_wstrb = 0xf;
  top_->s_axil_bready = b_pending_;
  top_->s_axil_arvalid = ar_pending_;
  top_->s_axil_araddr = static_cast<uint16_t>(axi_current_.address);
  top_->s_axil_rready = r_pending_;
  if (drive_hook) drive_hook();
}

void Env::axi_update(bool aw_fire, bool w_fire, bool b_fire, bool ar_fire, bool r_fire,
                     uint32_t rdata) {
  if (!axi_busy_) {
    if (b_fire || r_fire) fail("AXI4-Lite response without a request");
    return;
  }

  // Write channel
  if (aw_fire) aw_pending_ = false;
  if (w_fire) w_pending_ = false;
  if (axi_current_.write && !write_done_ && !aw_pending_ && !w_pending_ && !b_pending_ && (aw_fire || w_fire)) {
    b_pending_ = true;
  }
  if (b_fire) {
    if (!b_pending_) fail("write response before address and data");
    b_pending_ = false;
    write_done_ = true;
  }

  // Read channel
  if (ar_fire) {
    ar_pending_ = false;
    r_pending_ = true;
  }
  if (r_fire) {
    if (!r_pending_) fail("read data before the read address");
    r_pending_ = false;
    read_done_ = true;
    read_value_ = rdata;
  }

  if (write_done_ && read_done_) {
    axi_busy_ = false;
    if (axi_current_.done) axi_current_.done(read_value_);
  }
}

// ============================================================================
// Scoreboard
// ============================================================================

void Env::on_job_accept(const TbJob& job) {
  if (trace_) {
    std::printf("trace @%llu: accept id=%d %s ctx=%d tag=%d len=%d gran=%d\n", static_cast<unsigned long long>(cycle_),
                job.id, job.job.op == ade::kSeal ? "seal" : "open", job.job.ctx, job.job.tag, job.job.length,
                job.job.granule);
  }
  Expect expect;
  expect.id = job.id;
  expect.job = job.job;
  auto key = keys_.find(job.job.ctx);
  if (key != keys_.end()) expect.key = key->second;
  if (job.job.op == ade::kSeal) {
    expect.outcome = model_.seal(job.job, job.packet);
    seal_expect_.push_back(expect);
    seal_in_.packets.emplace_back(job.packet, job.id);
  } else {
    expect.outcome = model_.open(job.job, job.packet);
    open_expect_.push_back(expect);
    open_in_.packets.emplace_back(job.packet, job.id);
  }
  CplExpect entry;
  entry.cpl = expect.outcome.cpl;
  entry.id = job.id;
  cpl_expect_[job.job.op].push_back(entry);
}

void Env::on_out_beat(bool is_seal, uint64_t data, uint8_t keep, bool last, bool user) {
  OutStream& stream = is_seal ? seal_out_ : open_out_;
  const char* name = is_seal ? "seal_out" : "open_out";
  last_progress_ = cycle_;
  if (!stream.in_packet) {
    stream.current = StreamPacket{};
    stream.current.first_cycle = cycle_;
    stream.in_packet = true;
  }
  if (user && !last) fail("%s: tuser high on a beat without tlast", name);
  if (!last && keep != 0xff) fail("%s: tkeep 0x%02x on a beat before the last", name, keep);
  if (last && ((keep + 1) & keep) != 0) fail("%s: tkeep 0x%02x not contiguous", name, keep);
  if (user && (keep != 0 || data != 0)) fail("%s: error beat with tkeep 0x%02x or nonzero tdata", name, keep);
  for (int i = 0; i < 8; ++i) {
    if (keep & (1 << i)) stream.current.bytes.push_back(static_cast<uint8_t>(data >> (8 * i)));
  }
  if (!last) return;
  stream.current.error = user;
  stream.current.last_cycle = cycle_;
  stream.in_packet = false;
  check_packet(is_seal, stream.current);
}

void Env::check_packet(bool is_seal, const StreamPacket& packet) {
  const char* name = is_seal ? "seal_out" : "open_out";
  std::deque<Expect>& queue = is_seal ? seal_expect_ : open_expect_;
  if (is_seal && !queue.empty()) {
    auto first = seal_first_beat_.find(queue.front().id);
    if (first != seal_first_beat_.end()) {
      seal_latency[queue.front().id] = packet.last_cycle - first->second;
      seal_bucket[queue.front().id] = queue.front().outcome.bucket;
    }
  }
  if (queue.empty()) {
    fail("%s: packet of %zu bytes with no job outstanding", name, packet.bytes.size());
    return;
  }
  const Expect expect = queue.front();
  queue.pop_front();
  ++packets_checked;
  if (trace_) {
    std::printf("trace @%llu: %s packet id=%d, %zu bytes%s\n", static_cast<unsigned long long>(cycle_), name,
                expect.id, packet.bytes.size(), packet.error ? ", error" : "");
  }
  last_out_cycle[expect.id] = packet.last_cycle;
  first_out_cycle[expect.id] = packet.first_cycle;
  const ade::Outcome& outcome = expect.outcome;
  const std::string job_text = outcome.cpl.str() + " id=" + std::to_string(expect.id);

  if (expect.must_cut && !packet.error) {
    fail("%s: job %s was not cut off by the zeroize in its output phase", name, job_text.c_str());
    return;
  }
  if (expect.zeroize_race && packet.error) {
    const bool prefix = packet.bytes.size() <= outcome.bytes.size() &&
                        std::equal(packet.bytes.begin(), packet.bytes.end(), outcome.bytes.begin());
    if (!prefix) fail("%s: job %s cut off by zeroize, but its prefix differs", name, job_text.c_str());
    return;
  }

  if (outcome.error) {
    if (!packet.error) {
      fail("%s: job %s expected an error packet, got %zu bytes without error", name, job_text.c_str(),
           packet.bytes.size());
      return;
    }
    const size_t length = packet.bytes.size();
    const bool prefix = length <= outcome.bytes.size() &&
                        std::equal(packet.bytes.begin(), packet.bytes.end(), outcome.bytes.begin());
    if (length < outcome.prefix_min || length > outcome.prefix_max || !prefix) {
      fail("%s: job %s sent %zu bytes before the error beat, allowed %zu to %zu of the plaintext%s", name,
           job_text.c_str(), length, outcome.prefix_min, outcome.prefix_max,
           prefix ? "" : " and they differ");
    }
    return;
  }

  if (packet.error) {
    fail("%s: job %s ended with an error beat after %zu bytes", name, job_text.c_str(),
         packet.bytes.size());
    return;
  }
  if (packet.bytes != outcome.bytes) {
    const size_t at = first_difference(packet.bytes, outcome.bytes);
    fail("%s: job %s differs at byte %zu (got %zu bytes, expected %zu): got %s expected %s", name,
         job_text.c_str(), at, packet.bytes.size(), outcome.bytes.size(),
         hex_prefix(packet.bytes, at & ~size_t{15}, 32).c_str(),
         hex_prefix(outcome.bytes, at & ~size_t{15}, 32).c_str());
  }

  if (is_seal) {
    sealed_records[expect.id] = packet.bytes;
    if (check_independent) {
      std::array<uint8_t, 32> key = expect.key.key;
      if (!expect.key.aes256) std::fill(key.begin() + 16, key.end(), 0);
      const std::string problem =
          check_sealed_record(packet.bytes, expect.key.aes256, key.data(), expect.key.salt, outcome.plaintext);
      if (!problem.empty()) fail("seal_out: job %s independent check: %s", job_text.c_str(), problem.c_str());
    }
  }
}

void Env::check_completion(uint32_t word0, uint32_t word1) {
  ade::Completion seen;
  seen.op = (word0 >> 1) & 1;
  seen.err = (word0 >> 4) & 0xf;
  seen.tag = (word0 >> 8) & 0xff;
  seen.ctx = (word0 >> 16) & 0xff;
  seen.length = word1 & 0xffff;
  last_progress_ = cycle_;
  std::deque<CplExpect>& queue = cpl_expect_[seen.op];
  if (queue.empty()) {
    fail("completion %s with no job outstanding", seen.str().c_str());
    return;
  }
  const ade::Completion expect = queue.front().cpl;
  const int alternative = queue.front().alternative;
  queue.pop_front();
  ++completions_checked;
  ++err_counts[seen.err & 15];
  if (alternative >= 0 && seen.err == alternative && seen.tag == expect.tag && seen.ctx == expect.ctx) return;
  // The length field is defined for successful jobs only
  const bool length_ok = expect.err != ade::kErrOk || seen.length == expect.length;
  if (seen.err != expect.err || seen.tag != expect.tag || seen.ctx != expect.ctx || !length_ok) {
    fail("completion %s, expected %s", seen.str().c_str(), expect.str().c_str());
  }
}

}  // namespace tb
