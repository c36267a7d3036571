// ============================================================================
// tb_tests_util.cpp : helpers shared by the memory-encryption tests
// ============================================================================

#include <algorithm>
#include <cstring>

#include "tb_tests.h"

namespace tb {

Layout random_layout(Env& env, int lines_log) {
  Layout layout;
  layout.lines_log = lines_log;
  const uint64_t data_bytes = 64 * layout.lines();
  layout.data_base = 0;
  layout.meta_base = 0;
  const uint64_t meta_bytes = layout.meta_end() - layout.meta_base;
  const uint64_t page = 4096;
  const uint64_t space = uint64_t{1} << 40;
  const uint64_t data_pages = (data_bytes + page - 1) / page;
  const uint64_t meta_pages = (meta_bytes + page - 1) / page;
  const uint64_t total_pages = space / page;

  // Either order in memory, with a random gap, sometimes up against 2^40
  const bool meta_first = env.chance(0.5);
  const uint64_t free_pages = total_pages - data_pages - meta_pages;
  uint64_t first = env.random() % (free_pages / 2 + 1);
  uint64_t gap = env.random() % (free_pages - first + 1);
  if (env.chance(0.2)) gap = free_pages - first;
  if (env.chance(0.2)) first = 0;
  const uint64_t low = first * page;
  const uint64_t high = (first + (meta_first ? meta_pages : data_pages) + gap) * page;
  layout.data_base = meta_first ? high : low;
  layout.meta_base = meta_first ? low : high;
  return layout;
}

int largest_lines_log(Env& env, int wanted) { return std::min(wanted, env.build().max_lines_log); }

void set_pressure(Env& env, int level) {
  HostKnobs& host = env.host;
  MemoryKnobs& memory = env.memory().knobs;
  static const double ready[] = {1.0, 0.85, 0.6, 0.35};
  static const int jitter[] = {0, 8, 40, 200};
  level = std::max(0, std::min(3, level));
  host.ar_valid = host.aw_valid = host.w_valid = ready[level];
  host.r_ready = host.b_ready = ready[level];
  host.w_early = level >= 2;
  memory.ar_ready = memory.aw_ready = memory.w_ready = ready[level];
  memory.r_offer = memory.b_offer = ready[level];
  memory.latency_jitter = jitter[level];
  memory.reorder = level > 0;
  memory.interleave = level > 0;
  memory.w_before_aw = level >= 2;
  env.axi_delay_max = level;
}

void settle(Env& env) { env.run_until_idle(); }

int write_mask(Env& env, uint8_t id, uint64_t line, const uint8_t* bytes, uint64_t mask) {
  return env.write(id, 64 * line, beats_for(64 * line, 3, 4, kBurstIncr, bytes, mask));
}

// One random burst inside a line: INCR or WRAP of any size, any start
static void random_burst(Env& env, bool write, uint8_t id, uint64_t line) {
  const int kind = static_cast<int>(env.random() % 10);
  int size = 4;
  int len = 3;
  int burst = kBurstIncr;
  uint64_t offset = 0;
  if (kind < 4) {
    // Full line, INCR or WRAP from any beat
    burst = kind == 3 ? kBurstWrap : kBurstIncr;
    offset = burst == kBurstWrap ? 16 * (env.random() % 4) : 0;
  } else if (kind < 7) {
    // Narrow or short INCR that stays in the line
    size = static_cast<int>(env.random() % 5);
    const uint64_t bytes = uint64_t{1} << size;
    offset = env.random() % 64;
    const uint64_t aligned = offset / bytes * bytes;
    const uint64_t room = (64 - aligned) / bytes;
    len = static_cast<int>(env.random() % std::min<uint64_t>(room, 16));
  } else {
    // WRAP of 2, 4, 8 or 16 beats within 64 bytes
    size = static_cast<int>(env.random() % 5);
    const uint64_t bytes = uint64_t{1} << size;
    static const int lens[] = {1, 3, 7, 15};
    do {
      len = lens[env.random() % 4];
    } while (static_cast<uint64_t>(len + 1) * bytes > 64);
    burst = kBurstWrap;
    offset = (env.random() % 64) / bytes * bytes;
  }
  const uint64_t address = 64 * line + offset;
  if (!write) {
    env.read(id, address, len, size, burst);
    return;
  }
  const Bytes data = random_bytes(env.rng(), 64);
  uint64_t mask = ~uint64_t{0};
  const int strobes = static_cast<int>(env.random() % 4);
  if (strobes == 1) mask = env.random();
  if (strobes == 2) mask = env.random() & env.random();
  std::vector<HostBeat> beats = beats_for(address, len, size, burst, data.data(), mask);
  // Strobes outside the active lanes are ignored by the block
  if (env.chance(0.3)) {
    for (HostBeat& beat : beats) beat.strobe |= static_cast<uint16_t>(env.random());
  }
  env.write(id, address, beats, size, burst);
}

void random_traffic(Env& env, int bursts, uint64_t first, uint64_t count, double write_share) {
  for (int i = 0; i < bursts; ++i) {
    const uint64_t line = first + env.random() % count;
    const uint8_t id = static_cast<uint8_t>(env.random() % 8 | (env.random() % 4) << 6);
    random_burst(env, env.chance(write_share), id, line);
  }
}

void expect_reg(Env& env, uint32_t address, uint32_t value, const char* name) {
  const uint32_t read = env.reg_read(address);
  if (read != value) env.fail("%s (0x%03x) reads 0x%08x, expected 0x%08x", name, address, read, value);
}

void expect_error_log(Env& env, int code, uint32_t index, uint32_t level_word) {
  const uint32_t read_code = env.reg_read(kRegErrCode);
  const uint32_t read_index = env.reg_read(kRegErrIndex);
  const uint32_t read_level = env.reg_read(kRegErrLevel);
  if (read_code != static_cast<uint32_t>(code) || read_index != index || read_level != level_word) {
    env.fail("error log reads code %u (%s) index %u level 0x%02x, expected code %d (%s) index %u level 0x%02x",
             read_code, err_name(static_cast<int>(read_code & 15)), read_index, read_level, code, err_name(code), index,
             level_word);
  }
}

uint32_t err_count(Env& env, int code) { return env.reg_read(kRegErrCountBase + 4u * static_cast<uint32_t>(code - 1)); }

bool answered_ok(const Env& env, int serial) {
  const HostRequest& request = env.request(serial);
  if (!request.done) return false;
  if (request.write) return request.got_resp == kRespOkay;
  for (const ReadBeat& beat : request.got_beats) {
    if (beat.resp != kRespOkay) return false;
  }
  return true;
}

}  // namespace tb
