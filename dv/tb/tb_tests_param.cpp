// ============================================================================
// tb_tests_param.cpp : tests that follow the build parameters
// ============================================================================

#include <algorithm>
#include <cstdio>

#include "corpus.h"
#include "tb_check.h"
#include "tb_data.h"
#include "tb_tests.h"

namespace tb {

namespace {

std::vector<uint8_t> sealed_body_record(const ade::KeyLoad& key, int ctx, size_t plain_length, uint8_t flag,
                                        const std::vector<uint8_t>& payload, int granule_bytes, uint64_t seq) {
  std::array<uint8_t, 32> bytes = key.key;
  if (!key.aes256) std::fill(bytes.begin() + 16, bytes.end(), 0);
  return ossl_build_record(ctx, key.aes256, bytes.data(), key.salt, seq, plain_length, flag, payload,
                           granule_bytes);
}

}  // namespace

// ============================================================================
// Round trips over every context and length class
// ============================================================================

TB_TEST(param_roundtrip) {
  const ade::Params& params = env.model().params();
  const int contexts = std::min(params.num_ctx, 8);
  std::vector<ade::KeyLoad> keys;
  for (int i = 0; i < contexts; ++i) {
    const int ctx = (i * params.num_ctx) / contexts;
    keys.push_back(random_key(env, ctx, i & 1));
    env.load_key(keys.back());
  }

  std::vector<size_t> lengths = {0, 1, 2, 11, 12, 13, 61, 62, 63, 64, 65};
  const size_t max = static_cast<size_t>(params.max_record);
  const size_t tail[] = {max / 2, max - 4, max - 3, max - 1, max};
  lengths.insert(lengths.end(), std::begin(tail), std::end(tail));
  for (int i = 0; i < 12; ++i) lengths.push_back(env.rng()() % (max + 1));

  std::vector<std::pair<int, int>> sealed;
  int index = 0;
  for (size_t length : lengths) {
    const ade::KeyLoad& key = keys[index % keys.size()];
    sealed.emplace_back(env.seal(key.ctx, make_data(env.rng(), index, length), index % 4), key.ctx);
    ++index;
  }
  if (!env.run_until_idle()) return;
  for (const auto& entry : sealed) {
    auto record = env.sealed_records.find(entry.first);
    if (record != env.sealed_records.end()) env.open(entry.second, record->second);
  }

  // liblz4 payloads that fit the stored payload
  for (size_t length : lengths) {
    const ade::KeyLoad& key = keys[index % keys.size()];
    const auto data = make_data(env.rng(), index % 2 ? 0 : 2, length);
    const auto block = lz4_reference_block(data, index % 3 ? Lz4Mode::kDefault : Lz4Mode::kHc);
    if (block.size() <= max) {
      env.open(key.ctx, sealed_body_record(key, key.ctx, length, 0x01, block, 64 << (2 * (index % 4)), index));
    }
    ++index;
  }
  env.run_until_idle();
}

// ============================================================================
// Limits of the build
// ============================================================================

TB_TEST(param_limits) {
  const ade::Params& params = env.model().params();
  const int last = params.num_ctx - 1;
  const ade::KeyLoad key = random_key(env, last, true);
  env.load_key(key);
  const size_t max = static_cast<size_t>(params.max_record);

  // Dispatch limits
  env.seal(params.num_ctx, random_bytes(env.rng(), 10), 0);
  env.seal(last, random_bytes(env.rng(), max + 1), 0);
  env.seal(last, random_bytes(env.rng(), max), 3);
  std::vector<uint8_t> oversize(static_cast<size_t>(params.bucket_max()) + 64 + 32, 0);
  env.open(last, oversize);

  // Length chains of 255 at this build's record size
  const size_t chains[] = {9, 129};
  for (size_t count : chains) {
    std::vector<uint8_t> literal = {0xf0};
    literal.insert(literal.end(), count, 255);
    literal.push_back(10);
    env.open(last, sealed_body_record(key, last, 7, 0x01, literal, 4096, count));
    std::vector<uint8_t> match = {0x1f, 'x', 0x01, 0x00};
    match.insert(match.end(), count, 255);
    match.push_back(1);
    env.open(last, sealed_body_record(key, last, 7, 0x01, match, 4096, count + 1));
  }

  // An LZ4 block longer than the stored payload
  const auto random = random_bytes(env.rng(), max);
  const auto block = lz4_reference_block(random, Lz4Mode::kDefault);
  env.open(last, sealed_body_record(key, last, max, 0x01, block, 4096, 99));

  // A raw record of the largest length in the largest bucket
  env.open(last, sealed_body_record(key, last, max, 0x00, random, 4096, 100));
  env.run_until_idle();
}

// Names under which the smallest build runs them
TB_TEST(min_roundtrip) { test_param_roundtrip(env); }
TB_TEST(min_limits) { test_param_limits(env); }

}  // namespace tb
