// ============================================================================
// tb_env.cpp : DEFLATE engine drivers, monitors and scoreboard
// ============================================================================

#include "tb_env.h"

#include <zlib.h>

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vade_dfl_top.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kMaxReported = 30;

std::string hex_span(const std::vector<uint8_t>& bytes, size_t from, size_t count) {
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

bool contiguous(uint8_t keep) { return ((keep + 1) & keep) == 0; }

// Raw inflate of zlib. Returns Z_STREAM_END for a whole stream, Z_BUF_ERROR
// when the input ends first and Z_DATA_ERROR for a bad stream.
int zlib_inflate(const std::vector<uint8_t>& input, std::vector<uint8_t>& output, size_t& used) {
  z_stream stream{};
  if (inflateInit2(&stream, -15) != Z_OK) return Z_MEM_ERROR;
  stream.next_in = const_cast<Bytef*>(input.data());
  stream.avail_in = static_cast<uInt>(input.size());
  std::vector<uint8_t> buffer(1 << 16);
  int code = Z_OK;
  while (code == Z_OK) {
    stream.next_out = buffer.data();
    stream.avail_out = static_cast<uInt>(buffer.size());
    code = inflate(&stream, Z_NO_FLUSH);
    output.insert(output.end(), buffer.data(), buffer.data() + (buffer.size() - stream.avail_out));
  }
  used = input.size() - stream.avail_in;
  inflateEnd(&stream);
  return code;
}

const char* op_name(int op) { return op == kCompress ? "compress" : "decompress"; }

const char* out_name(int op) { return op == kCompress ? "deflate_out" : "inflate_out"; }

}  // namespace

std::string Completion::str() const {
  char text[160];
  std::snprintf(text, sizeof(text), "{tag %u %s %s in %u out %u crc %08x}", tag, op_name(op),
                dfl::status_name(status), in_bytes, out_bytes, crc);
  return text;
}

// ============================================================================
// Construction and reset
// ============================================================================

Env::Env(uint64_t seed, const dfl::Params& params, int argc, char** argv)
    : context_(new VerilatedContext), params_(params), rng_(seed) {
  context_->commandArgs(argc, argv);
  trace_ = std::getenv("ADE_TB_TRACE") != nullptr;

  // A reset seed of its own gives another random initial state for the same traffic
  uint64_t reset_seed = seed;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+reset_seed=", 12) == 0) reset_seed = std::strtoull(argv[i] + 12, nullptr, 0);
  }
  context_->randReset(2);
  context_->randSeed(static_cast<int>(reset_seed & 0x7fffffff));
  top_ = new Vade_dfl_top{context_.get(), "TOP"};

  top_->clk = 0;
  top_->rst_n = 1;
  top_->s_axil_awvalid = 0;
  top_->s_axil_wvalid = 0;
  top_->s_axil_wstrb = 0xf;
  top_->s_axil_bready = 0;
  top_->s_axil_arvalid = 0;
  top_->s_axil_rready = 0;
  top_->job_valid = 0;
  top_->deflate_in_tvalid = 0;
  top_->inflate_in_tvalid = 0;
  top_->deflate_out_tready = 0;
  top_->inflate_out_tready = 0;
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
  if (probability <= 0.0) return false;
  return static_cast<double>(rng_() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

void Env::check_quiet_ports(const char* when) {
  const std::pair<const char*, bool> outputs[] = {
      {"job_ready", top_->job_ready != 0},           {"deflate_in_tready", top_->deflate_in_tready != 0},
      {"inflate_in_tready", top_->inflate_in_tready != 0}, {"deflate_out_tvalid", top_->deflate_out_tvalid != 0},
      {"inflate_out_tvalid", top_->inflate_out_tvalid != 0}, {"s_axil_awready", top_->s_axil_awready != 0},
      {"s_axil_wready", top_->s_axil_wready != 0},   {"s_axil_arready", top_->s_axil_arready != 0},
      {"s_axil_bvalid", top_->s_axil_bvalid != 0},   {"s_axil_rvalid", top_->s_axil_rvalid != 0}};
  std::string high;
  for (const auto& output : outputs) {
    if (output.second) high += std::string(high.empty() ? "" : ", ") + output.first;
  }
  if (!high.empty()) fail("%s high %s", high.c_str(), when);
}

void Env::reset(int cycles, bool wait, const std::function<void()>& before_release) {
  in_reset_ = true;
  top_->rst_n = 0;
  for (auto& entry : jobs_) {
    JobRecord& record = entry.second;
    if (!record.cpl_done || !record.out_done) record.dropped = true;
  }
  pending_.clear();
  job_offering_ = false;
  job_offer_id_ = -1;
  job_gap_ = 0;
  for (int op = 0; op < 2; ++op) {
    in_[op] = InStream{};
    out_[op] = OutStream{};
    cpl_wait_[op].clear();
    job_accepts[op] = 0;
    completions[op] = 0;
  }
  std::fill(std::begin(err_counts), std::end(err_counts), 0);
  irq_written_ = false;
  axi_ops_.clear();
  axi_busy_ = aw_pending_ = w_pending_ = b_pending_ = ar_pending_ = r_pending_ = false;
  last_rvalid_ = last_bvalid_ = false;
  last_aw_fire_ = last_w_fire_ = last_ar_fire_ = false;
  read_channel_up_ = false;
  poll_next_ = 0;

  for (int i = 0; i < cycles; ++i) step();
  if (before_release) before_release();
  top_->rst_n = 1;
  in_reset_ = false;
  reset_quiet_ = 2;
  last_progress_ = cycle_;
  drive_inputs();
  if (wait) wait_ready();
}

bool Env::wait_ready(uint64_t max_cycles) {
  const uint64_t end = cycle_ + max_cycles;
  while (cycle_ < end && !stopped_) {
    if (reg_read(kRegStatus) & 1) return true;
  }
  fail("STATUS.READY not set within %llu cycles", static_cast<unsigned long long>(max_cycles));
  return false;
}

// ============================================================================
// Registers
// ============================================================================

uint32_t Env::reg_read(uint32_t address) {
  bool done = false;
  uint32_t value = 0;
  AxiOp op;
  op.address = address;
  op.done = [&done, &value](uint32_t data) {
    done = true;
    value = data;
  };
  axi_ops_.push_back(op);
  if (!run_until([&done] { return done; }, 20000)) fail("register read of 0x%03x did not complete", address);
  return value;
}

void Env::reg_write(uint32_t address, uint32_t data) {
  bool done = false;
  AxiOp op;
  op.write = true;
  op.address = address;
  op.data = data;
  op.done = [&done](uint32_t) { done = true; };
  axi_ops_.push_back(op);
  if (address == kRegIrqStatus) irq_written_ = true;
  if (!run_until([&done] { return done; }, 20000)) fail("register write of 0x%03x did not complete", address);
}

bool Env::pop_completion() {
  uint32_t words[4];
  words[0] = reg_read(kRegCpl0);
  if (!(words[0] & 1)) return false;
  for (int i = 1; i < 4; ++i) words[i] = reg_read(kRegCpl0 + 4 * i);
  check_completion(words[0], words[1], words[2], words[3]);
  return true;
}

// ============================================================================
// Traffic
// ============================================================================

int Env::submit(const Job& job, const std::vector<dfl::Beat>& packet) {
  int last_count = 0;
  for (const dfl::Beat& beat : packet) last_count += beat.last ? 1 : 0;
  if (packet.empty() || !packet.back().last || last_count != 1) {
    fail("test error: a packet must end at its only tlast beat");
    return -1;
  }
  JobRecord record;
  record.id = next_id_++;
  record.job = job;
  record.packet = packet;
  if (job.op == kCompress) {
    record.expect = dfl::compress(params_, job.in_len, packet);
  } else {
    record.expect = dfl::decompress(params_, job.in_len, job.out_max, packet);
  }
  const int id = record.id;
  jobs_[id] = std::move(record);
  pending_.push_back(id);
  in_[job.op].ids.push_back(id);
  return id;
}

int Env::compress(const std::vector<uint8_t>& input, int tag) {
  Job job;
  job.op = kCompress;
  job.tag = static_cast<uint16_t>(tag >= 0 ? tag : next_id_);
  job.in_len = static_cast<uint32_t>(input.size());
  return submit(job, dfl::make_packet(input));
}

int Env::decompress(const std::vector<uint8_t>& stream, uint32_t out_max, int tag) {
  Job job;
  job.op = kDecompress;
  job.tag = static_cast<uint16_t>(tag >= 0 ? tag : next_id_);
  job.in_len = static_cast<uint32_t>(stream.size());
  job.out_max = out_max;
  return submit(job, dfl::make_packet(stream));
}

// Completion polls do not count, because they run all the time
bool Env::idle() const {
  if (axi_busy_ && !axi_current_.poll) return false;
  for (const AxiOp& op : axi_ops_) {
    if (!op.poll) return false;
  }
  return pending_.empty() && in_[0].ids.empty() && in_[1].ids.empty() && out_[0].ids.empty() &&
         out_[1].ids.empty() && cpl_wait_[0].empty() && cpl_wait_[1].empty();
}

size_t Env::outstanding(int op) const {
  size_t count = cpl_wait_[op].size();
  for (int id : pending_) count += jobs_.at(id).job.op == op ? 1 : 0;
  return count;
}

bool Env::run_until(const std::function<bool()>& done, uint64_t max_cycles) {
  const uint64_t end = cycle_ + max_cycles;
  while (!done()) {
    if (stopped_) return false;
    if (cycle_ >= end) return false;
    step();
  }
  return true;
}

bool Env::run_until_idle(uint64_t max_cycles) {
  if (run_until([this] { return idle(); }, max_cycles)) return true;
  if (!stopped_) {
    fail("not idle after %llu cycles: %zu compress and %zu decompress jobs outstanding",
         static_cast<unsigned long long>(max_cycles), outstanding(kCompress), outstanding(kDecompress));
  }
  return false;
}

void Env::run_cycles(uint64_t count) {
  for (uint64_t i = 0; i < count && !stopped_; ++i) step();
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
  const bool in_fire[2] = {top_->deflate_in_tvalid && top_->deflate_in_tready,
                           top_->inflate_in_tvalid && top_->inflate_in_tready};
  const bool out_fire[2] = {top_->deflate_out_tvalid && top_->deflate_out_tready,
                            top_->inflate_out_tvalid && top_->inflate_out_tready};
  const uint64_t out_data[2] = {top_->deflate_out_tdata, top_->inflate_out_tdata};
  const uint8_t out_keep[2] = {top_->deflate_out_tkeep, top_->inflate_out_tkeep};
  const bool out_last[2] = {top_->deflate_out_tlast != 0, top_->inflate_out_tlast != 0};
  const bool out_user[2] = {top_->deflate_out_tuser != 0, top_->inflate_out_tuser != 0};
  const bool aw_fire = top_->s_axil_awvalid && top_->s_axil_awready;
  const bool w_fire = top_->s_axil_wvalid && top_->s_axil_wready;
  const bool b_fire = top_->s_axil_bvalid && top_->s_axil_bready;
  const bool ar_fire = top_->s_axil_arvalid && top_->s_axil_arready;
  const bool r_fire = top_->s_axil_rvalid && top_->s_axil_rready;
  const uint32_t rdata = top_->s_axil_rdata;

  if (in_reset_) {
    // Before the first clock edge the reset synchronizer may hold a random
    // low output, which gives the simulator no falling edge to reset from
    if (!power_up_) check_quiet_ports("while rst_n is low");
    power_up_ = false;
  } else if (reset_quiet_ > 0) {
    check_quiet_ports("in the reset synchronizer cycles after rst_n rises");
    --reset_quiet_;
  } else {
    check_stable_outputs();
    if (b_fire && top_->s_axil_bresp != 0) fail("write response is not OKAY");
    if (r_fire && top_->s_axil_rresp != 0) fail("read response is not OKAY");
  }
  if (sample_hook) sample_hook();

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if (in_reset_) {
    drive_inputs();
    return;
  }

  // Job port
  if (job_fire) {
    if (!job_offering_) {
      fail("job taken while the harness offered none");
    } else {
      JobRecord& record = jobs_.at(job_offer_id_);
      record.accepted = true;
      record.accept_cycle = cycle_;
      pending_.erase(std::find(pending_.begin(), pending_.end(), job_offer_id_));
      out_[record.job.op].ids.push_back(record.id);
      cpl_wait_[record.job.op].push_back(record.id);
      ++job_accepts[record.job.op];
      if (trace_) {
        std::printf("trace @%llu: accept id=%d %s tag=%u in_len=%u out_max=%u\n",
                    static_cast<unsigned long long>(cycle_), record.id, op_name(record.job.op), record.job.tag,
                    record.job.in_len, record.job.out_max);
      }
    }
    job_offering_ = false;
    job_offer_id_ = -1;
    job_gap_ = job_gap_max > 0 ? static_cast<int>(rng_() % (job_gap_max + 1)) : 0;
    last_progress_ = cycle_;
  }

  // Input streams
  for (int op = 0; op < 2; ++op) {
    if (!in_fire[op]) continue;
    InStream& stream = in_[op];
    if (stream.ids.empty() || !stream.holding) {
      fail("%s input beat taken while the harness offered none", op_name(op));
      continue;
    }
    JobRecord& record = jobs_.at(stream.ids.front());
    if (stream.beat == 0) record.first_in_cycle = cycle_;
    stream.holding = false;
    last_progress_ = cycle_;
    if (++stream.beat == record.packet.size()) {
      record.last_in_cycle = cycle_;
      stream.ids.pop_front();
      stream.beat = 0;
      stream.gap = -1;
    }
  }

  // Output streams
  for (int op = 0; op < 2; ++op) {
    if (!out_fire[op]) continue;
    ++out_beats[op];
    last_progress_ = cycle_;
    on_out_beat(op, out_data[op], out_keep[op], out_last[op], out_user[op]);
  }

  if (!axi_external) axi_update(aw_fire, w_fire, b_fire, ar_fire, r_fire, rdata);

  if (!idle() && cycle_ - last_progress_ > watchdog_cycles && !stopped_) {
    fail("watchdog: no job, stream or completion progress for %llu cycles (%zu compress, %zu decompress jobs "
         "outstanding)",
         static_cast<unsigned long long>(watchdog_cycles), outstanding(kCompress), outstanding(kDecompress));
    stopped_ = true;
  }
  drive_inputs();
}

// A valid output that was not taken holds its value into the next cycle
void Env::check_stable_outputs() {
  const bool valid[2] = {top_->deflate_out_tvalid != 0, top_->inflate_out_tvalid != 0};
  const bool ready[2] = {top_->deflate_out_tready != 0, top_->inflate_out_tready != 0};
  const uint64_t data[2] = {top_->deflate_out_tdata, top_->inflate_out_tdata};
  const uint8_t keep[2] = {top_->deflate_out_tkeep, top_->inflate_out_tkeep};
  const bool last[2] = {top_->deflate_out_tlast != 0, top_->inflate_out_tlast != 0};
  const bool user[2] = {top_->deflate_out_tuser != 0, top_->inflate_out_tuser != 0};
  for (int op = 0; op < 2; ++op) {
    OutStream& stream = out_[op];
    if (stream.last_valid && !stream.last_ready) {
      if (!valid[op]) {
        fail("%s: tvalid dropped before the beat was taken", out_name(op));
      } else if (data[op] != stream.last_data || keep[op] != stream.last_keep || last[op] != stream.last_last ||
                 user[op] != stream.last_user) {
        fail("%s: beat changed while waiting for tready", out_name(op));
      }
    }
    stream.last_valid = valid[op];
    stream.last_ready = ready[op];
    stream.last_data = data[op];
    stream.last_keep = keep[op];
    stream.last_last = last[op];
    stream.last_user = user[op];
  }

  const bool rvalid = top_->s_axil_rvalid != 0;
  if (last_rvalid_ && !last_rready_ && (!rvalid || top_->s_axil_rdata != last_rdata_)) {
    fail("rvalid dropped or rdata changed before the read data was taken");
  }

  // Register timing of section 8
  const bool aw_fire = top_->s_axil_awvalid && top_->s_axil_awready;
  const bool w_fire = top_->s_axil_wvalid && top_->s_axil_wready;
  const bool ar_fire = top_->s_axil_arvalid && top_->s_axil_arready;
  if (aw_fire && last_aw_fire_) fail("write address taken in two cycles in a row");
  if (w_fire && last_w_fire_) fail("write data taken in two cycles in a row");
  if (last_ar_fire_ && !rvalid) fail("read data not valid in the cycle after the read address was taken");
  // The block may stay unready for some cycles after the synchronizer releases
  if (top_->s_axil_arready) read_channel_up_ = true;
  if (read_channel_up_ && !rvalid && !top_->s_axil_arready) fail("arready low while the read data channel is free");
  last_aw_fire_ = aw_fire;
  last_w_fire_ = w_fire;
  last_ar_fire_ = ar_fire;
  if (last_bvalid_ && !last_bready_ && !top_->s_axil_bvalid) fail("bvalid dropped before the response was taken");
  last_rvalid_ = rvalid;
  last_rready_ = top_->s_axil_rready != 0;
  last_rdata_ = top_->s_axil_rdata;
  last_bvalid_ = top_->s_axil_bvalid != 0;
  last_bready_ = top_->s_axil_bready != 0;
}

// ============================================================================
// Drivers
// ============================================================================

void Env::drive_job_port() {
  // A free-order offer that waits too long is withdrawn for a cycle and drawn again
  if (job_offering_ && job_free_order && ++job_wait_ > job_patience) {
    job_offering_ = false;
    job_offer_id_ = -1;
    top_->job_valid = 0;
    return;
  }
  if (!job_offering_ && !hold_jobs && !pending_.empty()) {
    if (job_gap_ > 0) {
      --job_gap_;
    } else {
      int choice = pending_.front();
      if (job_free_order) {
        int heads[2] = {-1, -1};
        for (int id : pending_) {
          int& head = heads[jobs_.at(id).job.op];
          if (head < 0) head = id;
          if (heads[0] >= 0 && heads[1] >= 0) break;
        }
        if (heads[0] >= 0 && heads[1] >= 0) choice = heads[rng_() & 1];
      }
      job_offering_ = true;
      job_offer_id_ = choice;
      job_wait_ = 0;
    }
  }
  top_->job_valid = job_offering_;
  if (job_offering_) {
    const Job& job = jobs_.at(job_offer_id_).job;
    top_->job_op = job.op;
    top_->job_tag = job.tag;
    top_->job_in_len = job.in_len;
    top_->job_out_max = job.out_max;
  }
}

void Env::drive_in_stream(int op) {
  InStream& stream = in_[op];
  bool held = false;
  if (!stream.holding && !stream.ids.empty() && stream.beat == 0) {
    if (stream.gap < 0) stream.gap = packet_gap_max > 0 ? static_cast<int>(rng_() % (packet_gap_max + 1)) : 0;
    if (stream.gap > 0) {
      --stream.gap;
      held = true;
    }
  }
  if (!stream.holding && !held && !stream.ids.empty() && chance(in_valid_probability[op])) stream.holding = true;
  dfl::Beat beat;
  if (stream.holding) beat = jobs_.at(stream.ids.front()).packet[stream.beat];
  if (op == kCompress) {
    top_->deflate_in_tvalid = stream.holding;
    top_->deflate_in_tdata = beat.data;
    top_->deflate_in_tkeep = beat.keep;
    top_->deflate_in_tlast = beat.last;
  } else {
    top_->inflate_in_tvalid = stream.holding;
    top_->inflate_in_tdata = beat.data;
    top_->inflate_in_tkeep = beat.keep;
    top_->inflate_in_tlast = beat.last;
  }
}

void Env::drive_inputs() {
  // In reset every input toggles at random, and no port may take it
  if (in_reset_) {
    top_->job_valid = chance(0.5);
    top_->job_op = chance(0.5);
    top_->job_tag = static_cast<uint16_t>(rng_());
    top_->job_in_len = static_cast<uint32_t>(rng_()) & 0xffffff;
    top_->job_out_max = static_cast<uint32_t>(rng_()) & 0xffffff;
    top_->deflate_in_tvalid = chance(0.5);
    top_->deflate_in_tdata = rng_();
    top_->deflate_in_tkeep = 0xff;
    top_->deflate_in_tlast = chance(0.5);
    top_->inflate_in_tvalid = chance(0.5);
    top_->inflate_in_tdata = rng_();
    top_->inflate_in_tkeep = 0xff;
    top_->inflate_in_tlast = chance(0.5);
    top_->deflate_out_tready = chance(0.5);
    top_->inflate_out_tready = chance(0.5);
    top_->s_axil_awvalid = chance(0.5);
    top_->s_axil_awaddr = static_cast<uint16_t>(rng_()) & 0xfff;
    top_->s_axil_wvalid = chance(0.5);
    top_->s_axil_wdata = static_cast<uint32_t>(rng_());
    top_->s_axil_arvalid = chance(0.5);
    top_->s_axil_araddr = static_cast<uint16_t>(rng_()) & 0xfff;
    top_->s_axil_bready = chance(0.5);
    top_->s_axil_rready = chance(0.5);
    return;
  }

  drive_job_port();
  drive_in_stream(kCompress);
  drive_in_stream(kDecompress);
  top_->deflate_out_tready = out_ready_fn[0] ? out_ready_fn[0]() : chance(out_ready_probability[0]);
  top_->inflate_out_tready = out_ready_fn[1] ? out_ready_fn[1]() : chance(out_ready_probability[1]);
  if (!axi_external) drive_axi();
  if (drive_hook) drive_hook();
}

void Env::drive_axi() {
  // Completion poll when nothing else waits. A valid CPL0 is followed at once
  // by CPL1 to CPL3, and the CPL3 read pops the entry.
  if (poll_completions && !axi_busy_ && axi_ops_.empty() && cycle_ >= poll_next_) {
    AxiOp poll;
    poll.address = kRegCpl0;
    poll.poll = true;
    poll.done = [this](uint32_t word0) {
      if (!(word0 & 1)) return;
      poll_words_[0] = word0;
      AxiOp reads[3];
      for (int i = 0; i < 3; ++i) {
        reads[i].address = kRegCpl1 + 4 * i;
        reads[i].poll = true;
      }
      reads[0].done = [this](uint32_t word) { poll_words_[1] = word; };
      reads[1].done = [this](uint32_t word) { poll_words_[2] = word; };
      reads[2].done = [this](uint32_t word) {
        check_completion(poll_words_[0], poll_words_[1], poll_words_[2], word);
      };
      for (int i = 2; i >= 0; --i) axi_ops_.push_front(reads[i]);
    };
    axi_ops_.push_back(poll);
    poll_next_ = cycle_ + (poll_gap_max > 0 ? rng_() % (poll_gap_max + 1) : 0);
  }

  if (!axi_busy_ && !axi_ops_.empty()) {
    axi_current_ = axi_ops_.front();
    axi_ops_.pop_front();
    axi_busy_ = true;
    const int spread = axi_delay_max + 1;
    if (axi_current_.write) {
      aw_pending_ = w_pending_ = true;
      aw_delay_ = axi_delay_max > 0 ? static_cast<int>(rng_() % spread) : 0;
      w_delay_ = axi_delay_max > 0 ? static_cast<int>(rng_() % spread) : 0;
      b_pending_ = false;
    } else {
      ar_pending_ = true;
      aw_delay_ = axi_delay_max > 0 ? static_cast<int>(rng_() % spread) : 0;
      r_pending_ = false;
    }
  }

  // Valid stays up once raised
  bool aw_valid = false;
  bool w_valid = false;
  bool ar_valid = false;
  if (axi_busy_ && axi_current_.write) {
    aw_valid = aw_pending_ && aw_delay_ == 0;
    w_valid = w_pending_ && w_delay_ == 0;
    if (aw_delay_ > 0) --aw_delay_;
    if (w_delay_ > 0) --w_delay_;
  } else if (axi_busy_) {
    ar_valid = ar_pending_ && aw_delay_ == 0;
    if (aw_delay_ > 0) --aw_delay_;
  }
  top_->s_axil_awvalid = aw_valid;
  top_->s_axil_awaddr = static_cast<uint16_t>(axi_current_.address & 0xfff);
  top_->s_axil_wvalid = w_valid;
  top_->s_axil_wdata = axi_current_.data;
  top_->s_axil_wstrb = 0xf;
  top_->s_axil_arvalid = ar_valid;
  top_->s_axil_araddr = static_cast<uint16_t>(axi_current_.address & 0xfff);
  top_->s_axil_bready = chance(axi_ready_probability);
  top_->s_axil_rready = chance(axi_ready_probability);
}

void Env::axi_update(bool aw_fire, bool w_fire, bool b_fire, bool ar_fire, bool r_fire, uint32_t rdata) {
  const bool write = axi_busy_ && axi_current_.write;
  const bool read = axi_busy_ && !axi_current_.write;
  if ((aw_fire || w_fire || b_fire) && !write) fail("AXI4-Lite write handshake without a write in progress");
  if ((ar_fire || r_fire) && !read) fail("AXI4-Lite read handshake without a read in progress");

  if (write) {
    if (aw_fire) aw_pending_ = false;
    if (w_fire) w_pending_ = false;
    if (b_fire) {
      if (!b_pending_) fail("write response before the address and data were both taken");
      axi_busy_ = false;
      if (axi_current_.done) axi_current_.done(0);
    } else if (!aw_pending_ && !w_pending_) {
      b_pending_ = true;
    }
  }
  if (read) {
    if (ar_fire) {
      ar_pending_ = false;
      r_pending_ = true;
    }
    if (r_fire) {
      if (!r_pending_) fail("read data before the read address was taken");
      r_pending_ = false;
      axi_busy_ = false;
      read_value_ = rdata;
      if (axi_current_.done) axi_current_.done(rdata);
    }
  }
}

// ============================================================================
// Scoreboard
// ============================================================================

void Env::on_out_beat(int op, uint64_t data, uint8_t keep, bool last, bool user) {
  OutStream& stream = out_[op];
  const char* name = out_name(op);
  if (stream.ids.empty()) {
    fail("%s: beat with no job outstanding", name);
    return;
  }
  JobRecord& record = jobs_.at(stream.ids.front());
  if (!stream.in_packet) {
    stream.in_packet = true;
    stream.prev_partial = false;
    record.first_out_cycle = cycle_;
    record.out.clear();
  }

  // Framing of section 2.2
  if (user && !last) fail("%s: job %d: tuser on a beat without tlast", name, record.id);
  if (user && (keep != 0 || data != 0)) {
    fail("%s: job %d: error beat with tkeep 0x%02x, tdata %016llx", name, record.id, keep,
         static_cast<unsigned long long>(data));
  }
  if (!contiguous(keep)) fail("%s: job %d: tkeep 0x%02x not contiguous from bit 0", name, record.id, keep);
  if (stream.prev_partial && !(last && user)) {
    fail("%s: job %d: a partial beat is followed by a beat other than the error beat", name, record.id);
  }
  if (!last && keep == 0) fail("%s: job %d: empty beat before the last", name, record.id);
  if (last && !user && keep == 0 && !record.out.empty()) {
    fail("%s: job %d: null last beat after %zu bytes", name, record.id, record.out.size());
  }
  stream.prev_partial = !last && keep != 0xff;

  for (int i = 0; i < 8; ++i) {
    if (keep & (1 << i)) record.out.push_back(static_cast<uint8_t>(data >> (8 * i)));
  }
  if (!last) return;
  record.out_error = user;
  record.last_out_cycle = cycle_;
  stream.in_packet = false;
  stream.ids.pop_front();
  finish_packet(record);
}

void Env::finish_packet(JobRecord& record) {
  const int op = record.job.op;
  const char* name = out_name(op);
  const dfl::Result& expect = record.expect;
  record.out_done = true;
  ++packets_checked;
  if (trace_) {
    std::printf("trace @%llu: %s packet id=%d, %zu bytes%s\n", static_cast<unsigned long long>(cycle_), name,
                record.id, record.out.size(), record.out_error ? ", error" : "");
  }

  const bool expect_error = expect.status != dfl::ST_OK;
  if (record.out_error != expect_error) {
    fail("%s: job %d (tag %u) %s the error beat, model status %s", name, record.id, record.job.tag,
         record.out_error ? "ends with" : "lacks", dfl::status_name(expect.status));
  }
  if (record.out != expect.out) {
    const size_t at = first_difference(record.out, expect.out);
    fail("%s: job %d (tag %u, in_len %u) differs from the model at byte %zu (got %zu bytes, expected %zu): got %s "
         "expected %s",
         name, record.id, record.job.tag, record.job.in_len, at, record.out.size(), expect.out.size(),
         hex_span(record.out, at & ~size_t{15}, 32).c_str(), hex_span(expect.out, at & ~size_t{15}, 32).c_str());
  }
  if (check_zlib) check_independent(record);
  if (record.cpl_done) check_pair(record);
}

// zlib's inflate as the check that does not depend on the model
void Env::check_independent(JobRecord& record) {
  std::vector<uint8_t> inflated;
  size_t used = 0;
  if (record.job.op == kCompress) {
    const std::vector<uint8_t> input = packet_bytes(record.packet);
    const int code = zlib_inflate(record.out, inflated, used);
    if (!record.out_error) {
      if (code != Z_STREAM_END || used != record.out.size() || inflated != input) {
        fail("deflate_out: job %d: zlib inflate gives code %d, %zu of %zu bytes used, %zu bytes out of %zu%s",
             record.id, code, used, record.out.size(), inflated.size(), input.size(),
             inflated == input ? "" : ", differing");
      }
    } else {
      // A stream cut by a framing fault holds no final block
      const bool prefix = inflated.size() <= input.size() && std::equal(inflated.begin(), inflated.end(), input.begin());
      if (code == Z_DATA_ERROR || code == Z_STREAM_END || !prefix) {
        fail("deflate_out: job %d: zlib inflate of the cut stream gives code %d and %zu bytes%s", record.id, code,
             inflated.size(), prefix ? "" : " that differ from the input");
      }
    }
    return;
  }

  const std::vector<uint8_t> stream = packet_bytes(record.packet);
  const int code = zlib_inflate(stream, inflated, used);
  if (!record.out_error) {
    if (code != Z_STREAM_END || inflated != record.out) {
      fail("inflate_out: job %d: OK, but zlib inflate gives code %d and %zu bytes against %zu sent", record.id, code,
           inflated.size(), record.out.size());
    }
  } else {
    const size_t common = std::min(inflated.size(), record.out.size());
    if (!std::equal(record.out.begin(), record.out.begin() + common, inflated.begin())) {
      fail("inflate_out: job %d: bytes before the error differ from zlib's inflate at byte %zu", record.id,
           first_difference(record.out, inflated));
    }
  }
}

void Env::check_completion(uint32_t word0, uint32_t word1, uint32_t word2, uint32_t word3) {
  Completion seen;
  seen.op = (word0 >> 1) & 1;
  seen.status = (word0 >> 4) & 0xf;
  seen.tag = static_cast<uint16_t>(word0 >> 16);
  seen.in_bytes = word1 & 0xffffff;
  seen.out_bytes = word2 & 0x1ffffff;
  seen.crc = word3;
  last_progress_ = cycle_;
  ++completions[seen.op];
  ++err_counts[seen.status];
  std::deque<int>& queue = cpl_wait_[seen.op];
  if (queue.empty()) {
    fail("completion %s with no job outstanding", seen.str().c_str());
    return;
  }
  JobRecord& record = jobs_.at(queue.front());
  queue.pop_front();
  record.cpl = seen;
  record.cpl_done = true;
  record.cpl_cycle = cycle_;
  ++completions_checked;

  Completion expect;
  expect.tag = record.job.tag;
  expect.op = record.job.op;
  expect.status = record.expect.status;
  expect.in_bytes = record.expect.in_bytes;
  expect.out_bytes = record.expect.out_bytes;
  expect.crc = record.expect.crc;
  if (seen.tag != expect.tag || seen.status != expect.status || seen.in_bytes != expect.in_bytes ||
      seen.out_bytes != expect.out_bytes || seen.crc != expect.crc) {
    fail("completion of job %d: %s, model %s", record.id, seen.str().c_str(), expect.str().c_str());
  }
  if ((word0 & 0x0000ff0c) != 0) fail("completion of job %d: CPL0 reserved bits set (0x%08x)", record.id, word0);
  if (trace_) {
    std::printf("trace @%llu: completion id=%d %s\n", static_cast<unsigned long long>(cycle_), record.id,
                seen.str().c_str());
  }
  if (record.out_done) check_pair(record);
}

// Completion against the packet that the harness saw
void Env::check_pair(JobRecord& record) {
  if (record.cpl.out_bytes != record.out.size()) {
    fail("job %d: completion OUT_BYTES %u, packet carried %zu bytes", record.id, record.cpl.out_bytes,
         record.out.size());
  }
  if (!check_zlib) return;
  uint32_t crc = 0;
  if (record.job.op == kDecompress) {
    crc = static_cast<uint32_t>(crc32(0, record.out.data(), static_cast<uInt>(record.out.size())));
  } else if (record.cpl.status == dfl::ST_OK) {
    const std::vector<uint8_t> input = packet_bytes(record.packet);
    crc = static_cast<uint32_t>(crc32(0, input.data(), static_cast<uInt>(input.size())));
  } else {
    return;
  }
  if (record.cpl.crc != crc) fail("job %d: completion CRC %08x, zlib's crc32 %08x", record.id, record.cpl.crc, crc);
}

// ============================================================================
// End of test
// ============================================================================

void Env::check_final_registers() {
  const bool saved_poll = poll_completions;
  poll_completions = false;
  run_until([this] { return axi_idle(); }, 1000);

  const uint32_t status = reg_read(kRegStatus);
  const uint32_t cpl_count = (status >> 8) & 0x1f;
  const bool queues_empty = ((status >> 16) & 0xf) == 0 && ((status >> 24) & 0xf) == 0;
  if (!(status & 1) || (status & 6) || !queues_empty || (saved_poll && cpl_count != 0)) {
    fail("STATUS 0x%08x at the end of the test, expected READY, not busy, empty queues%s", status,
         saved_poll ? " and no unread completion" : "");
  }
  const uint32_t jobs_cmp = reg_read(kRegJobsCmp);
  const uint32_t jobs_dec = reg_read(kRegJobsDec);
  if (saved_poll && (jobs_cmp != static_cast<uint32_t>(completions[0]) ||
                     jobs_dec != static_cast<uint32_t>(completions[1]))) {
    fail("JOBS_CMP %u and JOBS_DEC %u, completions read %llu and %llu", jobs_cmp, jobs_dec,
         static_cast<unsigned long long>(completions[0]), static_cast<unsigned long long>(completions[1]));
  }
  uint64_t errors_seen = 0;
  for (int code = 1; code <= 10; ++code) {
    const uint32_t count = reg_read(kRegErrCountBase + 4 * code);
    errors_seen += err_counts[code];
    if (saved_poll && count != err_counts[code]) {
      fail("ERR_COUNT%d reads %u, completions with %s read %llu", code, count, dfl::status_name(code),
           static_cast<unsigned long long>(err_counts[code]));
    }
  }
  const uint32_t irq_status = reg_read(kRegIrqStatus);
  const uint32_t ctrl = reg_read(kRegCtrl);
  if (saved_poll && !irq_written_) {
    const uint32_t expect = (completions[0] + completions[1] > 0 ? 1u : 0u) | (errors_seen > 0 ? 2u : 0u);
    if (irq_status != expect) fail("IRQ_STATUS 0x%x, expected 0x%x from the completions", irq_status, expect);
  }
  const bool irq_expect = (irq_status & (ctrl >> 8) & 3) != 0;
  if (irq() != irq_expect) {
    fail("irq %d with IRQ_STATUS 0x%x and CTRL 0x%x", irq() ? 1 : 0, irq_status, ctrl);
  }
  poll_completions = saved_poll;
}

}  // namespace tb
