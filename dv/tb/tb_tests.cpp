// ============================================================================
// tb_tests.cpp : record round trips and design review cases
// ============================================================================

#include "tb_tests.h"

#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>

#include "Vade_cte_top.h"
#include "corpus.h"
#include "tb_check.h"
#include "tb_data.h"

namespace tb {

namespace {

// ============================================================================
// Shared steps
// ============================================================================

// Open every sealed record of the given seal jobs and expect the plaintext back
void open_sealed(Env& env, const std::vector<std::pair<int, int>>& jobs_and_contexts) {
  for (const auto& entry : jobs_and_contexts) {
    auto record = env.sealed_records.find(entry.first);
    if (record == env.sealed_records.end()) continue;
    env.open(entry.second, record->second);
  }
}

}  // namespace

// ============================================================================
// Registers after reset
// ============================================================================

TB_TEST(regs_reset) {
  const ade::Params& params = env.model().params();
  struct Expected {
    uint32_t address;
    uint32_t value;
  };
  const uint32_t param0 = static_cast<uint32_t>(params.num_ctx) | (static_cast<uint32_t>(params.hash_log) << 8) |
                          (2u << 16) | (16u << 24);
  const Expected reads[] = {
      {kRegId, 0x41444531},     {kRegVersion, 0x00010000},
      {kRegParam0, param0},     {kRegParam1, static_cast<uint32_t>(params.max_record)},
      {kRegCtrl, 0x3},          {kRegStatus, 0x1},
      {kRegIrqStatus, 0},       {kRegCpl0, 0},
      {0x01C, 0},               {0x028, 0},
      {0x044, 0},               {0x05C, 0},
      {0x088, 0},               {0x100, 0},
      {0xFFC, 0},
  };
  for (const Expected& read : reads) {
    const uint32_t value = env.reg_read(read.address);
    if (value != read.value) {
      env.fail("register 0x%03x reads 0x%08x, expected 0x%08x", read.address, value, read.value);
    }
  }
  for (int code = 1; code <= 9; ++code) {
    const uint32_t value = env.reg_read(kRegErrCount0 + 4 * code);
    if (value != 0) env.fail("ERR_COUNT%d reads %u after reset", code, value);
  }

  // Context window
  const int contexts[] = {0, 1, params.num_ctx / 2, params.num_ctx - 1};
  for (int ctx : contexts) {
    env.reg_write(kRegCtxSel, ctx);
    if (env.reg_read(kRegCtxSel) != static_cast<uint32_t>(ctx)) env.fail("CTX_SEL does not read back %d", ctx);
    const uint32_t state = env.reg_read(kRegCtxState);
    const uint32_t seq_lo = env.reg_read(kRegCtxSeqLo);
    const uint32_t seq_hi = env.reg_read(kRegCtxSeqHi);
    const uint32_t granule = env.reg_read(kRegCtxGran);
    if (state != 0 || seq_lo != 0 || seq_hi != 0 || granule != 0) {
      env.fail("context %d after reset: state 0x%x seq 0x%08x%08x granule %u", ctx, state, seq_hi, seq_lo,
               granule);
    }
    env.reg_write(kRegCtxGran, 2);
    if (env.reg_read(kRegCtxGran) != 2) env.fail("CTX_GRAN of context %d does not read back 2", ctx);
    env.reg_write(kRegCtxGran, 0);
  }

  // A selection at or above NUM_CTX reads zero and ignores writes
  env.reg_write(kRegCtxSel, params.num_ctx);
  env.reg_write(kRegCtxGran, 3);
  if (env.reg_read(kRegCtxGran) != 0 || env.reg_read(kRegCtxState) != 0) {
    env.fail("context window at CTX_SEL %d does not read zero", params.num_ctx);
  }
  env.reg_write(kRegCtxSel, 0);
  if (env.reg_read(kRegCtxGran) != 0) env.fail("CTX_GRAN write at an absent context reached context 0");

  // A read and a write of one register in the same cycle
  env.reg_write(kRegCtxSel, 1);
  const uint32_t before = env.reg_write_read(kRegCtxGran, 3);
  if (before != 0) env.fail("CTX_GRAN read with a same-cycle write returns %u, expected the old value 0", before);
  if (env.reg_read(kRegCtxGran) != 3) env.fail("CTX_GRAN same-cycle write was lost");
  env.reg_write(kRegCtxGran, 0);
  env.reg_write(kRegCtxSel, 0);

  // CTRL read back, IRQ_EN kept off
  env.reg_write(kRegCtrl, 0x3);
  if (env.reg_read(kRegCtrl) != 0x3) env.fail("CTRL does not read back 0x3");
  if (env.irq()) env.fail("irq high after reset");
}

// ============================================================================
// Round trips
// ============================================================================

TB_TEST(seal_smoke) {
  env.load_key(random_key(env, 1, false));
  const size_t lengths[] = {0, 1, 7, 8, 9, 100, 1000, 4000};
  std::vector<std::pair<int, int>> ids;
  int index = 0;
  for (size_t length : lengths) {
    const auto data = (index++ & 1) ? random_bytes(env.rng(), length) : ade::corpus_text(env.rng()(), length);
    ids.emplace_back(env.seal(1, data, 0), 1);
  }

  // Eight short records need a few thousand cycles, so a stuck schedule ends the test early
  if (!env.run_until_idle(100000)) return;
  open_sealed(env, ids);
  env.run_until_idle(100000);
}

namespace {

void seal_sizes(Env& env, int granule) {
  const int granule_bytes = 64 << (2 * granule);
  env.load_key(random_key(env, 3, false));
  env.load_key(random_key(env, 4, true));

  std::vector<size_t> lengths;
  for (size_t length = 0; length <= 40; ++length) lengths.push_back(length);
  for (int delta = -5; delta <= 1; ++delta) {
    lengths.push_back(static_cast<size_t>(granule_bytes + delta));
    lengths.push_back(static_cast<size_t>(2 * granule_bytes + delta));
  }
  lengths.push_back(16384);
  lengths.push_back(16381);
  lengths.push_back(16380);
  for (int i = 0; i < 10; ++i) lengths.push_back(1 + env.rng()() % 16384);

  std::vector<std::pair<int, int>> ids;
  int index = 0;
  for (size_t length : lengths) {
    const int ctx = (index & 1) ? 4 : 3;
    ids.emplace_back(env.seal(ctx, make_data(env.rng(), index, length), granule), ctx);
    ++index;
  }
  if (!env.run_until_idle()) return;
  open_sealed(env, ids);
  env.run_until_idle();
}

}  // namespace

TB_TEST(seal_sizes_g64) { seal_sizes(env, 0); }
TB_TEST(seal_sizes_g256) { seal_sizes(env, 1); }
TB_TEST(seal_sizes_g1024) { seal_sizes(env, 2); }
TB_TEST(seal_sizes_g4096) { seal_sizes(env, 3); }

// Both directions at once on several contexts, opens built by a second model
TB_TEST(mixed_traffic) {
  ade::Model shadow(env.model().params());
  // Contexts and lengths fold into the build, so the smallest one runs it too
  const int num_ctx = env.model().params().num_ctx;
  const size_t max = static_cast<size_t>(env.model().params().max_record);
  const int contexts[] = {0, 9 % num_ctx, 17 % num_ctx, 63 % num_ctx};
  for (int ctx : contexts) {
    const ade::KeyLoad load = random_key(env, ctx, ctx & 1);
    env.load_key(load);
    shadow.key_load(load);
  }
  std::vector<std::pair<int, int>> ids;
  for (int i = 0; i < 48; ++i) {
    const int ctx = contexts[env.rng()() % 4];
    const size_t length = (i % 8 == 0) ? env.rng()() % (max + 1) : env.rng()() % std::min<size_t>(2048, max + 1);
    const auto data = make_data(env.rng(), i, length);
    const int granule = static_cast<int>(env.rng()() % 4);
    if (i & 1) {
      ids.emplace_back(env.seal(ctx, data, granule), ctx);
    } else {
      ade::Job job;
      job.op = ade::kSeal;
      job.ctx = ctx;
      job.length = static_cast<int>(length);
      job.granule = granule;
      ade::Packet packet;
      packet.bytes = data;
      env.open(ctx, shadow.seal(job, packet).bytes);
    }
  }
  if (!env.run_until_idle()) return;
  open_sealed(env, ids);
  env.run_until_idle();
}

// ============================================================================
// Records made by liblz4
// ============================================================================

namespace {

void open_reference(Env& env, Lz4Mode mode) {
  const int ctx = mode == Lz4Mode::kHc ? 7 : 6;
  const ade::KeyLoad load = random_key(env, ctx, mode == Lz4Mode::kDefault);
  env.load_key(load);

  std::vector<size_t> lengths;
  for (size_t length = 0; length <= 24; ++length) lengths.push_back(length);
  const size_t fixed[] = {63, 64, 65, 255, 256, 1000, 4093, 8192, 12000, 16383, 16384};
  lengths.insert(lengths.end(), std::begin(fixed), std::end(fixed));
  for (int i = 0; i < 8; ++i) lengths.push_back(env.rng()() % 16385);

  int index = 0;
  for (size_t length : lengths) {
    // Random data stays small so that its block fits the stored payload
    const int kind = (length > 8192 && index % 4 == 0) ? 1 : index;
    const auto data = make_data(env.rng(), kind, length);
    const auto block = lz4_reference_block(data, mode);
    const int granule_bytes = 64 << (2 * (env.rng()() % 4));
    const auto record = ossl_build_record(ctx, load.aes256, load.key.data(), load.salt, env.rng()(),
                                          length, 0x01, block, granule_bytes);
    env.open(ctx, record);
    ++index;
  }
  env.run_until_idle();
}

}  // namespace

TB_TEST(open_lz4_default) { open_reference(env, Lz4Mode::kDefault); }
TB_TEST(open_lz4_hc) { open_reference(env, Lz4Mode::kHc); }

// ============================================================================
// Design review cases
// ============================================================================

// A long literal tail followed by a record of one short sequence per window
TB_TEST(dr01_packer_bound) {
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  env.job_gap_max = 0;
  env.load_key(random_key(env, 2, false));

  std::vector<uint8_t> head = random_bytes(env.rng(), 384);
  std::vector<uint8_t> first = head;
  const std::vector<uint8_t> literals = random_bytes(env.rng(), 16000 - 64);
  first.insert(first.end(), literals.begin(), literals.end());
  first.insert(first.end(), head.begin(), head.begin() + 64);

  const std::vector<uint8_t> second = word_shuffle(env.rng(), 16384);
  const std::vector<uint8_t> other = random_bytes(env.rng(), 16384);
  const std::vector<uint8_t> second_again = word_shuffle(env.rng(), 16384);

  std::vector<int> ids;
  ids.push_back(env.seal(2, first, 0));
  ids.push_back(env.seal(2, second, 0));
  ids.push_back(env.seal(2, other, 0));
  ids.push_back(env.seal(2, second_again, 0));
  ids.push_back(env.seal(2, first, 0));
  if (!env.run_until_idle()) return;

  for (size_t i = 0; i < ids.size(); ++i) {
    std::printf("dr01: record %zu bucket %d latency %llu\n", i, env.seal_bucket[ids[i]],
                static_cast<unsigned long long>(env.seal_latency[ids[i]]));
  }
  if (env.seal_latency[ids[0]] != env.seal_latency[ids[4]]) env.fail("dr01: literal-tail records differ in latency");
  if (env.seal_bucket[ids[1]] == env.seal_bucket[ids[3]] &&
      env.seal_latency[ids[1]] != env.seal_latency[ids[3]]) {
    env.fail("dr01: word-shuffle records of one bucket differ in latency");
  }
}

// Buckets of one to four 64-byte granules, back to back across contexts
TB_TEST(dr02_small_buckets) {
  const int contexts[] = {5, 6, 7};
  env.load_key(random_key(env, 5, false));
  env.load_key(random_key(env, 6, true));
  env.load_key(random_key(env, 7, false));
  env.out_ready_probability = 0.9;
  env.in_valid_probability = 0.95;
  std::vector<std::pair<int, int>> ids;
  for (size_t length = 0; length <= 200; ++length) {
    const int ctx = contexts[length % 3];
    ids.emplace_back(env.seal(ctx, make_data(env.rng(), static_cast<int>(length), length), 0), ctx);
  }
  if (!env.run_until_idle()) return;
  open_sealed(env, ids);
  env.run_until_idle();
}

// Alternating contexts and key sizes with open traffic running
TB_TEST(dr03_alternating_contexts) {
  ade::Model shadow(env.model().params());
  const int contexts[] = {10, 11, 12, 13, 14, 15};
  for (int i = 0; i < 6; ++i) {
    const ade::KeyLoad load = random_key(env, contexts[i], i & 1);
    env.load_key(load);
    shadow.key_load(load);
  }
  env.out_ready_probability = 0.95;
  env.in_valid_probability = 0.95;
  for (int i = 0; i < 60; ++i) {
    const int ctx = contexts[i % 6];
    const size_t length = env.rng()() % 1500;
    env.seal(ctx, make_data(env.rng(), i, length), static_cast<int>(env.rng()() % 2));
    if (i % 2 == 0) {
      const int open_ctx = contexts[(i / 2 + 3) % 6];
      ade::Job job;
      job.op = ade::kSeal;
      job.ctx = open_ctx;
      job.length = static_cast<int>(env.rng()() % 3000);
      job.granule = static_cast<int>(env.rng()() % 4);
      ade::Packet packet;
      packet.bytes = make_data(env.rng(), i + 1, job.length);
      env.open(open_ctx, shadow.seal(job, packet).bytes);
    }
  }
  env.run_until_idle();
}

// ============================================================================
// Seal timing
// ============================================================================

namespace {

struct Shape {
  size_t length;
  int granule;
};

// Seal with every packet offered back to back and check that latency depends
// on L and the bucket alone
void latency_run(Env& env, const std::vector<Shape>& shapes, int records, bool formula, bool open_load = false,
                 int gap_max = 0) {
  constexpr long kSealConstant = 57;
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  env.job_gap_max = 0;
  env.packet_gap_max = gap_max;
  env.load_key(random_key(env, 20, false));
  env.load_key(random_key(env, 21, true));
  ade::Model shadow(env.model().params());
  const ade::KeyLoad open_key = random_key(env, 22, true);
  if (open_load) {
    env.load_key(open_key);
    shadow.key_load(open_key);
  }

  std::vector<int> ids;
  std::map<int, size_t> lengths;
  for (int i = 0; i < records; ++i) {
    const Shape& shape = shapes[i % shapes.size()];
    const int kind = static_cast<int>(i / shapes.size());
    ids.push_back(env.seal(20 + kind % 2, make_data(env.rng(), kind, shape.length), shape.granule));
    lengths[ids.back()] = shape.length;

    // Opens of every kind on the other stream, some of them failing
    if (open_load) {
      ade::Job job;
      job.op = ade::kSeal;
      job.ctx = 22;
      job.length = static_cast<int>(env.rng()() % 6000);
      job.granule = static_cast<int>(env.rng()() % 4);
      ade::Packet packet;
      packet.bytes = make_data(env.rng(), i, job.length);
      std::vector<uint8_t> record = shadow.seal(job, packet).bytes;
      if (i % 5 == 4) record[record.size() - 1] ^= 0x20;
      env.open(22, record);
    }
  }
  if (!env.run_until_idle()) return;

  // Formula of the datasheet, without its constant
  auto fixed_part = [](size_t length, int bucket) {
    const long beats = std::max<long>(1, static_cast<long>((length + 7) / 8));
    return 2 * (beats / 2) + 2 * (bucket / 16 + 3);
  };

  std::map<std::pair<size_t, int>, uint64_t> by_shape;
  for (int id : ids) {
    if (!env.seal_latency.count(id)) {
      env.fail("latency: job %d has no latency", id);
      continue;
    }
    const size_t length = lengths[id];
    const int bucket = env.seal_bucket[id];
    const uint64_t latency = env.seal_latency[id];
    auto first = by_shape.emplace(std::make_pair(length, bucket), latency);
    if (first.first->second != latency) {
      env.fail("latency: job %d (L %zu, bucket %d) took %llu cycles, an earlier record of that shape %llu", id,
               length, bucket, static_cast<unsigned long long>(latency),
               static_cast<unsigned long long>(first.first->second));
    }
    const long expected = fixed_part(length, bucket) + kSealConstant;
    if (formula && static_cast<long>(latency) != expected) {
      env.fail("latency: job %d (L %zu, bucket %d) took %llu cycles, the formula gives %ld", id, length, bucket,
               static_cast<unsigned long long>(latency), expected);
    }
  }
  for (const auto& shape : by_shape) {
    std::printf("latency: L %5zu bucket %5d: %llu cycles, C_SEAL %ld\n", shape.first.first, shape.first.second,
                static_cast<unsigned long long>(shape.second),
                static_cast<long>(shape.second) - fixed_part(shape.first.first, shape.first.second));
  }
}

const std::vector<Shape> kShapes = {{0, 0},     {1, 0},    {200, 1},  {1000, 2}, {4000, 3},
                                   {16384, 3}, {8, 0},    {64, 1},   {9, 0},    {16, 0},
                                   {17, 1},    {24, 2},   {4094, 3}, {16383, 0}};

}  // namespace

TB_TEST(seal_latency) { latency_run(env, kShapes, 120, false); }
TB_TEST(seal_latency_formula) { latency_run(env, kShapes, 42, true); }
TB_TEST(seal_latency_long) { latency_run(env, kShapes, 1200, false); }
TB_TEST(seal_latency_1000) { latency_run(env, {{1000, 2}}, 1000, false); }
TB_TEST(seal_latency_open_load) { latency_run(env, kShapes, 42, true, true); }
TB_TEST(dr10_latency_gaps) { latency_run(env, kShapes, 42, true, false, 40); }

// ============================================================================
// Seal admission under seal_out backpressure
// ============================================================================

namespace {

constexpr long kSealLatencyConstant = 57;  // C_SEAL

long seal_latency_of(size_t length, int bucket) {
  const long beats = std::max<long>(1, static_cast<long>((length + 7) / 8));
  return 2 * (beats / 2) + 2 * (bucket / 16 + 3) + kSealLatencyConstant;
}

// seal_out_tready as driven, by handshake cycle
struct ReadyTrace {
  std::vector<uint8_t> high;

  void set(uint64_t cycle, bool value) {
    if (high.size() <= cycle) high.resize(cycle + 1, 1);
    high[cycle] = value;
  }

  bool high_from_to(uint64_t first, uint64_t last) const {
    for (uint64_t cycle = first; cycle <= last; ++cycle) {
      if (cycle < high.size() && !high[cycle]) return false;
    }
    return true;
  }
};

}  // namespace

// A short record offered right behind a long one whose output is held
TB_TEST(seal_admit_stall) {
  constexpr int kStallCycles = 40;
  const int ctx = 1;
  env.in_valid_probability = 1.0;
  env.job_gap_max = 0;
  env.load_key(random_key(env, ctx, false));
  if (!env.run_until_idle()) return;

  // The ready driven now is sampled in the next cycle, as is seal_out_tvalid
  auto left = std::make_shared<int>(-1);
  env.seal_out_ready_fn = [&env, left]() {
    if (*left < 0 && env.dut()->seal_out_tvalid) *left = kStallCycles;
    if (*left <= 0) return true;
    --*left;
    return false;
  };
  uint64_t first_valid = 0;
  uint64_t low_cycles = 0;
  env.sample_hook = [&env, &first_valid, &low_cycles]() {
    if (first_valid == 0 && env.dut()->seal_out_tvalid) first_valid = env.cycle() + 1;
    if (first_valid != 0 && !env.dut()->seal_out_tready) ++low_cycles;
  };

  const int first = env.seal(ctx, random_bytes(env.rng(), 1000), 0);
  const int second = env.seal(ctx, random_bytes(env.rng(), 72), 0);
  const bool done = env.run_until_idle(200000);
  env.sample_hook = nullptr;
  env.seal_out_ready_fn = nullptr;
  if (!done) return;

  if (low_cycles != kStallCycles) {
    env.fail("admit: seal_out_tready was low for %llu cycles after the first valid, not %d",
             static_cast<unsigned long long>(low_cycles), kStallCycles);
  }
  if (!env.seal_latency.count(first) || !env.seal_latency.count(second)) {
    env.fail("admit: a seal has no latency");
    return;
  }

  const int bucket = env.seal_bucket[second];
  const long expected = seal_latency_of(72, bucket);
  const long seen = static_cast<long>(env.seal_latency[second]);
  std::printf("admit: first record in at %llu, out %llu to %llu; second in %llu to %llu, out at %llu\n",
              static_cast<unsigned long long>(env.first_in_cycle[first]),
              static_cast<unsigned long long>(env.first_out_cycle[first]),
              static_cast<unsigned long long>(env.last_out_cycle[first]),
              static_cast<unsigned long long>(env.first_in_cycle[second]),
              static_cast<unsigned long long>(env.last_in_cycle[second]),
              static_cast<unsigned long long>(env.last_out_cycle[second]));
  std::printf("admit: second record (L 72, bucket %d) latency %ld cycles, the formula gives %ld\n", bucket, seen,
              expected);
  if (bucket != 128) env.fail("admit: the 72-byte record has bucket %d, expected 128", bucket);
  if (seen != expected) env.fail("admit: second record took %ld cycles, the formula gives %ld", seen, expected);

  // Every wait falls before the first beat
  const uint64_t beats = (72 + 7) / 8;
  if (env.last_in_cycle[second] - env.first_in_cycle[second] != beats - 1) {
    env.fail("admit: the second record's %llu beats were taken over %llu cycles",
             static_cast<unsigned long long>(beats),
             static_cast<unsigned long long>(env.last_in_cycle[second] - env.first_in_cycle[second] + 1));
  }
}

// Back-to-back seals, a third of them refused at dispatch, under long ready bursts
TB_TEST(seal_admit_bursts) {
  constexpr int kJobs = 240;
  constexpr int kBurstMax = 400;
  constexpr double kBurstChance = 0.01;
  const ade::Params& params = env.model().params();
  const int ctx = 1;
  const int empty_ctx = 2;
  const int locked_ctx = 3;
  env.in_valid_probability = 1.0;
  env.job_gap_max = 0;
  env.load_key(random_key(env, ctx, env.rng()() & 1));
  env.load_key(random_key(env, locked_ctx, false, true));
  if (!env.run_until_idle()) return;

  auto trace = std::make_shared<ReadyTrace>();
  auto low_left = std::make_shared<int>(0);
  env.seal_out_ready_fn = [&env, trace, low_left]() {
    if (*low_left == 0 && env.rng()() % 10000 < static_cast<uint64_t>(kBurstChance * 10000)) {
      *low_left = 1 + static_cast<int>(env.rng()() % kBurstMax);
    }
    const bool high = *low_left == 0;
    if (!high) --*low_left;
    trace->set(env.cycle() + 1, high);
    return high;
  };

  const size_t longest = std::min<size_t>(1200, static_cast<size_t>(params.max_record));
  std::map<int, size_t> lengths;
  std::vector<int> records;
  int refused = 0;
  for (int i = 0; i < kJobs; ++i) {
    const size_t length = 300 + env.rng()() % (longest - 300 + 1);
    const int granule = static_cast<int>(env.rng()() % 4);
    if (env.rng()() % 3 == 0) {
      env.seal(env.rng()() & 1 ? locked_ctx : empty_ctx, random_bytes(env.rng(), length), granule);
      ++refused;
      continue;
    }
    records.push_back(env.seal(ctx, random_bytes(env.rng(), length), granule));
    lengths[records.back()] = length;
  }
  const bool done = env.run_until_idle(5000000);
  env.seal_out_ready_fn = nullptr;
  if (!done) return;

  int checked = 0;
  for (int id : records) {
    if (!env.seal_latency.count(id) || !env.first_in_cycle.count(id)) {
      env.fail("admit: job %d has no latency", id);
      continue;
    }
    if (!trace->high_from_to(env.first_in_cycle[id], env.last_out_cycle[id])) continue;
    ++checked;
    const long expected = seal_latency_of(lengths[id], env.seal_bucket[id]);
    const long seen = static_cast<long>(env.seal_latency[id]);
    if (seen != expected) {
      env.fail("admit: job %d (L %zu, bucket %d) with seal_out ready throughout took %ld cycles, the formula "
               "gives %ld",
               id, lengths[id], env.seal_bucket[id], seen, expected);
    }
  }
  std::printf("admit: %zu records, %d refused jobs, %d latencies free of backpressure checked\n", records.size(),
              refused, checked);
  if (checked == 0) env.fail("admit: no record ran with seal_out ready throughout");
}

// ============================================================================
// Seal latency after jobs refused at dispatch
// ============================================================================

namespace {

enum class Refusal { kNoKey, kAbsent, kLocked, kLength, kZeroized };

const char* refusal_name(Refusal cause) {
  switch (cause) {
    case Refusal::kNoKey:
      return "NO_KEY";
    case Refusal::kAbsent:
      return "NO_KEY absent";
    case Refusal::kLocked:
      return "LOCKED";
    case Refusal::kLength:
      return "LENGTH";
    case Refusal::kZeroized:
      return "ZEROIZED";
  }
  return "?";
}

// Contexts fold into the build, so the smallest one runs these tests too
struct RefusalContexts {
  int good;
  int spare;  // zeroized before dispatch in the sweep, a second key elsewhere
  int empty;
  int locked;
  int absent;

  explicit RefusalContexts(const ade::Params& params)
      : good(27 % params.num_ctx),
        spare(45 % params.num_ctx),
        empty(30 % params.num_ctx),
        locked(12 % params.num_ctx),
        absent(params.num_ctx + 30 % params.num_ctx) {}
};

size_t beats_of(size_t length) { return std::max<size_t>(1, (length + 7) / 8); }

// A length whose packet has the given number of beats, zero bytes for none
size_t length_of_beats(Env& env, size_t beats) {
  return beats == 0 ? 0 : 8 * (beats - 1) + 1 + env.rng()() % 8;
}

int submit_refused(Env& env, const RefusalContexts& contexts, Refusal cause, size_t bytes, int granule) {
  const std::vector<uint8_t> data = random_bytes(env.rng(), bytes);
  switch (cause) {
    case Refusal::kNoKey:
      return env.seal(contexts.empty, data, granule);
    case Refusal::kAbsent:
      return env.seal(contexts.absent, data, granule);
    case Refusal::kLocked:
      return env.seal(contexts.locked, data, granule);
    case Refusal::kZeroized:
      return env.seal(contexts.spare, data, granule);
    case Refusal::kLength:
      break;
  }

  // The packet ends at its own tlast, far short of the length the job names
  const size_t length = static_cast<size_t>(env.model().params().max_record) + 1 + env.rng()() % 1000;
  return env.submit(make_seal_job(contexts.good, length, granule), make_packet(data));
}

struct SealItem {
  bool refused;
  Refusal cause;
  size_t length;
};

// The jobs between a record and the good record before it
std::string describe(const std::vector<SealItem>& items, size_t upto) {
  size_t from = upto;
  while (from > 0 && items[from - 1].refused) --from;
  std::string text;
  for (size_t i = from; i < upto && i < items.size(); ++i) {
    char item[64];
    if (items[i].refused) {
      std::snprintf(item, sizeof(item), "%s%s L %zu", text.empty() ? "" : ", ", refusal_name(items[i].cause),
                    items[i].length);
    } else {
      std::snprintf(item, sizeof(item), "%sgood L %zu", text.empty() ? "" : ", ", items[i].length);
    }
    text += item;
  }
  return text.empty() ? "no refused job" : text;
}

// Latency of a good record whose packet was offered back to back with seal_out ready
bool check_record_latency(Env& env, int id, size_t length, const std::string& before) {
  if (!env.seal_latency.count(id) || !env.first_in_cycle.count(id) || !env.last_in_cycle.count(id)) {
    env.fail("after fail: record %d (L %zu) after [%s] has no latency", id, length, before.c_str());
    return false;
  }
  const uint64_t taken = env.last_in_cycle[id] - env.first_in_cycle[id] + 1;
  if (taken != beats_of(length)) {
    env.fail("after fail: record %d took its %zu beats over %llu cycles", id, beats_of(length),
             static_cast<unsigned long long>(taken));
  }
  const int bucket = env.seal_bucket[id];
  const long expected = seal_latency_of(length, bucket);
  const long seen = static_cast<long>(env.seal_latency[id]);
  if (seen == expected) return true;
  env.fail("after fail: record %d (L %zu, bucket %d) after [%s] took %ld cycles, the formula gives %ld", id, length,
           bucket, before.c_str(), seen, expected);
  return false;
}

// A job of a context in setup waits at dispatch, so tests that time the
// engine from idle wait until every loaded context shows its final state.
bool wait_key_setup(Env& env, const std::vector<int>& contexts) {
  if (!env.run_until_idle()) return false;
  for (int ctx : contexts) {
    const uint32_t expected = static_cast<uint32_t>(env.model().ctx_state(ctx));
    env.reg_write(kRegCtxSel, static_cast<uint32_t>(ctx));
    int reads = 0;
    while ((env.reg_read(kRegCtxState) & 0x23) != expected) {
      if (++reads == 500) {
        env.fail("after fail: context %d did not reach state %u after its key load", ctx, expected);
        return false;
      }
    }
  }
  return true;
}

// One sequence of jobs from an idle engine, every packet offered back to back.
// Jobs refused as ZEROIZED are queued with seal dispatch off, and their
// context is zeroized before dispatch is turned on again.
int run_sequence(Env& env, const RefusalContexts& contexts, const std::vector<SealItem>& items) {
  bool zeroize = false;
  for (const SealItem& item : items) zeroize |= item.refused && item.cause == Refusal::kZeroized;
  if (zeroize) {
    env.load_key(random_key(env, contexts.spare, env.rng()() & 1));
    if (!wait_key_setup(env, {contexts.spare})) return 0;
    env.reg_write(kRegCtrl, 0x2);
  }

  const int accepted = env.jobs_accepted;
  std::vector<std::pair<int, size_t>> records;
  for (size_t i = 0; i < items.size(); ++i) {
    const SealItem& item = items[i];
    const int granule = static_cast<int>(env.rng()() % 4);
    if (item.refused) {
      submit_refused(env, contexts, item.cause, item.length, granule);
      continue;
    }
    const int id = env.seal(contexts.good, make_data(env.rng(), static_cast<int>(i), item.length), granule);
    records.emplace_back(id, i);
  }

  if (zeroize) {
    const int total = accepted + static_cast<int>(items.size());
    if (!env.run_until([&] { return env.jobs_accepted == total; }, 2000)) {
      env.fail("after fail: %d jobs not accepted with seal dispatch off", total - env.jobs_accepted);
      return 0;
    }
    env.zeroize(contexts.spare, false);
    env.reg_write(kRegCtrl, 0x3);
  }
  if (!env.run_until_idle()) return 0;

  int checked = 0;
  for (const auto& record : records) {
    check_record_latency(env, record.first, items[record.second].length, describe(items, record.second));
    ++checked;
  }
  return checked;
}

void set_back_to_back(Env& env) {
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  env.job_gap_max = 0;
  env.packet_gap_max = 0;
}

}  // namespace

// A 4-beat seal refused NO_KEY, then a one-beat record right behind it
TB_TEST(seal_after_fail_latency) {
  const RefusalContexts contexts(env.model().params());
  set_back_to_back(env);
  env.load_key(random_key(env, contexts.good, false));
  if (!wait_key_setup(env, {contexts.good})) return;

  const int refused = env.seal(contexts.empty, random_bytes(env.rng(), 25), 0);
  const int record = env.seal(contexts.good, random_bytes(env.rng(), 8), 0);

  // Times from the refused job's first beat, printed early so that a run stopped by an assertion shows them
  if (!env.run_until([&] { return env.first_in_cycle.count(record) != 0; }, 5000)) {
    env.fail("after fail: the record's first beat was not taken");
    return;
  }
  const uint64_t start = env.first_in_cycle[refused];
  std::printf("after fail: refused job in at t..t+%llu, record in at t+%llu\n",
              static_cast<unsigned long long>(env.last_in_cycle[refused] - start),
              static_cast<unsigned long long>(env.first_in_cycle[record] - start));
  std::fflush(stdout);
  if (!env.run_until_idle()) return;
  std::printf("after fail: error beat at t+%llu, record out at t+%llu..t+%llu, latency %llu, the formula gives %ld\n",
              static_cast<unsigned long long>(env.last_out_cycle[refused] - start),
              static_cast<unsigned long long>(env.first_out_cycle[record] - start),
              static_cast<unsigned long long>(env.last_out_cycle[record] - start),
              static_cast<unsigned long long>(env.seal_latency[record]),
              seal_latency_of(8, env.seal_bucket[record]));
  if (env.seal_bucket[record] != 64) env.fail("after fail: the 8-byte record has bucket %d, expected 64",
                                              env.seal_bucket[record]);
  check_record_latency(env, record, 8, "NO_KEY L 25");
}

// Every seal dispatch refusal, 0 to 9 beats, before records of 1 to 3 beats
TB_TEST(seal_after_fail_sweep) {
  const RefusalContexts contexts(env.model().params());
  set_back_to_back(env);
  env.load_key(random_key(env, contexts.good, env.rng()() & 1));
  env.load_key(random_key(env, contexts.locked, env.rng()() & 1, true));
  if (!wait_key_setup(env, {contexts.good, contexts.locked})) return;

  const Refusal causes[] = {Refusal::kNoKey, Refusal::kAbsent, Refusal::kLocked, Refusal::kLength,
                            Refusal::kZeroized};
  int checked = 0;

  // One refused job, then one record
  for (Refusal cause : causes) {
    for (size_t beats = 0; beats <= 9; ++beats) {
      std::vector<size_t> lengths = {beats == 0 ? 0 : 8 * beats};
      if (beats > 0) lengths.push_back(8 * beats - 7);
      std::printf("after fail: %s, refused packets of L %zu and %zu, from cycle %llu\n", refusal_name(cause),
                  lengths.front(), lengths.back(), static_cast<unsigned long long>(env.cycle()));
      std::fflush(stdout);
      for (size_t length : lengths) {
        for (size_t record_beats = 1; record_beats <= 3; ++record_beats) {
          const std::vector<SealItem> items = {{true, cause, length},
                                               {false, cause, length_of_beats(env, record_beats)}};
          checked += run_sequence(env, contexts, items);
          if (!env.idle()) return;
        }
      }
    }
  }

  // Odd and even refused packets in turn, records between them
  std::printf("after fail: odd and even refused packets in turn, from cycle %llu\n",
              static_cast<unsigned long long>(env.cycle()));
  std::fflush(stdout);
  const Refusal streamed[] = {Refusal::kNoKey, Refusal::kAbsent, Refusal::kLocked, Refusal::kLength};
  auto odd_beats = [&env]() { return static_cast<size_t>(1 + 2 * (env.rng()() % 5)); };
  auto even_beats = [&env]() { return static_cast<size_t>(2 + 2 * (env.rng()() % 4)); };
  std::vector<SealItem> chain;
  for (int round = 0; round < 12; ++round) {
    const size_t beats = round % 2 ? even_beats() : odd_beats();
    chain.push_back({true, streamed[env.rng()() % 4], length_of_beats(env, beats)});
    chain.push_back({false, Refusal::kNoKey, length_of_beats(env, 1 + env.rng()() % 3)});
  }
  checked += run_sequence(env, contexts, chain);
  if (!env.idle()) return;

  // Two refused jobs in a row before a record, every parity pair
  std::printf("after fail: two refused jobs before each record, from cycle %llu\n",
              static_cast<unsigned long long>(env.cycle()));
  std::fflush(stdout);
  for (int pair = 0; pair < 4; ++pair) {
    const size_t first = pair & 1 ? even_beats() : odd_beats();
    const size_t second = pair & 2 ? even_beats() : odd_beats();
    for (size_t record_beats = 1; record_beats <= 3; ++record_beats) {
      const std::vector<SealItem> items = {{true, streamed[env.rng()() % 4], length_of_beats(env, first)},
                                           {true, streamed[env.rng()() % 4], length_of_beats(env, second)},
                                           {false, Refusal::kNoKey, length_of_beats(env, record_beats)}};
      checked += run_sequence(env, contexts, items);
      const std::vector<SealItem> zeroized = {{true, Refusal::kZeroized, length_of_beats(env, first)},
                                              {true, Refusal::kZeroized, length_of_beats(env, second)},
                                              {false, Refusal::kNoKey, length_of_beats(env, record_beats)}};
      checked += run_sequence(env, contexts, zeroized);
      if (!env.idle()) return;
    }
  }

  // The same pairs streamed without an idle engine between them
  std::printf("after fail: refused pairs streamed, from cycle %llu\n", static_cast<unsigned long long>(env.cycle()));
  std::fflush(stdout);
  chain.clear();
  for (int pair = 0; pair < 8; ++pair) {
    chain.push_back({true, streamed[env.rng()() % 4], length_of_beats(env, pair & 1 ? even_beats() : odd_beats())});
    chain.push_back({true, streamed[env.rng()() % 4], length_of_beats(env, pair & 2 ? even_beats() : odd_beats())});
    chain.push_back({false, Refusal::kNoKey, length_of_beats(env, 1 + env.rng()() % 3)});
  }
  checked += run_sequence(env, contexts, chain);
  std::printf("after fail: %d record latencies checked\n", checked);
}

// Good, refused and misframed seals under seal_out stalls and input gaps
TB_TEST(seal_fail_mixed_random) {
  constexpr int kJobs = 360;
  constexpr int kStallPerMille = 8;
  constexpr int kStallMax = 40;
  const ade::Params& params = env.model().params();
  const RefusalContexts contexts(params);
  env.job_gap_max = 1;
  env.packet_gap_max = 0;
  env.load_key(random_key(env, contexts.good, false));
  env.load_key(random_key(env, contexts.spare, true));
  env.load_key(random_key(env, contexts.locked, env.rng()() & 1, true));
  if (!wait_key_setup(env, {contexts.good, contexts.spare, contexts.locked})) return;

  // seal_out stalls in bursts
  auto trace = std::make_shared<ReadyTrace>();
  auto low_left = std::make_shared<int>(0);
  env.seal_out_ready_fn = [&env, trace, low_left]() {
    if (*low_left == 0 && env.rng()() % 1000 < static_cast<uint64_t>(kStallPerMille)) {
      *low_left = 1 + static_cast<int>(env.rng()() % kStallMax);
    }
    const bool high = *low_left == 0;
    if (!high) --*low_left;
    trace->set(env.cycle() + 1, high);
    return high;
  };

  // Gaps inside the packets of some jobs
  auto gapped = std::make_shared<std::set<int>>();
  env.drive_hook = [&env, gapped]() {
    env.in_valid_probability = gapped->count(env.in_packet_id(true)) ? 0.5 : 1.0;
  };

  const size_t longest = std::min<size_t>(1200, static_cast<size_t>(params.max_record));
  const Refusal causes[] = {Refusal::kNoKey, Refusal::kAbsent, Refusal::kLocked, Refusal::kLength};
  std::map<int, size_t> lengths;
  int refused = 0;
  int misframed = 0;
  auto submit_one = [&](int index) {
    const uint64_t pick = env.rng()() % 100;
    const uint64_t band = env.rng()() % 10;
    size_t length = env.rng()() % (longest + 1);
    if (band < 3) {
      length = env.rng()() % 9;
    } else if (band < 5) {
      length = 9 + env.rng()() % 16;
    } else if (band < 8) {
      length = 25 + env.rng()() % 56;
    }
    const int granule = static_cast<int>(env.rng()() % 4);
    const int ctx = env.rng()() & 1 ? contexts.good : contexts.spare;
    int id = -1;
    if (pick < 50) {
      id = env.seal(ctx, make_data(env.rng(), index, length), granule);
      lengths[id] = length;
    } else if (pick < 80) {
      id = submit_refused(env, contexts, causes[env.rng()() % 4], length, granule);
      ++refused;
    } else {
      ade::Packet packet = make_packet(make_data(env.rng(), index, length));
      const uint64_t mode = length == 0 ? 1 : env.rng()() % 3;
      if (mode == 0) {
        packet.bytes.resize(length - 1 - env.rng()() % std::min<size_t>(length, 16));
      } else if (mode == 1) {
        const auto extra = random_bytes(env.rng(), 1 + env.rng()() % 16);
        packet.bytes.insert(packet.bytes.end(), extra.begin(), extra.end());
      } else {
        packet.bad_keep = true;
        packet.bad_keep_beat = env.rng()() % beats_of(length);
      }
      id = env.submit(make_seal_job(ctx, length, granule), packet);
      ++misframed;
    }
    if (env.rng()() % 5 == 0) gapped->insert(id);
  };

  // Bursts of one to five jobs, each followed by an idle engine or a short pause
  bool done = true;
  for (int submitted = 0; submitted < kJobs && done;) {
    const int burst = 1 + static_cast<int>(env.rng()() % 5);
    for (int i = 0; i < burst && submitted < kJobs; ++i) submit_one(submitted++);
    if (env.rng()() % 2 == 0) {
      done = env.run_until_idle(1000000);
    } else {
      env.run_cycles(env.rng()() % 150);
    }
  }
  if (done) done = env.run_until_idle(5000000);
  env.seal_out_ready_fn = nullptr;
  env.drive_hook = nullptr;
  env.in_valid_probability = 1.0;
  if (!done) return;

  int checked = 0;
  int with_gaps = 0;
  int stalled = 0;
  for (const auto& entry : lengths) {
    const int id = entry.first;
    if (!env.seal_latency.count(id) || !env.first_in_cycle.count(id) || !env.last_in_cycle.count(id)) {
      env.fail("mixed: record %d has no latency", id);
      continue;
    }
    if (env.last_in_cycle[id] - env.first_in_cycle[id] + 1 != beats_of(entry.second)) {
      ++with_gaps;
      continue;
    }
    if (!trace->high_from_to(env.first_in_cycle[id], env.last_out_cycle[id])) {
      ++stalled;
      continue;
    }
    ++checked;
    const long expected = seal_latency_of(entry.second, env.seal_bucket[id]);
    const long seen = static_cast<long>(env.seal_latency[id]);
    if (seen != expected) {
      env.fail("mixed: record %d (L %zu, bucket %d) in back to back with seal_out ready took %ld cycles, the "
               "formula gives %ld",
               id, entry.second, env.seal_bucket[id], seen, expected);
    }
  }
  std::printf("mixed: %zu records, %d refused, %d misframed; %d latencies checked, %d with input gaps, %d stalled\n",
              lengths.size(), refused, misframed, checked, with_gaps, stalled);
  if (checked == 0) env.fail("mixed: no record ran back to back with seal_out ready");
}

}  // namespace tb
