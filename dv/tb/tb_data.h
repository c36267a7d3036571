// ============================================================================
// tb_data.h : keys and record contents for the tests
// ============================================================================

#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "ade_model.h"

namespace tb {

class Env;

ade::KeyLoad random_key(Env& env, int ctx, bool aes256, bool open_only = false);
std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t length);

// Sixteen distinct 8-byte words in random order
std::vector<uint8_t> word_shuffle(std::mt19937_64& rng, size_t length);

// Content by kind: text, random, word shuffle, short runs, zeros, small alphabet
std::vector<uint8_t> make_data(std::mt19937_64& rng, int kind, size_t length);

// LZ4 token with no match and its literal length extension
std::vector<uint8_t> literal_header(size_t count);

// An LZ4 block of literal runs of 0 to 3 bytes and matches of 4 to 7 bytes at
// offsets 1 to 7, closed by the final literals a valid block needs
struct NearBlock {
  std::vector<uint8_t> payload;
  std::vector<uint8_t> plaintext;
  int matches = 0;
};
NearBlock near_match_block(std::mt19937_64& rng, size_t length);

// Jobs and packets
ade::Job make_seal_job(int ctx, size_t length, int granule);
ade::Job make_open_job(int ctx, size_t sealed_length);
ade::Packet make_packet(const std::vector<uint8_t>& bytes);

// A record sealed by libcrypto around any body, so its tag is valid
std::vector<uint8_t> valid_record(const ade::KeyLoad& key, int ctx, size_t plain_length, uint8_t flag,
                                  const std::vector<uint8_t>& payload, int granule_bytes, uint64_t seq);

// Sequence number field of a sealed record
uint64_t record_seq(const std::vector<uint8_t>& record);

}  // namespace tb
