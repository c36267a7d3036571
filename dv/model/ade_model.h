// ============================================================================
// ade_model.h : transaction-level model of the record engine
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "ade_crypto.h"
#include "ade_lz4.h"

namespace ade {

// ============================================================================
// Codes
// ============================================================================

enum Err : int {
  kErrOk = 0,
  kErrNoKey = 1,
  kErrLocked = 2,
  kErrLength = 3,
  kErrFraming = 4,
  kErrHeader = 5,
  kErrAuth = 6,
  kErrFormat = 7,
  kErrLz4 = 8,
  kErrZeroized = 9,
};

enum CtxState : int { kEmpty = 0, kLoading = 1, kReady = 2, kLocked = 3 };

enum Op : int { kSeal = 0, kOpen = 1 };

const char* err_name(int code);

// ============================================================================
// Transfers
// ============================================================================

struct Params {
  int num_ctx = 64;
  int max_record = 16384;
  int hash_log = 12;

  int bucket_max() const { return ((max_record + 3 + 4095) / 4096) * 4096; }
  int bucket_code_max() const { return bucket_max() / 64; }
};

struct KeyLoad {
  int ctx = 0;
  bool aes256 = false;
  bool open_only = false;
  std::array<uint8_t, 32> key{};
  std::array<uint8_t, 12> salt{};
  uint64_t seq = 0;
};

struct Job {
  int op = kSeal;
  int ctx = 0;
  int tag = 0;
  int length = 0;   // seal: plaintext length, open: sealed length
  int granule = 0;  // code 0 to 3
};

// One input packet as offered on a stream
struct Packet {
  std::vector<uint8_t> bytes;
  bool bad_keep = false;      // a tkeep pattern the port must reject
  size_t bad_keep_beat = 0;   // beat that carries it
  uint8_t bad_keep_value = 0;  // zero for the default pattern
};

struct Completion {
  int op = kSeal;
  int ctx = 0;
  int tag = 0;
  int err = kErrOk;
  int length = 0;

  std::string str() const;
};

// What one job must produce
struct Outcome {
  Completion cpl;
  std::vector<uint8_t> bytes;  // expected output bytes, or the longest allowed prefix on error
  bool error = false;
  size_t prefix_min = 0;  // on error, the sent prefix is between these lengths
  size_t prefix_max = 0;

  // Seal details for the independent checks
  bool aes256 = false;
  std::array<uint8_t, 32> key{};
  std::array<uint8_t, 12> iv{};
  uint64_t seq = 0;
  int bucket = 0;
  bool compressed = false;
  size_t lz4_length = 0;
  std::vector<uint8_t> plaintext;
};

// ============================================================================
// Model
// ============================================================================

class Model {
 public:
  explicit Model(const Params& params);

  const Params& params() const { return params_; }

  // Events in the order the ports accepted them
  void key_load(const KeyLoad& load);
  Outcome seal(const Job& job, const Packet& packet);
  Outcome open(const Job& job, const Packet& packet);
  void zeroize(int ctx);
  void set_granule_floor(int ctx, int granule);
  void reset();

  // Register view of a context
  int ctx_state(int ctx) const;
  bool ctx_aes256(int ctx) const;
  uint64_t ctx_seq(int ctx) const;
  int ctx_granule_floor(int ctx) const;

  // Stand-alone record functions
  static std::array<uint8_t, 12> make_iv(const std::array<uint8_t, 12>& salt, uint64_t seq);
  static int granule_bytes(int code) { return 64 << (2 * code); }
  std::vector<uint8_t> compress(const std::vector<uint8_t>& plaintext, Lz4Stats* stats = nullptr) const;
  std::vector<uint8_t> build_record(int ctx, bool aes256, const uint8_t* key,
                                    const std::array<uint8_t, 12>& salt, uint64_t seq,
                                    const std::vector<uint8_t>& body) const;

 private:
  struct Context {
    int state = kEmpty;
    bool aes256 = false;
    bool open_only = false;
    std::array<uint8_t, 32> key{};
    std::array<uint8_t, 12> salt{};
    uint64_t seq = 0;
    int granule_floor = 0;
  };

  Params params_;
  std::vector<Context> contexts_;
};

}  // namespace ade
