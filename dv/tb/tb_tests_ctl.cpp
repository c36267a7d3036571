// ============================================================================
// tb_tests_ctl.cpp : errors, contexts, zeroize, queues and reset
// ============================================================================

#include <algorithm>
#include <cstdio>

#include "corpus.h"
#include "tb_check.h"
#include "tb_data.h"
#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Shared steps
// ============================================================================

uint32_t read_ctx(Env& env, int ctx, uint32_t address) {
  env.reg_write(kRegCtxSel, static_cast<uint32_t>(ctx));
  return env.reg_read(address);
}

}  // namespace

// ============================================================================
// Dispatch errors
// ============================================================================

TB_TEST(err_dispatch) {
  const ade::Params& params = env.model().params();
  const ade::KeyLoad key = random_key(env, 2, false);
  env.load_key(key);

  // Empty and absent contexts
  const int absent[] = {30, params.num_ctx, 200, 255};
  for (int ctx : absent) {
    env.seal(ctx, random_bytes(env.rng(), 40), 0);
    env.submit(make_open_job(ctx, 96), make_packet(random_bytes(env.rng(), 96)));
  }

  // NO_KEY before LENGTH
  env.submit(make_seal_job(31, params.max_record + 1, 0), make_packet(random_bytes(env.rng(), params.max_record + 1)));

  // Seal and open lengths out of range
  env.submit(make_seal_job(2, params.max_record + 1, 0), make_packet(random_bytes(env.rng(), params.max_record + 1)));
  env.submit(make_seal_job(2, params.max_record + 100, 1), make_packet(random_bytes(env.rng(), params.max_record + 100)));
  const size_t bad_open[] = {0, 32, 64, 95, 97, 161, 128 + 31,
                             static_cast<size_t>(params.bucket_max() + 64 + 32)};
  for (size_t length : bad_open) env.submit(make_open_job(2, length), make_packet(random_bytes(env.rng(), length)));

  // The context still seals, and failed dispatches took no sequence number
  const int good = env.seal(2, ade::corpus_text(env.rng()(), 300), 0);
  if (!env.run_until_idle()) return;
  auto record = env.sealed_records.find(good);
  if (record != env.sealed_records.end()) {
    uint64_t seq = 0;
    for (int i = 0; i < 8; ++i) seq |= static_cast<uint64_t>(record->second[8 + i]) << (8 * i);
    if (seq != key.seq) env.fail("first good seal took sequence %llx, key loaded %llx",
                                 static_cast<unsigned long long>(seq), static_cast<unsigned long long>(key.seq));
  }
  const uint64_t next = (static_cast<uint64_t>(read_ctx(env, 2, kRegCtxSeqHi)) << 32) | read_ctx(env, 2, kRegCtxSeqLo);
  if (next != key.seq + 1) env.fail("CTX_SEQ reads %llx, expected %llx", static_cast<unsigned long long>(next),
                                    static_cast<unsigned long long>(key.seq + 1));
}

// ============================================================================
// Framing
// ============================================================================

TB_TEST(err_framing) {
  const ade::KeyLoad key = random_key(env, 3, true);
  env.load_key(key);
  ade::Model shadow(env.model().params());
  shadow.key_load(key);

  // Seal packets too short, too long, or with a bad tkeep
  struct SealCase {
    size_t length;
    long delta;
    int bad_beat;
  };
  const SealCase seals[] = {{100, -1, -1}, {100, -8, -1}, {100, 1, -1},  {100, 8, -1}, {8, -8, -1},
                            {0, 1, -1},    {0, 8, -1},    {100, 0, 0},  {100, 0, 12}, {64, 0, 7}};
  for (const SealCase& item : seals) {
    ade::Packet packet = make_packet(random_bytes(env.rng(), item.length + item.delta));
    if (item.bad_beat >= 0) {
      packet.bad_keep = true;
      packet.bad_keep_beat = item.bad_beat;
    }
    env.submit(make_seal_job(3, item.length, 0), packet);
    env.seal(3, ade::corpus_text(env.rng()(), 200), 0);
  }

  // Open packets likewise, from a valid record
  ade::Job job = make_seal_job(3, 500, 0);
  const std::vector<uint8_t> record = shadow.seal(job, make_packet(ade::corpus_text(env.rng()(), 500))).bytes;
  const long open_deltas[] = {-1, -8, -16, 8, 16};
  for (long delta : open_deltas) {
    std::vector<uint8_t> bytes = record;
    if (delta < 0) {
      bytes.resize(bytes.size() + delta);
    } else {
      const auto extra = random_bytes(env.rng(), delta);
      bytes.insert(bytes.end(), extra.begin(), extra.end());
    }
    env.submit(make_open_job(3, record.size()), make_packet(bytes));
    env.open(3, record);
  }
  // Early tlast at every beat of a short record
  const std::vector<uint8_t> short_record =
      shadow.seal(make_seal_job(3, 100, 0), make_packet(random_bytes(env.rng(), 100))).bytes;
  for (size_t beats = 1; beats < short_record.size() / 8; ++beats) {
    std::vector<uint8_t> bytes(short_record.begin(), short_record.begin() + 8 * beats);
    env.submit(make_open_job(3, short_record.size()), make_packet(bytes));
  }
  env.open(3, short_record);

  const size_t bad_beats[] = {0, 2, record.size() / 8 - 1};
  for (size_t beat : bad_beats) {
    ade::Packet packet = make_packet(record);
    packet.bad_keep = true;
    packet.bad_keep_beat = beat;
    env.submit(make_open_job(3, record.size()), packet);
    env.open(3, record);
  }
  env.run_until_idle();
}

// ============================================================================
// Open errors under a public header
// ============================================================================

TB_TEST(err_open_header) {
  const ade::Params& params = env.model().params();
  const ade::KeyLoad key = random_key(env, 4, false);
  env.load_key(key);
  const std::vector<uint8_t> record =
      valid_record(key, 4, 100, 0x00, ade::corpus_text(env.rng()(), 100), 256, 77);

  struct Edit {
    int byte;
    int value;
  };
  const int code = static_cast<int>((record.size() - 32) / 64);
  const Edit edits[] = {{0, 0x02}, {0, 0x00}, {1, 5},     {2, 0},  {2, code + 1}, {2, code - 1},
                        {3, 1},    {4, 1},    {5, 0x80},  {7, 1}};
  for (const Edit& edit : edits) {
    std::vector<uint8_t> bytes = record;
    bytes[edit.byte] = static_cast<uint8_t>(edit.value);
    env.open(4, bytes);
    env.open(4, record);
  }

  // A bucket code above the largest, with a sealed length that matches it
  std::vector<uint8_t> large(static_cast<size_t>(params.bucket_max()) + 64 + 32, 0);
  std::copy(record.begin(), record.begin() + 16, large.begin());
  const int large_code = params.bucket_code_max() + 1;
  large[2] = static_cast<uint8_t>(large_code);
  large[3] = static_cast<uint8_t>(large_code >> 8);
  env.submit(make_open_job(4, large.size()), make_packet(large));
  env.run_until_idle();
}

TB_TEST(err_open_auth) {
  const ade::KeyLoad key = random_key(env, 5, true);
  env.load_key(key);
  env.out_ready_probability = 0.3;
  const size_t lengths[] = {0, 50, 1000, 5000};
  for (size_t length : lengths) {
    const auto data = ade::corpus_text(env.rng()(), length);
    const std::vector<uint8_t> block = lz4_reference_block(data, Lz4Mode::kDefault);
    const std::vector<uint8_t> record = valid_record(key, 5, length, 0x01, block, 64, env.rng()());
    const size_t positions[] = {8, 15, 16, 16 + (record.size() - 48) / 2, record.size() - 17,
                                record.size() - 16, record.size() - 1};
    for (size_t position : positions) {
      std::vector<uint8_t> bytes = record;
      bytes[position] ^= static_cast<uint8_t>(1u << (env.rng()() % 8));
      env.open(5, bytes);
    }
    env.open(5, record);
  }

  // A record of another context's key
  const ade::KeyLoad other = random_key(env, 6, true);
  env.open(5, valid_record(other, 5, 10, 0x00, random_bytes(env.rng(), 10), 64, 1));
  env.run_until_idle();
}

TB_TEST(err_open_format) {
  const ade::Params& params = env.model().params();
  const ade::KeyLoad key = random_key(env, 7, false);
  env.load_key(key);
  const auto data = random_bytes(env.rng(), 200);
  const uint8_t flags[] = {0x02, 0x80, 0xff};
  for (uint8_t flag : flags) env.open(7, valid_record(key, 7, 200, flag, data, 256, 3));

  // Raw length above the bucket, LZ4 length above MAX_REC_BYTES
  env.open(7, valid_record(key, 7, 62, 0x00, random_bytes(env.rng(), 61), 64, 4));
  env.open(7, valid_record(key, 7, 300, 0x00, data, 256, 5));
  env.open(7, valid_record(key, 7, params.max_record + 1, 0x01, {0x00}, 64, 6));
  env.open(7, valid_record(key, 7, 0xffff, 0x00, data, 256, 7));

  // The edges that pass
  env.open(7, valid_record(key, 7, 61, 0x00, random_bytes(env.rng(), 61), 64, 8));
  env.open(7, valid_record(key, 7, 0, 0x00, {}, 64, 9));
  env.run_until_idle();
}

TB_TEST(err_open_lz4) {
  const ade::KeyLoad key = random_key(env, 8, true);
  env.load_key(key);
  env.out_ready_probability = 0.5;

  std::vector<std::pair<size_t, std::vector<uint8_t>>> cases = {
      {9, {0x14, 'a', 0x00, 0x00, 0x00}},             // zero offset
      {9, {0x14, 'a', 0x02, 0x00, 0x00}},             // offset before the record start
      {20, {0x14, 'a', 0x01, 0x00, 0x40, 'b', 0x09, 0x00, 0x00}},  // second offset before start
      {9, {0x14, 'a', 0x01, 0x00, 0x00}},             // valid overlapping match
      {3, {0x50, 'a', 'b', 'c'}},                     // literal run past L
      {6, {0x14, 'a', 0x01, 0x00}},                   // match past L
      {12, {0x44, 'a', 'b', 'c', 'd', 0x04, 0x00, 0x00}},  // valid
  };

  // Chains of 255 on literals and matches
  const size_t chains[] = {9, 129};
  for (size_t count : chains) {
    std::vector<uint8_t> literal = {0xf0};
    literal.insert(literal.end(), count, 255);
    literal.push_back(10);
    cases.push_back({7, literal});
    std::vector<uint8_t> match = {0x1f, 'x', 0x01, 0x00};
    match.insert(match.end(), count, 255);
    match.push_back(1);
    cases.push_back({7, match});
  }

  // A literal run that leaves the stored payload, in a 64-byte bucket
  std::vector<uint8_t> long_run = {0xf0, 100};
  long_run.resize(61, 'z');
  cases.push_back({115, long_run});

  // Real data cut short, whose prefix must match the plaintext
  const auto text = ade::corpus_text(env.rng()(), 3000);
  std::vector<uint8_t> block = lz4_reference_block(text, Lz4Mode::kDefault);
  std::vector<uint8_t> cut(block.begin(), block.begin() + block.size() / 2);
  cases.push_back({text.size(), cut});
  std::vector<uint8_t> broken = block;
  broken[block.size() / 3] ^= 0x40;
  cases.push_back({text.size(), broken});

  for (const auto& item : cases) {
    env.open(8, valid_record(key, 8, item.first, 0x01, item.second, 64, env.rng()()));
  }
  env.run_until_idle();
}

// ============================================================================
// Sequence numbers and contexts
// ============================================================================

TB_TEST(seq_wrap_lock) {
  ade::KeyLoad key = random_key(env, 9, false);
  key.seq = ~uint64_t{0} - 3;
  env.load_key(key);
  ade::Model shadow(env.model().params());
  shadow.key_load(key);

  // Seals and opens interleaved on one context across the wrap
  for (int i = 0; i < 7; ++i) {
    env.seal(9, ade::corpus_text(env.rng()(), 100 + 10 * i), i % 4);
    ade::Job job = make_seal_job(9, 80, 0);
    job.tag = 0;
    ade::KeyLoad spare = key;
    spare.seq = i;
    shadow.key_load(spare);
    env.open(9, shadow.seal(job, make_packet(random_bytes(env.rng(), 80))).bytes);
  }
  if (!env.run_until_idle()) return;
  const uint32_t state = read_ctx(env, 9, kRegCtxState);
  if ((state & 3) != 3) env.fail("CTX_STATE 0x%x after the wrap, expected LOCKED", state);
  const uint32_t seq_lo = read_ctx(env, 9, kRegCtxSeqLo);
  const uint32_t seq_hi = read_ctx(env, 9, kRegCtxSeqHi);
  if (seq_lo != 0xffffffffu || seq_hi != 0xffffffffu) {
    env.fail("CTX_SEQ reads 0x%08x%08x after the wrap, expected all ones", seq_hi, seq_lo);
  }

  // A new key unlocks the context
  key = random_key(env, 9, true);
  env.load_key(key);
  env.seal(9, ade::corpus_text(env.rng()(), 500), 0);
  env.run_until_idle();
}

TB_TEST(open_only_context) {
  ade::KeyLoad key = random_key(env, 10, true, true);
  env.load_key(key);
  ade::KeyLoad sealing = key;
  sealing.open_only = false;
  ade::Model shadow(env.model().params());
  shadow.key_load(sealing);
  for (int i = 0; i < 6; ++i) {
    env.seal(10, random_bytes(env.rng(), 64), 0);
    const auto data = make_data(env.rng(), i, 700);
    env.open(10, shadow.seal(make_seal_job(10, data.size(), i % 4), make_packet(data)).bytes);
  }
  if (!env.run_until_idle()) return;
  const uint32_t state = read_ctx(env, 10, kRegCtxState);
  if ((state & 3) != 3 || ((state >> 4) & 1) != 1) env.fail("CTX_STATE 0x%x for an open-only AES-256 load", state);
}

// Key loads between queued jobs of the same and other contexts
TB_TEST(key_reload) {
  for (int round = 0; round < 6; ++round) {
    env.load_key(random_key(env, 11, round & 1));
    for (int i = 0; i < 4; ++i) {
      env.seal(11, make_data(env.rng(), i, env.rng()() % 3000), 0);
      env.seal(12 + round % 2, make_data(env.rng(), i, 300), 0);
    }
    if (round == 0) env.load_key(random_key(env, 12, false));
    if (round == 0) env.load_key(random_key(env, 13, true));
  }
  env.run_until_idle();
}

TB_TEST(granule_floor) {
  env.load_key(random_key(env, 14, false));
  env.set_granule_floor(14, 2);
  for (int granule = 0; granule < 4; ++granule) env.seal(14, ade::corpus_text(env.rng()(), 300), granule);
  if (!env.run_until_idle()) return;
  env.set_granule_floor(14, 0);
  for (int granule = 0; granule < 4; ++granule) env.seal(14, ade::corpus_text(env.rng()(), 300), granule);
  env.run_until_idle();
}

// ============================================================================
// Queues and control
// ============================================================================

// Completions are not read until the job port stalls
TB_TEST(cpl_backpressure) {
  env.load_key(random_key(env, 15, false));
  env.poll_completions = false;
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  for (int i = 0; i < 24; ++i) env.seal(15, random_bytes(env.rng(), 16 * i), 0);
  env.run_cycles(20000);
  if (env.jobs_accepted != 16) env.fail("job port accepted %d jobs with no completion read, expected 16", env.jobs_accepted);
  const uint32_t status = env.reg_read(kRegStatus);
  if (((status >> 8) & 0x1f) != 16) env.fail("STATUS.CPL_COUNT %u, expected 16", (status >> 8) & 0x1f);
  env.poll_completions = true;
  env.run_until_idle();
}

TB_TEST(ctrl_enables) {
  env.load_key(random_key(env, 16, false));
  ade::Model shadow(env.model().params());
  const ade::KeyLoad key = random_key(env, 17, true);
  env.load_key(key);
  shadow.key_load(key);
  if (!env.run_until_idle()) return;

  // Seals wait while opens flow
  env.reg_write(kRegCtrl, 0x2);
  for (int i = 0; i < 5; ++i) env.seal(16, random_bytes(env.rng(), 100), 0);
  for (int i = 0; i < 5; ++i) {
    const auto data = ade::corpus_text(env.rng()(), 400);
    env.open(17, shadow.seal(make_seal_job(17, 400, 0), make_packet(data)).bytes);
  }
  env.run_cycles(6000);
  const uint32_t status = env.reg_read(kRegStatus);
  if (((status >> 16) & 0xf) != 5) env.fail("STATUS.SEAL_QUEUE %u with seals disabled, expected 5", (status >> 16) & 0xf);
  env.reg_write(kRegCtrl, 0x3);
  if (!env.run_until_idle()) return;

  // Interrupt enables and write-one-to-clear
  env.reg_write(kRegCtrl, 0x3 | (0x3 << 8));
  if (!env.irq()) env.fail("irq low with CPL set and enabled");
  env.reg_write(kRegIrqStatus, 0xf);
  if (env.reg_read(kRegIrqStatus) != 0) env.fail("IRQ_STATUS not cleared by writing ones");
  env.run_cycles(2);
  if (env.irq()) env.fail("irq high after IRQ_STATUS was cleared");
  env.seal(16, random_bytes(env.rng(), 10), 0);
  if (!env.run_until_idle()) return;
  if (!env.irq()) env.fail("irq low after a completion with CPL enabled");
  env.reg_write(kRegCtrl, 0x3);
  env.run_cycles(2);
  if (env.irq()) env.fail("irq high with IRQ_EN clear");
  env.load_key(random_key(env, 16, false));
  env.seal(16, random_bytes(env.rng(), 10), 0);
  env.run_until_idle();
}

// ============================================================================
// Zeroize
// ============================================================================

TB_TEST(zeroize_queued) {
  const ade::KeyLoad key = random_key(env, 18, false);
  env.load_key(key);
  env.load_key(random_key(env, 19, true));
  ade::Model shadow(env.model().params());
  shadow.key_load(key);
  if (!env.run_until_idle()) return;

  // Jobs held in their queues by the enables
  env.reg_write(kRegCtrl, 0x0);
  for (int i = 0; i < 3; ++i) {
    env.seal(18, random_bytes(env.rng(), 100), 0);
    env.seal(19, random_bytes(env.rng(), 100), 0);
    env.open(18, shadow.seal(make_seal_job(18, 50, 0), make_packet(random_bytes(env.rng(), 50))).bytes);
  }
  const size_t too_long = static_cast<size_t>(env.model().params().max_record) + 1;
  env.submit(make_seal_job(18, too_long, 0), make_packet(random_bytes(env.rng(), too_long)));
  env.run_until([&] { return env.jobs_accepted == 10; }, 2000);
  env.zeroize(18, false);
  env.run_cycles(20);
  const uint32_t state = read_ctx(env, 18, kRegCtxState);
  if ((state & 3) != 0) env.fail("CTX_STATE 0x%x after zeroize, expected EMPTY", state);
  env.reg_write(kRegCtrl, 0x3);
  if (!env.run_until_idle()) return;

  // The slot takes new jobs only after a new load
  env.seal(18, random_bytes(env.rng(), 10), 0);
  if (!env.run_until_idle()) return;
  env.load_key(random_key(env, 18, true));
  env.seal(18, random_bytes(env.rng(), 10), 0);
  env.zeroize(env.model().params().num_ctx, false);
  env.run_until_idle();
}

TB_TEST(zeroize_in_flight) {
  env.load_key(random_key(env, 20, false));
  env.load_key(random_key(env, 21, true));
  ade::Model shadow(env.model().params());
  const ade::KeyLoad key = random_key(env, 20, false);
  shadow.key_load(key);
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < 4; ++i) {
      env.seal(20, make_data(env.rng(), i, 4000), 1);
      env.seal(21, make_data(env.rng(), i, 2000), 0);
    }
    env.run_cycles(500 + env.rng()() % 3000);
    env.zeroize(20, true);
    if (!env.run_until_idle()) return;
    env.load_key(random_key(env, 20, round & 1));
  }
  env.run_until_idle();
}

// ============================================================================
// Reset
// ============================================================================

// Opens flow while the seal queue is full and seal_in is starved
TB_TEST(seal_starved) {
  env.load_key(random_key(env, 23, false));
  const ade::KeyLoad key = random_key(env, 24, true);
  env.load_key(key);
  ade::Model shadow(env.model().params());
  shadow.key_load(key);
  if (!env.run_until_idle()) return;

  env.hold_seal_in = true;
  for (int i = 0; i < 9; ++i) env.seal(23, random_bytes(env.rng(), 500), 0);
  env.run_cycles(300);
  const uint32_t status = env.reg_read(kRegStatus);
  std::printf("starved: %d jobs accepted, STATUS.SEAL_QUEUE %u\n", env.jobs_accepted, (status >> 16) & 0xf);
  if (env.jobs_accepted < 9) env.fail("only %d of 9 seal jobs accepted with one in service", env.jobs_accepted);
  env.hold_seal_in = false;
  if (!env.run_until_idle()) return;

  // Opens queued behind seals that cannot start
  env.hold_seal_in = true;
  for (int i = 0; i < 8; ++i) env.seal(23, random_bytes(env.rng(), 500), 0);
  const int before = env.completions_checked;
  for (int i = 0; i < 6; ++i) {
    const auto data = ade::corpus_text(env.rng()(), 1000);
    env.open(24, shadow.seal(make_seal_job(24, data.size(), 0), make_packet(data)).bytes);
  }
  if (!env.run_until([&] { return env.completions_checked - before >= 6; }, 50000)) {
    env.fail("opens did not finish while seal_in was starved (%d done)", env.completions_checked - before);
  }
  env.hold_seal_in = false;
  env.run_until_idle();
}

// Jobs and keys offered from the first cycle after reset
TB_TEST(reset_first_cycle) {
  for (int round = 0; round < 3; ++round) {
    env.reset(2 + 5 * round, false);
    env.load_key(random_key(env, 25, round & 1));
    env.seal(25, make_data(env.rng(), round, 300), 0);
    env.seal(26, make_data(env.rng(), round, 30), 0);
    if (!env.run_until_idle(200000)) return;
    if (env.reg_read(kRegStatus) != 1) env.fail("STATUS not READY after the first jobs");
  }
}

TB_TEST(reset_mid_traffic) {
  for (int round = 0; round < 3; ++round) {
    env.load_key(random_key(env, 22, round & 1));
    for (int i = 0; i < 6; ++i) env.seal(22, make_data(env.rng(), i, 3000), 0);
    env.run_cycles(300 + env.rng()() % 2000);
    env.reset(3 + round);
  }
  env.load_key(random_key(env, 22, false));
  for (int i = 0; i < 4; ++i) env.seal(22, make_data(env.rng(), i, 500), 0);
  env.run_until_idle();
}

}  // namespace tb
