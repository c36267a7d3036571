// ============================================================================
// model_check.cpp : DEFLATE reference model against zlib
// ============================================================================

#include <zlib.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <functional>
#include <random>
#include <string>

#include "ade_dfl_model.h"
#include "dfl_corpus.h"

namespace {

using Bytes = std::vector<uint8_t>;

int failures = 0;
int checks = 0;

void expect(bool condition, const std::string& what) {
  ++checks;
  if (condition) return;
  ++failures;
  if (failures <= 40) std::printf("FAIL: %s\n", what.c_str());
}

// ============================================================================
// Builds
// ============================================================================

dfl::Params default_build() { return dfl::Params{}; }

dfl::Params min_build() {
  dfl::Params params;
  params.hash_log = 10;
  params.block_log = 12;
  params.def_window_log = 12;
  params.inf_window_log = 12;
  return params;
}

std::string build_name(const dfl::Params& params) {
  return params.block_log == 14 ? "default" : "min";
}

// ============================================================================
// zlib
// ============================================================================

struct Inflated {
  Bytes out;
  bool ok = false;     // stream end with no whole byte after it
  int code = Z_OK;
  size_t left = 0;     // input bytes after the stream end
};

Inflated zlib_inflate(const Bytes& stream, size_t limit) {
  Inflated result;
  z_stream z;
  std::memset(&z, 0, sizeof(z));
  if (inflateInit2(&z, -15) != Z_OK) {
    result.code = Z_STREAM_ERROR;
    return result;
  }
  Bytes buffer(64 * 1024);
  z.next_in = const_cast<Bytef*>(stream.data());
  z.avail_in = static_cast<uInt>(stream.size());
  int code = Z_OK;
  while (true) {
    z.next_out = buffer.data();
    z.avail_out = static_cast<uInt>(buffer.size());
    code = inflate(&z, Z_NO_FLUSH);
    result.out.insert(result.out.end(), buffer.data(), buffer.data() + (buffer.size() - z.avail_out));
    if (code != Z_OK || result.out.size() > limit) break;
    if (z.avail_in == 0 && z.avail_out != 0) break;
  }
  result.code = code;
  result.left = z.avail_in;
  result.ok = code == Z_STREAM_END && z.avail_in == 0;
  inflateEnd(&z);
  return result;
}

Bytes zlib_deflate(const Bytes& input, int level, int strategy, int window_log = 15) {
  z_stream z;
  std::memset(&z, 0, sizeof(z));
  deflateInit2(&z, level, Z_DEFLATED, -window_log, 8, strategy);
  Bytes out(deflateBound(&z, input.size()) + 16);
  z.next_in = const_cast<Bytef*>(input.data());
  z.avail_in = static_cast<uInt>(input.size());
  z.next_out = out.data();
  z.avail_out = static_cast<uInt>(out.size());
  const int code = deflate(&z, Z_FINISH);
  expect(code == Z_STREAM_END, "zlib deflate finished");
  out.resize(z.total_out);
  deflateEnd(&z);
  return out;
}

uint32_t zlib_crc(const Bytes& bytes) {
  return static_cast<uint32_t>(crc32(0L, bytes.data(), static_cast<uInt>(bytes.size())));
}

// ============================================================================
// Inputs
// ============================================================================

Bytes random_bytes(std::mt19937_64& rng, size_t length) {
  Bytes bytes(length);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(rng());
  return bytes;
}

// Random bytes with copies of earlier stretches planted at random distances
Bytes planted_repeats(std::mt19937_64& rng, size_t length, int every, int longest) {
  Bytes bytes = random_bytes(rng, length);
  for (size_t at = 64; at + 64 < length; at += every + rng() % every) {
    const size_t distance = 1 + rng() % std::min<size_t>(at, 30000);
    const size_t copy = 4 + rng() % (longest - 3);
    for (size_t i = 0; i < copy && at + i < length; ++i) bytes[at + i] = bytes[at + i - distance];
  }
  return bytes;
}

Bytes long_runs(std::mt19937_64& rng, size_t length) {
  Bytes bytes;
  while (bytes.size() < length) {
    const size_t run = 1 + rng() % 2000;
    bytes.insert(bytes.end(), run, static_cast<uint8_t>(rng() % 4));
  }
  bytes.resize(length);
  return bytes;
}

Bytes short_pattern(std::mt19937_64& rng, size_t length) {
  const size_t period = 1 + rng() % 12;
  Bytes pattern = random_bytes(rng, period);
  Bytes bytes(length);
  for (size_t i = 0; i < length; ++i) bytes[i] = pattern[i % period];
  return bytes;
}

// A job over 64 KiB whose hash entries go stale: the words planted near the
// start come back 2^16 + k bytes later, once over changed bytes and once over
// a real copy at distance k.
Bytes stale_entries(std::mt19937_64& rng) {
  Bytes bytes(70000 + 4096, 0);
  for (int i = 0; i < 16; ++i) {
    const size_t at = 1000 + 200 * i;
    const Bytes word = random_bytes(rng, 4);
    std::memcpy(&bytes[at], word.data(), 4);
    const size_t alias = at + 65536 + 8 + i;
    std::memcpy(&bytes[alias], word.data(), 4);
    if (i % 2) std::memcpy(&bytes[alias - 8 - i], word.data(), 4);
  }
  for (size_t i = 70000; i < bytes.size(); ++i) bytes[i] = static_cast<uint8_t>(rng());
  return bytes;
}

// ============================================================================
// Compress checks
// ============================================================================

bool is_prefix(const Bytes& part, const Bytes& whole) {
  return part.size() <= whole.size() && std::equal(part.begin(), part.end(), whole.begin());
}

// Model stream back through zlib and through the model's own decompress
dfl::Result check_compress(const dfl::Params& params, const Bytes& input, const std::string& what) {
  const std::string name = what + " (" + build_name(params) + ", " + std::to_string(input.size()) + " bytes)";
  const dfl::Result result = dfl::compress(params, static_cast<uint32_t>(input.size()), dfl::make_packet(input));
  expect(result.status == dfl::ST_OK, name + ": compress status");
  expect(result.in_bytes == input.size(), name + ": compress IN_BYTES");
  expect(result.out_bytes == result.out.size(), name + ": compress OUT_BYTES");
  expect(result.crc == zlib_crc(input), name + ": compress CRC");

  const size_t block_bytes = size_t{1} << params.block_log;
  const size_t blocks = std::max<size_t>(1, (input.size() + block_bytes - 1) / block_bytes);
  expect(result.out.size() <= input.size() + 5 * blocks + 1, name + ": no longer than stored coding");

  const Inflated inflated = zlib_inflate(result.out, input.size() + 1);
  expect(inflated.ok, name + ": zlib inflate ends the stream (code " + std::to_string(inflated.code) + ")");
  expect(inflated.out == input, name + ": zlib inflate gives the input");

  const dfl::Result back = dfl::decompress(params, static_cast<uint32_t>(result.out.size()),
                                           static_cast<uint32_t>(input.size()), dfl::make_packet(result.out));
  expect(back.status == dfl::ST_OK && back.out == input, name + ": model decompress gives the input");
  expect(back.crc == result.crc, name + ": decompress CRC equals compress CRC");
  return result;
}

int first_btype(const Bytes& stream) { return stream.empty() ? -1 : (stream[0] >> 1) & 3; }

void check_compress_suite(const dfl::Params& params, std::mt19937_64& rng) {
  const size_t block_bytes = size_t{1} << params.block_log;

  // Every short length
  for (size_t length = 0; length <= 100; ++length) {
    check_compress(params, dfl::corpus_text(length, length), "text");
    check_compress(params, random_bytes(rng, length), "random");
    check_compress(params, short_pattern(rng, length), "pattern");
  }
  const dfl::Result empty = dfl::compress(params, 0, dfl::make_packet({}));
  expect(empty.out == Bytes({0x03, 0x00}), "empty input is 03 00 (" + build_name(params) + ")");

  // Around block boundaries
  for (size_t blocks = 1; blocks <= 3; ++blocks) {
    for (int delta = -9; delta <= 9; ++delta) {
      const size_t length = blocks * block_bytes + delta;
      check_compress(params, dfl::corpus_text(blocks * 100 + delta + 9, length), "text at block boundary");
      check_compress(params, short_pattern(rng, length), "pattern at block boundary");
      check_compress(params, long_runs(rng, length), "runs at block boundary");
    }
  }

  // Larger streams
  check_compress(params, dfl::corpus_text(7, 300000), "text");
  check_compress(params, random_bytes(rng, 100000), "random");
  check_compress(params, long_runs(rng, 200000), "runs");
  check_compress(params, Bytes(150000, 0x5A), "one byte value");

  // DF-03: matches inside blocks that are sent stored
  const Bytes planted = planted_repeats(rng, 5 * block_bytes + 77, 1500, 8);
  const dfl::Result stored = check_compress(params, planted, "random with planted repeats");
  expect(first_btype(stored.out) == 0, "random with planted repeats starts with a stored block");
  check_compress(params, planted_repeats(rng, 3 * block_bytes, 40, 32), "random with dense repeats");

  // DF-06: stale hash entries over 64 KiB
  check_compress(params, stale_entries(rng), "stale hash entries");

  // Code-length tree deeper than the limit by more than one level
  if (params.block_log == 14) check_compress(params, dfl::deep_code_length_tree(), "deep code-length tree");
}

// ============================================================================
// Parse and block structure
// ============================================================================

uint32_t word_at(const Bytes& input, size_t p) {
  return input[p] | input[p + 1] << 8 | input[p + 2] << 16 | static_cast<uint32_t>(input[p + 3]) << 24;
}

// A second reading of the hash and parse rules, written apart from the model:
// the table is indexed by the whole hash, whose low 3 bits are the bank.
std::vector<std::vector<dfl::Sequence>> reference_parse(const dfl::Params& params, const Bytes& input) {
  const size_t entries = size_t{1} << params.hash_log;
  std::vector<int> valid(entries, 0);
  std::vector<uint32_t> stored_position(entries, 0);
  std::vector<uint32_t> stored_word(entries, 0);
  const uint32_t dist_max = (1u << params.def_window_log) - 256;
  const size_t block_bytes = size_t{1} << params.block_log;
  const size_t length = input.size();
  const size_t blocks = std::max<size_t>(1, (length + block_bytes - 1) / block_bytes);

  std::vector<std::vector<dfl::Sequence>> parse(blocks);
  for (size_t block = 0; block < blocks; ++block) {
    const size_t s = block * block_bytes;
    const size_t e = std::min(length, s + block_bytes);
    size_t next = s;
    for (size_t w = s / 8; 8 * w < e; ++w) {
      std::vector<size_t> winners;
      std::vector<uint32_t> winner_hash;
      for (size_t p = 8 * w; p < 8 * w + 8; ++p) {
        if (p + 4 > e) break;
        const uint32_t hash = static_cast<uint32_t>(word_at(input, p) * 2654435761ull) >> (32 - params.hash_log);
        bool bank_taken = false;
        for (uint32_t other : winner_hash) bank_taken |= (other & 7) == (hash & 7);
        if (bank_taken) continue;
        winners.push_back(p);
        winner_hash.push_back(hash);
      }

      // Every winner reads before any write of its window
      std::vector<uint32_t> distance(winners.size(), 0);
      for (size_t k = 0; k < winners.size(); ++k) {
        const size_t p = winners[k];
        const uint32_t hash = winner_hash[k];
        const uint32_t word = word_at(input, p);
        const uint32_t d = (static_cast<uint32_t>(p) - stored_position[hash]) & 0xFFFF;
        if (valid[hash] && stored_word[hash] == word && d >= 1 && d <= std::min<size_t>(p, dist_max) &&
            word_at(input, p - d) == word) {
          distance[k] = d;
        }
      }
      for (size_t k = 0; k < winners.size(); ++k) {
        valid[winner_hash[k]] = 1;
        stored_position[winner_hash[k]] = static_cast<uint32_t>(winners[k] & 0xFFFF);
        stored_word[winner_hash[k]] = word_at(input, winners[k]);
      }

      if (next >= 8 * w + 8) continue;
      for (size_t k = 0; k < winners.size(); ++k) {
        const size_t p = winners[k];
        const uint32_t d = distance[k];
        if (d == 0 || p < next) continue;
        size_t forward = 4;
        while (p + forward < e && input[p + forward] == input[p + forward - d]) ++forward;
        size_t back = 0;
        const size_t back_limit = std::min(std::min<size_t>(8, p - next), std::min(p - s, p - d));
        while (back < back_limit && input[p - back - 1] == input[p - d - back - 1]) ++back;
        parse[block].push_back({static_cast<uint32_t>(p - back - next), static_cast<uint32_t>(forward + back), d});
        next = p + forward;
        break;
      }
    }
    parse[block].push_back({static_cast<uint32_t>(e - next), 0, 0});
  }
  return parse;
}

bool same_sequences(const std::vector<dfl::Sequence>& a, const std::vector<dfl::Sequence>& b) {
  if (a.size() != b.size()) return false;
  for (size_t i = 0; i < a.size(); ++i) {
    if (a[i].literals != b[i].literals || a[i].match_length != b[i].match_length || a[i].distance != b[i].distance) {
      return false;
    }
  }
  return true;
}

// Parse, counts, sizes and bit positions of every block of one job
std::vector<dfl::BlockTrace> check_blocks(const dfl::Params& params, const Bytes& input, const std::string& what) {
  const std::string name = what + " (" + build_name(params) + ", " + std::to_string(input.size()) + " bytes)";
  const std::vector<dfl::BlockTrace> trace = dfl::compress_blocks(params, input);
  const auto reference = reference_parse(params, input);
  const uint32_t dist_max = (1u << params.def_window_log) - 256;
  expect(trace.size() == reference.size(), name + ": block count");

  uint64_t bit_position = 0;
  for (size_t b = 0; b < trace.size() && b < reference.size(); ++b) {
    const dfl::BlockTrace& block = trace[b];
    const std::string at = name + ", block " + std::to_string(b);
    expect(same_sequences(block.sequences, reference[b]), at + ": parse equals the second reading");
    expect(block.bit_start == bit_position, at + ": bit position");

    // Sequences cover the block with real matches
    std::vector<uint32_t> litlen(286, 0);
    std::vector<uint32_t> dist(30, 0);
    size_t offset = block.start;
    bool sound = true;
    for (const dfl::Sequence& seq : block.sequences) {
      for (uint32_t i = 0; i < seq.literals; ++i) ++litlen[input[offset + i]];
      offset += seq.literals;
      if (seq.match_length == 0) continue;
      sound &= seq.match_length >= 4 && seq.distance >= 1 && seq.distance <= dist_max && seq.distance <= offset;
      for (uint32_t i = 0; sound && i < seq.match_length; ++i) {
        sound &= input[offset + i] == input[offset + i - seq.distance];
      }
      uint32_t left = seq.match_length;
      while (left > 0) {
        const uint32_t piece = left > 258 ? (left - 258 >= 3 ? 258 : left - 3) : left;
        sound &= piece >= 3;
        int lsym = 285;
        if (piece < 258) {
          static const uint16_t base[29] = {3,  4,  5,  6,  7,  8,  9,  10, 11,  13,  15,  17,  19,  23, 27,
                                            31, 35, 43, 51, 59, 67, 83, 99, 115, 131, 163, 195, 227, 258};
          lsym = 257;
          while (lsym < 284 && base[lsym - 256] <= piece) ++lsym;
        }
        ++litlen[lsym];
        static const uint16_t dist_base[30] = {1,    2,    3,    4,    5,    7,     9,     13,    17,  25,
                                               33,   49,   65,   97,   129,  193,   257,   385,   513, 769,
                                               1025, 1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577};
        int dsym = 0;
        while (dsym < 29 && dist_base[dsym + 1] <= seq.distance) ++dsym;
        ++dist[dsym];
        left -= piece;
      }
      offset += seq.match_length;
    }
    litlen[256] = 1;
    expect(sound && offset == block.start + block.bytes, at + ": sequences are real matches that fill the block");
    expect(litlen == block.litlen_counts && dist == block.dist_counts, at + ": symbol counts");

    // Smallest size, stored before fixed before dynamic
    const dfl::BlockPlan& plan = block.plan;
    int best = 2;
    if (plan.fixed_bits <= plan.dynamic_bits) best = 1;
    if (plan.stored_bits <= std::min(plan.fixed_bits, plan.dynamic_bits)) best = 0;
    expect(plan.btype == best, at + ": block type is the smallest");
    uint64_t fixed_bits = 3;
    for (int sym = 0; sym < 286; ++sym) {
      static const uint8_t length_extra[29] = {0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2,
                                               2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5, 5, 0};
      const int code = sym < 144 ? 8 : sym < 256 ? 9 : sym < 280 ? 7 : 8;
      fixed_bits += static_cast<uint64_t>(litlen[sym]) * (code + (sym > 256 ? length_extra[sym - 257] : 0));
    }
    for (int sym = 0; sym < 30; ++sym) fixed_bits += static_cast<uint64_t>(dist[sym]) * (5 + (sym < 4 ? 0 : sym / 2 - 1));
    const uint64_t stored_bits = 3 + (8 - (bit_position + 3) % 8) % 8 + 32 + 8 * static_cast<uint64_t>(block.bytes);
    expect(plan.fixed_bits == fixed_bits && plan.stored_bits == stored_bits, at + ": stored and fixed sizes");
    const uint64_t bits[3] = {plan.stored_bits, plan.fixed_bits, plan.dynamic_bits};
    bit_position += bits[plan.btype];
  }

  const dfl::Result result = dfl::compress(params, static_cast<uint32_t>(input.size()), dfl::make_packet(input));
  expect(result.out.size() == (bit_position + 7) / 8, name + ": stream length is the sum of the block sizes");
  return trace;
}

int stored_blocks_with_matches(const std::vector<dfl::BlockTrace>& trace) {
  int count = 0;
  for (const dfl::BlockTrace& block : trace) {
    if (block.plan.btype == 0 && block.sequences.size() > 1) ++count;
  }
  return count;
}

void check_block_suite(const dfl::Params& params, std::mt19937_64& rng) {
  const size_t block_bytes = size_t{1} << params.block_log;
  for (size_t length = 0; length <= 100; ++length) {
    check_blocks(params, dfl::corpus_text(length + 500, length), "text");
    check_blocks(params, short_pattern(rng, length), "pattern");
  }
  for (int delta = -9; delta <= 9; ++delta) {
    check_blocks(params, dfl::corpus_text(delta + 600, 2 * block_bytes + delta), "text at block boundary");
    check_blocks(params, short_pattern(rng, 2 * block_bytes + delta), "pattern at block boundary");
  }
  check_blocks(params, dfl::corpus_text(9, 200000), "text");
  check_blocks(params, long_runs(rng, 100000), "runs");
  check_blocks(params, planted_repeats(rng, 100000, 40, 32), "random with dense repeats");
  check_blocks(params, stale_entries(rng), "stale hash entries");

  // DF-03
  const auto trace = check_blocks(params, planted_repeats(rng, 5 * block_bytes + 77, 1500, 8), "planted repeats");
  expect(stored_blocks_with_matches(trace) > 0,
         "planted repeats (" + build_name(params) + "): some stored block holds a match");
}

// ============================================================================
// Code construction
// ============================================================================

bool complete_code(const std::vector<uint8_t>& lengths) {
  uint64_t sum = 0;
  for (uint8_t length : lengths) {
    if (length > 0) sum += uint64_t{1} << (15 - length);
  }
  return sum == (uint64_t{1} << 15);
}

void check_code_lengths(std::mt19937_64& rng) {
  // Worked examples
  expect(dfl::code_lengths({1, 1, 2}, 15) == std::vector<uint8_t>({2, 2, 1}), "code lengths of 1, 1, 2");
  expect(dfl::code_lengths({0, 0, 0}, 7) == std::vector<uint8_t>({1, 1, 0}), "no used symbol");
  expect(dfl::code_lengths({5, 0, 0}, 7) == std::vector<uint8_t>({1, 1, 0}), "symbol 0 alone");
  expect(dfl::code_lengths({0, 0, 0, 9}, 7) == std::vector<uint8_t>({1, 0, 0, 1}), "symbol 3 alone");
  expect(dfl::code_lengths({3, 3, 3, 3}, 7) == std::vector<uint8_t>({2, 2, 2, 2}), "equal counts");
  expect(dfl::code_lengths({1, 1, 2, 3, 5, 8, 13, 21, 34}, 7) == std::vector<uint8_t>({7, 7, 7, 7, 5, 4, 3, 2, 1}),
         "Fibonacci counts at limit 7");
  expect(dfl::code_lengths({2, 1, 1}, 15) == std::vector<uint8_t>({1, 2, 2}), "equal counts by symbol number");

  // Canonical codes of RFC 1951 3.2.2, sent from the most significant bit
  const std::vector<uint16_t> codes = dfl::canonical_codes({3, 3, 3, 3, 3, 2, 4, 4});
  const std::vector<uint16_t> expected = {0x2, 0x6, 0x1, 0x5, 0x3, 0x0, 0x7, 0xF};
  expect(codes == expected, "canonical codes of the RFC 1951 example, bit-reversed");

  // Random counts: complete, within the limit, longer codes for rarer symbols
  int unsound = 0;
  int first_unsound = -1;
  for (int trial = 0; trial < 3000; ++trial) {
    const int n = trial % 3 == 0 ? 286 : trial % 3 == 1 ? 30 : 19;
    const int limit = n == 19 ? 7 : 15;
    std::vector<uint32_t> counts(n, 0);
    const int used = 2 + static_cast<int>(rng() % (n - 1));
    const int shape = static_cast<int>(rng() % 3);
    for (int i = 0; i < used; ++i) {
      const int sym = static_cast<int>(rng() % n);
      if (shape == 0) counts[sym] = 1 + rng() % 1000;
      if (shape == 1) counts[sym] = 1u << (rng() % 20);
      if (shape == 2) counts[sym] = 1 + rng() % 3;
    }
    if (std::count_if(counts.begin(), counts.end(), [](uint32_t c) { return c > 0; }) < 2) continue;
    const std::vector<uint8_t> lengths = dfl::code_lengths(counts, limit);
    bool sound = complete_code(lengths);
    for (int a = 0; a < n; ++a) {
      sound &= (counts[a] > 0) == (lengths[a] > 0) && lengths[a] <= limit;
      for (int b = 0; b < n; ++b) {
        if (counts[a] > 0 && counts[b] > 0 && counts[a] < counts[b]) sound &= lengths[a] >= lengths[b];
      }
    }
    if (!sound && first_unsound < 0) first_unsound = trial;
    unsound += !sound;
  }
  expect(unsound == 0, "code lengths of random counts: " + std::to_string(unsound) +
                           " of 3000 sets give no complete code within the limit, first in trial " +
                           std::to_string(first_unsound));
}

// ============================================================================
// Compress framing
// ============================================================================

// A faulty beat: the whole bytes of the blocks that end at or before its first
// byte, never the final block
void expect_compress_fault(const dfl::Params& params, const Bytes& input, uint32_t job_in_len,
                           const std::vector<dfl::Beat>& packet, size_t fault_offset, const std::string& name) {
  const Bytes job(input.begin(), input.begin() + job_in_len);
  const std::vector<dfl::BlockTrace> trace = dfl::compress_blocks(params, job);
  const dfl::Result full = dfl::compress(params, job_in_len, dfl::make_packet(job));
  const size_t coded = std::min(trace.size() - 1, fault_offset >> params.block_log);
  const Bytes expected(full.out.begin(), full.out.begin() + trace[coded].bit_start / 8);

  uint32_t in_bytes = 0;
  for (const dfl::Beat& beat : packet) {
    in_bytes += __builtin_popcount(beat.keep);
    if (beat.last) break;
  }

  const dfl::Result result = dfl::compress(params, job_in_len, packet);
  const std::string at = name + " (" + build_name(params) + ")";
  expect(result.status == dfl::ST_FRAMING, at + ": FRAMING");
  expect(result.out == expected, at + ": whole bytes of " + std::to_string(coded) + " blocks");
  expect(result.out_bytes == expected.size(), at + ": OUT_BYTES");
  expect(result.in_bytes == in_bytes, at + ": IN_BYTES");
  expect(result.crc == zlib_crc(Bytes(input.begin(), input.begin() + fault_offset)), at + ": CRC");
  if (coded > 0) {
    const Inflated inflated = zlib_inflate(result.out, job_in_len);
    expect(!inflated.ok && is_prefix(inflated.out, job), at + ": zlib sees a cut prefix");
  }
}

void check_compress_framing(const dfl::Params& params, std::mt19937_64& rng) {
  const size_t block_bytes = size_t{1} << params.block_log;
  const Bytes input = dfl::corpus_text(31, 3 * block_bytes + 500);
  const uint32_t length = static_cast<uint32_t>(input.size());
  const size_t beats = (length + 7) / 8;

  // Faulty beats at block boundaries, next to them and at random
  std::vector<size_t> faulty_beats = {0, 1};
  for (size_t block = 1; block <= 3; ++block) {
    const size_t first = block * block_bytes / 8;
    faulty_beats.insert(faulty_beats.end(), {first - 1, first, first + 1});
  }
  for (int i = 0; i < 4; ++i) faulty_beats.push_back(rng() % (beats - 1));

  for (size_t beat : faulty_beats) {
    const std::string where = "compress, beat " + std::to_string(beat);
    const size_t offset = 8 * beat;

    std::vector<dfl::Beat> packet = dfl::make_packet(input);
    packet[beat].keep = 0;
    expect_compress_fault(params, input, length, packet, offset, where + " with tkeep zero");

    packet = dfl::make_packet(input);
    packet[beat].keep = 0x0B;
    expect_compress_fault(params, input, length, packet, offset, where + " with tkeep not contiguous");

    packet = dfl::make_packet(input);
    packet[beat].keep = 0x3F;
    expect_compress_fault(params, input, length, packet, offset, where + " short with tlast low");

    packet = dfl::make_packet(input);
    packet[beat].last = true;
    expect_compress_fault(params, input, length, packet, offset, where + " early end");

    packet = dfl::make_packet(input);
    expect_compress_fault(params, input, static_cast<uint32_t>(offset + 5), packet, offset,
                          where + " with more tkeep bits than the job length");
  }

  // Late end on the last beat
  {
    std::vector<dfl::Beat> packet = dfl::make_packet(input);
    packet.back().last = false;
    dfl::Beat extra;
    extra.keep = 0xFF;
    extra.last = true;
    packet.push_back(extra);
    expect_compress_fault(params, input, length, packet, 8 * (beats - 1), "compress, late end");
  }

  // Empty job with a first beat that carries bytes or lacks tlast
  {
    dfl::Beat full;
    full.keep = 0xFF;
    full.last = true;
    expect_compress_fault(params, input, 0, {full}, 0, "empty compress job with a full beat");
    dfl::Beat open;
    expect_compress_fault(params, input, 0, {open, full}, 0, "empty compress job with tlast low");
  }
}

// ============================================================================
// Decompress of zlib streams
// ============================================================================

void check_decompress(const dfl::Params& params, const Bytes& input, const Bytes& stream, const std::string& name) {
  const uint32_t in_len = static_cast<uint32_t>(stream.size());
  const dfl::Result result = dfl::decompress(params, in_len, (1u << 24) - 1, dfl::make_packet(stream));
  expect(result.status == dfl::ST_OK, name + ": status " + dfl::status_name(result.status));
  expect(result.out == input, name + ": bytes");
  expect(result.in_bytes == in_len, name + ": IN_BYTES");
  expect(result.out_bytes == input.size(), name + ": OUT_BYTES");
  expect(result.crc == zlib_crc(input), name + ": CRC");

  // Events expand to the same bytes
  const dfl::DecodeTrace trace = dfl::decode_events(params, in_len, dfl::make_packet(stream));
  Bytes expanded;
  for (const dfl::DecodeEvent& event : trace.events) {
    if (!event.is_match) {
      expanded.push_back(event.literal);
      continue;
    }
    for (int i = 0; i < event.length && event.distance <= expanded.size(); ++i) {
      expanded.push_back(expanded[expanded.size() - event.distance]);
    }
  }
  expect(trace.status == dfl::ST_OK && expanded == input, name + ": decode events");

  // Output limit exactly met, then one byte short
  const dfl::Result exact = dfl::decompress(params, in_len, static_cast<uint32_t>(input.size()), dfl::make_packet(stream));
  expect(exact.status == dfl::ST_OK, name + ": output limit met exactly");
  if (!input.empty()) {
    const dfl::Result short_limit =
        dfl::decompress(params, in_len, static_cast<uint32_t>(input.size() - 1), dfl::make_packet(stream));
    expect(short_limit.status == dfl::ST_OVERRUN, name + ": output limit one short gives OVERRUN");
    expect(is_prefix(short_limit.out, input) && short_limit.out.size() < input.size(),
           name + ": OVERRUN output is a prefix");
  }
}

void check_zlib_streams(std::mt19937_64& rng) {
  const dfl::Params params = default_build();
  struct Setting {
    int level;
    int strategy;
    const char* name;
  };
  const Setting settings[] = {{0, Z_DEFAULT_STRATEGY, "level 0"},   {1, Z_DEFAULT_STRATEGY, "level 1"},
                              {6, Z_DEFAULT_STRATEGY, "level 6"},   {9, Z_DEFAULT_STRATEGY, "level 9"},
                              {6, Z_FILTERED, "filtered"},          {6, Z_HUFFMAN_ONLY, "Huffman only"},
                              {6, Z_RLE, "RLE"},                    {6, Z_FIXED, "fixed"}};
  std::vector<std::pair<std::string, Bytes>> inputs;
  inputs.push_back({"empty", {}});
  inputs.push_back({"one byte", {0x41}});
  inputs.push_back({"text", dfl::corpus_text(3, 200000)});
  inputs.push_back({"random", random_bytes(rng, 70000)});
  inputs.push_back({"runs", long_runs(rng, 100000)});
  inputs.push_back({"pattern", short_pattern(rng, 5000)});
  inputs.push_back({"planted", planted_repeats(rng, 80000, 100, 32)});
  for (const Setting& setting : settings) {
    for (const auto& input : inputs) {
      const Bytes stream = zlib_deflate(input.second, setting.level, setting.strategy);
      check_decompress(params, input.second, stream, std::string("zlib ") + setting.name + ", " + input.first);
    }
  }

  // A 4 KiB window at the reduced build
  for (int level : {1, 6, 9}) {
    for (const auto& input : inputs) {
      const Bytes stream = zlib_deflate(input.second, level, Z_DEFAULT_STRATEGY, 12);
      check_decompress(min_build(), input.second, stream,
                       "zlib level " + std::to_string(level) + " window 4 KiB, " + input.first);
    }
  }

  // Length 258 as symbol 284 with extra value 31: fixed block, literal 'a',
  // then length 258 at distance 1, then end of block
  {
    Bytes stream;
    uint64_t bits = 0;
    int count = 0;
    auto put = [&](uint32_t value, int width) {
      bits |= static_cast<uint64_t>(value) << count;
      count += width;
    };
    auto put_code = [&](uint32_t code, int width) {
      for (int i = width - 1; i >= 0; --i) put((code >> i) & 1, 1);
    };
    put(1, 1);
    put(1, 2);
    put_code(0x30 + 'a', 8);
    put_code(0xC0 + (284 - 280), 8);
    put(31, 5);
    put_code(0, 5);
    put_code(0, 7);
    for (int i = 0; i < count; i += 8) stream.push_back(static_cast<uint8_t>(bits >> i));
    const Inflated inflated = zlib_inflate(stream, 1000);
    const dfl::Result result = dfl::decompress(params, static_cast<uint32_t>(stream.size()), 1000,
                                               dfl::make_packet(stream));
    expect(inflated.ok && inflated.out.size() == 259, "284 with extra 31: zlib gives 259 bytes");
    expect(result.status == dfl::ST_OK && result.out == inflated.out, "284 with extra 31: model equals zlib");
  }

  // The reduced window rejects distances beyond 4 KiB
  {
    const dfl::Params small = min_build();
    Bytes input = random_bytes(rng, 6000);
    for (size_t i = 5000; i < 5100; ++i) input[i] = input[i - 4500];
    const Bytes stream = zlib_deflate(input, 9, Z_DEFAULT_STRATEGY);
    const dfl::Result result = dfl::decompress(small, static_cast<uint32_t>(stream.size()), 100000,
                                               dfl::make_packet(stream));
    expect(result.status == dfl::ST_DISTANCE, "distance 4500 at INF_WINDOW 4096 gives DISTANCE");
    expect(is_prefix(result.out, input) && result.out.size() <= 5000, "DISTANCE output is a prefix");
    const dfl::Result near = dfl::decompress(params, static_cast<uint32_t>(stream.size()), 100000,
                                             dfl::make_packet(stream));
    expect(near.status == dfl::ST_OK && near.out == input, "distance 4500 at the default window is accepted");
  }
}

// ============================================================================
// Hostile streams
// ============================================================================

// Model and zlib agree in pass or fail; where both fail, the bytes sent agree
// up to the shorter of the two.
void compare_with_zlib(const dfl::Params& params, const Bytes& stream, const std::string& name) {
  if (stream.empty()) return;
  const size_t limit = (1u << 24) - 1;
  const Inflated inflated = zlib_inflate(stream, limit);
  const dfl::Result result = dfl::decompress(params, static_cast<uint32_t>(stream.size()),
                                             static_cast<uint32_t>(limit), dfl::make_packet(stream));
  const bool model_ok = result.status == dfl::ST_OK;
  expect(model_ok == inflated.ok, name + ": model " + dfl::status_name(result.status) + ", zlib code " +
                                      std::to_string(inflated.code) + " with " + std::to_string(inflated.left) +
                                      " bytes left");
  if (model_ok && inflated.ok) {
    expect(result.out == inflated.out, name + ": bytes equal zlib");
  } else {
    const bool agree = is_prefix(result.out, inflated.out) || is_prefix(inflated.out, result.out);
    expect(agree, name + ": bytes before the error agree with zlib");
  }
  if (inflated.code == Z_STREAM_END && inflated.left > 0) {
    expect(result.status == dfl::ST_TRAILING, name + ": bytes after the final block give TRAILING");
  }
}

void check_hostile(std::mt19937_64& rng) {
  const dfl::Params params = default_build();
  std::vector<Bytes> streams;
  const Bytes text = dfl::corpus_text(11, 600);
  streams.push_back(zlib_deflate(text, 6, Z_DEFAULT_STRATEGY));
  streams.push_back(zlib_deflate(text, 6, Z_FIXED));
  streams.push_back(zlib_deflate(text, 0, Z_DEFAULT_STRATEGY));
  streams.push_back(zlib_deflate(random_bytes(rng, 100), 6, Z_HUFFMAN_ONLY));
  streams.push_back(dfl::compress(params, static_cast<uint32_t>(text.size()), dfl::make_packet(text)).out);
  streams.push_back(zlib_deflate({}, 6, Z_DEFAULT_STRATEGY));

  // Truncation at every byte
  for (size_t index = 0; index < streams.size(); ++index) {
    const Bytes& stream = streams[index];
    const Bytes whole = zlib_inflate(stream, 100000).out;
    for (size_t cut = 1; cut < stream.size(); ++cut) {
      const Bytes part(stream.begin(), stream.begin() + cut);
      const std::string name = "stream " + std::to_string(index) + " cut to " + std::to_string(cut);
      const dfl::Result result = dfl::decompress(params, static_cast<uint32_t>(cut), 100000, dfl::make_packet(part));
      expect(result.status == dfl::ST_TRUNCATED, name + ": TRUNCATED, seen " + dfl::status_name(result.status));
      expect(is_prefix(result.out, whole), name + ": bytes are a prefix");
      compare_with_zlib(params, part, name);
    }

    // A whole byte after the stream
    Bytes longer = stream;
    longer.push_back(0);
    const dfl::Result trailing = dfl::decompress(params, static_cast<uint32_t>(longer.size()), 100000,
                                                 dfl::make_packet(longer));
    expect(trailing.status == dfl::ST_TRAILING && trailing.out == whole,
           "stream " + std::to_string(index) + " with a byte after it: TRAILING with every byte");

    // A packet one byte longer than the job length
    const dfl::Result late = dfl::decompress(params, static_cast<uint32_t>(stream.size() - 1), 100000,
                                             dfl::make_packet(stream));
    expect(late.status == dfl::ST_FRAMING,
           "stream " + std::to_string(index) + " one byte over the job length: " + dfl::status_name(late.status));
  }

  // Random bit flips
  for (int trial = 0; trial < 3000; ++trial) {
    Bytes stream = streams[trial % streams.size()];
    const int flips = 1 + static_cast<int>(rng() % 3);
    for (int i = 0; i < flips; ++i) stream[rng() % stream.size()] ^= static_cast<uint8_t>(1u << (rng() % 8));
    compare_with_zlib(params, stream, "bit flip trial " + std::to_string(trial));
  }

  // Random bytes as a stream
  for (int trial = 0; trial < 2000; ++trial) {
    compare_with_zlib(params, random_bytes(rng, 1 + rng() % 64), "random stream " + std::to_string(trial));
  }

  // Many empty stored blocks, then a final one
  {
    Bytes stream;
    for (int i = 0; i < 1000; ++i) {
      const uint8_t empty_block[] = {0x00, 0x00, 0x00, 0xFF, 0xFF};
      stream.insert(stream.end(), empty_block, empty_block + 5);
    }
    const uint8_t final_block[] = {0x01, 0x03, 0x00, 0xFC, 0xFF, 'a', 'b', 'c'};
    stream.insert(stream.end(), final_block, final_block + 8);
    compare_with_zlib(params, stream, "1000 empty stored blocks");
    const dfl::Result result = dfl::decompress(params, static_cast<uint32_t>(stream.size()), 3,
                                               dfl::make_packet(stream));
    expect(result.status == dfl::ST_OK && result.out == Bytes({'a', 'b', 'c'}), "empty stored blocks: abc");
  }

  // Job length zero
  {
    const dfl::Result result = dfl::decompress(params, 0, 100, dfl::make_packet({}));
    expect(result.status == dfl::ST_LENGTH && result.out.empty(), "job_in_len zero gives LENGTH");
  }
}

// ============================================================================
// Hand-made streams
// ============================================================================

class StreamWriter {
 public:
  void bits(uint32_t value, int count) {
    for (int i = 0; i < count; ++i) {
      if (count_ % 8 == 0) bytes_.push_back(0);
      bytes_.back() |= static_cast<uint8_t>(((value >> i) & 1) << (count_ % 8));
      ++count_;
    }
  }

  // Huffman codes go most significant bit first
  void code(uint32_t code, int length) {
    for (int i = length - 1; i >= 0; --i) bits((code >> i) & 1, 1);
  }

  void symbol(const std::vector<uint8_t>& lengths, int sym) {
    const std::vector<uint16_t> reversed = dfl::canonical_codes(lengths);
    bits(reversed[sym], lengths[sym]);
  }

  const Bytes& bytes() const { return bytes_; }

 private:
  Bytes bytes_;
  size_t count_ = 0;
};

const uint8_t kClenOrder[19] = {16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15};

struct Token {
  int symbol;
  uint32_t extra;
};

// BFINAL, BTYPE 2 and a dynamic header from explicit run-length tokens
void dynamic_header(StreamWriter& writer, int hlit, int hdist, const std::vector<uint8_t>& clen_lengths,
                    const std::vector<Token>& tokens) {
  int hclen = 4;
  for (int i = 0; i < 19; ++i) {
    if (clen_lengths[kClenOrder[i]] > 0) hclen = std::max(hclen, i + 1);
  }
  writer.bits(1, 1);
  writer.bits(2, 2);
  writer.bits(hlit - 257, 5);
  writer.bits(hdist - 1, 5);
  writer.bits(hclen - 4, 4);
  for (int i = 0; i < hclen; ++i) writer.bits(clen_lengths[kClenOrder[i]], 3);
  for (const Token& token : tokens) {
    writer.symbol(clen_lengths, token.symbol);
    if (token.symbol == 16) writer.bits(token.extra, 2);
    if (token.symbol == 17) writer.bits(token.extra, 3);
    if (token.symbol == 18) writer.bits(token.extra, 7);
  }
}

// Tokens for a list of lengths, each sent alone, zeros in runs of 18 and 17
std::vector<Token> plain_tokens(const std::vector<uint8_t>& lengths) {
  std::vector<Token> tokens;
  for (size_t i = 0; i < lengths.size();) {
    if (lengths[i] != 0) {
      tokens.push_back({lengths[i++], 0});
      continue;
    }
    size_t run = 0;
    while (i + run < lengths.size() && lengths[i + run] == 0 && run < 138) ++run;
    if (run >= 11) {
      tokens.push_back({18, static_cast<uint32_t>(run - 11)});
    } else if (run >= 3) {
      tokens.push_back({17, static_cast<uint32_t>(run - 3)});
    } else {
      for (size_t k = 0; k < run; ++k) tokens.push_back({0, 0});
    }
    i += run;
  }
  return tokens;
}

// Code-length code with every symbol used here: lengths 1, 2, 3, 8 and 0,
// 16, 17 and 18, all of length 3
std::vector<uint8_t> clen_code() {
  std::vector<uint8_t> lengths(19, 0);
  for (int sym : {0, 1, 2, 3, 8, 16, 17, 18}) lengths[sym] = 3;
  return lengths;
}

struct Directed {
  std::string name;
  Bytes stream;
  int status;
  Bytes out;
  uint32_t out_max = 1000;
  bool small_window = false;
};

std::vector<Directed> directed_streams() {
  std::vector<Directed> cases;
  const std::vector<uint8_t> clen = clen_code();

  // Literal/length and distance lengths with a body written by the caller
  auto dynamic = [&](const std::vector<uint8_t>& litlen, const std::vector<uint8_t>& dist,
                     const std::function<void(StreamWriter&)>& body) {
    StreamWriter writer;
    std::vector<uint8_t> all = litlen;
    all.insert(all.end(), dist.begin(), dist.end());
    dynamic_header(writer, static_cast<int>(litlen.size()), static_cast<int>(dist.size()), clen, plain_tokens(all));
    body(writer);
    return writer.bytes();
  };

  // Block types
  cases.push_back({"BTYPE 3", {0x07}, dfl::ST_BLOCK_TYPE, {}});
  cases.push_back({"stored LEN and NLEN disagree", {0x01, 0x03, 0x00, 0x00, 0x00, 'a', 'b', 'c'}, dfl::ST_STORED, {}});
  cases.push_back({"stored block", {0x01, 0x03, 0x00, 0xFC, 0xFF, 'a', 'b', 'c'}, dfl::ST_OK, {'a', 'b', 'c'}});

  // HLIT and HDIST out of range, found before the missing lengths
  {
    StreamWriter writer;
    writer.bits(1, 1);
    writer.bits(2, 2);
    writer.bits(30, 5);
    writer.bits(0, 5);
    writer.bits(0, 4);
    cases.push_back({"HLIT 287", writer.bytes(), dfl::ST_HEADER, {}});
  }
  {
    StreamWriter writer;
    writer.bits(1, 1);
    writer.bits(2, 2);
    writer.bits(0, 5);
    writer.bits(30, 5);
    writer.bits(0, 4);
    cases.push_back({"HDIST 31", writer.bytes(), dfl::ST_HEADER, {}});
  }

  // Code-length code incomplete and over-subscribed
  {
    StreamWriter writer;
    std::vector<uint8_t> lengths(19, 0);
    lengths[16] = 1;
    dynamic_header(writer, 257, 1, lengths, {});
    cases.push_back({"code-length code with one code", writer.bytes(), dfl::ST_HEADER, {}});
  }
  {
    StreamWriter writer;
    std::vector<uint8_t> lengths(19, 0);
    lengths[16] = 1;
    lengths[17] = 1;
    lengths[18] = 1;
    dynamic_header(writer, 257, 1, lengths, {});
    cases.push_back({"code-length code over-subscribed", writer.bytes(), dfl::ST_HEADER, {}});
  }
  {
    StreamWriter writer;
    dynamic_header(writer, 257, 1, std::vector<uint8_t>(19, 0), {});
    cases.push_back({"code-length code empty", writer.bytes(), dfl::ST_HEADER, {}});
  }

  // Repeat first, and a run past HLIT + HDIST
  {
    StreamWriter writer;
    dynamic_header(writer, 257, 1, clen, {{16, 0}});
    cases.push_back({"repeat as the first length", writer.bytes(), dfl::ST_HEADER, {}});
  }
  {
    StreamWriter writer;
    dynamic_header(writer, 257, 1, clen, {{18, 127}, {18, 127}, {18, 0}});
    cases.push_back({"zero run past HLIT + HDIST", writer.bytes(), dfl::ST_HEADER, {}});
  }

  // Literal/length code checks once every length is read
  {
    std::vector<uint8_t> litlen(257, 8);
    litlen[256] = 0;
    cases.push_back({"no code for end of block", dynamic(litlen, {1, 1}, [](StreamWriter&) {}), dfl::ST_HEADER, {}});
  }
  {
    std::vector<uint8_t> litlen(257, 8);
    cases.push_back({"literal/length code over-subscribed", dynamic(litlen, {1, 1}, [](StreamWriter&) {}),
                     dfl::ST_HEADER, {}});
  }
  {
    std::vector<uint8_t> litlen(257, 0);
    litlen['a'] = 2;
    litlen[256] = 2;
    cases.push_back({"literal/length code incomplete with two codes", dynamic(litlen, {1, 1}, [](StreamWriter&) {}),
                     dfl::ST_HEADER, {}});
  }
  {
    std::vector<uint8_t> dist(2, 0);
    dist[0] = 2;
    std::vector<uint8_t> litlen(257, 0);
    litlen[256] = 1;
    litlen['a'] = 1;
    cases.push_back({"distance code with one code of 2 bits", dynamic(litlen, dist, [](StreamWriter&) {}),
                     dfl::ST_HEADER, {}});
  }

  // A single code of one bit, and an empty distance code
  {
    std::vector<uint8_t> litlen(257, 0);
    litlen[256] = 1;
    const std::vector<uint8_t> dist(1, 0);
    cases.push_back({"end of block as the only code",
                     dynamic(litlen, dist, [&](StreamWriter& w) { w.symbol(litlen, 256); }), dfl::ST_OK, {}});
    cases.push_back({"unmatched bit of a single code", dynamic(litlen, dist, [&](StreamWriter& w) { w.bits(1, 1); }),
                     dfl::ST_SYMBOL, {}});
  }
  {
    std::vector<uint8_t> litlen(258, 0);
    litlen['a'] = 2;
    litlen[256] = 2;
    litlen[257] = 1;
    const std::vector<uint8_t> dist(1, 0);
    cases.push_back({"literals with an empty distance code",
                     dynamic(litlen, dist,
                             [&](StreamWriter& w) {
                               w.symbol(litlen, 'a');
                               w.symbol(litlen, 'a');
                               w.symbol(litlen, 256);
                             }),
                     dfl::ST_OK,
                     {'a', 'a'}});
    cases.push_back({"match with an empty distance code",
                     dynamic(litlen, dist,
                             [&](StreamWriter& w) {
                               w.symbol(litlen, 'a');
                               w.symbol(litlen, 257);
                               w.bits(0, 8);
                             }),
                     dfl::ST_SYMBOL,
                     {'a'}});
    const std::vector<uint8_t> one_dist = {1};
    cases.push_back({"distance code of one code",
                     dynamic(litlen, one_dist,
                             [&](StreamWriter& w) {
                               w.symbol(litlen, 'a');
                               w.symbol(litlen, 257);
                               w.bits(0, 1);
                               w.symbol(litlen, 256);
                             }),
                     dfl::ST_OK,
                     {'a', 'a', 'a', 'a'}});
    cases.push_back({"unmatched bit of a single distance code",
                     dynamic(litlen, one_dist,
                             [&](StreamWriter& w) {
                               w.symbol(litlen, 'a');
                               w.symbol(litlen, 257);
                               w.bits(1, 1);
                               w.bits(0, 8);
                             }),
                     dfl::ST_SYMBOL,
                     {'a'}});
  }

  // Fixed code symbols with no meaning, and a distance before any output
  const std::vector<uint8_t> fixed_litlen = [] {
    std::vector<uint8_t> lengths(288);
    for (int sym = 0; sym < 288; ++sym) lengths[sym] = sym < 144 ? 8 : sym < 256 ? 9 : sym < 280 ? 7 : 8;
    return lengths;
  }();
  const std::vector<uint8_t> fixed_dist(32, 5);
  auto fixed = [&](const std::function<void(StreamWriter&)>& body) {
    StreamWriter writer;
    writer.bits(1, 1);
    writer.bits(1, 2);
    body(writer);
    return writer.bytes();
  };
  for (int sym : {286, 287}) {
    cases.push_back({"fixed literal/length symbol " + std::to_string(sym), fixed([&](StreamWriter& w) {
                       w.symbol(fixed_litlen, 'x');
                       w.symbol(fixed_litlen, sym);
                       w.bits(0, 16);
                     }),
                     dfl::ST_SYMBOL, {'x'}});
  }
  for (int sym : {30, 31}) {
    cases.push_back({"fixed distance symbol " + std::to_string(sym), fixed([&](StreamWriter& w) {
                       w.symbol(fixed_litlen, 'x');
                       w.symbol(fixed_litlen, 257);
                       w.symbol(fixed_dist, sym);
                       w.bits(0, 16);
                     }),
                     dfl::ST_SYMBOL, {'x'}});
  }
  cases.push_back({"distance before any output", fixed([&](StreamWriter& w) {
                     w.symbol(fixed_litlen, 257);
                     w.symbol(fixed_dist, 0);
                     w.symbol(fixed_litlen, 256);
                   }),
                   dfl::ST_DISTANCE, {}});
  cases.push_back({"distance one past the output", fixed([&](StreamWriter& w) {
                     w.symbol(fixed_litlen, 'x');
                     w.symbol(fixed_litlen, 'y');
                     w.symbol(fixed_litlen, 257);
                     w.symbol(fixed_dist, 2);
                     w.symbol(fixed_litlen, 256);
                   }),
                   dfl::ST_DISTANCE, {'x', 'y'}});
  // Output limit: a match is sent whole or not at all
  auto literals_and_match = [&](StreamWriter& w) {
    w.symbol(fixed_litlen, 'x');
    w.symbol(fixed_litlen, 'y');
    w.symbol(fixed_litlen, 258);
    w.symbol(fixed_dist, 1);
    w.symbol(fixed_litlen, 256);
  };
  cases.push_back({"match up to the output limit", fixed(literals_and_match), dfl::ST_OK, {'x', 'y', 'x', 'y', 'x', 'y'},
                   6});
  cases.push_back({"match past the output limit", fixed(literals_and_match), dfl::ST_OVERRUN, {'x', 'y'}, 5});
  cases.push_back({"literal past the output limit", fixed(literals_and_match), dfl::ST_OVERRUN, {'x'}, 1});
  cases.push_back({"output limit zero", fixed(literals_and_match), dfl::ST_OVERRUN, {}, 0});
  cases.push_back({"distance beyond the output and the limit", fixed([&](StreamWriter& w) {
                     w.symbol(fixed_litlen, 'x');
                     w.symbol(fixed_litlen, 258);
                     w.symbol(fixed_dist, 3);
                     w.symbol(fixed_litlen, 256);
                   }),
                   dfl::ST_DISTANCE, {'x'}, 2});

  // Distances at the reduced window of 4,096 bytes, after a stored block
  for (uint32_t distance : {4096u, 4097u}) {
    StreamWriter writer;
    writer.bits(0, 3);
    writer.bits(0, 5);
    writer.bits(4200, 16);
    writer.bits(0xFFFF ^ 4200, 16);
    Bytes expected;
    for (uint32_t i = 0; i < 4200; ++i) {
      expected.push_back(static_cast<uint8_t>(i * 7));
      writer.bits(expected.back(), 8);
    }
    writer.bits(1, 1);
    writer.bits(1, 2);
    writer.symbol(fixed_litlen, 257);
    if (distance == 4096) {
      writer.symbol(fixed_dist, 23);
      writer.bits(distance - 3073, 10);
    } else {
      writer.symbol(fixed_dist, 24);
      writer.bits(distance - 4097, 11);
    }
    writer.symbol(fixed_litlen, 256);
    const bool inside = distance <= 4096;
    if (inside) {
      for (int i = 0; i < 3; ++i) expected.push_back(expected[expected.size() - distance]);
    }
    Directed item{"distance " + std::to_string(distance) + " at INF_WINDOW 4,096", writer.bytes(),
                  inside ? dfl::ST_OK : dfl::ST_DISTANCE, expected, 10000, true};
    cases.push_back(item);
  }

  cases.push_back({"distance equal to the output", fixed([&](StreamWriter& w) {
                     w.symbol(fixed_litlen, 'x');
                     w.symbol(fixed_litlen, 'y');
                     w.symbol(fixed_litlen, 257);
                     w.symbol(fixed_dist, 1);
                     w.symbol(fixed_litlen, 256);
                   }),
                   dfl::ST_OK, {'x', 'y', 'x', 'y', 'x'}});
  return cases;
}

void check_directed() {
  for (const Directed& item : directed_streams()) {
    const dfl::Params params = item.small_window ? min_build() : default_build();
    const uint32_t in_len = static_cast<uint32_t>(item.stream.size());
    const dfl::Result result = dfl::decompress(params, in_len, item.out_max, dfl::make_packet(item.stream));
    expect(result.status == item.status,
           item.name + ": " + dfl::status_name(result.status) + ", expected " + dfl::status_name(item.status));
    expect(result.out == item.out, item.name + ": bytes sent");
    const dfl::DecodeTrace trace = dfl::decode_events(params, in_len, dfl::make_packet(item.stream));
    if (item.status != dfl::ST_DISTANCE && item.status != dfl::ST_OVERRUN) {
      expect(trace.status == item.status, item.name + ": decoder status");
    }
    if (item.small_window || item.out_max < 1000) continue;
    compare_with_zlib(params, item.stream, item.name);

    // Every cut before the end is TRUNCATED unless an error comes first
    for (size_t cut = 1; cut < item.stream.size(); ++cut) {
      const Bytes part(item.stream.begin(), item.stream.begin() + cut);
      const dfl::Result cut_result = dfl::decompress(params, static_cast<uint32_t>(cut), 1000, dfl::make_packet(part));
      expect(cut_result.status == dfl::ST_TRUNCATED || cut_result.status == item.status,
             item.name + " cut to " + std::to_string(cut) + ": " + dfl::status_name(cut_result.status));
      compare_with_zlib(params, part, item.name + " cut to " + std::to_string(cut));
    }
  }
}

// ============================================================================
// Decompress framing
// ============================================================================

void check_decompress_framing(std::mt19937_64& rng) {
  const dfl::Params params = default_build();
  const Bytes input = dfl::corpus_text(21, 3000);
  for (int level : {0, 6}) {
    const Bytes stream = zlib_deflate(input, level, Z_DEFAULT_STRATEGY);
    const uint32_t n = static_cast<uint32_t>(stream.size());
    const std::string base = "decompress framing, level " + std::to_string(level);
    auto run = [&](uint32_t in_len, const std::vector<dfl::Beat>& packet) {
      return dfl::decompress(params, in_len, 100000, packet);
    };

    // Early end: tlast on an earlier beat
    {
      std::vector<dfl::Beat> packet = dfl::make_packet(stream);
      const size_t beat = packet.size() / 2;
      packet.resize(beat + 1);
      packet[beat].last = true;
      const dfl::Result result = run(n, packet);
      expect(result.status == dfl::ST_FRAMING && is_prefix(result.out, input), base + ": early end");
      expect(result.in_bytes == 8 * (beat + 1), base + ": early end IN_BYTES");
    }

    // Late end: every byte there, tlast one beat late
    {
      std::vector<dfl::Beat> packet = dfl::make_packet(stream);
      packet.back().last = false;
      dfl::Beat extra;
      extra.keep = 0xFF;
      extra.last = true;
      packet.push_back(extra);
      const dfl::Result result = run(n, packet);
      expect(result.status == dfl::ST_FRAMING && result.out == input, base + ": late end sends every byte");
      expect(result.in_bytes == n + 8, base + ": late end IN_BYTES");
    }

    // Bad tkeep in the middle: the bytes before it only
    for (uint8_t keep : {uint8_t{0x00}, uint8_t{0x05}, uint8_t{0x0F}}) {
      std::vector<dfl::Beat> packet = dfl::make_packet(stream);
      const size_t beat = 1 + rng() % (packet.size() - 2);
      packet[beat].keep = keep;
      const dfl::Result result = run(n, packet);
      const Bytes before(stream.begin(), stream.begin() + 8 * beat);
      const dfl::Result alone = run(static_cast<uint32_t>(before.size()), dfl::make_packet(before));
      expect(result.status == dfl::ST_FRAMING && result.out == alone.out,
             base + ": tkeep " + std::to_string(keep) + " at beat " + std::to_string(beat));
    }

    // More bytes than the job length in the last beat
    {
      const dfl::Result result = run(n - 1, dfl::make_packet(stream));
      expect(result.status == dfl::ST_FRAMING && result.in_bytes == n, base + ": last beat over the job length");
    }

    // A faulty beat after the whole stream: TRAILING when a whole byte is usable
    {
      Bytes padded = stream;
      while (padded.size() % 8) padded.push_back(0);
      std::vector<dfl::Beat> packet = dfl::make_packet(padded);
      packet.back().last = false;
      dfl::Beat bad;
      bad.keep = 0x05;
      bad.last = true;
      packet.push_back(bad);
      const dfl::Result result = run(static_cast<uint32_t>(padded.size() + 8), packet);
      const int expected = padded.size() > stream.size() ? dfl::ST_TRAILING : dfl::ST_FRAMING;
      expect(result.status == expected && result.out == input,
             base + ": faulty beat after the stream gives " + dfl::status_name(expected));
    }
  }
}

// ============================================================================
// Size against zlib and run time
// ============================================================================

double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

void report_ratio_and_speed(std::mt19937_64& rng) {
  const dfl::Params params = default_build();
  const Bytes text = dfl::corpus_text(1, 1u << 20);
  auto start = std::chrono::steady_clock::now();
  const dfl::Result model = check_compress(params, text, "text corpus 1 MiB");
  const double text_seconds = seconds_since(start);
  const Bytes level1 = zlib_deflate(text, 1, Z_DEFAULT_STRATEGY);
  const double ratio = static_cast<double>(model.out.size()) / static_cast<double>(level1.size());
  std::printf("text corpus 1 MiB: model %zu bytes, zlib level 1 %zu bytes, ratio %.3f (target at most 1.15)\n",
              model.out.size(), level1.size(), ratio);

  // DF-05: the largest job, all stored, past 2^24 output bytes
  const Bytes random = random_bytes(rng, (1u << 24) - 1);
  start = std::chrono::steady_clock::now();
  const dfl::Result largest = check_compress(params, random, "random 2^24 - 1");
  const double random_seconds = seconds_since(start);
  expect(largest.out_bytes == (1u << 24) - 1 + 5 * 1024, "random 2^24 - 1: OUT_BYTES is the stored coding");
  std::printf("model compress time: 1 MiB text %.2f s, 2^24 - 1 random %.2f s (each with its checks)\n",
              text_seconds, random_seconds);
}

}  // namespace

int main() {
  std::mt19937_64 rng(20261220);
  check_code_lengths(rng);
  for (const dfl::Params& params : {default_build(), min_build()}) {
    check_compress_suite(params, rng);
    check_block_suite(params, rng);
    check_compress_framing(params, rng);
  }
  check_zlib_streams(rng);
  check_hostile(rng);
  check_directed();
  check_decompress_framing(rng);
  report_ratio_and_speed(rng);
  std::printf("%s: model_check, %d checks, %d failures\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}
