// ============================================================================
// tb_check.cpp : OpenSSL and liblz4 checks
// ============================================================================

#include "tb_check.h"

#include <lz4.h>
#include <lz4hc.h>
#include <openssl/evp.h>

#include <cstdio>
#include <cstring>
#include <stdexcept>

namespace tb {

namespace {

const EVP_CIPHER* gcm_cipher(bool aes256) { return aes256 ? EVP_aes_256_gcm() : EVP_aes_128_gcm(); }

std::array<uint8_t, 12> iv_of(const std::array<uint8_t, 12>& salt, uint64_t seq) {
  std::array<uint8_t, 12> iv = salt;
  for (int i = 0; i < 8; ++i) iv[4 + i] ^= static_cast<uint8_t>(seq >> (56 - 8 * i));
  return iv;
}

}  // namespace

// ============================================================================
// GCM
// ============================================================================

bool ossl_gcm_open(bool aes256, const uint8_t* key, const uint8_t* iv, const uint8_t* aad,
                   size_t aad_length, const uint8_t* ciphertext, size_t length, const uint8_t* tag,
                   std::vector<uint8_t>& plaintext) {
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  int produced = 0;
  int final_produced = 0;
  plaintext.assign(length + 16, 0);
  bool ok = EVP_DecryptInit_ex(context, gcm_cipher(aes256), nullptr, nullptr, nullptr) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1;
  ok = ok && EVP_DecryptInit_ex(context, nullptr, nullptr, key, iv) == 1;
  ok = ok && EVP_DecryptUpdate(context, nullptr, &produced, aad, static_cast<int>(aad_length)) == 1;
  ok = ok && EVP_DecryptUpdate(context, plaintext.data(), &produced, ciphertext,
                               static_cast<int>(length)) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_TAG, 16, const_cast<uint8_t*>(tag)) == 1;
  ok = ok && EVP_DecryptFinal_ex(context, plaintext.data() + produced, &final_produced) == 1;
  EVP_CIPHER_CTX_free(context);
  plaintext.resize(length);
  return ok;
}

void ossl_gcm_seal(bool aes256, const uint8_t* key, const uint8_t* iv, const uint8_t* aad,
                   size_t aad_length, const uint8_t* plaintext, size_t length,
                   std::vector<uint8_t>& ciphertext, uint8_t tag[16]) {
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  int produced = 0;
  int final_produced = 0;
  ciphertext.assign(length + 16, 0);
  bool ok = EVP_EncryptInit_ex(context, gcm_cipher(aes256), nullptr, nullptr, nullptr) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1;
  ok = ok && EVP_EncryptInit_ex(context, nullptr, nullptr, key, iv) == 1;
  ok = ok && EVP_EncryptUpdate(context, nullptr, &produced, aad, static_cast<int>(aad_length)) == 1;
  ok = ok && EVP_EncryptUpdate(context, ciphertext.data(), &produced, plaintext,
                               static_cast<int>(length)) == 1;
  ok = ok && EVP_EncryptFinal_ex(context, ciphertext.data() + produced, &final_produced) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_GET_TAG, 16, tag) == 1;
  EVP_CIPHER_CTX_free(context);
  ciphertext.resize(length);
  if (!ok) throw std::runtime_error("libcrypto GCM encrypt failed");
}

// ============================================================================
// LZ4
// ============================================================================

long lz4_block_length(const uint8_t* payload, size_t available, size_t plain_length) {
  size_t in = 0;
  size_t out = 0;
  for (;;) {
    if (in >= available) return -1;
    const uint8_t token = payload[in++];
    size_t literals = token >> 4;
    if (literals == 15) {
      uint8_t extension = 255;
      while (extension == 255) {
        if (in >= available) return -1;
        extension = payload[in++];
        literals += extension;
      }
    }
    in += literals;
    out += literals;
    if (in > available || out > plain_length) return -1;
    if (out == plain_length) return static_cast<long>(in);
    if (in + 2 > available) return -1;
    in += 2;
    size_t match = (token & 15) + 4;
    if ((token & 15) == 15) {
      uint8_t extension = 255;
      while (extension == 255) {
        if (in >= available) return -1;
        extension = payload[in++];
        match += extension;
      }
    }
    out += match;
  }
}

std::vector<uint8_t> lz4_reference_block(const std::vector<uint8_t>& plaintext, Lz4Mode mode) {
  std::vector<uint8_t> block(LZ4_compressBound(static_cast<int>(plaintext.size())) + 16);
  static const char kEmpty[1] = {0};
  const char* source = plaintext.empty() ? kEmpty : reinterpret_cast<const char*>(plaintext.data());
  char* destination = reinterpret_cast<char*>(block.data());
  const int source_size = static_cast<int>(plaintext.size());
  const int capacity = static_cast<int>(block.size());
  const int produced = (mode == Lz4Mode::kHc)
                           ? LZ4_compress_HC(source, destination, source_size, capacity, LZ4HC_CLEVEL_MAX)
                           : LZ4_compress_default(source, destination, source_size, capacity);
  if (produced <= 0) throw std::runtime_error("liblz4 compress failed");
  block.resize(produced);
  return block;
}

// ============================================================================
// Records
// ============================================================================

std::vector<uint8_t> ossl_build_record(int ctx, bool aes256, const uint8_t* key,
                                       const std::array<uint8_t, 12>& salt, uint64_t seq,
                                       size_t plain_length, uint8_t flag,
                                       const std::vector<uint8_t>& payload, int granule_bytes) {
  const size_t body_length = 3 + payload.size();
  const size_t bucket = (body_length + granule_bytes - 1) / granule_bytes * granule_bytes;
  std::vector<uint8_t> body(bucket, 0);
  body[0] = static_cast<uint8_t>(plain_length);
  body[1] = static_cast<uint8_t>(plain_length >> 8);
  body[2] = flag;
  std::memcpy(body.data() + 3, payload.data(), payload.size());

  uint8_t header[16] = {};
  header[0] = 0x01;
  header[1] = static_cast<uint8_t>(ctx);
  header[2] = static_cast<uint8_t>(bucket / 64);
  header[3] = static_cast<uint8_t>((bucket / 64) >> 8);
  for (int i = 0; i < 8; ++i) header[8 + i] = static_cast<uint8_t>(seq >> (8 * i));

  const std::array<uint8_t, 12> iv = iv_of(salt, seq);
  std::vector<uint8_t> ciphertext;
  uint8_t tag[16];
  ossl_gcm_seal(aes256, key, iv.data(), header, 16, body.data(), body.size(), ciphertext, tag);

  std::vector<uint8_t> record(header, header + 16);
  record.insert(record.end(), ciphertext.begin(), ciphertext.end());
  record.insert(record.end(), tag, tag + 16);
  return record;
}

std::string check_sealed_record(const std::vector<uint8_t>& record, bool aes256, const uint8_t* key,
                                const std::array<uint8_t, 12>& salt,
                                const std::vector<uint8_t>& plaintext) {
  char text[256];
  if (record.size() < 96 || (record.size() - 32) % 64 != 0) {
    std::snprintf(text, sizeof(text), "sealed length %zu is not 64k + 32", record.size());
    return text;
  }
  const size_t bucket = record.size() - 32;
  uint64_t seq = 0;
  for (int i = 0; i < 8; ++i) seq |= static_cast<uint64_t>(record[8 + i]) << (8 * i);
  const std::array<uint8_t, 12> iv = iv_of(salt, seq);

  std::vector<uint8_t> body;
  if (!ossl_gcm_open(aes256, key, iv.data(), record.data(), 16, record.data() + 16, bucket,
                     record.data() + 16 + bucket, body)) {
    return "libcrypto rejected the tag";
  }

  const size_t length = body[0] | (static_cast<size_t>(body[1]) << 8);
  if (length != plaintext.size()) {
    std::snprintf(text, sizeof(text), "inner length %zu, plaintext %zu", length, plaintext.size());
    return text;
  }
  if (body[2] == 0x00) {
    for (size_t i = 0; i < length; ++i) {
      if (body[3 + i] == plaintext[i]) continue;
      std::string seen;
      std::string expected;
      char byte_text[4];
      for (size_t k = i; k < length && k < i + 16; ++k) {
        std::snprintf(byte_text, sizeof(byte_text), "%02x", body[3 + k]);
        seen += byte_text;
        std::snprintf(byte_text, sizeof(byte_text), "%02x", plaintext[k]);
        expected += byte_text;
      }
      std::snprintf(text, sizeof(text), "raw payload differs from byte %zu of %zu: %s, expected %s", i, length,
                    seen.c_str(), expected.c_str());
      return text;
    }
    return "";
  }
  if (body[2] != 0x01) return "bad flag";

  const long block = lz4_block_length(body.data() + 3, bucket - 3, length);
  if (block < 0) return "LZ4 block does not parse";
  if (static_cast<size_t>(block) >= length) return "LZ4 payload not shorter than the plaintext";
  std::vector<uint8_t> decoded(length + 1);
  const int produced = LZ4_decompress_safe(reinterpret_cast<const char*>(body.data() + 3),
                                           reinterpret_cast<char*>(decoded.data()),
                                           static_cast<int>(block), static_cast<int>(length));
  if (produced != static_cast<int>(length)) {
    std::snprintf(text, sizeof(text), "liblz4 returned %d for %zu bytes", produced, length);
    return text;
  }
  if (std::memcmp(decoded.data(), plaintext.data(), length) != 0) return "liblz4 output differs";
  for (size_t i = 3 + block; i < bucket; ++i) {
    if (body[i] != 0) return "nonzero padding";
  }
  return "";
}

}  // namespace tb
