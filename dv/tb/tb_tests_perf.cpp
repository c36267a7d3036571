// ============================================================================
// tb_tests_perf.cpp : throughput and compression targets
// ============================================================================

#include <algorithm>
#include <cstdio>

#include "corpus.h"
#include "tb_check.h"
#include "tb_data.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr double kSealTarget = 7.5;
constexpr double kOpenTarget = 6.0;
constexpr double kRatioTarget = 1.15;

double rate(Env& env, const std::vector<int>& ids, size_t bytes) {
  uint64_t first = ~uint64_t{0};
  uint64_t last = 0;
  for (int id : ids) {
    if (!env.first_in_cycle.count(id) || !env.last_out_cycle.count(id)) return 0.0;
    first = std::min(first, env.first_in_cycle[id]);
    last = std::max(last, env.last_out_cycle[id]);
  }
  return last > first ? static_cast<double>(bytes) / static_cast<double>(last - first + 1) : 0.0;
}

// Sustained rate: input starts of the first and last record span all records but the last
double sustained(Env& env, const std::vector<int>& ids, size_t bytes_per_record) {
  if (ids.size() < 2 || !env.first_in_cycle.count(ids.front()) || !env.first_in_cycle.count(ids.back())) return 0.0;
  const uint64_t span = env.first_in_cycle[ids.back()] - env.first_in_cycle[ids.front()];
  return span ? static_cast<double>((ids.size() - 1) * bytes_per_record) / static_cast<double>(span) : 0.0;
}

void report(Env& env, const char* what, double value, double limit, bool at_least) {
  const bool met = at_least ? value >= limit : value <= limit;
  std::printf("target: %-34s %6.3f %s %5.2f %s\n", what, value, at_least ? ">=" : "<=", limit, met ? "met" : "MISSED");
  if (!met) env.fail("target %s missed: %.3f", what, value);
}

ade::Job seal_job(int ctx, size_t length, int granule) {
  ade::Job job;
  job.op = ade::kSeal;
  job.ctx = ctx;
  job.tag = -1;
  job.length = static_cast<int>(length);
  job.granule = granule;
  return job;
}

// ============================================================================
// Seal throughput with the open stream running
// ============================================================================

struct SealRun {
  const char* name;
  int kind;  // 0 text, 1 random
  int granule;
};

// Nine 16 KiB seals per run on one context while 8 KiB records open on another
void seal_rate_runs(Env& env, const SealRun* runs, size_t count) {
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  env.job_gap_max = 0;
  const ade::KeyLoad seal_key = random_key(env, 30, true);
  const ade::KeyLoad open_key = random_key(env, 31, false);
  env.load_key(seal_key);
  env.load_key(open_key);
  ade::Model shadow(env.model().params());
  shadow.key_load(open_key);
  if (!env.run_until_idle()) return;

  const int records = 9;
  for (size_t r = 0; r < count; ++r) {
    const SealRun& run = runs[r];
    std::vector<int> ids;
    for (int i = 0; i < records; ++i) {
      ids.push_back(env.seal(30, make_data(env.rng(), run.kind, 16384), run.granule));
      ade::Packet packet;
      packet.bytes = ade::corpus_text(env.rng()(), 8192);
      env.open(31, shadow.seal(seal_job(31, 8192, 0), packet).bytes);
    }
    if (!env.run_until_idle()) return;
    std::printf("seal: %-20s end to end %.3f bytes per cycle\n", run.name, rate(env, ids, records * 16384));
    report(env, run.name, sustained(env, ids, 16384), kSealTarget, true);
  }
}

}  // namespace

TB_TEST(perf_seal) {
  const SealRun runs[] = {{"seal text g64", 0, 0},      {"seal text g256", 0, 1},   {"seal text g1024", 0, 2},
                          {"seal text g4096", 0, 3},    {"seal random g64", 1, 0},  {"seal random g256", 1, 1},
                          {"seal random g1024", 1, 2}};
  seal_rate_runs(env, runs, sizeof(runs) / sizeof(runs[0]));
}

// Random data pads 16,384 bytes to a 20,480-byte bucket, so seal_out bounds
// the rate near 6.4 bytes per cycle, below the target.
TB_TEST(perf_seal_random_g4096) {
  const SealRun runs[] = {{"seal random g4096", 1, 3}};
  seal_rate_runs(env, runs, 1);
}

// ============================================================================
// Open output on the text corpus
// ============================================================================

TB_TEST(perf_open) {
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  env.job_gap_max = 0;
  const ade::KeyLoad key = random_key(env, 32, true);
  env.load_key(key);
  ade::Model shadow(env.model().params());
  shadow.key_load(key);
  if (!env.run_until_idle()) return;

  const int records = 12;
  std::vector<int> ids;
  for (int i = 0; i < records; ++i) {
    ade::Packet packet;
    packet.bytes = ade::corpus_text(env.rng()(), 16384);
    ids.push_back(env.open(32, shadow.seal(seal_job(32, 16384, 0), packet).bytes));
  }
  if (!env.run_until_idle()) return;
  std::printf("open: end to end %.3f bytes per cycle\n", rate(env, ids, records * 16384));
  report(env, "open output, text corpus", sustained(env, ids, 16384), kOpenTarget, true);
}

// ============================================================================
// Compressed size against liblz4 default
// ============================================================================

TB_TEST(perf_ratio) {
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  const ade::KeyLoad key = random_key(env, 33, false);
  env.load_key(key);
  std::array<uint8_t, 32> key_bytes = key.key;
  std::fill(key_bytes.begin() + 16, key_bytes.end(), 0);

  const size_t lengths[] = {16384, 16384, 16384, 16384, 8192, 8192, 4096, 4096, 2048, 1024};
  std::vector<std::pair<int, std::vector<uint8_t>>> records;
  for (size_t length : lengths) {
    const auto data = ade::corpus_text(env.rng()(), length);
    records.emplace_back(env.seal(33, data, 0), data);
  }
  if (!env.run_until_idle()) return;

  size_t hardware = 0;
  size_t reference = 0;
  for (const auto& entry : records) {
    auto record = env.sealed_records.find(entry.first);
    if (record == env.sealed_records.end()) continue;
    const size_t bucket = record->second.size() - 32;
    uint64_t seq = 0;
    for (int i = 0; i < 8; ++i) seq |= static_cast<uint64_t>(record->second[8 + i]) << (8 * i);
    std::array<uint8_t, 12> iv = key.salt;
    for (int i = 0; i < 8; ++i) iv[4 + i] ^= static_cast<uint8_t>(seq >> (56 - 8 * i));
    std::vector<uint8_t> body;
    if (!ossl_gcm_open(false, key_bytes.data(), iv.data(), record->second.data(), 16, record->second.data() + 16,
                       bucket, record->second.data() + 16 + bucket, body)) {
      env.fail("ratio: record %d does not open", entry.first);
      continue;
    }
    const long block = body[2] == 0x01 ? lz4_block_length(body.data() + 3, bucket - 3, entry.second.size())
                                       : static_cast<long>(entry.second.size());
    hardware += static_cast<size_t>(std::max<long>(block, 0));
    reference += lz4_reference_block(entry.second, Lz4Mode::kDefault).size();
  }
  std::printf("ratio: hardware %zu bytes, liblz4 default %zu bytes\n", hardware, reference);
  report(env, "compressed size / liblz4 default", reference ? static_cast<double>(hardware) / reference : 0.0,
         kRatioTarget, false);
}

// ============================================================================
// Random traffic
// ============================================================================

namespace {

void soak(Env& env, int jobs) {
  // Contexts and lengths fold into the build, so the smallest one runs it too
  const int num_ctx = env.model().params().num_ctx;
  const size_t max = static_cast<size_t>(env.model().params().max_record);
  const int contexts[] = {1, 8 % num_ctx, 27 % num_ctx, 40 % num_ctx, 63 % num_ctx};
  ade::Model shadow(env.model().params());
  std::map<int, ade::KeyLoad> keys;
  for (int ctx : contexts) {
    keys[ctx] = random_key(env, ctx, env.rng()() & 1);
    env.load_key(keys[ctx]);
    shadow.key_load(keys[ctx]);
  }
  env.in_valid_probability = 0.9;
  env.out_ready_probability = 0.85;

  for (int i = 0; i < jobs; ++i) {
    const int ctx = contexts[env.rng()() % 5];
    const uint64_t pick = env.rng()() % 100;
    size_t length = env.rng()() % 4 == 0 ? env.rng()() % (max + 1) : env.rng()() % std::min<size_t>(1200, max + 1);
    const auto data = make_data(env.rng(), static_cast<int>(env.rng()() % 6), length);
    const int granule = static_cast<int>(env.rng()() % 4);
    if (pick < 45) {
      env.seal(ctx, data, granule);
    } else if (pick < 75) {
      ade::Job job = seal_job(ctx, length, granule);
      ade::Packet packet;
      packet.bytes = data;
      std::vector<uint8_t> record = shadow.seal(job, packet).bytes;
      if (env.rng()() % 8 == 0) record[16 + env.rng()() % (record.size() - 16)] ^= 0x10;
      env.open(ctx, record);
    } else if (pick < 90) {
      const auto block = lz4_reference_block(data, env.rng()() & 1 ? Lz4Mode::kHc : Lz4Mode::kDefault);
      if (block.size() > static_cast<size_t>(env.model().params().max_record)) continue;
      std::array<uint8_t, 32> key = keys[ctx].key;
      if (!keys[ctx].aes256) std::fill(key.begin() + 16, key.end(), 0);
      env.open(ctx, ossl_build_record(ctx, keys[ctx].aes256, key.data(), keys[ctx].salt, env.rng()(), length, 0x01,
                                      block, 64 << (2 * granule)));
    } else if (pick < 95) {
      ade::Packet packet;
      packet.bytes = data;
      if (!data.empty() && env.rng()() & 1) {
        packet.bytes.pop_back();
      } else {
        packet.bytes.push_back(0x5a);
      }
      env.submit(seal_job(ctx, length, granule), packet);
    } else {
      keys[ctx] = random_key(env, ctx, env.rng()() & 1);
      env.load_key(keys[ctx]);
      shadow.key_load(keys[ctx]);
    }
  }
  env.run_until_idle(50000000);
}

}  // namespace

TB_TEST(random_traffic) { soak(env, 150); }
TB_TEST(random_traffic_long) { soak(env, 3000); }

}  // namespace tb
