// ============================================================================
// ade_crypto.h : AES and GCM for the reference model
// ============================================================================

#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace ade {

class Aes {
 public:
  void set_key(const uint8_t* key, bool aes256);
  void encrypt(const uint8_t in[16], uint8_t out[16]) const;
  int rounds() const { return rounds_; }
  const uint8_t* round_keys() const { return round_keys_; }

 private:
  int rounds_ = 10;
  uint8_t round_keys_[240] = {};
};

// Multiply x by h in GF(2^128) with the GCM bit order, result in x
void gf128_mul(uint8_t x[16], const uint8_t h[16]);

// GCM with a 12-byte IV
void gcm_j0(const uint8_t iv[12], uint8_t j0[16]);
void gcm_inc32(uint8_t counter[16]);
void gcm_crypt(const Aes& aes, const uint8_t iv[12], const uint8_t* in, size_t length,
               uint8_t* out);
void gcm_tag(const Aes& aes, const uint8_t iv[12], const uint8_t* aad, size_t aad_length,
             const uint8_t* ciphertext, size_t length, uint8_t tag[16]);

}  // namespace ade
