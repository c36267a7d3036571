// ============================================================================
// tb_tests_host.cpp : host bursts, strobes, lanes and same-line requests
// ============================================================================

#include <cstdio>
#include <cstring>

#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint64_t kAllBytes = ~uint64_t{0};

void finish_with_image(Env& env) {
  settle(env);
  env.flush();
  env.check_image();
}

}  // namespace

// ============================================================================
// First traffic
// ============================================================================

TB_TEST(mec_smoke) {
  env.start(random_layout(env, 9), false);
  for (uint64_t line = 0; line < 16; ++line) env.write_random_line(static_cast<uint8_t>(line), line);
  for (uint64_t line = 0; line < 20; ++line) env.read_line(static_cast<uint8_t>(0x40 + line), line);
  finish_with_image(env);
  env.check_registers();
}

// Lines never written read as zeros with no data or MAC access. The first
// write of a line, full or partial, makes no read either.
TB_TEST(mec_unwritten_lines) {
  env.start(random_layout(env, 10), env.chance(0.5));
  set_pressure(env, 1);
  env.memory().log_accesses = true;
  for (int i = 0; i < 64; ++i) env.read_line(static_cast<uint8_t>(i), env.random() % env.layout().lines());
  random_traffic(env, 64, 0, env.layout().lines(), 0.0);
  settle(env);
  if (env.memory().reads_taken[kKindData] != 0 || env.memory().reads_taken[kKindMac] != 0) {
    env.fail("%llu data and %llu MAC reads for lines never written",
             static_cast<unsigned long long>(env.memory().reads_taken[kKindData]),
             static_cast<unsigned long long>(env.memory().reads_taken[kKindMac]));
  }

  // First writes: full lines and partial ones of several shapes
  for (uint64_t line = 0; line < 32; ++line) {
    const Bytes bytes = random_bytes(env.rng(), 64);
    if (line % 2 == 0) {
      env.write_line(static_cast<uint8_t>(line), line, bytes.data());
    } else {
      write_mask(env, static_cast<uint8_t>(line), line, bytes.data(), env.random());
    }
  }
  settle(env);
  if (env.memory().reads_taken[kKindData] != 0) {
    env.fail("first writes read %llu data lines", static_cast<unsigned long long>(env.memory().reads_taken[kKindData]));
  }
  for (uint64_t line = 0; line < 34; ++line) env.read_line(static_cast<uint8_t>(line), line);
  finish_with_image(env);
  env.check_registers();
}

// ============================================================================
// Strobes
// ============================================================================

// Every class of strobe pattern, on lines written before and on fresh lines
TB_TEST(mec_strobe_classes) {
  env.start(random_layout(env, 9), env.chance(0.5));
  set_pressure(env, 1);
  std::vector<uint64_t> masks = {kAllBytes,
                                 0,
                                 1,
                                 uint64_t{1} << 63,
                                 uint64_t{1} << 17,
                                 0xffff,
                                 0xffff0000ull,
                                 0xffffull << 48,
                                 0x00000000ffffffffull,
                                 0xffffffff00000000ull,
                                 0x5555555555555555ull,
                                 0xaaaaaaaaaaaaaaaaull,
                                 kAllBytes & ~uint64_t{1},
                                 kAllBytes & ~(uint64_t{1} << 63),
                                 0x00ffff0000ffff00ull,
                                 0x8000000000000001ull};
  for (int i = 0; i < 8; ++i) masks.push_back(env.random());
  for (int i = 0; i < 4; ++i) masks.push_back(env.random() & env.random() & env.random());

  uint64_t line = 0;
  for (uint64_t mask : masks) {
    // A written line, then the same strobes on a fresh one
    env.write_random_line(1, line);
    const Bytes first = random_bytes(env.rng(), 64);
    write_mask(env, 2, line, first.data(), mask);
    const Bytes second = random_bytes(env.rng(), 64);
    write_mask(env, 3, line + 1, second.data(), mask);
    settle(env);
    env.read_line(4, line);
    env.read_line(5, line + 1);
    line += 2;
  }

  // Two partial writes of one line keep the bytes of both
  for (int i = 0; i < 8; ++i) {
    const Bytes a = random_bytes(env.rng(), 64);
    const Bytes b = random_bytes(env.rng(), 64);
    const uint64_t mask = env.random();
    write_mask(env, 6, line, a.data(), mask);
    write_mask(env, 7, line, b.data(), ~mask & env.random());
    env.read_line(8, line);
    ++line;
  }
  finish_with_image(env);
  env.check_registers();
}

// ============================================================================
// Narrow, WRAP and short bursts
// ============================================================================

TB_TEST(mec_narrow_bursts) {
  env.start(random_layout(env, 9), env.chance(0.5));
  set_pressure(env, 1);
  for (uint64_t line = 0; line < 24; ++line) env.write_random_line(0, line);
  for (int size = 0; size <= 4; ++size) {
    const uint64_t bytes = uint64_t{1} << size;
    for (int round = 0; round < 24; ++round) {
      const uint64_t line = env.random() % 32;
      const uint64_t offset = env.random() % 64;
      const uint64_t room = (64 - offset / bytes * bytes) / bytes;
      const int len = static_cast<int>(env.random() % std::min<uint64_t>(room, 16));
      const uint64_t address = 64 * line + offset;
      const uint8_t id = static_cast<uint8_t>(env.random());
      if (env.chance(0.5)) {
        env.read(id, address, len, size, kBurstIncr);
      } else {
        const Bytes data = random_bytes(env.rng(), 64);
        env.write(id, address, beats_for(address, len, size, kBurstIncr, data.data(), env.chance(0.5) ? kAllBytes : env.random()),
                  size, kBurstIncr);
      }
    }
  }
  finish_with_image(env);
  env.check_registers();
}

// Every WRAP length that fits a line, at every size, from several starts
TB_TEST(mec_wrap_bursts) {
  env.start(random_layout(env, 9), env.chance(0.5));
  set_pressure(env, 1);
  for (uint64_t line = 0; line < 16; ++line) env.write_random_line(0, line);
  for (int size = 0; size <= 4; ++size) {
    const uint64_t bytes = uint64_t{1} << size;
    for (int len : {1, 3, 7, 15}) {
      if (static_cast<uint64_t>(len + 1) * bytes > 64) continue;
      for (int round = 0; round < 4; ++round) {
        const uint64_t line = env.random() % 20;
        const uint64_t address = 64 * line + (env.random() % 64) / bytes * bytes;
        const uint8_t id = static_cast<uint8_t>(env.random());
        env.read(id, address, len, size, kBurstWrap);
        const Bytes data = random_bytes(env.rng(), 64);
        env.write(id, address, beats_for(address, len, size, kBurstWrap, data.data(), env.chance(0.5) ? kAllBytes : env.random()),
                  size, kBurstWrap);
        env.read(static_cast<uint8_t>(id + 1), 64 * line);
      }
    }
  }
  finish_with_image(env);
  env.check_registers();
}

// FIXED, line-crossing, oversize and malformed WRAP bursts: SLVERR with BURST
// and no effect on the line
TB_TEST(mec_bad_bursts) {
  env.start(random_layout(env, 9), env.chance(0.5));
  set_pressure(env, 1);
  for (uint64_t line = 0; line < 8; ++line) env.write_random_line(0, line);
  settle(env);

  struct Shape {
    uint64_t offset;
    int len;
    int size;
    int burst;
  };
  const Shape shapes[] = {
      {0, 3, 4, kBurstFixed},  {16, 0, 4, kBurstFixed}, {0, 0, 2, kBurstFixed},   {48, 1, 4, kBurstIncr},
      {60, 1, 2, kBurstIncr},  {63, 1, 0, kBurstIncr},  {24, 3, 4, kBurstIncr},   {0, 4, 4, kBurstIncr},
      {32, 15, 2, kBurstIncr}, {0, 7, 4, kBurstWrap},   {4, 1, 4, kBurstWrap},    {0, 2, 4, kBurstWrap},
      {0, 5, 2, kBurstWrap},   {1, 3, 1, kBurstWrap},   {0, 0, 4, kBurstWrap},    {0, 0, 5, kBurstIncr},
      {0, 1, 6, kBurstIncr},   {0, 0, 7, kBurstIncr},   {0, 3, 4, 3},             {0, 255, 0, kBurstIncr},
      {0, 15, 4, kBurstIncr},  {36, 3, 3, kBurstWrap},  {0, 15, 3, kBurstWrap}};
  for (const Shape& shape : shapes) {
    const uint64_t line = env.random() % 8;
    const uint64_t address = 64 * line + shape.offset;
    if (burst_valid(address, shape.len, shape.size, shape.burst)) {
      env.fail("test error: burst at offset %llu len %d size %d type %d is valid",
               static_cast<unsigned long long>(shape.offset), shape.len, shape.size, shape.burst);
      continue;
    }
    env.read(0x21, address, shape.len, shape.size, shape.burst);
    std::vector<HostBeat> beats(shape.len + 1);
    for (HostBeat& beat : beats) {
      for (auto& byte : beat.data) byte = static_cast<uint8_t>(env.random());
      beat.strobe = 0xffff;
    }
    env.write(0x22, address, beats, shape.size, shape.burst);
    env.read_line(0x23, line);
  }
  finish_with_image(env);
  env.check_registers();
}

// Addresses at and above the region size are answered DECERR and counted
TB_TEST(mec_past_region) {
  const int lines_log = largest_lines_log(env, 10);
  env.start(random_layout(env, lines_log), env.chance(0.5));
  set_pressure(env, 1);
  const uint64_t region = 64 * env.layout().lines();
  const uint64_t top = uint64_t{1} << env.build().haddr_bits();
  std::vector<uint64_t> addresses = {region, region + 16, region + 64, top - 64, top - 16, top / 2 + 64};
  for (int i = 0; i < 8; ++i) addresses.push_back(region + env.random() % (top - region) / 16 * 16);
  for (uint64_t address : addresses) {
    if (address < region) continue;
    env.read(0x31, address / 64 * 64);
    const Bytes data = random_bytes(env.rng(), 64);
    env.write(0x32, address / 64 * 64, beats_for(address / 64 * 64, 3, 4, kBurstIncr, data.data(), kAllBytes));
    env.read(0x33, address / 16 * 16, 0, 4, kBurstIncr);
  }
  env.write_random_line(0x34, env.layout().lines() - 1);
  env.read_line(0x35, env.layout().lines() - 1);
  finish_with_image(env);
  env.check_registers();
}

// Exclusive accesses complete as normal accesses with OKAY
TB_TEST(mec_exclusive) {
  env.start(random_layout(env, 9), env.chance(0.5));
  for (int i = 0; i < 16; ++i) {
    HostRequest request;
    request.write = i % 2 == 0;
    request.id = static_cast<uint8_t>(i);
    request.address = 64 * static_cast<uint64_t>(i / 2);
    request.len = 3;
    request.lock = true;
    if (request.write) {
      const Bytes data = random_bytes(env.rng(), 64);
      request.beats = beats_for(request.address, 3, 4, kBurstIncr, data.data(), i % 4 == 0 ? kAllBytes : env.random());
    }
    env.submit(request);
  }
  finish_with_image(env);
  env.check_registers();
}

// ============================================================================
// Requests that meet on one line
// ============================================================================

// Reads and writes of one line from several IDs, the master not waiting for
// B, so requests of both kinds are in flight together and join in any order
TB_TEST(mec_same_line_ids) {
  env.start(random_layout(env, 9), env.chance(0.5));
  set_pressure(env, 2);
  for (int round = 0; round < 24; ++round) {
    const uint64_t line = env.random() % 4;
    const int count = 3 + static_cast<int>(env.random() % 6);
    for (int i = 0; i < count; ++i) {
      const uint8_t id = static_cast<uint8_t>(i * 17 + round);
      const int kind = static_cast<int>(env.random() % 4);
      if (kind == 0) {
        env.write_random_line(id, line);
      } else if (kind == 1) {
        const Bytes data = random_bytes(env.rng(), 64);
        write_mask(env, id, line, data.data(), env.random());
      } else {
        env.read_line(id, line);
      }
    }
    if (round % 6 == 5) settle(env);
  }
  finish_with_image(env);
  env.check_registers();
}

// ============================================================================
// Random traffic
// ============================================================================

namespace {

void random_rounds(Env& env, int rounds) {
  const int lines_log = 9 + static_cast<int>(env.random() % 3);
  env.start(random_layout(env, lines_log), env.chance(0.5));
  for (int round = 0; round < rounds; ++round) {
    set_pressure(env, 1 + round % 3);
    random_traffic(env, 300, 0, 256, 0.5);
    settle(env);
    env.flush();
    env.check_image();
  }
  env.check_registers();
}

}  // namespace

TB_TEST(mec_random_traffic) { random_rounds(env, 2); }
TB_TEST(mec_random_traffic_long) { random_rounds(env, 12); }

}  // namespace tb
