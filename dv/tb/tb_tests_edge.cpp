// ============================================================================
// tb_tests_edge.cpp : framing, headers, lengths and malformed records
// ============================================================================

#include <lz4.h>

#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>

#include "Vade_cte_top.h"
#include "corpus.h"
#include "tb_check.h"
#include "tb_data.h"
#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Shared steps
// ============================================================================

std::vector<uint8_t> prefix_of(const std::vector<uint8_t>& bytes, size_t length) {
  return std::vector<uint8_t>(bytes.begin(), bytes.begin() + std::min(length, bytes.size()));
}

std::vector<uint8_t> extended(const std::vector<uint8_t>& bytes, size_t extra, std::mt19937_64& rng) {
  std::vector<uint8_t> longer = bytes;
  const std::vector<uint8_t> tail = random_bytes(rng, extra);
  longer.insert(longer.end(), tail.begin(), tail.end());
  return longer;
}

size_t beats_of(size_t length) { return length == 0 ? 1 : (length + 7) / 8; }

// A stretch of ready low for hundreds of cycles, then a short burst high
std::function<bool()> stalling_ready(Env& env, int low_min, int low_max, int high_max) {
  struct State {
    int left = 0;
    bool high = false;
  };
  auto state = std::make_shared<State>();
  return [&env, state, low_min, low_max, high_max]() {
    if (state->left == 0) {
      state->high = !state->high;
      state->left = state->high ? 1 + static_cast<int>(env.rng()() % high_max)
                                : low_min + static_cast<int>(env.rng()() % (low_max - low_min + 1));
    }
    --state->left;
    return state->high;
  };
}

}  // namespace

// ============================================================================
// Framing at every beat
// ============================================================================

// Each bad packet on seal_in is followed by a good record that must pass
TB_TEST(framing_seal_beats) {
  const ade::KeyLoad key = random_key(env, 3, true);
  env.load_key(key);
  env.in_valid_probability = 0.9;

  const size_t lengths[] = {40, 37, 8, 3, 0};
  for (size_t length : lengths) {
    const std::vector<uint8_t> data = make_data(env.rng(), static_cast<int>(length), length);
    const size_t beats = beats_of(length);
    auto bad_then_good = [&](const ade::Packet& packet) {
      env.submit(make_seal_job(3, length, 0), packet);
      env.seal(3, data, static_cast<int>(env.rng()() % 4));
    };

    // Early tlast, on a full and on a partial beat
    for (size_t beat = 0; beat + 1 < beats; ++beat) {
      bad_then_good(make_packet(prefix_of(data, 8 * (beat + 1))));
      bad_then_good(make_packet(prefix_of(data, 8 * beat + 5)));
    }

    // Late tlast
    const size_t extras[] = {1, 8, 16};
    for (size_t extra : extras) bad_then_good(make_packet(extended(data, extra, env.rng())));

    // Bad tkeep at every beat, and a short but contiguous last tkeep
    for (size_t beat = 0; beat < beats; ++beat) {
      ade::Packet packet = make_packet(data);
      packet.bad_keep = true;
      packet.bad_keep_beat = beat;
      bad_then_good(packet);
    }
    ade::Packet zero_keep = make_packet(data);
    zero_keep.bad_keep = true;
    zero_keep.bad_keep_beat = 0;
    zero_keep.bad_keep_value = beats > 1 ? 0x00 : 0x80;
    bad_then_good(zero_keep);
  }
  env.run_until_idle();
}

// Each bad packet on open_in is followed by a good record that must pass
TB_TEST(framing_open_beats) {
  const ade::KeyLoad key = random_key(env, 4, false);
  env.load_key(key);
  ade::Model shadow(env.model().params());
  shadow.key_load(key);
  env.in_valid_probability = 0.9;

  const size_t lengths[] = {40, 100};
  for (size_t length : lengths) {
    const std::vector<uint8_t> record =
        shadow.seal(make_seal_job(4, length, 0), make_packet(random_bytes(env.rng(), length))).bytes;
    const size_t beats = record.size() / 8;
    auto bad_then_good = [&](const ade::Packet& packet) {
      env.submit(make_open_job(4, record.size()), packet);
      env.open(4, record);
    };

    for (size_t beat = 0; beat + 1 < beats; ++beat) {
      bad_then_good(make_packet(prefix_of(record, 8 * (beat + 1))));
      if (beat % 3 == 0) bad_then_good(make_packet(prefix_of(record, 8 * beat + 4)));
    }
    const size_t extras[] = {1, 8, 16};
    for (size_t extra : extras) bad_then_good(make_packet(extended(record, extra, env.rng())));
    for (size_t beat = 0; beat < beats; ++beat) {
      ade::Packet packet = make_packet(record);
      packet.bad_keep = true;
      packet.bad_keep_beat = beat;
      bad_then_good(packet);
    }
    const uint8_t last_keeps[] = {0x7f, 0x00, 0x0f};
    for (uint8_t keep : last_keeps) {
      ade::Packet packet = make_packet(record);
      packet.bad_keep = true;
      packet.bad_keep_beat = beats - 1;
      packet.bad_keep_value = keep;
      bad_then_good(packet);
    }
  }
  env.run_until_idle();
}

// A bad header is reported as HEADER once the first two beats are whole
TB_TEST(framing_open_header) {
  const ade::KeyLoad key = random_key(env, 4, false);
  env.load_key(key);
  ade::Model shadow(env.model().params());
  shadow.key_load(key);
  std::vector<uint8_t> record =
      shadow.seal(make_seal_job(4, 50, 0), make_packet(random_bytes(env.rng(), 50))).bytes;
  std::vector<uint8_t> bad_header = record;
  bad_header[0] = 0x02;
  const size_t cuts[] = {48, 16, 8};
  for (size_t cut : cuts) env.submit(make_open_job(4, record.size()), make_packet(prefix_of(bad_header, cut)));
  env.submit(make_open_job(4, record.size()), make_packet(extended(bad_header, 8, env.rng())));
  ade::Packet broken = make_packet(bad_header);
  broken.bad_keep = true;
  broken.bad_keep_beat = 1;
  env.submit(make_open_job(4, record.size()), broken);
  broken.bad_keep_beat = 5;
  env.submit(make_open_job(4, record.size()), broken);
  env.open(4, record);
  env.run_until_idle();
}

// ============================================================================
// Header checks, one field each
// ============================================================================

namespace {

struct HeaderEdit {
  int byte;
  int value;
};

// Opens the record with each edit, every one followed by the intact record
void header_edits(Env& env, int ctx, const std::vector<HeaderEdit>& edits, int granule_bytes = 256) {
  const ade::KeyLoad key = random_key(env, ctx, ctx & 1);
  env.load_key(key);
  const std::vector<uint8_t> record =
      valid_record(key, ctx, 100, 0x00, ade::corpus_text(env.rng()(), 100), granule_bytes, env.rng()());
  for (const HeaderEdit& edit : edits) {
    std::vector<uint8_t> bytes = record;
    bytes[edit.byte] = static_cast<uint8_t>(edit.value);
    env.open(ctx, bytes);
    env.open(ctx, record);
  }
  env.run_until_idle();
}

}  // namespace

TB_TEST(hdr_version) { header_edits(env, 4, {{0, 0x00}, {0, 0x02}, {0, 0x81}, {0, 0xff}}); }

TB_TEST(hdr_context) {
  header_edits(env, 5, {{1, 4}, {1, 6}, {1, 5 + 64}, {1, 0xff}, {1, 0}});

  // A record of context 5 under a job of context 6, which has a key
  const ade::KeyLoad key = random_key(env, 6, true);
  env.load_key(key);
  const std::vector<uint8_t> record = valid_record(key, 5, 30, 0x00, random_bytes(env.rng(), 30), 64, 1);
  env.open(6, record);
  env.open(6, valid_record(key, 6, 30, 0x00, random_bytes(env.rng(), 30), 64, 2));
  env.run_until_idle();
}

TB_TEST(hdr_bucket_zero) {
  header_edits(env, 6, {{2, 0}});

  // Code zero with the smallest sealed length
  const ade::KeyLoad key = random_key(env, 7, false);
  env.load_key(key);
  std::vector<uint8_t> record = valid_record(key, 7, 20, 0x00, random_bytes(env.rng(), 20), 64, 3);
  std::vector<uint8_t> zero_code = record;
  zero_code[2] = 0;
  env.open(7, zero_code);
  env.open(7, record);
  env.run_until_idle();
}

TB_TEST(hdr_bucket_above) {
  const ade::Params& params = env.model().params();
  const int code_max = params.bucket_code_max();
  const int codes[] = {code_max + 1, code_max + 2, 0x8001, 0xffff};
  const ade::KeyLoad key = random_key(env, 8, true);
  env.load_key(key);
  const std::vector<uint8_t> record = valid_record(key, 8, 100, 0x00, random_bytes(env.rng(), 100), 256, 4);
  for (int code : codes) {
    std::vector<uint8_t> bytes = record;
    bytes[2] = static_cast<uint8_t>(code);
    bytes[3] = static_cast<uint8_t>(code >> 8);
    env.open(8, bytes);
    env.open(8, record);
  }

  // The largest code itself passes the header check
  const size_t max_length = std::min<size_t>(params.max_record, static_cast<size_t>(params.bucket_max() - 3));
  env.open(8, valid_record(key, 8, max_length, 0x00, random_bytes(env.rng(), max_length), 4096, 5));
  env.run_until_idle();
}

TB_TEST(hdr_reserved) {
  header_edits(env, 9, {{4, 1}, {5, 0x80}, {6, 0x10}, {7, 1}, {7, 0xff}});
}

// The header's bucket disagrees with the job's sealed length
TB_TEST(hdr_length) {
  const ade::KeyLoad key = random_key(env, 10, false);
  env.load_key(key);
  const std::vector<uint8_t> record = valid_record(key, 10, 100, 0x00, random_bytes(env.rng(), 100), 256, 6);
  const std::vector<uint8_t> small = valid_record(key, 10, 20, 0x00, random_bytes(env.rng(), 20), 64, 7);

  // Packets that match the job length, so only the header is wrong
  env.submit(make_open_job(10, record.size() + 64), make_packet(extended(record, 64, env.rng())));
  env.submit(make_open_job(10, record.size() - 64), make_packet(prefix_of(record, record.size() - 64)));
  env.submit(make_open_job(10, 96), make_packet(prefix_of(record, 96)));
  std::vector<uint8_t> wider = small;
  wider[2] = 2;
  env.open(10, wider);
  env.open(10, record);
  env.open(10, small);
  env.run_until_idle();
}

// ============================================================================
// Record lengths at the edges
// ============================================================================

TB_TEST(edge_lengths) {
  const ade::KeyLoad key128 = random_key(env, 5, false);
  const ade::KeyLoad key256 = random_key(env, 6, true);
  env.load_key(key128);
  env.load_key(key256);

  struct Case {
    size_t length;
    int granule;
    int bucket;
  };
  const Case cases[] = {{0, 0, 64},       {1, 0, 64},       {0, 3, 4096},      {1, 3, 4096},
                        {60, 0, 64},      {61, 0, 64},      {62, 0, 128},      {63, 0, 128},
                        {125, 0, 128},    {126, 0, 192},    {253, 1, 256},     {254, 1, 512},
                        {1021, 2, 1024},  {1022, 2, 2048},  {4093, 3, 4096},   {4094, 3, 8192},
                        {16381, 3, 16384}, {16382, 3, 20480}};

  std::vector<std::pair<int, int>> ids;
  std::map<int, int> buckets;
  int index = 0;
  for (const Case& item : cases) {
    if (item.length > static_cast<size_t>(env.model().params().max_record)) continue;
    const int ctx = (index++ & 1) ? 6 : 5;
    const int id = env.seal(ctx, random_bytes(env.rng(), item.length), item.granule);
    ids.emplace_back(id, ctx);
    buckets[id] = item.bucket;
  }
  if (!env.run_until_idle()) return;

  // Random data never compresses, so the bucket follows from L alone
  for (const auto& entry : ids) {
    auto record = env.sealed_records.find(entry.first);
    if (record == env.sealed_records.end()) continue;
    const int bucket = static_cast<int>(record->second.size()) - 32;
    if (bucket != buckets[entry.first]) {
      env.fail("edge: job %d sealed into bucket %d, expected %d", entry.first, bucket, buckets[entry.first]);
    }
    env.open(entry.second, record->second);
  }

  // Records of 0 and 1 bytes made by libcrypto, raw and LZ4
  env.open(5, valid_record(key128, 5, 0, 0x00, {}, 64, 11));
  env.open(5, valid_record(key128, 5, 1, 0x00, {0x5a}, 64, 12));
  env.open(6, valid_record(key256, 6, 0, 0x01, {0x00}, 64, 13));
  env.open(6, valid_record(key256, 6, 0, 0x01, {}, 256, 14));
  env.open(6, valid_record(key256, 6, 1, 0x01, {0x10, 0xa5}, 64, 15));
  env.open(5, valid_record(key128, 5, 1, 0x01, {0x00}, 64, 16));
  env.open(5, valid_record(key128, 5, 0, 0x01, {0x10, 0x33}, 64, 17));
  env.open(5, valid_record(key128, 5, 1, 0x00, {}, 4096, 18));
  env.run_until_idle();
}

// ============================================================================
// Tag failure on the last beat with open_out stalled
// ============================================================================

TB_TEST(auth_last_beat_stall) {
  const ade::KeyLoad key = random_key(env, 7, true);
  env.load_key(key);
  ade::Model shadow(env.model().params());
  shadow.key_load(key);
  env.in_valid_probability = 1.0;
  env.open_out_ready_fn = stalling_ready(env, 200, 2000, 30);

  std::vector<int> failed;
  for (int round = 0; round < 3; ++round) {
    const auto good_data = ade::corpus_text(env.rng()(), 2000 + 1500 * round);
    const std::vector<uint8_t> good =
        shadow.seal(make_seal_job(7, good_data.size(), round), make_packet(good_data)).bytes;
    const auto bad_data = round == 1 ? random_bytes(env.rng(), 700) : ade::corpus_text(env.rng()(), 3000);
    std::vector<uint8_t> bad = shadow.seal(make_seal_job(7, bad_data.size(), 0), make_packet(bad_data)).bytes;
    const size_t positions[] = {bad.size() - 1, bad.size() - 8, bad.size() - 5};
    bad[positions[round]] ^= 0x01;

    env.open(7, good);
    failed.push_back(env.open(7, bad));
    env.open(7, good);
  }
  if (!env.run_until_idle(20000000)) return;

  // The failed record's error beat comes after the earlier record's last beat
  for (int id : failed) {
    if (!env.last_out_cycle.count(id) || !env.last_out_cycle.count(id - 1)) continue;
    if (env.last_out_cycle[id] <= env.last_out_cycle[id - 1]) {
      env.fail("auth: error beat of job %d at %llu, not after job %d at %llu", id,
               static_cast<unsigned long long>(env.last_out_cycle[id]), id - 1,
               static_cast<unsigned long long>(env.last_out_cycle[id - 1]));
    }
  }
}

// ============================================================================
// Verdict timing of passing and failing records
// ============================================================================

// Each record is opened alone, so the first open_out beat follows the verdict
TB_TEST(open_verdict_timing) {
  const ade::KeyLoad key = random_key(env, 15, true);
  env.load_key(key);
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  if (!env.run_until_idle()) return;

  std::map<long, int> pass_delays;
  std::map<long, int> fail_delays;
  const size_t lengths[] = {0, 40, 500, 3000, 12000};
  for (size_t length : lengths) {
    const auto data = random_bytes(env.rng(), length);
    const std::vector<uint8_t> record = valid_record(key, 15, length, 0x00, data, 64, env.rng()());
    std::vector<uint8_t> last_bad = record;
    last_bad.back() ^= 0x01;
    std::vector<uint8_t> first_bad = record;
    first_bad[16] ^= 0x80;
    const std::vector<uint8_t>* records[] = {&record, &last_bad, &first_bad};
    for (int kind = 0; kind < 3; ++kind) {
      const int id = env.open(15, *records[kind]);
      if (!env.run_until_idle()) return;
      const long delay = static_cast<long>(env.first_out_cycle[id]) - static_cast<long>(env.last_in_cycle[id]);
      if (kind != 0 || length != 0) ++(kind == 0 ? pass_delays : fail_delays)[delay];
      std::printf("verdict: L %5zu %-14s first open_out beat %ld cycles after the last open_in beat\n", length,
                  kind == 0 ? "pass" : kind == 1 ? "bad last beat" : "bad first beat", delay);
    }
  }

  // The verdict is fixed, so every failure ends at one delay and every pass starts at one
  if (fail_delays.size() != 1) env.fail("verdict: failing records took %zu different delays", fail_delays.size());
  if (pass_delays.size() != 1) env.fail("verdict: passing raw records took %zu different delays", pass_delays.size());
  if (!fail_delays.empty() && !pass_delays.empty()) {
    std::printf("verdict: error beat %ld cycles, first data beat %ld cycles after the last open_in beat\n",
                fail_delays.begin()->first, pass_delays.begin()->first);

    // A failed record's status takes as many cycles as a pass would
    if (fail_delays.begin()->first != pass_delays.begin()->first) {
      env.fail("verdict: error beat at %ld cycles, a passing raw record starts at %ld",
               fail_delays.begin()->first, pass_delays.begin()->first);
    }
  }
}

// ============================================================================
// Status timing of short raw records
// ============================================================================

// Each record is opened alone, so C_STATUS holds for every length
TB_TEST(open_status_short) {
  constexpr long kStatusCycles = 62;  // C_STATUS
  const int ctx = 2;
  const ade::KeyLoad key = random_key(env, ctx, false);
  env.load_key(key);
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  if (!env.run_until_idle()) return;

  const size_t lengths[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 15, 16, 17, 40};
  for (size_t length : lengths) {
    const auto data = random_bytes(env.rng(), length);
    const std::vector<uint8_t> record = valid_record(key, ctx, length, 0x00, data, 64, env.rng()());
    std::vector<uint8_t> flipped = record;
    flipped[20] ^= 0x01;
    const std::vector<uint8_t>* sent[] = {&record, &flipped};
    for (int kind = 0; kind < 2; ++kind) {
      const bool fails = kind == 1;
      const int id = env.open(ctx, *sent[kind]);
      if (!env.run_until_idle()) return;
      if (!env.first_out_cycle.count(id) || !env.last_in_cycle.count(id)) {
        env.fail("status: L %zu %s has no output", length, fails ? "failed" : "passing");
        continue;
      }
      const long delay = static_cast<long>(env.first_out_cycle[id]) - static_cast<long>(env.last_in_cycle[id]);
      std::printf("status: L %2zu %-7s first open_out beat %ld cycles after the last open_in beat\n", length,
                  fails ? "failed" : "passing", delay);
      if (delay != kStatusCycles) {
        env.fail("status: L %zu %s record, first open_out beat %ld cycles after the last open_in beat, expected %ld",
                 length, fails ? "failed" : "passing", delay, kStatusCycles);
      }
    }
  }
}

// ============================================================================
// Malformed LZ4 under a valid tag
// ============================================================================

namespace {

struct Lz4Case {
  const char* name;
  size_t length;
  std::vector<uint8_t> payload;
  int granule_bytes;
};

// Token with the literal count and a match code, then the literals and an offset
std::vector<uint8_t> sequence(const std::vector<uint8_t>& literals, int match_code, int offset) {
  std::vector<uint8_t> bytes = literal_header(literals.size());
  bytes[0] |= static_cast<uint8_t>(std::min(match_code, 15));
  bytes.insert(bytes.end(), literals.begin(), literals.end());
  bytes.push_back(static_cast<uint8_t>(offset));
  bytes.push_back(static_cast<uint8_t>(offset >> 8));
  return bytes;
}

std::vector<uint8_t> join(std::vector<uint8_t> a, const std::vector<uint8_t>& b) {
  a.insert(a.end(), b.begin(), b.end());
  return a;
}

void lz4_malformed(Env& env) {
  const ade::Params& params = env.model().params();
  const size_t max = static_cast<size_t>(params.max_record);
  const int ctx = params.num_ctx - 2;
  const ade::KeyLoad key = random_key(env, ctx, true);
  env.load_key(key);
  env.out_ready_probability = 0.6;
  std::mt19937_64& rng = env.rng();

  std::vector<Lz4Case> cases;
  const auto lit20 = random_bytes(rng, 20);
  const auto lit1 = random_bytes(rng, 1);

  // Offsets
  cases.push_back({"zero offset", 9, sequence(lit1, 0, 0), 64});
  cases.push_back({"zero offset after 20", 40, sequence(lit20, 0, 0), 64});
  cases.push_back({"offset one past out", 9, sequence(lit1, 0, 2), 64});
  cases.push_back({"offset 21 after 20", 40, sequence(lit20, 0, 21), 64});
  cases.push_back({"offset 0xffff", 40, sequence(lit20, 0, 0xffff), 64});
  cases.push_back({"second offset past out", 40,
                   join(sequence(lit20, 0, 20), sequence(random_bytes(rng, 3), 0, 28)), 64});

  // Literal runs past the stored payload or past L
  std::vector<uint8_t> long_run = literal_header(115);
  long_run.resize(61, 'z');
  cases.push_back({"literal run past the payload", 200, long_run, 64});
  cases.push_back({"literal run past L", 3, join(literal_header(5), random_bytes(rng, 5)), 64});
  cases.push_back({"literal run past L after a match", 30,
                   join(sequence(lit20, 0, 20), join(literal_header(7), random_bytes(rng, 7))), 64});

  // Chains of 255 on literal and match lengths, and chains that wrap short counters
  const size_t chains[] = {9, 129};
  const size_t targets[] = {7, max};
  for (size_t count : chains) {
    for (size_t target : targets) {
      std::vector<uint8_t> literal = {0xf0};
      literal.insert(literal.end(), count, 255);
      literal.push_back(10);
      cases.push_back({"literal chain", target, literal, 4096});
      std::vector<uint8_t> match = {0x1f, 'x', 0x01, 0x00};
      match.insert(match.end(), count, 255);
      match.push_back(1);
      cases.push_back({"match chain", target, match, 4096});
    }
  }
  for (int width = 10; width <= 16; ++width) {
    const size_t sum = (size_t{1} << width) + 7;
    std::vector<uint8_t> literal = {0xf0};
    size_t rest = sum - 15;
    while (rest >= 255) {
      literal.push_back(255);
      rest -= 255;
    }
    literal.push_back(static_cast<uint8_t>(rest));
    literal.insert(literal.end(), 7, 'w');
    cases.push_back({"literal chain wrapping a counter", 7, literal, 4096});
    std::vector<uint8_t> match = {0x1f, 'x', 0x01, 0x00};
    rest = sum - 15 - 4;
    while (rest >= 255) {
      match.push_back(255);
      rest -= 255;
    }
    match.push_back(static_cast<uint8_t>(rest));
    cases.push_back({"match chain wrapping a counter", 8, match, 4096});
  }
  std::vector<uint8_t> endless(61, 255);
  endless[0] = 0xf0;
  cases.push_back({"chain to the payload end", 100, endless, 64});

  // Payloads that end before L
  std::vector<uint8_t> full = literal_header(59);
  const auto lit59 = random_bytes(rng, 59);
  full.insert(full.end(), lit59.begin(), lit59.end());
  cases.push_back({"payload ends after literals", 100, full, 64});
  const size_t stored_limit = std::min<size_t>(max, 4093);
  size_t fill = stored_limit - 1;
  while (literal_header(fill).size() + fill > stored_limit) --fill;
  std::vector<uint8_t> edge = literal_header(fill);
  const auto literals = random_bytes(rng, fill);
  edge.insert(edge.end(), literals.begin(), literals.end());
  edge.resize(stored_limit, 0x01);

  // Bytes past the stored payload that would complete the record if they were read
  edge.insert(edge.end(), {0x01, 0x00, 0x00});
  cases.push_back({"payload ends at the stored limit", std::min(max, fill + 4), edge, 4096});
  std::vector<uint8_t> cut_offset = sequence(random_bytes(rng, 58), 0, 1);
  cut_offset.resize(61);
  cases.push_back({"offset cut by the payload end", 100, cut_offset, 64});

  // Sequences that pass L
  cases.push_back({"match past L", 4, sequence(lit1, 0, 1), 64});
  cases.push_back({"long match past L", 38, sequence(lit20, 15, 20), 64});
  cases.push_back({"literal after L is reached", 24,
                   join(sequence(random_bytes(rng, 4), 15, 4), {0x01, 0x10, 'q'}), 64});

  // Controls that pass
  cases.push_back({"match fills L, empty literal run", 24,
                   join(sequence(random_bytes(rng, 4), 15, 4), {0x01, 0x00}), 64});
  cases.push_back({"overlapping match", 9, join(sequence(lit1, 4, 1), {0x00}), 64});
  cases.push_back({"literals only", 20, join(literal_header(20), lit20), 64});

  // A real block cut short and one with a flipped byte
  const auto text = ade::corpus_text(rng(), std::min<size_t>(3000, max));
  const std::vector<uint8_t> block = lz4_reference_block(text, Lz4Mode::kDefault);
  cases.push_back({"liblz4 block cut", text.size(), prefix_of(block, block.size() / 2), 64});
  std::vector<uint8_t> flipped = block;
  flipped[block.size() / 3] ^= 0x40;
  cases.push_back({"liblz4 block flipped", text.size(), flipped, 64});

  uint64_t seq = rng();
  for (const Lz4Case& item : cases) {
    if (item.length > 0xffff) continue;
    const int id = env.open(ctx, valid_record(key, ctx, item.length, 0x01, item.payload, item.granule_bytes, seq++));
    std::printf("lz4: job %d %s, L %zu, payload %zu\n", id, item.name, item.length, item.payload.size());
  }
  env.run_until_idle();
}

}  // namespace

TB_TEST(lz4_malformed) { lz4_malformed(env); }
TB_TEST(min_lz4_malformed) { lz4_malformed(env); }

// ============================================================================
// Sequence wrap with seals and opens interleaved
// ============================================================================

TB_TEST(seq_wrap_interleave) {
  const int ctx = 9;
  ade::KeyLoad key = random_key(env, ctx, false);
  key.seq = ~uint64_t{0} - 3;
  env.load_key(key);

  // Two records before the wrap
  const int first = env.seal(ctx, ade::corpus_text(env.rng()(), 300), 0);
  const int second = env.seal(ctx, random_bytes(env.rng(), 90), 1);
  if (!env.run_until_idle()) return;
  const std::vector<uint8_t> record_first = env.sealed_records[first];
  const std::vector<uint8_t> record_second = env.sealed_records[second];

  // Seals up to and past the last number, opens of earlier records between them
  env.open(ctx, record_first);
  const int third = env.seal(ctx, ade::corpus_text(env.rng()(), 500), 2);
  env.open(ctx, record_second);
  const int last = env.seal(ctx, random_bytes(env.rng(), 10), 0);
  env.seal(ctx, ade::corpus_text(env.rng()(), 40), 0);
  env.open(ctx, record_first);
  env.seal(ctx, {}, 0);
  if (!env.run_until_idle()) return;
  if (!env.sealed_records.count(last) || record_seq(env.sealed_records[last]) != ~uint64_t{0}) {
    env.fail("wrap: the fourth seal did not take sequence 2^64 - 1");
  }

  env.reg_write(kRegCtxSel, ctx);
  const uint32_t state = env.reg_read(kRegCtxState);
  const uint32_t seq_lo = env.reg_read(kRegCtxSeqLo);
  const uint32_t seq_hi = env.reg_read(kRegCtxSeqHi);
  if ((state & 3) != 3) env.fail("wrap: CTX_STATE 0x%x, expected LOCKED", state);
  if (seq_lo != 0xffffffffu || seq_hi != 0xffffffffu) env.fail("wrap: CTX_SEQ 0x%08x%08x", seq_hi, seq_lo);

  // Seals fail once locked, and every earlier record still opens
  env.open(ctx, env.sealed_records[third]);
  env.seal(ctx, random_bytes(env.rng(), 64), 1);
  env.open(ctx, env.sealed_records[last]);
  env.open(ctx, record_second);
  if (!env.run_until_idle()) return;

  // A new key unlocks, and records of the old key no longer open
  const ade::KeyLoad fresh = random_key(env, ctx, true);
  env.load_key(fresh);
  const int after = env.seal(ctx, ade::corpus_text(env.rng()(), 700), 0);
  env.open(ctx, env.sealed_records[last]);
  if (!env.run_until_idle()) return;
  if (env.sealed_records.count(after) && record_seq(env.sealed_records[after]) != fresh.seq) {
    env.fail("wrap: first seal under the new key took sequence %llx",
             static_cast<unsigned long long>(record_seq(env.sealed_records[after])));
  }
  if (env.sealed_records.count(after)) env.open(ctx, env.sealed_records[after]);
  env.run_until_idle();
}

// ============================================================================
// Open path fuzz under valid tags
// ============================================================================

namespace {

// Sequences with random lengths and offsets, many of them legal
std::vector<uint8_t> lz4_like(std::mt19937_64& rng, size_t target) {
  std::vector<uint8_t> bytes;
  size_t out = 0;
  while (out < target) {
    size_t literals = rng() % 4 == 0 ? rng() % 300 : rng() % 20;
    literals = std::min(literals, target - out);
    const size_t match = 4 + (rng() % 3 == 0 ? rng() % 400 : rng() % 16);
    const bool last = out + literals >= target || rng() % 16 == 0;
    std::vector<uint8_t> header = literal_header(literals);
    const size_t code = match - 4;
    if (!last) header[0] |= static_cast<uint8_t>(std::min<size_t>(code, 15));
    bytes.insert(bytes.end(), header.begin(), header.end());
    const auto data = random_bytes(rng, literals);
    bytes.insert(bytes.end(), data.begin(), data.end());
    out += literals;
    if (last) break;
    size_t offset = 1 + rng() % std::max<size_t>(1, out);
    if (rng() % 20 == 0) offset = rng() % 3 == 0 ? 0 : out + 1 + rng() % 8;
    bytes.push_back(static_cast<uint8_t>(offset));
    bytes.push_back(static_cast<uint8_t>(offset >> 8));
    if (code >= 15) {
      size_t rest = code - 15;
      while (rest >= 255) {
        bytes.push_back(255);
        rest -= 255;
      }
      bytes.push_back(static_cast<uint8_t>(rest));
    }
    out += match;
  }
  return bytes;
}

void mutate(std::mt19937_64& rng, std::vector<uint8_t>& bytes) {
  if (bytes.empty()) bytes.push_back(static_cast<uint8_t>(rng()));
  switch (rng() % 5) {
    case 0:
      for (int i = 0; i < 1 + static_cast<int>(rng() % 3); ++i) bytes[rng() % bytes.size()] ^= 1u << (rng() % 8);
      break;
    case 1:
      bytes.resize(rng() % bytes.size());
      break;
    case 2: {
      const size_t at = rng() % bytes.size();
      bytes.insert(bytes.begin() + at, 1 + rng() % 12, 255);
      break;
    }
    case 3: {
      const size_t at = rng() % bytes.size();
      bytes[at] = static_cast<uint8_t>(rng());
      if (at + 1 < bytes.size()) bytes[at + 1] = static_cast<uint8_t>(rng() % 4);
      break;
    }
    default:
      break;
  }
}

}  // namespace

TB_TEST(open_fuzz) {
  const ade::Params& params = env.model().params();
  const size_t max = static_cast<size_t>(params.max_record);
  const ade::KeyLoad keys[] = {random_key(env, 11, false), random_key(env, 12, true)};
  env.load_key(keys[0]);
  env.load_key(keys[1]);
  env.out_ready_probability = 0.7;
  env.in_valid_probability = 0.9;
  std::mt19937_64& rng = env.rng();

  int kinds[4] = {};
  for (int i = 0; i < 320; ++i) {
    const ade::KeyLoad& key = keys[i & 1];
    size_t plain = rng() % 10 == 0 ? rng() % (max + 1) : rng() % 1500;
    std::vector<uint8_t> payload;
    const int kind = static_cast<int>(rng() % 4);
    ++kinds[kind];
    if (kind == 0) {
      payload = random_bytes(rng, rng() % 200);
    } else if (kind == 1) {
      payload = lz4_like(rng, plain);
    } else {
      const auto data = make_data(rng, static_cast<int>(rng() % 6), plain);
      payload = lz4_reference_block(data, rng() & 1 ? Lz4Mode::kHc : Lz4Mode::kDefault);
      if (kind == 3) mutate(rng, payload);
    }
    if (payload.size() > static_cast<size_t>(params.bucket_max()) - 3) payload.resize(params.bucket_max() - 3);

    size_t length = plain;
    const uint64_t pick = rng() % 10;
    if (pick == 0) length = rng() % (max + 3);
    if (pick == 1) length = plain + 1 + rng() % 16;
    if (pick == 2 && plain > 0) length = plain - 1 - rng() % std::min<size_t>(plain, 16);
    length = std::min<size_t>(length, 0xffff);
    uint8_t flag = 0x01;
    const uint64_t flag_pick = rng() % 20;
    if (flag_pick < 3) flag = 0x00;
    if (flag_pick == 3) flag = static_cast<uint8_t>(2 + rng() % 254);
    if (flag == 0x00 && rng() & 1) payload = random_bytes(rng, std::min<size_t>(length, max));

    const int granule = 64 << (2 * (rng() % 4));
    env.open(key.ctx, valid_record(key, key.ctx, length, flag, payload, granule, rng()));
  }
  std::printf("fuzz: random %d, lz4-like %d, liblz4 %d, mutated liblz4 %d\n", kinds[0], kinds[1], kinds[2], kinds[3]);
  env.run_until_idle(50000000);
}

// ============================================================================
// Matches ending at every offset of a window
// ============================================================================

// Records of one length with a copy that ends at each byte of a window, back
// to back, so their latencies must also agree
TB_TEST(dr07_match_ends) {
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  env.job_gap_max = 0;
  env.load_key(random_key(env, 16, false));
  std::mt19937_64& rng = env.rng();
  constexpr size_t kLength = 600;

  std::vector<int> ids;
  for (int round = 0; round < 3; ++round) {
    for (size_t end = 0; end < 8; ++end) {
      for (size_t span = 16; span <= 40; span += 8) {
        std::vector<uint8_t> data = random_bytes(rng, 64);
        const size_t start = 64 + rng() % 8;
        data.resize(start);
        const size_t copy_end = ((start + span) & ~size_t{7}) + end;
        for (size_t k = start; k < copy_end; ++k) data.push_back(data[k - start + round]);
        while (data.size() < kLength) {
          const auto filler = random_bytes(rng, 5 + rng() % 20);
          data.insert(data.end(), filler.begin(), filler.end());
          const size_t from = rng() % (data.size() - 24);
          const size_t run = 8 + rng() % 16;
          for (size_t k = 0; k < run; ++k) data.push_back(data[from + k]);
        }
        data.resize(kLength);
        ids.push_back(env.seal(16, data, 0));
      }
    }
  }
  if (!env.run_until_idle()) return;

  std::map<int, uint64_t> by_bucket;
  for (int id : ids) {
    if (!env.seal_latency.count(id)) continue;
    auto first = by_bucket.emplace(env.seal_bucket[id], env.seal_latency[id]);
    if (first.first->second != env.seal_latency[id]) {
      env.fail("dr07: job %d bucket %d took %llu cycles, another %llu", id, env.seal_bucket[id],
               static_cast<unsigned long long>(env.seal_latency[id]),
               static_cast<unsigned long long>(first.first->second));
    }
  }
  for (const auto& entry : by_bucket) {
    std::printf("dr07: bucket %d, latency %llu\n", entry.first, static_cast<unsigned long long>(entry.second));
  }
}

// ============================================================================
// Backward extension at the record start
// ============================================================================

// Repeats of the first bytes placed so that a match is found one window late
// and must extend back towards position 0
TB_TEST(dr19_backward_start) {
  env.load_key(random_key(env, 13, false));
  env.load_key(random_key(env, 14, true));
  std::mt19937_64& rng = env.rng();
  std::vector<std::pair<int, int>> ids;
  for (int i = 0; i < 160; ++i) {
    const size_t head = 8 + rng() % 32;
    std::vector<uint8_t> data = random_bytes(rng, head);
    const size_t gap = rng() % 12;
    if (gap >= 4 && head >= 12) {
      const size_t from = 1 + rng() % (head - 8);
      const std::vector<uint8_t> part(data.begin() + from, data.begin() + from + gap);
      data.insert(data.end(), part.begin(), part.end());
    } else {
      const auto filler = random_bytes(rng, gap);
      data.insert(data.end(), filler.begin(), filler.end());
    }
    const size_t copy = 4 + rng() % head;
    for (size_t k = 0; k < copy; ++k) data.push_back(data[k]);
    const auto tail = rng() & 1 ? random_bytes(rng, rng() % 40) : std::vector<uint8_t>(data.begin(), data.begin() + head);
    data.insert(data.end(), tail.begin(), tail.end());
    const int ctx = 13 + (i & 1);
    ids.emplace_back(env.seal(ctx, data, 0), ctx);
  }
  if (!env.run_until_idle()) return;
  for (const auto& entry : ids) {
    auto record = env.sealed_records.find(entry.first);
    if (record != env.sealed_records.end()) env.open(entry.second, record->second);
  }
  env.run_until_idle();
}

// ============================================================================
// Overlapping near matches in the decompressor
// ============================================================================

namespace {

// Reports the first open_out beat of each packet that differs from its plaintext
struct BeatWatch {
  std::deque<std::pair<int, std::vector<uint8_t>>> expected;
  size_t beat = 0;
  bool reported = false;
  int wrong_packets = 0;
};

std::shared_ptr<BeatWatch> watch_open_beats(Env& env) {
  auto watch = std::make_shared<BeatWatch>();
  env.sample_hook = [&env, watch]() {
    Vade_cte_top* top = env.dut();
    if (!top->open_out_tvalid || !top->open_out_tready || watch->expected.empty()) return;
    const std::vector<uint8_t>& plain = watch->expected.front().second;
    const uint64_t data = top->open_out_tdata;
    const uint8_t keep = top->open_out_tkeep;
    bool same = !top->open_out_tuser;
    char seen[32] = "";
    char wanted[32] = "";
    for (int i = 0; i < 8; ++i) {
      const size_t at = 8 * watch->beat + i;
      if (keep & (1 << i)) std::snprintf(seen + 3 * i, 4, "%02x ", static_cast<unsigned>((data >> (8 * i)) & 0xff));
      if (at < plain.size()) std::snprintf(wanted + 3 * i, 4, "%02x ", plain[at]);
      const bool kept = keep & (1 << i);
      if (kept != (at < plain.size()) || (kept && static_cast<uint8_t>(data >> (8 * i)) != plain[at])) same = false;
    }
    if (!same && !watch->reported) {
      std::printf("near: job %d, L %zu, first wrong open_out beat %zu (bytes %zu..%zu): got %s expected %s\n",
                  watch->expected.front().first, plain.size(), watch->beat, 8 * watch->beat, 8 * watch->beat + 7,
                  seen, wanted);
      watch->reported = true;
      ++watch->wrong_packets;
    }
    ++watch->beat;
    if (top->open_out_tlast) {
      watch->expected.pop_front();
      watch->beat = 0;
      watch->reported = false;
    }
  };
  return watch;
}

// Sealed by the model around an LZ4 payload padded to its bucket
std::vector<uint8_t> lz4_record(Env& env, const ade::KeyLoad& key, size_t length,
                                const std::vector<uint8_t>& payload, int granule_bytes, uint64_t seq) {
  const size_t bucket = (3 + payload.size() + granule_bytes - 1) / granule_bytes * granule_bytes;
  std::vector<uint8_t> body(bucket, 0);
  body[0] = static_cast<uint8_t>(length);
  body[1] = static_cast<uint8_t>(length >> 8);
  body[2] = 0x01;
  std::copy(payload.begin(), payload.end(), body.begin() + 3);
  return env.model().build_record(key.ctx, key.aes256, key.key.data(), key.salt, seq, body);
}

bool model_decodes(Env& env, const std::vector<uint8_t>& payload, const std::vector<uint8_t>& plain) {
  const size_t max = static_cast<size_t>(env.model().params().max_record);
  const ade::DecodeResult decoded = ade::lz4_decode_checked(payload.data(), payload.size(), plain.size(), max);
  return decoded.status == ade::DecodeStatus::kOk && decoded.output == plain;
}

}  // namespace

// Two offset-1 matches and an offset-5 match that meet in one beat, after a
// prefix of 0 to 7 literals so the chain starts at every byte of a beat
TB_TEST(open_near_chain) {
  const int ctx = 2;
  const ade::KeyLoad key = random_key(env, ctx, false);
  env.load_key(key);
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  auto watch = watch_open_beats(env);

  const std::vector<uint8_t> chain = {0x50, 0x10, 0x11, 0x12, 0x13, 0x14, 0x01, 0x00, 0x10,
                                      0x21, 0x01, 0x00, 0x02, 0x05, 0x00, 0x20, 0x30, 0x31};
  const std::vector<uint8_t> chain_plain = {0x10, 0x11, 0x12, 0x13, 0x14, 0x14, 0x14, 0x14, 0x14, 0x21, 0x21,
                                            0x21, 0x21, 0x21, 0x21, 0x21, 0x21, 0x21, 0x21, 0x21, 0x30, 0x31};

  for (size_t fill = 0; fill < 8; ++fill) {
    const std::vector<uint8_t> prefix = random_bytes(env.rng(), fill);
    std::vector<uint8_t> payload = {static_cast<uint8_t>((5 + fill) << 4)};
    payload.insert(payload.end(), prefix.begin(), prefix.end());
    payload.insert(payload.end(), chain.begin() + 1, chain.end());
    std::vector<uint8_t> plain = prefix;
    plain.insert(plain.end(), chain_plain.begin(), chain_plain.end());
    if (!model_decodes(env, payload, plain)) {
      env.fail("near chain: the model does not decode fill %zu to the chain's plaintext", fill);
      continue;
    }

    const uint64_t seq = env.rng()();
    const std::vector<uint8_t> record = lz4_record(env, key, plain.size(), payload, 64, seq);
    if (fill == 0 && record != valid_record(key, ctx, plain.size(), 0x01, payload, 64, seq)) {
      env.fail("near chain: model and libcrypto seal the record differently");
    }
    const int id = env.open(ctx, record);
    watch->expected.emplace_back(id, plain);
    std::printf("near chain: job %d, fill %zu, L %zu, payload %zu\n", id, fill, plain.size(), payload.size());
    if (!env.run_until_idle()) break;
  }
  env.sample_hook = nullptr;
  std::printf("near chain: %d of 8 records with a wrong beat\n", watch->wrong_packets);
}

// Random near-match blocks, first with open_out ready, then under backpressure
TB_TEST(open_near_random) {
  const ade::Params& params = env.model().params();
  const int ctx = std::min(params.num_ctx - 1, 3);
  const ade::KeyLoad key = random_key(env, ctx, true);
  env.load_key(key);
  env.in_valid_probability = 1.0;
  std::mt19937_64& rng = env.rng();
  auto watch = watch_open_beats(env);
  const size_t cap = std::min<size_t>(params.max_record, 480);

  const double readies[] = {1.0, 0.5};
  for (double ready : readies) {
    env.out_ready_probability = ready;
    int matches = 0;
    size_t bytes = 0;
    const int wrong_before = watch->wrong_packets;
    for (int i = 0; i < 150; ++i) {
      const size_t length = rng() % 4 == 0 ? rng() % 41 : rng() % (cap + 1);
      const NearBlock block = near_match_block(rng, length);

      // The generator must give a block that liblz4 and the model accept
      std::vector<char> decoded(length + 1);
      const int produced = LZ4_decompress_safe(reinterpret_cast<const char*>(block.payload.data()), decoded.data(),
                                               static_cast<int>(block.payload.size()), static_cast<int>(length));
      if (produced != static_cast<int>(length) || !std::equal(block.plaintext.begin(), block.plaintext.end(),
                                                              reinterpret_cast<const uint8_t*>(decoded.data()))) {
        env.fail("near random: liblz4 returned %d for a block of L %zu", produced, length);
        continue;
      }
      if (!model_decodes(env, block.payload, block.plaintext)) {
        env.fail("near random: the model does not decode a block of L %zu", length);
        continue;
      }

      const int granule = 64 << (2 * (rng() % 2));
      const int id = env.open(ctx, lz4_record(env, key, length, block.payload, granule, rng()));
      watch->expected.emplace_back(id, block.plaintext);
      matches += block.matches;
      bytes += length;
    }
    if (!env.run_until_idle()) break;
    std::printf("near random: open_out ready %.1f, 150 records, %zu bytes, %d matches, %d with a wrong beat\n",
                ready, bytes, matches, watch->wrong_packets - wrong_before);
  }
  env.sample_hook = nullptr;
}

}  // namespace tb
