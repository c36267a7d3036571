// ============================================================================
// tb_lz4d.cpp : decompressor unit testbench
// ============================================================================

#include <lz4.h>
#include <lz4hc.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_lz4d.h"
#include "verilated.h"

#ifndef MAX_REC_BYTES
#define MAX_REC_BYTES 16384
#endif

// ============================================================================
// Constants
// ============================================================================

static const int kMaxRec     = MAX_REC_BYTES;
static const int kRdLat      = 2;
static const int kBucketMax  = ((kMaxRec + 3 + 4095) / 4096) * 4096;
static const int kTimeout    = 200000;
static const int kTargetBpc  = 6;
static const int kQueuedBeats = 8;
static const int kStatusLat  = kRdLat + 5;

enum Err {
  ERR_OK       = 0,
  ERR_AUTH     = 6,
  ERR_FORMAT   = 7,
  ERR_LZ4      = 8,
  ERR_ZEROIZED = 9,
};

typedef std::vector<uint8_t> Bytes;

// ============================================================================
// Reference decoder
// ============================================================================

// Decodes by the specification's rules. out holds every byte produced before
// the record ended, also when it ended in an error.
struct Decoded {
  int   err;
  Bytes out;
};

static Decoded reference_decode(const Bytes &stored, int len, bool raw) {
  Decoded res;
  res.err = ERR_LZ4;
  if (raw) {
    res.out.assign(stored.begin(), stored.begin() + len);
    res.err = ERR_OK;
    return res;
  }
  const size_t end = stored.size();
  const long limit = kMaxRec + 1;
  size_t pos = 0;
  Bytes &out = res.out;
  for (;;) {
    if (pos >= end) return res;
    const int token = stored[pos++];
    long lit = token >> 4;
    if (lit == 15) {
      for (;;) {
        if (pos >= end) return res;
        const int b = stored[pos++];
        lit += b;
        if (lit >= limit) return res;
        if (b != 255) break;
      }
    }
    if (pos + lit > end || (long)out.size() + lit > len) return res;
    out.insert(out.end(), stored.begin() + pos, stored.begin() + pos + lit);
    pos += lit;
    if ((long)out.size() == len) {
      res.err = ERR_OK;
      return res;
    }
    if (pos + 2 > end) return res;
    const size_t offset = stored[pos] | (stored[pos + 1] << 8);
    pos += 2;
    if (offset == 0 || offset > out.size()) return res;
    long mlen = (token & 15) + 4;
    if ((token & 15) == 15) {
      for (;;) {
        if (pos >= end) return res;
        const int b = stored[pos++];
        mlen += b;
        if (mlen >= limit) return res;
        if (b != 255) break;
      }
    }
    if ((long)out.size() + mlen > len) return res;
    for (long i = 0; i < mlen; i++) out.push_back(out[out.size() - offset]);
  }
}

// ============================================================================
// Records
// ============================================================================

struct Record {
  std::string name;
  Bytes       payload;     // stored payload bytes, up to min(payload_len, MAX)
  int         payload_len;
  int         len;
  int         flag;
  int         rel_err;
  int         kill_after;  // cycles after release to zeroize, -1 for none
  bool        check_lz4;   // compare with liblz4's decoder too
  Bytes       plain;       // original data when check_lz4
  Bytes       block;       // the block exactly as liblz4 wrote it
};

static int round_up(int value, int granule) { return (value + granule - 1) / granule * granule; }

static Record make_raw(const std::string &name, const Bytes &data) {
  Record rec;
  rec.name        = name;
  rec.len         = (int)data.size();
  rec.flag        = 0;
  rec.payload_len = round_up(rec.len + 3, 64) - 3;
  rec.payload     = data;
  rec.payload.resize(std::min(rec.payload_len, kMaxRec), 0);
  rec.rel_err     = ERR_OK;
  rec.kill_after  = -1;
  rec.check_lz4   = false;
  return rec;
}

// Wraps an LZ4 block as it would sit in the open buffer, zero padded
static Record make_block(const std::string &name, const Bytes &block, int len, int granule = 64) {
  Record rec;
  rec.name        = name;
  rec.len         = len;
  rec.flag        = 1;
  rec.payload_len = std::min(round_up((int)block.size() + 3, granule), kBucketMax) - 3;
  rec.payload     = block;
  rec.payload.resize(std::min(rec.payload_len, kMaxRec), 0);
  rec.rel_err     = ERR_OK;
  rec.kill_after  = -1;
  rec.check_lz4   = false;
  return rec;
}

static Record make_lz4(const std::string &name, const Bytes &data, bool high, int granule = 64) {
  const int bound = LZ4_compressBound((int)data.size());
  Bytes block(bound);
  int size;
  if (high) {
    size = LZ4_compress_HC((const char *)data.data(), (char *)block.data(), (int)data.size(),
                           bound, LZ4HC_CLEVEL_DEFAULT);
  } else {
    size = LZ4_compress_default((const char *)data.data(), (char *)block.data(),
                                (int)data.size(), bound);
  }
  if (size <= 0 && !data.empty()) {
    fprintf(stderr, "liblz4 failed on %s\n", name.c_str());
    exit(2);
  }
  block.resize(size);
  Record rec      = make_block(name, block, (int)data.size(), granule);
  rec.check_lz4   = size <= std::min(rec.payload_len, kMaxRec);
  rec.plain       = data;
  rec.block       = block;
  return rec;
}

// ============================================================================
// Data generators
// ============================================================================

static Bytes random_bytes(std::mt19937_64 &rng, int len) {
  Bytes data(len);
  for (auto &b : data) b = (uint8_t)rng();
  return data;
}

static Bytes log_text(std::mt19937_64 &rng, int len) {
  static const char *levels[]   = {"INFO", "INFO", "INFO", "WARN", "DEBUG", "ERROR"};
  static const char *services[] = {"sshd", "nginx", "kernel", "systemd", "cron", "postgres",
                                   "vault", "hsm-agent"};
  static const char *users[]    = {"alice", "bob", "carol", "deploy", "root", "backup"};
  static const char *paths[]    = {"/api/v1/records", "/api/v1/keys", "/healthz",
                                   "/static/app.js", "/api/v1/seal", "/login"};
  std::string text;
  char line[256];
  unsigned sec = (unsigned)(rng() % 86400);
  while ((int)text.size() < len) {
    sec += (unsigned)(rng() % 3);
    const char *level   = levels[rng() % 6];
    const char *service = services[rng() % 8];
    const unsigned ms   = (unsigned)(rng() % 1000);
    const unsigned pid  = 1000 + (unsigned)(rng() % 40);
    switch (rng() % 4) {
    case 0:
      snprintf(line, sizeof(line),
               "2026-03-14 %02u:%02u:%02u.%03u %s %s[%u]: Accepted publickey for %s from "
               "10.0.%u.%u port %u ssh2\n",
               sec / 3600 % 24, sec / 60 % 60, sec % 60, ms, level, service, pid,
               users[rng() % 6], (unsigned)(rng() % 8), (unsigned)(rng() % 256),
               40000 + (unsigned)(rng() % 20000));
      break;
    case 1:
      snprintf(line, sizeof(line),
               "2026-03-14 %02u:%02u:%02u.%03u %s %s[%u]: GET %s status=%u bytes=%u "
               "time=%ums\n",
               sec / 3600 % 24, sec / 60 % 60, sec % 60, ms, level, service, pid,
               paths[rng() % 6], (rng() % 5) ? 200u : 404u, (unsigned)(rng() % 20000),
               (unsigned)(rng() % 300));
      break;
    case 2:
      snprintf(line, sizeof(line),
               "2026-03-14 %02u:%02u:%02u.%03u %s %s[%u]: session %08x opened for user %s\n",
               sec / 3600 % 24, sec / 60 % 60, sec % 60, ms, level, service, pid,
               (unsigned)rng(), users[rng() % 6]);
      break;
    default:
      snprintf(line, sizeof(line),
               "2026-03-14 %02u:%02u:%02u.%03u %s %s[%u]: checkpoint complete: wrote %u "
               "buffers (%u.%u%%)\n",
               sec / 3600 % 24, sec / 60 % 60, sec % 60, ms, level, service, pid,
               (unsigned)(rng() % 5000), (unsigned)(rng() % 100), (unsigned)(rng() % 10));
      break;
    }
    text += line;
  }
  text.resize(len);
  return Bytes(text.begin(), text.end());
}

// Short periods exercise the replicating path (offsets 1 to 7)
static Bytes periodic(std::mt19937_64 &rng, int len) {
  Bytes data;
  while ((int)data.size() < len) {
    const int period = 1 + (int)(rng() % 12);
    const int run    = 1 + (int)(rng() % 200);
    Bytes unit       = random_bytes(rng, period);
    for (int i = 0; i < run && (int)data.size() < len; i++) data.push_back(unit[i % period]);
  }
  return data;
}

// Overlapping matches of 4 to 7 bytes at offsets 1 to 7 between short
// literal runs, often empty. The block ends with the last match at least 12
// bytes before the end and 8 to 11 literals, so liblz4 decodes it too.
// Literals are never zero, so that a zero lane shows.
static Bytes near_chain(std::mt19937_64 &rng) {
  Bytes block;
  int produced     = 0;
  const int target = 8 + (int)(rng() % 120);
  while (produced < target) {
    int lit = (rng() % 2) ? 0 : 1 + (int)(rng() % 3);
    if (produced == 0) lit = 1 + (int)(rng() % 7);
    const int mlen   = 4 + (int)(rng() % 4);
    const int offset = 1 + (int)(rng() % std::min(7, produced + lit));
    block.push_back((uint8_t)((lit << 4) | (mlen - 4)));
    for (int i = 0; i < lit; i++) block.push_back((uint8_t)(1 + rng() % 255));
    block.push_back((uint8_t)offset);
    block.push_back(0);
    produced += lit + mlen;
  }
  const int last = 8 + (int)(rng() % 4);
  block.push_back((uint8_t)(last << 4));
  for (int i = 0; i < last; i++) block.push_back((uint8_t)(1 + rng() % 255));
  return block;
}

// ============================================================================
// Harness
// ============================================================================

class Bench {
public:
  explicit Bench(uint64_t seed) : rng_(seed), top_(new Vtb_lz4d) {
    memset(buffer_, 0, sizeof(buffer_));
    for (int b = 0; b < 2; b++) free_[b] = true;
    reset();
  }

  ~Bench() { top_->final(); }

  int failures = 0;
  long total_bytes = 0;
  long total_cycles = 0;

  void set_ready_percent(int percent) { ready_percent_ = percent; }

  // Runs one record to completion and checks it
  void run(Record rec) {
    const int buf = next_buf_;
    next_buf_ ^= 1;
    if (!free_[buf]) fail(rec, "buffer still owned by the decompressor");
    free_[buf] = false;

    // Buffer contents past the stored payload are garbage
    for (int i = 0; i < kMaxRec; i++) {
      buffer_[buf][i] = i < (int)rec.payload.size() ? rec.payload[i] : (uint8_t)rng_();
    }
    const int stored = std::min(rec.payload_len, kMaxRec);

    // Expected result
    Decoded expect;
    bool exact = true;
    if (rec.rel_err != ERR_OK) {
      expect.err = rec.rel_err;
    } else if (rec.flag > 1 || rec.len > kMaxRec || (rec.flag == 0 && rec.len > rec.payload_len)) {
      expect.err = ERR_FORMAT;
    } else {
      Bytes stored_bytes(buffer_[buf], buffer_[buf] + stored);
      expect = reference_decode(stored_bytes, rec.len, rec.flag == 0);
      if (rec.check_lz4) {
        Bytes check(rec.plain.size() + 1);
        const int got = LZ4_decompress_safe((const char *)rec.block.data(), (char *)check.data(),
                                            (int)rec.block.size(), (int)check.size());
        check.resize(got < 0 ? 0 : got);
        if (expect.err != ERR_OK || check != rec.plain || expect.out != rec.plain) {
          fail(rec, "reference decoder disagrees with liblz4");
        }
      }
    }
    if (expect.err != ERR_OK && expect.err != ERR_LZ4) expect.out.clear();
    if (rec.kill_after >= 0) exact = false;

    // Drive the release
    const int tag = (int)(rng_() & 0xff);
    const int ctx = (int)(rng_() % 4);
    top_->rel_valid       = 1;
    top_->rel_ctx         = ctx;
    top_->rel_tag         = tag;
    top_->rel_err         = rec.rel_err;
    top_->rel_buf         = buf;
    top_->rel_inner_len   = rec.len;
    top_->rel_flag        = rec.flag;
    top_->rel_payload_len = rec.payload_len;

    Bytes got;
    long killed_at_bytes = -1;
    bool taken = false, freed = false, done = false, got_user = false;
    int cpl_err = -1, cpl_len = -1;
    long start_cycle = 0, end_cycle = 0, first_cycle = -1;
    for (int guard = 0; !(done && freed); guard++) {
      if (guard > kTimeout) {
        fail(rec, "timeout");
        reset();
        free_[0] = free_[1] = true;
        return;
      }
      drive_read_data();
      top_->out_tready    = (int)(rng_() % 100) < ready_percent_;
      top_->zeroize_valid = 0;
      if (rec.kill_after >= 0 && (taken ? cycle_ - start_cycle == rec.kill_after
                                        : rec.kill_after == 0)) {
        top_->zeroize_valid = 1;
        top_->zeroize_ctx   = ctx;
        killed_at_bytes     = (long)got.size();
      } else if (rng_() % 64 == 0) {
        top_->zeroize_valid = 1;
        top_->zeroize_ctx   = 4 + (int)(rng_() % 4);
      }
      top_->eval();

      // Release
      if (top_->rel_valid && top_->rel_ready) {
        taken       = true;
        start_cycle = cycle_;
      }

      // Payload reads
      if (top_->rd_valid) {
        const int addr = top_->rd_addr;
        if (!taken || freed) fail(rec, "read outside the record");
        if (top_->rd_buf != buf) fail(rec, "read of the wrong buffer");
        if (addr * 16 >= stored) fail(rec, "read beyond the stored payload");
        Pending pending;
        pending.due = cycle_ + kRdLat;
        memcpy(pending.data, &buffer_[buf][(addr * 16) % kMaxRec], 16);
        reads_.push_back(pending);
      }

      // Buffer return
      if (top_->free_valid) {
        if (freed) fail(rec, "second free");
        if (top_->free_buf != buf) fail(rec, "free of the wrong buffer");
        freed      = true;
        free_[buf] = true;
      }

      // Output beats
      if (top_->out_tvalid && first_cycle < 0) first_cycle = cycle_;
      if (top_->out_tvalid && top_->out_tready) {
        if (done) fail(rec, "beat after the last beat");
        const uint64_t data = top_->out_tdata;
        const int keep      = top_->out_tkeep;
        for (int i = 0; i < 8; i++) {
          if (keep & (1 << i)) got.push_back((uint8_t)(data >> (8 * i)));
        }
        if (top_->out_tlast) {
          done     = true;
          got_user = top_->out_tuser;
          end_cycle = cycle_;
          if (!top_->cpl_valid) fail(rec, "no completion with the last beat");
        }
      }
      if (top_->cpl_valid) {
        if (!(top_->out_tvalid && top_->out_tready && top_->out_tlast)) {
          fail(rec, "completion without the last beat");
        }
        if (top_->cpl_op != 1 || top_->cpl_ctx != ctx || top_->cpl_tag != tag) {
          fail(rec, "completion fields");
        }
        cpl_err = top_->cpl_err;
        cpl_len = top_->cpl_len;
      }
      tick();
      if (taken) top_->rel_valid = 0;
    }

    // Verdict
    const bool ok = (cpl_err == ERR_OK);
    if (ok != !got_user) fail(rec, "tuser disagrees with the completion");
    if (exact) {
      if (cpl_err != expect.err) {
        fail(rec, "error code " + std::to_string(cpl_err) + " expected " +
                      std::to_string(expect.err));
      } else if (ok) {
        if (got != expect.out) fail(rec, "output bytes differ");
        if (cpl_len != rec.len) fail(rec, "completion length");
      } else {
        // Full beats produced before the error, short of the held last beat
        const long limit = rec.len == 0 ? 0 : std::min((long)expect.out.size(), (long)rec.len - 1);
        const size_t prefix = (size_t)(limit / 8 * 8);
        if (got.size() != prefix ||
            !std::equal(got.begin(), got.end(), expect.out.begin())) {
          fail(rec, "error prefix of " + std::to_string(got.size()) + " bytes, expected " +
                        std::to_string(prefix));
        }
        if (cpl_len != 0) fail(rec, "completion length on error");
      }
    } else {
      const bool fine_kill = cpl_err == ERR_ZEROIZED && got.size() % 8 == 0 &&
                             got.size() <= expect.out.size() &&
                             std::equal(got.begin(), got.end(), expect.out.begin());
      // The whole record can be queued ahead of open_out only in its last
      // few beats, so an earlier zeroize must cut it off
      const bool late = killed_at_bytes < 0 ||
                        killed_at_bytes + 8 * kQueuedBeats >= (long)expect.out.size();
      const bool fine_done = late && cpl_err == expect.err && expect.err == ERR_OK &&
                             got == expect.out;
      if (!fine_kill && !fine_done) fail(rec, "zeroized record");
    }
    // A failed or raw record starts its output a fixed time after its release
    if (exact && (expect.err != ERR_OK || rec.flag == 0) && expect.err != ERR_LZ4 &&
        first_cycle - start_cycle != kStatusLat) {
      fail(rec, "first beat " + std::to_string(first_cycle - start_cycle) +
                    " cycles after the release, expected " + std::to_string(kStatusLat));
    }
    if (ok) {
      total_bytes += rec.len;
      total_cycles += end_cycle - start_cycle + 1;
    }

    // Idle gap
    const int gap = (int)(rng_() % 4);
    for (int i = 0; i < gap; i++) idle_cycle();
  }

private:
  struct Pending {
    long    due;
    uint8_t data[16];
  };

  std::mt19937_64           rng_;
  std::unique_ptr<Vtb_lz4d> top_;
  uint8_t                   buffer_[2][MAX_REC_BYTES];
  bool                      free_[2];
  int                       next_buf_      = 0;
  int                       ready_percent_ = 100;
  long                      cycle_         = 0;
  std::deque<Pending>       reads_;

  void fail(const Record &rec, const std::string &what) {
    failures++;
    if (failures < 30) {
      fprintf(stderr, "FAIL %s (len %d, flag %d): %s\n", rec.name.c_str(), rec.len, rec.flag,
              what.c_str());
    }
  }

  void drive_read_data() {
    uint8_t data[16];
    for (auto &b : data) b = (uint8_t)rng_();
    while (!reads_.empty() && reads_.front().due < cycle_) reads_.pop_front();
    if (!reads_.empty() && reads_.front().due == cycle_) {
      memcpy(data, reads_.front().data, 16);
      reads_.pop_front();
    }
    for (int w = 0; w < 4; w++) {
      top_->rd_data[w] = data[4 * w] | (data[4 * w + 1] << 8) | (data[4 * w + 2] << 16) |
                         ((uint32_t)data[4 * w + 3] << 24);
    }
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
  }

  void idle_cycle() {
    drive_read_data();
    top_->rel_valid     = 0;
    top_->zeroize_valid = 0;
    top_->out_tready    = 1;
    top_->eval();
    if (top_->out_tvalid || top_->rd_valid || top_->free_valid || top_->cpl_valid) {
      failures++;
      fprintf(stderr, "FAIL activity while idle\n");
    }
    tick();
  }

  void reset() {
    top_->rst_n         = 0;
    top_->clk           = 0;
    top_->rel_valid     = 0;
    top_->zeroize_valid = 0;
    top_->out_tready    = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    top_->eval();
    tick();
    reads_.clear();
  }
};

// ============================================================================
// Malformed blocks
// ============================================================================

static void push(Bytes &b, std::initializer_list<int> values) {
  for (int v : values) b.push_back((uint8_t)v);
}

static void push_lit(Bytes &b, std::mt19937_64 &rng, int count) {
  for (int i = 0; i < count; i++) b.push_back((uint8_t)('a' + rng() % 26));
}

static std::vector<Record> malformed(std::mt19937_64 &rng) {
  std::vector<Record> list;
  Bytes b;

  // Zero offset after twenty literals
  b.clear();
  push(b, {0xf0, 5});
  push_lit(b, rng, 20);
  push(b, {0, 0});
  list.push_back(make_block("zero offset", b, 40));

  // Offset one past the output, and exactly at it
  b.clear();
  push(b, {0xf0, 5});
  push_lit(b, rng, 20);
  push(b, {21, 0, 0x00});
  list.push_back(make_block("offset before start", b, 40));
  b.clear();
  push(b, {0xf0, 5});
  push_lit(b, rng, 20);
  push(b, {20, 0, 0x50});
  push_lit(b, rng, 5);
  list.push_back(make_block("offset at start", b, 49));

  // The same on the one-cycle sequence path
  b.clear();
  push(b, {0x50});
  push_lit(b, rng, 5);
  push(b, {6, 0, 0x50});
  push_lit(b, rng, 5);
  list.push_back(make_block("offset before start, short", b, 30));
  b.clear();
  push(b, {0x50});
  push_lit(b, rng, 5);
  push(b, {5, 0, 0x70});
  push_lit(b, rng, 7);
  push(b, {17, 0, 0x30});
  push_lit(b, rng, 3);
  push(b, {29, 0, 0x10});
  push_lit(b, rng, 1);
  list.push_back(make_block("offsets at start, short", b, 44));
  b.clear();
  push(b, {0x52});
  push_lit(b, rng, 5);
  push(b, {0, 0, 0x00});
  list.push_back(make_block("zero offset, short", b, 30));

  // Literal runs past the stored end
  b.clear();
  push(b, {0xf0, 255, 100});
  push_lit(b, rng, 40);
  list.push_back(make_block("literal run past stored end", b, 400));
  {
    Bytes data = random_bytes(rng, kMaxRec);
    b.clear();
    push(b, {0xf0});
    int rest = kMaxRec - 15;
    while (rest >= 255) {
      b.push_back(255);
      rest -= 255;
    }
    b.push_back((uint8_t)rest);
    b.insert(b.end(), data.begin(), data.end());
    list.push_back(make_block("literal run past MAX_REC_BYTES", b, kMaxRec, 4096));
  }

  // Literal run past L
  b.clear();
  push(b, {0xa0});
  push_lit(b, rng, 10);
  list.push_back(make_block("literal run past L", b, 7));

  // Chains of 255 length bytes
  for (int chain : {9, 129}) {
    for (int len : {7, 2315, kMaxRec}) {
      b.clear();
      push(b, {0xf0});
      for (int i = 0; i < chain; i++) b.push_back(255);
      b.push_back(0);
      push_lit(b, rng, 64);
      list.push_back(make_block("literal chain " + std::to_string(chain) + " L " +
                                    std::to_string(len), b, len));
      b.clear();
      push(b, {0x1f, 'x', 1, 0});
      for (int i = 0; i < chain; i++) b.push_back(255);
      b.push_back(0);
      push(b, {0x00});
      list.push_back(make_block("match chain " + std::to_string(chain) + " L " +
                                    std::to_string(len), b, len));
    }
  }

  // Chain that runs off the stored end
  b.clear();
  push(b, {0xf0});
  for (int i = 0; i < 61; i++) b.push_back(255);
  list.push_back(make_block("literal chain past stored end", b, 100));

  // Payload ending before L, padded and exactly cut
  {
    Bytes data = log_text(rng, 500);
    Record rec = make_lz4("payload ends before L (padded)", data, false);
    rec.len += 5;
    rec.check_lz4 = false;
    list.push_back(rec);
    rec.name = "payload ends before L (cut)";
    const int size = LZ4_compressBound(500);
    Bytes block(size);
    const int used = LZ4_compress_default((const char *)data.data(), (char *)block.data(), 500, size);
    block.resize(used);
    rec.payload = block;
    rec.payload_len = used;
    list.push_back(rec);
  }

  // A sequence passing L
  for (int cut : {1, 3, 8, 13}) {
    Bytes data = log_text(rng, 700);
    Record rec = make_lz4("sequence passing L by " + std::to_string(cut), data, true);
    rec.len -= cut;
    rec.check_lz4 = false;
    list.push_back(rec);
  }

  // Output reaches L on a match, then another token
  b.clear();
  push(b, {0x14});
  push_lit(b, rng, 1);
  push(b, {1, 0, 0x10});
  push_lit(b, rng, 1);
  list.push_back(make_block("literal after L on a match", b, 9));
  b.clear();
  push(b, {0x13});
  push_lit(b, rng, 1);
  push(b, {1, 0, 0x00});
  list.push_back(make_block("end token after L on a match", b, 8));

  // Token beyond a tiny stored payload
  b.clear();
  push(b, {0x40});
  push_lit(b, rng, 4);
  Record cut = make_block("token beyond stored end", b, 20);
  cut.payload_len = 5;
  cut.payload.resize(5);
  list.push_back(cut);

  return list;
}

// ============================================================================
// Test list
// ============================================================================

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
  }
  std::mt19937_64 rng(seed);
  Bench bench(seed * 7919 + 1);
  int count = 0;

  // Directed headers and tiny records
  {
    bench.set_ready_percent(70);
    Record rec = make_raw("raw L 0", Bytes());
    bench.run(rec);
    bench.run(make_block("lz4 L 0", Bytes{0x00}, 0));
    bench.run(make_block("lz4 L 0 with literal", Bytes{0x10, 'a'}, 0));
    bench.run(make_raw("raw L 1", Bytes{0x5a}));
    bench.run(make_block("lz4 L 1", Bytes{0x10, 'q'}, 1));
    for (int len = 2; len <= 40; len++) bench.run(make_raw("raw short", random_bytes(rng, len)));
    rec = make_raw("flag 2", random_bytes(rng, 10));
    rec.flag = 2;
    bench.run(rec);
    rec = make_raw("L above MAX", random_bytes(rng, 10));
    rec.len = kMaxRec + 1;
    bench.run(rec);
    rec = make_raw("raw L above payload", random_bytes(rng, 61));
    rec.len = 62;
    bench.run(rec);
    rec = make_raw("raw L equal payload", random_bytes(rng, 61));
    bench.run(rec);
    rec = make_raw("release error", random_bytes(rng, 100));
    rec.rel_err = ERR_AUTH;
    bench.run(rec);
    rec = make_lz4("release error lz4", log_text(rng, 300), false);
    rec.rel_err = 4;
    bench.run(rec);
    count += 54;
  }

  // liblz4 blocks, default and HC
  const int sizes[] = {1, 7, 8, 9, 15, 16, 17, 63, 64, 65, 200, 1000, 1023, 1024, kMaxRec / 2,
                       kMaxRec - 1, kMaxRec};
  for (int high = 0; high < 2; high++) {
    for (int size : sizes) {
      for (int kind = 0; kind < 3; kind++) {
        Bytes data = kind == 0 ? random_bytes(rng, size)
                   : kind == 1 ? log_text(rng, size)
                               : periodic(rng, size);
        bench.set_ready_percent((int)(rng() % 3) == 0 ? 100 : 30 + (int)(rng() % 70));
        bench.run(make_lz4(std::string(high ? "hc " : "default ") + std::to_string(kind), data,
                           high, 64 << (2 * (rng() % 4))));
        count++;
      }
    }
  }
  for (int i = 0; i < 120; i++) {
    const int size = 1 + (int)(rng() % kMaxRec);
    const int kind = (int)(rng() % 3);
    Bytes data = kind == 0 ? random_bytes(rng, size)
               : kind == 1 ? log_text(rng, size)
                           : periodic(rng, size);
    bench.set_ready_percent(30 + (int)(rng() % 71));
    bench.run(make_lz4("random size", data, rng() % 2));
    bench.run(make_raw("random raw", data));
    count += 2;
  }

  // Malformed blocks
  for (auto &rec : malformed(rng)) {
    for (int ready : {100, 40}) {
      bench.set_ready_percent(ready);
      bench.run(rec);
      count++;
    }
  }

  // Mutated blocks against the reference decoder
  for (int i = 0; i < 400; i++) {
    const int size = 1 + (int)(rng() % 600);
    Bytes data = (rng() % 2) ? log_text(rng, size) : periodic(rng, size);
    Record rec = make_lz4("mutated", data, rng() % 2);
    rec.check_lz4 = false;
    const int flips = 1 + (int)(rng() % 3);
    const int block_size = std::max(1, (int)rec.payload.size());
    for (int f = 0; f < flips; f++) {
      const int at = (int)(rng() % std::min(block_size, 80));
      rec.payload[at] = (uint8_t)rng();
    }
    if (rng() % 4 == 0) rec.len = (int)(rng() % (size + 20));
    bench.set_ready_percent(50 + (int)(rng() % 51));
    bench.run(rec);
    count++;
  }

  // Zeroize during output
  for (int i = 0; i < 40; i++) {
    Bytes data = log_text(rng, 1 + (int)(rng() % std::min(3000, kMaxRec)));
    Record rec = make_lz4("zeroize", data, false);
    rec.check_lz4 = false;
    rec.kill_after = (i < 4) ? i : (int)(rng() % 300);
    bench.set_ready_percent(40 + (int)(rng() % 61));
    bench.run(rec);
    count++;
  }

  // Throughput on text with open_out always ready
  const int fail_before = bench.failures;
  bench.total_bytes = 0;
  bench.total_cycles = 0;
  bench.set_ready_percent(100);
  for (int i = 0; i < 16; i++) {
    bench.run(make_lz4("text rate", log_text(rng, kMaxRec), i % 2));
    count++;
  }
  const double rate = (double)bench.total_bytes / (double)bench.total_cycles;
  printf("text: %ld bytes in %ld cycles, %.2f bytes per cycle\n", bench.total_bytes,
         bench.total_cycles, rate);
  if (bench.failures == fail_before && rate < kTargetBpc) {
    fprintf(stderr, "FAIL text rate %.2f below %d bytes per cycle\n", rate, kTargetBpc);
    bench.failures++;
  }

  // Near match copying another near match in the same beat
  {
    const Bytes block = {0x50, 0x10, 0x11, 0x12, 0x13, 0x14, 0x01, 0x00, 0x10,
                         0x21, 0x01, 0x00, 0x02, 0x05, 0x00, 0x20, 0x30, 0x31};
    const Bytes plain = {0x10, 0x11, 0x12, 0x13, 0x14, 0x14, 0x14, 0x14, 0x14, 0x21, 0x21,
                         0x21, 0x21, 0x21, 0x21, 0x21, 0x21, 0x21, 0x21, 0x21, 0x30, 0x31};
    // The last match ends too close to the block end for liblz4, so only the
    // reference decoder checks this block
    const Decoded ref = reference_decode(block, (int)plain.size(), false);
    if (ref.err != ERR_OK || ref.out != plain) {
      fprintf(stderr, "FAIL near chain in one beat: reference decoder\n");
      bench.failures++;
    }
    for (int ready : {100, 40}) {
      bench.set_ready_percent(ready);
      bench.run(make_block("near chain in one beat", block, (int)plain.size()));
      count++;
    }
  }

  // Random near chains against liblz4, with and without backpressure
  for (int i = 0; i < 600; i++) {
    const Bytes block = near_chain(rng);
    Bytes plain(256);
    const int size = LZ4_decompress_safe((const char *)block.data(), (char *)plain.data(),
                                         (int)block.size(), (int)plain.size());
    if (size <= 0) {
      fprintf(stderr, "FAIL near chain: liblz4 returned %d\n", size);
      bench.failures++;
      continue;
    }
    plain.resize(size);
    Record rec    = make_block("near chain", block, size);
    rec.check_lz4 = true;
    rec.plain     = plain;
    rec.block     = block;
    bench.set_ready_percent(i < 300 ? 100 : 30 + (int)(rng() % 61));
    bench.run(rec);
    count++;
  }

  printf("%d records, %d failures, MAX_REC_BYTES %d, seed %llu\n", count, bench.failures,
         kMaxRec, (unsigned long long)seed);
  return bench.failures ? 1 : 0;
}
