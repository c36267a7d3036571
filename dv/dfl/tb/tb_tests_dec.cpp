// ============================================================================
// tb_tests_dec.cpp : DEFLATE decompress direction tests
// ============================================================================

#include <zlib.h>

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>

#include "dfl_streams.h"
#include "tb_tests.h"

namespace tb {

namespace {

namespace ds = dfl_streams;
using ds::Bytes;
using ds::RawHeader;

constexpr uint32_t kOutMaxAll = (1u << 24) - 1;
constexpr size_t kPerfBytes = 1 << 19;
constexpr uint64_t kTextSeed = 2026;
constexpr double kTextTarget = 2.0;    // output bytes per cycle, zlib level 6 text
constexpr double kStoredTarget = 6.0;  // output bytes per cycle, stored blocks

uint32_t inf_window(Env& env) { return 1u << env.params().inf_window_log; }

// A stream as one job with its own packet
int submit_packet(Env& env, const ds::Packet& packet, uint32_t out_max) {
  Job job;
  job.op = kDecompress;
  job.in_len = packet.job_in_len;
  job.out_max = out_max;
  return env.submit(job, packet.beats);
}

// A zlib stream must come back as the bytes it was made from
struct Known {
  int id;
  Bytes data;
  std::string name;
};

void check_known(Env& env, const std::vector<Known>& known) {
  for (const Known& item : known) {
    const JobRecord& record = env.job(item.id);
    if (record.cpl.status != dfl::ST_OK || record.out != item.data) {
      env.fail("%s: status %s, %zu bytes out, expected OK and the %zu bytes zlib compressed",
               item.name.c_str(), dfl::status_name(record.cpl.status), record.out.size(),
               item.data.size());
    }
  }
}

// Status a stream was built to end with, against the completion
struct Intended {
  int id;
  int status;
  std::string name;
};

void check_intended(Env& env, const std::vector<Intended>& intended) {
  for (const Intended& item : intended) {
    const JobRecord& record = env.job(item.id);
    if (record.cpl.status != item.status) {
      env.fail("%s: status %s, the stream was built for %s", item.name.c_str(),
               dfl::status_name(record.cpl.status), dfl::status_name(item.status));
    }
  }
}

// Input bytes of every job from first_id on whose result differs from the
// model, for a rerun at the unit level
void dump_mismatches(Env& env, int first_id) {
  int shown = 0;
  for (size_t id = first_id; id < env.job_count() && shown < 4; ++id) {
    const JobRecord& record = env.job(id);
    if (record.cpl.status == record.expect.status && record.out == record.expect.out) continue;
    std::string hex;
    char text[4];
    for (uint8_t value : packet_bytes(record.packet)) {
      std::snprintf(text, sizeof(text), "%02x", value);
      hex += text;
    }
    std::printf("job %zu: in_len %u out_max %u status %s, model %s, input %s\n", id, record.job.in_len,
                record.job.out_max, dfl::status_name(record.cpl.status),
                dfl::status_name(record.expect.status), hex.c_str());
    ++shown;
  }
}

void set_backpressure(Env& env, double in_valid, double out_ready) {
  env.in_valid_probability[kDecompress] = in_valid;
  env.out_ready_probability[kDecompress] = out_ready;
}

// Short streams of each block type
std::vector<std::pair<std::string, Bytes>> short_streams(Env& env) {
  return {
      {"fixed", ds::fixed_stream(ds::match_tokens(env.random(), 12, 30, 5))},
      {"dynamic", ds::dynamic_stream(ds::match_tokens(env.random(), 40, 10, 2))},
      {"stored", ds::stored_stream(ds::random_bytes(env.random(), 20), 7)},
      {"level6", ds::zlib_deflate(text_bytes(61, 200), 6, Z_DEFAULT_STRATEGY)},
      {"level1", ds::zlib_deflate(text_bytes(62, 150), 1, Z_DEFAULT_STRATEGY)},
      {"huffman", ds::zlib_deflate(text_bytes(63, 100), 6, Z_HUFFMAN_ONLY)},
  };
}

}  // namespace

// ============================================================================
// Streams of zlib
// ============================================================================

TB_TEST(dfl_dec_zlib) {
  std::vector<Known> known;
  const std::vector<std::pair<std::string, Bytes>> inputs = {
      {"text", text_bytes(101, 8000)},
      {"short_text", text_bytes(102, 700)},
      {"random", random_bytes(env.rng(), 3000)},
      {"runs", ds::runs_bytes(env.random(), 10000)},
      {"zeros", Bytes(10000, 0)},
      {"one", Bytes(1, 'q')},
      {"empty", Bytes()},
  };
  for (const auto& input : inputs) {
    for (const ds::ZlibSetting& setting : ds::zlib_settings()) {
      const Bytes stream = ds::zlib_deflate(input.second, setting.level, setting.strategy);
      const int id = env.decompress(stream, kOutMaxAll);
      known.push_back({id, input.second, input.first + "/" + setting.name});
    }
  }
  env.run_until_idle();
  check_known(env, known);
}

TB_TEST(dfl_dec_zlib_long) {
  std::vector<Known> known;
  const Bytes text = text_bytes(103, 200000);
  for (const ds::ZlibSetting& setting : ds::zlib_settings()) {
    const int id = env.decompress(ds::zlib_deflate(text, setting.level, setting.strategy), kOutMaxAll);
    known.push_back({id, text, std::string("text200k/") + setting.name});
  }
  env.run_until_idle();
  check_known(env, known);
}

// ============================================================================
// Every status code
// ============================================================================

TB_TEST(dfl_dec_status_codes) {
  std::vector<Intended> intended;
  for (const auto& list : {ds::header_cases(), ds::block_cases(), ds::symbol_cases()}) {
    for (const ds::Case& item : list) {
      intended.push_back({env.decompress(item.stream, kOutMaxAll), item.status, item.name});
    }
  }

  // LENGTH, with a null packet and with data
  Job job;
  job.op = kDecompress;
  job.in_len = 0;
  job.out_max = kOutMaxAll;
  intended.push_back({env.submit(job, dfl::make_packet({})), dfl::ST_LENGTH, "length_null"});
  intended.push_back({env.submit(job, dfl::make_packet(text_bytes(104, 30))), dfl::ST_LENGTH,
                      "length_data"});

  // FRAMING, TRUNCATED, TRAILING and OVERRUN
  const Bytes stream = ds::zlib_deflate(text_bytes(105, 500), 6, Z_DEFAULT_STRATEGY);
  intended.push_back({submit_packet(env, ds::framed_packet(stream, ds::FRAME_KEEP_GAP, 2), kOutMaxAll),
                      dfl::ST_FRAMING, "framing_keep_gap"});
  intended.push_back({env.decompress(ds::truncate(stream, stream.size() / 2), kOutMaxAll),
                      dfl::ST_TRUNCATED, "truncated_half"});
  intended.push_back({env.decompress(ds::append(stream, {0, 0}), kOutMaxAll), dfl::ST_TRAILING,
                      "trailing_two"});
  intended.push_back({env.decompress(stream, 100), dfl::ST_OVERRUN, "overrun_100"});
  env.run_until_idle();
  check_intended(env, intended);

  for (int code = dfl::ST_OK; code <= dfl::ST_TRAILING; ++code) {
    if (env.err_counts[code] == 0) env.fail("no completion with status %s", dfl::status_name(code));
  }
}

// ============================================================================
// Backpressure
// ============================================================================

TB_TEST(dfl_dec_backpressure) {
  std::vector<Known> known;
  const int first_id = static_cast<int>(env.job_count());
  for (const auto& rates : {std::make_pair(0.3, 0.2), std::make_pair(1.0, 0.1), std::make_pair(0.1, 1.0)}) {
    set_backpressure(env, rates.first, rates.second);
    for (const ds::ZlibSetting& setting : ds::zlib_settings()) {
      const Bytes text = text_bytes(env.random() % 1000, 1500);
      known.push_back({env.decompress(ds::zlib_deflate(text, setting.level, setting.strategy), kOutMaxAll),
                       text, std::string("backpressure/") + setting.name});
    }
    env.decompress(ds::zlib_deflate(text_bytes(111, 2000), 6, Z_DEFAULT_STRATEGY), 1000);
    env.decompress(ds::truncate(ds::zlib_deflate(text_bytes(112, 2000), 6, Z_DEFAULT_STRATEGY), 300), kOutMaxAll);
    env.decompress(ds::window_stream(env.random(), 600, 601, 5, nullptr), kOutMaxAll);
    env.run_until_idle();
  }
  check_known(env, known);
  dump_mismatches(env, first_id);
}

// ============================================================================
// Hostile input
// ============================================================================

TB_TEST(dfl_dec_truncation) {
  const int first_id = static_cast<int>(env.job_count());
  for (const auto& item : short_streams(env)) {
    for (size_t size = 1; size < item.second.size(); ++size) {
      env.decompress(ds::truncate(item.second, size), kOutMaxAll);
    }
  }
  env.run_until_idle();
  dump_mismatches(env, first_id);
}

TB_TEST(dfl_dec_bit_flips) {
  const int first_id = static_cast<int>(env.job_count());
  const std::vector<Bytes> streams = {
      ds::zlib_deflate(text_bytes(106, 3000), 6, Z_DEFAULT_STRATEGY),
      ds::zlib_deflate(text_bytes(107, 1500), 9, Z_DEFAULT_STRATEGY),
      ds::zlib_deflate(text_bytes(108, 1000), 6, Z_FIXED),
      ds::dynamic_stream(ds::match_tokens(env.random(), 100, 40, 3)),
      ds::stored_stream(random_bytes(env.rng(), 300), 100),
  };
  for (int round = 0; round < 50; ++round) {
    for (const Bytes& stream : streams) {
      Bytes flipped = ds::flip_bit(stream, env.random() % (stream.size() * 8));
      if (round % 4 == 3) flipped = ds::flip_bit(flipped, env.random() % (stream.size() * 8));
      const uint32_t out_max = round % 5 == 4 ? static_cast<uint32_t>(env.random() % 4000) : kOutMaxAll;
      env.decompress(flipped, out_max);
    }
  }
  env.run_until_idle();
  dump_mismatches(env, first_id);
}

TB_TEST(dfl_dec_framing) {
  const int first_id = static_cast<int>(env.job_count());
  const std::vector<std::pair<std::string, Bytes>> streams = {
      {"fixed", ds::fixed_stream(ds::match_tokens(env.random(), 30, 20, 7))},
      {"stored", ds::stored_stream(random_bytes(env.rng(), 61))},
      {"level6", ds::zlib_deflate(text_bytes(109, 900), 6, Z_DEFAULT_STRATEGY)},
  };
  for (const auto& item : streams) {
    const size_t beats = (item.second.size() + 7) / 8;
    for (int framing = 1; framing < ds::FRAME_CLASSES; ++framing) {
      for (size_t at : {size_t{0}, size_t{1}, beats / 2, beats - 2, beats - 1}) {
        submit_packet(env, ds::framed_packet(item.second, framing, at), kOutMaxAll);
      }
    }
  }
  env.run_until_idle();
  dump_mismatches(env, first_id);
}

TB_TEST(dfl_dec_empty_stored) {
  std::vector<Known> known;
  const Bytes tail = random_bytes(env.rng(), 3000);
  known.push_back({env.decompress(ds::empty_stored_stream(5000, {}), kOutMaxAll), {}, "empty_5000"});
  known.push_back({env.decompress(ds::empty_stored_stream(700, tail), kOutMaxAll), tail, "empty_700_tail"});
  const Bytes small = random_bytes(env.rng(), 500);
  known.push_back({env.decompress(ds::stored_stream(small, 1), kOutMaxAll), small, "stored_of_1"});
  env.run_until_idle();
  check_known(env, known);
}

// ============================================================================
// Chosen matches
// ============================================================================

TB_TEST(dfl_dec_distances) {
  std::vector<Known> known;
  for (int distance = 1; distance <= 7; ++distance) {
    for (int length : {3, 4, 5, 7, 8, 9, 15, 16, 17, 64, 200, 257, 258}) {
      const auto tokens = ds::match_tokens(env.random(), distance, length, distance);
      const Bytes data = ds::expand(tokens);
      const std::string tag = "d" + std::to_string(distance) + "_l" + std::to_string(length);
      known.push_back({env.decompress(ds::fixed_stream(tokens), kOutMaxAll), data, "fixed_" + tag});
      known.push_back({env.decompress(ds::dynamic_stream(tokens), kOutMaxAll), data, "dynamic_" + tag});
    }
  }

  // The window exactly, once from its first byte and once from further on
  const uint32_t window = std::min<uint32_t>(inf_window(env), 32768);
  Bytes expected;
  Bytes stream = ds::window_stream(env.random(), window, window, 258, &expected);
  known.push_back({env.decompress(stream, kOutMaxAll), expected, "window_exact"});
  stream = ds::window_stream(env.random(), window + 1000, window, 3, &expected);
  known.push_back({env.decompress(stream, kOutMaxAll), expected, "window_exact_later"});
  env.run_until_idle();
  check_known(env, known);

  // One beyond the bytes sent, and one beyond the window where a distance
  // code reaches it
  std::vector<Intended> intended;
  stream = ds::window_stream(env.random(), 1000, 1001, 5, nullptr);
  intended.push_back({env.decompress(stream, kOutMaxAll), dfl::ST_DISTANCE, "beyond_sent"});
  if (inf_window(env) < 32768) {
    stream = ds::window_stream(env.random(), inf_window(env) + 100, inf_window(env) + 1, 5, nullptr);
    intended.push_back({env.decompress(stream, kOutMaxAll), dfl::ST_DISTANCE, "beyond_window"});
  }
  env.run_until_idle();
  check_intended(env, intended);
}

TB_TEST(dfl_dec_len258) {
  std::vector<Known> known;
  for (bool use_284 : {false, true}) {
    for (int distance : {1, 3, 8, 300}) {
      const auto tokens = ds::match_tokens(env.random(), std::max(distance, 10), 258, distance, use_284);
      const Bytes data = ds::expand(tokens);
      const std::string tag = std::string(use_284 ? "284" : "285") + "_d" + std::to_string(distance);
      known.push_back({env.decompress(ds::fixed_stream(tokens), kOutMaxAll), data, "fixed_" + tag});
      known.push_back({env.decompress(ds::dynamic_stream(tokens), kOutMaxAll), data, "dynamic_" + tag});
    }
  }
  env.run_until_idle();
  check_known(env, known);
}

// ============================================================================
// Longest codes
// ============================================================================

// Literal counts that follow the Fibonacci numbers give a Huffman tree deeper
// than 15, so the limited code has 15-bit codes and the code-length code
// needs all 19 entries of HCLEN. The hand-built and zlib streams both carry it.
TB_TEST(dfl_dec_long_codes) {
  std::vector<Known> known;
  for (int symbols : {18, 22}) {
    Bytes data;
    uint32_t previous = 1;
    uint32_t count = 1;
    for (int sym = 0; sym < symbols; ++sym) {
      data.insert(data.end(), count, static_cast<uint8_t>(0x20 + 3 * sym));
      const uint32_t next = previous + count;
      previous = count;
      count = next;
    }
    // Spread the bytes so no run or repeat gives the encoders a match
    for (size_t i = data.size() - 1; i > 0; --i) {
      std::swap(data[i], data[env.random() % (i + 1)]);
    }
    if (data.size() > inf_window(env)) data.resize(inf_window(env));
    const std::string tag = std::to_string(symbols);
    known.push_back({env.decompress(ds::dynamic_stream(ds::literals(data)), kOutMaxAll), data,
                     "dynamic_" + tag});
    known.push_back({env.decompress(ds::zlib_deflate(data, 6, Z_HUFFMAN_ONLY), kOutMaxAll), data,
                     "huffman_" + tag});
  }
  env.run_until_idle();
  check_known(env, known);
}

// ============================================================================
// Output limit
// ============================================================================

TB_TEST(dfl_dec_out_max) {
  const int first_id = static_cast<int>(env.job_count());
  std::vector<Intended> intended;

  // Shorter than the smallest window, so every build takes its distances
  constexpr uint32_t kSize = 3000;
  const Bytes text = text_bytes(110, kSize);
  const std::vector<std::pair<std::string, Bytes>> streams = {
      {"level6", ds::zlib_deflate(text, 6, Z_DEFAULT_STRATEGY)},
      {"stored", ds::stored_stream(text)},
      {"fixed", ds::zlib_deflate(text, 6, Z_FIXED)},
  };
  for (const auto& item : streams) {
    intended.push_back({env.decompress(item.second, kSize), dfl::ST_OK, item.first + "_exact"});
    intended.push_back({env.decompress(item.second, kSize - 1), dfl::ST_OVERRUN, item.first + "_one_short"});
    intended.push_back({env.decompress(item.second, 0), dfl::ST_OVERRUN, item.first + "_zero"});
    for (int i = 0; i < 6; ++i) {
      const uint32_t out_max = static_cast<uint32_t>(env.random() % kSize);
      intended.push_back({env.decompress(item.second, out_max), dfl::ST_OVERRUN, item.first + "_random"});
    }
  }

  // A match that crosses the limit, and one that ends on it
  const auto tokens = ds::match_tokens(env.random(), 4, 200, 3);
  const Bytes match = ds::fixed_stream(tokens);
  for (uint32_t out_max : {4u, 5u, 100u, 203u}) {
    intended.push_back({env.decompress(match, out_max), dfl::ST_OVERRUN, "match_" + std::to_string(out_max)});
  }
  intended.push_back({env.decompress(match, 204), dfl::ST_OVERRUN, "match_then_literal"});
  intended.push_back({env.decompress(match, 209), dfl::ST_OK, "match_exact"});

  // A short stream that expands far past its limit
  const Bytes zeros = ds::zlib_deflate(Bytes(200000, 0), 9, Z_DEFAULT_STRATEGY);
  intended.push_back({env.decompress(zeros, 65536), dfl::ST_OVERRUN, "expand_64k"});
  intended.push_back({env.decompress(zeros, 199999), dfl::ST_OVERRUN, "expand_one_short"});

  // Nothing to send fits a limit of zero
  intended.push_back({env.decompress(ds::fixed_stream({}), 0), dfl::ST_OK, "empty_zero"});
  intended.push_back({env.decompress(ds::empty_stored_stream(10, {}), 0), dfl::ST_OK, "stored_empty_zero"});
  env.run_until_idle();
  check_intended(env, intended);
  dump_mismatches(env, first_id);
}

// ============================================================================
// Cycle bound
// ============================================================================

// Cycles of one pair of rebuild_stream by the stage bounds of the
// microarchitecture document (section 8.9): the dynamic block's three header
// fields, code-length build, four code-length symbols, table build and end of
// block, then the fixed block's header, table build and end of block
constexpr uint64_t kPairStageCycles = (3 + 29 + 9 + 164 + 2) + (1 + 164 + 2);

// Streams that cost the decoder the most cycles per input bit, each as the
// only job in flight with both ports at full rate. The completion must come
// within 1,024 + 128 x job_in_len + 2 x OUT_BYTES + the input beats of the
// first input beat (interface datasheet section 7), and each pair of a
// rebuild stream within the sum of its stage bounds.
TB_TEST(dfl_dec_cycle_bound) {
  set_backpressure(env, 1.0, 1.0);
  env.poll_gap_max = 0;
  env.axi_delay_max = 0;
  env.axi_ready_probability = 1.0;

  // One byte for the stored tail and for the dynamic block ahead of each job
  const Bytes one = {0x5a};
  RawHeader bad_clen;
  bad_clen.hclen = 19;
  bad_clen.clen = std::vector<uint8_t>(19, 1);
  ds::BitWriter header_only;
  ds::put_raw_dynamic(header_only, bad_clen, true);
  header_only.bits(0, 40);

  constexpr int kFewPairs = 8;
  constexpr int kManyPairs = 64;
  const std::vector<std::pair<std::string, Bytes>> streams = {
      {"rebuild_1", ds::rebuild_stream(1)},
      {"rebuild_8", ds::rebuild_stream(kFewPairs)},
      {"rebuild_64", ds::rebuild_stream(kManyPairs)},
      {"fixed_empty", ds::fixed_stream({})},
      {"clen_over", header_only.bytes()},
      {"empty_stored_200", ds::empty_stored_stream(200, one)},
      {"zeros_level9", ds::zlib_deflate(Bytes(100000, 0), 9, Z_DEFAULT_STRATEGY)},
      {"text_huffman", ds::zlib_deflate(text_bytes(114, 4000), 6, Z_HUFFMAN_ONLY)},
  };

  double worst = 0.0;
  std::string worst_name;
  std::map<std::string, uint64_t> taken_by_name;
  for (const auto& item : streams) {
    // A dynamic block first, so the fixed tables are not kept from earlier
    env.decompress(ds::dynamic_stream(ds::literals(one)), kOutMaxAll);
    env.run_until_idle();
    const int id = env.decompress(item.second, kOutMaxAll);
    env.run_until_idle();
    const JobRecord& record = env.job(id);
    const uint64_t bound = 1024 + 128 * uint64_t{record.job.in_len} + 2 * uint64_t{record.cpl.out_bytes} +
                           record.packet.size();
    const uint64_t taken = record.cpl_cycle - record.first_in_cycle;
    const double share = static_cast<double>(taken) / static_cast<double>(bound);
    taken_by_name[item.first] = taken;
    std::printf("%s: %u bytes in, %u bytes out, status %s, %llu cycles, bound %llu (%.1f %%)\n",
                item.first.c_str(), record.job.in_len, record.cpl.out_bytes,
                dfl::status_name(record.cpl.status), static_cast<unsigned long long>(taken),
                static_cast<unsigned long long>(bound), 100.0 * share);
    if (taken > bound) {
      env.fail("%s: completion read %llu cycles after the first input beat, bound %llu", item.first.c_str(),
               static_cast<unsigned long long>(taken), static_cast<unsigned long long>(bound));
    }
    if (share > worst) {
      worst = share;
      worst_name = item.first;
    }
  }
  std::printf("most of the bound: %s at %.1f %%\n", worst_name.c_str(), 100.0 * worst);

  // The cost of a pair, from the difference of two rebuild streams
  const double pair = static_cast<double>(taken_by_name["rebuild_64"] - taken_by_name["rebuild_8"]) /
                      static_cast<double>(kManyPairs - kFewPairs);
  std::printf("rebuild pair: %.1f cycles, stage bounds %llu (%.1f %%)\n", pair,
              static_cast<unsigned long long>(kPairStageCycles), 100.0 * pair / kPairStageCycles);
  if (pair > static_cast<double>(kPairStageCycles)) {
    env.fail("a rebuild pair takes %.1f cycles, above the %llu of its stage bounds", pair,
             static_cast<unsigned long long>(kPairStageCycles));
  }
}

// ============================================================================
// Performance
// ============================================================================

namespace {

// One job at full rate, output bytes per cycle from the first input beat to
// the last output beat
void measure(Env& env, const char* name, const Bytes& stream, const Bytes& data, double target) {
  set_backpressure(env, 1.0, 1.0);
  env.poll_gap_max = 256;
  const int id = env.decompress(stream, kOutMaxAll);
  env.run_until_idle();
  const JobRecord& record = env.job(id);
  if (record.out != data) env.fail("%s: output differs from the bytes zlib compressed", name);
  const uint64_t cycles = record.last_out_cycle - record.first_in_cycle + 1;
  const double rate = static_cast<double>(record.out.size()) / static_cast<double>(cycles);
  std::printf("%s: %zu bytes in, %zu bytes out, %llu cycles from first input to last output beat, "
              "%.2f output bytes per cycle, target %.1f\n",
              name, stream.size(), record.out.size(), static_cast<unsigned long long>(cycles), rate,
              target);
  if (rate < target) env.fail("%s: %.2f output bytes per cycle, below the target of %.1f", name, rate, target);
}

}  // namespace

TB_TEST(dfl_perf_inflate_text) {
  const Bytes text = text_bytes(kTextSeed, kPerfBytes);
  const Bytes stream = ds::zlib_deflate(text, 6, Z_DEFAULT_STRATEGY);
  measure(env, "decompress, text corpus at zlib level 6", stream, text, kTextTarget);
}

TB_TEST(dfl_perf_inflate_stored) {
  const Bytes data = random_bytes(env.rng(), kPerfBytes);
  measure(env, "decompress, stored blocks", ds::stored_stream(data), data, kStoredTarget);
}

// ============================================================================
// A job queued behind one that fails on its last match
// ============================================================================

namespace {

struct QueuedPair {
  int failing = -1;
  int next = -1;
};

// Both packets offered in every cycle, the second right after the first, and
// both jobs offered at once, so the second is accepted while the first runs
QueuedPair queue_pair(Env& env, const Bytes& failing, uint32_t out_max, const Bytes& next) {
  env.in_valid_probability[kDecompress] = 1.0;
  env.packet_gap_max = 0;
  env.job_gap_max = 0;
  QueuedPair pair;
  pair.failing = env.decompress(failing, out_max);
  pair.next = env.decompress(next, kOutMaxAll);
  return pair;
}

void check_pair(Env& env, const QueuedPair& pair, int status, const Bytes& next_data, const std::string& name) {
  const JobRecord& failing = env.job(pair.failing);
  const JobRecord& next = env.job(pair.next);
  if (failing.expect.status != status) {
    env.fail("%s: test error, the model gives %s for the first job, not %s", name.c_str(),
             dfl::status_name(failing.expect.status), dfl::status_name(status));
  }
  if (failing.cpl.status != status || failing.out != failing.expect.out) {
    env.fail("%s: first job %s with %zu bytes, expected %s with the model's %zu bytes", name.c_str(),
             dfl::status_name(failing.cpl.status), failing.out.size(), dfl::status_name(status),
             failing.expect.out.size());
  }
  const uint32_t crc = static_cast<uint32_t>(crc32(0, next_data.data(), static_cast<uInt>(next_data.size())));
  if (next.cpl.status != dfl::ST_OK || next.out != next_data || next.cpl.out_bytes != next_data.size() ||
      next.cpl.crc != crc) {
    env.fail("%s: queued job %s, %zu bytes sent, OUT_BYTES %u, CRC %08x; expected OK, %zu bytes, CRC %08x",
             name.c_str(), dfl::status_name(next.cpl.status), next.out.size(), next.cpl.out_bytes, next.cpl.crc,
             next_data.size(), crc);
  }
  std::printf("%s: first job of %u bytes, job_out_max %u, %s after %zu bytes (last beat in cycle %llu), "
              "queued job of %u bytes accepted in cycle %llu, %s with %zu bytes\n",
              name.c_str(), failing.job.in_len, failing.job.out_max, dfl::status_name(failing.cpl.status),
              failing.out.size(),
              static_cast<unsigned long long>(failing.last_out_cycle), next.job.in_len,
              static_cast<unsigned long long>(next.accept_cycle), dfl::status_name(next.cpl.status),
              next.out.size());
  if (next.accept_cycle == 0 || next.accept_cycle >= failing.last_out_cycle) {
    env.fail("%s: queued job accepted in cycle %llu, not before the first job's last beat in cycle %llu",
             name.c_str(), static_cast<unsigned long long>(next.accept_cycle),
             static_cast<unsigned long long>(failing.last_out_cycle));
  }
}

}  // namespace

// 4,000 bytes of 'a' under Z_RLE: one literal, matches of 258 at distance 1,
// and a shorter last match that passes job_out_max
TB_TEST(dfl_dec_queued_overrun) {
  env.out_ready_probability[kDecompress] = 1.0;
  const Bytes run = ds::zlib_deflate(Bytes(4000, 'a'), 6, Z_RLE);
  const Bytes text = text_bytes(121, 1000);
  const QueuedPair pair = queue_pair(env, run, 3990, ds::zlib_deflate(text, 6, Z_DEFAULT_STRATEGY));
  env.run_until_idle();
  check_pair(env, pair, dfl::ST_OVERRUN, text, "rle_overrun");
}

// One literal, ten matches of 258 at distance 1, then a match at distance
// 4,097, past the 2,581 bytes sent and past INF_WINDOW of the smallest build
TB_TEST(dfl_dec_queued_distance) {
  env.out_ready_probability[kDecompress] = 1.0;
  std::vector<ds::Token> tokens = {ds::literal('a')};
  for (int i = 0; i < 10; ++i) tokens.push_back(ds::match(258, 1));
  tokens.push_back(ds::match(258, 4097));
  const Bytes text = text_bytes(122, 1000);
  const Bytes next = ds::zlib_deflate(text, 6, Z_DEFAULT_STRATEGY);
  const QueuedPair fixed = queue_pair(env, ds::fixed_stream(tokens), kOutMaxAll, next);
  env.run_until_idle();
  check_pair(env, fixed, dfl::ST_DISTANCE, text, "fixed_distance");
  const QueuedPair dynamic = queue_pair(env, ds::dynamic_stream(tokens), kOutMaxAll, next);
  env.run_until_idle();
  check_pair(env, dynamic, dfl::ST_DISTANCE, text, "dynamic_distance");
}

// Random pairs: the first job fails with OVERRUN or DISTANCE on its last
// match, the second follows at once, and the output sees random backpressure.
// The streams come from a generator of their own, so they do not change with
// the design's timing, which draws on the harness generator.
TB_TEST(dfl_dec_queued_random) {
  const uint32_t window = std::min<uint32_t>(inf_window(env), 32768);
  std::mt19937_64 rng(env.random());
  const auto draw = [&rng](uint64_t range) { return rng() % range; };
  const auto coin = [&rng] { return (rng() & 1) != 0; };
  constexpr int kRounds = 24;
  int wrong = 0;
  for (int round = 0; round < kRounds; ++round) {
    env.out_ready_probability[kDecompress] = round % 4 == 0 ? 1.0 : 0.2 + 0.8 * draw(1000) / 1000.0;

    // Prefix of literals and valid matches
    const Bytes prefix = coin() ? text_bytes(draw(1000), 1 + draw(200)) : random_bytes(rng, 1 + draw(200));
    std::vector<ds::Token> tokens = ds::literals(prefix);
    uint32_t sent = static_cast<uint32_t>(prefix.size());
    const int matches = static_cast<int>(draw(12));
    for (int i = 0; i < matches; ++i) {
      const int length = coin() ? 258 : 3 + static_cast<int>(draw(256));
      const int distance = 1 + static_cast<int>(draw(std::min<uint32_t>(sent, 300)));
      tokens.push_back(ds::match(length, distance));
      sent += static_cast<uint32_t>(length);
    }

    // The failing match, always the last symbol of the stream
    const bool overrun = coin();
    const int length = coin() ? 258 : 3 + static_cast<int>(draw(256));
    uint32_t out_max = kOutMaxAll;
    int distance = 0;
    if (overrun) {
      distance = 1 + static_cast<int>(draw(std::min<uint32_t>(sent, 64)));
      out_max = sent + static_cast<uint32_t>(draw(static_cast<uint32_t>(length)));
    } else {
      distance = static_cast<int>(sent + 1 + draw(window - sent));
    }
    tokens.push_back(ds::match(length, distance));
    const Bytes failing = coin() ? ds::fixed_stream(tokens) : ds::dynamic_stream(tokens);

    // The queued job: zlib text, or short-distance matches that would read
    // the first job's bytes if its history leaked
    Bytes data;
    Bytes next;
    if (draw(10) < 6) {
      data = text_bytes(draw(1000), 100 + draw(3000));
      next = ds::zlib_deflate(data, 6, Z_DEFAULT_STRATEGY);
    } else {
      const int prefix_len = 1 + static_cast<int>(draw(8));
      const auto next_tokens = ds::match_tokens(rng(), prefix_len, 3 + static_cast<int>(draw(256)),
                                                1 + static_cast<int>(draw(prefix_len)));
      data = ds::expand(next_tokens);
      next = coin() ? ds::fixed_stream(next_tokens) : ds::dynamic_stream(next_tokens);
    }

    const int errors = env.errors();
    const QueuedPair pair = queue_pair(env, failing, out_max, next);
    env.run_until_idle();
    check_pair(env, pair, overrun ? dfl::ST_OVERRUN : dfl::ST_DISTANCE, data,
               "round " + std::to_string(round));
    if (env.errors() != errors) ++wrong;
  }
  std::printf("%d of %d pairs wrong\n", wrong, kRounds);
}

}  // namespace tb
