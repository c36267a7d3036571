// ============================================================================
// corpus.h : seeded log-line text generator
// ============================================================================

#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace ade {

// Text-like bytes of exactly the given length, the same for the same seed
std::vector<uint8_t> corpus_text(uint64_t seed, size_t length);

}  // namespace ade
