// ============================================================================
// model_check.cpp : reference model against libcrypto and liblz4
// ============================================================================

#include <lz4.h>

#include <cstdio>
#include <cstring>
#include <random>
#include <string>

#include "ade_model.h"
#include "corpus.h"
#include "tb_check.h"

namespace {

int failures = 0;

void expect(bool condition, const std::string& what) {
  if (condition) return;
  ++failures;
  if (failures <= 20) std::printf("FAIL: %s\n", what.c_str());
}

std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t length) {
  std::vector<uint8_t> bytes(length);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(rng());
  return bytes;
}

// Sixteen distinct words shuffled, about one short match per window
std::vector<uint8_t> word_shuffle(std::mt19937_64& rng, size_t length) {
  uint8_t words[16][8];
  for (auto& word : words) {
    for (auto& byte : word) byte = static_cast<uint8_t>(rng());
  }
  std::vector<uint8_t> bytes;
  while (bytes.size() < length) {
    const auto& word = words[rng() % 16];
    bytes.insert(bytes.end(), word, word + 8);
  }
  bytes.resize(length);
  return bytes;
}

// ============================================================================
// Checks
// ============================================================================

void check_gcm(std::mt19937_64& rng) {
  for (int trial = 0; trial < 200; ++trial) {
    const bool aes256 = trial & 1;
    const auto key = random_bytes(rng, 32);
    const auto iv = random_bytes(rng, 12);
    const auto aad = random_bytes(rng, 16);
    const size_t length = (trial < 100) ? rng() % 80 : rng() % 4096;
    const auto plaintext = random_bytes(rng, length);

    ade::Aes aes;
    aes.set_key(key.data(), aes256);
    std::vector<uint8_t> ciphertext(length);
    uint8_t tag[16];
    ade::gcm_crypt(aes, iv.data(), plaintext.data(), length, ciphertext.data());
    ade::gcm_tag(aes, iv.data(), aad.data(), 16, ciphertext.data(), length, tag);

    std::vector<uint8_t> reference;
    uint8_t reference_tag[16];
    tb::ossl_gcm_seal(aes256, key.data(), iv.data(), aad.data(), 16, plaintext.data(), length,
                      reference, reference_tag);
    expect(reference == ciphertext, "GCM ciphertext, trial " + std::to_string(trial));
    expect(std::memcmp(tag, reference_tag, 16) == 0, "GCM tag, trial " + std::to_string(trial));
  }
}

void check_compressor(std::mt19937_64& rng, const ade::Model& model) {
  size_t model_total = 0;
  size_t reference_total = 0;
  size_t text_total = 0;
  for (int trial = 0; trial < 300; ++trial) {
    size_t length = (trial < 64) ? trial : 1 + rng() % 16384;
    if (trial % 50 == 7) length = 16384;
    std::vector<uint8_t> plaintext;
    switch (trial % 4) {
      case 0: plaintext = random_bytes(rng, length); break;
      case 1: plaintext = ade::corpus_text(rng(), length); break;
      case 2: plaintext = word_shuffle(rng, length); break;
      default:
        plaintext = random_bytes(rng, length);
        for (size_t i = 0; i < length; ++i) plaintext[i] = static_cast<uint8_t>(plaintext[i] % 3);
        break;
    }
    const std::string name = "compress trial " + std::to_string(trial) + " length " +
                             std::to_string(length);

    const std::vector<uint8_t> block = model.compress(plaintext);
    std::vector<uint8_t> decoded(length + 8);
    const int produced = LZ4_decompress_safe(reinterpret_cast<const char*>(block.data()),
                                             reinterpret_cast<char*>(decoded.data()),
                                             static_cast<int>(block.size()), static_cast<int>(length));
    expect(produced == static_cast<int>(length), name + ": liblz4 size");
    expect(length == 0 || std::memcmp(decoded.data(), plaintext.data(), length) == 0, name + ": liblz4 data");

    // Checked decoder on our block and on liblz4's blocks, followed by padding
    for (int source = 0; source < 3; ++source) {
      std::vector<uint8_t> payload =
          source == 0 ? block
                      : tb::lz4_reference_block(plaintext, source == 1 ? tb::Lz4Mode::kDefault
                                                                       : tb::Lz4Mode::kHc);
      payload.resize(payload.size() + rng() % 64, 0);
      ade::DecodeResult result = ade::lz4_decode_checked(payload.data(), payload.size(), length, 16384);
      expect(result.status == ade::DecodeStatus::kOk && result.output == plaintext,
             name + ": checked decoder, source " + std::to_string(source));
    }

    if (trial % 4 == 1 && length >= 4096) {
      text_total += length;
      model_total += block.size();
      reference_total += tb::lz4_reference_block(plaintext, tb::Lz4Mode::kDefault).size();
    }
  }
  std::printf("text corpus: %zu bytes, model %zu, liblz4 default %zu, ratio %.3f\n", text_total,
              model_total, reference_total,
              reference_total ? static_cast<double>(model_total) / reference_total : 0.0);
}

void check_malformed() {
  struct Case {
    const char* name;
    std::vector<uint8_t> payload;
    size_t length;
    bool ok;
  };
  std::vector<uint8_t> chain = {0xf0};
  chain.insert(chain.end(), 129, 255);
  chain.push_back(0);
  const std::vector<Case> cases = {
      {"literals only", {0x40, 'a', 'b', 'c', 'd'}, 4, true},
      {"zero offset", {0x14, 'a', 0x00, 0x00, 0x00}, 9, false},
      {"offset before start", {0x14, 'a', 0x02, 0x00, 0x00}, 9, false},
      {"overlapping match", {0x14, 'a', 0x01, 0x00, 0x00}, 9, true},
      {"literal run past end", {0x50, 'a', 'b'}, 5, false},
      {"match past L", {0x14, 'a', 0x01, 0x00}, 4, false},
      {"chain of 255", chain, 7, false},
      {"payload ends early", {0x10, 'a', 0x01, 0x00}, 9, false},
  };
  for (const Case& item : cases) {
    ade::DecodeResult result =
        ade::lz4_decode_checked(item.payload.data(), item.payload.size(), item.length, 1024);
    expect((result.status == ade::DecodeStatus::kOk) == item.ok, std::string("malformed: ") + item.name);
  }
}

void check_records(std::mt19937_64& rng) {
  ade::Params params;
  ade::Model model(params);
  for (int ctx = 0; ctx < 4; ++ctx) {
    ade::KeyLoad load;
    load.ctx = ctx;
    load.aes256 = ctx & 1;
    for (auto& byte : load.key) byte = static_cast<uint8_t>(rng());
    for (auto& byte : load.salt) byte = static_cast<uint8_t>(rng());
    load.seq = rng();
    model.key_load(load);
    std::array<uint8_t, 32> key = load.key;
    if (!load.aes256) std::fill(key.begin() + 16, key.end(), 0);

    for (int trial = 0; trial < 20; ++trial) {
      const size_t length = (trial < 4) ? trial : rng() % 16385;
      ade::Job job;
      job.op = ade::kSeal;
      job.ctx = ctx;
      job.tag = trial;
      job.length = static_cast<int>(length);
      job.granule = trial % 4;
      ade::Packet packet;
      packet.bytes = (trial & 1) ? ade::corpus_text(rng(), length) : random_bytes(rng, length);
      const ade::Outcome sealed = model.seal(job, packet);
      const std::string name = "record ctx " + std::to_string(ctx) + " trial " + std::to_string(trial);
      expect(sealed.cpl.err == ade::kErrOk, name + ": seal error");
      expect(tb::check_sealed_record(sealed.bytes, load.aes256, key.data(), load.salt, packet.bytes) == "",
             name + ": " + tb::check_sealed_record(sealed.bytes, load.aes256, key.data(), load.salt, packet.bytes));

      ade::Job open_job;
      open_job.op = ade::kOpen;
      open_job.ctx = ctx;
      open_job.length = static_cast<int>(sealed.bytes.size());
      ade::Packet record;
      record.bytes = sealed.bytes;
      const ade::Outcome opened = model.open(open_job, record);
      expect(opened.cpl.err == ade::kErrOk && opened.bytes == packet.bytes, name + ": open");

      record.bytes[16 + rng() % (record.bytes.size() - 16)] ^= 0x01;
      expect(model.open(open_job, record).cpl.err == ade::kErrAuth, name + ": tamper");
    }
  }
}

// Bytes sent before the error beat of an LZ4 error
void check_error_prefix(std::mt19937_64& rng) {
  ade::Params params;
  ade::Model model(params);
  ade::KeyLoad load;
  load.ctx = 3;
  for (auto& byte : load.key) byte = static_cast<uint8_t>(rng());
  for (auto& byte : load.salt) byte = static_cast<uint8_t>(rng());
  model.key_load(load);
  std::array<uint8_t, 32> key = load.key;
  std::fill(key.begin() + 16, key.end(), 0);

  struct Case {
    const char* name;
    size_t length;
    std::vector<uint8_t> payload;
    size_t sent;
  };
  std::vector<uint8_t> twenty = {0xf4, 5};
  for (int i = 0; i < 20; ++i) twenty.push_back(static_cast<uint8_t>('a' + i));
  std::vector<uint8_t> zero_offset = twenty;
  zero_offset.insert(zero_offset.end(), {0x00, 0x00});
  std::vector<uint8_t> filled = {0x4f, 'w', 'x', 'y', 'z', 0x04, 0x00, 0x01, 0x10, 'q'};
  const std::vector<Case> cases = {
      {"error after 20 bytes", 40, zero_offset, 16},
      {"error after 16 bytes, L 17", 17, {0xf0, 1, 'a', 'b', 'c', 'd', 'e', 'f', 'g', 'h', 'i', 'j', 'k', 'l', 'm',
                                          'n', 'o', 'p', 0x00, 0x00}, 16},
      {"error with out equal to L 16", 16, {0x48, 'w', 'x', 'y', 'z', 0x04, 0x00, 0x10, 'q'}, 8},
      {"error with out equal to L", 24, filled, 16},
      {"error at the first token", 0, {0x10, 'a'}, 0},
      {"error after 7 bytes", 30, {0x70, 1, 2, 3, 4, 5, 6, 7, 0x09, 0x00}, 0},
  };
  for (const Case& item : cases) {
    ade::Job job;
    job.op = ade::kOpen;
    job.ctx = 3;
    ade::Packet packet;
    packet.bytes = tb::ossl_build_record(3, false, key.data(), load.salt, 1, item.length, 0x01, item.payload, 64);
    job.length = static_cast<int>(packet.bytes.size());
    const ade::Outcome outcome = model.open(job, packet);
    expect(outcome.cpl.err == ade::kErrLz4, std::string("prefix: ") + item.name + ": not an LZ4 error");
    expect(outcome.prefix_min == item.sent && outcome.prefix_max == item.sent && outcome.bytes.size() == item.sent,
           std::string("prefix: ") + item.name + ": " + std::to_string(outcome.prefix_max) + " bytes");
  }
}

}  // namespace

int main() {
  std::mt19937_64 rng(20240601);
  ade::Params params;
  ade::Model model(params);
  check_gcm(rng);
  check_compressor(rng, model);
  check_malformed();
  check_records(rng);
  check_error_prefix(rng);
  std::printf("%s: model_check, %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
