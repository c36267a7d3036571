// ============================================================================
// ade_dfl_model.cpp : DEFLATE engine reference model
// ============================================================================

#include "ade_dfl_model.h"

#include <algorithm>
#include <array>
#include <functional>

namespace dfl {

namespace {

// ============================================================================
// RFC 1951 tables
// ============================================================================

const uint16_t kLengthBase[29] = {3,  4,  5,  6,  7,  8,  9,  10, 11,  13,  15,  17,  19,  23, 27,
                                  31, 35, 43, 51, 59, 67, 83, 99, 115, 131, 163, 195, 227, 258};
const uint8_t kLengthExtra[29] = {0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2,
                                  2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5, 5, 0};

const uint16_t kDistBase[30] = {1,    2,    3,    4,    5,    7,     9,     13,    17,  25,
                                33,   49,   65,   97,   129,  193,   257,   385,   513, 769,
                                1025, 1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577};
const uint8_t kDistExtra[30] = {0, 0, 0, 0, 1, 1, 2, 2,  3,  3,  4,  4,  5,  5,  6,
                                6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11, 12, 12, 13, 13};

const uint8_t kClenOrder[19] = {16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15};

const int kLitlenSyms = 286;
const int kDistSyms = 30;
const int kClenSyms = 19;
const int kEob = 256;
const uint32_t kMaxLen = (1u << 24) - 1;

int length_symbol(int length) {
  if (length == 258) return 285;
  int index = 0;
  while (index < 27 && kLengthBase[index + 1] <= length) ++index;
  return 257 + index;
}

int dist_symbol(int distance) {
  int index = 0;
  while (index < 29 && kDistBase[index + 1] <= distance) ++index;
  return index;
}

std::vector<uint8_t> fixed_litlen_lengths(int count) {
  std::vector<uint8_t> lengths(count);
  for (int sym = 0; sym < count; ++sym) {
    lengths[sym] = sym < 144 ? 8 : sym < 256 ? 9 : sym < 280 ? 7 : 8;
  }
  return lengths;
}

// ============================================================================
// CRC-32
// ============================================================================

std::array<uint32_t, 256> make_crc_table() {
  std::array<uint32_t, 256> table{};
  for (uint32_t n = 0; n < 256; ++n) {
    uint32_t c = n;
    for (int k = 0; k < 8; ++k) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
    table[n] = c;
  }
  return table;
}

const std::array<uint32_t, 256> kCrcTable = make_crc_table();

// ============================================================================
// Input framing
// ============================================================================

struct Intake {
  std::vector<uint8_t> before;  // bytes of the beats before the faulty beat
  std::vector<uint8_t> usable;  // bytes a decompress job decodes
  bool faulty = false;
  uint32_t fault_offset = 0;    // job offset of the faulty beat's first byte
  uint32_t in_bytes = 0;
};

int keep_bytes(uint8_t keep) {
  int count = 0;
  while (count < 8 && (keep >> count) & 1) ++count;
  return count;
}

bool keep_contiguous(uint8_t keep) { return keep != 0 && (keep & (keep + 1)) == 0; }

void append_beat(std::vector<uint8_t>& bytes, const Beat& beat, int count) {
  for (int i = 0; i < count; ++i) bytes.push_back(static_cast<uint8_t>(beat.data >> (8 * i)));
}

// The packet runs up to its first beat with tlast, or to the end of the vector
Intake take_packet(uint32_t job_in_len, const std::vector<Beat>& packet) {
  Intake intake;
  uint64_t keep_total = 0;
  size_t end = packet.size();
  for (size_t i = 0; i < packet.size(); ++i) {
    keep_total += __builtin_popcount(packet[i].keep);
    if (packet[i].last) {
      end = i + 1;
      break;
    }
  }
  intake.in_bytes = static_cast<uint32_t>(std::min<uint64_t>(keep_total, kMaxLen));

  uint32_t remaining = job_in_len;
  for (size_t i = 0; i < end; ++i) {
    const Beat& beat = packet[i];
    const uint32_t offset = job_in_len - remaining;

    // Empty job
    if (remaining == 0) {
      if (i == 0 && beat.keep == 0 && beat.last) return intake;
      intake.faulty = true;
      intake.fault_offset = offset;
      return intake;
    }

    const int count = __builtin_popcount(beat.keep);
    bool fault = false;
    bool used = true;
    if (!keep_contiguous(beat.keep) || static_cast<uint32_t>(count) > remaining) {
      fault = true;
      used = false;
    } else if (static_cast<uint32_t>(count) < remaining) {
      if (beat.last) {
        fault = true;
      } else if (count != 8) {
        fault = true;
        used = false;
      }
    } else if (!beat.last) {
      fault = true;
    }

    if (fault) {
      intake.faulty = true;
      intake.fault_offset = offset;
      intake.usable = intake.before;
      if (used) append_beat(intake.usable, beat, keep_bytes(beat.keep));
      return intake;
    }

    append_beat(intake.before, beat, count);
    remaining -= count;
    if (remaining == 0) break;
  }

  // A packet vector cut short without tlast is treated as an early end
  if (remaining != 0 && !intake.faulty) {
    intake.faulty = true;
    intake.fault_offset = job_in_len - remaining;
  }
  intake.usable = intake.before;
  return intake;
}

// ============================================================================
// Bit packing
// ============================================================================

class BitWriter {
 public:
  void put(uint32_t value, int bits) {
    accumulator_ |= static_cast<uint64_t>(value & ((1u << bits) - 1)) << pending_;
    pending_ += bits;
    bit_count_ += bits;
    while (pending_ >= 8) {
      bytes_.push_back(static_cast<uint8_t>(accumulator_));
      accumulator_ >>= 8;
      pending_ -= 8;
    }
  }

  void align() {
    if (pending_ > 0) put(0, 8 - pending_);
  }

  uint64_t bit_count() const { return bit_count_; }

  // Only whole bytes, so a partial last byte is left out
  const std::vector<uint8_t>& whole_bytes() const { return bytes_; }

 private:
  std::vector<uint8_t> bytes_;
  uint64_t accumulator_ = 0;
  int pending_ = 0;
  uint64_t bit_count_ = 0;
};

// ============================================================================
// Hash table and parse
// ============================================================================

struct HashEntry {
  bool valid = false;
  uint16_t position = 0;
  uint32_t bytes = 0;
};

class Matcher {
 public:
  Matcher(const Params& params, const std::vector<uint8_t>& input)
      : params_(params),
        input_(input),
        banks_(8, std::vector<HashEntry>(size_t{1} << (params.hash_log - 3))),
        dist_max_((1u << params.def_window_log) - 256) {}

  std::vector<Sequence> parse_block(uint32_t start, uint32_t end) {
    std::vector<Sequence> sequences;
    uint32_t next = start;
    for (uint32_t window = start; window < end; window += 8) {
      uint32_t qualified[8];
      uint32_t distances[8];
      int found = look_up_window(window, end, qualified, distances);

      if (next >= window + 8) continue;
      for (int k = 0; k < found; ++k) {
        const uint32_t p = qualified[k];
        if (p < next) continue;
        const uint32_t d = distances[k];

        uint32_t forward = 0;
        while (p + forward < end && input_[p + forward] == input_[p - d + forward]) ++forward;

        const uint32_t back_limit = std::min({8u, p - next, p - start, p - d});
        uint32_t back = 0;
        while (back < back_limit && input_[p - 1 - back] == input_[p - d - 1 - back]) ++back;

        sequences.push_back({p - back - next, forward + back, d});
        next = p + forward;
        break;
      }
    }
    sequences.push_back({end - next, 0, 0});
    return sequences;
  }

 private:
  uint32_t word_at(uint32_t p) const {
    return input_[p] | input_[p + 1] << 8 | input_[p + 2] << 16 | static_cast<uint32_t>(input_[p + 3]) << 24;
  }

  // Bank winners read and write the table; returns the qualified positions in order
  int look_up_window(uint32_t window, uint32_t end, uint32_t* qualified, uint32_t* distances) {
    int found = 0;
    bool taken[8] = {};
    for (uint32_t p = window; p < window + 8 && p + 4 <= end; ++p) {
      const uint32_t word = word_at(p);
      const uint32_t hash = (word * 2654435761u) >> (32 - params_.hash_log);
      const uint32_t bank = hash & 7;
      if (taken[bank]) continue;
      taken[bank] = true;

      HashEntry& entry = banks_[bank][hash >> 3];
      const HashEntry seen = entry;
      entry.valid = true;
      entry.position = static_cast<uint16_t>(p);
      entry.bytes = word;

      if (!seen.valid || seen.bytes != word) continue;
      const uint32_t d = static_cast<uint16_t>(p - seen.position);
      if (d < 1 || d > std::min(p, dist_max_)) continue;
      if (word_at(p - d) != word) continue;
      qualified[found] = p;
      distances[found] = d;
      ++found;
    }
    return found;
  }

  const Params& params_;
  const std::vector<uint8_t>& input_;
  std::vector<std::vector<HashEntry>> banks_;
  uint32_t dist_max_;
};

// Match pieces of 3 to 258 bytes
template <typename Visit>
void split_match(uint32_t length, Visit visit) {
  uint32_t remaining = length;
  while (remaining > 258) {
    const uint32_t piece = remaining - 258 >= 3 ? 258 : remaining - 3;
    visit(piece);
    remaining -= piece;
  }
  visit(remaining);
}

// ============================================================================
// Code construction
// ============================================================================

struct Run {
  int symbol;
  int extra_bits;
  int extra_value;
};

std::vector<Run> run_length_code(const std::vector<uint8_t>& lengths) {
  std::vector<Run> runs;
  size_t i = 0;
  while (i < lengths.size()) {
    const uint8_t value = lengths[i];
    size_t run = 1;
    while (i + run < lengths.size() && lengths[i + run] == value) ++run;
    i += run;

    if (value == 0) {
      size_t left = run;
      while (left >= 11) {
        const size_t take = std::min<size_t>(left, 138);
        runs.push_back({18, 7, static_cast<int>(take - 11)});
        left -= take;
      }
      if (left >= 3) {
        runs.push_back({17, 3, static_cast<int>(left - 3)});
        left = 0;
      }
      for (; left > 0; --left) runs.push_back({0, 0, 0});
    } else {
      runs.push_back({value, 0, 0});
      size_t left = run - 1;
      while (left >= 3) {
        const size_t take = std::min<size_t>(left, 6);
        runs.push_back({16, 2, static_cast<int>(take - 3)});
        left -= take;
      }
      for (; left > 0; --left) runs.push_back({value, 0, 0});
    }
  }
  return runs;
}

uint16_t reverse_bits(uint32_t code, int bits) {
  uint32_t reversed = 0;
  for (int i = 0; i < bits; ++i) reversed |= ((code >> i) & 1) << (bits - 1 - i);
  return static_cast<uint16_t>(reversed);
}

// Huffman bits of one block with the given code lengths, extra bits included
uint64_t symbol_bits(const std::vector<uint32_t>& litlen_counts, const std::vector<uint32_t>& dist_counts,
                     const std::vector<uint8_t>& litlen_len, const std::vector<uint8_t>& dist_len) {
  uint64_t bits = 0;
  for (int sym = 0; sym < kLitlenSyms; ++sym) {
    const int extra = sym > 256 ? kLengthExtra[sym - 257] : 0;
    bits += static_cast<uint64_t>(litlen_counts[sym]) * (litlen_len[sym] + extra);
  }
  for (int sym = 0; sym < kDistSyms; ++sym) {
    bits += static_cast<uint64_t>(dist_counts[sym]) * (dist_len[sym] + kDistExtra[sym]);
  }
  return bits;
}

// ============================================================================
// Block coding
// ============================================================================

struct BlockSymbols {
  std::vector<uint32_t> litlen_counts = std::vector<uint32_t>(kLitlenSyms, 0);
  std::vector<uint32_t> dist_counts = std::vector<uint32_t>(kDistSyms, 0);
};

BlockSymbols count_symbols(const std::vector<Sequence>& sequences, const std::vector<uint8_t>& input,
                           uint32_t start) {
  BlockSymbols symbols;
  uint32_t offset = start;
  for (const Sequence& seq : sequences) {
    for (uint32_t i = 0; i < seq.literals; ++i) ++symbols.litlen_counts[input[offset + i]];
    offset += seq.literals;
    if (seq.match_length == 0) continue;
    split_match(seq.match_length, [&](uint32_t piece) {
      ++symbols.litlen_counts[length_symbol(piece)];
      ++symbols.dist_counts[dist_symbol(seq.distance)];
    });
    offset += seq.match_length;
  }
  symbols.litlen_counts[kEob] = 1;
  return symbols;
}

void put_code(BitWriter& writer, const std::vector<uint16_t>& codes, const std::vector<uint8_t>& lengths,
              int sym) {
  writer.put(codes[sym], lengths[sym]);
}

void encode_block(BitWriter& writer, const BlockPlan& plan, bool final_block,
                  const std::vector<Sequence>& sequences, const std::vector<uint8_t>& input, uint32_t start,
                  uint32_t end) {
  writer.put(final_block ? 1 : 0, 1);
  writer.put(static_cast<uint32_t>(plan.btype), 2);

  // Stored
  if (plan.btype == 0) {
    const uint32_t bytes = end - start;
    writer.align();
    writer.put(bytes, 16);
    writer.put(~bytes & 0xFFFF, 16);
    for (uint32_t i = start; i < end; ++i) writer.put(input[i], 8);
    return;
  }

  for (const HeaderEntry& entry : plan.header) writer.put(entry.value, entry.bits);

  // Sequences
  uint32_t offset = start;
  for (const Sequence& seq : sequences) {
    for (uint32_t i = 0; i < seq.literals; ++i) {
      put_code(writer, plan.litlen_code, plan.litlen_len, input[offset + i]);
    }
    offset += seq.literals;
    if (seq.match_length == 0) continue;
    const int dsym = dist_symbol(seq.distance);
    split_match(seq.match_length, [&](uint32_t piece) {
      const int lsym = length_symbol(piece);
      put_code(writer, plan.litlen_code, plan.litlen_len, lsym);
      if (lsym != 285) writer.put(piece - kLengthBase[lsym - 257], kLengthExtra[lsym - 257]);
      put_code(writer, plan.dist_code, plan.dist_len, dsym);
      writer.put(seq.distance - kDistBase[dsym], kDistExtra[dsym]);
    });
    offset += seq.match_length;
  }
  put_code(writer, plan.litlen_code, plan.litlen_len, kEob);
}

// ============================================================================
// Decoding
// ============================================================================

// Binary trie of a prefix code; node 0 is the root
class PrefixCode {
 public:
  void build(const std::vector<uint8_t>& lengths) {
    nodes_.assign(1, Node{});
    const std::vector<uint16_t> codes = canonical_codes(lengths);
    for (size_t sym = 0; sym < lengths.size(); ++sym) {
      if (lengths[sym] == 0) continue;
      int node = 0;
      for (int i = 0; i < lengths[sym]; ++i) {
        const int bit = (codes[sym] >> i) & 1;
        if (nodes_[node].child[bit] < 0) {
          nodes_[node].child[bit] = static_cast<int>(nodes_.size());
          nodes_.push_back(Node{});
        }
        node = nodes_[node].child[bit];
      }
      nodes_[node].symbol = static_cast<int>(sym);
    }
  }

  int root() const { return 0; }
  int child(int node, int bit) const { return nodes_[node].child[bit]; }
  int symbol(int node) const { return nodes_[node].symbol; }

 private:
  struct Node {
    int child[2] = {-1, -1};
    int symbol = -1;
  };
  std::vector<Node> nodes_;
};

// Result of reading one field or code
enum Read { READ_OK, READ_SHORT, READ_NO_CODE };

// Kraft balance in units of 2^-15: above zero incomplete, below zero over-subscribed
int64_t code_balance(const uint8_t* lengths, int count) {
  int64_t left = int64_t{1} << 15;
  for (int i = 0; i < count; ++i) {
    if (lengths[i] > 0) left -= int64_t{1} << (15 - lengths[i]);
  }
  return left;
}

class Decoder {
 public:
  // The sink returns false to stop decoding
  using Sink = std::function<bool(const DecodeEvent&)>;

  Decoder(const std::vector<uint8_t>& input, bool faulty, Sink sink)
      : input_(input), faulty_(faulty), sink_(std::move(sink)) {}

  int run() {
    bool final_block = false;
    while (!final_block) {
      uint32_t header = 0;
      if (!bits(3, header)) return short_status();
      final_block = header & 1;
      const uint32_t btype = header >> 1;

      int status = ST_OK;
      if (btype == 0) {
        status = stored_block();
      } else if (btype == 1) {
        litlen_.build(fixed_litlen_lengths(288));
        dist_.build(std::vector<uint8_t>(32, 5));
        status = huffman_block();
      } else if (btype == 2) {
        status = dynamic_header();
        if (status == ST_OK) status = huffman_block();
      } else {
        status = ST_BLOCK_TYPE;
      }
      if (status != ST_OK) return status;
    }

    const uint64_t end_byte = (position_ + 7) / 8;
    if (input_.size() > end_byte) return ST_TRAILING;
    return faulty_ ? ST_FRAMING : ST_OK;
  }

  bool stopped() const { return stopped_; }

 private:
  int short_status() const { return faulty_ ? ST_FRAMING : ST_TRUNCATED; }

  bool available(uint64_t count) const { return position_ + count <= input_.size() * 8; }

  // Reads count bits LSB first without consuming them
  uint32_t peek(uint64_t at, int count) const {
    uint32_t value = 0;
    for (int i = 0; i < count; ++i) {
      const uint64_t bit = at + i;
      value |= static_cast<uint32_t>((input_[bit / 8] >> (bit % 8)) & 1) << i;
    }
    return value;
  }

  bool bits(int count, uint32_t& value) {
    if (!available(count)) return false;
    value = peek(position_, count);
    position_ += count;
    return true;
  }

  // Walks the code from bit position at; leaves at past the code
  Read code(const PrefixCode& tree, uint64_t& at, int& symbol) const {
    int node = tree.root();
    while (tree.symbol(node) < 0) {
      if (tree.child(node, 0) < 0 && tree.child(node, 1) < 0) return READ_NO_CODE;
      if (at >= input_.size() * 8) return READ_SHORT;
      const int bit = (input_[at / 8] >> (at % 8)) & 1;
      node = tree.child(node, bit);
      ++at;
      if (node < 0) return READ_NO_CODE;
    }
    symbol = tree.symbol(node);
    return READ_OK;
  }

  bool emit(const DecodeEvent& event) {
    if (!sink_(event)) {
      stopped_ = true;
      return false;
    }
    return true;
  }

  // Stored block
  int stored_block() {
    position_ = (position_ + 7) / 8 * 8;
    uint32_t length = 0;
    uint32_t complement = 0;
    if (!bits(16, length) || !bits(16, complement)) return short_status();
    if ((length ^ 0xFFFF) != complement) return ST_STORED;
    for (uint32_t i = 0; i < length; ++i) {
      uint32_t byte = 0;
      if (!bits(8, byte)) return short_status();
      DecodeEvent event;
      event.literal = static_cast<uint8_t>(byte);
      if (!emit(event)) return ST_OK;
    }
    return ST_OK;
  }

  // Dynamic header
  int dynamic_header() {
    uint32_t counts = 0;
    if (!bits(14, counts)) return short_status();
    const int hlit = 257 + (counts & 31);
    const int hdist = 1 + ((counts >> 5) & 31);
    const int hclen = 4 + (counts >> 10);
    if (hlit > 286 || hdist > 30) return ST_HEADER;

    std::vector<uint8_t> clen_lengths(kClenSyms, 0);
    for (int i = 0; i < hclen; ++i) {
      uint32_t value = 0;
      if (!bits(3, value)) return short_status();
      clen_lengths[kClenOrder[i]] = static_cast<uint8_t>(value);
    }
    if (code_balance(clen_lengths.data(), kClenSyms) != 0) return ST_HEADER;
    PrefixCode clen;
    clen.build(clen_lengths);

    // Code lengths of both alphabets
    const int total = hlit + hdist;
    std::vector<uint8_t> lengths;
    while (static_cast<int>(lengths.size()) < total) {
      uint64_t at = position_;
      int symbol = 0;
      const Read read = code(clen, at, symbol);
      if (read == READ_SHORT) return short_status();
      if (read == READ_NO_CODE) return ST_SYMBOL;

      int extra_bits = 0;
      int base = 0;
      if (symbol == 16) {
        extra_bits = 2;
        base = 3;
      } else if (symbol == 17) {
        extra_bits = 3;
        base = 3;
      } else if (symbol == 18) {
        extra_bits = 7;
        base = 11;
      }
      if (!available(at - position_ + extra_bits)) return short_status();
      const int repeat = base + static_cast<int>(peek(at, extra_bits));
      position_ = at + extra_bits;

      if (symbol < 16) {
        lengths.push_back(static_cast<uint8_t>(symbol));
        continue;
      }
      if (symbol == 16 && lengths.empty()) return ST_HEADER;
      if (static_cast<int>(lengths.size()) + repeat > total) return ST_HEADER;
      const uint8_t value = symbol == 16 ? lengths.back() : 0;
      lengths.insert(lengths.end(), repeat, value);
    }

    // Both codes once every length is read
    if (lengths[kEob] == 0) return ST_HEADER;
    if (!code_accepted(lengths.data(), hlit, false)) return ST_HEADER;
    if (!code_accepted(lengths.data() + hlit, hdist, true)) return ST_HEADER;

    litlen_.build(std::vector<uint8_t>(lengths.begin(), lengths.begin() + hlit));
    dist_.build(std::vector<uint8_t>(lengths.begin() + hlit, lengths.end()));
    return ST_OK;
  }

  static bool code_accepted(const uint8_t* lengths, int count, bool empty_allowed) {
    int used = 0;
    int longest = 0;
    for (int i = 0; i < count; ++i) {
      if (lengths[i] == 0) continue;
      ++used;
      longest = std::max<int>(longest, lengths[i]);
    }
    if (used == 0) return empty_allowed;
    const int64_t balance = code_balance(lengths, count);
    if (balance < 0) return false;
    if (balance > 0 && (used > 1 || longest > 1)) return false;
    return true;
  }

  // Symbols of a fixed or dynamic block
  int huffman_block() {
    while (true) {
      uint64_t at = position_;
      int symbol = 0;
      Read read = code(litlen_, at, symbol);
      if (read == READ_SHORT) return short_status();
      if (read == READ_NO_CODE || symbol > 285) return ST_SYMBOL;

      if (symbol < 256) {
        position_ = at;
        DecodeEvent event;
        event.literal = static_cast<uint8_t>(symbol);
        if (!emit(event)) return ST_OK;
        continue;
      }
      if (symbol == kEob) {
        position_ = at;
        return ST_OK;
      }

      // Length and distance as one match symbol
      const int index = symbol - 257;
      if (at + kLengthExtra[index] > input_.size() * 8) return short_status();
      const uint32_t length = kLengthBase[index] + peek(at, kLengthExtra[index]);
      at += kLengthExtra[index];

      int dsym = 0;
      read = code(dist_, at, dsym);
      if (read == READ_SHORT) return short_status();
      if (read == READ_NO_CODE || dsym > 29) return ST_SYMBOL;
      if (at + kDistExtra[dsym] > input_.size() * 8) return short_status();
      const uint32_t distance = kDistBase[dsym] + peek(at, kDistExtra[dsym]);
      position_ = at + kDistExtra[dsym];

      DecodeEvent event;
      event.is_match = true;
      event.length = static_cast<uint16_t>(length);
      event.distance = static_cast<uint16_t>(distance);
      if (!emit(event)) return ST_OK;
    }
  }

  const std::vector<uint8_t>& input_;
  bool faulty_;
  Sink sink_;
  uint64_t position_ = 0;
  bool stopped_ = false;
  PrefixCode litlen_;
  PrefixCode dist_;
};

}  // namespace

// ============================================================================
// Names and packets
// ============================================================================

const char* status_name(int status) {
  static const char* const names[] = {"OK",       "LENGTH",   "FRAMING", "BLOCK_TYPE",
                                      "STORED",   "HEADER",   "SYMBOL",  "DISTANCE",
                                      "OVERRUN",  "TRUNCATED", "TRAILING"};
  if (status < 0 || status > 10) return "UNKNOWN";
  return names[status];
}

std::vector<Beat> make_packet(const std::vector<uint8_t>& bytes) {
  std::vector<Beat> packet;
  for (size_t offset = 0; offset < bytes.size(); offset += 8) {
    Beat beat;
    const size_t count = std::min<size_t>(8, bytes.size() - offset);
    for (size_t i = 0; i < count; ++i) beat.data |= static_cast<uint64_t>(bytes[offset + i]) << (8 * i);
    beat.keep = static_cast<uint8_t>((1u << count) - 1);
    beat.last = offset + count == bytes.size();
    packet.push_back(beat);
  }
  if (packet.empty()) {
    Beat beat;
    beat.last = true;
    packet.push_back(beat);
  }
  return packet;
}

uint32_t crc32(const uint8_t* data, size_t size) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < size; ++i) crc = kCrcTable[(crc ^ data[i]) & 0xFF] ^ (crc >> 8);
  return crc ^ 0xFFFFFFFFu;
}

// ============================================================================
// Code construction
// ============================================================================

std::vector<uint8_t> code_lengths(const std::vector<uint32_t>& counts, int limit) {
  const int n = static_cast<int>(counts.size());
  std::vector<uint8_t> lengths(n, 0);

  // Fewer than two used symbols
  std::vector<int> sorted;
  for (int sym = 0; sym < n; ++sym) {
    if (counts[sym] > 0) sorted.push_back(sym);
  }
  if (sorted.size() < 2) {
    const int used = sorted.empty() ? 0 : sorted[0];
    const int other = used == 0 ? 1 : 0;
    lengths[used] = 1;
    lengths[other] = 1;
    return lengths;
  }
  std::stable_sort(sorted.begin(), sorted.end(), [&](int a, int b) { return counts[a] < counts[b]; });

  // Two-queue Huffman tree; nodes are numbered after the leaves
  const int leaves = static_cast<int>(sorted.size());
  std::vector<uint64_t> weight(2 * leaves - 1);
  std::vector<int> parent(2 * leaves - 1, -1);
  for (int i = 0; i < leaves; ++i) weight[i] = counts[sorted[i]];
  int leaf_head = 0;
  int node_head = leaves;
  int node_tail = leaves;
  auto take = [&]() {
    const bool leaf_ready = leaf_head < leaves;
    const bool node_ready = node_head < node_tail;
    if (leaf_ready && (!node_ready || weight[leaf_head] <= weight[node_head])) return leaf_head++;
    return node_head++;
  };
  while (node_tail < 2 * leaves - 1) {
    const int first = take();
    const int second = take();
    weight[node_tail] = weight[first] + weight[second];
    parent[first] = node_tail;
    parent[second] = node_tail;
    ++node_tail;
  }

  // Depths and the length limit
  std::vector<int> depth(2 * leaves - 1, 0);
  for (int i = 2 * leaves - 3; i >= 0; --i) depth[i] = depth[parent[i]] + 1;
  std::vector<int> bl_count(limit + 1, 0);
  int overflow = 0;
  for (int i = 0; i < leaves; ++i) {
    if (depth[i] > limit) {
      ++bl_count[limit];
      ++overflow;
    } else {
      ++bl_count[depth[i]];
    }
  }
  for (int i = leaves; i < 2 * leaves - 1; ++i) {
    if (depth[i] > limit) ++overflow;
  }
  while (overflow > 0) {
    int k = limit - 1;
    while (bl_count[k] == 0) --k;
    --bl_count[k];
    bl_count[k + 1] += 2;
    --bl_count[limit];
    overflow -= 2;
  }

  // Longest lengths to the rarest symbols
  int index = 0;
  for (int length = limit; length >= 1; --length) {
    for (int i = 0; i < bl_count[length]; ++i) lengths[sorted[index++]] = static_cast<uint8_t>(length);
  }
  return lengths;
}

std::vector<uint16_t> canonical_codes(const std::vector<uint8_t>& lengths) {
  int longest = 0;
  for (uint8_t length : lengths) longest = std::max<int>(longest, length);
  std::vector<uint32_t> bl_count(longest + 2, 0);
  for (uint8_t length : lengths) {
    if (length > 0) ++bl_count[length];
  }
  std::vector<uint32_t> next_code(longest + 2, 0);
  uint32_t code = 0;
  for (int bits = 1; bits <= longest; ++bits) {
    code = (code + bl_count[bits - 1]) << 1;
    next_code[bits] = code;
  }
  std::vector<uint16_t> codes(lengths.size(), 0);
  for (size_t sym = 0; sym < lengths.size(); ++sym) {
    if (lengths[sym] == 0) continue;
    codes[sym] = reverse_bits(next_code[lengths[sym]]++, lengths[sym]);
  }
  return codes;
}

// ============================================================================
// Block plan
// ============================================================================

BlockPlan plan_block(const std::vector<uint32_t>& litlen_counts, const std::vector<uint32_t>& dist_counts,
                     uint32_t bytes, int bit_pos) {
  BlockPlan plan;

  // Stored and fixed sizes
  plan.stored_bits = 3 + (8 - (bit_pos + 3) % 8) % 8 + 32 + 8 * static_cast<uint64_t>(bytes);
  const std::vector<uint8_t> fixed_litlen = fixed_litlen_lengths(kLitlenSyms);
  const std::vector<uint8_t> fixed_dist(kDistSyms, 5);
  plan.fixed_bits = 3 + symbol_bits(litlen_counts, dist_counts, fixed_litlen, fixed_dist);

  // Dynamic codes
  const std::vector<uint8_t> litlen_len = code_lengths(litlen_counts, 15);
  const std::vector<uint8_t> dist_len = code_lengths(dist_counts, 15);
  int hlit = 257;
  for (int sym = 0; sym < kLitlenSyms; ++sym) {
    if (litlen_len[sym] > 0) hlit = std::max(hlit, sym + 1);
  }
  int hdist = 1;
  for (int sym = 0; sym < kDistSyms; ++sym) {
    if (dist_len[sym] > 0) hdist = std::max(hdist, sym + 1);
  }

  // Run-length coded lengths and the code-length code
  std::vector<uint8_t> sequence(litlen_len.begin(), litlen_len.begin() + hlit);
  sequence.insert(sequence.end(), dist_len.begin(), dist_len.begin() + hdist);
  const std::vector<Run> runs = run_length_code(sequence);
  std::vector<uint32_t> clen_counts(kClenSyms, 0);
  for (const Run& run : runs) ++clen_counts[run.symbol];
  const std::vector<uint8_t> clen_len = code_lengths(clen_counts, 7);
  const std::vector<uint16_t> clen_code = canonical_codes(clen_len);
  int hclen = 4;
  for (int i = 0; i < kClenSyms; ++i) {
    if (clen_len[kClenOrder[i]] > 0) hclen = std::max(hclen, i + 1);
  }

  uint64_t header_bits = 14 + 3 * static_cast<uint64_t>(hclen);
  for (const Run& run : runs) header_bits += clen_len[run.symbol] + run.extra_bits;
  plan.dynamic_bits = 3 + header_bits + symbol_bits(litlen_counts, dist_counts, litlen_len, dist_len);

  // Choice, ties to the simpler type
  if (plan.stored_bits <= plan.fixed_bits && plan.stored_bits <= plan.dynamic_bits) {
    plan.btype = 0;
    return plan;
  }
  if (plan.fixed_bits <= plan.dynamic_bits) {
    plan.btype = 1;
    plan.litlen_len = fixed_litlen;
    plan.dist_len = fixed_dist;
  } else {
    plan.btype = 2;
    plan.litlen_len = litlen_len;
    plan.dist_len = dist_len;
    plan.header.push_back({static_cast<uint16_t>((hlit - 257) | (hdist - 1) << 5 | (hclen - 4) << 10), 14});
    for (int i = 0; i < hclen; ++i) plan.header.push_back({clen_len[kClenOrder[i]], 3});
    for (const Run& run : runs) {
      const int code_bits = clen_len[run.symbol];
      plan.header.push_back({static_cast<uint16_t>(clen_code[run.symbol] | run.extra_value << code_bits),
                             static_cast<uint8_t>(code_bits + run.extra_bits)});
    }
  }
  // The fixed code counts symbols 286 and 287 and distances 30 and 31
  if (plan.btype == 1) {
    plan.litlen_code = canonical_codes(fixed_litlen_lengths(288));
    plan.dist_code = canonical_codes(std::vector<uint8_t>(32, 5));
    plan.litlen_code.resize(kLitlenSyms);
    plan.dist_code.resize(kDistSyms);
  } else {
    plan.litlen_code = canonical_codes(plan.litlen_len);
    plan.dist_code = canonical_codes(plan.dist_len);
  }
  return plan;
}

// ============================================================================
// Compress job
// ============================================================================

namespace {

// Codes blocks [0, coded_blocks) of a job of job_in_len bytes
void code_blocks(const Params& params, const std::vector<uint8_t>& input, uint32_t job_in_len,
                 uint32_t coded_blocks, BitWriter& writer, std::vector<BlockTrace>* trace) {
  const uint32_t block_bytes = 1u << params.block_log;
  const uint32_t blocks = std::max<uint32_t>(1, (job_in_len + block_bytes - 1) / block_bytes);
  Matcher matcher(params, input);
  for (uint32_t block = 0; block < coded_blocks; ++block) {
    const uint32_t start = block * block_bytes;
    const uint32_t end = std::min(job_in_len, start + block_bytes);
    const bool final_block = block + 1 == blocks;
    const uint64_t bit_start = writer.bit_count();

    std::vector<Sequence> sequences = matcher.parse_block(start, end);
    BlockSymbols symbols = count_symbols(sequences, input, start);
    BlockPlan plan = plan_block(symbols.litlen_counts, symbols.dist_counts, end - start,
                                static_cast<int>(bit_start % 8));
    encode_block(writer, plan, final_block, sequences, input, start, end);

    if (trace) {
      BlockTrace entry;
      entry.start = start;
      entry.bytes = end - start;
      entry.final_block = final_block;
      entry.bit_start = bit_start;
      entry.sequences = std::move(sequences);
      entry.litlen_counts = std::move(symbols.litlen_counts);
      entry.dist_counts = std::move(symbols.dist_counts);
      entry.plan = std::move(plan);
      trace->push_back(std::move(entry));
    }
  }
}

}  // namespace

Result compress(const Params& params, uint32_t job_in_len, const std::vector<Beat>& packet) {
  const Intake intake = take_packet(job_in_len, packet);
  Result result;
  result.in_bytes = intake.in_bytes;
  result.crc = crc32(intake.before.data(), intake.before.size());

  // Blocks that end before a faulty beat, never the final one
  const uint32_t block_bytes = 1u << params.block_log;
  const uint32_t blocks = std::max<uint32_t>(1, (job_in_len + block_bytes - 1) / block_bytes);
  uint32_t coded_blocks = blocks;
  if (intake.faulty) coded_blocks = std::min(blocks - 1, intake.fault_offset / block_bytes);

  BitWriter writer;
  code_blocks(params, intake.before, job_in_len, coded_blocks, writer, nullptr);
  if (intake.faulty) {
    result.status = ST_FRAMING;
  } else {
    writer.align();
  }
  result.out = writer.whole_bytes();
  result.out_bytes = static_cast<uint32_t>(result.out.size());
  return result;
}

std::vector<BlockTrace> compress_blocks(const Params& params, const std::vector<uint8_t>& input) {
  const uint32_t length = static_cast<uint32_t>(input.size());
  const uint32_t block_bytes = 1u << params.block_log;
  const uint32_t blocks = std::max<uint32_t>(1, (length + block_bytes - 1) / block_bytes);
  std::vector<BlockTrace> trace;
  BitWriter writer;
  code_blocks(params, input, length, blocks, writer, &trace);
  return trace;
}

// ============================================================================
// Decompress job
// ============================================================================

// The window check belongs to the copy engine, so the build does not matter here
DecodeTrace decode_events(const Params&, uint32_t job_in_len, const std::vector<Beat>& packet) {
  DecodeTrace trace;
  const Intake intake = take_packet(job_in_len, packet);
  trace.in_bytes = intake.in_bytes;
  if (job_in_len == 0) {
    trace.status = ST_LENGTH;
    return trace;
  }
  Decoder decoder(intake.usable, intake.faulty, [&](const DecodeEvent& event) {
    trace.events.push_back(event);
    return true;
  });
  trace.status = decoder.run();
  return trace;
}

Result decompress(const Params& params, uint32_t job_in_len, uint32_t job_out_max,
                  const std::vector<Beat>& packet) {
  Result result;
  const Intake intake = take_packet(job_in_len, packet);
  result.in_bytes = intake.in_bytes;
  if (job_in_len == 0) {
    result.status = ST_LENGTH;
    return result;
  }

  // Copy engine checks on every event
  const uint32_t window = 1u << params.inf_window_log;
  std::vector<uint8_t>& out = result.out;
  int copy_status = ST_OK;
  Decoder decoder(intake.usable, intake.faulty, [&](const DecodeEvent& event) {
    if (!event.is_match) {
      if (out.size() >= job_out_max) {
        copy_status = ST_OVERRUN;
        return false;
      }
      out.push_back(event.literal);
      return true;
    }
    if (event.distance > out.size() || event.distance > window) {
      copy_status = ST_DISTANCE;
      return false;
    }
    if (out.size() + event.length > job_out_max) {
      copy_status = ST_OVERRUN;
      return false;
    }
    const size_t source = out.size() - event.distance;
    for (size_t i = 0; i < event.length; ++i) out.push_back(out[source + i]);
    return true;
  });
  const int decode_status = decoder.run();
  result.status = decoder.stopped() ? copy_status : decode_status;
  result.out_bytes = static_cast<uint32_t>(out.size());
  result.crc = crc32(out.data(), out.size());
  return result;
}

}  // namespace dfl
