// ============================================================================
// tb_tests_invariant.cpp : release gate and nonce checks under traffic
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>

#include "tb_check.h"
#include "tb_data.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr long kVerdictCycles = 55;
constexpr long kStatusCycles = 62;

}  // namespace

// ============================================================================
// Release gate with mixed records and open_out backpressure
// ============================================================================

// Every open that reaches decryption may send its first open_out beat only
// after its verdict, however long the previous record holds the output
TB_TEST(open_release_gate) {
  const ade::Params& params = env.model().params();
  const size_t max = static_cast<size_t>(params.max_record);
  const size_t stored_max = std::min<size_t>(max, static_cast<size_t>(params.bucket_max()) - 3);
  ade::Model shadow(params);
  const ade::KeyLoad keys[] = {random_key(env, 2, false), random_key(env, 3, true)};
  for (const ade::KeyLoad& key : keys) {
    env.load_key(key);
    shadow.key_load(key);
  }
  env.in_valid_probability = 0.9;
  env.out_ready_probability = 0.5;
  std::mt19937_64& rng = env.rng();

  struct Entry {
    int id;
    int err;
    bool raw;
    size_t length;
  };
  std::vector<Entry> entries;
  int kinds[6] = {};
  for (int i = 0; i < 140; ++i) {
    const ade::KeyLoad& key = keys[i & 1];
    const size_t length = rng() % 8 == 0 ? rng() % (max + 1) : rng() % 900;
    const auto data = make_data(rng, static_cast<int>(rng() % 6), length);
    const int granule = static_cast<int>(rng() % 4);
    const int kind = static_cast<int>(rng() % 6);
    std::vector<uint8_t> record;
    bool raw = false;

    // Records from the shadow model, some with one flipped bit
    if (kind <= 2) {
      const ade::Outcome sealed = shadow.seal(make_seal_job(key.ctx, length, granule), make_packet(data));
      record = sealed.bytes;
      raw = !sealed.compressed;
      if (kind == 2) {
        const size_t at = rng() % 3 == 0 ? record.size() - 1 : 16 + rng() % (record.size() - 16);
        record[at] ^= static_cast<uint8_t>(1u << (rng() % 8));
      }
    }

    // liblz4 blocks, whole or damaged, under a valid tag
    if (kind == 3 || kind == 4) {
      std::vector<uint8_t> block = lz4_reference_block(data, rng() & 1 ? Lz4Mode::kHc : Lz4Mode::kDefault);
      if (block.size() > stored_max) block.resize(stored_max);
      if (kind == 4 && !block.empty()) {
        if (rng() & 1) {
          block.resize(rng() % block.size());
        } else {
          block[rng() % block.size()] ^= static_cast<uint8_t>(1u << (rng() % 8));
        }
      }
      record = valid_record(key, key.ctx, length, 0x01, block, 64 << (2 * granule), rng());
    }

    // Inner header faults
    if (kind == 5) {
      const uint8_t flag = rng() & 1 ? static_cast<uint8_t>(2 + rng() % 254) : 0x00;
      const size_t claimed = flag == 0x00 ? 61 + rng() % 4 : length;
      record = valid_record(key, key.ctx, claimed, flag, random_bytes(rng, 10), 64, rng());
    }

    ++kinds[kind];
    const ade::Outcome expected = shadow.open(make_open_job(key.ctx, record.size()), make_packet(record));
    entries.push_back({env.open(key.ctx, record), expected.cpl.err, raw, length});
  }
  std::printf("gate: model records %d, flipped %d, liblz4 %d, damaged liblz4 %d, inner header %d\n",
              kinds[0] + kinds[1], kinds[2], kinds[3], kinds[4], kinds[5]);
  if (!env.run_until_idle(50000000)) return;

  // Verdict bounds, reached exactly only by a record opened alone
  long least[10];
  std::fill(std::begin(least), std::end(least), -1);
  for (const Entry& entry : entries) {
    if (!env.first_out_cycle.count(entry.id) || !env.last_in_cycle.count(entry.id)) {
      env.fail("gate: job %d has no output packet or no last input beat", entry.id);
      continue;
    }
    const long delay = static_cast<long>(env.first_out_cycle[entry.id]) - static_cast<long>(env.last_in_cycle[entry.id]);
    const bool status = entry.err == ade::kErrAuth || (entry.err == ade::kErrOk && entry.raw && entry.length > 0);
    const long bound = status ? kStatusCycles : kVerdictCycles;
    if (delay < bound) {
      env.fail("gate: job %d (%s) sent its first open_out beat %ld cycles after its last open_in beat, "
               "before the bound of %ld", entry.id, ade::err_name(entry.err), delay, bound);
    }
    if (least[entry.err] < 0 || delay < least[entry.err]) least[entry.err] = delay;
  }
  for (int code = 0; code < 10; ++code) {
    if (least[code] >= 0) std::printf("gate: %-8s least delay %ld cycles\n", ade::err_name(code), least[code]);
  }
}

// ============================================================================
// Arbitrary byte strings on open_in
// ============================================================================

// Random packets, broken headers and cut or padded records, each under a job
// length that may or may not match, must each end in data or an error beat
TB_TEST(open_any_bytes) {
  const ade::Params& params = env.model().params();
  const int sealed_max = params.bucket_max() + 32;
  const int ctx = 4 % params.num_ctx;
  ade::Model shadow(params);
  const ade::KeyLoad key = random_key(env, ctx, true);
  env.load_key(key);
  shadow.key_load(key);
  env.in_valid_probability = 0.85;
  env.out_ready_probability = 0.6;
  std::mt19937_64& rng = env.rng();

  int kinds[4] = {};
  for (int i = 0; i < 200; ++i) {
    const int kind = static_cast<int>(rng() % 4);
    ++kinds[kind];
    std::vector<uint8_t> packet;
    int sealed = 0;

    // Random bytes, or a header that passes followed by random bytes
    if (kind <= 1) {
      const int code = 1 + static_cast<int>(rng() % 8);
      sealed = code * 64 + 32;
      packet = random_bytes(rng, rng() % 3 == 0 ? rng() % 48 : static_cast<size_t>(sealed));
      if (kind == 1 && packet.size() >= 16) {
        packet[0] = 0x01;
        packet[1] = static_cast<uint8_t>(ctx);
        packet[2] = static_cast<uint8_t>(code);
        packet[3] = 0;
        std::fill(packet.begin() + 4, packet.begin() + 8, 0);
      }
    }

    // Records of the key, cut, padded or with a header byte changed
    if (kind >= 2) {
      const size_t length = rng() % 600;
      packet = shadow.seal(make_seal_job(ctx, length, static_cast<int>(rng() % 3)),
                           make_packet(make_data(rng, static_cast<int>(rng() % 6), length)))
                   .bytes;
      sealed = static_cast<int>(packet.size());
      if (kind == 2) {
        if (rng() & 1) {
          packet.resize(rng() % packet.size());
        } else {
          const auto tail = random_bytes(rng, 1 + rng() % 24);
          packet.insert(packet.end(), tail.begin(), tail.end());
        }
      } else {
        packet[rng() % 16] ^= static_cast<uint8_t>(1u << (rng() % 8));
      }
    }

    // Job lengths that do not match the packet, or fail dispatch
    const int pick = static_cast<int>(rng() % 8);
    if (pick == 0) sealed = static_cast<int>(rng() % (sealed_max + 200));
    if (pick == 1) sealed = sealed_max + 64;
    if (pick == 2) sealed = static_cast<int>(packet.size());
    env.submit(make_open_job(ctx, static_cast<size_t>(std::min(sealed, 0xffff))), make_packet(packet));
  }
  std::printf("bytes: random %d, header and random %d, cut or padded %d, header bit %d\n", kinds[0], kinds[1],
              kinds[2], kinds[3]);
  env.run_until_idle(50000000);
}

// ============================================================================
// Sequence numbers across failures, reloads and the wrap
// ============================================================================

// No key and IV pair repeats, and a failed seal that took a number leaves a
// gap that no later record fills
TB_TEST(nonce_unique) {
  const ade::Params& params = env.model().params();
  const size_t max = static_cast<size_t>(params.max_record);
  const int wrapping = 1;
  const int reloaded = 2;
  const int empty = 3;
  std::mt19937_64& rng = env.rng();
  env.in_valid_probability = 0.9;
  env.out_ready_probability = 0.8;

  // The first context wraps within the run
  ade::KeyLoad wrap_key = random_key(env, wrapping, false);
  wrap_key.seq = ~uint64_t{0} - 40;
  env.load_key(wrap_key);

  struct Submitted {
    int id;
    int ctx;
    int epoch;
    bool framing;
  };
  std::vector<Submitted> jobs;
  std::vector<ade::KeyLoad> epochs[4];
  epochs[wrapping].push_back(wrap_key);

  for (int round = 0; round < 3; ++round) {
    ade::KeyLoad fresh = random_key(env, reloaded, round & 1);
    if (round == 2 && !epochs[reloaded].empty()) {
      fresh.salt = epochs[reloaded].back().salt;
      fresh.seq = epochs[reloaded].back().seq;
    }
    env.load_key(fresh);
    epochs[reloaded].push_back(fresh);

    for (int i = 0; i < 50; ++i) {
      const int pick = static_cast<int>(rng() % 10);
      const int ctx = pick == 9 ? empty : (rng() & 1 ? wrapping : reloaded);
      const size_t length = rng() % 4 == 0 ? rng() % (max + 1) : rng() % 300;
      const auto data = make_data(rng, static_cast<int>(rng() % 6), length);
      const int granule = static_cast<int>(rng() % 4);
      const int epoch = static_cast<int>(epochs[ctx].size()) - 1;
      if (pick <= 1 && length > 0) {
        ade::Packet packet = make_packet(data);
        if (pick == 0) {
          packet.bytes.pop_back();
        } else {
          packet.bytes.push_back(0xa5);
        }
        jobs.push_back({env.submit(make_seal_job(ctx, length, granule), packet), ctx, epoch, true});
      } else if (pick == 2) {
        const auto longer = random_bytes(rng, max + 1);
        jobs.push_back({env.seal(ctx, longer, granule), ctx, epoch, false});
      } else {
        jobs.push_back({env.seal(ctx, data, granule), ctx, epoch, false});
      }
    }
  }
  if (!env.run_until_idle(50000000)) return;

  // Every sealed record under one key has its own IV
  std::set<std::vector<uint8_t>> seen;
  std::map<std::pair<int, int>, uint64_t> last_seq;
  std::map<std::pair<int, int>, int> pending_gap;
  int records = 0;
  for (const Submitted& job : jobs) {
    if (job.ctx == empty) continue;
    const std::pair<int, int> slot(job.ctx, job.epoch);
    auto record = env.sealed_records.find(job.id);
    if (record == env.sealed_records.end()) {
      if (job.framing) ++pending_gap[slot];
      continue;
    }
    ++records;
    const ade::KeyLoad& key = epochs[job.ctx][job.epoch];
    const uint64_t seq = record_seq(record->second);
    const std::array<uint8_t, 12> iv = ade::Model::make_iv(key.salt, seq);
    std::vector<uint8_t> identity(key.key.begin(), key.key.begin() + (key.aes256 ? 32 : 16));
    identity.insert(identity.end(), iv.begin(), iv.end());
    if (!seen.insert(identity).second) {
      env.fail("nonce: job %d on context %d reused sequence number %016llx under one key", job.id, job.ctx,
               static_cast<unsigned long long>(seq));
    }

    // Consecutive records leave one number for each failed seal between them
    const uint64_t expected = last_seq.count(slot) ? last_seq[slot] + 1 + pending_gap[slot] : key.seq + pending_gap[slot];
    if (seq != expected) {
      env.fail("nonce: job %d on context %d took sequence number %016llx, expected %016llx", job.id, job.ctx,
               static_cast<unsigned long long>(seq), static_cast<unsigned long long>(expected));
    }
    last_seq[slot] = seq;
    pending_gap[slot] = 0;
  }
  std::printf("nonce: %d records, %zu distinct key and IV pairs\n", records, seen.size());

  // The wrapping context took the last number and locked
  env.reg_write(kRegCtxSel, wrapping);
  const uint32_t state = env.reg_read(kRegCtxState);
  const uint32_t seq_lo = env.reg_read(kRegCtxSeqLo);
  const uint32_t seq_hi = env.reg_read(kRegCtxSeqHi);
  if ((state & 3) != ade::kLocked) env.fail("nonce: CTX_STATE 0x%x after the wrap, expected LOCKED", state);
  if (seq_lo != 0xffffffffu || seq_hi != 0xffffffffu) {
    env.fail("nonce: CTX_SEQ 0x%08x%08x after the wrap, expected all ones", seq_hi, seq_lo);
  }
}

}  // namespace tb
