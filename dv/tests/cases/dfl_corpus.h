// ============================================================================
// dfl_corpus.h : seeded English-like text for the DEFLATE tests
// ============================================================================

#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace dfl {

// Prose of exactly the given length in lines of at most 72 columns, the same
// for the same seed
std::vector<uint8_t> corpus_text(uint64_t seed, size_t length);

// One block of 8,191 literals whose code-length code has leaves two levels
// past the 7-bit limit; no 4-byte sequence repeats, so nothing matches
std::vector<uint8_t> deep_code_length_tree();

}  // namespace dfl
