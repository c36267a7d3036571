// ============================================================================
// tb_env.cpp : memory-encryption controller drivers, monitors and scoreboard
// ============================================================================

#include "tb_env.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vade_mec_top.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kMaxReported = 30;

template <typename Wide>
void put_bytes(Wide& wide, const uint8_t* bytes, int count) {
  for (int word = 0; word < count / 4; ++word) {
    wide[word] = static_cast<uint32_t>(bytes[4 * word]) | static_cast<uint32_t>(bytes[4 * word + 1]) << 8 |
                 static_cast<uint32_t>(bytes[4 * word + 2]) << 16 | static_cast<uint32_t>(bytes[4 * word + 3]) << 24;
  }
}

template <typename Wide>
Beat get_beat(const Wide& wide) {
  Beat beat{};
  for (int byte = 0; byte < 16; ++byte) beat[byte] = static_cast<uint8_t>(wide[byte / 4] >> (8 * (byte % 4)));
  return beat;
}

bool all_zero(const Beat& beat) {
  for (uint8_t byte : beat) {
    if (byte != 0) return false;
  }
  return true;
}

const char* resp_name(uint8_t resp) {
  static const char* const names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

}  // namespace

const char* err_name(int code) { return mec::error_name(code); }

// ============================================================================
// Bursts
// ============================================================================

std::vector<BeatPlace> burst_places(uint64_t address, int len, int size, int burst) {
  mec::Request request;
  request.addr = address;
  request.len = static_cast<uint8_t>(len);
  request.size = static_cast<uint8_t>(size);
  request.burst = static_cast<uint8_t>(burst);
  std::vector<BeatPlace> places;
  for (const mec::BeatLanes& lanes : mec::beat_lanes(request)) {
    BeatPlace place;
    place.address = lanes.addr;
    place.lanes = lanes.lanes;
    places.push_back(place);
  }
  // The model's lane rule is checked against the harness's own for INCR and WRAP
  const uint64_t bytes = uint64_t{1} << size;
  const uint64_t total = bytes * static_cast<uint64_t>(len + 1);
  const uint64_t wrap_base = address / total * total;
  for (int n = 0; n <= len && n < static_cast<int>(places.size()) && burst != kBurstFixed; ++n) {
    uint64_t beat_address = 0;
    if (burst == kBurstIncr) {
      beat_address = n == 0 ? address : address / bytes * bytes + static_cast<uint64_t>(n) * bytes;
    } else {
      beat_address = wrap_base + (address - wrap_base + static_cast<uint64_t>(n) * bytes) % total;
    }
    const uint64_t first = beat_address % 16;
    const uint64_t last = (beat_address / bytes * bytes + bytes - 1) % 16;
    uint16_t lanes = 0;
    for (uint64_t lane = first; lane <= last; ++lane) lanes |= static_cast<uint16_t>(1u << lane);
    if (places[n].address != beat_address || places[n].lanes != lanes) {
      std::fprintf(stderr, "burst_places: model lanes differ at beat %d of 0x%llx len %d size %d burst %d\n", n,
                   static_cast<unsigned long long>(address), len, size, burst);
    }
  }
  return places;
}

bool burst_valid(uint64_t address, int len, int size, int burst) {
  mec::Request request;
  request.addr = address;
  request.len = static_cast<uint8_t>(len);
  request.size = static_cast<uint8_t>(size);
  request.burst = static_cast<uint8_t>(burst);
  return mec::burst_valid(request);
}

std::vector<HostBeat> beats_for(uint64_t address, int len, int size, int burst, const uint8_t* line_bytes,
                                uint64_t byte_mask) {
  std::vector<HostBeat> beats(len + 1);
  const std::vector<BeatPlace> places = burst_places(address, len, size, burst);
  for (int n = 0; n <= len; ++n) {
    const uint64_t block = n < static_cast<int>(places.size()) ? (places[n].address % 64) / 16 : 0;
    const uint16_t lanes = n < static_cast<int>(places.size()) ? places[n].lanes : 0xffff;
    for (int lane = 0; lane < 16; ++lane) {
      const uint64_t offset = 16 * block + static_cast<uint64_t>(lane);
      beats[n].data[lane] = line_bytes[offset];
      if ((lanes >> lane & 1) && (byte_mask >> offset & 1)) beats[n].strobe |= static_cast<uint16_t>(1u << lane);
    }
  }
  return beats;
}

Bytes random_bytes(std::mt19937_64& rng, size_t length) {
  Bytes bytes(length);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(rng());
  return bytes;
}

mec::Request HostRequest::model_request() const {
  mec::Request request;
  request.id = id;
  request.addr = address;
  request.len = len;
  request.size = size;
  request.burst = burst;
  request.lock = lock;
  return request;
}

std::string HostRequest::str() const {
  char text[200];
  static const char* const bursts[] = {"FIXED", "INCR", "WRAP", "RSVD"};
  std::snprintf(text, sizeof(text), "#%d %s id 0x%02x addr 0x%llx (line %llu) len %u size %u %s", serial,
                write ? "write" : "read", id, static_cast<unsigned long long>(address),
                static_cast<unsigned long long>(address / 64), len, size, bursts[burst & 3]);
  return text;
}

// ============================================================================
// Construction and reset
// ============================================================================

Env::Env(uint64_t seed, const Build& build, int argc, char** argv)
    : context_(new VerilatedContext),
      build_(build),
      rng_(seed),
      memory_(seed, [this](const std::string& text) { fail("%s", text.c_str()); }),
      image_([this](const std::string& text) { fail("image: %s", text.c_str()); }),
      model_(mec::Build{build.max_lines_log, build.req_depth, build.meta_entries, build.walks}) {
  context_->commandArgs(argc, argv);
  trace = std::getenv("ADE_TB_TRACE") != nullptr;
  memory_.trace = std::getenv("ADE_TB_TRACE_MEMORY") != nullptr;

  // A reset seed of its own gives another random initial state for the same traffic
  uint64_t reset_seed = seed;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+reset_seed=", 12) == 0) reset_seed = std::strtoull(argv[i] + 12, nullptr, 0);
  }
  // Diagnosis only: +assert_off runs past a failing design assertion
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "+assert_off") == 0) context_->assertOn(false);
  }
  context_->randReset(2);
  context_->randSeed(static_cast<int>(reset_seed & 0x7fffffff));
  top_ = new Vade_mec_top{context_.get(), "TOP"};

  memory_.id_index_limit[kKindData] = build_.req_depth;
  memory_.id_index_limit[kKindMac] = build_.req_depth;
  memory_.id_index_limit[kKindNode] = 64;
  memory_.on_write = [this](uint64_t address, const std::vector<Beat>& data, const std::vector<uint16_t>& strobes,
                            bool error, uint64_t cycle) { image_.on_write(address, data, strobes, error, cycle); };
  memory_.on_read = [this](uint64_t address, int beats, uint64_t cycle) { image_.on_read(address, beats, cycle); };
  memory_.requests_allowed = [this](uint64_t cycle) { return cycle < memory_quiet_from_; };
  memory_.address_check = [this](uint64_t address, int kind, int beats) {
    const uint64_t last = address + 16 * static_cast<uint64_t>(beats) - 1;
    const Layout& layout = layout_;
    switch (kind) {
      case kKindData:
        return address >= layout.data_base && last < layout.data_base + 64 * layout.lines();
      case kKindMac:
        return address >= layout.meta_base && last < layout.meta_base + 8 * layout.lines();
      case kKindNode:
        return address >= layout.level_base(0) && last < layout.meta_end();
      default:
        return false;
    }
  };

  top_->clk = 0;
  top_->rst_n = 1;
  drive_reset_inputs();
  top_->eval();
}

Env::~Env() {
  top_->final();
  delete top_;
}

void Env::fail(const char* format, ...) {
  ++errors_;
  if (errors_ > kMaxReported) return;
  char text[2048];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  std::printf("ERROR @%llu: %s\n", static_cast<unsigned long long>(cycle_), text);
  std::fflush(stdout);
}

void Env::note(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  std::printf("@%llu: %s\n", static_cast<unsigned long long>(cycle_), text);
  std::fflush(stdout);
}

bool Env::irq() const { return top_->irq != 0; }

bool Env::chance(double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return static_cast<double>(rng_() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

void Env::reset(int cycles, const std::function<void()>& before_release) {
  in_reset_ = true;
  top_->rst_n = 0;
  key_ready_seen_ = false;
  for (auto& entry : requests_) {
    if (!entry.second.modelled) entry.second.dropped = true;
  }
  ar_wait_.clear();
  aw_wait_.clear();
  w_wait_.clear();
  r_order_.clear();
  b_order_.clear();
  order_.clear();
  w_beat_ = 0;
  ar_offer_ = aw_offer_ = w_offer_ = false;
  reads_out_ = writes_out_ = 0;
  host_last_ = HostOutputs{};
  key_loads_.clear();
  key_offer_ = false;
  axi_ops_.clear();
  axi_busy_ = aw_pending_ = w_pending_ = b_pending_ = ar_pending_ = r_pending_ = false;
  pending_write_ = PendingWrite{};
  init_window_ = zeroize_window_ = false;
  zeroize_last_busy_ = zeroize_end_hint_ = 0;
  zeroize_end_first_ = zeroize_end_last_ = 0;
  extra_state_maybe_ = 0;
  memory_quiet_from_ = 0;
  state_off_ = true;
  std::fill(std::begin(key_loaded_), std::end(key_loaded_), false);
  config_ = Layout{};
  lock_on_fail_ = false;
  zeroize_effect_cycle = 0;
  std::fill(std::begin(extra_errors_), std::end(extra_errors_), 0);
  extra_reads_ = extra_writes_ = 0;
  extra_irq_ = 0;
  reads_answered = writes_answered = 0;
  shadow_.clear();
  layout_ = Layout{};
  keys_ = KeySet{};
  memory_.reset();
  memory_.clear_faults();
  image_.stop();
  model_.reset();

  for (int i = 0; i < cycles; ++i) step();
  if (before_release) before_release();
  top_->rst_n = 1;
  in_reset_ = false;
  release_cycle_ = cycle_;
  last_progress_ = cycle_;
  drive_inputs();
}

void Env::check_quiet_outputs(const char* when) {
  const std::pair<const char*, bool> outputs[] = {
      {"s_axil_awready", top_->s_axil_awready != 0}, {"s_axil_wready", top_->s_axil_wready != 0},
      {"s_axil_bvalid", top_->s_axil_bvalid != 0},   {"s_axil_arready", top_->s_axil_arready != 0},
      {"s_axil_rvalid", top_->s_axil_rvalid != 0},   {"key_ready", top_->key_ready != 0},
      {"host_awready", top_->host_awready != 0},     {"host_wready", top_->host_wready != 0},
      {"host_bvalid", top_->host_bvalid != 0},       {"host_arready", top_->host_arready != 0},
      {"host_rvalid", top_->host_rvalid != 0},       {"mem_awvalid", top_->mem_awvalid != 0},
      {"mem_wvalid", top_->mem_wvalid != 0},         {"mem_bready", top_->mem_bready != 0},
      {"mem_arvalid", top_->mem_arvalid != 0},       {"mem_rready", top_->mem_rready != 0},
      {"irq", top_->irq != 0}};
  std::string high;
  for (const auto& output : outputs) {
    if (output.second) high += std::string(high.empty() ? "" : ", ") + output.first;
  }
  if (!high.empty()) fail("%s high %s", high.c_str(), when);
}

// ============================================================================
// Cycle
// ============================================================================

void Env::run_cycles(uint64_t count) {
  for (uint64_t i = 0; i < count && !stopped_; ++i) step();
}

bool Env::run_until(const std::function<bool()>& done, uint64_t max_cycles) {
  const uint64_t end = cycle_ + max_cycles;
  while (!done()) {
    if (stopped_ || cycle_ >= end) return false;
    step();
  }
  return true;
}

bool Env::idle() const {
  return axi_idle() && key_loads_.empty() && host_quiet() && !pending_write_.valid;
}

bool Env::host_quiet() const {
  return ar_wait_.empty() && aw_wait_.empty() && w_wait_.empty() && r_order_.empty() && b_order_.empty() &&
         order_.empty();
}

size_t Env::outstanding() const {
  return ar_wait_.size() + aw_wait_.size() + r_order_.size() + b_order_.size();
}

bool Env::run_until_idle(uint64_t max_cycles) {
  if (run_until([this] { return idle(); }, max_cycles)) return true;
  if (!stopped_) {
    fail("not idle after %llu cycles: %zu reads and %zu writes unanswered, %zu events unmodelled",
         static_cast<unsigned long long>(max_cycles), r_order_.size() + ar_wait_.size(),
         b_order_.size() + aw_wait_.size(), order_.size());
  }
  return false;
}

void Env::step() {
  // Settle with this cycle's inputs and sample the handshakes
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);

  const bool key_fire = top_->key_valid && top_->key_ready;
  const bool aw_fire = top_->s_axil_awvalid && top_->s_axil_awready;
  const bool w_fire = top_->s_axil_wvalid && top_->s_axil_wready;
  const bool b_fire = top_->s_axil_bvalid && top_->s_axil_bready;
  const bool ar_fire = top_->s_axil_arvalid && top_->s_axil_arready;
  const bool r_fire = top_->s_axil_rvalid && top_->s_axil_rready;
  const uint32_t rdata = top_->s_axil_rdata;
  const bool host_ar_fire = top_->host_arvalid && top_->host_arready;
  const bool host_aw_fire = top_->host_awvalid && top_->host_awready;
  const bool host_w_fire = top_->host_wvalid && top_->host_wready;
  const bool host_r_fire = top_->host_rvalid && top_->host_rready;
  const bool host_b_fire = top_->host_bvalid && top_->host_bready;
  const uint8_t host_rid = top_->host_rid;
  const Beat host_rdata = get_beat(top_->host_rdata);
  const uint8_t host_rresp = top_->host_rresp;
  const bool host_rlast = top_->host_rlast != 0;
  const uint8_t host_bid = top_->host_bid;
  const uint8_t host_bresp = top_->host_bresp;

  MemoryRequests requests;
  requests.arvalid = top_->mem_arvalid != 0;
  requests.arid = top_->mem_arid;
  requests.araddr = top_->mem_araddr;
  requests.arlen = top_->mem_arlen;
  requests.arsize = top_->mem_arsize;
  requests.arburst = top_->mem_arburst;
  requests.awvalid = top_->mem_awvalid != 0;
  requests.awid = top_->mem_awid;
  requests.awaddr = top_->mem_awaddr;
  requests.awlen = top_->mem_awlen;
  requests.awsize = top_->mem_awsize;
  requests.awburst = top_->mem_awburst;
  requests.wvalid = top_->mem_wvalid != 0;
  requests.wdata = get_beat(top_->mem_wdata);
  requests.wstrb = top_->mem_wstrb;
  requests.wlast = top_->mem_wlast != 0;
  requests.rready = top_->mem_rready != 0;
  requests.bready = top_->mem_bready != 0;

  if (in_reset_) {
    // Before the first clock edge the random initial state has had no
    // falling reset edge to act on
    if (!power_up_) check_quiet_outputs("while rst_n is low");
    power_up_ = false;
  } else {
    check_host_outputs(cycle_ + 1);
    if (top_->key_ready) {
      key_ready_seen_ = true;
    } else if (key_ready_seen_) {
      fail("key_ready low after it rose");
      key_ready_seen_ = false;
    }
  }
  if (sample_hook) sample_hook();

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if (in_reset_) {
    drive_reset_inputs();
    return;
  }

  // Host: W before AW would break the AW-then-W rule, so AW is taken first,
  // and a write joins before a read of the same cycle
  if (host_aw_fire) {
    if (aw_wait_.empty() || !aw_offer_) {
      fail("host AW taken while the harness offered none");
    } else {
      HostRequest& request = requests_.at(aw_wait_.front());
      aw_wait_.pop_front();
      aw_offer_ = false;
      request.accept_cycle = cycle_;
      b_order_.push_back(request.serial);
      ++writes_out_;
      last_progress_ = cycle_;
    }
  }
  int write_join = -1;
  if (host_w_fire) {
    if (w_wait_.empty() || !w_offer_) {
      fail("host W beat taken while the harness offered none");
    } else {
      HostRequest& request = requests_.at(w_wait_.front());
      w_offer_ = false;
      if (request.accept_cycle == 0 || request.accept_cycle >= cycle_) {
        fail("host W beat %zu of %s taken %s its AW", w_beat_, request.str().c_str(),
             request.accept_cycle == 0 ? "before" : "in the cycle of");
      }
      if (w_beat_ == 0) request.first_w_cycle = cycle_;
      if (++w_beat_ == static_cast<size_t>(request.len) + 1) {
        request.last_w_cycle = cycle_;
        w_wait_.pop_front();
        w_beat_ = 0;
        write_join = request.serial;
      }
      last_progress_ = cycle_;
    }
  }
  if (write_join >= 0) join(requests_.at(write_join));
  if (host_ar_fire) {
    if (ar_wait_.empty() || !ar_offer_) {
      fail("host AR taken while the harness offered none");
    } else {
      HostRequest& request = requests_.at(ar_wait_.front());
      ar_wait_.pop_front();
      ar_offer_ = false;
      request.accept_cycle = cycle_;
      r_order_.push_back(request.serial);
      ++reads_out_;
      last_progress_ = cycle_;
      join(request);
    }
  }
  // A response offered after the zeroize took effect is SLVERR with zeros
  if (zeroize_window_ && host_r_fire && r_offered_ > zeroize_effect_cycle &&
      (host_rresp != kRespSlverr || !all_zero(host_rdata))) {
    fail("host R beat (id 0x%02x) offered in cycle %llu during a zeroize: %s %s, expected SLVERR and zeros", host_rid,
         static_cast<unsigned long long>(r_offered_), resp_name(host_rresp), hex(host_rdata.data(), 16).c_str());
  }
  if (zeroize_window_ && host_b_fire && b_offered_ > zeroize_effect_cycle && host_bresp != kRespSlverr) {
    fail("host B (id 0x%02x) offered in cycle %llu during a zeroize: %s, expected SLVERR", host_bid,
         static_cast<unsigned long long>(b_offered_), resp_name(host_bresp));
  }
  if (host_r_fire) on_r_beat(host_rid, host_rdata, host_rresp, host_rlast);
  if (host_b_fire) on_b(host_bid, host_bresp);

  // Key port, then register writes that take effect in this cycle
  if (key_fire) {
    if (key_loads_.empty() || !key_offer_) {
      fail("key write taken while the harness offered none");
    } else {
      KeyLoad load = key_loads_.front();
      key_loads_.pop_front();
      key_offer_ = false;
      load.accepted = true;
      load.accept_cycle = cycle_;
      on_key(load);
    }
  }
  if (pending_write_.valid && pending_write_.effect <= cycle_) {
    pending_write_.valid = false;
    apply_reg_write(pending_write_.address, pending_write_.data, pending_write_.effect);
  }
  if (!axi_external) axi_update(aw_fire, w_fire, b_fire, ar_fire, r_fire, rdata);

  memory_.sample(requests, cycle_);
  if (memory_.last_activity == cycle_) last_progress_ = cycle_;
  process_order();

  if (!idle() && cycle_ - last_progress_ > watchdog_cycles && !stopped_) {
    fail("watchdog: no host, register or memory progress for %llu cycles (%zu host bursts outstanding)",
         static_cast<unsigned long long>(watchdog_cycles), outstanding());
    stopped_ = true;
  }
  drive_inputs();
}

// A valid that was not taken keeps its payload
void Env::check_host_outputs(uint64_t cycle) {
  const HostOutputs& last = host_last_;
  HostOutputs now;
  now.rvalid = top_->host_rvalid != 0;
  now.rready = top_->host_rready != 0;
  now.rid = top_->host_rid;
  now.rdata = get_beat(top_->host_rdata);
  now.rresp = top_->host_rresp;
  now.rlast = top_->host_rlast != 0;
  now.bvalid = top_->host_bvalid != 0;
  now.bready = top_->host_bready != 0;
  now.bid = top_->host_bid;
  now.bresp = top_->host_bresp;
  const unsigned long long at = static_cast<unsigned long long>(cycle);
  if (last.rvalid && !last.rready &&
      (!now.rvalid || now.rid != last.rid || now.rdata != last.rdata || now.rresp != last.rresp ||
       now.rlast != last.rlast)) {
    fail("cycle %llu: host R beat changed or dropped before it was taken", at);
  }
  if (last.bvalid && !last.bready && (!now.bvalid || now.bid != last.bid || now.bresp != last.bresp)) {
    fail("cycle %llu: host B changed or dropped before it was taken", at);
  }
  if (now.rvalid && !(last.rvalid && !last.rready)) r_offered_ = cycle;
  if (now.bvalid && !(last.bvalid && !last.bready)) b_offered_ = cycle;
  if (now.rvalid && now.rresp == kRespExOkay) fail("cycle %llu: host R beat with EXOKAY", at);
  if (now.bvalid && now.bresp == kRespExOkay) fail("cycle %llu: host B with EXOKAY", at);
  host_last_ = now;
}

// ============================================================================
// Inputs
// ============================================================================

void Env::drive_reset_inputs() {
  // In reset every input toggles at random, and no port may take it
  top_->s_axil_awvalid = chance(0.5);
  top_->s_axil_awaddr = static_cast<uint16_t>(rng_()) & 0xfff;
  top_->s_axil_wvalid = chance(0.5);
  top_->s_axil_wdata = static_cast<uint32_t>(rng_());
  top_->s_axil_wstrb = 0xf;
  top_->s_axil_bready = chance(0.5);
  top_->s_axil_arvalid = chance(0.5);
  top_->s_axil_araddr = static_cast<uint16_t>(rng_()) & 0xfff;
  top_->s_axil_rready = chance(0.5);
  top_->key_valid = chance(0.5);
  top_->key_sel = static_cast<uint8_t>(rng_() & 3);
  top_->key_256 = chance(0.5);
  for (int word = 0; word < 8; ++word) top_->key_data[word] = static_cast<uint32_t>(rng_());
  top_->host_awvalid = chance(0.5);
  top_->host_awid = static_cast<uint8_t>(rng_());
  top_->host_awaddr = rng_() & ((uint64_t{1} << build_.haddr_bits()) - 1);
  top_->host_awlen = static_cast<uint8_t>(rng_() & 3);
  top_->host_awsize = 4;
  top_->host_awburst = kBurstIncr;
  top_->host_awlock = 0;
  top_->host_awcache = 0;
  top_->host_awprot = 0;
  top_->host_wvalid = chance(0.5);
  for (int word = 0; word < 4; ++word) top_->host_wdata[word] = static_cast<uint32_t>(rng_());
  top_->host_wstrb = static_cast<uint16_t>(rng_());
  top_->host_wlast = chance(0.5);
  top_->host_bready = chance(0.5);
  top_->host_arvalid = chance(0.5);
  top_->host_arid = static_cast<uint8_t>(rng_());
  top_->host_araddr = rng_() & ((uint64_t{1} << build_.haddr_bits()) - 1);
  top_->host_arlen = static_cast<uint8_t>(rng_() & 3);
  top_->host_arsize = 4;
  top_->host_arburst = kBurstIncr;
  top_->host_arlock = 0;
  top_->host_arcache = 0;
  top_->host_arprot = 0;
  top_->host_rready = chance(0.5);
  top_->mem_awready = chance(0.5);
  top_->mem_wready = chance(0.5);
  top_->mem_arready = chance(0.5);
  top_->mem_rvalid = chance(0.5);
  top_->mem_rid = static_cast<uint8_t>(rng_());
  for (int word = 0; word < 4; ++word) top_->mem_rdata[word] = static_cast<uint32_t>(rng_());
  top_->mem_rresp = 0;
  top_->mem_rlast = chance(0.5);
  top_->mem_bvalid = chance(0.5);
  top_->mem_bid = static_cast<uint8_t>(rng_());
  top_->mem_bresp = 0;
}

void Env::drive_inputs() {
  if (in_reset_) {
    drive_reset_inputs();
    return;
  }
  drive_keys();
  drive_host();

  const MemoryResponses& memory = memory_.drive(cycle_ + 1);
  top_->mem_arready = memory.arready;
  top_->mem_awready = memory.awready;
  top_->mem_wready = memory.wready;
  top_->mem_rvalid = memory.rvalid;
  top_->mem_rid = memory.rid;
  put_bytes(top_->mem_rdata, memory.rdata.data(), 16);
  top_->mem_rresp = memory.rresp;
  top_->mem_rlast = memory.rlast;
  top_->mem_bvalid = memory.bvalid;
  top_->mem_bid = memory.bid;
  top_->mem_bresp = memory.bresp;

  if (!axi_external) drive_axi();
  if (drive_hook) drive_hook();

  // A memory that waits for WVALID sees the wvalid these inputs give
  if (memory_.knobs.aw_waits_for_w) {
    top_->eval();
    top_->mem_awready = memory_.gate_awready(top_->mem_wvalid != 0);
  }
}

void Env::drive_keys() {
  if (!key_offer_ && !key_loads_.empty() && chance(key_valid)) key_offer_ = true;
  top_->key_valid = key_offer_;
  if (key_offer_) {
    const KeyLoad& load = key_loads_.front();
    uint8_t bytes[32] = {};
    std::memcpy(bytes, load.data.data(), std::min<size_t>(32, load.data.size()));
    // The unused half of a 128-bit key carries noise, which the block ignores
    if (load.data.size() <= 16) {
      for (int i = 16; i < 32; ++i) bytes[i] = static_cast<uint8_t>(rng_());
    }
    top_->key_sel = static_cast<uint8_t>(load.sel);
    top_->key_256 = load.k256;
    put_bytes(top_->key_data, bytes, 32);
  }
}

void Env::drive_host() {
  // AR
  if (!ar_offer_ && !ar_wait_.empty() && reads_out_ < static_cast<size_t>(host.max_reads) && chance(host.ar_valid)) {
    ar_offer_ = true;
  }
  top_->host_arvalid = ar_offer_;
  if (ar_offer_) {
    const HostRequest& request = requests_.at(ar_wait_.front());
    top_->host_arid = request.id;
    top_->host_araddr = request.address;
    top_->host_arlen = request.len;
    top_->host_arsize = request.size;
    top_->host_arburst = request.burst;
    top_->host_arlock = request.lock;
    top_->host_arcache = static_cast<uint8_t>(request.serial & 15);
    top_->host_arprot = static_cast<uint8_t>(request.serial & 7);
  }

  // AW
  if (!aw_offer_ && !aw_wait_.empty() && writes_out_ < static_cast<size_t>(host.max_writes) &&
      chance(host.aw_valid)) {
    aw_offer_ = true;
  }
  top_->host_awvalid = aw_offer_;
  if (aw_offer_) {
    const HostRequest& request = requests_.at(aw_wait_.front());
    top_->host_awid = request.id;
    top_->host_awaddr = request.address;
    top_->host_awlen = request.len;
    top_->host_awsize = request.size;
    top_->host_awburst = request.burst;
    top_->host_awlock = request.lock;
    top_->host_awcache = static_cast<uint8_t>(request.serial & 15);
    top_->host_awprot = static_cast<uint8_t>(request.serial & 7);
  }

  // W, in AW order
  if (!w_offer_ && !w_wait_.empty()) {
    const HostRequest& request = requests_.at(w_wait_.front());
    const bool aw_taken = request.accept_cycle != 0;
    if ((aw_taken || host.w_early) && chance(host.w_valid)) w_offer_ = true;
  }
  top_->host_wvalid = w_offer_;
  if (w_offer_) {
    const HostRequest& request = requests_.at(w_wait_.front());
    const HostBeat& beat = request.beats.at(w_beat_);
    put_bytes(top_->host_wdata, beat.data.data(), 16);
    top_->host_wstrb = beat.strobe;
    const bool last = w_beat_ == request.len;
    top_->host_wlast = request.wlast_wrong ? !last : last;
  }

  top_->host_rready = chance(host.r_ready);
  top_->host_bready = chance(host.b_ready);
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
  if (!run_until([&done] { return done; }, 20000) && !stopped_) {
    fail("register read of 0x%03x did not complete", address);
    stopped_ = true;
  }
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
  if (!run_until([&done] { return done; }, 20000) && !stopped_) {
    fail("register write of 0x%03x did not complete", address);
    stopped_ = true;
  }
}

void Env::drive_axi() {
  // While a zeroize runs STATE is read whenever the port is free, so its end
  // is known to within a cycle or two
  if (!axi_busy_ && axi_ops_.empty() && zeroize_window_) {
    AxiOp poll;
    poll.address = kRegState;
    poll.poll = true;
    axi_ops_.push_back(poll);
  }
  if (!axi_busy_ && !axi_ops_.empty()) {
    axi_current_ = axi_ops_.front();
    axi_ops_.pop_front();
    axi_busy_ = true;
    const int spread = axi_delay_max + 1;
    aw_delay_ = axi_delay_max > 0 && !axi_current_.poll ? static_cast<int>(rng_() % spread) : 0;
    w_delay_ = axi_delay_max > 0 && !axi_current_.poll ? static_cast<int>(rng_() % spread) : 0;
    if (axi_current_.write) {
      aw_pending_ = w_pending_ = true;
      b_pending_ = false;
      aw_cycle_ = w_cycle_ = 0;
    } else {
      ar_pending_ = true;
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
  top_->s_axil_bready = chance(axi_ready);
  top_->s_axil_rready = chance(axi_ready);
}

void Env::axi_update(bool aw_fire, bool w_fire, bool b_fire, bool ar_fire, bool r_fire, uint32_t rdata) {
  const bool write = axi_busy_ && axi_current_.write;
  const bool read = axi_busy_ && !axi_current_.write;
  if ((aw_fire || w_fire || b_fire) && !write) fail("AXI4-Lite write handshake without a write in progress");
  if ((ar_fire || r_fire) && !read) fail("AXI4-Lite read handshake without a read in progress");
  if (axi_busy_) last_progress_ = cycle_;

  if (write) {
    if (aw_fire) {
      aw_pending_ = false;
      aw_cycle_ = cycle_;
    }
    if (w_fire) {
      w_pending_ = false;
      w_cycle_ = cycle_;
    }
    // The write takes effect in the cycle after its address and data are both in
    if ((aw_fire || w_fire) && !aw_pending_ && !w_pending_) {
      note_reg_write(axi_current_.address, axi_current_.data, std::max(aw_cycle_, w_cycle_) + 1);
    }
    if (b_fire) {
      if (aw_pending_ || w_pending_) fail("AXI4-Lite write response before the address and data were both taken");
      axi_busy_ = false;
      if (axi_current_.done) axi_current_.done(0);
    }
  }
  if (read) {
    if (ar_fire) {
      ar_pending_ = false;
      r_pending_ = true;
      ar_cycle_ = cycle_;
    }
    if (r_fire) {
      if (!r_pending_) fail("AXI4-Lite read data before the read address was taken");
      r_pending_ = false;
      axi_busy_ = false;
      note_reg_read(axi_current_.address, rdata, ar_cycle_);
      if (axi_current_.done) axi_current_.done(rdata);
    }
  }
}

void Env::note_reg_write(uint32_t address, uint32_t data, uint64_t effect_cycle) {
  if (effect_cycle > cycle_) {
    if (pending_write_.valid) apply_reg_write(pending_write_.address, pending_write_.data, pending_write_.effect);
    pending_write_.valid = true;
    pending_write_.address = address;
    pending_write_.data = data;
    pending_write_.effect = effect_cycle;
    return;
  }
  apply_reg_write(address, data, effect_cycle);
}

// STATE reads close the INIT and zeroize windows and tell the model of a lock
void Env::note_reg_read(uint32_t address, uint32_t value, uint64_t ar_cycle) {
  if (trace) note("register 0x%03x read 0x%08x", address & 0xffc, value);
  if ((address & 0xffc) != kRegState) return;
  const uint32_t state = value & 7;
  const bool zeroizing = (value & 8) != 0;
  if (zeroize_window_ && zeroizing) zeroize_last_busy_ = std::max(zeroize_last_busy_, ar_cycle);
  if (zeroize_window_ && state == kStateOff && !zeroizing) {
    end_zeroize(ar_cycle);
    return;
  }
  if (init_window_ && (state == kStateReady || state == kStateLocked)) {
    init_window_ = false;
    init_cycles_ = cycle_ - init_start_cycle_;
    if (state == kStateReady) {
      image_.end_init();
    } else {
      image_.stop();
    }
  }
  if (!zeroizing && (state == kStateLocked || state == kStateOff)) {
    if (state == kStateLocked) memory_quiet_from_ = std::min(memory_quiet_from_, ar_cycle);
    Event event;
    event.type = Event::kSettled;
    event.cycle = cycle_;
    push_event(event);
  }
}

void Env::apply_reg_write(uint32_t address, uint32_t data, uint64_t effect) {
  const uint32_t offset = address & 0xffc;
  if (trace) {
    note("register 0x%03x written 0x%08x, in effect from cycle %llu", offset, data,
         static_cast<unsigned long long>(effect));
  }
  Event event;
  event.type = Event::kRegWrite;
  event.address = offset;
  event.data = data;
  event.cycle = effect;
  if (offset == kRegCmd && (data & kCmdFlush)) {
    for (int serial : b_order_) {
      const HostRequest& request = requests_.at(serial);
      if (request.join_cycle == 0 && request.accept_cycle < effect) event.flush_waits.push_back(serial);
    }
  }
  if (zeroize_window_) {
    event.deferred = true;
    push_event(event);
    return;
  }
  if (offset == kRegCmd && (data & kCmdZeroize)) {
    start_zeroize(data, effect);
    return;
  }
  decide_reg_write(offset, data, effect);
  push_event(event);
}

// The harness's own view of a register write: configuration and INIT
void Env::decide_reg_write(uint32_t offset, uint32_t data, uint64_t effect) {
  // Configuration, as the block stores it in OFF
  if (state_off_) {
    switch (offset) {
      case kRegDataBaseLo:
        config_.data_base = (config_.data_base & ~uint64_t{0xffffffff}) | (data & 0xfffff000u);
        break;
      case kRegDataBaseHi:
        config_.data_base = (config_.data_base & 0xffffffffu) | static_cast<uint64_t>(data & 0xff) << 32;
        break;
      case kRegMetaBaseLo:
        config_.meta_base = (config_.meta_base & ~uint64_t{0xffffffff}) | (data & 0xfffff000u);
        break;
      case kRegMetaBaseHi:
        config_.meta_base = (config_.meta_base & 0xffffffffu) | static_cast<uint64_t>(data & 0xff) << 32;
        break;
      case kRegLinesLog:
        config_.lines_log = static_cast<int>(data & 31);
        break;
      case kRegLockOnFail:
        lock_on_fail_ = (data & 1) != 0;
        break;
      default:
        break;
    }
  }

  // INIT is decided here by the harness's own rules, ahead of the model, so
  // the first node writes are checked. The model's decision must agree.
  if (offset == kRegCmd && (data & kCmdInit)) {
    init_expected_ = init_acceptable();
    if (init_expected_) {
      layout_ = config_;
      init_window_ = true;
      init_start_cycle_ = effect;
      memory_quiet_from_ = ~uint64_t{0};
      state_off_ = false;
      std::fill(std::begin(key_loaded_), std::end(key_loaded_), false);
      image_.begin_init(keys_, layout_);
    }
  }
}

void Env::push_event(const Event& event) {
  order_.push_back(event);
  process_order();
}

bool Env::init_acceptable() const {
  if (!state_off_ || zeroize_window_) return false;
  for (bool loaded : key_loaded_) {
    if (!loaded) return false;
  }
  if (key_size_[0] != key_size_[1] || key_size_[0] != key_size_[2]) return false;
  const size_t length = key_size_[0] ? 32 : 16;
  if (keys_.k1.size() < length || keys_.k2.size() < length) return false;
  if (std::equal(keys_.k1.begin(), keys_.k1.begin() + length, keys_.k2.begin())) return false;
  if (config_.lines_log < 9 || config_.lines_log > build_.max_lines_log) return false;
  const uint64_t limit = uint64_t{1} << 40;
  const uint64_t data_end = config_.data_base + 64 * config_.lines();
  const uint64_t meta_end = config_.meta_end();
  if (data_end > limit || meta_end > limit) return false;
  return data_end <= config_.meta_base || meta_end <= config_.data_base;
}

// ============================================================================
// Keys and commands
// ============================================================================

void Env::key_queue(int sel, bool k256, const Bytes& data) {
  KeyLoad load;
  load.sel = sel;
  load.k256 = k256;
  load.data = data;
  key_loads_.push_back(load);
}

void Env::load_key(int sel, bool k256, const Bytes& data) {
  key_queue(sel, k256, data);
  if (!run_until([this] { return key_loads_.empty(); }, 10000)) fail("key write was not taken");
}

void Env::on_key(const KeyLoad& load) {
  last_progress_ = cycle_;
  if (trace) note("key write sel %d%s taken", load.sel, load.k256 ? " (256)" : "");
  // A key is stored only in OFF, and one in the cycle of a ZEROIZE is cleared
  Event event;
  event.type = Event::kKey;
  event.key = load;
  event.cycle = load.accept_cycle;
  if (zeroize_window_) {
    event.deferred = true;
  } else if (!(pending_write_.valid && pending_write_.effect == cycle_ && (pending_write_.address & 0xffc) == kRegCmd &&
               (pending_write_.data & kCmdZeroize))) {
    store_key(load);
  }
  // A key and a register write taking effect in one cycle: the key goes first
  auto position = order_.end();
  while (position != order_.begin()) {
    auto before = std::prev(position);
    if (before->type != Event::kRegWrite || before->cycle < load.accept_cycle) break;
    position = before;
  }
  order_.insert(position, event);
  process_order();
}

void Env::store_key(const KeyLoad& load) {
  if (state_off_ && !zeroize_window_) {
    const size_t length = load.sel == kKeyNonce ? 16 : (load.k256 ? 32 : 16);
    const Bytes bytes(load.data.begin(), load.data.begin() + static_cast<long>(std::min(length, load.data.size())));
    switch (load.sel) {
      case kKeyK1:
        keys_.k1 = bytes;
        keys_.k256 = load.k256;
        break;
      case kKeyK2:
        keys_.k2 = bytes;
        break;
      case kKeyK3:
        keys_.k3 = bytes;
        break;
      default:
        keys_.nonce = bytes;
        break;
    }
    key_loaded_[load.sel] = true;
    if (load.sel != kKeyNonce) key_size_[load.sel] = load.k256;
  }
}

void Env::load_keys(const KeySet& keys) {
  key_queue(kKeyK1, keys.k256, keys.k1);
  key_queue(kKeyK2, keys.k256, keys.k2);
  key_queue(kKeyK3, keys.k256, keys.k3);
  key_queue(kKeyNonce, false, keys.nonce);
  if (!run_until([this] { return key_loads_.empty(); }, 10000)) fail("key writes were not taken");
}

KeySet Env::random_keys(bool k256) {
  KeySet keys;
  keys.k256 = k256;
  const size_t length = k256 ? 32 : 16;
  keys.k1 = random_bytes(rng_, length);
  do {
    keys.k2 = random_bytes(rng_, length);
  } while (keys.k2 == keys.k1);
  keys.k3 = random_bytes(rng_, length);
  keys.nonce = random_nonce();
  return keys;
}

Bytes Env::random_nonce() { return random_bytes(rng_, 16); }

void Env::configure(const Layout& layout, bool lock_on_fail) {
  reg_write(kRegDataBaseLo, static_cast<uint32_t>(layout.data_base) & 0xfffff000u);
  reg_write(kRegDataBaseHi, static_cast<uint32_t>(layout.data_base >> 32) & 0xff);
  reg_write(kRegMetaBaseLo, static_cast<uint32_t>(layout.meta_base) & 0xfffff000u);
  reg_write(kRegMetaBaseHi, static_cast<uint32_t>(layout.meta_base >> 32) & 0xff);
  reg_write(kRegLinesLog, static_cast<uint32_t>(layout.lines_log));
  reg_write(kRegLockOnFail, lock_on_fail ? 1 : 0);
}

bool Env::wait_state(uint32_t state, uint64_t max_cycles) {
  const uint64_t end = cycle_ + max_cycles;
  while (cycle_ < end && !stopped_) {
    if ((reg_read(kRegState) & 7) == state) return true;
    run_cycles(16);
  }
  return false;
}

bool Env::init(uint64_t max_cycles) {
  reg_write(kRegCmd, kCmdInit);
  const uint64_t end = cycle_ + max_cycles;
  while (cycle_ < end && !stopped_) {
    const uint32_t value = reg_read(kRegState);
    const uint32_t state = value & 7;
    if (state == kStateReady) return true;
    if (state == kStateOff || state == kStateLocked) return false;
    run_cycles(64);
  }
  fail("INIT did not end within %llu cycles", static_cast<unsigned long long>(max_cycles));
  return false;
}

bool Env::start(const Layout& layout, bool k256, bool lock_on_fail) {
  keys_ = random_keys(k256);
  load_keys(keys_);
  configure(layout, lock_on_fail);
  const bool ready = init();
  if (!ready) fail("INIT with fresh keys and a valid configuration did not reach READY");
  return ready;
}

bool Env::flush(uint64_t max_cycles) {
  reg_write(kRegCmd, kCmdFlush);
  if (!wait_state(kStateReady, max_cycles)) {
    fail("FLUSH did not return to READY within %llu cycles", static_cast<unsigned long long>(max_cycles));
    return false;
  }
  return run_until([this] { return order_.empty(); }, 100000);
}

uint32_t Env::flush_to_end(uint64_t max_cycles) {
  reg_write(kRegCmd, kCmdFlush);
  const uint64_t end = cycle_ + max_cycles;
  while (cycle_ < end && !stopped_) {
    const uint32_t state = reg_read(kRegState) & 7;
    if (state != kStateFlush) {
      run_until([this] { return order_.empty(); }, 100000);
      return state;
    }
    run_cycles(16);
  }
  fail("FLUSH did not end within %llu cycles", static_cast<unsigned long long>(max_cycles));
  return kStateFlush;
}

void Env::zeroize(bool wait) {
  reg_write(kRegCmd, kCmdZeroize);
  if (!wait) return;
  const uint64_t end = cycle_ + 100000;
  while (cycle_ < end && !stopped_) {
    const uint32_t value = reg_read(kRegState);
    if ((value & 7) == kStateOff && !(value & 8)) return;
  }
  fail("zeroize did not reach OFF");
}

// Bursts answered in full by the cycle the zeroize takes effect, and the key
// and register writes before it, reach the model ahead of the command. The
// ports act on the zeroize from the next cycle. The rest follow it in join
// order, and the model judges them against its state before the zeroize.
void Env::start_zeroize(uint32_t data, uint64_t effect) {
  zeroize_effect_cycle = effect;
  zeroize_last_busy_ = effect;
  zeroize_end_first_ = zeroize_end_last_ = 0;
  std::deque<Event> rest;
  for (const Event& event : order_) {
    if (event.type != Event::kRequest) {
      if (event.cycle > effect) {
        Event later = event;
        later.deferred = true;
        later.side = Event::kUnknown;
        rest.push_back(later);
      } else {
        model_event(event);
      }
      continue;
    }
    HostRequest& request = requests_.at(event.serial);
    if (request.done && request.done_cycle <= effect) {
      if (request.judged) {
        judge_override(request);
      } else if (request.outside_model) {
        judge_outside(request);
      } else {
        model_request(request);
      }
      continue;
    }
    rest.push_back(event);
  }
  order_ = rest;
  init_window_ = false;
  model_.reg_write(kRegCmd, data);
  zeroize_window_ = true;
  // The memory port loads an address a cycle before it offers it, so one
  // loaded in the effect cycle is still offered in the next
  memory_quiet_from_ = std::min(memory_quiet_from_, effect + 2);
  std::fill(std::begin(key_loaded_), std::end(key_loaded_), false);
  image_.stop();
  process_order();
}

// STATE read OFF with its address taken in ar_cycle. The zeroize ended between
// the last read that showed it and this one. Bursts, keys and register writes
// of the cycles before are judged as during the zeroize, those from ar_cycle
// on as after it, and those in between cannot be placed.
void Env::end_zeroize(uint64_t ar_cycle) {
  uint64_t first = std::max(zeroize_last_busy_, zeroize_effect_cycle) + 1;
  uint64_t last = std::max(first, ar_cycle);
  if (zeroize_end_hint_ >= first && zeroize_end_hint_ <= last) first = last = zeroize_end_hint_;
  zeroize_end_hint_ = 0;
  zeroize_end_first_ = first;
  zeroize_end_last_ = last;
  zeroize_window_ = false;
  state_off_ = true;

  auto decided = [this](const Event& event) {
    return event.type == Event::kRequest ? requests_.at(event.serial).accept_cycle : event.cycle;
  };
  auto position = std::find_if(order_.begin(), order_.end(), [&](const Event& event) { return decided(event) >= last; });
  Event settled;
  settled.type = Event::kSettled;
  settled.cycle = last;
  position = order_.insert(position, settled);
  bool after = false;
  for (auto it = order_.begin(); it != order_.end(); ++it) {
    if (it == position) {
      after = true;
      continue;
    }
    const uint64_t cycle = decided(*it);
    if (it->type == Event::kRequest) {
      judge_zeroize_side(requests_.at(it->serial), after);
    } else if (it->deferred) {
      it->side = cycle < first ? Event::kDuring : (cycle < last ? Event::kUnsure : Event::kAfter);
    }
  }
  if (trace) {
    note("zeroize of cycle %llu ended in cycles %llu to %llu", static_cast<unsigned long long>(zeroize_effect_cycle),
         static_cast<unsigned long long>(first), static_cast<unsigned long long>(last));
  }
  process_order();
}

// A burst accepted after the zeroize took effect, or placed after its end in
// the model's order though accepted before it, is answered SLVERR with zeros
// and no error. One accepted where the end cannot be placed may log STATE.
void Env::judge_zeroize_side(HostRequest& request, bool after_end_event) {
  if (request.judged || zeroize_end_last_ == 0 || request.accept_cycle >= zeroize_end_last_) return;
  if (!after_end_event && request.accept_cycle <= zeroize_effect_cycle) return;
  request.judged = true;
  request.judged_error = 0;
  request.judged_irq = 0;
  request.judged_maybe_state = request.accept_cycle >= zeroize_end_first_;
}

bool Env::waits_for_zeroize_end(const Event& event) const {
  if (!zeroize_window_) return false;
  if (event.type == Event::kRequest) return requests_.at(event.serial).accept_cycle > zeroize_effect_cycle;
  return event.deferred;
}

// A key or register write that arrived while the zeroize ran, now placed
void Env::model_deferred(const Event& event) {
  const char* what = event.type == Event::kKey ? "key write" : "register write";
  if (event.side == Event::kUnsure) {
    fail("%s in cycle %llu, where the zeroize may have ended (cycles %llu to %llu), cannot be judged", what,
         static_cast<unsigned long long>(event.cycle), static_cast<unsigned long long>(zeroize_end_first_),
         static_cast<unsigned long long>(zeroize_end_last_));
  }
  if (event.side != Event::kAfter) {
    // Keys are refused by the model itself, configuration is ignored
    if (event.type == Event::kRegWrite && event.address >= kRegDataBaseLo && event.address <= kRegLockOnFail) return;
    if (event.type == Event::kRegWrite && event.address == kRegCmd && (event.data & kCmdInit)) init_expected_ = false;
    model_event(event);
    return;
  }
  if (event.type == Event::kKey) {
    store_key(event.key);
    model_event(event);
    return;
  }
  if (event.address == kRegCmd && (event.data & kCmdZeroize)) {
    start_zeroize(event.data, event.cycle);
    return;
  }
  decide_reg_write(event.address, event.data, event.cycle);
  model_event(event);
}

// ============================================================================
// Host traffic
// ============================================================================

int Env::submit(const HostRequest& request) {
  HostRequest copy = request;
  copy.serial = next_serial_++;
  copy.submit_cycle = cycle_;
  if (copy.write && copy.beats.size() != static_cast<size_t>(copy.len) + 1) {
    fail("test error: write with %zu beats for len %u", copy.beats.size(), copy.len);
  }
  requests_[copy.serial] = copy;
  if (copy.write) {
    aw_wait_.push_back(copy.serial);
    w_wait_.push_back(copy.serial);
  } else {
    ar_wait_.push_back(copy.serial);
  }
  return copy.serial;
}

int Env::read(uint8_t id, uint64_t address, int len, int size, int burst) {
  HostRequest request;
  request.id = id;
  request.address = address;
  request.len = static_cast<uint8_t>(len);
  request.size = static_cast<uint8_t>(size);
  request.burst = static_cast<uint8_t>(burst);
  return submit(request);
}

int Env::write(uint8_t id, uint64_t address, const std::vector<HostBeat>& beats, int size, int burst) {
  HostRequest request;
  request.write = true;
  request.id = id;
  request.address = address;
  request.len = static_cast<uint8_t>(beats.size() - 1);
  request.size = static_cast<uint8_t>(size);
  request.burst = static_cast<uint8_t>(burst);
  request.beats = beats;
  return submit(request);
}

int Env::write_line(uint8_t id, uint64_t line, const uint8_t* bytes) {
  std::vector<HostBeat> beats(4);
  for (int beat = 0; beat < 4; ++beat) {
    std::memcpy(beats[beat].data.data(), bytes + 16 * beat, 16);
    beats[beat].strobe = 0xffff;
  }
  return write(id, 64 * line, beats);
}

int Env::write_random_line(uint8_t id, uint64_t line) {
  const Bytes bytes = random_bytes(rng_, 64);
  return write_line(id, line, bytes.data());
}

void Env::join(HostRequest& request) {
  request.join_cycle = cycle_;
  if (init_window_) request.outside_model = true;
  // A write accepted before the end of a zeroize placed already
  if (!zeroize_window_) judge_zeroize_side(request, true);
  Event event;
  event.type = Event::kRequest;
  event.serial = request.serial;
  event.cycle = cycle_;

  // A write whose AW came before a FLUSH command is served before the flush
  auto position = order_.end();
  for (auto it = order_.begin(); it != order_.end(); ++it) {
    if (it->type == Event::kRegWrite &&
        std::find(it->flush_waits.begin(), it->flush_waits.end(), request.serial) != it->flush_waits.end()) {
      position = it;
      break;
    }
  }
  order_.insert(position, event);
  if (trace) note("join %s", request.str().c_str());
}

void Env::on_r_beat(uint8_t id, const Beat& data, uint8_t resp, bool last) {
  last_progress_ = cycle_;
  if (r_order_.empty()) {
    fail("host R beat (id 0x%02x) with no read outstanding", id);
    return;
  }
  HostRequest& request = requests_.at(r_order_.front());
  const size_t index = request.got_beats.size();
  if (id != request.id) {
    fail("host R beat %zu of %s carries id 0x%02x, reads are answered in AR order", index, request.str().c_str(), id);
  }
  const bool expect_last = index == request.len;
  if (last != expect_last) fail("host R beat %zu of %s with rlast %d", index, request.str().c_str(), last ? 1 : 0);
  if (index == 0) request.first_r_cycle = cycle_;
  ReadBeat beat;
  beat.data = data;
  beat.resp = resp;
  request.got_beats.push_back(beat);
  request.beat_cycles.push_back(cycle_);
  if (!expect_last) return;
  request.done = true;
  request.done_cycle = cycle_;
  r_order_.pop_front();
  --reads_out_;
  ++reads_answered;
  bytes_read += static_cast<uint64_t>(request.len + 1) << request.size;
  if (trace) note("R done %s resp %s", request.str().c_str(), resp_name(resp));
}

void Env::on_b(uint8_t id, uint8_t resp) {
  last_progress_ = cycle_;
  if (b_order_.empty()) {
    fail("host B (id 0x%02x) with no write outstanding", id);
    return;
  }
  HostRequest& request = requests_.at(b_order_.front());
  if (request.join_cycle == 0) fail("host B of %s before its last W beat", request.str().c_str());
  if (id != request.id) fail("host B of %s carries id 0x%02x, writes are answered in AW order", request.str().c_str(), id);
  request.got_resp = resp;
  request.done = true;
  request.done_cycle = cycle_;
  b_order_.pop_front();
  --writes_out_;
  ++writes_answered;
  bytes_written += static_cast<uint64_t>(request.len + 1) << request.size;
  if (trace) note("B %s resp %s", request.str().c_str(), resp_name(resp));
}

// ============================================================================
// Model order
// ============================================================================

void Env::process_order() {
  while (!order_.empty()) {
    const Event& event = order_.front();
    if (waits_for_zeroize_end(event)) return;
    if (event.type == Event::kRequest) {
      HostRequest& request = requests_.at(event.serial);
      if (!request.done) return;
      if (request.judged) {
        judge_override(request);
      } else if (request.outside_model) {
        judge_outside(request);
      } else {
        model_request(request);
      }
    } else {
      // A FLUSH waits for the writes whose AW came before it to join
      for (int serial : event.flush_waits) {
        if (requests_.at(serial).join_cycle == 0 && !requests_.at(serial).dropped) return;
      }
      const Event copy = event;
      order_.pop_front();
      if (copy.deferred) {
        model_deferred(copy);
      } else {
        model_event(copy);
      }
      continue;
    }
    order_.pop_front();
  }
}

void Env::model_event(const Event& event) {
  switch (event.type) {
    case Event::kKey: {
      uint8_t bytes[32] = {};
      std::memcpy(bytes, event.key.data.data(), std::min<size_t>(32, event.key.data.size()));
      model_.key(event.key.sel, event.key.k256, bytes);
      break;
    }
    case Event::kRegWrite: {
      const bool init = event.address == kRegCmd && (event.data & kCmdInit) && !(event.data & kCmdZeroize);
      const int before = model_.state();
      if (event.address == kRegLockOnFail && before == mec::ST_OFF) lock_on_fail_ = event.data & 1;
      model_.reg_write(event.address, event.data);
      if (init) {
        const bool accepted = before == mec::ST_OFF && model_.state() != mec::ST_OFF;
        if (accepted != init_expected_) {
          fail("INIT %s by the model and %s by the harness's rules", accepted ? "accepted" : "refused",
               init_expected_ ? "accepted" : "refused");
        }
        if (accepted) {
          shadow_.clear();
          zeroize_effect_cycle = 0;
          extra_reads_ = extra_writes_ = 0;
        }
      }
      break;
    }
    case Event::kSettled:
      model_.note_settled();
      break;
    default:
      break;
  }
}

void Env::model_request(HostRequest& request) {
  request.modelled = true;
  ++responses_checked;
  const mec::Request model_request = request.model_request();
  if (!request.write) {
    std::vector<mec::ReadBeat> observed;
    for (const ReadBeat& beat : request.got_beats) {
      mec::ReadBeat model_beat;
      std::memcpy(model_beat.data.data(), beat.data.data(), 16);
      model_beat.resp = beat.resp;
      observed.push_back(model_beat);
    }
    const mec::ReadResult result = model_.read(model_request, &observed);
    request.expect_error = result.error.code;
    request.expect_beats.clear();
    for (const mec::ReadBeat& beat : result.beats) {
      ReadBeat expect;
      std::memcpy(expect.data.data(), beat.data.data(), 16);
      expect.resp = beat.resp;
      request.expect_beats.push_back(expect);
    }
    beats_checked += request.got_beats.size();
    bool same = result.matched && request.expect_beats.size() == request.got_beats.size();
    size_t differ = 0;
    for (; same && differ < request.got_beats.size(); ++differ) {
      if (request.got_beats[differ].resp != request.expect_beats[differ].resp ||
          request.got_beats[differ].data != request.expect_beats[differ].data) {
        same = false;
        break;
      }
    }
    if (!same) {
      const size_t shown = std::min(differ, request.got_beats.size() - 1);
      const ReadBeat& got = request.got_beats[shown];
      const ReadBeat expect = shown < request.expect_beats.size() ? request.expect_beats[shown] : ReadBeat{};
      fail("%s joined @%llu, answered @%llu: beat %zu %s %s, model %s %s (error %s%s)", request.str().c_str(),
           static_cast<unsigned long long>(request.join_cycle), static_cast<unsigned long long>(request.done_cycle),
           shown, resp_name(got.resp), hex(got.data.data(), 16).c_str(), resp_name(expect.resp),
           hex(expect.data.data(), 16).c_str(), err_name(result.error.code),
           result.matched ? "" : ", no outcome of the model matches");
    }
    return;
  }

  std::vector<mec::WriteBeat> beats;
  for (const HostBeat& beat : request.beats) {
    mec::WriteBeat model_beat;
    std::memcpy(model_beat.data.data(), beat.data.data(), 16);
    model_beat.strb = beat.strobe;
    beats.push_back(model_beat);
  }
  const uint8_t observed = request.got_resp;
  const mec::WriteResult result = model_.write(model_request, beats, &observed);
  request.expect_resp = result.resp;
  request.expect_error = result.error.code;
  if (!result.matched || result.resp != request.got_resp) {
    fail("%s joined @%llu, answered @%llu: B %s, model %s (error %s%s)", request.str().c_str(),
         static_cast<unsigned long long>(request.join_cycle), static_cast<unsigned long long>(request.done_cycle),
         resp_name(request.got_resp), resp_name(result.resp), err_name(result.error.code),
         result.matched ? "" : ", no outcome of the model matches");
    return;
  }

  // The plaintext a flushed image must decrypt to
  if (request.got_resp == kRespOkay && burst_valid(request.address, request.len, request.size, request.burst)) {
    const uint64_t line = request.address / 64;
    auto found = shadow_.find(line);
    LineBytes bytes{};
    if (found != shadow_.end()) bytes = found->second;
    const std::vector<BeatPlace> places =
        burst_places(request.address, request.len, request.size, request.burst);
    for (size_t n = 0; n < places.size() && n < request.beats.size(); ++n) {
      const uint64_t block = (places[n].address % 64) / 16;
      const uint16_t written = places[n].lanes & request.beats[n].strobe;
      for (int lane = 0; lane < 16; ++lane) {
        if (written >> lane & 1) bytes[16 * block + lane] = request.beats[n].data[lane];
      }
    }
    shadow_[line] = bytes;
  }
}

// Bursts joined while INIT runs are answered SLVERR with zeros and log
// STATE. The model has run INIT to its end, so the harness judges them.
void Env::judge_outside(HostRequest& request) {
  request.modelled = true;
  ++responses_checked;
  if (!request.write) {
    ++extra_reads_;
    for (size_t n = 0; n < request.got_beats.size(); ++n) {
      const ReadBeat& got = request.got_beats[n];
      if (got.resp != kRespSlverr || !all_zero(got.data)) {
        fail("%s beat %zu during INIT: %s %s, expected SLVERR and zeros", request.str().c_str(), n,
             resp_name(got.resp), hex(got.data.data(), 16).c_str());
      }
    }
  } else {
    ++extra_writes_;
    if (request.got_resp != kRespSlverr) {
      fail("%s B %s during INIT, expected SLVERR", request.str().c_str(), resp_name(request.got_resp));
    }
  }
  ++extra_errors_[kErrState];
}

void Env::judge_override(HostRequest& request) {
  request.modelled = true;
  ++responses_checked;
  bool ok = true;
  if (!request.write) {
    ++extra_reads_;
    for (const ReadBeat& beat : request.got_beats) ok = ok && beat.resp == kRespSlverr && all_zero(beat.data);
  } else {
    ++extra_writes_;
    ok = request.got_resp == kRespSlverr;
  }
  if (!ok) {
    const ReadBeat first = request.got_beats.empty() ? ReadBeat{} : request.got_beats[0];
    fail("%s answered %s %s, expected SLVERR with zeros and %s", request.str().c_str(),
         resp_name(request.write ? request.got_resp : first.resp), request.write ? "" : hex(first.data.data(), 16).c_str(),
         err_name(request.judged_error));
  }
  if (request.judged_error > 0 && request.judged_error < 10) ++extra_errors_[request.judged_error];
  if (request.judged_maybe_state) ++extra_state_maybe_;
  extra_irq_ |= request.judged_irq;
}

// ============================================================================
// Attacker and memory errors
// ============================================================================

void Env::poke(uint64_t address, const uint8_t* bytes, size_t length) {
  memory_.image.write(address, bytes, length);
  model_.poke(address, bytes, length);
}

void Env::flip_bit(uint64_t address, int bit) {
  uint8_t byte = 0;
  memory_.image.read(address, &byte, 1);
  byte ^= static_cast<uint8_t>(1u << (bit & 7));
  poke(address, &byte, 1);
}

void Env::swap(uint64_t first, uint64_t second, size_t length) {
  Bytes a(length);
  Bytes b(length);
  memory_.image.read(first, a.data(), length);
  memory_.image.read(second, b.data(), length);
  poke(first, b.data(), length);
  poke(second, a.data(), length);
}

void Env::apply_patch(const mec::Patch& patch) {
  for (const auto& piece : patch) {
    for (int byte = 0; byte < 64; ++byte) {
      if (piece.second.known >> byte & 1) memory_.image.write(piece.first + byte, &piece.second.bytes[byte], 1);
    }
  }
}

bool Env::plant_line_counter(uint64_t line, uint64_t counter, const LineBytes& plaintext) {
  mec::Line bytes;
  std::memcpy(bytes.data(), plaintext.data(), 64);
  const mec::Patch patch = model_.forge_line_counter(line, counter, bytes);
  if (patch.empty()) {
    fail("test error: the model built no image for line %llu", static_cast<unsigned long long>(line));
    return false;
  }
  apply_patch(patch);
  image_.set_line_count(line, counter);
  shadow_[line] = plaintext;
  return true;
}

bool Env::plant_parent_counter(int level, uint64_t node, uint64_t counter) {
  const mec::Patch patch = model_.forge_parent_counter(mec::NodeId{level, node}, counter);
  if (patch.empty()) {
    fail("test error: the model built no image for node %llu of level %d", static_cast<unsigned long long>(node),
         level);
    return false;
  }
  apply_patch(patch);
  image_.set_node_count(level, node, counter);
  return true;
}

void Env::arm_fault(int kind, bool write, uint64_t address, bool persistent, uint8_t resp) {
  MemoryFault fault;
  fault.write = write;
  fault.kind = kind;
  fault.first = address;
  fault.last = address + (kind == kKindMac ? 15 : 63);
  fault.count = persistent ? 1 << 30 : 1;
  fault.resp = resp;
  memory_.inject(fault);
  mec::MemFault model_fault;
  model_fault.kind = kind;
  model_fault.write = write;
  model_fault.addr = address;
  model_fault.persistent = persistent;
  model_.arm_fault(model_fault);
}

void Env::clear_faults() {
  memory_.clear_faults();
  model_.clear_faults();
}

// ============================================================================
// Checks
// ============================================================================

bool Env::check_image() {
  if (!run_until([this] { return idle(); }, 200000)) {
    fail("image check: traffic did not settle");
    return false;
  }
  const int before = errors_;
  const auto read_memory = [this](uint64_t address, uint8_t out[64]) { memory_.image.read(address, out, 64); };
  const std::vector<mec::Mismatch> mismatches = model_.check_image(read_memory);
  for (size_t i = 0; i < mismatches.size() && i < 20; ++i) {
    fail("image against the model at 0x%010llx: %s", static_cast<unsigned long long>(mismatches[i].addr),
         mismatches[i].what.c_str());
  }
  if (mismatches.size() > 20) fail("image against the model: %zu mismatches in all", mismatches.size());

  std::string summary;
  image_.check_image(
      [this](uint64_t address, uint8_t* bytes, size_t length) { memory_.image.read(address, bytes, length); },
      [this](uint64_t line, uint8_t* bytes) {
        const auto found = shadow_.find(line);
        if (found == shadow_.end()) return false;
        std::memcpy(bytes, found->second.data(), 64);
        return true;
      },
      summary);

  // Line counters three ways: counted writes, the model, the shadow
  uint64_t lines = 0;
  for (const auto& entry : shadow_) {
    const uint64_t counted = image_.line_count(entry.first);
    const uint64_t modelled = model_.line_counter(entry.first);
    if (counted != modelled) {
      fail("line %llu was written %llu times at the memory port, the model counts %llu",
           static_cast<unsigned long long>(entry.first), static_cast<unsigned long long>(counted),
           static_cast<unsigned long long>(modelled));
    }
    ++lines;
  }
  note("image check: %s; %zu model mismatches; %llu lines in the plaintext shadow", summary.c_str(),
       mismatches.size(), static_cast<unsigned long long>(lines));
  return errors_ == before;
}

void Env::check_registers() {
  if (!run_until([this] { return idle(); }, 200000)) {
    fail("register check: traffic did not settle");
    return;
  }
  uint32_t extra_total = 0;
  for (int code = 1; code <= 9; ++code) extra_total += extra_errors_[code];

  struct Item {
    uint32_t address;
    const char* name;
  };
  std::vector<Item> items = {{kRegId, "ID"},
                             {kRegBuild, "BUILD"},
                             {kRegZeroizeBound, "ZEROIZE_BOUND"},
                             {kRegState, "STATE"},
                             {kRegDecerrCount, "DECERR_COUNT"},
                             {kRegCntReads, "CNT_READS"},
                             {kRegCntWrites, "CNT_WRITES"},
                             {kRegIrqEnable, "IRQ_ENABLE"},
                             {kRegIrqStatus, "IRQ_STATUS"},
                             {kRegLinesLog, "LINES_LOG"},
                             {kRegLockOnFail, "LOCK_ON_FAIL"},
                             {kRegCmd, "CMD"}};
  if (extra_total == 0 && extra_state_maybe_ == 0) {
    items.push_back({kRegErrCode, "ERR_CODE"});
    items.push_back({kRegErrIndex, "ERR_INDEX"});
    items.push_back({kRegErrLevel, "ERR_LEVEL"});
  }
  static const char* const count_names[] = {"",           "ERR_COUNT_1", "ERR_COUNT_2", "ERR_COUNT_3", "ERR_COUNT_4",
                                            "ERR_COUNT_5", "ERR_COUNT_6", "ERR_COUNT_7", "ERR_COUNT_8", "ERR_COUNT_9"};
  for (int code = 1; code <= 9; ++code) items.push_back({kRegErrCountBase + 4u * (code - 1), count_names[code]});

  // While the model leaves an error count open, the ERROR bit may be set
  bool counts_open = false;
  for (int code = 1; code <= 9; ++code) {
    const mec::RegExpect count = model_.reg_read(kRegErrCountBase + 4u * (code - 1));
    counts_open = counts_open || count.max > count.min;
  }

  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  for (const Item& item : items) {
    const uint32_t value = reg_read(item.address);
    if (item.address == kRegIrqStatus) irq_status = value;
    if (item.address == kRegIrqEnable) irq_enable = value;
    mec::RegExpect expect = model_.reg_read(item.address);
    uint32_t extra = 0;
    if (item.address >= kRegErrCountBase && item.address < kRegErrCountBase + 36) {
      extra = extra_errors_[(item.address - kRegErrCountBase) / 4 + 1];
    }
    if (item.address == kRegCntReads) extra = extra_reads_;
    if (item.address == kRegCntWrites) extra = extra_writes_;
    if (item.address == kRegIrqStatus) {
      const uint32_t extra_bits = extra_irq_ | (extra_total != 0 ? kIrqError : 0u);
      expect.min |= extra_bits;
      expect.max |= extra_bits;
      expect.value |= extra_bits;
      // ERROR is bit 0, so a range of one admits it either way
      if ((extra_state_maybe_ != 0 || counts_open) && !(expect.min & kIrqError)) expect.max = expect.min | kIrqError;
    }
    expect.min += extra;
    expect.max += extra;
    if (item.address == kRegErrCountBase + 4u * (kErrState - 1)) expect.max += extra_state_maybe_;
    if (!expect.accepts(value)) {
      fail("%s (0x%03x) reads 0x%08x, the model expects 0x%08x (range 0x%08x to 0x%08x)", item.name, item.address,
           value, expect.value + extra, expect.min, expect.max);
    }
  }
  const bool irq_expect = (irq_status & irq_enable) != 0;
  if (irq() != irq_expect) {
    fail("irq %d with IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x", irq() ? 1 : 0, irq_status, irq_enable);
  }
}

}  // namespace tb
