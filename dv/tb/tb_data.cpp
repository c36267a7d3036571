// ============================================================================
// tb_data.cpp : keys and record contents for the tests
// ============================================================================

#include "tb_data.h"

#include <algorithm>

#include "corpus.h"
#include "tb_check.h"
#include "tb_env.h"

namespace tb {

ade::KeyLoad random_key(Env& env, int ctx, bool aes256, bool open_only) {
  ade::KeyLoad load;
  load.ctx = ctx;
  load.aes256 = aes256;
  load.open_only = open_only;
  for (auto& byte : load.key) byte = static_cast<uint8_t>(env.rng()());
  for (auto& byte : load.salt) byte = static_cast<uint8_t>(env.rng()());
  load.seq = env.rng()() >> 8;
  return load;
}

std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t length) {
  std::vector<uint8_t> bytes(length);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(rng());
  return bytes;
}

std::vector<uint8_t> word_shuffle(std::mt19937_64& rng, size_t length) {
  uint8_t words[16][8];
  for (auto& word : words) {
    for (auto& byte : word) byte = static_cast<uint8_t>(rng());
  }
  std::vector<uint8_t> bytes;
  bytes.reserve(length + 8);
  while (bytes.size() < length) {
    const auto& word = words[rng() % 16];
    bytes.insert(bytes.end(), word, word + 8);
  }
  bytes.resize(length);
  return bytes;
}

std::vector<uint8_t> make_data(std::mt19937_64& rng, int kind, size_t length) {
  switch (kind % 6) {
    case 0:
      return ade::corpus_text(rng(), length);
    case 1:
      return random_bytes(rng, length);
    case 2:
      return word_shuffle(rng, length);
    case 3: {
      // Runs of one byte, so matches with offsets 1 to 7 appear
      std::vector<uint8_t> bytes;
      while (bytes.size() < length) {
        const size_t period = 1 + rng() % 7;
        const size_t run = 4 + rng() % 40;
        uint8_t pattern[7];
        for (auto& byte : pattern) byte = static_cast<uint8_t>(rng());
        for (size_t i = 0; i < run && bytes.size() < length; ++i) bytes.push_back(pattern[i % period]);
      }
      return bytes;
    }
    case 4:
      return std::vector<uint8_t>(length, 0);
    default: {
      std::vector<uint8_t> bytes = random_bytes(rng, length);
      for (auto& byte : bytes) byte = static_cast<uint8_t>('a' + byte % 3);
      return bytes;
    }
  }
}

std::vector<uint8_t> literal_header(size_t count) {
  std::vector<uint8_t> bytes;
  if (count < 15) {
    bytes.push_back(static_cast<uint8_t>(count << 4));
    return bytes;
  }
  bytes.push_back(0xf0);
  size_t rest = count - 15;
  while (rest >= 255) {
    bytes.push_back(255);
    rest -= 255;
  }
  bytes.push_back(static_cast<uint8_t>(rest));
  return bytes;
}

NearBlock near_match_block(std::mt19937_64& rng, size_t length) {
  NearBlock block;
  std::vector<uint8_t>& payload = block.payload;
  std::vector<uint8_t>& plain = block.plaintext;

  // Sequences with a match, each match starting at least 12 bytes before the end
  for (;;) {
    size_t literals = rng() % 2 == 0 ? 0 : 1 + rng() % 3;
    if (plain.empty() && literals == 0) literals = 1;
    const size_t start = plain.size() + literals;
    if (start + 12 > length) break;
    const size_t match = 4 + rng() % 4;
    const size_t offset = 1 + rng() % std::min<size_t>(7, start);
    payload.push_back(static_cast<uint8_t>((literals << 4) | (match - 4)));
    for (size_t i = 0; i < literals; ++i) {
      const uint8_t byte = static_cast<uint8_t>(rng());
      payload.push_back(byte);
      plain.push_back(byte);
    }
    payload.push_back(static_cast<uint8_t>(offset));
    payload.push_back(0);
    for (size_t i = 0; i < match; ++i) plain.push_back(plain[plain.size() - offset]);
    ++block.matches;
  }

  // Final literals, 5 or more once a match was placed
  const size_t rest = length - plain.size();
  const std::vector<uint8_t> header = literal_header(rest);
  payload.insert(payload.end(), header.begin(), header.end());
  for (size_t i = 0; i < rest; ++i) {
    const uint8_t byte = static_cast<uint8_t>(rng());
    payload.push_back(byte);
    plain.push_back(byte);
  }
  return block;
}

ade::Job make_seal_job(int ctx, size_t length, int granule) {
  ade::Job job;
  job.op = ade::kSeal;
  job.ctx = ctx;
  job.tag = -1;
  job.length = static_cast<int>(length);
  job.granule = granule;
  return job;
}

ade::Job make_open_job(int ctx, size_t sealed_length) {
  ade::Job job;
  job.op = ade::kOpen;
  job.ctx = ctx;
  job.tag = -1;
  job.length = static_cast<int>(sealed_length);
  return job;
}

ade::Packet make_packet(const std::vector<uint8_t>& bytes) {
  ade::Packet packet;
  packet.bytes = bytes;
  return packet;
}

std::vector<uint8_t> valid_record(const ade::KeyLoad& key, int ctx, size_t plain_length, uint8_t flag,
                                  const std::vector<uint8_t>& payload, int granule_bytes, uint64_t seq) {
  std::array<uint8_t, 32> bytes = key.key;
  if (!key.aes256) std::fill(bytes.begin() + 16, bytes.end(), 0);
  return ossl_build_record(ctx, key.aes256, bytes.data(), key.salt, seq, plain_length, flag, payload,
                           granule_bytes);
}

uint64_t record_seq(const std::vector<uint8_t>& record) {
  uint64_t seq = 0;
  for (int i = 0; i < 8 && 8 + i < static_cast<int>(record.size()); ++i) {
    seq |= static_cast<uint64_t>(record[8 + i]) << (8 * i);
  }
  return seq;
}

}  // namespace tb
