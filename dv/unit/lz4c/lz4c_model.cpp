// ============================================================================
// lz4c_model.cpp : reference compressor for the window-parallel LZ4 parse
// ============================================================================

#include "lz4c_model.h"

#include <algorithm>

namespace {

struct TableEntry {
  bool     valid = false;
  uint32_t pos   = 0;
  uint32_t bytes = 0;
};

uint32_t word_at(const uint8_t *data, uint32_t pos) {
  return uint32_t(data[pos]) | (uint32_t(data[pos + 1]) << 8) |
         (uint32_t(data[pos + 2]) << 16) | (uint32_t(data[pos + 3]) << 24);
}

uint32_t ext_bytes(uint32_t n) { return n >= 15 ? (n - 15) / 255 + 1 : 0; }

void put_length(std::vector<uint8_t> &out, uint32_t n) {
  if (n < 15) return;
  n -= 15;
  while (n >= 255) {
    out.push_back(255);
    n -= 255;
  }
  out.push_back(uint8_t(n));
}

}  // namespace

uint32_t lz4c_seq_cost(const Lz4Seq &seq) {
  uint32_t cost = 1 + ext_bytes(seq.lit_len) + seq.lit_len;
  if (seq.match_len != 0) cost += 2 + ext_bytes(seq.match_len - 4);
  return cost;
}

Lz4Result lz4c_model(const uint8_t *data, uint32_t length, int hash_log) {
  Lz4Result result;
  const uint32_t depth = 1u << (hash_log - 3);
  std::vector<TableEntry> table(8 * depth);
  const uint32_t windows = length == 0 ? 1 : (length + 7) / 8;
  const int64_t  limit   = int64_t(length) - 5;
  uint32_t next = 0;

  for (uint32_t w = 0; w < windows; w++) {
    bool     bank_used[8] = {};
    bool     qualified[8] = {};
    uint32_t reference[8] = {};

    // Table step
    for (uint32_t i = 0; i < 8; i++) {
      const uint32_t p = 8 * w + i;
      if (uint64_t(p) + 12 > length) continue;
      const uint32_t x    = word_at(data, p);
      const uint32_t hash = uint32_t(x * 2654435761u) >> (32 - hash_log);
      const uint32_t bank = hash & 7;
      const uint32_t idx  = hash >> 3;
      if (bank_used[bank]) {
        result.dropped++;
        continue;
      }
      bank_used[bank] = true;
      TableEntry &entry = table[bank * depth + idx];
      if (entry.valid && entry.bytes == x) {
        qualified[i] = true;
        reference[i] = entry.pos;
      }
      entry.valid = true;
      entry.pos   = p;
      entry.bytes = x;
    }

    // Parse step
    if (next >= 8 * w + 8) continue;
    for (uint32_t i = 0; i < 8; i++) {
      const uint32_t p = 8 * w + i;
      if (p < next || !qualified[i]) continue;
      const uint32_t r = reference[i];
      uint32_t m = 0;
      while (int64_t(p) + m + 1 <= limit && data[p + m] == data[r + m]) m++;
      const uint32_t cap = std::min<uint32_t>(std::min<uint32_t>(8, p - next), r);
      uint32_t back = 0;
      while (back < cap && data[p - 1 - back] == data[r - 1 - back]) back++;
      if (back > 0) result.extended++;
      if (r < std::min<uint32_t>(8, p - next) && back == r) result.ref_limited++;
      Lz4Seq seq;
      seq.lit_len   = p - back - next;
      seq.match_len = m + back;
      seq.offset    = p - r;
      result.literals.insert(result.literals.end(), data + next, data + p - back);
      result.seqs.push_back(seq);
      next = p + m;
      break;
    }
  }

  Lz4Seq final_seq;
  final_seq.lit_len = length - next;
  final_seq.last    = true;
  result.literals.insert(result.literals.end(), data + next, data + length);
  result.seqs.push_back(final_seq);

  for (const Lz4Seq &seq : result.seqs) result.lz4_len += lz4c_seq_cost(seq);
  result.compressed = result.lz4_len < length;
  return result;
}

std::vector<uint8_t> lz4c_block(const std::vector<Lz4Seq> &seqs,
                                const std::vector<uint8_t> &literals) {
  std::vector<uint8_t> out;
  size_t lit_pos = 0;
  for (const Lz4Seq &seq : seqs) {
    const uint32_t match_code = seq.match_len >= 4 ? seq.match_len - 4 : 0;
    out.push_back(uint8_t((std::min<uint32_t>(seq.lit_len, 15) << 4) |
                          (seq.last ? 0 : std::min<uint32_t>(match_code, 15))));
    put_length(out, seq.lit_len);
    for (uint32_t k = 0; k < seq.lit_len && lit_pos < literals.size(); k++) {
      out.push_back(literals[lit_pos++]);
    }
    if (seq.last) break;
    out.push_back(uint8_t(seq.offset & 0xFF));
    out.push_back(uint8_t(seq.offset >> 8));
    put_length(out, match_code);
  }
  return out;
}
