// ============================================================================
// ade_crypto.cpp : AES-128/256, GHASH and GCM
// ============================================================================

#include "ade_crypto.h"

#include <cstring>

namespace ade {

namespace {

// ============================================================================
// Tables
// ============================================================================

const uint8_t kSbox[256] = {
    0x63, 0x7c, 0x77, 0x7b, 0xf2, 0x6b, 0x6f, 0xc5, 0x30, 0x01, 0x67, 0x2b, 0xfe, 0xd7, 0xab, 0x76,
    0xca, 0x82, 0xc9, 0x7d, 0xfa, 0x59, 0x47, 0xf0, 0xad, 0xd4, 0xa2, 0xaf, 0x9c, 0xa4, 0x72, 0xc0,
    0xb7, 0xfd, 0x93, 0x26, 0x36, 0x3f, 0xf7, 0xcc, 0x34, 0xa5, 0xe5, 0xf1, 0x71, 0xd8, 0x31, 0x15,
    0x04, 0xc7, 0x23, 0xc3, 0x18, 0x96, 0x05, 0x9a, 0x07, 0x12, 0x80, 0xe2, 0xeb, 0x27, 0xb2, 0x75,
    0x09, 0x83, 0x2c, 0x1a, 0x1b, 0x6e, 0x5a, 0xa0, 0x52, 0x3b, 0xd6, 0xb3, 0x29, 0xe3, 0x2f, 0x84,
    0x53, 0xd1, 0x00, 0xed, 0x20, 0xfc, 0xb1, 0x5b, 0x6a, 0xcb, 0xbe, 0x39, 0x4a, 0x4c, 0x58, 0xcf,
    0xd0, 0xef, 0xaa, 0xfb, 0x43, 0x4d, 0x33, 0x85, 0x45, 0xf9, 0x02, 0x7f, 0x50, 0x3c, 0x9f, 0xa8,
    0x51, 0xa3, 0x40, 0x8f, 0x92, 0x9d, 0x38, 0xf5, 0xbc, 0xb6, 0xda, 0x21, 0x10, 0xff, 0xf3, 0xd2,
    0xcd, 0x0c, 0x13, 0xec, 0x5f, 0x97, 0x44, 0x17, 0xc4, 0xa7, 0x7e, 0x3d, 0x64, 0x5d, 0x19, 0x73,
    0x60, 0x81, 0x4f, 0xdc, 0x22, 0x2a, 0x90, 0x88, 0x46, 0xee, 0xb8, 0x14, 0xde, 0x5e, 0x0b, 0xdb,
    0xe0, 0x32, 0x3a, 0x0a, 0x49, 0x06, 0x24, 0x5c, 0xc2, 0xd3, 0xac, 0x62, 0x91, 0x95, 0xe4, 0x79,
    0xe7, 0xc8, 0x37, 0x6d, 0x8d, 0xd5, 0x4e, 0xa9, 0x6c, 0x56, 0xf4, 0xea, 0x65, 0x7a, 0xae, 0x08,
    0xba, 0x78, 0x25, 0x2e, 0x1c, 0xa6, 0xb4, 0xc6, 0xe8, 0xdd, 0x74, 0x1f, 0x4b, 0xbd, 0x8b, 0x8a,
    0x70, 0x3e, 0xb5, 0x66, 0x48, 0x03, 0xf6, 0x0e, 0x61, 0x35, 0x57, 0xb9, 0x86, 0xc1, 0x1d, 0x9e,
    0xe1, 0xf8, 0x98, 0x11, 0x69, 0xd9, 0x8e, 0x94, 0x9b, 0x1e, 0x87, 0xe9, 0xce, 0x55, 0x28, 0xdf,
    0x8c, 0xa1, 0x89, 0x0d, 0xbf, 0xe6, 0x42, 0x68, 0x41, 0x99, 0x2d, 0x0f, 0xb0, 0x54, 0xbb, 0x16};

uint8_t xtime(uint8_t value) {
  return static_cast<uint8_t>((value << 1) ^ ((value & 0x80) ? 0x1b : 0x00));
}

}  // namespace

// ============================================================================
// AES
// ============================================================================

void Aes::set_key(const uint8_t* key, bool aes256) {
  const int key_words = aes256 ? 8 : 4;
  rounds_ = aes256 ? 14 : 10;
  const int total_words = 4 * (rounds_ + 1);
  std::memset(round_keys_, 0, sizeof(round_keys_));
  std::memcpy(round_keys_, key, 4 * key_words);

  uint8_t rcon = 0x01;
  for (int i = key_words; i < total_words; ++i) {
    uint8_t temp[4];
    std::memcpy(temp, &round_keys_[4 * (i - 1)], 4);
    if (i % key_words == 0) {
      const uint8_t first = temp[0];
      temp[0] = static_cast<uint8_t>(kSbox[temp[1]] ^ rcon);
      temp[1] = kSbox[temp[2]];
      temp[2] = kSbox[temp[3]];
      temp[3] = kSbox[first];
      rcon = xtime(rcon);
    } else if (key_words == 8 && i % key_words == 4) {
      for (int k = 0; k < 4; ++k) temp[k] = kSbox[temp[k]];
    }
    for (int k = 0; k < 4; ++k) {
      round_keys_[4 * i + k] = static_cast<uint8_t>(round_keys_[4 * (i - key_words) + k] ^ temp[k]);
    }
  }
}

void Aes::encrypt(const uint8_t in[16], uint8_t out[16]) const {
  uint8_t state[16];
  for (int i = 0; i < 16; ++i) state[i] = in[i] ^ round_keys_[i];

  for (int round = 1; round <= rounds_; ++round) {
    // SubBytes and ShiftRows, column-major state
    uint8_t shifted[16];
    for (int col = 0; col < 4; ++col) {
      for (int row = 0; row < 4; ++row) {
        shifted[4 * col + row] = kSbox[state[4 * ((col + row) % 4) + row]];
      }
    }

    // MixColumns
    if (round != rounds_) {
      for (int col = 0; col < 4; ++col) {
        uint8_t* c = &shifted[4 * col];
        const uint8_t a0 = c[0], a1 = c[1], a2 = c[2], a3 = c[3];
        const uint8_t all = a0 ^ a1 ^ a2 ^ a3;
        c[0] = static_cast<uint8_t>(a0 ^ all ^ xtime(a0 ^ a1));
        c[1] = static_cast<uint8_t>(a1 ^ all ^ xtime(a1 ^ a2));
        c[2] = static_cast<uint8_t>(a2 ^ all ^ xtime(a2 ^ a3));
        c[3] = static_cast<uint8_t>(a3 ^ all ^ xtime(a3 ^ a0));
      }
    }

    // AddRoundKey
    for (int i = 0; i < 16; ++i) state[i] = shifted[i] ^ round_keys_[16 * round + i];
  }
  std::memcpy(out, state, 16);
}

// ============================================================================
// GHASH
// ============================================================================

void gf128_mul(uint8_t x[16], const uint8_t h[16]) {
  uint8_t z[16] = {};
  uint8_t v[16];
  std::memcpy(v, h, 16);
  for (int bit = 0; bit < 128; ++bit) {
    if (x[bit / 8] & (0x80 >> (bit % 8))) {
      for (int i = 0; i < 16; ++i) z[i] ^= v[i];
    }
    const bool carry = v[15] & 1;
    for (int i = 15; i > 0; --i) v[i] = static_cast<uint8_t>((v[i] >> 1) | (v[i - 1] << 7));
    v[0] >>= 1;
    if (carry) v[0] ^= 0xe1;
  }
  std::memcpy(x, z, 16);
}

// ============================================================================
// GCM
// ============================================================================

void gcm_j0(const uint8_t iv[12], uint8_t j0[16]) {
  std::memcpy(j0, iv, 12);
  j0[12] = 0;
  j0[13] = 0;
  j0[14] = 0;
  j0[15] = 1;
}

void gcm_inc32(uint8_t counter[16]) {
  for (int i = 15; i >= 12; --i) {
    if (++counter[i] != 0) break;
  }
}

void gcm_crypt(const Aes& aes, const uint8_t iv[12], const uint8_t* in, size_t length,
               uint8_t* out) {
  uint8_t counter[16];
  gcm_j0(iv, counter);
  for (size_t offset = 0; offset < length; offset += 16) {
    uint8_t keystream[16];
    gcm_inc32(counter);
    aes.encrypt(counter, keystream);
    for (size_t i = 0; i < 16 && offset + i < length; ++i) {
      out[offset + i] = in[offset + i] ^ keystream[i];
    }
  }
}

void gcm_tag(const Aes& aes, const uint8_t iv[12], const uint8_t* aad, size_t aad_length,
             const uint8_t* ciphertext, size_t length, uint8_t tag[16]) {
  uint8_t zero[16] = {};
  uint8_t h[16];
  aes.encrypt(zero, h);

  uint8_t acc[16] = {};
  auto absorb = [&](const uint8_t* data, size_t size) {
    for (size_t offset = 0; offset < size; offset += 16) {
      for (size_t i = 0; i < 16 && offset + i < size; ++i) acc[i] ^= data[offset + i];
      gf128_mul(acc, h);
    }
  };
  absorb(aad, aad_length);
  absorb(ciphertext, length);

  // Length block
  uint8_t lengths[16];
  const uint64_t aad_bits = static_cast<uint64_t>(aad_length) * 8;
  const uint64_t data_bits = static_cast<uint64_t>(length) * 8;
  for (int i = 0; i < 8; ++i) {
    lengths[i] = static_cast<uint8_t>(aad_bits >> (56 - 8 * i));
    lengths[8 + i] = static_cast<uint8_t>(data_bits >> (56 - 8 * i));
  }
  absorb(lengths, 16);

  uint8_t j0[16];
  uint8_t mask[16];
  gcm_j0(iv, j0);
  aes.encrypt(j0, mask);
  for (int i = 0; i < 16; ++i) tag[i] = acc[i] ^ mask[i];
}

}  // namespace ade
