// ============================================================================
// dfl_streams.h : raw DEFLATE stream generators for decompress tests
// ============================================================================

#ifndef DFL_STREAMS_H
#define DFL_STREAMS_H

#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

#include "ade_dfl_model.h"

namespace dfl_streams {

typedef std::vector<uint8_t> Bytes;

// ============================================================================
// zlib
// ============================================================================

struct ZlibSetting {
  const char* name;
  int level;
  int strategy;
};

// Levels 0, 1, 6 and 9, then the four strategies at level 6
const std::vector<ZlibSetting>& zlib_settings();

// Raw deflate (memory level 8) with a window of 2^window_log bytes
Bytes zlib_deflate(const Bytes& data, int level, int strategy, int window_log = 15);

// Raw inflate of a whole stream. True only when the stream ends its final
// block, and then consumed gives the bytes used.
bool zlib_inflate(const Bytes& stream, Bytes* out, size_t* consumed = nullptr);

// ============================================================================
// Bit writer
// ============================================================================

class BitWriter {
 public:
  void bits(uint32_t value, int count);
  void huffman(uint32_t code, int length);
  void align();
  void byte(uint8_t value);
  size_t bit_count() const { return bit_count_; }
  Bytes bytes() const { return bytes_; }

 private:
  Bytes bytes_;
  size_t bit_count_ = 0;
};

// ============================================================================
// Tokens and Huffman blocks
// ============================================================================

struct Token {
  bool is_match = false;
  uint8_t literal = 0;
  uint16_t length = 0;
  uint16_t distance = 0;
  bool use_284 = false;  // length 258 sent as symbol 284 with extra 31
};

Token literal(uint8_t value);
Token match(int length, int distance, bool use_284 = false);
std::vector<Token> literals(const Bytes& data);

// The bytes that the tokens decode to
Bytes expand(const std::vector<Token>& tokens, const Bytes& history = Bytes());

// Huffman code lengths with a length limit (counts halved until they fit)
std::vector<uint8_t> limited_lengths(const std::vector<uint32_t>& counts, int limit);

// Canonical codes of RFC 1951, most significant bit first
std::vector<uint16_t> canonical(const std::vector<uint8_t>& lengths);

void put_stored(BitWriter& writer, const uint8_t* data, size_t size, bool final);
void put_fixed(BitWriter& writer, const std::vector<Token>& tokens, bool final);
void put_dynamic(BitWriter& writer, const std::vector<Token>& tokens, bool final);

// Whole streams of one final block
Bytes fixed_stream(const std::vector<Token>& tokens);
Bytes dynamic_stream(const std::vector<Token>& tokens);

// Stored blocks of at most block_size bytes (one empty final block for no
// data)
Bytes stored_stream(const Bytes& data, size_t block_size = 65535);

// Empty stored blocks, count of them, then the tail in stored blocks with the
// last one final
Bytes empty_stored_stream(int count, const Bytes& tail);

// ============================================================================
// Chosen matches
// ============================================================================

// A literal prefix of prefix_len bytes, then one match, then literals
std::vector<Token> match_tokens(uint64_t seed, int prefix_len, int length, int distance,
                                bool use_284 = false);

// prefix_len literal bytes in stored blocks, then a fixed final block with
// one match at the distance; expected gets the decoded bytes when valid
Bytes window_stream(uint64_t seed, uint32_t prefix_len, int distance, int length,
                    Bytes* expected);

// ============================================================================
// Decoder cycle bound
// ============================================================================

// Pairs of the shortest dynamic block that the decoder accepts (HLIT 257,
// HDIST 1, only end of block coded) and an empty fixed block, so every fixed
// block rebuilds its tables. The last fixed block is final.
Bytes rebuild_stream(int pairs);

// ============================================================================
// Hostile edits
// ============================================================================

Bytes truncate(const Bytes& stream, size_t size);
Bytes flip_bit(const Bytes& stream, size_t bit);
Bytes append(const Bytes& stream, const Bytes& tail);

// ============================================================================
// Directed error streams
// ============================================================================

// A dynamic header written field by field, valid or not. clen gives the
// code-length code lengths by symbol; the run-length symbols are coded with
// the canonical code of clen as it stands.
struct RawHeader {
  int hlit = 257;
  int hdist = 1;
  int hclen = 19;
  std::vector<uint8_t> clen = std::vector<uint8_t>(19, 0);
  std::vector<std::pair<int, int>> runs;  // symbol and extra-bit value
};

void put_raw_dynamic(BitWriter& writer, const RawHeader& header, bool final);

// A header for the given length lists, with run-length coding, as an
// encoder would write it
RawHeader make_header(const std::vector<uint8_t>& litlen_lengths,
                      const std::vector<uint8_t>& dist_lengths);

struct Case {
  std::string name;
  Bytes stream;
  int status;  // status the specification gives for the stream
};

// HEADER, BLOCK_TYPE, STORED and SYMBOL cases, and valid streams at the
// edges of those checks
std::vector<Case> header_cases();
std::vector<Case> block_cases();
std::vector<Case> symbol_cases();

// ============================================================================
// Packets
// ============================================================================

enum Framing {
  FRAME_OK,
  FRAME_KEEP_ZERO,      // a beat with tkeep zero
  FRAME_KEEP_GAP,       // tkeep not contiguous
  FRAME_KEEP_OVER,      // more tkeep bits than the bytes still expected
  FRAME_SHORT_PARTIAL,  // a partial beat with tlast low
  FRAME_EARLY_END,      // tlast before job_in_len bytes
  FRAME_LATE_END,       // job_in_len reached with tlast low
  FRAME_LATE_TAIL,      // the whole stream, then extra beats up to tlast
  FRAME_CLASSES
};

const char* framing_name(int framing);

struct Packet {
  std::vector<dfl::Beat> beats;
  uint32_t job_in_len = 0;
};

// A packet of the stream with the fault at beat index at (clamped to the
// packet)
Packet framed_packet(const Bytes& stream, int framing, size_t at);

// Random data of a few shapes
Bytes random_bytes(uint64_t seed, size_t size);
Bytes runs_bytes(uint64_t seed, size_t size);

}  // namespace dfl_streams

#endif
