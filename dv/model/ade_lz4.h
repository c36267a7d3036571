// ============================================================================
// ade_lz4.h : windowed LZ4 compressor and checked decoder
// ============================================================================

#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace ade {

struct Lz4Sequence {
  uint32_t literal_start;
  uint32_t literal_length;
  uint32_t match_length;  // zero on the final sequence
  uint32_t offset;
};

struct Lz4Stats {
  uint32_t eligible = 0;
  uint32_t dropped = 0;
  uint32_t qualified = 0;
};

// Sequences chosen by the hardware rules for one record
std::vector<Lz4Sequence> lz4_parse(const uint8_t* data, size_t length, int hash_log,
                                   Lz4Stats* stats = nullptr);

// Standard LZ4 block bytes for a list of sequences
std::vector<uint8_t> lz4_encode(const uint8_t* data, const std::vector<Lz4Sequence>& sequences);

// Decoder result codes
enum class DecodeStatus { kOk, kLz4Error };

struct DecodeResult {
  DecodeStatus status = DecodeStatus::kOk;
  std::vector<uint8_t> output;
  // On an error, bytes of sequences whose checks all passed, and the count
  // once the failing sequence's literals are included
  size_t prefix_checked = 0;
  size_t prefix_literals = 0;
};

// Decode a stored payload under the bounds rules of the open path
DecodeResult lz4_decode_checked(const uint8_t* payload, size_t stored_length, size_t plain_length,
                                size_t max_record);

}  // namespace ade
