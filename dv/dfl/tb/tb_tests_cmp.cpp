// ============================================================================
// tb_tests_cmp.cpp : DEFLATE compress direction tests
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <string>

#include "tb_tests.h"

namespace tb {

namespace {

size_t block_bytes(Env& env) { return size_t{1} << env.params().block_log; }

std::vector<uint8_t> to_bytes(const std::string& text) { return std::vector<uint8_t>(text.begin(), text.end()); }

// BTYPE of the first block of a compressed stream
int first_btype(const std::vector<uint8_t>& stream) { return stream.empty() ? -1 : (stream[0] >> 1) & 3; }

uint32_t hash_of(const std::vector<uint8_t>& bytes, size_t position, int hash_log) {
  uint32_t word = 0;
  for (int i = 0; i < 4; ++i) word |= static_cast<uint32_t>(bytes[position + i]) << (8 * i);
  return static_cast<uint32_t>(word * 2654435761u) >> (32 - hash_log);
}

// Compressible or incompressible content, picked by the index
std::vector<uint8_t> mixed_bytes(Env& env, size_t length, int index) {
  switch (index % 3) {
    case 0:
      return text_bytes(1000 + index, length);
    case 1:
      return planted_bytes(env.rng(), length, static_cast<int>(length / 512));
    default:
      return random_bytes(env.rng(), length);
  }
}

// Matches at a distance in a compressed stream, by the model's decoder
int count_matches(Env& env, const std::vector<uint8_t>& stream, int distance) {
  const dfl::DecodeTrace trace =
      dfl::decode_events(env.params(), static_cast<uint32_t>(stream.size()), dfl::make_packet(stream));
  int count = 0;
  for (const dfl::DecodeEvent& event : trace.events) count += event.is_match && event.distance == distance ? 1 : 0;
  return count;
}

void set_backpressure(Env& env, double in_valid, double out_ready) {
  env.in_valid_probability[kCompress] = in_valid;
  env.in_valid_probability[kDecompress] = in_valid;
  env.out_ready_probability[kCompress] = out_ready;
  env.out_ready_probability[kDecompress] = out_ready;
}

}  // namespace

// ============================================================================
// Small inputs
// ============================================================================

TB_TEST(dfl_cmp_smoke) {
  env.compress({});
  env.compress(to_bytes("a"));
  env.compress(to_bytes("hello, hello, hello world\n"));
  env.compress(text_bytes(1, 3000));
  env.compress(planted_bytes(env.rng(), 20000, 40));
  env.run_until_idle();
}

TB_TEST(dfl_cmp_empty_one) {
  env.packet_gap_max = 3;
  for (int round = 0; round < 3; ++round) {
    env.compress({});
    env.compress({0x00});
    env.compress({0xff});
    env.compress({static_cast<uint8_t>(env.random())});
  }
  for (size_t length = 2; length <= 24; ++length) env.compress(random_bytes(env.rng(), length));
  for (size_t length = 2; length <= 24; ++length) env.compress(std::vector<uint8_t>(length, 'z'));
  env.run_until_idle();

  // Each one alone, so no earlier job is in the pipeline
  for (int value : {0x00, 0x5a}) {
    env.compress({});
    env.run_until_idle();
    env.compress({static_cast<uint8_t>(value)});
    env.run_until_idle();
  }
}

// ============================================================================
// Cycle bound
// ============================================================================

// Jobs alone at full rate finish within 16,384 + job_in_len + beats cycles of
// their first input beat. The completion is timed when the host reads it, a
// few cycles after its push, so the check errs on the strict side.
TB_TEST(dfl_cmp_cycle_bound) {
  const size_t block = block_bytes(env);
  set_backpressure(env, 1.0, 1.0);
  env.poll_gap_max = 0;
  env.axi_delay_max = 0;
  env.axi_ready_probability = 1.0;
  const size_t lengths[] = {0, 1, 100, block - 1, block, block + 1, 3 * block + 5};
  for (size_t length : lengths) {
    for (int content = 0; content < (length < block ? 3 : 1); ++content) {
      const int id = env.compress(mixed_bytes(env, length, content + static_cast<int>(length)));
      env.run_until_idle();
      const JobRecord& record = env.job(id);
      const uint64_t beats = record.packet.size();
      const uint64_t bound = 16384 + record.job.in_len + beats;
      const uint64_t taken = record.cpl_cycle - record.first_in_cycle;
      if (taken > bound) {
        env.fail("job %d of %zu bytes: completion read %llu cycles after the first input beat, bound %llu", id,
                 length, static_cast<unsigned long long>(taken), static_cast<unsigned long long>(bound));
      }
    }
  }
}

// ============================================================================
// Block boundaries
// ============================================================================

TB_TEST(dfl_cmp_block_lengths) {
  const size_t block = block_bytes(env);
  set_backpressure(env, 0.95, 0.85);
  int index = 0;
  for (int delta = -8; delta <= 8; ++delta) env.compress(mixed_bytes(env, block + delta, index++));
  env.run_until_idle();

  // Several blocks, the last one short, whole or of a few bytes
  for (int delta : {-8, -1, 0, 1, 8}) env.compress(mixed_bytes(env, 2 * block + delta, index++));
  env.compress(mixed_bytes(env, 3 * block + 5, index++));
  env.run_until_idle();
}

// ============================================================================
// Longest job
// ============================================================================

// DF-05: 2^24 - 1 random bytes are sent stored, so OUT_BYTES passes 24 bits
TB_TEST(dfl_df05_max_job) {
  set_backpressure(env, 1.0, 1.0);
  env.poll_gap_max = 64;
  const size_t length = (size_t{1} << 24) - 1;
  const int id = env.compress(random_bytes(env.rng(), length));
  env.run_until_idle();
  const JobRecord& record = env.job(id);
  std::printf("max-length job: %zu bytes in, model %u bytes out, completion %s, %llu cycles from first beat\n",
              length, record.expect.out_bytes, record.cpl.str().c_str(),
              static_cast<unsigned long long>(record.last_out_cycle - record.first_in_cycle));
  if (record.expect.out_bytes < (1u << 24)) {
    env.fail("the model sends %u bytes, not above 2^24, so the case is not exercised", record.expect.out_bytes);
  }
}

// ============================================================================
// DF-01: back-to-back jobs and a job right after reset
// ============================================================================

TB_TEST(dfl_df01_back_to_back) {
  const std::vector<std::string> seconds = {"abcdefg\nabcd", "abcdefg\nabcdefg\n", "x\nx\nx\nx\n",
                                            "hello world\nhello world\nhello", "ab\nab\nabab\n",
                                            "0123456\n0123456\n0123456\n"};
  for (size_t i = 0; i < seconds.size(); ++i) {
    std::vector<uint8_t> first = text_bytes(50 + i, 32768);
    first.back() = '\n';
    env.compress(first);
    env.compress(to_bytes(seconds[i]));
    // The first job ends with the second job's first line, so an unbounded
    // backward extension would reach real bytes of the previous job
    std::vector<uint8_t> third = text_bytes(60 + i, 4096);
    const std::string line = seconds[i].substr(0, seconds[i].find('\n') + 1);
    std::copy(line.begin(), line.end(), third.end() - line.size());
    env.compress(third);
    env.compress(to_bytes(seconds[i]));
  }
  env.run_until_idle();
}

// The first job after reset meets memories that hold the random initial
// state, or the bytes of a job from before the reset that ended with the
// same line
TB_TEST(dfl_df01_after_reset) {
  const std::vector<std::string> firsts = {"abcdefg\nabcd", "abcdefg\nabcdefg\n", "x\nx\nx\nx\n",
                                           "ab\nab\nabab\n"};
  for (const std::string& text : firsts) {
    env.compress(to_bytes(text));
    env.run_until_idle();
    std::vector<uint8_t> before = text_bytes(90, 6000);
    const std::string line = text.substr(0, text.find('\n') + 1);
    std::copy(line.begin(), line.end(), before.end() - line.size());
    env.compress(before);
    env.run_until_idle();
    env.reset(1 + static_cast<int>(env.random() % 4));
  }
  env.compress(text_bytes(80, 20000));
  env.run_until_idle();
}

// ============================================================================
// DF-02: matches in a block's last and first windows
// ============================================================================

// A 16-byte string is planted 1,000 bytes back and copied to start in each
// lane of the last window of block 0 and of the first window of block 1. The
// 8 bytes before each copy repeat the bytes before the source, to tempt a
// backward extension across the block start.
TB_TEST(dfl_df02_block_edges) {
  const size_t block = block_bytes(env);
  int planted_matches = 0;
  env.in_valid_probability[kCompress] = 0.95;
  for (int first_window = 0; first_window < 2; ++first_window) {
    for (int lane = 0; lane < 8; ++lane) {
      std::vector<uint8_t> bytes = random_bytes(env.rng(), block + 64);
      const size_t target = first_window ? block + lane : block - 8 + lane;
      const size_t source = target - 1000;
      std::copy_n(bytes.begin() + source - 8, 8, bytes.begin() + target - 8);
      std::copy_n(bytes.begin() + source, 16, bytes.begin() + target);
      const int id = env.compress(bytes);
      planted_matches += count_matches(env, env.job(id).expect.out, 1000);
    }
    env.run_until_idle();
  }
  std::printf("planted matches at distance 1,000 in the model's streams: %d of 16 jobs\n", planted_matches);
  if (planted_matches < 13) env.fail("only %d planted matches are taken by the model", planted_matches);

  // Text across a boundary: matches are plentiful on both sides
  for (int shift = 0; shift < 8; shift += 3) {
    std::vector<uint8_t> bytes = text_bytes(70 + shift, block + 256 + shift);
    env.compress(bytes);
  }
  env.run_until_idle();
}

// ============================================================================
// DF-03: stored blocks that hold matches
// ============================================================================

TB_TEST(dfl_df03_stored_matches) {
  const size_t block = block_bytes(env);
  env.in_valid_probability[kCompress] = 0.95;
  for (int job = 0; job < 4; ++job) {
    const size_t length = block * (1 + job % 3) + 100 * job;
    std::vector<uint8_t> bytes = random_bytes(env.rng(), length);
    // A few real matches per block, too few to pay for Huffman coding
    for (size_t at = 600; at + 64 < length; at += block / 2 + env.random() % 1000) {
      const size_t span = 4 + env.random() % 8;
      const size_t distance = 32 + env.random() % 500;
      std::copy_n(bytes.begin() + at - distance, span, bytes.begin() + at);
    }
    const int id = env.compress(bytes);
    if (first_btype(env.job(id).expect.out) != 0) {
      env.fail("job %d: the model does not send the first block stored, so the case is not exercised", id);
    }
  }
  env.run_until_idle();
}

// ============================================================================
// DF-06: stale hash entries past 64 KiB
// ============================================================================

// Zero filler hashes to one entry, so the entries of planted words stay in
// the table for longer than 2^16 bytes. A word planted again p bytes later,
// p just above 2^16, finds its old entry at the aliased distance p mod 2^16.
// At that distance the history holds zeros in the first case and the same
// word in the second, where a lower position of its window takes the bank so
// the word is never inserted.
TB_TEST(dfl_df06_hash_alias) {
  const int hash_log = env.params().hash_log;
  env.in_valid_probability[kCompress] = 0.95;
  int aliased_found = 0;
  for (int job = 0; job < 2; ++job) {
    const size_t length = 140000 + 1000 * job;
    std::vector<uint8_t> bytes(length, 0);
    std::vector<size_t> used;
    std::vector<std::pair<size_t, size_t>> aliased;  // position and distance of each real case
    for (int plant = 0; plant < 6; ++plant) {
      const bool real = plant % 2 == 1;
      const size_t base = 64 + 128 * plant + 64 * job;
      const size_t old_at = base + (real ? 3 : 0);
      const size_t new_at = base + 65536 + 64 + 8 * (env.random() % 64);
      const size_t delta = new_at - old_at - 65536;
      if (new_at + 16 > length) break;

      // A word whose entry no filler or edge word shares
      for (int attempt = 0; attempt < 1000; ++attempt) {
        uint8_t word[4];
        for (uint8_t& byte : word) byte = static_cast<uint8_t>(1 + env.random() % 255);
        std::vector<uint8_t> probe(12, 0);
        std::copy_n(word, 4, probe.begin() + 4);
        const uint32_t entry = hash_of(probe, 4, hash_log);
        bool clash = entry == 0 || (entry & 7) == 0;
        for (size_t at = 0; at <= 8 && !clash; ++at) clash = at != 4 && hash_of(probe, at, hash_log) == entry;
        for (size_t at = 1; at <= 3 && !clash; ++at) clash = (hash_of(probe, at, hash_log) & 7) == (entry & 7);
        for (size_t other : used) clash = clash || other == entry;
        if (clash) continue;
        used.push_back(entry);
        std::copy_n(word, 4, bytes.begin() + old_at);
        std::copy_n(word, 4, bytes.begin() + new_at);
        if (real) {
          // The lane before the copy asks for the same bank, so the copy loses it
          const size_t copy_at = new_at - delta;
          std::copy_n(word, 4, bytes.begin() + copy_at);
          for (int value = 1; value < 256; ++value) {
            bytes[copy_at - 1] = static_cast<uint8_t>(value);
            const uint32_t lower = hash_of(bytes, copy_at - 1, hash_log);
            if ((lower & 7) == (entry & 7) && lower != entry) break;
          }
          aliased.emplace_back(new_at, delta);
        }
        break;
      }
    }
    const int id = env.compress(bytes);

    // The model's stream must take the aliased candidates, or the case is not met
    const std::vector<uint8_t>& stream = env.job(id).expect.out;
    const dfl::DecodeTrace trace = dfl::decode_events(env.params(), static_cast<uint32_t>(stream.size()),
                                                      dfl::make_packet(stream));
    size_t position = 0;
    for (const dfl::DecodeEvent& event : trace.events) {
      if (event.is_match) {
        for (const auto& plant : aliased) {
          if (plant.first == position && plant.second == event.distance) ++aliased_found;
        }
        position += event.length;
      } else {
        ++position;
      }
    }
  }
  env.run_until_idle();
  std::printf("aliased entries taken as real matches by the model: %d\n", aliased_found);
  if (aliased_found == 0) env.fail("no aliased entry gives a real match in the model's streams");

  // Random data with spans copied from just over 2^16 bytes back
  std::vector<uint8_t> bytes = random_bytes(env.rng(), 140000);
  for (size_t at = 70000; at + 64 < bytes.size(); at += 3000) {
    const size_t distance = 65536 + 8 + env.random() % 2000;
    std::copy_n(bytes.begin() + at - distance, 32, bytes.begin() + at);
  }
  env.compress(bytes);
  env.run_until_idle();
}

// ============================================================================
// Framing faults of section 4
// ============================================================================

namespace {

enum Fault {
  kKeepGap,      // tkeep not contiguous
  kKeepZero,     // tkeep zero, tlast low
  kKeepZeroLast, // tkeep zero, tlast high
  kKeepOver,     // more tkeep bits than R
  kPartialMid,   // fewer than R bits, tlast low, not all ones
  kEarlyEnd,     // fewer than R bits, tlast high
  kLateEnd,      // exactly R bits, tlast low
  kFaultCount
};

const char* const kFaultNames[] = {"keep-gap", "keep-zero", "keep-zero-last", "keep-over",
                                   "partial-mid", "early-end", "late-end"};

// Beats of the bytes with the beat at index faulty by the fault. Beats after a
// faulty beat without tlast run on to a tlast of their own.
std::vector<dfl::Beat> faulty_packet(Env& env, const std::vector<uint8_t>& bytes, size_t index, Fault fault) {
  std::vector<dfl::Beat> packet = dfl::make_packet(bytes);
  const size_t beats = packet.size();
  index = std::min(index, beats - 1);
  packet.resize(index + 1);
  dfl::Beat& beat = packet[index];
  const size_t remaining = bytes.size() - 8 * index;
  switch (fault) {
    case kKeepGap:
      beat.keep = 0x0b;
      beat.last = env.chance(0.3);
      break;
    case kKeepZero:
      beat.keep = 0;
      beat.last = false;
      break;
    case kKeepZeroLast:
      beat.keep = 0;
      beat.last = true;
      break;
    case kKeepOver:
      beat.keep = static_cast<uint8_t>((1u << (remaining + 1)) - 1);
      beat.last = env.chance(0.5);
      break;
    case kPartialMid:
      beat.keep = static_cast<uint8_t>((1u << (1 + env.random() % std::min<size_t>(7, remaining - 1))) - 1);
      beat.last = false;
      break;
    case kEarlyEnd:
      if (remaining > 8) {
        beat.keep = env.chance(0.5) ? 0xff : 0x0f;
      } else {
        beat.keep = static_cast<uint8_t>((1u << (remaining - 1)) - 1);
      }
      beat.last = true;
      break;
    case kLateEnd:
      beat.keep = static_cast<uint8_t>(remaining >= 8 ? 0xff : (1u << remaining) - 1);
      beat.last = false;
      break;
    default:
      break;
  }
  if (!beat.last) {
    const int extra = 1 + static_cast<int>(env.random() % 4);
    for (int i = 0; i < extra; ++i) {
      dfl::Beat more;
      more.data = env.random();
      more.keep = 0xff;
      more.last = i + 1 == extra;
      packet.push_back(more);
    }
  }
  return packet;
}

// Whether the fault can be placed at that beat of a packet of that length
bool fault_fits(size_t length, size_t index, Fault fault) {
  const size_t beats = (length + 7) / 8;
  if (index >= beats) return false;
  const size_t remaining = length - 8 * index;
  switch (fault) {
    case kKeepOver:
      return remaining < 8;
    case kPartialMid:
      return remaining >= 2;
    case kEarlyEnd:
      return remaining >= 2;
    case kLateEnd:
      return remaining <= 8;
    default:
      return true;
  }
}

}  // namespace

TB_TEST(dfl_cmp_framing) {
  const size_t block = block_bytes(env);
  set_backpressure(env, 0.85, 0.85);
  env.packet_gap_max = 2;
  int submitted = 0;
  for (int fault = 0; fault < kFaultCount; ++fault) {
    const Fault kind = static_cast<Fault>(fault);
    // Short packets, faults in the first beats and at the end
    const size_t short_length = 37;
    for (size_t index = 0; index <= 4; ++index) {
      size_t place = index == 4 ? (short_length - 1) / 8 : index;
      size_t length = short_length;
      if (kind == kLateEnd) length = 8 * place + 1 + env.random() % 8;
      if (kind == kKeepOver) length = 8 * place + 1 + env.random() % 7;
      if (!fault_fits(length, place, kind)) continue;
      std::vector<uint8_t> bytes = mixed_bytes(env, length, fault + static_cast<int>(index));
      Job job;
      job.op = kCompress;
      job.tag = static_cast<uint16_t>(0x100 * fault + index);
      job.in_len = static_cast<uint32_t>(length);
      env.submit(job, faulty_packet(env, bytes, place, kind));
      env.compress(text_bytes(submitted++, 1 + env.random() % 40));
    }

    // Faults around the end of the first block, so one block may be sent
    const size_t long_length = block + 300;
    const size_t edge = block / 8;
    for (size_t place : {edge - 1, edge}) {
      size_t length = long_length;
      if (kind == kLateEnd) length = 8 * place + 8;
      if (kind == kKeepOver) length = 8 * place + 5;
      if (!fault_fits(length, place, kind)) continue;
      Job job;
      job.op = kCompress;
      job.tag = static_cast<uint16_t>(0x100 * fault + 0x10 + place % 16);
      job.in_len = static_cast<uint32_t>(length);
      env.submit(job, faulty_packet(env, mixed_bytes(env, length, static_cast<int>(place)), place, kind));
      env.compress(text_bytes(submitted++, 100));
    }
    env.run_until_idle();
  }

  // A zero-length job whose first beat is not the null beat
  for (int variant = 0; variant < 3; ++variant) {
    Job job;
    job.op = kCompress;
    job.tag = static_cast<uint16_t>(0x900 + variant);
    job.in_len = 0;
    std::vector<dfl::Beat> packet(1);
    packet[0].data = env.random();
    packet[0].keep = variant == 0 ? 0x01 : (variant == 1 ? 0xff : 0x00);
    packet[0].last = variant != 2;
    if (variant == 2) {
      dfl::Beat end;
      end.keep = 0x03;
      end.last = true;
      packet.push_back(end);
    }
    env.submit(job, packet);
    env.compress({});
  }
  env.run_until_idle();
}

// ============================================================================
// Both directions at once
// ============================================================================

TB_TEST(dfl_both_directions) {
  env.job_free_order = true;
  env.packet_gap_max = 4;
  env.axi_ready_probability = 0.6;
  const int levels[] = {1, 6, 9, 0};
  for (int round = 0; round < 3; ++round) {
    env.in_valid_probability[kCompress] = 0.5 + 0.1 * round;
    env.in_valid_probability[kDecompress] = 0.9 - 0.1 * round;
    env.out_ready_probability[kCompress] = 0.9 - 0.15 * round;
    env.out_ready_probability[kDecompress] = 0.45 + 0.15 * round;
    for (int job = 0; job < 8; ++job) {
      const size_t length = 1 + env.random() % 9000;
      env.compress(mixed_bytes(env, length, job + round));
      const std::vector<uint8_t> plain = mixed_bytes(env, 1 + env.random() % 12000, job + round + 1);
      env.decompress(zlib_deflate(plain, levels[(job + round) % 4]), static_cast<uint32_t>(plain.size()));
    }
    env.run_until_idle();
  }
}

// ============================================================================
// Slow ports
// ============================================================================

// Sparse input beats, rare output ready and a slow host, so every queue and
// skid buffer fills and drains many times
TB_TEST(dfl_slow_ports) {
  env.job_free_order = true;
  env.packet_gap_max = 20;
  env.job_gap_max = 30;
  env.poll_gap_max = 300;
  env.axi_ready_probability = 0.3;
  const double levels[][2] = {{0.15, 0.1}, {0.05, 0.9}, {0.9, 0.05}};
  for (const auto& level : levels) {
    set_backpressure(env, level[0], level[1]);
    for (int job = 0; job < 6; ++job) {
      env.compress(mixed_bytes(env, env.random() % 2500, job));
      const std::vector<uint8_t> plain = mixed_bytes(env, 1 + env.random() % 2500, job + 1);
      env.decompress(zlib_deflate(plain, 1 + job), static_cast<uint32_t>(plain.size()));
    }
    env.run_until_idle();
  }
}

// ============================================================================
// Random traffic
// ============================================================================

TB_TEST(dfl_param_roundtrip) {
  const size_t block = block_bytes(env);
  env.job_free_order = true;
  env.packet_gap_max = 2;
  for (int round = 0; round < 2; ++round) {
    set_backpressure(env, 0.6 + 0.2 * round, 0.9 - 0.2 * round);
    for (int job = 0; job < 6; ++job) {
      size_t length = env.random() % (2 * block);
      if (job == 0) length = block + 8 - env.random() % 17;
      env.compress(mixed_bytes(env, length, job + round));
      const std::vector<uint8_t> plain = mixed_bytes(env, env.random() % 6000, job + 2);
      const uint32_t out_max = static_cast<uint32_t>(plain.size() + (job == 5 ? 0 : env.random() % 16));
      env.decompress(zlib_deflate(plain, 1 + job % 9), out_max);
    }
    env.run_until_idle();
  }
}

}  // namespace tb
