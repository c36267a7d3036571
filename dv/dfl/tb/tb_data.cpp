// ============================================================================
// tb_data.cpp : DEFLATE test stimulus helpers
// ============================================================================

#include <zlib.h>

#include <algorithm>

#include "dfl_corpus.h"
#include "tb_env.h"

namespace tb {

std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t length) {
  std::vector<uint8_t> bytes(length);
  for (size_t i = 0; i < length; ++i) bytes[i] = static_cast<uint8_t>(rng() >> 24);
  return bytes;
}

std::vector<uint8_t> text_bytes(uint64_t seed, size_t length) { return dfl::corpus_text(seed, length); }

std::vector<uint8_t> planted_bytes(std::mt19937_64& rng, size_t length, int repeats) {
  std::vector<uint8_t> bytes = random_bytes(rng, length);
  if (length < 64) return bytes;
  for (int i = 0; i < repeats; ++i) {
    const size_t span = 4 + rng() % 60;
    const size_t distance = span + rng() % std::min<size_t>(30000, length - span);
    if (distance + span > length) continue;
    const size_t target = distance + rng() % (length - distance - span + 1);
    std::copy_n(bytes.begin() + (target - distance), span, bytes.begin() + target);
  }
  return bytes;
}

std::vector<uint8_t> zlib_deflate(const std::vector<uint8_t>& input, int level, int strategy) {
  z_stream stream{};
  deflateInit2(&stream, level, Z_DEFLATED, -15, 8, strategy);
  std::vector<uint8_t> output(deflateBound(&stream, static_cast<uLong>(input.size())) + 16);
  stream.next_in = const_cast<Bytef*>(input.data());
  stream.avail_in = static_cast<uInt>(input.size());
  stream.next_out = output.data();
  stream.avail_out = static_cast<uInt>(output.size());
  deflate(&stream, Z_FINISH);
  output.resize(stream.total_out);
  deflateEnd(&stream);
  return output;
}

std::vector<uint8_t> packet_bytes(const std::vector<dfl::Beat>& packet) {
  std::vector<uint8_t> bytes;
  bytes.reserve(packet.size() * 8);
  for (const dfl::Beat& beat : packet) {
    for (int i = 0; i < 8; ++i) {
      if (beat.keep & (1 << i)) bytes.push_back(static_cast<uint8_t>(beat.data >> (8 * i)));
    }
  }
  return bytes;
}

}  // namespace tb
