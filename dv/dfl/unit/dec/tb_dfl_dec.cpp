// ============================================================================
// tb_dfl_dec.cpp : decoder unit testbench
// ============================================================================

#include <zlib.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_dfl_dec.h"
#include "ade_dfl_model.h"
#include "dfl_corpus.h"
#include "dfl_streams.h"
#include "unit_known.h"
#include "verilated.h"

#ifndef ADE_DFL_INF_WINDOW_LOG
#define ADE_DFL_INF_WINDOW_LOG 15
#endif
#ifndef ADE_DFL_BLOCK_LOG
#define ADE_DFL_BLOCK_LOG 14
#endif
#ifndef ADE_DFL_HASH_LOG
#define ADE_DFL_HASH_LOG 13
#endif
#ifndef ADE_DFL_DEF_WINDOW_LOG
#define ADE_DFL_DEF_WINDOW_LOG 15
#endif

using dfl_streams::Bytes;
namespace ds = dfl_streams;

// ============================================================================
// Constants
// ============================================================================

static const uint32_t kInfWindow = 1u << ADE_DFL_INF_WINDOW_LOG;
static const uint32_t kOutMaxAll = (1u << 24) - 1;
static const uint64_t kIdleLimit = 100000;

// The long run (+long=1) keeps every size and every flip; the default run
// thins them to fit the time of a CI check
static bool long_run = false;

enum TokenKind { TOK_START = 0, TOK_LIT = 1, TOK_MATCH = 2, TOK_END = 3 };

static dfl::Params build_params() {
  dfl::Params params;
  params.hash_log = ADE_DFL_HASH_LOG;
  params.block_log = ADE_DFL_BLOCK_LOG;
  params.def_window_log = ADE_DFL_DEF_WINDOW_LOG;
  params.inf_window_log = ADE_DFL_INF_WINDOW_LOG;
  return params;
}

// ============================================================================
// Symbols and the copy engine's checks
// ============================================================================

struct Symbol {
  bool is_match = false;
  uint8_t literal = 0;
  uint16_t length = 0;
  uint16_t distance = 0;

  bool operator==(const Symbol& other) const {
    return is_match == other.is_match &&
           (is_match ? length == other.length && distance == other.distance
                     : literal == other.literal);
  }
};

static std::string symbol_text(const Symbol& symbol) {
  char text[48];
  if (symbol.is_match)
    snprintf(text, sizeof(text), "match %u@%u", symbol.length, symbol.distance);
  else
    snprintf(text, sizeof(text), "lit %02x", symbol.literal);
  return text;
}

// The copy engine takes symbols in order and stops at the first distance or
// output-limit error
struct CopyState {
  uint32_t out_max = 0;
  uint32_t produced = 0;
  int error = dfl::ST_OK;

  // False once the symbol has ended the job
  bool take(const Symbol& symbol) {
    if (error != dfl::ST_OK) return false;
    if (!symbol.is_match) {
      if (produced >= out_max) {
        error = dfl::ST_OVERRUN;
        return false;
      }
      produced++;
      return true;
    }
    if (symbol.distance > produced || symbol.distance > kInfWindow) {
      error = dfl::ST_DISTANCE;
      return false;
    }
    if (uint64_t(produced) + symbol.length > out_max) {
      error = dfl::ST_OVERRUN;
      return false;
    }
    produced += symbol.length;
    return true;
  }
};

// ============================================================================
// Jobs
// ============================================================================

struct Job {
  std::string name;
  std::vector<dfl::Beat> beats;
  uint32_t in_len = 0;
  uint32_t out_max = kOutMaxAll;
  int intended = -1;  // the stream's status by its construction, -1 unknown
  bool perf = false;

  // Expected, symbols cut after the one that ends the job
  std::vector<Symbol> expect_symbols;
  int expect_status = 0;
  uint32_t expect_in_bytes = 0;
  uint32_t expect_out_bytes = 0;

  // Seen
  std::vector<Symbol> symbols;
  CopyState copy;
  int dec_status = -1;
  bool started = false;
  bool ended = false;
  bool done = false;
  uint32_t in_bytes = 0;
  size_t beats_taken = 0;
  uint64_t job_cycle = 0;
  uint64_t first_beat_cycle = 0;
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
  uint64_t done_cycle = 0;
  std::vector<std::string> errors;
};

static void predict(Job& job, const dfl::Params& params) {
  dfl::DecodeTrace trace = dfl::decode_events(params, job.in_len, job.beats);
  CopyState copy;
  copy.out_max = job.out_max;
  for (const dfl::DecodeEvent& event : trace.events) {
    Symbol symbol;
    symbol.is_match = event.is_match;
    symbol.literal = event.literal;
    symbol.length = event.length;
    symbol.distance = event.distance;
    job.expect_symbols.push_back(symbol);
    if (!copy.take(symbol)) break;
  }
  job.expect_status = copy.error != dfl::ST_OK ? copy.error : trace.status;
  job.expect_in_bytes = trace.in_bytes;
  job.expect_out_bytes = copy.produced;
}

static Job make_job(const std::string& name, const ds::Packet& packet, uint32_t out_max,
                    int intended) {
  Job job;
  job.name = name;
  job.beats = packet.beats;
  job.in_len = packet.job_in_len;
  job.out_max = out_max;
  job.intended = intended;
  return job;
}

static Job stream_job(const std::string& name, const Bytes& stream, int intended = -1,
                      uint32_t out_max = kOutMaxAll) {
  return make_job(name, ds::framed_packet(stream, ds::FRAME_OK, 0), out_max, intended);
}

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  Bench(VerilatedContext* context) : top_(new Vtb_dfl_dec(context)) {}

  ~Bench() { top_->final(); }

  // Inputs stay offered through the reset. The control unit and the copy
  // engine are in reset as well, so only the block's own input is checked.
  //
  // The clock starts low and rst_n is evaluated high, then low, so the
  // asserting edge reaches every flop with an asynchronous reset before the
  // outputs are checked.
  void reset() {
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->ctl_dec_job_valid = 1;
    top_->inflate_in_tvalid = 1;
    top_->dec_copy_ready = 1;
    top_->copy_dec_stop = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) {
      if (top_->inflate_in_tready) {
        printf("FAIL inflate_in_tready high in reset\n");
        fail_count_++;
      }
      tick();
    }
    clear_inputs();
    top_->rst_n = 1;
    for (int i = 0; i < 3; i++) tick();
  }

  // Runs the jobs to their ends, or for stop_after cycles when that is not
  // zero, and returns false on a hang. valid_p and ready_p set the input and
  // token rates. With serial set, a job is handed over only once the one
  // before it has sent END and its done pulse.
  bool run(std::vector<Job>& jobs, double valid_p, double ready_p, uint64_t seed, bool serial,
           uint64_t stop_after = 0) {
    const uint64_t first_cycle = cycle_;
    std::mt19937_64 rng(seed);
    std::uniform_real_distribution<double> coin(0.0, 1.0);
    std::vector<std::pair<size_t, size_t>> beats;  // job, beat
    for (size_t j = 0; j < jobs.size(); j++)
      for (size_t b = 0; b < jobs[j].beats.size(); b++) beats.push_back({j, b});

    size_t next_job = 0;     // job port
    size_t next_beat = 0;    // input stream
    size_t token_job = 0;    // token sink
    size_t done_job = 0;     // done pulses
    bool stop = false;
    uint64_t idle = 0;

    while (done_job < jobs.size() || token_job < jobs.size()) {
      // Drive
      top_->ctl_dec_job_valid =
          next_job < jobs.size() && (!serial || (token_job >= next_job && done_job >= next_job));
      if (next_job < jobs.size()) {
        top_->ctl_dec_job_in_len = jobs[next_job].in_len;
        top_->ctl_dec_job_out_max = jobs[next_job].out_max;
      }
      bool offer = next_beat < beats.size() && coin(rng) < valid_p;
      top_->inflate_in_tvalid = offer;
      if (offer) {
        const dfl::Beat& beat = jobs[beats[next_beat].first].beats[beats[next_beat].second];
        top_->inflate_in_tdata = beat.data;
        top_->inflate_in_tkeep = beat.keep;
        top_->inflate_in_tlast = beat.last;
      } else {
        top_->inflate_in_tdata = rng();
        top_->inflate_in_tkeep = rng();
        top_->inflate_in_tlast = rng() & 1;
      }
      top_->dec_copy_ready = coin(rng) < ready_p;
      top_->copy_dec_stop = stop;
      top_->eval();

      // Sample the transfers of this cycle
      bool progress = false;
      if (top_->ctl_dec_job_valid && top_->ctl_dec_job_ready) {
        jobs[next_job].job_cycle = cycle_;
        if (jobs[next_job].name == trace)
          printf("  %s cycle %llu: job taken\n", trace.c_str(), (unsigned long long)cycle_);
        next_job++;
        progress = true;
      }
      if (offer && top_->inflate_in_tready) {
        size_t j = beats[next_beat].first;
        Job& job = jobs[j];
        if (j >= next_job) job.errors.push_back("input beat taken before the job was handed over");
        if (job.beats_taken == 0) job.first_beat_cycle = cycle_;
        job.beats_taken++;
        next_beat++;
        progress = true;
      }
      if (top_->dec_copy_valid && top_->dec_copy_ready) {
        progress = true;
        if (token_job >= jobs.size()) {
          fail_count_++;
          printf("FAIL token after the last job's END\n");
        } else if (take_token(jobs[token_job])) {
          stop = false;
          token_job++;
        } else {
          stop = jobs[token_job].copy.error != dfl::ST_OK;
        }
      }
      if (top_->dec_ctl_done) {
        progress = true;
        if (done_job >= jobs.size()) {
          fail_count_++;
          printf("FAIL done pulse with no job\n");
        } else {
          Job& job = jobs[done_job++];
          job.done = true;
          job.done_cycle = cycle_;
          job.in_bytes = top_->dec_ctl_in_bytes;
          if (job.beats_taken != job.beats.size())
            job.errors.push_back("done after " + std::to_string(job.beats_taken) + " of " +
                                 std::to_string(job.beats.size()) + " beats");
        }
      }
      tick();
      if (stop_after && cycle_ - first_cycle >= stop_after) return true;
      idle = progress ? 0 : idle + 1;
      if (idle > kIdleLimit) {
        printf("FAIL hang: no transfer in %llu cycles (job %zu of %zu, tokens of job %zu, done %zu)\n",
               (unsigned long long)kIdleLimit, next_job, jobs.size(), token_job, done_job);
        fail_count_++;
        return false;
      }
    }
    return true;
  }

  uint64_t cycle() const { return cycle_; }
  int fail_count() const { return fail_count_; }
  std::string trace;  // job whose tokens are printed

 private:
  void clear_inputs() {
    top_->ctl_dec_job_valid = 0;
    top_->inflate_in_tvalid = 0;
    top_->dec_copy_ready = 0;
    top_->copy_dec_stop = 0;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
  }

  // True when the token was the job's END
  bool take_token(Job& job) {
    int kind = top_->dec_copy_kind;
    uint64_t data = top_->dec_copy_data;
    if (job.name == trace)
      printf("  %s cycle %llu: kind %d count %d data %016llx stop %d\n", job.name.c_str(),
             (unsigned long long)cycle_, kind, (int)top_->dec_copy_count, (unsigned long long)data,
             (int)top_->copy_dec_stop);
    if (!job.started) {
      if (kind != TOK_START) {
        job.errors.push_back("first token is not START");
      } else if ((data & 0xFFFFFF) != job.out_max) {
        job.errors.push_back("START carries the wrong output limit");
      }
      job.started = true;
      job.start_cycle = cycle_;
      job.copy.out_max = job.out_max;
      if (kind == TOK_START) return false;
    }
    switch (kind) {
      case TOK_START:
        job.errors.push_back("second START");
        return false;
      case TOK_LIT: {
        int count = top_->dec_copy_count;
        if (count < 1 || count > 8) job.errors.push_back("LIT count " + std::to_string(count));
        for (int i = 0; i < count && i < 8; i++) {
          Symbol symbol;
          symbol.literal = data >> (8 * i);
          if (job.copy.error == dfl::ST_OK) {
            job.symbols.push_back(symbol);
            job.copy.take(symbol);
          }
        }
        return false;
      }
      case TOK_MATCH: {
        Symbol symbol;
        symbol.is_match = true;
        symbol.length = data & 0x1FF;
        symbol.distance = (data >> 16) & 0xFFFF;
        if (job.copy.error == dfl::ST_OK) {
          job.symbols.push_back(symbol);
          job.copy.take(symbol);
        }
        return false;
      }
      default:
        job.ended = true;
        job.dec_status = data & 0xF;
        job.end_cycle = cycle_;
        return true;
    }
  }

  std::unique_ptr<Vtb_dfl_dec> top_;
  uint64_t cycle_ = 0;
  int fail_count_ = 0;
};

// ============================================================================
// Checks
// ============================================================================

// Returns true when the job matched the model
static bool check_job(Job& job, bool bound) {
  int status = job.copy.error != dfl::ST_OK ? job.copy.error : job.dec_status;
  if (!job.ended) job.errors.push_back("no END token");
  if (!job.done) job.errors.push_back("no done pulse");
  if (status != job.expect_status)
    job.errors.push_back(std::string("status ") + dfl::status_name(status) + ", expected " +
                         dfl::status_name(job.expect_status));
  if (job.symbols.size() != job.expect_symbols.size() || job.symbols != job.expect_symbols) {
    size_t first = 0;
    while (first < job.symbols.size() && first < job.expect_symbols.size() &&
           job.symbols[first] == job.expect_symbols[first])
      first++;
    std::string seen = first < job.symbols.size() ? symbol_text(job.symbols[first]) : "none";
    std::string want =
        first < job.expect_symbols.size() ? symbol_text(job.expect_symbols[first]) : "none";
    job.errors.push_back("symbols differ at " + std::to_string(first) + " of " +
                         std::to_string(job.expect_symbols.size()) + ": " + seen +
                         ", expected " + want + " (" + std::to_string(job.symbols.size()) +
                         " seen)");
  }
  if (job.done && job.in_bytes != job.expect_in_bytes)
    job.errors.push_back("input count " + std::to_string(job.in_bytes) + ", expected " +
                         std::to_string(job.expect_in_bytes));

  // Cycle bound of the specification, counted to the later of END and done
  if (bound && job.done && job.ended) {
    uint64_t from = job.beats_taken ? job.first_beat_cycle : job.job_cycle;
    uint64_t spent = std::max(job.end_cycle, job.done_cycle) - from;
    uint64_t limit = 1024 + 128ull * job.in_len + 2ull * job.copy.produced + job.beats.size();
    if (spent > limit)
      job.errors.push_back("took " + std::to_string(spent) + " cycles, bound " +
                           std::to_string(limit));
  }
  return job.errors.empty();
}

// ============================================================================
// Streams
// ============================================================================

static void add_zlib_jobs(std::vector<Job>& jobs) {
  struct Input {
    const char* name;
    Bytes data;
  };
  std::vector<Input> inputs = {
      {"text300", dfl::corpus_text(11, 300)},
      {"text5k", dfl::corpus_text(12, 5000)},
      {"text12k", dfl::corpus_text(13, 12000)},
      {"random3k", ds::random_bytes(14, 3000)},
      {"runs8k", ds::runs_bytes(15, 8000)},
      {"zeros20k", Bytes(20000, 0)},
      {"one_byte", Bytes(1, 'x')},
  };
  if (!long_run) {
    inputs.erase(inputs.begin() + 2);
    inputs[3] = {"runs3k", ds::runs_bytes(15, 3000)};
    inputs[4] = {"zeros6k", Bytes(6000, 0)};
  }
  for (const Input& input : inputs)
    for (const ds::ZlibSetting& setting : ds::zlib_settings()) {
      Bytes stream =
          ds::zlib_deflate(input.data, setting.level, setting.strategy, ADE_DFL_INF_WINDOW_LOG);
      jobs.push_back(stream_job(std::string("zlib_") + setting.name + "_" + input.name, stream,
                                dfl::ST_OK));
    }
}

static void add_case_jobs(std::vector<Job>& jobs) {
  for (auto& list : {ds::header_cases(), ds::block_cases(), ds::symbol_cases()})
    for (const ds::Case& item : list) jobs.push_back(stream_job(item.name, item.stream, item.status));
}

static void add_chosen_jobs(std::vector<Job>& jobs) {
  // Distances 1 to 7 with lengths across the length codes
  for (int distance = 1; distance <= 7; distance++)
    for (int length : {3, 4, 7, 8, 9, 10, 11, 16, 17, 31, 64, 130, 257, 258}) {
      std::string tag = "_d" + std::to_string(distance) + "_l" + std::to_string(length);
      auto tokens = ds::match_tokens(distance * 1000 + length, distance, length, distance);
      jobs.push_back(stream_job("fixed" + tag, ds::fixed_stream(tokens), dfl::ST_OK));
      jobs.push_back(stream_job("dynamic" + tag, ds::dynamic_stream(tokens), dfl::ST_OK));
    }

  // Length 258 both ways
  for (bool use_284 : {false, true}) {
    auto tokens = ds::match_tokens(use_284, 12, 258, 12, use_284);
    std::string tag = use_284 ? "284" : "285";
    jobs.push_back(stream_job("len258_fixed_" + tag, ds::fixed_stream(tokens), dfl::ST_OK));
    jobs.push_back(stream_job("len258_dynamic_" + tag, ds::dynamic_stream(tokens), dfl::ST_OK));
  }

  // The window exactly, and one beyond the window or the bytes sent
  Bytes expected;
  uint32_t window = std::min<uint32_t>(kInfWindow, 32768);
  jobs.push_back(stream_job("window_exact", ds::window_stream(21, window, window, 258, &expected),
                            dfl::ST_OK));
  jobs.push_back(stream_job("window_exact_short",
                            ds::window_stream(22, window + 100, window, 3, &expected), dfl::ST_OK));
  if (kInfWindow < 32768)
    jobs.push_back(stream_job("window_beyond",
                              ds::window_stream(23, kInfWindow + 10, kInfWindow + 1, 5, &expected),
                              dfl::ST_DISTANCE));
  jobs.push_back(stream_job("window_beyond_sent", ds::window_stream(24, 500, 501, 5, &expected),
                            dfl::ST_DISTANCE));

  // Many empty stored blocks
  jobs.push_back(stream_job("stored_empty_2000", ds::empty_stored_stream(2000, {}), dfl::ST_OK));
  jobs.push_back(stream_job("stored_empty_300_tail",
                            ds::empty_stored_stream(300, ds::random_bytes(25, 777)), dfl::ST_OK));
  jobs.push_back(stream_job("stored_blocks_of_1",
                            ds::stored_stream(ds::random_bytes(26, 200), 1), dfl::ST_OK));
  jobs.push_back(stream_job("stored_blocks_of_13",
                            ds::stored_stream(ds::random_bytes(27, 2000), 13), dfl::ST_OK));
}

static void add_limit_jobs(std::vector<Job>& jobs) {
  Bytes text = dfl::corpus_text(31, 3000);
  Bytes level6 = ds::zlib_deflate(text, 6, Z_DEFAULT_STRATEGY);
  Bytes stored = ds::stored_stream(text);
  for (uint32_t out_max : {0u, 1u, 7u, 8u, 9u, 100u, 2999u, 3000u}) {
    jobs.push_back(stream_job("outmax_level6_" + std::to_string(out_max), level6,
                              out_max >= 3000 ? dfl::ST_OK : dfl::ST_OVERRUN, out_max));
    jobs.push_back(stream_job("outmax_stored_" + std::to_string(out_max), stored,
                              out_max >= 3000 ? dfl::ST_OK : dfl::ST_OVERRUN, out_max));
  }
  auto tokens = ds::match_tokens(32, 4, 200, 3);
  Bytes match = ds::fixed_stream(tokens);
  for (uint32_t out_max : {4u, 5u, 203u, 204u, 209u})
    jobs.push_back(stream_job("outmax_match_" + std::to_string(out_max), match, -1, out_max));
  jobs.push_back(stream_job("outmax_zero_empty", ds::fixed_stream({}), dfl::ST_OK, 0));

  // LENGTH
  ds::Packet empty;
  empty.beats.resize(1);
  empty.beats[0].last = true;
  jobs.push_back(make_job("length_zero", empty, kOutMaxAll, dfl::ST_LENGTH));
  ds::Packet data = ds::framed_packet(level6, ds::FRAME_OK, 0);
  data.job_in_len = 0;
  jobs.push_back(make_job("length_zero_with_data", data, kOutMaxAll, dfl::ST_LENGTH));
}

static void add_framing_jobs(std::vector<Job>& jobs) {
  std::vector<std::pair<std::string, Bytes>> streams = {
      {"fixed", ds::fixed_stream(ds::match_tokens(41, 30, 20, 7))},
      {"stored", ds::stored_stream(ds::random_bytes(42, 61))},
      {"level6", ds::zlib_deflate(dfl::corpus_text(43, 900), 6, Z_DEFAULT_STRATEGY)},
  };
  for (auto& stream : streams) {
    size_t beats = (stream.second.size() + 7) / 8;
    for (int framing = 1; framing < ds::FRAME_CLASSES; framing++)
      for (size_t at : {size_t(0), size_t(1), beats / 2, beats - 2, beats - 1}) {
        std::string name = "frame_" + std::string(ds::framing_name(framing)) + "_" + stream.first +
                           "_b" + std::to_string(at);
        jobs.push_back(make_job(name, ds::framed_packet(stream.second, framing, at), kOutMaxAll, -1));
      }
  }
}

static void add_hostile_jobs(std::vector<Job>& jobs, uint64_t seed) {
  // Truncation at every byte of short streams
  std::vector<std::pair<std::string, Bytes>> shorts = {
      {"fixed", ds::fixed_stream(ds::match_tokens(51, 12, 30, 5))},
      {"dynamic", ds::dynamic_stream(ds::match_tokens(52, 40, 10, 2))},
      {"stored", ds::stored_stream(ds::random_bytes(53, 20), 7)},
      {"level6", ds::zlib_deflate(dfl::corpus_text(54, 200), 6, Z_DEFAULT_STRATEGY)},
      {"level1", ds::zlib_deflate(dfl::corpus_text(55, 150), 1, Z_DEFAULT_STRATEGY)},
      {"huffman", ds::zlib_deflate(dfl::corpus_text(56, 100), 6, Z_HUFFMAN_ONLY)},
  };
  for (auto& item : shorts)
    for (size_t size = 1; size < item.second.size(); size++) {
      bool near_end = size + 3 >= item.second.size();
      if (!long_run && size > 4 && !near_end && size % 4) continue;
      jobs.push_back(stream_job("trunc_" + item.first + "_" + std::to_string(size),
                                ds::truncate(item.second, size)));
    }

  // Random bit flips
  std::mt19937_64 rng(seed);
  std::vector<std::pair<std::string, Bytes>> flips = {
      {"level6", ds::zlib_deflate(dfl::corpus_text(57, 2000), 6, Z_DEFAULT_STRATEGY)},
      {"level9", ds::zlib_deflate(dfl::corpus_text(58, 1500), 9, Z_DEFAULT_STRATEGY)},
      {"fixed", ds::zlib_deflate(dfl::corpus_text(59, 800), 6, Z_FIXED)},
      {"stored", ds::stored_stream(ds::random_bytes(60, 300), 100)},
  };
  for (auto& item : flips)
    for (int i = 0; i < (long_run ? 40 : 12); i++) {
      size_t bit = rng() % (item.second.size() * 8);
      Bytes stream = ds::flip_bit(item.second, bit);
      if (i % 4 == 3) stream = ds::flip_bit(stream, rng() % (item.second.size() * 8));
      jobs.push_back(stream_job("flip_" + item.first + "_" + std::to_string(bit), stream, -1,
                                i % 5 == 4 ? uint32_t(rng() % 5000) : kOutMaxAll));
    }

  // Trailing bytes
  Bytes base = ds::zlib_deflate(dfl::corpus_text(61, 100), 6, Z_DEFAULT_STRATEGY);
  for (size_t extra : {1, 2, 7, 8, 9, 17})
    jobs.push_back(stream_job("trailing_" + std::to_string(extra),
                              ds::append(base, Bytes(extra, 0)), dfl::ST_TRAILING));
}

static void add_perf_jobs(std::vector<Job>& jobs) {
  Bytes text = dfl::corpus_text(71, 65536);
  Job level6 = stream_job("perf_level6_text", ds::zlib_deflate(text, 6, Z_DEFAULT_STRATEGY, ADE_DFL_INF_WINDOW_LOG),
                          dfl::ST_OK);
  level6.perf = true;
  jobs.push_back(level6);
  Job stored = stream_job("perf_stored", ds::stored_stream(ds::random_bytes(72, 65536)), dfl::ST_OK);
  stored.perf = true;
  jobs.push_back(stored);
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

int main(int argc, char** argv) {
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  uint64_t seed = plusarg(argc, argv, "+seed=", 1);
  long_run = plusarg(argc, argv, "+long=", 0);
  dfl::Params params = build_params();
  std::set<std::string> known;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+known=", 7)) known = read_known_failures(argv[i] + 7);

  std::vector<Job> jobs;
  add_zlib_jobs(jobs);
  add_case_jobs(jobs);
  add_chosen_jobs(jobs);
  add_limit_jobs(jobs);
  add_framing_jobs(jobs);
  add_hostile_jobs(jobs, seed);
  add_perf_jobs(jobs);

  // A stream given in hex replaces the list, for a rerun of a top-level case
  for (int i = 1; i < argc; i++) {
    if (strncmp(argv[i], "+stream=", 8)) continue;
    Bytes stream;
    for (const char* hex = argv[i] + 8; hex[0] && hex[1]; hex += 2)
      stream.push_back(std::stoi(std::string(hex, 2), nullptr, 16));
    jobs = {stream_job("stream", stream, -1, plusarg(argc, argv, "+out_max=", kOutMaxAll))};
  }

  // A name prefix picks a subset, for a rerun of a failing case
  for (int i = 1; i < argc; i++) {
    if (strncmp(argv[i], "+only=", 6)) continue;
    std::string prefix = argv[i] + 6;
    std::vector<Job> picked;
    for (const Job& job : jobs)
      if (!job.name.compare(0, prefix.size(), prefix)) picked.push_back(job);
    jobs = picked;
  }

  int model_disagree = 0;
  int status_count[dfl::ST_TRAILING + 1] = {0};
  for (Job& job : jobs) {
    predict(job, params);
    status_count[job.expect_status]++;
    if (job.intended >= 0 && job.intended != job.expect_status) {
      printf("FAIL model %s: %s, the stream was built for %s\n", job.name.c_str(),
             dfl::status_name(job.expect_status), dfl::status_name(job.intended));
      model_disagree++;
    }
  }
  printf("status mix:");
  for (int s = 0; s <= dfl::ST_TRAILING; s++)
    if (status_count[s]) printf(" %s %d", dfl::status_name(s), status_count[s]);
  printf("\n");

  // Jobs that end in a copy engine error, and each one's successor
  std::vector<Job> overlap;
  for (size_t i = 0; i < jobs.size(); i++) {
    bool copy_error = jobs[i].expect_status == dfl::ST_DISTANCE || jobs[i].expect_status == dfl::ST_OVERRUN;
    if (!copy_error) continue;
    overlap.push_back(jobs[i]);
    if (i + 1 < jobs.size()) overlap.push_back(jobs[i + 1]);
  }
  std::vector<Job> perf;
  for (const Job& job : jobs)
    if (job.perf || !job.name.compare(0, 5, "zlib_")) perf.push_back(job);

  Bench bench(context.get());
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+trace=", 7)) bench.trace = argv[i] + 7;
  bench.reset();

  // Each pass is one test. serial hands a job over after the previous one has
  // ended; overlap hands it over as soon as the decoder takes it, after jobs
  // that the copy engine stops; full runs at full rate with the cycle bound
  // and the figures; reset cuts a long job and runs the short jobs again.
  struct Pass {
    std::string name;
    std::vector<Job> jobs;
    double valid_p;
    double ready_p;
    bool serial;
    bool bound;
    uint64_t reset_after;
  };
  std::vector<Job> short_jobs;
  for (size_t i = 0; i < jobs.size(); i += 7)
    if (jobs[i].beats.size() < 40) short_jobs.push_back(jobs[i]);
  std::vector<Job> long_job;
  if (!jobs.empty()) long_job.push_back(jobs.back());
  std::vector<Pass> passes = {
      {"dfl_unit_dec_serial", jobs, 0.6, 0.5, true, false, 0},
      {"dfl_unit_dec_overlap", overlap, 0.7, 0.4, false, false, 0},
      {"dfl_unit_dec_full", perf, 1.0, 1.0, false, true, 0},
      {"dfl_unit_dec_reset", long_job, 0.9, 0.9, false, false, 3000},
  };

  int unexpected = model_disagree + bench.fail_count();
  int expected = 0;
  for (Pass& pass : passes) {
    int failed = 0;
    size_t checked = 0;
    if (pass.reset_after) {
      bench.run(pass.jobs, pass.valid_p, pass.ready_p, seed * 7 + 2, false, pass.reset_after);
      bench.reset();
      pass.jobs = short_jobs;
    }
    int fails_before = bench.fail_count();
    uint64_t first_cycle = bench.cycle();
    bool finished = bench.run(pass.jobs, pass.valid_p, pass.ready_p, seed * 7 + passes.size(), pass.serial);
    failed += bench.fail_count() - fails_before;
    for (Job& job : pass.jobs) {
      if (!finished && !job.done) continue;
      checked++;
      if (!check_job(job, pass.bound)) {
        failed++;
        int shown = 0;
        for (const std::string& error : job.errors)
          if (shown++ < 3) printf("  %s/%s: %s\n", pass.name.c_str(), job.name.c_str(), error.c_str());
      }
      if (pass.bound && job.perf && job.ended && job.end_cycle > job.start_cycle) {
        double cycles = job.end_cycle - job.start_cycle;
        printf("perf %-18s %8u bytes out %7zu symbols %8.0f cycles: %.3f cycles/symbol, %.2f bytes/cycle\n",
               job.name.c_str(), job.copy.produced, job.expect_symbols.size(), cycles,
               cycles / std::max<size_t>(1, job.expect_symbols.size()), job.copy.produced / cycles);
      }
    }
    if (!finished) failed++;
    const char* verdict = failed ? (known.count(pass.name) ? "XFAIL" : "FAIL")
                                 : (known.count(pass.name) ? "XPASS" : "PASS");
    printf("%-6s %-24s %zu jobs checked, %d failed, %llu cycles\n", verdict, pass.name.c_str(), checked,
           failed, (unsigned long long)(bench.cycle() - first_cycle));
    if (failed && known.count(pass.name))
      expected++;
    else if (failed)
      unexpected++;
  }

  printf("%zu jobs, %d model disagreements, %d unexpected and %d expected failures, %llu cycles\n",
         jobs.size(), model_disagree, unexpected, expected, (unsigned long long)bench.cycle());
  printf("%s\n", unexpected ? "FAIL" : "PASS");
  return unexpected ? 1 : 0;
}
