// ============================================================================
// tb_aes.cpp : AES core testbench against OpenSSL AES-ECB
// ============================================================================

#include <openssl/evp.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vade_aes_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// ============================================================================
// Reference cipher
// ============================================================================

struct Block {
  uint8_t b[16];
};

Block aes_encrypt(const uint8_t* key, bool size256, const Block& in) {
  Block out{};
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  int len = 0;
  EVP_EncryptInit_ex(ctx, size256 ? EVP_aes_256_ecb() : EVP_aes_128_ecb(), nullptr, key,
                     nullptr);
  EVP_CIPHER_CTX_set_padding(ctx, 0);
  EVP_EncryptUpdate(ctx, out.b, &len, in.b, 16);
  EVP_CIPHER_CTX_free(ctx);
  return out;
}

// ============================================================================
// Port access
// ============================================================================

template <std::size_t N>
void put_bytes(VlWide<N>& wide, const uint8_t* bytes, int count) {
  for (int word = 0; word < count / 4; word++) {
    wide[word] = uint32_t(bytes[4 * word]) | uint32_t(bytes[4 * word + 1]) << 8 |
                 uint32_t(bytes[4 * word + 2]) << 16 | uint32_t(bytes[4 * word + 3]) << 24;
  }
}

template <std::size_t N>
Block get_block(const VlWide<N>& wide) {
  Block out{};
  for (int i = 0; i < 16; i++) out.b[i] = uint8_t(wide[i / 4] >> (8 * (i % 4)));
  return out;
}

bool same(const Block& a, const Block& b) { return std::memcmp(a.b, b.b, 16) == 0; }

// ============================================================================
// Model state
// ============================================================================

struct Context {
  bool loaded = false;
  bool reserved = false;
  bool size256 = false;
  uint8_t key[32] = {};
};

struct Expect {
  uint64_t due;
  uint64_t issued;
  bool seal;
  int ctx;
  int flags;
  int hpow;
  bool kill;
  Block dout;
  Block din;
};

struct Setup {
  bool driving = false;
  bool pending = false;
  int ctx = 0;
  bool size256 = false;
  uint8_t key[32] = {};
};

class Bench {
 public:
  Bench(uint32_t seed, VerilatedContext* context)
      : rng_(seed), dut_(new Vade_aes_tb{context}) {}

  int run(uint64_t cycles);

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<Vade_aes_tb> dut_;
  uint64_t cycle_ = 0;
  uint64_t slot_base_ = 0;
  int num_ctx_ = 0;
  int aes_lat_ = 0;
  std::vector<Context> ctx_;
  std::deque<Expect> expect_;
  Setup setup_;
  int errors_ = 0;
  uint64_t checked_ = 0;
  uint64_t killed_ = 0;
  uint64_t h_checked_ = 0;
  uint64_t zeroizes_ = 0;
  uint64_t aborts_ = 0;

  uint64_t rand_u64() { return rng_(); }
  int rand_int(int n) { return int(rng_() % uint64_t(n)); }
  bool chance(int percent) { return rand_int(100) < percent; }

  void fail(const char* what) {
    if (errors_ < 20) std::printf("ERROR cycle %lu: %s\n", (unsigned long)cycle_, what);
    errors_++;
  }

  void clock();
  void reset(int cycles);
  void clear_inputs();
  void drive_request(bool seal);
  void drive_key();
  void drive_zeroize();
  void check_outputs();
  bool in_flight(int ctx) const;
};

// ============================================================================
// Clock and reset
// ============================================================================

void Bench::clock() {
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  cycle_++;
}

void Bench::clear_inputs() {
  dut_->pack_valid = 0;
  dut_->obuf_valid = 0;
  dut_->zeroize_valid = 0;
  dut_->key_valid = 0;
}

void Bench::reset(int cycles) {
  clear_inputs();
  dut_->rst_n = 0;
  dut_->eval();
  for (int i = 0; i < cycles; i++) clock();
  dut_->rst_n = 1;
  slot_base_ = cycle_;
  expect_.clear();
  setup_ = Setup{};
  num_ctx_ = dut_->cfg_num_ctx;
  aes_lat_ = dut_->cfg_aes_lat;
  ctx_.assign(num_ctx_, Context{});

  // Sweep: key port closed until every entry is cleared
  int waited = 0;
  while (true) {
    dut_->seal_slot = ((cycle_ - slot_base_) % 2) == 0;
    dut_->eval();
    if (dut_->sweep_done) break;
    if (dut_->key_ready) fail("key port ready during the sweep");
    clock();
    if (++waited > num_ctx_ + 8) {
      fail("sweep did not finish");
      break;
    }
  }
}

bool Bench::in_flight(int ctx) const {
  for (const Expect& e : expect_) {
    if (e.ctx == ctx) return true;
  }
  return false;
}

// ============================================================================
// Stimulus
// ============================================================================

void Bench::drive_request(bool seal) {
  Block ctr{};
  Block data{};
  for (auto& byte : ctr.b) byte = uint8_t(rand_u64());
  for (auto& byte : data.b) byte = uint8_t(rand_u64());
  int flags = rand_int(8);
  if (!chance(15)) flags &= 3;
  int hpow = rand_int(4);

  // Mostly keyed contexts, sometimes one without a key
  int ctx = rand_int(num_ctx_);
  if (!chance(5)) {
    for (int tries = 0; tries < 8 && !(ctx_[ctx].loaded && !ctx_[ctx].reserved); tries++) {
      ctx = rand_int(num_ctx_);
    }
  }
  if (ctx_[ctx].reserved) return;

  Expect e{};
  e.issued = cycle_;
  e.due = cycle_ + aes_lat_;
  e.seal = seal;
  e.ctx = ctx;
  e.flags = flags;
  e.hpow = hpow & 3;
  e.kill = !ctx_[ctx].loaded ||
           (dut_->zeroize_valid && dut_->zeroize_ctx == ctx);
  if (!e.kill) {
    e.din = data;
    if (flags & 4) {
      e.dout = data;
    } else {
      Block stream = aes_encrypt(ctx_[ctx].key, ctx_[ctx].size256, ctr);
      for (int i = 0; i < 16; i++) e.dout.b[i] = data.b[i] ^ stream.b[i];
    }
  }
  expect_.push_back(e);

  if (seal) {
    dut_->pack_valid = 1;
    dut_->pack_ctx = ctx;
    dut_->pack_flags = flags;
    dut_->pack_hpow = e.hpow;
    put_bytes(dut_->pack_ctr, ctr.b, 16);
    put_bytes(dut_->pack_data, data.b, 16);
  } else {
    dut_->obuf_valid = 1;
    dut_->obuf_ctx = ctx;
    dut_->obuf_flags = flags;
    dut_->obuf_hpow = e.hpow;
    put_bytes(dut_->obuf_ctr, ctr.b, 16);
    put_bytes(dut_->obuf_data, data.b, 16);
  }
}

void Bench::drive_key() {
  if (setup_.pending) return;
  if (!setup_.driving) {
    if (!chance(3)) return;
    int ctx = rand_int(num_ctx_);
    if (ctx_[ctx].reserved) return;
    ctx_[ctx].reserved = true;
    setup_.driving = true;
    setup_.ctx = ctx;
    setup_.size256 = chance(50);
    for (auto& byte : setup_.key) byte = uint8_t(rand_u64());
    if (!setup_.size256) std::memset(setup_.key + 16, 0, 16);
  }

  // Control hands a key over only when no block of the context is in flight.
  if (in_flight(setup_.ctx)) return;
  dut_->key_valid = 1;
  dut_->key_ctx = setup_.ctx;
  dut_->key_size = setup_.size256;
  put_bytes(dut_->key_data, setup_.key, 32);
}

void Bench::drive_zeroize() {
  if (!chance(1) || !chance(20)) return;
  int ctx = rand_int(num_ctx_);
  // Prefer a context with blocks in flight or a setup under way
  if (!expect_.empty() && chance(70)) ctx = expect_[rand_int(int(expect_.size()))].ctx;
  if (setup_.pending && chance(30)) ctx = setup_.ctx;
  dut_->zeroize_valid = 1;
  dut_->zeroize_ctx = ctx;
  zeroizes_++;
}

// ============================================================================
// Checks
// ============================================================================

void Bench::check_outputs() {
  char text[160];

  // Zeroize kills every block of the context still inside the core.
  if (dut_->zeroize_valid) {
    int ctx = dut_->zeroize_ctx;
    for (Expect& e : expect_) {
      if (e.ctx == ctx && e.due > cycle_) {
        e.kill = true;
        e.dout = Block{};
        e.din = Block{};
      }
    }
  }

  // Responses
  bool want = !expect_.empty() && expect_.front().due == cycle_;
  if (!expect_.empty() && expect_.front().due < cycle_) fail("missed response");
  bool got_seal = dut_->seal_valid;
  bool got_open = dut_->open_valid;
  if (got_seal && got_open) fail("both response ports valid");
  if (!want) {
    if (got_seal || got_open) fail("response without request");
  } else {
    Expect e = expect_.front();
    expect_.pop_front();
    bool got = e.seal ? got_seal : got_open;
    if (!got) {
      std::snprintf(text, sizeof(text), "no %s response for block issued at %lu",
                    e.seal ? "seal" : "open", (unsigned long)e.issued);
      fail(text);
    } else {
      int ctx = e.seal ? dut_->seal_ctx : dut_->open_ctx;
      int flags = e.seal ? dut_->seal_flags : dut_->open_flags;
      int hpow = e.seal ? dut_->seal_hpow : dut_->open_hpow;
      bool kill = e.seal ? dut_->seal_kill : dut_->open_kill;
      Block dout = e.seal ? get_block(dut_->seal_dout) : get_block(dut_->open_dout);
      Block din = e.seal ? get_block(dut_->seal_din) : get_block(dut_->open_din);
      if (ctx != e.ctx || flags != e.flags || hpow != e.hpow) fail("sideband changed");
      if (kill != e.kill) {
        std::snprintf(text, sizeof(text), "kill %d expected %d (ctx %d, issued %lu)", kill,
                      e.kill, e.ctx, (unsigned long)e.issued);
        fail(text);
      }
      if (!same(dout, e.dout)) {
        std::snprintf(text, sizeof(text), "dout mismatch (ctx %d, %s, issued %lu)", e.ctx,
                      ctx_[e.ctx].size256 ? "256" : "128", (unsigned long)e.issued);
        fail(text);
      }
      if (!same(din, e.din)) fail("din mismatch");
      checked_++;
      if (e.kill) killed_++;
    }
  }

  // Hash key
  if (dut_->h_valid) {
    if (!setup_.pending) {
      fail("hash key without a setup");
    } else if (dut_->h_ctx != setup_.ctx) {
      fail("hash key of the wrong context");
    } else {
      Block zero{};
      Block h = aes_encrypt(setup_.key, setup_.size256, zero);
      if (!same(h, get_block(dut_->h_data))) fail("hash key mismatch");
      h_checked_++;
    }
    Context& c = ctx_[setup_.ctx];
    c.loaded = true;
    c.reserved = false;
    c.size256 = setup_.size256;
    std::memcpy(c.key, setup_.key, 32);
    setup_ = Setup{};
  }

  // Key handshake
  if (dut_->key_valid && dut_->key_ready) {
    bool dropped = dut_->zeroize_valid && dut_->zeroize_ctx == setup_.ctx;
    setup_.driving = false;
    ctx_[setup_.ctx].loaded = false;
    if (dropped) {
      ctx_[setup_.ctx].reserved = false;
      setup_ = Setup{};
      aborts_++;
    } else {
      setup_.pending = true;
    }
  }

  // Zeroize ends a setup of the same context.
  if (dut_->zeroize_valid) {
    int ctx = dut_->zeroize_ctx;
    ctx_[ctx].loaded = false;
    if (setup_.pending && setup_.ctx == ctx && !dut_->h_valid) {
      ctx_[ctx].reserved = false;
      setup_ = Setup{};
      aborts_++;
    }
  }
}

// ============================================================================
// Run
// ============================================================================

int Bench::run(uint64_t cycles) {
  reset(4);
  uint64_t reset_at = cycles / 2 + uint64_t(rand_int(200));

  for (uint64_t n = 0; n < cycles; n++) {
    // Reset in the middle of traffic
    if (n == reset_at) {
      reset(3 + rand_int(3));
      continue;
    }

    clear_inputs();
    bool seal = ((cycle_ - slot_base_) % 2) == 0;
    dut_->seal_slot = seal;
    drive_zeroize();
    drive_key();
    if (chance(80)) drive_request(seal);
    dut_->eval();
    check_outputs();
    clock();
  }

  // Drain
  clear_inputs();
  for (int n = 0; n < aes_lat_ + 4; n++) {
    dut_->seal_slot = ((cycle_ - slot_base_) % 2) == 0;
    dut_->eval();
    check_outputs();
    clock();
  }
  if (!expect_.empty()) fail("responses left over");

  std::printf("aes: %lu blocks (%lu killed), %lu hash keys, %lu zeroizes, %lu aborted setups\n",
              (unsigned long)checked_, (unsigned long)killed_, (unsigned long)h_checked_,
              (unsigned long)zeroizes_, (unsigned long)aborts_);
  if (h_checked_ == 0 || checked_ == 0) fail("nothing checked");
  return errors_;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = argc > 1 ? uint32_t(std::strtoul(argv[1], nullptr, 0)) : 1;
  uint64_t cycles = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 20000;
  auto context = std::make_unique<VerilatedContext>();
  context->assertOn(true);
  // Every flop and RAM bit starts from a random value before reset.
  context->randReset(2);
  context->randSeed(int(seed));
  Bench bench(seed, context.get());
  int errors = bench.run(cycles);
#if VM_COVERAGE
  // Coverage builds write their counts where COVERAGE_FILE points.
  const char* coverage_file = std::getenv("COVERAGE_FILE");
  context->coveragep()->write(coverage_file ? coverage_file : "coverage.dat");
#endif
  std::printf("seed %u: %s\n", seed, errors ? "FAIL" : "PASS");
  std::printf("%d passed, %d failed\n", errors ? 0 : 1, errors ? 1 : 0);
  return errors ? 1 : 0;
}
