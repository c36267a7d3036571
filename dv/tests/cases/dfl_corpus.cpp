// ============================================================================
// dfl_corpus.cpp : seeded English-like text for the DEFLATE tests
// ============================================================================

#include "dfl_corpus.h"

#include <algorithm>
#include <string>
#include <unordered_set>

namespace dfl {

namespace {

// ============================================================================
// Word lists
// ============================================================================

// Ordered from common to rare; picks favour the front of each list
const char* const kFunctionWords[] = {
    "the",  "of",    "and",   "to",    "a",     "in",    "that",  "is",    "was",   "it",
    "for",  "on",    "with",  "as",    "by",    "at",    "from",  "this",  "but",   "not",
    "or",   "which", "be",    "are",   "had",   "have",  "were",  "their", "an",    "they",
    "all",  "his",   "her",   "one",   "there", "when",  "would", "so",    "been",  "if",
    "into", "more",  "some",  "only",  "no",    "other", "than",  "then",  "its",   "over"};

const char* const kNouns[] = {
    "time",     "people",   "way",       "day",        "man",       "thing",    "woman",
    "life",     "child",    "world",     "school",     "state",     "family",   "student",
    "group",    "country",  "problem",   "hand",       "part",      "place",    "case",
    "week",     "company",  "system",    "program",    "question",  "work",     "government",
    "number",   "night",    "point",     "home",       "water",     "room",     "mother",
    "area",     "money",    "story",     "fact",       "month",     "lot",      "right",
    "study",    "book",     "eye",       "job",        "word",      "business", "issue",
    "side",     "kind",     "head",      "house",      "service",   "friend",   "father",
    "power",    "hour",     "game",      "line",       "end",       "member",   "law",
    "car",      "city",     "community", "name",       "president", "team",     "minute",
    "idea",     "kid",      "body",      "information", "back",     "parent",   "face",
    "others",   "level",    "office",    "door",       "health",    "person",   "art",
    "war",      "history",  "party",     "result",     "change",    "morning",  "reason",
    "research", "girl",     "guy",       "moment",     "air",       "teacher",  "force",
    "education", "river",   "valley",    "engine",     "harbour",   "garden",   "letter"};

const char* const kVerbs[] = {
    "said",      "made",     "went",     "took",      "came",     "saw",       "knew",
    "got",       "gave",     "found",    "thought",   "told",     "became",    "left",
    "felt",      "brought",  "began",    "kept",      "held",     "wrote",     "stood",
    "heard",     "let",      "meant",    "set",       "met",      "ran",       "paid",
    "sat",       "spoke",    "lay",      "led",       "read",     "grew",      "lost",
    "fell",      "sent",     "built",    "understood", "drew",    "broke",     "spent",
    "rose",      "drove",    "bought",   "wore",      "chose",    "carried",   "watched",
    "followed",  "opened",   "walked",   "offered",   "remembered", "considered", "appeared",
    "waited",    "served",   "reached",  "turned",    "decided",  "returned",  "explained"};

const char* const kAdjectives[] = {
    "good",    "new",       "first",   "last",     "long",     "great",    "little",
    "own",     "other",     "old",     "right",    "big",      "high",     "different",
    "small",   "large",     "next",    "early",    "young",    "important", "few",
    "public",  "bad",       "same",    "able",     "late",     "hard",     "major",
    "better",  "economic",  "strong",  "possible", "whole",    "free",     "military",
    "true",    "federal",   "international", "full", "special", "easy",    "clear",
    "recent",  "certain",   "personal", "open",    "red",      "difficult", "available",
    "likely",  "short",     "single",  "medical",  "current",  "wrong",    "private",
    "quiet",   "narrow",    "distant", "bright",   "cold",     "warm",     "heavy"};

const char* const kAdverbs[] = {"also",  "very",    "often",   "still",   "never",  "always",
                                "again", "perhaps", "already", "quickly", "slowly", "rarely",
                                "almost", "soon",   "together", "finally", "simply", "nearly"};

const char* const kNames[] = {"Anna",   "Thomas", "Margaret", "Henry",  "Clara",   "Walter",
                              "Edith",  "Samuel", "Louisa",   "Arthur", "Rose",    "Daniel",
                              "London", "Boston", "Paris",    "Vienna", "Madrid",  "Lisbon"};

// ============================================================================
// Generator
// ============================================================================

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed * 0x2545F4914F6CDD1Dull + 0x9E3779B97F4A7C15ull) {}

  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }

  uint32_t below(uint32_t bound) { return static_cast<uint32_t>(next() % bound); }

 private:
  uint64_t state_;
};

// The smaller of two draws, so earlier words come up more often
template <size_t N>
std::string pick(Rng& rng, const char* const (&list)[N]) {
  const uint32_t first = rng.below(N);
  const uint32_t second = rng.below(N);
  return list[first < second ? first : second];
}

std::string noun_phrase(Rng& rng) {
  std::string phrase;
  const uint32_t form = rng.below(10);
  if (form < 2) return pick(rng, kNames);
  phrase = form < 6 ? "the " : form < 8 ? "a " : "their ";
  if (rng.below(3) == 0) phrase += pick(rng, kAdjectives) + " ";
  phrase += pick(rng, kNouns);
  if (phrase.compare(0, 2, "a ") == 0 && std::string("aeiou").find(phrase[2]) != std::string::npos) {
    phrase.insert(1, "n");
  }
  return phrase;
}

std::string sentence(Rng& rng) {
  std::string text = noun_phrase(rng);
  if (rng.below(4) == 0) text += " " + pick(rng, kAdverbs);
  text += " " + pick(rng, kVerbs) + " " + noun_phrase(rng);

  const uint32_t clauses = rng.below(4);
  for (uint32_t i = 0; i < clauses; ++i) {
    const uint32_t form = rng.below(4);
    if (form == 0) {
      text += ", " + pick(rng, kFunctionWords) + " " + noun_phrase(rng);
    } else if (form == 1) {
      text += " " + pick(rng, kFunctionWords) + " " + noun_phrase(rng);
    } else if (form == 2) {
      text += ", and " + noun_phrase(rng) + " " + pick(rng, kVerbs) + " " + noun_phrase(rng);
    } else {
      text += " " + pick(rng, kFunctionWords) + " " + pick(rng, kFunctionWords) + " " + noun_phrase(rng);
    }
  }
  text[0] = static_cast<char>(text[0] >= 'a' && text[0] <= 'z' ? text[0] - 32 : text[0]);
  text += rng.below(12) == 0 ? "?" : ".";
  return text;
}

}  // namespace

std::vector<uint8_t> corpus_text(uint64_t seed, size_t length) {
  Rng rng(seed);
  std::string text;
  std::string line;
  text.reserve(length + 128);

  // Paragraphs of filled lines, separated by a blank line
  while (text.size() < length) {
    const uint32_t sentences = 2 + rng.below(6);
    for (uint32_t s = 0; s < sentences; ++s) {
      std::string words = sentence(rng);
      size_t start = 0;
      while (start < words.size()) {
        size_t stop = words.find(' ', start);
        if (stop == std::string::npos) stop = words.size();
        const std::string word = words.substr(start, stop - start);
        start = stop + 1;
        if (!line.empty() && line.size() + 1 + word.size() > 72) {
          text += line + "\n";
          line.clear();
        }
        if (!line.empty()) line += " ";
        line += word;
      }
    }
    text += line + "\n\n";
    line.clear();
  }

  text.resize(length);
  return std::vector<uint8_t>(text.begin(), text.end());
}

// ============================================================================
// Deep code-length tree
// ============================================================================

// Literal code lengths 4 to 13 with these symbol numbers form a complete code
// together with end of block (length 13). With counts of 2^(13 - length) the
// Huffman lengths are exactly these. The run-length symbols of the lengths
// then have counts whose tree is 10 deep against the code-length limit of 7.
std::vector<uint8_t> deep_code_length_tree() {
  const int symbols_of_length[14] = {0, 0, 0, 0, 1, 1, 13, 34, 66, 62, 49, 18, 7, 1};

  // Lengths laid out so that no value repeats next to itself
  std::vector<int> pool;
  for (int length = 13; length >= 4; --length) pool.insert(pool.end(), symbols_of_length[length], length);
  std::stable_sort(pool.begin(), pool.end(), [&](int a, int b) {
    return symbols_of_length[a] > symbols_of_length[b];
  });
  std::vector<int> spread(pool.size());
  size_t slot = 0;
  for (int value : pool) {
    spread[slot] = value;
    slot += 2;
    if (slot >= spread.size()) slot = 1;
  }

  // One run of three zeros and one lone zero, away from each other
  std::vector<int> lengths;
  for (size_t i = 0; i < spread.size(); ++i) {
    if (i == 40) lengths.insert(lengths.end(), {0, 0, 0});
    if (i == 200) lengths.push_back(0);
    lengths.push_back(spread[i]);
  }

  // Bytes with unique 4-byte sequences, drawn in proportion to what is left
  std::vector<uint32_t> remaining(256, 0);
  size_t total = 0;
  for (int byte = 0; byte < 256; ++byte) {
    if (lengths[byte] > 0) remaining[byte] = 1u << (13 - lengths[byte]);
    total += remaining[byte];
  }
  for (uint64_t seed = 1;; ++seed) {
    Rng rng(seed);
    std::vector<uint32_t> left = remaining;
    std::unordered_set<uint32_t> seen;
    std::vector<uint8_t> bytes;
    size_t left_total = total;
    bool stuck = false;
    while (bytes.size() < total && !stuck) {
      stuck = true;
      for (int attempt = 0; attempt < 64; ++attempt) {
        uint64_t pick_at = rng.next() % left_total;
        int byte = 0;
        while (pick_at >= left[byte]) pick_at -= left[byte++];
        if (bytes.size() >= 3) {
          const size_t n = bytes.size();
          const uint32_t word = bytes[n - 3] | bytes[n - 2] << 8 | bytes[n - 1] << 16 | static_cast<uint32_t>(byte) << 24;
          if (seen.count(word)) continue;
          seen.insert(word);
        }
        bytes.push_back(static_cast<uint8_t>(byte));
        --left[byte];
        --left_total;
        stuck = false;
        break;
      }
    }
    if (!stuck) return bytes;
  }
}

}  // namespace dfl
