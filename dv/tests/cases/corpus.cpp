// ============================================================================
// corpus.cpp : seeded log-line text generator
// ============================================================================

#include "corpus.h"

#include <cstdio>
#include <string>

namespace ade {

namespace {

// ============================================================================
// Word lists
// ============================================================================

const char* const kLevels[] = {"INFO", "INFO", "INFO", "DEBUG", "WARN", "ERROR"};

const char* const kHosts[] = {"web-01",   "web-02",    "web-03",  "api-gw-1", "api-gw-2",
                              "db-main",  "db-replica", "cache-7", "worker-12", "worker-13"};

const char* const kServices[] = {"auth", "billing", "storage", "ingest", "scheduler", "search"};

const char* const kMessages[] = {
    "request completed",      "request started",          "cache miss for key",
    "connection reset by peer", "retrying upload chunk",    "user session refreshed",
    "flushed write buffer",   "replication lag above threshold", "health check passed",
    "token validated",        "slow query detected",      "backup segment sealed"};

const char* const kPaths[] = {"/api/v1/items", "/api/v1/users", "/api/v2/orders", "/health",
                              "/static/app.js", "/api/v1/login", "/metrics"};

const char* const kWords[] = {"tenant", "shard", "bucket", "status", "region", "latency",
                              "bytes",  "retry", "client", "object", "stream", "trace"};

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed ^ 0x9e3779b97f4a7c15ull) {}

  uint64_t next() {
    uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }

  uint32_t below(uint32_t bound) { return static_cast<uint32_t>(next() % bound); }

 private:
  uint64_t state_;
};

template <size_t N>
const char* pick(Rng& rng, const char* const (&list)[N]) {
  return list[rng.below(N)];
}

}  // namespace

// ============================================================================
// Generator
// ============================================================================

std::vector<uint8_t> corpus_text(uint64_t seed, size_t length) {
  Rng rng(seed);
  std::string text;
  text.reserve(length + 256);

  unsigned long long millis = 1700000000000ull + rng.below(1000000000u);
  while (text.size() < length) {
    millis += rng.below(2500);
    const unsigned long long seconds = millis / 1000;
    char line[320];
    int used = std::snprintf(line, sizeof(line), "2024-%02u-%02uT%02llu:%02llu:%02llu.%03lluZ %-5s %s %s[%u]: %s",
                             1 + static_cast<unsigned>((seconds / 2592000) % 12),
                             1 + static_cast<unsigned>((seconds / 86400) % 28),
                             (seconds / 3600) % 24, (seconds / 60) % 60, seconds % 60, millis % 1000,
                             pick(rng, kLevels), pick(rng, kHosts), pick(rng, kServices),
                             1000 + rng.below(64), pick(rng, kMessages));
    std::string entry(line, used);

    // Key-value tail
    const uint32_t fields = 1 + rng.below(4);
    for (uint32_t i = 0; i < fields; ++i) {
      char field[96];
      switch (rng.below(4)) {
        case 0:
          used = std::snprintf(field, sizeof(field), " path=%s/%u", pick(rng, kPaths), rng.below(5000));
          break;
        case 1:
          used = std::snprintf(field, sizeof(field), " status=%u", rng.below(8) ? 200u : 500u + rng.below(4));
          break;
        case 2:
          used = std::snprintf(field, sizeof(field), " %s=%u", pick(rng, kWords), rng.below(100000));
          break;
        default:
          used = std::snprintf(field, sizeof(field), " ms=%u.%u", rng.below(900), rng.below(10));
          break;
      }
      entry.append(field, used);
    }
    entry.push_back('\n');
    text += entry;
  }
  text.resize(length);
  return std::vector<uint8_t>(text.begin(), text.end());
}

}  // namespace ade
