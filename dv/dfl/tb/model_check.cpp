// ============================================================================
// model_check.cpp : DEFLATE reference model against zlib
// ============================================================================

#include <zlib.h>

#include <chrono>
#include <cstdio>
#include <cstring>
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

Bytes zlib_deflate(const Bytes& input, int level, int strategy) {
  z_stream z;
  std::memset(&z, 0, sizeof(z));
  deflateInit2(&z, level, Z_DEFLATED, -15, 8, strategy);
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
}

// ============================================================================
// Compress framing
// ============================================================================

// A faulty beat in block k: the output is the whole bytes of blocks before it
void check_compress_framing(const dfl::Params& params, std::mt19937_64& rng) {
  const size_t block_bytes = size_t{1} << params.block_log;
  const Bytes input = dfl::corpus_text(31, 3 * block_bytes + 500);
  const uint32_t length = static_cast<uint32_t>(input.size());
  const dfl::Result full = dfl::compress(params, length, dfl::make_packet(input));

  for (int trial = 0; trial < 12; ++trial) {
    std::vector<dfl::Beat> packet = dfl::make_packet(input);
    const size_t beat = rng() % (packet.size() - 1);
    const int kind = trial % 3;
    if (kind == 0) packet[beat].keep = 0x0F;  // partial beat with tlast low
    if (kind == 1) packet[beat].keep = 0x05;  // not contiguous
    if (kind == 2) {
      packet[beat].last = true;               // early end
      packet.resize(beat + 1);
    }
    const std::string name = "compress framing, beat " + std::to_string(beat) + " (" + build_name(params) + ")";
    const dfl::Result result = dfl::compress(params, length, packet);
    expect(result.status == dfl::ST_FRAMING, name + ": status");
    expect(is_prefix(result.out, full.out), name + ": output is a prefix of the whole stream");
    const Bytes before(input.begin(), input.begin() + beat * 8);
    expect(result.crc == zlib_crc(before), name + ": CRC of the beats before the fault");

    // The blocks before the fault come back, less the bits of a partial last byte
    const Inflated inflated = zlib_inflate(result.out, input.size());
    expect(!inflated.ok && is_prefix(inflated.out, input), name + ": zlib sees a cut prefix");
    const size_t whole_blocks = beat * 8 / block_bytes;
    expect(inflated.out.size() + 300 >= whole_blocks * block_bytes || whole_blocks == 0,
           name + ": blocks before the fault are sent");
    if (whole_blocks == 0) expect(result.out.empty(), name + ": nothing sent before the first block ends");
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
  for (const dfl::Params& params : {default_build(), min_build()}) {
    check_compress_suite(params, rng);
    check_compress_framing(params, rng);
  }
  check_zlib_streams(rng);
  check_hostile(rng);
  report_ratio_and_speed(rng);
  std::printf("%s: model_check, %d checks, %d failures\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}
