// ============================================================================
// tb_tests_perf.cpp : DEFLATE compress performance targets
// ============================================================================

#include <cstdio>

#include "tb_tests.h"

namespace tb {

namespace {

constexpr size_t kPerfBytes = 1 << 20;
constexpr uint64_t kTextSeed = 1;
constexpr double kCompressTarget = 4.0;  // input bytes per cycle
constexpr double kRatioTarget = 1.15;    // against zlib level 1

// One job at full rate: every input beat offered, every output beat taken
const JobRecord& run_alone(Env& env, const std::vector<uint8_t>& input) {
  env.in_valid_probability[kCompress] = 1.0;
  env.out_ready_probability[kCompress] = 1.0;
  env.poll_gap_max = 256;
  const int id = env.compress(input);
  env.run_until_idle();
  return env.job(id);
}

double rate(const JobRecord& record) {
  const uint64_t cycles = record.last_out_cycle - record.first_in_cycle + 1;
  return static_cast<double>(record.job.in_len) / static_cast<double>(cycles);
}

void report_rate(Env& env, const char* name, const JobRecord& record, bool enforce) {
  const double bytes_per_cycle = rate(record);
  const uint64_t input_cycles = record.last_in_cycle - record.first_in_cycle + 1;
  std::printf("%s: %u bytes in, %zu bytes out, %llu cycles from first input to last output beat, "
              "%.2f input bytes per cycle (input side %.2f), target %.1f\n",
              name, record.job.in_len, record.out.size(),
              static_cast<unsigned long long>(record.last_out_cycle - record.first_in_cycle + 1), bytes_per_cycle,
              static_cast<double>(record.job.in_len) / static_cast<double>(input_cycles), kCompressTarget);
  if (enforce && bytes_per_cycle < kCompressTarget) {
    env.fail("%s: %.2f input bytes per cycle, below the target of %.1f", name, bytes_per_cycle, kCompressTarget);
  }
}

}  // namespace

// Throughput and compressed size come from one run of the text corpus
TB_TEST(dfl_perf_deflate_text) {
  const std::vector<uint8_t> input = text_bytes(kTextSeed, kPerfBytes);
  const JobRecord& record = run_alone(env, input);
  report_rate(env, "compress, text corpus", record, true);
  const size_t zlib_size = zlib_deflate(input, 1).size();
  const double ratio = static_cast<double>(record.out.size()) / static_cast<double>(zlib_size);
  std::printf("compressed size, text corpus: %zu bytes against %zu for zlib level 1, ratio %.3f, target %.2f\n",
              record.out.size(), zlib_size, ratio, kRatioTarget);
  if (ratio > kRatioTarget) env.fail("compressed size ratio %.3f above the target of %.2f", ratio, kRatioTarget);
}

TB_TEST(dfl_perf_deflate_random) {
  const JobRecord& record = run_alone(env, random_bytes(env.rng(), kPerfBytes));
  report_rate(env, "compress, random data", record, true);
}

// Bytes from 128 values with no repeat of 4 are sent as literal-only dynamic
// blocks, the slowest case of the encoder. It is reported, not enforced.
TB_TEST(dfl_perf_deflate_literal) {
  std::vector<uint8_t> input = random_bytes(env.rng(), 4 * (size_t{1} << env.params().block_log));
  for (uint8_t& byte : input) byte &= 0x7f;
  const JobRecord& record = run_alone(env, input);
  const int btype = record.out.empty() ? -1 : (record.out[0] >> 1) & 3;
  if (btype != 2) env.fail("the first block is sent with BTYPE %d, not dynamic, so the case is not exercised", btype);
  report_rate(env, "compress, literal-only dynamic blocks", record, false);
}

}  // namespace tb
