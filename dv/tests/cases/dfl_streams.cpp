// ============================================================================
// dfl_streams.cpp : raw DEFLATE stream generators for decompress tests
// ============================================================================

#include "dfl_streams.h"

#include <zlib.h>

#include <algorithm>
#include <cstring>
#include <queue>
#include <random>

namespace dfl_streams {

// ============================================================================
// RFC 1951 tables
// ============================================================================

static const int kLengthBase[29] = {3,  4,  5,  6,  7,  8,  9,  10, 11,  13,  15,  17,  19,  23, 27,
                                    31, 35, 43, 51, 59, 67, 83, 99, 115, 131, 163, 195, 227, 258};
static const int kLengthExtra[29] = {0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2,
                                     2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5, 5, 0};
static const int kDistBase[30] = {1,    2,    3,    4,    5,    7,     9,     13,    17,  25,
                                  33,   49,   65,   97,   129,  193,   257,   385,   513, 769,
                                  1025, 1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577};
static const int kDistExtra[30] = {0, 0, 0, 0, 1, 1, 2, 2,  3,  3,  4,  4,  5,  5,  6,
                                   6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11, 12, 12, 13, 13};
static const int kClenOrder[19] = {16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15};

static int length_symbol(int length, bool use_284) {
  if (length == 258 && use_284) return 284;
  int index = 28;
  while (kLengthBase[index] > length) index--;
  return 257 + index;
}

static int dist_symbol(int distance) {
  int index = 29;
  while (kDistBase[index] > distance) index--;
  return index;
}

// ============================================================================
// zlib
// ============================================================================

const std::vector<ZlibSetting>& zlib_settings() {
  static const std::vector<ZlibSetting> settings = {
      {"level0", 0, Z_DEFAULT_STRATEGY},  {"level1", 1, Z_DEFAULT_STRATEGY},
      {"level6", 6, Z_DEFAULT_STRATEGY},  {"level9", 9, Z_DEFAULT_STRATEGY},
      {"filtered", 6, Z_FILTERED},        {"huffman_only", 6, Z_HUFFMAN_ONLY},
      {"rle", 6, Z_RLE},                  {"fixed", 6, Z_FIXED},
  };
  return settings;
}

Bytes zlib_deflate(const Bytes& data, int level, int strategy, int window_log) {
  z_stream stream;
  std::memset(&stream, 0, sizeof(stream));
  deflateInit2(&stream, level, Z_DEFLATED, -window_log, 8, strategy);
  Bytes out(deflateBound(&stream, data.size()) + 64);
  stream.next_in = const_cast<Bytes::value_type*>(data.data());
  stream.avail_in = data.size();
  stream.next_out = out.data();
  stream.avail_out = out.size();
  deflate(&stream, Z_FINISH);
  out.resize(stream.total_out);
  deflateEnd(&stream);
  return out;
}

bool zlib_inflate(const Bytes& stream, Bytes* out, size_t* consumed) {
  z_stream state;
  std::memset(&state, 0, sizeof(state));
  inflateInit2(&state, -15);
  state.next_in = const_cast<Bytes::value_type*>(stream.data());
  state.avail_in = stream.size();
  out->clear();
  uint8_t chunk[16384];
  int ret;
  do {
    state.next_out = chunk;
    state.avail_out = sizeof(chunk);
    ret = inflate(&state, Z_NO_FLUSH);
    out->insert(out->end(), chunk, chunk + (sizeof(chunk) - state.avail_out));
  } while (ret == Z_OK && (state.avail_in > 0 || state.avail_out == 0));
  if (consumed) *consumed = state.total_in;
  inflateEnd(&state);
  return ret == Z_STREAM_END;
}

// ============================================================================
// Bit writer
// ============================================================================

void BitWriter::bits(uint32_t value, int count) {
  for (int i = 0; i < count; i++) {
    if (bit_count_ % 8 == 0) bytes_.push_back(0);
    if ((value >> i) & 1) bytes_.back() |= 1 << (bit_count_ % 8);
    bit_count_++;
  }
}

void BitWriter::huffman(uint32_t code, int length) {
  for (int i = length - 1; i >= 0; i--) bits((code >> i) & 1, 1);
}

void BitWriter::align() {
  while (bit_count_ % 8) bits(0, 1);
}

void BitWriter::byte(uint8_t value) { bits(value, 8); }

// ============================================================================
// Tokens
// ============================================================================

Token literal(uint8_t value) {
  Token token;
  token.literal = value;
  return token;
}

Token match(int length, int distance, bool use_284) {
  Token token;
  token.is_match = true;
  token.length = length;
  token.distance = distance;
  token.use_284 = use_284;
  return token;
}

std::vector<Token> literals(const Bytes& data) {
  std::vector<Token> tokens;
  for (uint8_t value : data) tokens.push_back(literal(value));
  return tokens;
}

Bytes expand(const std::vector<Token>& tokens, const Bytes& history) {
  Bytes out = history;
  for (const Token& token : tokens) {
    if (!token.is_match) {
      out.push_back(token.literal);
      continue;
    }
    for (int i = 0; i < token.length; i++) {
      size_t from = out.size() - token.distance;
      out.push_back(from < out.size() ? out[from] : 0);
    }
  }
  return Bytes(out.begin() + history.size(), out.end());
}

// ============================================================================
// Codes
// ============================================================================

static std::vector<uint8_t> huffman_lengths(const std::vector<uint32_t>& counts) {
  struct Node {
    uint64_t weight;
    int id;
  };
  struct Heavier {
    bool operator()(const Node& a, const Node& b) const {
      return a.weight != b.weight ? a.weight > b.weight : a.id > b.id;
    }
  };
  std::priority_queue<Node, std::vector<Node>, Heavier> heap;
  std::vector<int> parent;
  int symbols = counts.size();
  parent.assign(symbols, -1);
  for (int s = 0; s < symbols; s++)
    if (counts[s]) heap.push({counts[s], s});
  while (heap.size() > 1) {
    Node a = heap.top();
    heap.pop();
    Node b = heap.top();
    heap.pop();
    int id = parent.size();
    parent.push_back(-1);
    parent[a.id] = id;
    parent[b.id] = id;
    heap.push({a.weight + b.weight, id});
  }
  std::vector<uint8_t> lengths(symbols, 0);
  for (int s = 0; s < symbols; s++) {
    if (!counts[s]) continue;
    int depth = 0;
    for (int node = s; parent[node] >= 0; node = parent[node]) depth++;
    lengths[s] = depth;
  }
  return lengths;
}

std::vector<uint8_t> limited_lengths(const std::vector<uint32_t>& counts, int limit) {
  std::vector<uint32_t> scaled = counts;
  int used = 0;
  for (uint32_t count : counts) used += count > 0;
  if (used == 1) {
    // One symbol gets a partner so that the code is complete
    std::vector<uint8_t> lengths(counts.size(), 0);
    for (size_t s = 0; s < counts.size(); s++)
      if (counts[s]) lengths[s] = 1;
    lengths[counts[0] ? 1 : 0] = 1;
    return lengths;
  }
  for (;;) {
    std::vector<uint8_t> lengths = huffman_lengths(scaled);
    if (*std::max_element(lengths.begin(), lengths.end()) <= limit) return lengths;
    for (uint32_t& count : scaled)
      if (count) count = (count + 1) / 2;
  }
}

std::vector<uint16_t> canonical(const std::vector<uint8_t>& lengths) {
  uint32_t count[16] = {0};
  uint32_t next[16] = {0};
  for (uint8_t length : lengths) count[length & 15]++;
  count[0] = 0;
  uint32_t code = 0;
  for (int bits = 1; bits < 16; bits++) {
    code = (code + count[bits - 1]) << 1;
    next[bits] = code;
  }
  std::vector<uint16_t> codes(lengths.size(), 0);
  for (size_t s = 0; s < lengths.size(); s++)
    if (lengths[s]) codes[s] = next[lengths[s]]++ & ((1u << lengths[s]) - 1);
  return codes;
}

// ============================================================================
// Blocks
// ============================================================================

static void put_symbols(BitWriter& writer, const std::vector<Token>& tokens,
                        const std::vector<uint8_t>& ll_len, const std::vector<uint16_t>& ll_code,
                        const std::vector<uint8_t>& d_len, const std::vector<uint16_t>& d_code) {
  for (const Token& token : tokens) {
    if (!token.is_match) {
      writer.huffman(ll_code[token.literal], ll_len[token.literal]);
      continue;
    }
    int symbol = length_symbol(token.length, token.use_284);
    writer.huffman(ll_code[symbol], ll_len[symbol]);
    writer.bits(token.length - kLengthBase[symbol - 257], kLengthExtra[symbol - 257]);
    int dsym = dist_symbol(token.distance);
    writer.huffman(d_code[dsym], d_len[dsym]);
    writer.bits(token.distance - kDistBase[dsym], kDistExtra[dsym]);
  }
  writer.huffman(ll_code[256], ll_len[256]);
}

static std::vector<uint8_t> fixed_litlen() {
  std::vector<uint8_t> lengths(288);
  for (int s = 0; s < 288; s++) lengths[s] = s < 144 ? 8 : s < 256 ? 9 : s < 280 ? 7 : 8;
  return lengths;
}

void put_stored(BitWriter& writer, const uint8_t* data, size_t size, bool final) {
  writer.bits(final, 1);
  writer.bits(0, 2);
  writer.align();
  writer.bits(size, 16);
  writer.bits(~size & 0xFFFF, 16);
  for (size_t i = 0; i < size; i++) writer.byte(data[i]);
}

void put_fixed(BitWriter& writer, const std::vector<Token>& tokens, bool final) {
  writer.bits(final, 1);
  writer.bits(1, 2);
  std::vector<uint8_t> ll_len = fixed_litlen();
  std::vector<uint8_t> d_len(32, 5);
  put_symbols(writer, tokens, ll_len, canonical(ll_len), d_len, canonical(d_len));
}

static std::vector<std::pair<int, int>> run_length(const std::vector<uint8_t>& lengths) {
  std::vector<std::pair<int, int>> runs;
  size_t i = 0;
  while (i < lengths.size()) {
    int value = lengths[i];
    size_t run = 1;
    while (i + run < lengths.size() && lengths[i + run] == value) run++;
    i += run;
    if (value == 0) {
      while (run >= 11) {
        size_t n = std::min<size_t>(run, 138);
        runs.push_back({18, int(n - 11)});
        run -= n;
      }
      if (run >= 3) {
        runs.push_back({17, int(run - 3)});
        run = 0;
      }
      for (; run; run--) runs.push_back({0, 0});
    } else {
      runs.push_back({value, 0});
      run--;
      while (run >= 3) {
        size_t n = std::min<size_t>(run, 6);
        runs.push_back({16, int(n - 3)});
        run -= n;
      }
      for (; run; run--) runs.push_back({value, 0});
    }
  }
  return runs;
}

RawHeader make_header(const std::vector<uint8_t>& litlen_lengths,
                      const std::vector<uint8_t>& dist_lengths) {
  RawHeader header;
  header.hlit = 257;
  for (int s = 0; s < (int)litlen_lengths.size(); s++)
    if (litlen_lengths[s]) header.hlit = std::max(header.hlit, s + 1);
  header.hdist = 1;
  for (int s = 0; s < (int)dist_lengths.size(); s++)
    if (dist_lengths[s]) header.hdist = std::max(header.hdist, s + 1);
  std::vector<uint8_t> joined(litlen_lengths.begin(), litlen_lengths.begin() + header.hlit);
  for (int s = 0; s < header.hdist; s++) joined.push_back(s < (int)dist_lengths.size() ? dist_lengths[s] : 0);
  header.runs = run_length(joined);
  std::vector<uint32_t> counts(19, 0);
  for (auto& run : header.runs) counts[run.first]++;
  header.clen = limited_lengths(counts, 7);
  header.hclen = 19;
  while (header.hclen > 4 && header.clen[kClenOrder[header.hclen - 1]] == 0) header.hclen--;
  return header;
}

void put_raw_dynamic(BitWriter& writer, const RawHeader& header, bool final) {
  writer.bits(final, 1);
  writer.bits(2, 2);
  writer.bits(header.hlit - 257, 5);
  writer.bits(header.hdist - 1, 5);
  writer.bits(header.hclen - 4, 4);
  for (int i = 0; i < header.hclen; i++) writer.bits(header.clen[kClenOrder[i]], 3);
  std::vector<uint16_t> codes = canonical(header.clen);
  for (auto& run : header.runs) {
    writer.huffman(codes[run.first], header.clen[run.first]);
    if (run.first == 16) writer.bits(run.second, 2);
    if (run.first == 17) writer.bits(run.second, 3);
    if (run.first == 18) writer.bits(run.second, 7);
  }
}

// Dynamic block from code lengths that the caller chose
static void put_dynamic_lengths(BitWriter& writer, const std::vector<Token>& tokens,
                                const std::vector<uint8_t>& ll_len, const std::vector<uint8_t>& d_len,
                                bool final) {
  put_raw_dynamic(writer, make_header(ll_len, d_len), final);
  put_symbols(writer, tokens, ll_len, canonical(ll_len), d_len, canonical(d_len));
}

void put_dynamic(BitWriter& writer, const std::vector<Token>& tokens, bool final) {
  std::vector<uint32_t> ll_count(286, 0), d_count(30, 0);
  for (const Token& token : tokens) {
    if (!token.is_match) {
      ll_count[token.literal]++;
    } else {
      ll_count[length_symbol(token.length, token.use_284)]++;
      d_count[dist_symbol(token.distance)]++;
    }
  }
  ll_count[256]++;
  std::vector<uint8_t> ll_len = limited_lengths(ll_count, 15);
  std::vector<uint8_t> d_len(30, 0);
  bool any_dist = std::any_of(d_count.begin(), d_count.end(), [](uint32_t c) { return c > 0; });
  if (any_dist) {
    d_len = limited_lengths(d_count, 15);
  } else {
    d_len[0] = d_len[1] = 1;
  }
  put_dynamic_lengths(writer, tokens, ll_len, d_len, final);
}

Bytes fixed_stream(const std::vector<Token>& tokens) {
  BitWriter writer;
  put_fixed(writer, tokens, true);
  return writer.bytes();
}

Bytes dynamic_stream(const std::vector<Token>& tokens) {
  BitWriter writer;
  put_dynamic(writer, tokens, true);
  return writer.bytes();
}

Bytes stored_stream(const Bytes& data, size_t block_size) {
  BitWriter writer;
  size_t pos = 0;
  do {
    size_t size = std::min(block_size, data.size() - pos);
    put_stored(writer, data.data() + pos, size, pos + size == data.size());
    pos += size;
  } while (pos < data.size());
  return writer.bytes();
}

Bytes empty_stored_stream(int count, const Bytes& tail) {
  BitWriter writer;
  for (int i = 0; i < count; i++) put_stored(writer, nullptr, 0, false);
  size_t pos = 0;
  do {
    size_t size = std::min<size_t>(65535, tail.size() - pos);
    put_stored(writer, tail.data() + pos, size, pos + size == tail.size());
    pos += size;
  } while (pos < tail.size());
  return writer.bytes();
}

// ============================================================================
// Decoder cycle bound
// ============================================================================

// The code-length code has two codes of one bit, for symbols 1 and 18, so
// HCLEN reaches symbol 1 at 18 entries. Two runs of 18 zero the 256
// literals, then end of block and the one distance get length 1 each.
Bytes rebuild_stream(int pairs) {
  RawHeader header;
  header.hlit = 257;
  header.hdist = 1;
  header.hclen = 18;
  header.clen[1] = 1;
  header.clen[18] = 1;
  header.runs = {{18, 127}, {18, 107}, {1, 0}, {1, 0}};
  BitWriter writer;
  for (int i = 0; i < pairs; i++) {
    put_raw_dynamic(writer, header, false);
    writer.huffman(0, 1);
    put_fixed(writer, {}, i + 1 == pairs);
  }
  return writer.bytes();
}

// ============================================================================
// Chosen matches
// ============================================================================

Bytes random_bytes(uint64_t seed, size_t size) {
  std::mt19937_64 rng(seed);
  Bytes out(size);
  for (auto& value : out) value = rng();
  return out;
}

Bytes runs_bytes(uint64_t seed, size_t size) {
  std::mt19937_64 rng(seed);
  Bytes out;
  while (out.size() < size) {
    uint8_t value = "abcdefgh \n"[rng() % 10];
    size_t run = 1 + rng() % 12;
    for (size_t i = 0; i < run && out.size() < size; i++) out.push_back(value);
  }
  return out;
}

std::vector<Token> match_tokens(uint64_t seed, int prefix_len, int length, int distance,
                                bool use_284) {
  std::mt19937_64 rng(seed);
  std::vector<Token> tokens;
  for (int i = 0; i < prefix_len; i++) tokens.push_back(literal('a' + rng() % 26));
  tokens.push_back(match(length, distance, use_284));
  for (int i = 0; i < 5; i++) tokens.push_back(literal('0' + rng() % 10));
  return tokens;
}

Bytes window_stream(uint64_t seed, uint32_t prefix_len, int distance, int length,
                    Bytes* expected) {
  Bytes prefix = random_bytes(seed, prefix_len);
  BitWriter writer;
  for (size_t pos = 0; pos < prefix.size(); pos += 65535) {
    size_t size = std::min<size_t>(65535, prefix.size() - pos);
    put_stored(writer, prefix.data() + pos, size, false);
  }
  std::vector<Token> tokens = {match(length, distance), literal('z')};
  put_fixed(writer, tokens, true);
  if (expected) {
    *expected = prefix;
    Bytes tail = expand(tokens, prefix);
    expected->insert(expected->end(), tail.begin(), tail.end());
  }
  return writer.bytes();
}

// ============================================================================
// Hostile edits
// ============================================================================

Bytes truncate(const Bytes& stream, size_t size) {
  return Bytes(stream.begin(), stream.begin() + std::min(size, stream.size()));
}

Bytes flip_bit(const Bytes& stream, size_t bit) {
  Bytes out = stream;
  if (!out.empty()) out[(bit / 8) % out.size()] ^= 1 << (bit % 8);
  return out;
}

Bytes append(const Bytes& stream, const Bytes& tail) {
  Bytes out = stream;
  out.insert(out.end(), tail.begin(), tail.end());
  return out;
}

// ============================================================================
// Directed error streams
// ============================================================================

// Lengths of a small complete literal/length code: 'a' to 'd', end of block,
// two length symbols, and a complete distance code of two symbols
static void small_code(std::vector<uint8_t>* ll_len, std::vector<uint8_t>* d_len) {
  ll_len->assign(286, 0);
  (*ll_len)['a'] = 2;
  (*ll_len)['b'] = 3;
  (*ll_len)['c'] = 3;
  (*ll_len)['d'] = 3;
  (*ll_len)[256] = 3;
  (*ll_len)[257] = 3;
  (*ll_len)[260] = 3;
  d_len->assign(30, 0);
  (*d_len)[0] = 1;
  (*d_len)[3] = 1;
}

static std::vector<Token> small_tokens() {
  return {literal('a'), literal('b'), match(3, 1), literal('c'), match(6, 4), literal('d')};
}

// A block with the given lengths and tokens, padded with a few spare bytes so
// that errors are met before the input ends
static Bytes lengths_stream(const std::vector<uint8_t>& ll_len, const std::vector<uint8_t>& d_len,
                            const std::vector<Token>& tokens, bool spare) {
  BitWriter writer;
  put_dynamic_lengths(writer, tokens, ll_len, d_len, true);
  if (spare) writer.bits(0, 32);
  return writer.bytes();
}

static Bytes header_stream(const RawHeader& header) {
  BitWriter writer;
  put_raw_dynamic(writer, header, true);
  writer.bits(0, 40);
  return writer.bytes();
}

std::vector<Case> header_cases() {
  std::vector<Case> cases;
  std::vector<uint8_t> ll_len, d_len;
  small_code(&ll_len, &d_len);
  RawHeader good = make_header(ll_len, d_len);
  cases.push_back({"hdr_valid_small", lengths_stream(ll_len, d_len, small_tokens(), false),
                   dfl::ST_OK});

  // HLIT and HDIST fields
  for (int hlit : {287, 288}) {
    RawHeader header = good;
    header.hlit = hlit;
    cases.push_back({"hdr_hlit_" + std::to_string(hlit), header_stream(header), dfl::ST_HEADER});
  }
  for (int hdist : {31, 32}) {
    RawHeader header = good;
    header.hdist = hdist;
    cases.push_back({"hdr_hdist_" + std::to_string(hdist), header_stream(header), dfl::ST_HEADER});
  }

  // Code-length code
  {
    RawHeader header = good;
    header.clen.assign(19, 0);
    header.clen[0] = header.clen[2] = header.clen[3] = 1;
    cases.push_back({"hdr_clen_oversubscribed", header_stream(header), dfl::ST_HEADER});
    header.clen.assign(19, 0);
    header.clen[0] = 1;
    header.clen[3] = 2;
    cases.push_back({"hdr_clen_incomplete", header_stream(header), dfl::ST_HEADER});
    header.clen.assign(19, 0);
    header.clen[18] = 1;
    cases.push_back({"hdr_clen_single", header_stream(header), dfl::ST_HEADER});
    header.clen.assign(19, 0);
    cases.push_back({"hdr_clen_empty", header_stream(header), dfl::ST_HEADER});
  }

  // Runs
  {
    RawHeader header = good;
    header.runs.insert(header.runs.begin(), {16, 0});
    cases.push_back({"hdr_repeat_first", header_stream(header), dfl::ST_HEADER});
  }
  {
    // A code-length code with every symbol, so that any run symbol can be sent
    RawHeader base = good;
    base.clen = limited_lengths(std::vector<uint32_t>(19, 1), 7);
    base.hclen = 19;

    // The last run starts at the last length and passes the end by two
    RawHeader header = base;
    header.runs.back() = {16, 0};
    cases.push_back({"hdr_repeat_past_end", header_stream(header), dfl::ST_HEADER});
    header.runs.back() = {17, 0};
    cases.push_back({"hdr_zeros17_past_end", header_stream(header), dfl::ST_HEADER});
    header.runs.back() = {18, 0};
    cases.push_back({"hdr_zeros18_past_end", header_stream(header), dfl::ST_HEADER});

    // Lengths of 5 run from symbol 280 across into the distance lengths:
    // 136 codes of 8 bits, 144 of 9 and 6 of 5 fill the literal/length code
    std::vector<uint8_t> ll(286, 5), dl(30, 5);
    for (int s = 0; s < 280; s++) ll[s] = s < 136 ? 8 : 9;
    dl[28] = dl[29] = 4;
    cases.push_back({"hdr_repeat_crosses", lengths_stream(ll, dl, small_tokens(), false),
                     dfl::ST_OK});
  }

  // Literal/length code checks
  {
    std::vector<uint8_t> ll = ll_len;
    ll[256] = 0;
    ll[258] = 3;
    cases.push_back({"hdr_no_eob", lengths_stream(ll, d_len, {literal('a')}, true), dfl::ST_HEADER});
    ll = ll_len;
    ll['e'] = 2;
    cases.push_back({"hdr_litlen_oversubscribed", lengths_stream(ll, d_len, {literal('a')}, true),
                     dfl::ST_HEADER});
    ll = ll_len;
    ll[260] = 0;
    cases.push_back({"hdr_litlen_incomplete", lengths_stream(ll, d_len, {literal('a')}, true),
                     dfl::ST_HEADER});
    ll.assign(286, 0);
    ll[256] = 2;
    cases.push_back({"hdr_litlen_single_2bit", lengths_stream(ll, d_len, {}, true), dfl::ST_HEADER});
    ll.assign(286, 0);
    ll[256] = 1;
    cases.push_back({"hdr_litlen_single_eob", lengths_stream(ll, d_len, {}, false), dfl::ST_OK});
  }

  // Distance code checks
  {
    std::vector<uint8_t> dl = d_len;
    dl[5] = 1;
    cases.push_back({"hdr_dist_oversubscribed", lengths_stream(ll_len, dl, {literal('a')}, true),
                     dfl::ST_HEADER});
    dl.assign(30, 0);
    dl[0] = 1;
    dl[3] = 2;
    cases.push_back({"hdr_dist_incomplete", lengths_stream(ll_len, dl, {literal('a')}, true),
                     dfl::ST_HEADER});
    dl.assign(30, 0);
    dl[2] = 2;
    cases.push_back({"hdr_dist_single_2bit", lengths_stream(ll_len, dl, {literal('a')}, true),
                     dfl::ST_HEADER});
    dl.assign(30, 0);
    dl[0] = 1;
    cases.push_back({"hdr_dist_single",
                     lengths_stream(ll_len, dl, {literal('a'), match(3, 1), literal('b')}, false),
                     dfl::ST_OK});
    dl.assign(30, 0);
    cases.push_back({"hdr_dist_empty", lengths_stream(ll_len, dl, {literal('a'), literal('c')}, false),
                     dfl::ST_OK});
  }
  return cases;
}

std::vector<Case> block_cases() {
  std::vector<Case> cases;
  {
    BitWriter writer;
    writer.bits(1, 1);
    writer.bits(3, 2);
    writer.bits(0, 21);
    cases.push_back({"blk_type3_first", writer.bytes(), dfl::ST_BLOCK_TYPE});
  }
  {
    BitWriter writer;
    put_fixed(writer, literals({'x', 'y'}), false);
    writer.bits(0, 1);
    writer.bits(3, 2);
    writer.bits(0, 21);
    cases.push_back({"blk_type3_after_fixed", writer.bytes(), dfl::ST_BLOCK_TYPE});
  }
  {
    BitWriter writer;
    Bytes data = {'s', 't'};
    put_stored(writer, data.data(), data.size(), false);
    writer.bits(1, 1);
    writer.bits(3, 2);
    writer.bits(0, 13);
    cases.push_back({"blk_type3_after_stored", writer.bytes(), dfl::ST_BLOCK_TYPE});
  }
  {
    BitWriter writer;
    writer.bits(1, 1);
    writer.bits(0, 2);
    writer.align();
    writer.bits(3, 16);
    writer.bits(0xFFFD, 16);
    writer.bits(0x414243, 24);
    cases.push_back({"blk_stored_nlen_bad", writer.bytes(), dfl::ST_STORED});
  }
  {
    BitWriter writer;
    writer.bits(1, 1);
    writer.bits(0, 2);
    writer.align();
    writer.bits(0, 16);
    writer.bits(0x0000, 16);
    cases.push_back({"blk_stored_nlen_zero", writer.bytes(), dfl::ST_STORED});
  }
  {
    // Nonzero padding before LEN and after the final block is not checked
    BitWriter writer;
    writer.bits(0, 1);
    writer.bits(0, 2);
    writer.bits(0x1F, 5);
    writer.bits(2, 16);
    writer.bits(0xFFFD, 16);
    writer.bits(0x4241, 16);
    put_fixed(writer, literals({'c'}), true);
    writer.bits(0x7F, 8 - writer.bit_count() % 8);
    cases.push_back({"blk_padding_ones", writer.bytes(), dfl::ST_OK});
  }
  cases.push_back({"blk_stored_empty", stored_stream({}), dfl::ST_OK});
  cases.push_back({"blk_fixed_empty", fixed_stream({}), dfl::ST_OK});
  cases.push_back({"blk_trailing_one", append(fixed_stream(literals({'q'})), {0}), dfl::ST_TRAILING});
  cases.push_back({"blk_trailing_nine", append(stored_stream({1, 2, 3}), Bytes(9, 0x55)),
                   dfl::ST_TRAILING});
  {
    BitWriter writer;
    put_fixed(writer, literals({'a', 'b'}), false);
    put_dynamic(writer, small_tokens(), false);
    Bytes data = {'s', 't', 'o'};
    put_stored(writer, data.data(), data.size(), false);
    put_fixed(writer, {literal('e'), match(3, 3)}, true);
    cases.push_back({"blk_mixed_types", writer.bytes(), dfl::ST_OK});
  }
  return cases;
}

std::vector<Case> symbol_cases() {
  std::vector<Case> cases;
  std::vector<uint8_t> ll_fixed = fixed_litlen();
  std::vector<uint16_t> fixed_codes = canonical(ll_fixed);
  for (int symbol : {286, 287}) {
    BitWriter writer;
    writer.bits(1, 1);
    writer.bits(1, 2);
    writer.huffman(fixed_codes['a'], 8);
    writer.huffman(fixed_codes[symbol], 8);
    writer.bits(0, 24);
    cases.push_back({"sym_fixed_" + std::to_string(symbol), writer.bytes(), dfl::ST_SYMBOL});
  }
  for (int symbol : {30, 31}) {
    BitWriter writer;
    writer.bits(1, 1);
    writer.bits(1, 2);
    writer.huffman(fixed_codes['a'], 8);
    writer.huffman(fixed_codes[257], 7);
    writer.huffman(symbol, 5);
    writer.bits(0, 24);
    cases.push_back({"sym_fixed_dist_" + std::to_string(symbol), writer.bytes(), dfl::ST_SYMBOL});
  }
  {
    // Single end-of-block code 0; the bit 1 matches nothing
    std::vector<uint8_t> ll(286, 0), dl(30, 0);
    ll[256] = 1;
    dl[0] = 1;
    dl[1] = 1;
    BitWriter writer;
    put_raw_dynamic(writer, make_header(ll, dl), true);
    writer.bits(1, 1);
    writer.bits(0, 16);
    cases.push_back({"sym_litlen_single_unmatched", writer.bytes(), dfl::ST_SYMBOL});
  }
  {
    // Single distance code 0; the bit 1 matches nothing
    std::vector<uint8_t> ll(286, 0), dl(30, 0);
    ll['a'] = 1;
    ll[256] = 2;
    ll[257] = 2;
    dl[0] = 1;
    std::vector<uint16_t> codes = canonical(ll);
    BitWriter writer;
    put_raw_dynamic(writer, make_header(ll, dl), true);
    writer.huffman(codes['a'], 1);
    writer.huffman(codes[257], 2);
    writer.bits(0, 1);
    writer.huffman(codes[257], 2);
    writer.bits(1, 1);
    writer.bits(0, 16);
    cases.push_back({"sym_dist_single_unmatched", writer.bytes(), dfl::ST_SYMBOL});
  }
  {
    // Empty distance code, then a length symbol
    std::vector<uint8_t> ll(286, 0), dl(30, 0);
    ll['a'] = 1;
    ll[256] = 2;
    ll[257] = 2;
    std::vector<uint16_t> codes = canonical(ll);
    BitWriter writer;
    put_raw_dynamic(writer, make_header(ll, dl), true);
    writer.huffman(codes['a'], 1);
    writer.huffman(codes[257], 2);
    writer.bits(0, 24);
    cases.push_back({"sym_dist_empty_used", writer.bytes(), dfl::ST_SYMBOL});
  }
  cases.push_back({"sym_len258_285", fixed_stream(match_tokens(3, 5, 258, 5, false)), dfl::ST_OK});
  cases.push_back({"sym_len258_284", fixed_stream(match_tokens(4, 5, 258, 5, true)), dfl::ST_OK});
  cases.push_back({"sym_len258_284_dynamic", dynamic_stream(match_tokens(5, 9, 258, 9, true)),
                   dfl::ST_OK});
  cases.push_back({"sym_dist_before_start", fixed_stream({literal('a'), match(4, 2)}),
                   dfl::ST_DISTANCE});
  cases.push_back({"sym_dist_first", fixed_stream({match(3, 1)}), dfl::ST_DISTANCE});
  return cases;
}

// ============================================================================
// Packets
// ============================================================================

const char* framing_name(int framing) {
  static const char* const names[] = {"ok",       "keep_zero", "keep_gap", "keep_over",
                                      "short_partial", "early_end", "late_end", "late_tail"};
  return framing >= 0 && framing < FRAME_CLASSES ? names[framing] : "?";
}

Packet framed_packet(const Bytes& stream, int framing, size_t at) {
  Packet packet;
  for (size_t pos = 0; pos < stream.size() || pos == 0; pos += 8) {
    dfl::Beat beat;
    for (size_t i = 0; i < 8 && pos + i < stream.size(); i++) {
      beat.data |= uint64_t(stream[pos + i]) << (8 * i);
      beat.keep |= 1 << i;
    }
    beat.last = pos + 8 >= stream.size();
    packet.beats.push_back(beat);
  }
  packet.job_in_len = stream.size();
  size_t beats = packet.beats.size();
  at = std::min(at, beats - 1);
  auto keep_bits = [](uint8_t keep) { return __builtin_popcount(keep); };
  switch (framing) {
    case FRAME_KEEP_ZERO:
      packet.beats[at].keep = 0;
      break;
    case FRAME_KEEP_GAP:
      packet.beats[at].keep = 0x05;
      break;
    case FRAME_KEEP_OVER: {
      int bits = keep_bits(packet.beats[at].keep);
      if (bits < 2 && at > 0) {
        at--;
        bits = 8;
      }
      packet.job_in_len = 8 * at + std::max(1, bits - 1 - int(at % 3));
      if (bits < 2) packet.beats[at].keep = 0x03;
      break;
    }
    case FRAME_SHORT_PARTIAL:
      if (at + 1 < beats) {
        packet.beats[at].keep = 0x0F;
      } else {
        packet.job_in_len += 8;
        packet.beats[at].last = false;
        if (packet.beats[at].keep == 0xFF) packet.beats[at].keep = 0x0F;
        dfl::Beat tail;
        tail.keep = 0xFF;
        tail.last = true;
        packet.beats.push_back(tail);
      }
      break;
    case FRAME_EARLY_END:
      packet.job_in_len += 1 + at % 9;
      break;
    case FRAME_LATE_END:
      if (at + 1 < beats) {
        packet.job_in_len = 8 * (at + 1);
        break;
      }
      // fall through
    case FRAME_LATE_TAIL: {
      packet.beats.back().last = false;
      dfl::Beat tail;
      tail.data = 0x0123456789ABCDEFull;
      tail.keep = 0xFF;
      tail.last = true;
      packet.beats.push_back(tail);
      break;
    }
    default:
      break;
  }
  return packet;
}

}  // namespace dfl_streams
