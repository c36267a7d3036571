// ============================================================================
// tb_mec_tree.cpp : tree unit testbench
// ============================================================================

#include <openssl/evp.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_mec_tree.h"
#include "unit_known.h"
#include "verilated.h"

#ifndef ADE_MEC_MAX_LINES_LOG
#define ADE_MEC_MAX_LINES_LOG 27
#endif
#ifndef ADE_MEC_REQ_DEPTH
#define ADE_MEC_REQ_DEPTH 32
#endif
#ifndef ADE_MEC_META_ENTRIES
#define ADE_MEC_META_ENTRIES 64
#endif
#ifndef ADE_MEC_WALKS
#define ADE_MEC_WALKS 4
#endif

// ============================================================================
// Constants
// ============================================================================

static int clog2(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

static const int kMaxLinesLog = ADE_MEC_MAX_LINES_LOG;
static const int kReqDepth = ADE_MEC_REQ_DEPTH;
static const int kMetaEntries = ADE_MEC_META_ENTRIES;
static const int kWalks = ADE_MEC_WALKS;
static const int kWbDepth = kWalks + 2;
static const int kTagW = clog2(kReqDepth);
static const int kSlotW = clog2(kWbDepth);
static const int kZeroizeCycles = 4 * kReqDepth + 64;
static const uint64_t kCtrMax = (1ull << 56) - 1;
static const uint64_t kIdleLimit = 20000;

enum State { ST_OFF = 0, ST_INIT = 1, ST_READY = 2, ST_FLUSH = 3, ST_LOCKED = 4 };
enum Status { TREE_OK = 0, TREE_NODE_MAC = 1, TREE_COUNTER = 2, TREE_MEM_READ = 3 };
enum ErrCode { ERR_PARENT = 4, ERR_MEM_WRITE = 6 };
enum JobKind { XJOB_PAD = 1 };
enum Lane { LANE_READ = 0, LANE_WRITE = 1 };

typedef std::array<uint8_t, 16> Block;
typedef std::array<uint8_t, 64> Node;

// ============================================================================
// Crypto: GCM tags by OpenSSL
// ============================================================================

struct MacKey {
  std::vector<uint8_t> key;
};

static void make_iv(uint64_t counter, int kind, uint64_t index, uint8_t iv[12]) {
  for (int b = 0; b < 7; b++) iv[b] = uint8_t(counter >> (8 * b));
  iv[7] = uint8_t(kind);
  for (int b = 0; b < 4; b++) iv[8 + b] = uint8_t(index >> (8 * b));
}

// GCM tag with empty plaintext and additional data aad
static void gcm_tag(const MacKey& mac, const uint8_t iv[12], const uint8_t* aad, int length, uint8_t tag[16]) {
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  const EVP_CIPHER* cipher = mac.key.size() == 32 ? EVP_aes_256_gcm() : EVP_aes_128_gcm();
  int out = 0;
  uint8_t none[16];
  bool ok = EVP_EncryptInit_ex(ctx, cipher, nullptr, nullptr, nullptr) == 1 &&
            EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1 &&
            EVP_EncryptInit_ex(ctx, nullptr, nullptr, mac.key.data(), iv) == 1 &&
            EVP_EncryptUpdate(ctx, nullptr, &out, aad, length) == 1 &&
            EVP_EncryptFinal_ex(ctx, none, &out) == 1 &&
            EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag) == 1;
  EVP_CIPHER_CTX_free(ctx);
  if (!ok) {
    printf("FAIL OpenSSL GCM refused the tag computation\n");
    exit(2);
  }
}

static uint64_t node_counter(const Node& node, int k) {
  uint64_t value = 0;
  for (int b = 6; b >= 0; b--) value = (value << 8) | node[7 * k + b];
  return value;
}

static void set_node_counter(Node& node, int k, uint64_t value) {
  for (int b = 0; b < 7; b++) node[7 * k + b] = uint8_t(value >> (8 * b));
}

// Node bytes 56..62 from the first tag bytes, byte 63 zero
static void seal_node(const MacKey& mac, Node& node, uint64_t parent, int level, uint64_t index) {
  uint8_t iv[12];
  uint8_t tag[16];
  make_iv(parent, level + 1, index, iv);
  gcm_tag(mac, iv, node.data(), 56, tag);
  for (int b = 0; b < 7; b++) node[56 + b] = tag[b];
  node[63] = 0;
}

// ============================================================================
// Layout
// ============================================================================

struct Layout {
  int lines_log = 9;
  int levels = 2;
  uint64_t meta_base = 0;
  uint64_t data_base = 0;
  std::vector<uint64_t> base;

  void set(int log, uint64_t meta, uint64_t data) {
    lines_log = log;
    levels = (log - 3 + 2) / 3;
    meta_base = meta;
    data_base = data;
    base.assign(levels + 1, 0);
    base[0] = meta + 8ull * (1ull << log);
    for (int m = 0; m < levels; m++) base[m + 1] = base[m] + 64 * nodes(m);
  }
  uint64_t nodes(int level) const { return 1ull << (lines_log - 3 * (level + 1)); }
  uint64_t addr(int level, uint64_t index) const { return base[level] + 64 * index; }
  uint64_t ancestor(uint64_t line, int level) const { return line >> (3 * (level + 1)); }
  bool decode(uint64_t address, int& level, uint64_t& index) const {
    for (int m = 0; m < levels; m++)
      if (address >= base[m] && address < base[m + 1]) {
        if ((address - base[m]) % 64) return false;
        level = m;
        index = (address - base[m]) / 64;
        return true;
      }
    return false;
  }
};

// ============================================================================
// Tree model
// ============================================================================

// Counters as the tree holds them, wherever they live. A node's parent
// counter is learned from its signing pad job, or from its parent's image
// when the parent is written first.
struct TreeModel {
  Layout layout;
  std::vector<uint64_t> line_ctr;
  std::vector<std::vector<uint64_t>> node_ctr;
  std::vector<std::vector<uint8_t>> ahead;

  void reset(const Layout& lay) {
    layout = lay;
    line_ctr.assign(1ull << lay.lines_log, 0);
    node_ctr.assign(lay.levels, {});
    ahead.assign(lay.levels, {});
    for (int m = 0; m < lay.levels; m++) {
      node_ctr[m].assign(lay.nodes(m), 0);
      ahead[m].assign(lay.nodes(m), 0);
    }
  }

  uint64_t child(int level, uint64_t index, int k) const {
    return level == 0 ? line_ctr[8 * index + k] : node_ctr[level - 1][8 * index + k];
  }

  Node image(const MacKey& mac, int level, uint64_t index) const {
    Node node{};
    for (int k = 0; k < 8; k++) set_node_counter(node, k, child(level, index, k));
    seal_node(mac, node, node_ctr[level][index], level, index);
    return node;
  }
};

// ============================================================================
// Bench
// ============================================================================

struct Lookup {
  uint64_t line;
  bool incr;
  uint64_t issued;
};

struct MemRead {
  int slot;
  uint64_t addr;
  int level;
  uint64_t index;
  Node data;
  int error_beat;
  uint64_t due;
  int next_beat;
  bool corrupt;
};

struct MemWrite {
  int slot;
  uint64_t addr;
  Node data;
  int beats;
  uint64_t issued;
};

struct Bresp {
  int slot;
  uint64_t due;
  bool error;
  uint64_t addr;
};

struct MacCtx {
  bool pad = false;
  Block j0{};
  int blocks = 0;
  Node data{};
};

struct TagOut {
  int ctx;
  Block tag;
  uint64_t due;
};

struct FetchRecord {
  int status;
  uint64_t cycle;
};

struct Knobs {
  int rcmd_ready = 90;
  int wcmd_ready = 90;
  int wbeat_ready = 90;
  int job_ready = 90;
  int block_ready = 90;
  int rbeat_rate = 90;
  int latency_min = 20;
  int latency_max = 90;
  int mac_latency_min = 6;
  int mac_latency_max = 24;
  int issue_rate = 70;
  bool same_line = false;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_mec_tree(context)), rng_(seed) {}

  // --------------------------------------------------------------------------
  // Clocking
  // --------------------------------------------------------------------------

  void reset() {
    top_->rst_n = 0;
    top_->clk = 0;
    clear_inputs();
    for (int i = 0; i < 4; i++) {
      top_->clk = 0;
      top_->eval();
      top_->clk = 1;
      top_->eval();
    }
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    drop_traffic();
    state_ = ST_OFF;
  }

  void step() {
    drive();
    top_->eval();
    sample();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
    pulse_init_ = pulse_flush_ = false;
  }

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------

  void configure(int lines_log, bool key256) {
    uint64_t meta = 0x40000000ull + (uint64_t(rng_() % 64) << 12);
    uint64_t data = 0x1000000000ull;
    layout_.set(lines_log, meta, data);
    mac_.key.resize(key256 ? 32 : 16);
    for (uint8_t& byte : mac_.key) byte = uint8_t(rng_());
    model_.reset(layout_);
    image_.clear();
    written_.clear();
    fetches_.clear();
  }

  bool init() {
    state_ = ST_INIT;
    pulse_init_ = true;
    init_writes_ = 0;
    init_done_seen_ = false;
    init_first_cycle_ = 0;
    init_last_cycle_ = 0;
    init_start_cycle_ = cycle_;
    uint64_t total = 0;
    for (int m = 0; m < layout_.levels; m++) total += layout_.nodes(m);
    if (!run_until([&] { return init_done_seen_; }, 200 * total + 10000, "INIT")) return false;
    if (init_writes_ != total)
      fail("INIT wrote " + std::to_string(init_writes_) + " nodes, expected " + std::to_string(total));
    for (int m = 0; m < layout_.levels; m++)
      for (uint64_t j = 0; j < layout_.nodes(m); j++)
        if (!written_.count(layout_.addr(m, j)))
          fail("INIT left node " + std::to_string(j) + " of level " + std::to_string(m) + " unwritten");
    init_rate_ = init_writes_ > 1 ? double(init_last_cycle_ - init_first_cycle_) / double(init_writes_ - 1) : 0;
    state_ = ST_READY;
    step();
    return true;
  }

  bool flush() {
    traffic_ = false;
    if (!drain()) return false;
    state_ = ST_FLUSH;
    pulse_flush_ = true;
    flush_done_seen_ = false;
    if (!run_until([&] { return flush_done_seen_; }, 400000, "FLUSH")) return false;
    if (!pending_writes_.empty() || !bresps_.empty()) fail("FLUSH_DONE with node writes outstanding");
    state_ = ST_READY;
    step();
    return true;
  }

  // Lookups until count have been issued, then all results
  bool traffic(uint64_t count, std::function<uint64_t()> pick_line, int incr_percent) {
    pick_line_ = pick_line;
    incr_percent_ = incr_percent;
    traffic_left_ = count;
    traffic_ = true;
    bool ok = run_until([&] { return traffic_left_ == 0; }, count * 400 + 20000, "traffic");
    traffic_ = false;
    return ok && drain();
  }

  void start_traffic(uint64_t count, std::function<uint64_t()> pick_line, int incr_percent) {
    pick_line_ = pick_line;
    incr_percent_ = incr_percent;
    traffic_left_ = count;
    traffic_ = true;
  }

  void stop_traffic() { traffic_ = false; }

  void pulse_flush() {
    flush_done_seen_ = false;
    pulse_flush_ = true;
  }

  bool drain() {
    return run_until([&] { return outstanding_.empty(); }, kIdleLimit, "results");
  }

  bool run_until(std::function<bool()> done, uint64_t limit, const char* what) {
    uint64_t start = cycle_;
    uint64_t last_progress = cycle_;
    uint64_t progress_mark = progress_;
    while (!done()) {
      step();
      if (progress_ != progress_mark) {
        progress_mark = progress_;
        last_progress = cycle_;
      }
      if (cycle_ - last_progress > kIdleLimit || cycle_ - start > limit) {
        fail(std::string(what) + " made no progress for " + std::to_string(cycle_ - last_progress) +
             " cycles (" + std::to_string(outstanding_.size()) + " lookups outstanding)");
        return false;
      }
      if (failures_ > 40) return false;
    }
    return true;
  }

  // Every node in memory against the model after a flush
  void check_image() {
    for (int m = 0; m < layout_.levels; m++)
      for (uint64_t j = 0; j < layout_.nodes(m); j++) {
        if (model_.ahead[m][j]) fail("after FLUSH node " + node_name(m, j) + " is still being written back");
        Node want = model_.image(mac_, m, j);
        const Node& have = image_[layout_.addr(m, j)];
        if (memcmp(want.data(), have.data(), 64)) {
          fail("image node " + node_name(m, j) + " differs from the model: " + node_diff(have, want, m, j));
          return;
        }
      }
  }

  // Zeroize with the given state held before it
  bool zeroize() {
    zeroize_ = true;
    uint64_t start = cycle_;
    bool seen = false;
    for (int i = 0; i < kZeroizeCycles + 8; i++) {
      step();
      if (top_->tree_ctl_zeroized) {
        seen = true;
        break;
      }
    }
    if (!seen) fail("tree_ctl_zeroized not seen within ZEROIZE_CYCLES");
    zeroize_cycles_ = cycle_ - start;
    // The memory answers what is still due
    for (int i = 0; i < 400; i++) {
      step();
      if (!top_->tree_ctl_zeroized) fail("tree_ctl_zeroized fell during the zeroize");
    }
    zeroize_ = false;
    state_ = ST_OFF;
    drop_traffic();
    step();
    return seen;
  }

  // --------------------------------------------------------------------------
  // Attacks and faults
  // --------------------------------------------------------------------------

  void corrupt_node(int level, uint64_t index, int byte) {
    uint64_t addr = layout_.addr(level, index);
    image_[addr][byte] ^= uint8_t(1 + rng_() % 255);
  }

  void repair_all() {
    for (auto& entry : written_) image_[entry.first] = entry.second;
  }

  void arm_read_error(int level, uint64_t index) { read_errors_.insert(layout_.addr(level, index)); }
  void arm_write_error() { write_error_armed_ = true; }

  // Right after INIT: line counter of one line and counter of one node
  void forge_line(uint64_t line, uint64_t value) {
    model_.line_ctr[line] = value;
    rewrite(0, line >> 3);
  }

  void forge_parent(int level, uint64_t index, uint64_t value) {
    model_.node_ctr[level][index] = value;
    rewrite(level, index);
    rewrite(level + 1, index >> 3);
  }

  void rewrite(int level, uint64_t index) {
    if (level >= layout_.levels) return;
    uint64_t addr = layout_.addr(level, index);
    image_[addr] = written_[addr] = model_.image(mac_, level, index);
  }

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  Layout layout_;
  TreeModel model_;
  MacKey mac_;
  Knobs knobs_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  int state_ = ST_OFF;
  bool zeroize_ = false;
  bool traffic_ = false;
  std::map<uint64_t, Node> image_;
  std::map<uint64_t, Node> written_;

  uint64_t hits_ = 0, walks_ = 0, writebacks_ = 0, results_ = 0;
  uint64_t node_fail_results_ = 0, mem_fail_results_ = 0, counter_results_ = 0;
  uint64_t parent_errors_ = 0, mem_write_errors_ = 0;
  uint64_t fetch_count_ = 0, node_writes_ = 0;
  double init_rate_ = 0;
  uint64_t init_start_cycle_ = 0, init_first_cycle_ = 0;
  uint64_t zeroize_cycles_ = 0;
  uint64_t latency_min_ = ~0ull, latency_sum_ = 0;
  uint64_t cov_hold_ = 0, cov_wait_ = 0, cov_fwd_last_ = 0, cov_fwd_c4_ = 0, cov_evict_dirty_ = 0, cov_nowalk_ = 0;

  // A test that never reached the event it aims at fails
  void need(uint64_t count, const char* what) {
    if (!count) fail(std::string("the test never reached ") + what);
  }

  void fail(const std::string& text) {
    failures_++;
    if (failures_ <= 40) printf("FAIL [%llu] %s\n", (unsigned long long)cycle_, text.c_str());
  }

  std::string node_name(int level, uint64_t index) const {
    return std::to_string(level) + "/" + std::to_string(index);
  }

 private:
  // --------------------------------------------------------------------------
  // Inputs
  // --------------------------------------------------------------------------

  void clear_inputs() {
    top_->ctl_state = ST_OFF;
    top_->ctl_zeroize = 0;
    top_->ctl_tree_init_start = 0;
    top_->ctl_tree_flush_start = 0;
    top_->lookup_valid = 0;
    top_->req_tree_idle = 1;
    top_->job_ready = 0;
    top_->block_ready = 0;
    top_->rd_tag_valid = 0;
    top_->wr_tag_valid = 0;
    top_->rcmd_ready = 0;
    top_->wcmd_ready = 0;
    top_->wbeat_ready = 0;
    top_->rbeat_valid = 0;
    top_->bresp_valid = 0;
  }

  void drop_traffic() {
    outstanding_.clear();
    lookup_pending_ = false;
    reads_.clear();
    pending_writes_.clear();
    bresps_.clear();
    rd_ctx_.clear();
    wr_ctx_.clear();
    rd_tags_.clear();
    wr_tags_.clear();
    read_slots_.clear();
    write_slots_.clear();
    in_flight_writes_.clear();
    read_errors_.clear();
    write_error_armed_ = false;
    line_busy_.clear();
  }

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  static void put_block(VlWide<4>& wide, const uint8_t* bytes) {
    for (int w = 0; w < 4; w++)
      wide[w] = uint32_t(bytes[4 * w]) | uint32_t(bytes[4 * w + 1]) << 8 | uint32_t(bytes[4 * w + 2]) << 16 |
                uint32_t(bytes[4 * w + 3]) << 24;
  }

  static void get_block(const VlWide<4>& wide, uint8_t* bytes) {
    for (int b = 0; b < 16; b++) bytes[b] = uint8_t(wide[b / 4] >> (8 * (b % 4)));
  }

  void drive() {
    top_->ctl_state = state_;
    top_->ctl_zeroize = zeroize_;
    top_->cfg_meta_base = uint32_t(layout_.meta_base >> 12);
    top_->cfg_data_base = uint32_t(layout_.data_base >> 12);
    top_->cfg_lines_log = layout_.lines_log;
    top_->cfg_lock_on_fail = 0;
    top_->ctl_tree_init_start = pulse_init_;
    top_->ctl_tree_flush_start = pulse_flush_;
    top_->req_tree_idle = outstanding_.empty() && !traffic_ && !lookup_pending_;

    drive_lookup();

    top_->job_ready = chance(knobs_.job_ready);
    top_->block_ready = chance(knobs_.block_ready);
    top_->rcmd_ready = chance(knobs_.rcmd_ready);
    top_->wcmd_ready = chance(knobs_.wcmd_ready);
    top_->wbeat_ready = chance(knobs_.wbeat_ready);

    drive_rbeat();
    drive_bresp();
    drive_tags(rd_tags_, true);
    drive_tags(wr_tags_, false);
  }

  void drive_lookup() {
    if (!lookup_pending_ && traffic_ && traffic_left_ > 0 && state_ == ST_READY && !zeroize_) {
      std::vector<int> free;
      for (int t = 0; t < kReqDepth; t++)
        if (!outstanding_.count(t)) free.push_back(t);
      if (!free.empty() && chance(knobs_.issue_rate)) {
        uint64_t line = pick_line_() & ((1ull << layout_.lines_log) - 1);
        bool incr = chance(incr_percent_);
        auto busy = line_busy_.find(line);
        bool clash = !knobs_.same_line && busy != line_busy_.end() && (incr || busy->second.second);
        if (!clash) {
          pending_.tag = free[rng_() % free.size()];
          pending_.line = line;
          pending_.incr = incr;
          lookup_pending_ = true;
        }
      }
    }
    top_->lookup_valid = lookup_pending_;
    top_->lookup_tag = lookup_pending_ ? pending_.tag : 0;
    top_->lookup_line = lookup_pending_ ? pending_.line : uint64_t(rng_() & 0xFFF);
    top_->lookup_incr = lookup_pending_ ? pending_.incr : 0;
  }

  void drive_rbeat() {
    top_->rbeat_valid = 0;
    std::vector<size_t> due;
    for (size_t i = 0; i < reads_.size(); i++)
      if (reads_[i].due <= cycle_) due.push_back(i);
    if (due.empty() || !chance(knobs_.rbeat_rate)) return;
    size_t pick = due[rng_() % due.size()];
    MemRead& read = reads_[pick];
    int beat = read.next_beat;
    top_->rbeat_valid = 1;
    top_->rbeat_slot = read.slot;
    top_->rbeat_beat = beat;
    top_->rbeat_error = beat == read.error_beat;
    put_block(top_->rbeat_data, read.data.data() + 16 * beat);
    rbeat_pick_ = int(pick);
  }

  void drive_bresp() {
    top_->bresp_valid = 0;
    for (size_t i = 0; i < bresps_.size(); i++)
      if (bresps_[i].due <= cycle_) {
        top_->bresp_valid = 1;
        top_->bresp_slot = bresps_[i].slot;
        top_->bresp_error = bresps_[i].error;
        bresp_pick_ = int(i);
        return;
      }
  }

  void drive_tags(std::deque<TagOut>& queue, bool read) {
    bool valid = !queue.empty() && queue.front().due <= cycle_;
    if (read) {
      top_->rd_tag_valid = valid;
      if (valid) {
        top_->rd_tag_ctx = queue.front().ctx;
        put_block(top_->rd_tag_value, queue.front().tag.data());
      }
    } else {
      top_->wr_tag_valid = valid;
      if (valid) {
        top_->wr_tag_ctx = queue.front().ctx;
        put_block(top_->wr_tag_value, queue.front().tag.data());
      }
    }
  }

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  void sample() {
    bool locked = state_ == ST_LOCKED || zeroize_;

    // Lookups
    if (top_->lookup_valid && top_->lookup_ready) {
      if (outstanding_.count(pending_.tag)) fail("lookup on a tag with a result due");
      outstanding_[pending_.tag] = {pending_.line, pending_.incr, cycle_};
      auto& busy = line_busy_[pending_.line];
      busy.first++;
      busy.second = busy.second || pending_.incr;
      lookup_pending_ = false;
      traffic_left_--;
      progress_++;
    }
    if (top_->result_valid && !zeroize_) take_result();
    if (top_->tree_ctl_hit) hits_++;
    cov_hold_ += top_->cov_hold;
    cov_wait_ += top_->cov_wait;
    cov_fwd_last_ += top_->cov_fwd_last;
    cov_fwd_c4_ += top_->cov_fwd_c4;
    cov_evict_dirty_ += top_->cov_evict_dirty;
    cov_nowalk_ += top_->cov_nowalk;
    if (top_->tree_ctl_walk) walks_++;
    if (top_->tree_ctl_writeback) writebacks_++;
    if (top_->err_valid) take_error(locked);
    if (top_->tree_ctl_init_done) {
      if (state_ != ST_INIT) fail("init done outside INIT");
      if (!pending_writes_.empty() || !bresps_.empty()) fail("init done with node writes outstanding");
      init_done_seen_ = true;
    }
    if (top_->tree_ctl_flush_done) {
      if (state_ != ST_FLUSH) fail("flush done outside FLUSH");
      flush_done_seen_ = true;
    }

    // Pad jobs
    if (top_->job_valid && top_->job_ready) take_job();

    // Write-lane blocks
    if (top_->block_valid && top_->block_ready) {
      int ctx = top_->block_ctx;
      int beat = top_->block_beat;
      if (!(ctx >> kTagW)) fail("write-lane node block with a data context");
      MacCtx& mac = wr_ctx_[ctx & ((1 << kTagW) - 1)];
      get_block(top_->block_data, mac.data.data() + 16 * beat);
      mac.blocks++;
      finish_mac(mac, ctx, false);
    }

    // Memory commands
    if (top_->rcmd_valid && top_->rcmd_ready) {
      if (locked) fail("node read issued in LOCKED or zeroize");
      take_rcmd();
    }
    if (top_->wcmd_valid && top_->wcmd_ready) {
      if (locked) fail("node write issued in LOCKED or zeroize");
      take_wcmd();
    }
    if (top_->wbeat_valid && top_->wbeat_ready) take_wbeat();

    // Responses offered this cycle are taken
    if (top_->rbeat_valid) {
      MemRead& read = reads_[rbeat_pick_];
      MacCtx& mac = rd_ctx_[read.slot];
      int beat = read.next_beat;
      memcpy(mac.data.data() + 16 * beat, read.data.data() + 16 * beat, 16);
      mac.blocks++;
      read.next_beat++;
      if (read.next_beat == 4) {
        finish_mac(mac, (1 << kTagW) | read.slot, true);
        read_slots_.erase(read.slot);
        reads_.erase(reads_.begin() + rbeat_pick_);
      }
      progress_++;
    }
    if (top_->bresp_valid) {
      Bresp bresp = bresps_[bresp_pick_];
      bresps_.erase(bresps_.begin() + bresp_pick_);
      write_slots_.erase(bresp.slot);
      in_flight_writes_.erase(bresp.addr);
      progress_++;
    }
    if (top_->rd_tag_valid) rd_tags_.pop_front();
    if (top_->wr_tag_valid) wr_tags_.pop_front();
  }

  void take_result() {
    int tag = top_->result_tag;
    int status = top_->result_status;
    uint64_t counter = top_->result_counter;
    int level = top_->result_level;
    auto found = outstanding_.find(tag);
    if (found == outstanding_.end()) {
      fail("result for tag " + std::to_string(tag) + " with no lookup");
      return;
    }
    Lookup lookup = found->second;
    outstanding_.erase(found);
    auto busy = line_busy_.find(lookup.line);
    if (--busy->second.first == 0) line_busy_.erase(busy);
    results_++;
    progress_++;
    uint64_t latency = cycle_ - lookup.issued;
    latency_min_ = std::min(latency_min_, latency);
    latency_sum_ += latency;
    uint64_t& line_ctr = model_.line_ctr[lookup.line];
    char text[200];
    if (status == TREE_OK) {
      uint64_t want = lookup.incr ? line_ctr + 1 : line_ctr;
      if (lookup.incr && line_ctr == kCtrMax) {
        snprintf(text, sizeof(text), "line %llu at CTR_MAX: incremented instead of TREE_COUNTER",
                 (unsigned long long)lookup.line);
        fail(text);
      } else if (counter != want) {
        snprintf(text, sizeof(text), "line %llu %s: counter %llu, expected %llu", (unsigned long long)lookup.line,
                 lookup.incr ? "increment" : "read", (unsigned long long)counter, (unsigned long long)want);
        fail(text);
      }
      line_ctr = want;
    } else if (status == TREE_COUNTER) {
      counter_results_++;
      if (!lookup.incr || line_ctr != kCtrMax) {
        snprintf(text, sizeof(text), "line %llu: TREE_COUNTER with counter %llu%s", (unsigned long long)lookup.line,
                 (unsigned long long)line_ctr, lookup.incr ? "" : " on a read");
        fail(text);
      }
    } else {
      bool mac = status == TREE_NODE_MAC;
      (mac ? node_fail_results_ : mem_fail_results_)++;
      if (level >= layout_.levels) {
        fail("failure result names level " + std::to_string(level));
        return;
      }
      uint64_t index = layout_.ancestor(lookup.line, level);
      if (!recent_failure(level, index, mac ? TREE_NODE_MAC : TREE_MEM_READ, lookup.issued)) {
        snprintf(text, sizeof(text), "line %llu: %s at level %d with no failed fetch of node %s",
                 (unsigned long long)lookup.line, mac ? "TREE_NODE_MAC" : "TREE_MEM_READ", level,
                 node_name(level, index).c_str());
        fail(text);
      }
    }
  }

  bool recent_failure(int level, uint64_t index, int status, uint64_t issued) {
    auto found = fetches_.find(layout_.addr(level, index));
    if (found == fetches_.end()) return false;
    for (const FetchRecord& record : found->second)
      if (record.status == status && record.cycle + 400 >= issued) return true;
    return false;
  }

  void take_error(bool locked) {
    int code = top_->err_code;
    int level = top_->err_level;
    uint64_t index = top_->err_index;
    if (locked) fail("error code " + std::to_string(code) + " raised in LOCKED or zeroize");
    if (!top_->err_node) fail("tree error without the node flag");
    if (level >= layout_.levels || index >= layout_.nodes(level)) {
      fail("error names node " + node_name(level, index) + " outside the tree");
      return;
    }
    switch (code) {
      case ERR_PARENT:
        parent_errors_++;
        if (!parent_limit_expected(level, index))
          fail("PARENT error for node " + node_name(level, index) + " below the limit");
        break;
      case ERR_MEM_WRITE:
        mem_write_errors_++;
        if (!write_error_nodes_.count(layout_.addr(level, index)))
          fail("MEM_WRITE error for node " + node_name(level, index) + " with no failed write");
        break;
      default:
        fail("tree raised error code " + std::to_string(code));
    }
  }

  bool parent_limit_expected(int level, uint64_t index) {
    return level < layout_.levels && model_.node_ctr[level][index] == kCtrMax;
  }

  void take_job() {
    int kind = top_->job_kind;
    int lane = top_->job_lane;
    int ctx = top_->job_ctx;
    Block j0;
    get_block(top_->job_block, j0.data());
    if (kind != XJOB_PAD) fail("tree job of kind " + std::to_string(kind));
    if (!(ctx >> kTagW)) fail("tree job with a data context");
    if (j0[12] || j0[13] || j0[14] || j0[15] != 1) fail("pad job block is not a J0");
    uint64_t counter = 0;
    for (int b = 6; b >= 0; b--) counter = (counter << 8) | j0[b];
    int level = j0[7] - 1;
    uint64_t index = uint64_t(j0[8]) | uint64_t(j0[9]) << 8 | uint64_t(j0[10]) << 16 | uint64_t(j0[11]) << 24;
    if (level < 0 || level >= layout_.levels || index >= layout_.nodes(level)) {
      fail("pad job names node " + node_name(level, index) + " outside the tree");
      return;
    }
    int slot = ctx & ((1 << kTagW) - 1);
    uint64_t& parent = model_.node_ctr[level][index];
    uint8_t& ahead = model_.ahead[level][index];
    char text[200];
    if (lane == LANE_READ) {
      auto read = read_slots_.find(slot);
      if (read != read_slots_.end() && read->second != layout_.addr(level, index))
        fail("read pad job for node " + node_name(level, index) + " on the slot of another read");
      if (counter != parent || ahead) {
        snprintf(text, sizeof(text), "fetch of node %s with parent counter %llu, expected %llu",
                 node_name(level, index).c_str(), (unsigned long long)counter, (unsigned long long)parent);
        fail(text);
      }
      MacCtx& mac = rd_ctx_[slot];
      if (mac.pad) fail("second read pad job on slot " + std::to_string(slot));
      mac.pad = true;
      mac.j0 = j0;
      finish_mac(mac, ctx, true);
    } else {
      if (state_ == ST_INIT) {
        if (counter != 0) fail("INIT signs node " + node_name(level, index) + " with a nonzero parent counter");
      } else {
        uint64_t want = ahead ? parent : parent + 1;
        if (parent == kCtrMax || counter != want) {
          snprintf(text, sizeof(text), "write-back of node %s signed with parent counter %llu, expected %llu",
                   node_name(level, index).c_str(), (unsigned long long)counter, (unsigned long long)want);
          fail(text);
        }
        parent = counter;
        ahead = 0;
      }
      MacCtx& mac = wr_ctx_[slot];
      if (mac.pad) fail("second write pad job on slot " + std::to_string(slot));
      mac.pad = true;
      mac.j0 = j0;
      finish_mac(mac, ctx, false);
    }
    progress_++;
  }

  void finish_mac(MacCtx& mac, int ctx, bool read) {
    if (mac.blocks > 4) fail("more than four blocks on MAC context " + std::to_string(ctx));
    if (!mac.pad || mac.blocks < 4) return;
    TagOut out;
    uint8_t tag[16];
    gcm_tag(mac_, mac.j0.data(), mac.data.data(), 56, tag);
    memcpy(out.tag.data(), tag, 16);
    out.ctx = ctx;
    uint64_t due = cycle_ + knobs_.mac_latency_min + rng_() % (knobs_.mac_latency_max - knobs_.mac_latency_min + 1);
    std::deque<TagOut>& queue = read ? rd_tags_ : wr_tags_;
    out.due = std::max(due, queue.empty() ? 0 : queue.back().due);
    queue.push_back(out);
    mac = MacCtx();
  }

  void take_rcmd() {
    int slot = top_->rcmd_slot;
    uint64_t addr = top_->rcmd_addr;
    MemRead read;
    if (!layout_.decode(addr, read.level, read.index)) {
      fail("node read of address " + std::to_string(addr) + " outside the node levels");
      return;
    }
    if (read_slots_.count(slot)) fail("node read on slot " + std::to_string(slot) + " with a read outstanding");
    if (in_flight_writes_.count(addr))
      fail("fetch of node " + node_name(read.level, read.index) + " with its write-back in flight");
    for (auto& other : read_slots_)
      if (other.second == addr) fail("node " + node_name(read.level, read.index) + " fetched twice at once");
    read_slots_[slot] = addr;
    read.slot = slot;
    read.addr = addr;
    read.data = image_[addr];
    read.error_beat = read_errors_.count(addr) ? int(rng_() % 4) : -1;
    read_errors_.erase(addr);
    read.corrupt = memcmp(read.data.data(), written_[addr].data(), 63) != 0;
    read.due = cycle_ + knobs_.latency_min + rng_() % (knobs_.latency_max - knobs_.latency_min + 1);
    read.next_beat = 0;
    reads_.push_back(read);
    fetch_count_++;
    int status = read.error_beat >= 0 ? TREE_MEM_READ : read.corrupt ? TREE_NODE_MAC : TREE_OK;
    fetches_[addr].push_back({status, read.due + 4});
    progress_++;
  }

  void take_wcmd() {
    int slot = top_->wcmd_slot;
    uint64_t addr = top_->wcmd_addr;
    int level;
    uint64_t index;
    if (!layout_.decode(addr, level, index)) {
      fail("node write to address " + std::to_string(addr) + " outside the node levels");
      return;
    }
    if (write_slots_.count(slot)) fail("node write on slot " + std::to_string(slot) + " with a write outstanding");
    if (in_flight_writes_.count(addr)) fail("second write of node " + node_name(level, index) + " in flight");
    for (auto& other : read_slots_)
      if (other.second == addr) fail("write of node " + node_name(level, index) + " while it is fetched");
    write_slots_.insert(slot);
    in_flight_writes_.insert(addr);
    pending_writes_.push_back({slot, addr, Node{}, 0, cycle_});
    if (state_ == ST_INIT) {
      if (!init_writes_) init_first_cycle_ = cycle_;
      init_last_cycle_ = cycle_;
      init_writes_++;
    }
    progress_++;
  }

  void take_wbeat() {
    if (pending_writes_.empty()) {
      fail("node write beat with no write command");
      return;
    }
    MemWrite& write = pending_writes_.front();
    get_block(top_->wbeat_data, write.data.data() + 16 * write.beats);
    if (++write.beats < 4) return;
    commit_write(write);
    pending_writes_.pop_front();
  }

  void commit_write(MemWrite& write) {
    int level;
    uint64_t index;
    layout_.decode(write.addr, level, index);
    if (state_ == ST_INIT && written_.count(write.addr)) fail("INIT wrote node " + node_name(level, index) + " twice");
    check_written(write.data, level, index);
    image_[write.addr] = write.data;
    written_[write.addr] = write.data;
    node_writes_++;
    Bresp bresp;
    bresp.slot = write.slot;
    bresp.addr = write.addr;
    bresp.error = write_error_armed_;
    if (write_error_armed_) write_error_nodes_.insert(write.addr);
    write_error_armed_ = false;
    bresp.due = cycle_ + knobs_.latency_min + rng_() % (knobs_.latency_max - knobs_.latency_min + 1);
    bresps_.push_back(bresp);
  }

  // A written node holds its children's counters and its MAC under the
  // parent counter of its signing pad job
  void check_written(const Node& node, int level, uint64_t index) {
    Node want{};
    for (int k = 0; k < 8; k++) {
      uint64_t have = node_counter(node, k);
      uint64_t model = model_.child(level, index, k);
      if (level > 0 && have == model + 1 && !model_.ahead[level - 1][8 * index + k]) {
        model_.node_ctr[level - 1][8 * index + k] = have;
        model_.ahead[level - 1][8 * index + k] = 1;
        model = have;
      }
      set_node_counter(want, k, model);
    }
    uint64_t parent = state_ == ST_INIT ? 0 : model_.node_ctr[level][index];
    seal_node(mac_, want, parent, level, index);
    if (memcmp(want.data(), node.data(), 64))
      fail("node " + node_name(level, index) + " written with wrong bytes: " + node_diff(node, want, level, index));
  }

  std::string node_diff(const Node& have, const Node& want, int level, uint64_t index) {
    (void)level;
    (void)index;
    std::string text;
    for (int k = 0; k < 8; k++)
      if (node_counter(have, k) != node_counter(want, k))
        text += " ctr" + std::to_string(k) + " " + std::to_string(node_counter(have, k)) + "/" +
                std::to_string(node_counter(want, k));
    if (memcmp(have.data() + 56, want.data() + 56, 8)) text += " MAC or byte 63";
    return text;
  }

  std::unique_ptr<Vtb_mec_tree> top_;

  // Lookups
  struct Pending {
    int tag;
    uint64_t line;
    bool incr;
  } pending_{};
  bool lookup_pending_ = false;
  std::map<int, Lookup> outstanding_;
  std::map<uint64_t, std::pair<int, bool>> line_busy_;
  std::function<uint64_t()> pick_line_;
  int incr_percent_ = 50;
  uint64_t traffic_left_ = 0;
  uint64_t progress_ = 0;

  // Memory and MAC
  std::vector<MemRead> reads_;
  std::deque<MemWrite> pending_writes_;
  std::vector<Bresp> bresps_;
  std::map<int, uint64_t> read_slots_;
  std::set<int> write_slots_;
  std::set<uint64_t> in_flight_writes_;
  std::map<int, MacCtx> rd_ctx_;
  std::map<int, MacCtx> wr_ctx_;
  std::deque<TagOut> rd_tags_;
  std::deque<TagOut> wr_tags_;
  std::map<uint64_t, std::vector<FetchRecord>> fetches_;
  std::set<uint64_t> read_errors_;
  std::set<uint64_t> write_error_nodes_;
  bool write_error_armed_ = false;
  int rbeat_pick_ = 0;
  int bresp_pick_ = 0;

  // Control
  bool pulse_init_ = false;
  bool pulse_flush_ = false;
  bool init_done_seen_ = false;
  bool flush_done_seen_ = false;
  uint64_t init_writes_ = 0;
  uint64_t init_last_cycle_ = 0;
};

// ============================================================================
// Tests
// ============================================================================

static int deep_log() { return std::min(15, kMaxLinesLog); }

// Every node written once with zero counters, at the three root counts
static bool test_init_image(Bench& bench) {
  for (int log : {9, 10, 11}) {
    bench.configure(log, log == 10);
    if (!bench.init()) return false;
    bench.check_image();
    printf("  INIT of %d lines: %.2f cycles per node\n", 1 << log, bench.init_rate_);
  }
  // The memory of the targets: 64 cycles, every channel ready; a tag 36
  // cycles after its pad job, as an AES-256 pad and the GHASH finish take
  bench.knobs_ = {100, 100, 100, 100, 100, 100, 64, 64, 36, 36};
  bench.configure(12, true);
  if (!bench.init()) return false;
  bench.check_image();
  printf("  INIT of 4096 lines, 64-cycle memory: %.2f cycles per node, first write %llu cycles after the start\n",
         bench.init_rate_, (unsigned long long)(bench.init_first_cycle_ - bench.init_start_cycle_));
  return bench.failures_ == 0;
}

// Sequential writes and reads over lines that fit the cache
static bool test_hits(Bench& bench) {
  bench.configure(12, false);
  if (!bench.init()) return false;
  uint64_t next = 0;
  auto sequential = [&] { return (next++) % (8 * (kMetaEntries / 4)); };
  if (!bench.traffic(4000, sequential, 70)) return false;
  printf("  lookups: %llu hits of %llu, shortest latency %llu cycles, mean %.1f\n",
         (unsigned long long)bench.hits_, (unsigned long long)bench.results_,
         (unsigned long long)bench.latency_min_, double(bench.latency_sum_) / double(bench.results_));
  if (!bench.flush()) return false;
  bench.check_image();
  return bench.failures_ == 0;
}

// Back-to-back increments of the lines of a few nodes, reads among them
static bool test_forwarding(Bench& bench) {
  bench.knobs_.issue_rate = 100;
  bench.configure(12, false);
  if (!bench.init()) return false;
  uint64_t next = 0;
  auto hot = [&] { return (next++) % 32; };
  if (!bench.traffic(6000, hot, 90)) return false;
  next = 0;
  auto pair = [&] { return 8 * 40 + (next++ % 16); };
  if (!bench.traffic(3000, pair, 100)) return false;
  if (!bench.flush()) return false;
  bench.check_image();
  return bench.failures_ == 0;
}

// Increments of one line with gaps of zero, one and two cycles between them.
// Results leave in pipeline order, so each increment must return one more
// than the last result of its line.
static bool test_forwarding_gap(Bench& bench) {
  bench.knobs_.same_line = true;
  bench.configure(12, false);
  if (!bench.init()) return false;
  for (int rate : {100, 50, 34}) {
    bench.knobs_.issue_rate = rate;
    auto one = [&] { return uint64_t(8 * 9 + 3); };
    if (!bench.traffic(600, one, 100)) return false;
    uint64_t next = 0;
    auto two = [&] { return uint64_t(8 * 9 + (next++ % 2) * 5); };
    if (!bench.traffic(600, two, 80)) return false;
  }
  auto read = [&] { return uint64_t(8 * 9 + 3); };
  if (!bench.traffic(20, read, 0)) return false;
  bench.need(bench.cov_fwd_last_, "forwarding from the write of the previous cycle");
  bench.need(bench.cov_fwd_c4_, "forwarding from the write stage");
  if (!bench.flush()) return false;
  bench.check_image();
  return bench.failures_ == 0;
}

// A line written, its node evicted by the walks of other lines, and the same
// line written again at once, so the fetch meets the write-back in flight
static bool test_fetch_after_writeback(Bench& bench) {
  bench.knobs_.issue_rate = 100;
  bench.configure(12, true);
  if (!bench.init()) return false;
  uint64_t step = 0;
  uint64_t spread = kMetaEntries + 4;
  auto pattern = [&] {
    uint64_t at = step++ % (spread + 2);
    if (at < 2) return uint64_t(8 * 100 + at);
    return uint64_t(8 * ((at * 37) % 512));
  };
  if (!bench.traffic(12000, pattern, 100)) return false;
  if (!bench.flush()) return false;
  bench.check_image();
  printf("  fetch after write-back: %llu write-backs, %llu fetches, %llu cycles held\n",
         (unsigned long long)bench.writebacks_, (unsigned long long)bench.fetch_count_,
         (unsigned long long)bench.cov_hold_);
  bench.need(bench.cov_hold_, "a fetch held by the write-back of its node");
  return bench.failures_ == 0;
}

// Cache thrash with every level-0 node dirty and lookups every cycle
static bool test_parent_kept(Bench& bench) {
  bench.knobs_.issue_rate = 100;
  bench.configure(deep_log(), false);
  if (!bench.init()) return false;
  auto random = [&] { return bench.rng_(); };
  for (int round = 0; round < 2; round++) {
    if (!bench.traffic(8000, random, 100)) return false;
    if (!bench.flush()) return false;
    bench.check_image();
  }
  bench.need(bench.cov_evict_dirty_, "a dirty eviction");
  return bench.failures_ == 0;
}

// A write stream on one node while walks evict around it
static bool test_evict_pinned(Bench& bench) {
  bench.knobs_.issue_rate = 100;
  bench.knobs_.same_line = true;
  bench.configure(12, false);
  if (!bench.init()) return false;
  uint64_t step = 0;
  auto pattern = [&] {
    uint64_t at = step++;
    if (at % 4 != 3) return uint64_t(8 * 200 + at % 8);
    return uint64_t(bench.rng_());
  };
  if (!bench.traffic(12000, pattern, 90)) return false;
  if (!bench.flush()) return false;
  bench.check_image();
  return bench.failures_ == 0;
}

// Lines 0, 8, 16, ... right after INIT, so that every walk shares ancestors
static bool test_walks_shared(Bench& bench) {
  bench.configure(deep_log(), true);
  for (int round = 0; round < 3; round++) {
    if (!bench.init()) return false;
    uint64_t next = 0;
    uint64_t stride = round == 2 ? 64 : 8;
    auto spread = [&] { return (next++ * stride) % (1ull << bench.layout_.lines_log); };
    if (!bench.traffic(kReqDepth * 4, spread, 50)) return false;
    if (!bench.flush()) return false;
    bench.check_image();
    bench.configure(deep_log(), round == 0);
  }
  bench.need(bench.cov_wait_, "a walk waiting on the fetch of another");
  return bench.failures_ == 0;
}

// Small regions, whose top nodes are evicted and written back often, so the
// root counters move
static bool test_roots(Bench& bench) {
  auto random = [&] { return bench.rng_(); };
  for (int log : {9, 10, 11}) {
    bench.configure(log, log == 10);
    if (!bench.init()) return false;
    for (int round = 0; round < 2; round++) {
      if (!bench.traffic(4000, random, 70)) return false;
      if (!bench.flush()) return false;
      bench.check_image();
    }
  }
  return bench.failures_ == 0;
}

// Random lines over a region far larger than the cache
static bool test_thrash(Bench& bench) {
  bench.configure(deep_log(), false);
  if (!bench.init()) return false;
  auto random = [&] { return bench.rng_(); };
  for (int round = 0; round < 3; round++) {
    if (!bench.traffic(6000, random, 60)) return false;
    if (!bench.flush()) return false;
    bench.check_image();
  }
  printf("  thrash: %llu walks, %llu write-backs, %llu hits, %llu fetches, %llu lookups parked without a walk\n",
         (unsigned long long)bench.walks_, (unsigned long long)bench.writebacks_, (unsigned long long)bench.hits_,
         (unsigned long long)bench.fetch_count_, (unsigned long long)bench.cov_nowalk_);
  bench.need(bench.cov_nowalk_, "a lookup parked with every walk busy");
  return bench.failures_ == 0;
}

// A sequential write stream with a walk on every eighth line
static bool test_sequential_writes(Bench& bench) {
  bench.configure(deep_log(), true);
  if (!bench.init()) return false;
  uint64_t next = 0;
  auto sequential = [&] { return next++; };
  if (!bench.traffic(20000, sequential, 100)) return false;
  next = 0;
  if (!bench.traffic(8000, sequential, 100)) return false;
  if (!bench.flush()) return false;
  bench.check_image();
  return bench.failures_ == 0;
}

// Tight handshakes and long memory latency
static bool test_backpressure(Bench& bench) {
  bench.knobs_ = {30, 25, 30, 35, 30, 40, 40, 300, 2, 60};
  bench.configure(deep_log(), false);
  if (!bench.init()) return false;
  auto random = [&] { return bench.rng_() % (1ull << 12); };
  if (!bench.traffic(5000, random, 60)) return false;
  if (!bench.flush()) return false;
  bench.check_image();
  return bench.failures_ == 0;
}

// Flipped bytes in nodes of every level, byte 63 included
static bool test_node_mac(Bench& bench) {
  bench.configure(std::min(13, kMaxLinesLog), false);
  if (!bench.init()) return false;
  auto random = [&] { return bench.rng_(); };
  if (!bench.traffic(2000, random, 60)) return false;
  for (int round = 0; round < 4; round++) {
    for (int m = 0; m < bench.layout_.levels; m++)
      for (int n = 0; n < 3; n++) {
        uint64_t index = bench.rng_() % bench.layout_.nodes(m);
        int byte = n == 2 ? 63 : int(bench.rng_() % 63);
        bench.corrupt_node(m, index, byte);
      }
    if (!bench.traffic(3000, random, 60)) return false;
    bench.repair_all();
  }
  if (!bench.traffic(2000, random, 60)) return false;
  if (!bench.flush()) return false;
  bench.check_image();
  if (bench.node_fail_results_ == 0) bench.fail("no lookup met a corrupted node");
  printf("  node MAC: %llu failed lookups\n", (unsigned long long)bench.node_fail_results_);
  return bench.failures_ == 0;
}

// Memory errors on node reads at every level
static bool test_mem_read(Bench& bench) {
  bench.configure(std::min(13, kMaxLinesLog), true);
  if (!bench.init()) return false;
  auto random = [&] { return bench.rng_(); };
  for (int round = 0; round < 6; round++) {
    for (int m = 0; m < bench.layout_.levels; m++)
      for (int n = 0; n < 4; n++) bench.arm_read_error(m, bench.rng_() % bench.layout_.nodes(m));
    if (!bench.traffic(2000, random, 50)) return false;
  }
  if (!bench.flush()) return false;
  bench.check_image();
  if (bench.mem_fail_results_ == 0) bench.fail("no lookup met a memory error");
  return bench.failures_ == 0;
}

// A line counter one below its limit
static bool test_counter_limit(Bench& bench) {
  bench.configure(12, false);
  if (!bench.init()) return false;
  uint64_t line = 8 * 77 + 5;
  bench.forge_line(line, kCtrMax - 1);
  auto fixed = [&] { return line; };
  if (!bench.traffic(4, fixed, 100)) return false;
  if (!bench.traffic(4, fixed, 0)) return false;
  if (bench.model_.line_ctr[line] != kCtrMax) bench.fail("line counter did not reach CTR_MAX");
  if (bench.counter_results_ != 3) bench.fail(std::to_string(bench.counter_results_) + " TREE_COUNTER results, expected 3");
  if (!bench.flush()) return false;
  bench.check_image();
  return bench.failures_ == 0;
}

// A parent counter at its limit: the write-back locks
static bool test_parent_limit(Bench& bench) {
  bench.configure(12, false);
  if (!bench.init()) return false;
  uint64_t line = 8 * 300 + 2;
  bench.forge_parent(0, line >> 3, kCtrMax);
  auto fixed = [&] { return line; };
  if (!bench.traffic(3, fixed, 100)) return false;
  bench.state_ = ST_FLUSH;
  bench.pulse_flush();
  if (!bench.run_until([&] { return bench.parent_errors_ > 0; }, 20000, "PARENT error")) return false;
  bench.state_ = ST_LOCKED;
  for (int i = 0; i < 500; i++) bench.step();
  bench.zeroize();
  bench.configure(12, true);
  if (!bench.init()) return false;
  auto random = [&] { return bench.rng_(); };
  if (!bench.traffic(1000, random, 50)) return false;
  if (!bench.flush()) return false;
  bench.check_image();
  return bench.failures_ == 0;
}

// A node write answered with an error
static bool test_mem_write(Bench& bench) {
  bench.configure(12, false);
  if (!bench.init()) return false;
  auto random = [&] { return bench.rng_(); };
  if (!bench.traffic(1500, random, 80)) return false;
  bench.arm_write_error();
  bench.state_ = ST_FLUSH;
  bench.pulse_flush();
  if (!bench.run_until([&] { return bench.mem_write_errors_ > 0; }, 40000, "MEM_WRITE error")) return false;
  bench.state_ = ST_LOCKED;
  for (int i = 0; i < 300; i++) bench.step();
  bench.zeroize();
  bench.configure(11, false);
  if (!bench.init()) return false;
  if (!bench.traffic(1000, random, 50)) return false;
  if (!bench.flush()) return false;
  bench.check_image();
  return bench.failures_ == 0;
}

// Zeroize in the middle of traffic, then a new region
static bool test_zeroize(Bench& bench) {
  auto random = [&] { return bench.rng_(); };
  for (int round = 0; round < 3; round++) {
    bench.configure(deep_log(), round & 1);
    if (!bench.init()) return false;
    bench.start_traffic(100000, random, 60);
    for (int i = 0; i < 500 + 700 * round; i++) bench.step();
    bench.stop_traffic();
    bench.zeroize();
    printf("  zeroize acknowledged after %llu cycles\n", (unsigned long long)bench.zeroize_cycles_);
  }
  bench.configure(11, false);
  if (!bench.init()) return false;
  if (!bench.traffic(2000, random, 50)) return false;
  if (!bench.flush()) return false;
  bench.check_image();
  return bench.failures_ == 0;
}

// ============================================================================
// Main
// ============================================================================

static uint64_t plusarg(int argc, char** argv, const char* name, uint64_t fallback) {
  size_t size = strlen(name);
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], name, size)) return strtoull(argv[i] + size, nullptr, 0);
  return fallback;
}

static const char* plusarg_text(int argc, char** argv, const char* name) {
  size_t size = strlen(name);
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], name, size)) return argv[i] + size;
  return nullptr;
}

int main(int argc, char** argv) {
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = plusarg(argc, argv, "+seed=", 1);
  const char* only = plusarg_text(argc, argv, "+test=");
  std::set<std::string> known;
  if (const char* path = plusarg_text(argc, argv, "+known=")) known = read_known_failures(path);

  struct Test {
    const char* name;
    bool (*run)(Bench&);
  };
  const Test tests[] = {
      {"tree_init_image", test_init_image},
      {"tree_hits", test_hits},
      {"tree_forwarding", test_forwarding},
      {"tree_shared_parent_fetch", test_walks_shared},
      {"tree_forwarding_gap", test_forwarding_gap},
      {"tree_fetch_after_writeback", test_fetch_after_writeback},
      {"tree_parent_kept", test_parent_kept},
      {"tree_evict_pinned", test_evict_pinned},
      {"tree_thrash", test_thrash},
      {"tree_roots", test_roots},
      {"tree_sequential_writes", test_sequential_writes},
      {"tree_backpressure", test_backpressure},
      {"tree_node_mac", test_node_mac},
      {"tree_mem_read", test_mem_read},
      {"tree_counter_limit", test_counter_limit},
      {"tree_parent_limit", test_parent_limit},
      {"tree_mem_write", test_mem_write},
      {"tree_zeroize", test_zeroize},
  };

  printf("build: MAX_LINES_LOG %d, REQ_DEPTH %d, META_ENTRIES %d, WALKS %d; seed %llu\n", kMaxLinesLog,
         kReqDepth, kMetaEntries, kWalks, (unsigned long long)seed);
  int unexpected = 0;
  int expected = 0;
  uint64_t cycles = 0;
  for (const Test& test : tests) {
    if (only && strcmp(only, test.name)) continue;
    uint64_t test_seed = seed;
    for (const char* c = test.name; *c; c++) test_seed = test_seed * 131 + uint8_t(*c);
    Bench bench(context.get(), test_seed);
    bench.reset();
    bool passed = test.run(bench) && bench.failures_ == 0 && !context->gotError();
    if (context->gotError()) {
      printf("FAIL %s: an assertion of the checker failed\n", test.name);
      context->gotError(false);
    }
    cycles += bench.cycle_;
    bool listed = known.count(test.name) > 0;
    printf("%-6s %-24s %llu cycles\n", passed ? (listed ? "XPASS" : "PASS") : (listed ? "XFAIL" : "FAIL"), test.name,
           (unsigned long long)bench.cycle_);
    if (!passed) (listed ? expected : unexpected)++;
    if (passed && listed) unexpected++;
  }
  printf("%d unexpected and %d expected failures, %llu cycles\n%s\n", unexpected, expected,
         (unsigned long long)cycles, unexpected ? "FAILED" : "PASSED");
  return unexpected ? 1 : 0;
}
