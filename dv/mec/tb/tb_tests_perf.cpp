// ============================================================================
// tb_tests_perf.cpp : throughput and latency targets of the datasheet
// ============================================================================

#include <algorithm>
#include <cstdio>

#include "tb_tests.h"

namespace tb {

namespace {

constexpr double kReadTarget = 10.0;    // bytes per cycle
constexpr double kWriteTarget = 8.0;
constexpr double kMixedTarget = 12.0;
constexpr uint64_t kLatencyMargin = 48;  // cycles above the memory latency
constexpr int kMemoryLatency = 64;

// Memory at a fixed latency, one beat per cycle per channel, no backpressure
void ideal_ports(Env& env) {
  set_pressure(env, 0);
  env.memory().knobs.read_latency = kMemoryLatency;
  env.memory().knobs.write_latency = kMemoryLatency;
  env.host.max_reads = 256;
  env.host.max_writes = 256;
}

struct Span {
  uint64_t first = ~uint64_t{0};
  uint64_t last = 0;
  uint64_t bytes = 0;
  void add(const HostRequest& request) {
    first = std::min(first, request.accept_cycle);
    last = std::max(last, request.done_cycle);
    bytes += static_cast<uint64_t>(request.len + 1) << request.size;
  }
  double rate() const { return last > first ? static_cast<double>(bytes) / static_cast<double>(last - first + 1) : 0.0; }
  uint64_t cycles() const { return last - first + 1; }
};

Span span_of(Env& env, int first, int end) {
  Span span;
  for (int serial = first; serial < end; ++serial) {
    const HostRequest& request = env.request(serial);
    if (!answered_ok(env, serial)) env.fail("%s was not answered OKAY in a throughput run", request.str().c_str());
    span.add(request);
  }
  return span;
}

void report(Env& env, const char* name, const Span& span, double target, bool enforce) {
  char aim[64] = ", reported";
  if (target > 0.0) {
    std::snprintf(aim, sizeof(aim), enforce ? ", required at least %.1f" : ", reported, planned about %.1f", target);
  }
  std::printf("target: %s: %llu bytes in %llu cycles, %.2f bytes per cycle%s\n", name,
              static_cast<unsigned long long>(span.bytes), static_cast<unsigned long long>(span.cycles()), span.rate(),
              aim);
  if (enforce && span.rate() < target) {
    env.fail("%s: %.2f bytes per cycle, below the target of %.1f", name, span.rate(), target);
  }
}

// Lines whose nodes and ancestors fit the cache together
uint64_t cached_lines(Env& env) { return std::min<uint64_t>(256, 4ull * static_cast<uint64_t>(env.build().meta_entries)); }

void fill(Env& env, uint64_t first, uint64_t count) {
  for (uint64_t line = first; line < first + count; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
  settle(env);
}

}  // namespace

// ============================================================================
// Targets
// ============================================================================

// Sequential 64-byte reads of lines whose metadata is cached
TB_TEST(mec_perf_read_seq) {
  env.start(random_layout(env, 12), true);
  ideal_ports(env);
  const uint64_t lines = cached_lines(env);
  fill(env, 0, lines);
  for (uint64_t line = 0; line < lines; ++line) env.read_line(0, line);
  settle(env);
  const int first = static_cast<int>(env.request_count());
  for (int pass = 0; pass < 4; ++pass) {
    for (uint64_t line = 0; line < lines; ++line) env.read_line(static_cast<uint8_t>(line), line);
  }
  settle(env);
  report(env, "sequential 64-byte reads, metadata cached, AES-256", span_of(env, first, static_cast<int>(env.request_count())),
         kReadTarget, true);
  env.check_registers();
}

// Sequential full-line writes at one key size, over more lines than the
// cache covers, so node fetches and write-backs are part of the rate
void write_rate(Env& env, bool k256) {
  env.start(random_layout(env, largest_lines_log(env, 13)), k256);
  ideal_ports(env);
  const uint64_t count = 2048;
  const int first = static_cast<int>(env.request_count());
  for (uint64_t line = 0; line < count; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
  settle(env);
  report(env, k256 ? "sequential full-line writes, AES-256" : "sequential full-line writes, AES-128",
         span_of(env, first, static_cast<int>(env.request_count())), kWriteTarget, true);

  // The same stream over lines whose metadata stays cached, for comparison
  const uint64_t lines = cached_lines(env);
  const int cached = static_cast<int>(env.request_count());
  for (int pass = 0; pass < 4; ++pass) {
    for (uint64_t line = 0; line < lines; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
  }
  settle(env);
  report(env, k256 ? "sequential full-line writes, metadata cached, AES-256"
                   : "sequential full-line writes, metadata cached, AES-128",
         span_of(env, cached, static_cast<int>(env.request_count())), kWriteTarget, false);
  env.flush();
  env.check_image();
  env.check_registers();
}

TB_TEST(mec_mc04_write_rate_128) { write_rate(env, false); }
TB_TEST(mec_mc04_write_rate_256) { write_rate(env, true); }

// A read stream and a write stream at once, metadata of both cached
TB_TEST(mec_perf_mixed) {
  env.start(random_layout(env, 12), true);
  ideal_ports(env);
  const uint64_t lines = cached_lines(env) / 2;
  fill(env, 0, lines);
  for (uint64_t line = 0; line < lines; ++line) env.read_line(0, line);
  for (uint64_t line = 0; line < lines; ++line) env.write_random_line(0, 512 + line);
  settle(env);
  const int first = static_cast<int>(env.request_count());
  for (int pass = 0; pass < 8; ++pass) {
    for (uint64_t line = 0; line < lines; ++line) {
      env.read_line(static_cast<uint8_t>(line), line);
      env.write_random_line(static_cast<uint8_t>(0x80 | line), 512 + line);
    }
  }
  settle(env);
  report(env, "read and write streams together, AES-256", span_of(env, first, static_cast<int>(env.request_count())),
         kMixedTarget, true);
  env.flush();
  env.check_image();
  env.check_registers();
}

// AR to the first R beat of single reads with the node cached, AES-256
TB_TEST(mec_perf_read_latency) {
  env.start(random_layout(env, 12), true);
  ideal_ports(env);
  fill(env, 0, 32);
  for (uint64_t line = 0; line < 32; ++line) env.read_line(0, line);
  settle(env);
  uint64_t worst = 0;
  uint64_t best = ~uint64_t{0};
  for (int i = 0; i < 32; ++i) {
    const int serial = env.read_line(static_cast<uint8_t>(i), env.random() % 32);
    settle(env);
    const HostRequest& request = env.request(serial);
    const uint64_t latency = request.first_r_cycle - request.accept_cycle;
    worst = std::max(worst, latency);
    best = std::min(best, latency);
  }
  const uint64_t limit = kMemoryLatency + kLatencyMargin;
  std::printf("target: read latency, node cached, AES-256: %llu to %llu cycles from AR to the first R beat, "
              "required at most %llu (memory latency %d + %llu)\n",
              static_cast<unsigned long long>(best), static_cast<unsigned long long>(worst),
              static_cast<unsigned long long>(limit), kMemoryLatency, static_cast<unsigned long long>(kLatencyMargin));
  if (worst > limit) {
    env.fail("read latency %llu cycles above the target of %llu", static_cast<unsigned long long>(worst),
             static_cast<unsigned long long>(limit));
  }
  env.check_registers();
}

// ============================================================================
// Reported figures
// ============================================================================

// Random reads over a region 64 times the cache's reach, every line written
// first, and the INIT rate of that region
TB_TEST(mec_perf_random_reads) {
  const uint64_t reach_lines = 8ull * static_cast<uint64_t>(env.build().meta_entries);
  int lines_log = 9;
  while ((uint64_t{1} << lines_log) < 64 * reach_lines && lines_log < env.build().max_lines_log) ++lines_log;
  env.start(random_layout(env, lines_log), true);
  const uint64_t nodes = env.image().init_writes();
  std::printf("target: INIT of %llu lines: %llu nodes in %llu cycles, %.3f nodes per cycle, reported\n",
              static_cast<unsigned long long>(env.layout().lines()), static_cast<unsigned long long>(nodes),
              static_cast<unsigned long long>(env.init_cycles()),
              static_cast<double>(nodes) / static_cast<double>(std::max<uint64_t>(1, env.init_cycles())));
  ideal_ports(env);
  fill(env, 0, env.layout().lines());
  const int first = static_cast<int>(env.request_count());
  for (int i = 0; i < 4096; ++i) env.read_line(static_cast<uint8_t>(i), env.random() % env.layout().lines());
  settle(env);
  Span span = span_of(env, first, static_cast<int>(env.request_count()));
  char name[120];
  std::snprintf(name, sizeof(name), "random 64-byte reads over %llu lines (64 times the cache reach), AES-256",
                static_cast<unsigned long long>(env.layout().lines()));
  report(env, name, span, 0.0, false);
  env.check_registers();
}

// INIT rate alone, at the largest region the long group affords
TB_TEST(mec_perf_init_rate) {
  env.start(random_layout(env, largest_lines_log(env, 15)), false);
  const uint64_t nodes = env.image().init_writes();
  std::printf("target: INIT of %llu lines: %llu nodes in %llu cycles, %.3f nodes per cycle, reported\n",
              static_cast<unsigned long long>(env.layout().lines()), static_cast<unsigned long long>(nodes),
              static_cast<unsigned long long>(env.init_cycles()),
              static_cast<double>(nodes) / static_cast<double>(std::max<uint64_t>(1, env.init_cycles())));
  env.check_registers();
}

}  // namespace tb
