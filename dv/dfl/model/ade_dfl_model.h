// ============================================================================
// ade_dfl_model.h : DEFLATE engine reference model
// ============================================================================

#ifndef ADE_DFL_MODEL_H
#define ADE_DFL_MODEL_H

#include <cstddef>
#include <cstdint>
#include <vector>

namespace dfl {

// ============================================================================
// Build and codes
// ============================================================================

struct Params {
  int hash_log = 13;
  int block_log = 14;
  int def_window_log = 15;
  int inf_window_log = 15;
};

enum Status {
  ST_OK = 0,
  ST_LENGTH = 1,
  ST_FRAMING = 2,
  ST_BLOCK_TYPE = 3,
  ST_STORED = 4,
  ST_HEADER = 5,
  ST_SYMBOL = 6,
  ST_DISTANCE = 7,
  ST_OVERRUN = 8,
  ST_TRUNCATED = 9,
  ST_TRAILING = 10
};

const char* status_name(int status);

// ============================================================================
// Packets and job results
// ============================================================================

struct Beat {
  uint64_t data = 0;
  uint8_t keep = 0;
  bool last = false;
};

// A well-formed packet of the bytes (one null beat for no byte)
std::vector<Beat> make_packet(const std::vector<uint8_t>& bytes);

// Everything a job shows at the ports: the output packet's bytes, whether it
// ends with the error beat, and the completion fields.
struct Result {
  std::vector<uint8_t> out;
  int status = ST_OK;
  uint32_t in_bytes = 0;
  uint32_t out_bytes = 0;
  uint32_t crc = 0;
};

Result compress(const Params& params, uint32_t job_in_len, const std::vector<Beat>& packet);
Result decompress(const Params& params, uint32_t job_in_len, uint32_t job_out_max,
                  const std::vector<Beat>& packet);

uint32_t crc32(const uint8_t* data, size_t size);

// ============================================================================
// Pieces for the unit benches
// ============================================================================

// Code lengths of one alphabet by the construction of the specification
std::vector<uint8_t> code_lengths(const std::vector<uint32_t>& counts, int limit);

// Canonical codes, bit-reversed for LSB-first packing
std::vector<uint16_t> canonical_codes(const std::vector<uint8_t>& lengths);

struct HeaderEntry {
  uint16_t value = 0;  // bits sent LSB first
  uint8_t bits = 0;
};

// What the tree builder hands the encoder for one block
struct BlockPlan {
  int btype = 1;                     // 0 stored, 1 fixed, 2 dynamic
  uint64_t stored_bits = 0;
  uint64_t fixed_bits = 0;
  uint64_t dynamic_bits = 0;
  std::vector<uint8_t> litlen_len;   // 286 entries, of the chosen Huffman type
                                     // (all four tables empty for stored)
  std::vector<uint16_t> litlen_code;
  std::vector<uint8_t> dist_len;     // 30 entries
  std::vector<uint16_t> dist_code;
  std::vector<HeaderEntry> header;   // dynamic only, after BTYPE
};

// counts: 286 literal/length counts (end of block included) and 30 distance
// counts; bit_pos: stream bit position of the block start modulo 8
BlockPlan plan_block(const std::vector<uint32_t>& litlen_counts,
                     const std::vector<uint32_t>& dist_counts, uint32_t bytes, int bit_pos);

// One parsed sequence: a literal run, then a match at distance. The last
// sequence of a block has match_length zero.
struct Sequence {
  uint32_t literals = 0;
  uint32_t match_length = 0;
  uint32_t distance = 0;
};

// One block of a compress job as the matcher, block buffer and tree builder
// see it
struct BlockTrace {
  uint32_t start = 0;
  uint32_t bytes = 0;
  bool final_block = false;
  uint64_t bit_start = 0;                // stream bit position of BFINAL
  std::vector<Sequence> sequences;
  std::vector<uint32_t> litlen_counts;   // 286, end of block counted once
  std::vector<uint32_t> dist_counts;     // 30
  BlockPlan plan;                        // empty tables for a stored block
};

// Every block of a well-formed compress job of these bytes
std::vector<BlockTrace> compress_blocks(const Params& params, const std::vector<uint8_t>& input);

// Decoder events in stream order, before the copy engine's checks: literal
// bytes and matches, and the decoder's own status at the end (never DISTANCE
// or OVERRUN).
struct DecodeEvent {
  bool is_match = false;
  uint8_t literal = 0;
  uint16_t length = 0;
  uint16_t distance = 0;
};

struct DecodeTrace {
  std::vector<DecodeEvent> events;
  int status = ST_OK;
  uint32_t in_bytes = 0;
};

DecodeTrace decode_events(const Params& params, uint32_t job_in_len,
                          const std::vector<Beat>& packet);

}  // namespace dfl

#endif
