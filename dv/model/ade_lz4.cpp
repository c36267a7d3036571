// ============================================================================
// ade_lz4.cpp : windowed LZ4 compressor and checked decoder
// ============================================================================

#include "ade_lz4.h"

#include <algorithm>

namespace ade {

namespace {

constexpr uint32_t kHashMult = 2654435761u;
constexpr int kBanks = 8;
constexpr size_t kWindow = 8;

uint32_t load_le32(const uint8_t* bytes) {
  return static_cast<uint32_t>(bytes[0]) | (static_cast<uint32_t>(bytes[1]) << 8) |
         (static_cast<uint32_t>(bytes[2]) << 16) | (static_cast<uint32_t>(bytes[3]) << 24);
}

void put_length(std::vector<uint8_t>& out, uint32_t value) {
  while (value >= 255) {
    out.push_back(255);
    value -= 255;
  }
  out.push_back(static_cast<uint8_t>(value));
}

struct TableEntry {
  bool valid = false;
  uint32_t position = 0;
  uint32_t bytes = 0;
};

}  // namespace

// ============================================================================
// Table and parse
// ============================================================================

std::vector<Lz4Sequence> lz4_parse(const uint8_t* data, size_t length, int hash_log,
                                   Lz4Stats* stats) {
  const size_t entries_per_bank = size_t{1} << (hash_log - 3);
  std::vector<TableEntry> table(kBanks * entries_per_bank);
  std::vector<int64_t> reference(length, -1);
  const size_t windows = (length + kWindow - 1) / kWindow;
  Lz4Stats local;

  // Lookup and insert
  for (size_t window = 0; window < windows; ++window) {
    bool bank_taken[kBanks] = {};
    for (size_t p = kWindow * window; p < kWindow * window + kWindow && p < length; ++p) {
      if (p + 12 > length) continue;
      ++local.eligible;
      const uint32_t word = load_le32(data + p);
      const uint32_t hash = (word * kHashMult) >> (32 - hash_log);
      const uint32_t bank = hash & 7u;
      const uint32_t index = hash >> 3;
      if (bank_taken[bank]) {
        ++local.dropped;
        continue;
      }
      bank_taken[bank] = true;
      TableEntry& entry = table[bank * entries_per_bank + index];
      if (entry.valid && entry.bytes == word) {
        reference[p] = entry.position;
        ++local.qualified;
      }
      entry.valid = true;
      entry.position = static_cast<uint32_t>(p);
      entry.bytes = word;
    }
  }

  // Parse
  std::vector<Lz4Sequence> sequences;
  size_t next = 0;
  for (size_t window = 0; window < windows; ++window) {
    const size_t base = kWindow * window;
    if (next >= base + kWindow) continue;
    for (size_t p = std::max(next, base); p < base + kWindow && p < length; ++p) {
      if (reference[p] < 0) continue;
      const size_t r = static_cast<size_t>(reference[p]);

      size_t forward = 0;
      while (p + forward + 1 <= length - 5 && data[p + forward] == data[r + forward]) ++forward;

      const size_t back_limit = std::min<size_t>({8, p - next, r});
      size_t back = 0;
      while (back < back_limit && data[p - 1 - back] == data[r - 1 - back]) ++back;

      Lz4Sequence sequence;
      sequence.literal_start = static_cast<uint32_t>(next);
      sequence.literal_length = static_cast<uint32_t>(p - back - next);
      sequence.match_length = static_cast<uint32_t>(forward + back);
      sequence.offset = static_cast<uint32_t>(p - r);
      sequences.push_back(sequence);
      next = p + forward;
      break;
    }
  }

  Lz4Sequence last;
  last.literal_start = static_cast<uint32_t>(next);
  last.literal_length = static_cast<uint32_t>(length - next);
  last.match_length = 0;
  last.offset = 0;
  sequences.push_back(last);

  if (stats != nullptr) *stats = local;
  return sequences;
}

// ============================================================================
// Block format
// ============================================================================

std::vector<uint8_t> lz4_encode(const uint8_t* data, const std::vector<Lz4Sequence>& sequences) {
  std::vector<uint8_t> out;
  for (const Lz4Sequence& sequence : sequences) {
    const uint32_t literal_length = sequence.literal_length;
    const bool has_match = sequence.match_length != 0;
    const uint32_t match_code = has_match ? sequence.match_length - 4 : 0;
    const uint8_t token = static_cast<uint8_t>((std::min<uint32_t>(literal_length, 15) << 4) |
                                               std::min<uint32_t>(match_code, 15));
    out.push_back(token);
    if (literal_length >= 15) put_length(out, literal_length - 15);
    out.insert(out.end(), data + sequence.literal_start,
               data + sequence.literal_start + literal_length);
    if (!has_match) continue;
    out.push_back(static_cast<uint8_t>(sequence.offset & 0xff));
    out.push_back(static_cast<uint8_t>(sequence.offset >> 8));
    if (match_code >= 15) put_length(out, match_code - 15);
  }
  return out;
}

// ============================================================================
// Checked decoder
// ============================================================================

DecodeResult lz4_decode_checked(const uint8_t* payload, size_t stored_length, size_t plain_length,
                                size_t max_record) {
  DecodeResult result;
  std::vector<uint8_t>& out = result.output;
  const size_t saturate = max_record + 1;
  size_t in = 0;

  auto fail = [&](size_t checked, size_t with_literals) {
    result.status = DecodeStatus::kLz4Error;
    result.prefix_checked = checked;
    result.prefix_literals = with_literals;
    out.resize(with_literals);
    return result;
  };

  // Length nibble plus extension bytes, false on a read past the payload or saturation
  auto read_length = [&](size_t nibble, size_t& length) {
    length = nibble;
    if (nibble != 15) return true;
    uint8_t extension = 255;
    while (extension == 255) {
      if (in >= stored_length) return false;
      extension = payload[in++];
      length = std::min(saturate, length + extension);
    }
    return length < saturate;
  };

  for (;;) {
    const size_t start = out.size();

    // Token and literal length
    if (in >= stored_length) return fail(start, start);
    const uint8_t token = payload[in++];
    size_t literal_length = 0;
    if (!read_length(token >> 4, literal_length)) return fail(start, start);
    if (literal_length > stored_length - in) return fail(start, start);
    if (out.size() + literal_length > plain_length) return fail(start, start);

    // Literals
    out.insert(out.end(), payload + in, payload + in + literal_length);
    in += literal_length;
    if (out.size() == plain_length) return result;

    // Offset
    if (stored_length - in < 2) return fail(start, out.size());
    const size_t offset = payload[in] | (static_cast<size_t>(payload[in + 1]) << 8);
    in += 2;
    if (offset == 0 || offset > out.size()) return fail(start, out.size());

    // Match
    size_t match_length = 0;
    if (!read_length(token & 15, match_length)) return fail(start, out.size());
    match_length += 4;
    if (match_length >= saturate) return fail(start, out.size());
    if (out.size() + match_length > plain_length) return fail(start, out.size());
    const size_t from = out.size() - offset;
    for (size_t i = 0; i < match_length; ++i) out.push_back(out[from + i]);
  }
}

}  // namespace ade
