// ============================================================================
// lz4c_model.h : reference compressor for the window-parallel LZ4 parse
// ============================================================================

#ifndef LZ4C_MODEL_H
#define LZ4C_MODEL_H

#include <cstdint>
#include <vector>

struct Lz4Seq {
  uint32_t lit_len   = 0;
  uint32_t match_len = 0;
  uint32_t offset    = 0;
  bool     last      = false;

  bool operator==(const Lz4Seq &other) const {
    return lit_len == other.lit_len && match_len == other.match_len &&
           offset == other.offset && last == other.last;
  }
};

struct Lz4Result {
  std::vector<Lz4Seq>  seqs;
  std::vector<uint8_t> literals;
  uint32_t             lz4_len     = 0;
  bool                 compressed  = false;
  uint32_t             dropped     = 0;  // positions that lost a bank
  uint32_t             extended    = 0;  // matches grown backwards
  uint32_t             ref_limited = 0;  // extensions stopped by the record start
};

// Compresses P[0..L-1] with a table of 2^hash_log entries in eight banks.
Lz4Result lz4c_model(const uint8_t *data, uint32_t length, int hash_log);

// Cost in bytes of one sequence in LZ4 block format.
uint32_t lz4c_seq_cost(const Lz4Seq &seq);

// Standard LZ4 block bytes for a sequence list and its literals.
std::vector<uint8_t> lz4c_block(const std::vector<Lz4Seq> &seqs,
                                const std::vector<uint8_t> &literals);

#endif
