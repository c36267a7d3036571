// ============================================================================
// tb_check.h : OpenSSL and liblz4 checks
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace tb {

// GCM through libcrypto with a 12-byte IV and a 16-byte tag
bool ossl_gcm_open(bool aes256, const uint8_t* key, const uint8_t* iv, const uint8_t* aad,
                   size_t aad_length, const uint8_t* ciphertext, size_t length, const uint8_t* tag,
                   std::vector<uint8_t>& plaintext);
void ossl_gcm_seal(bool aes256, const uint8_t* key, const uint8_t* iv, const uint8_t* aad,
                   size_t aad_length, const uint8_t* plaintext, size_t length,
                   std::vector<uint8_t>& ciphertext, uint8_t tag[16]);

// Length of the LZ4 block at the start of a padded payload, or -1
long lz4_block_length(const uint8_t* payload, size_t available, size_t plain_length);

// Check one sealed record from the hardware, empty string when it passes
std::string check_sealed_record(const std::vector<uint8_t>& record, bool aes256, const uint8_t* key,
                                const std::array<uint8_t, 12>& salt,
                                const std::vector<uint8_t>& plaintext);

// A sealed record whose payload liblz4 made, encrypted by libcrypto
enum class Lz4Mode { kDefault, kHc };
std::vector<uint8_t> lz4_reference_block(const std::vector<uint8_t>& plaintext, Lz4Mode mode);
std::vector<uint8_t> ossl_build_record(int ctx, bool aes256, const uint8_t* key,
                                       const std::array<uint8_t, 12>& salt, uint64_t seq,
                                       size_t plain_length, uint8_t flag,
                                       const std::vector<uint8_t>& payload, int granule_bytes);

}  // namespace tb
