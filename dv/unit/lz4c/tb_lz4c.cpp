// ============================================================================
// tb_lz4c.cpp : unit bench for ade_lz4c against the reference compressor
// ============================================================================

#include <lz4.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_lz4c.h"
#include "lz4c_model.h"
#include "verilated.h"

namespace {

// ============================================================================
// Records
// ============================================================================

enum Framing { FRAME_NONE, FRAME_EARLY, FRAME_LATE, FRAME_KEEP };

enum ErrCode : uint8_t {
  ERR_OK       = 0,
  ERR_NO_KEY   = 1,
  ERR_LENGTH   = 3,
  ERR_FRAMING  = 4,
  ERR_ZEROIZED = 9
};

struct Beat {
  uint64_t data = 0;
  uint8_t  keep = 0;
  bool     last = false;
};

struct Record {
  std::string          name;
  std::vector<uint8_t> data;
  uint8_t              tag        = 0;
  uint8_t              ctx        = 0;
  uint8_t              job_err    = ERR_OK;
  Framing              framing    = FRAME_NONE;
  uint32_t             frame_beat = 0;
  bool                 zeroize    = false;

  std::vector<Beat>    beats;
  std::vector<uint8_t> seen;
  uint32_t             last_beat  = 0;
  uint8_t              expect_err = ERR_OK;
  bool                 expect_seqs = true;
  Lz4Result            model;

  bool                 zeroize_sent    = false;
  int64_t              last_beat_cycle = -1;
  int64_t              end_cycle       = -1;
  uint8_t              end_err         = 0;
  bool                 end_compressed  = false;
  bool                 end_has_seqs    = false;
  uint32_t             end_lz4_len     = 0;
  int                  end_buf         = 0;
};

uint8_t keep_mask(uint32_t length) {
  if (length == 0) return 0x00;
  const uint32_t rem = length % 8;
  return rem == 0 ? 0xFF : uint8_t((1u << rem) - 1);
}

void build_record(Record &rec, std::mt19937_64 &rng, int hash_log) {
  const uint32_t length = uint32_t(rec.data.size());
  const uint32_t beats  = length == 0 ? 1 : (length + 7) / 8;
  rec.last_beat = beats - 1;
  rec.seen      = rec.data;
  for (uint32_t k = 0; k < beats; k++) {
    Beat beat;
    for (uint32_t b = 0; b < 8; b++) {
      const uint32_t pos  = 8 * k + b;
      const uint64_t byte = pos < length ? rec.data[pos] : (rng() & 0xFF);
      beat.data |= byte << (8 * b);
    }
    beat.keep = (k + 1 < beats) ? 0xFF : keep_mask(length);
    beat.last = (k + 1 == beats);
    rec.beats.push_back(beat);
  }

  if (rec.job_err == ERR_OK && !rec.zeroize) {
    if (rec.framing == FRAME_EARLY && beats >= 2) {
      rec.frame_beat = std::min<uint32_t>(rec.frame_beat, beats - 2);
      rec.beats.resize(rec.frame_beat + 1);
      rec.beats.back().last = true;
      for (uint32_t pos = 8 * (rec.frame_beat + 1); pos < length; pos++) rec.seen[pos] = 0;
    } else if (rec.framing == FRAME_LATE) {
      rec.beats.back().last = false;
      const uint32_t extra = 1 + uint32_t(rng() % 3);
      for (uint32_t k = 0; k < extra; k++) {
        Beat beat;
        beat.data = rng();
        beat.keep = 0xFF;
        beat.last = (k + 1 == extra);
        rec.beats.push_back(beat);
      }
    } else if (rec.framing == FRAME_KEEP) {
      rec.frame_beat = std::min<uint32_t>(rec.frame_beat, beats - 1);
      rec.beats[rec.frame_beat].keep ^= 0x10;
    } else {
      rec.framing = FRAME_NONE;
    }
  } else {
    rec.framing = FRAME_NONE;
  }

  rec.expect_seqs = (rec.job_err == ERR_OK) && !rec.zeroize;
  if (rec.job_err != ERR_OK) {
    rec.expect_err = rec.job_err;
  } else if (rec.zeroize) {
    rec.expect_err = ERR_ZEROIZED;
  } else if (rec.framing != FRAME_NONE) {
    rec.expect_err = ERR_FRAMING;
  } else {
    rec.expect_err = ERR_OK;
  }
  if (rec.expect_seqs) rec.model = lz4c_model(rec.seen.data(), length, hash_log);
}

// ============================================================================
// Content generators
// ============================================================================

std::vector<uint8_t> random_bytes(std::mt19937_64 &rng, size_t n) {
  std::vector<uint8_t> out(n);
  for (auto &b : out) b = uint8_t(rng());
  return out;
}

std::vector<uint8_t> text_bytes(std::mt19937_64 &rng, size_t n) {
  static const char *levels[]  = {"INFO ", "WARN ", "DEBUG", "ERROR"};
  static const char *modules[] = {"auth", "store", "replica", "gateway", "sched", "cache"};
  static const char *words[]   = {"request", "completed", "user",    "session", "timeout",
                                  "retry",   "backup",    "segment", "flushed", "opened",
                                  "closed",  "tenant",    "bytes",   "latency", "status"};
  static const char *users[]   = {"alice", "bob", "carol", "dave", "erin"};
  std::string out;
  uint64_t    stamp = 1700000000000ull + (rng() % 1000000);
  while (out.size() < n) {
    stamp += rng() % 250;
    char head[96];
    std::snprintf(head, sizeof head, "2026-12-20T%02u:%02u:%02u.%03uZ %s [%s-%u] ",
                  unsigned(stamp / 3600000 % 24), unsigned(stamp / 60000 % 60),
                  unsigned(stamp / 1000 % 60), unsigned(stamp % 1000), levels[rng() % 4],
                  modules[rng() % 6], unsigned(rng() % 8));
    out += head;
    const int count = 3 + int(rng() % 6);
    for (int i = 0; i < count; i++) {
      out += words[rng() % 15];
      out += ' ';
    }
    char tail[96];
    std::snprintf(tail, sizeof tail, "user=%s id=%06u latency=%ums status=%u\n",
                  users[rng() % 5], unsigned(rng() % 1000000), unsigned(rng() % 900),
                  (rng() % 10) ? 200u : 503u);
    out += tail;
  }
  out.resize(n);
  return std::vector<uint8_t>(out.begin(), out.end());
}

std::vector<uint8_t> period_bytes(std::mt19937_64 &rng, uint32_t period, size_t n) {
  std::vector<uint8_t> unit = random_bytes(rng, period);
  std::vector<uint8_t> out(n);
  for (size_t i = 0; i < n; i++) out[i] = unit[i % period];
  return out;
}

// ============================================================================
// Bench
// ============================================================================

struct Knobs {
  int  beat_percent  = 100;
  int  admit_percent = 100;
  int  ready_percent = 100;
  bool random_pop    = false;
  int  free_delay    = 4;
};

struct RawRead {
  int64_t  at;
  size_t   rec;
  int      buf;
  uint32_t word;
};

struct PendingFree {
  int64_t at;
  int     buf;
};

class Bench {
 public:
  Bench(uint64_t seed, const Knobs &knobs) : rng_(seed), knobs_(knobs) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(int(seed & 0x7FFFFFFF));
    top_ = std::make_unique<Vtb_lz4c>(ctx_.get());
    idle_inputs();
    top_->rst_n = 0;
    for (int i = 0; i < 4; i++) tick_raw();
    drain_    = top_->build_drain;
    max_rec_  = top_->build_max_rec_bytes;
    hash_log_ = int(top_->build_hash_log);
    top_->rst_n = 1;
  }

  uint32_t max_rec() const { return max_rec_; }
  int      hash_log() const { return hash_log_; }
  std::mt19937_64 &rng() { return rng_; }

  void add(Record rec) {
    rec.tag = uint8_t(recs_.size());
    if (rec.ctx == 0) rec.ctx = uint8_t(rng_() % 4);
    build_record(rec, rng_, hash_log_);
    recs_.push_back(std::move(rec));
  }

  int  run(const char *group);
  void run_for(int64_t cycles);
  void reset_midway();

  const std::vector<Record> &records() const { return recs_; }

 private:
  void idle_inputs() {
    top_->seal_slot      = 0;
    top_->zeroize_valid  = 0;
    top_->zeroize_ctx    = 0;
    top_->seal_in_tvalid = 0;
    top_->seal_in_tdata  = 0;
    top_->seal_in_tkeep  = 0;
    top_->seal_in_tlast  = 0;
    top_->job_valid      = 0;
    top_->admit          = 0;
    top_->seq_ready      = 0;
    top_->lit_pop        = 0;
    top_->raw_valid      = 0;
    top_->hist_free      = 0;
  }

  void tick_raw() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }

  bool chance(int percent) { return int(rng_() % 100) < percent; }
  void cycle();
  int  check(const char *group);

  std::mt19937_64                   rng_;
  Knobs                             knobs_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_lz4c>         top_;
  uint32_t                          drain_    = 0;
  uint32_t                          max_rec_  = 0;
  int                               hash_log_ = 12;

  std::vector<Record>  recs_;
  int64_t              now_        = 0;
  size_t               job_next_   = 0;
  size_t               beat_rec_   = 0;
  size_t               beat_index_ = 0;
  bool                 offering_   = false;
  size_t               start_next_ = 0;
  size_t               end_next_   = 0;
  std::vector<Lz4Seq>  seqs_;
  std::vector<uint8_t> lits_;
  std::deque<RawRead>  raw_queue_;
  std::deque<RawRead>  raw_pending_;
  std::deque<PendingFree> frees_;
  int                  errors_ = 0;
};

void Bench::cycle() {
  // Inputs for this cycle
  top_->seal_slot     = (now_ % 2) == 0;
  top_->zeroize_valid = 0;

  if (job_next_ < recs_.size()) {
    const Record &rec = recs_[job_next_];
    top_->job_valid = 1;
    top_->job_ctx   = rec.ctx;
    top_->job_tag   = rec.tag;
    top_->job_len   = uint32_t(rec.data.size());
    top_->job_gran  = 0;
    top_->job_err   = rec.job_err;
  } else {
    top_->job_valid = 0;
  }

  if (!offering_ && beat_rec_ < recs_.size() && chance(knobs_.beat_percent)) offering_ = true;
  if (offering_) {
    const Beat &beat     = recs_[beat_rec_].beats[beat_index_];
    top_->seal_in_tvalid = 1;
    top_->seal_in_tdata  = beat.data;
    top_->seal_in_tkeep  = beat.keep;
    top_->seal_in_tlast  = beat.last;
  } else {
    top_->seal_in_tvalid = 0;
  }

  top_->admit = chance(knobs_.admit_percent);
  if (start_next_ < recs_.size() && job_next_ > start_next_ && top_->cand_valid) {
    Record &held = recs_[start_next_];
    if (held.zeroize && !held.zeroize_sent) {
      top_->zeroize_valid = 1;
      top_->zeroize_ctx   = held.ctx;
      top_->admit         = 0;
      held.zeroize_sent   = true;
    }
  }

  top_->seq_ready = chance(knobs_.ready_percent);
  const uint32_t avail = top_->lit_avail;
  uint32_t pop = avail;
  if (knobs_.random_pop && avail > 0) pop = uint32_t(rng_() % (avail + 1));
  top_->lit_pop = pop;

  top_->raw_valid = 0;
  if (!raw_queue_.empty() && raw_queue_.front().at <= now_) {
    RawRead read    = raw_queue_.front();
    raw_queue_.pop_front();
    top_->raw_valid = 1;
    top_->raw_buf   = read.buf;
    top_->raw_word  = read.word;
    read.at         = now_ + 2;
    raw_pending_.push_back(read);
  }

  top_->hist_free = 0;
  if (!frees_.empty() && frees_.front().at <= now_ && raw_queue_.empty() && raw_pending_.empty()) {
    top_->hist_free     = 1;
    top_->hist_free_buf = frees_.front().buf;
    frees_.pop_front();
  }

  top_->clk = 0;
  top_->eval();

  // Sample before the edge
  if (!raw_pending_.empty() && raw_pending_.front().at == now_) {
    const RawRead read = raw_pending_.front();
    raw_pending_.pop_front();
    const Record &rec = recs_[read.rec];
    for (int k = 0; k < 16; k++) {
      const int64_t pos = int64_t(read.word) * 16 - 3 + k;
      if (pos < 0 || pos >= int64_t(rec.seen.size())) continue;
      const uint8_t got = uint8_t(top_->raw_data[k / 4] >> (8 * (k % 4)));
      if (got != rec.seen[size_t(pos)]) {
        if (errors_ < 20) {
          std::printf("  %s: raw read word %u byte %d got %02x expected %02x\n",
                      rec.name.c_str(), read.word, k, got, rec.seen[size_t(pos)]);
        }
        errors_++;
      }
    }
  }

  if (top_->job_valid && top_->job_ready) job_next_++;

  if (top_->seal_in_tvalid && top_->seal_in_tready) {
    Record &rec = recs_[beat_rec_];
    if (beat_index_ == rec.last_beat) rec.last_beat_cycle = now_;
    offering_ = false;
    if (++beat_index_ == rec.beats.size()) {
      beat_rec_++;
      beat_index_ = 0;
    }
  }

  if (top_->start_valid) {
    if (start_next_ >= recs_.size()) {
      std::printf("  start pulse without a record\n");
      errors_++;
    } else {
      const Record &rec = recs_[start_next_];
      const uint8_t want = rec.job_err != ERR_OK ? rec.job_err
                         : rec.zeroize           ? uint8_t(ERR_ZEROIZED)
                                                 : uint8_t(ERR_OK);
      if (top_->start_tag != rec.tag || top_->start_err != want) {
        std::printf("  %s: start tag %u err %u, expected tag %u err %u\n", rec.name.c_str(),
                    top_->start_tag, top_->start_err, rec.tag, want);
        errors_++;
      }
      start_next_++;
    }
  }

  if (top_->end_valid) {
    if (end_next_ >= recs_.size()) {
      std::printf("  end pulse without a record\n");
      errors_++;
    } else {
      Record &rec        = recs_[end_next_++];
      rec.end_cycle      = now_;
      rec.end_err        = top_->end_err;
      rec.end_compressed = top_->end_compressed;
      rec.end_has_seqs   = top_->end_has_seqs;
      rec.end_lz4_len    = top_->end_lz4_len;
      rec.end_buf        = top_->end_hist_buf;
      if (top_->end_tag != rec.tag) {
        std::printf("  %s: end tag %u expected %u\n", rec.name.c_str(), top_->end_tag, rec.tag);
        errors_++;
      }
      if (rec.end_has_seqs) {
        const uint32_t words = uint32_t(rec.seen.size() + 3 + 15) / 16;
        for (int n = 0; n < 3 && words > 0; n++) {
          raw_queue_.push_back({now_ + 1, end_next_ - 1, rec.end_buf, uint32_t(rng_() % words)});
        }
        raw_queue_.push_back({now_ + 1, end_next_ - 1, rec.end_buf, words > 0 ? words - 1 : 0});
        frees_.push_back({now_ + 1 + int64_t(rng_() % (knobs_.free_delay + 1)), rec.end_buf});
      }
    }
  }

  if (top_->seq_valid && top_->seq_ready) {
    Lz4Seq seq;
    seq.lit_len   = top_->seq_lit_len;
    seq.match_len = top_->seq_match_len;
    seq.offset    = top_->seq_offset;
    seq.last      = top_->seq_last;
    seqs_.push_back(seq);
  }

  for (uint32_t k = 0; k < pop; k++) {
    lits_.push_back(uint8_t(top_->lit_data[k / 4] >> (8 * (k % 4))));
  }

  top_->clk = 1;
  top_->eval();
  now_++;
}

int Bench::check(const char *group) {
  size_t   seq_at = 0;
  size_t   lit_at = 0;
  uint64_t hw_bytes = 0;
  uint64_t ref_bytes = 0;
  uint64_t plain_bytes = 0;
  int      text_records = 0;

  for (const Record &rec : recs_) {
    const uint32_t length = uint32_t(rec.data.size());
    bool bad = false;
    if (rec.end_cycle < 0) {
      std::printf("  %s: no end pulse\n", rec.name.c_str());
      errors_++;
      continue;
    }
    if (rec.end_err != rec.expect_err || rec.end_has_seqs != rec.expect_seqs) {
      std::printf("  %s: end err %u has_seqs %d, expected err %u has_seqs %d\n",
                  rec.name.c_str(), rec.end_err, rec.end_has_seqs, rec.expect_err,
                  rec.expect_seqs);
      bad = true;
    }
    if (rec.expect_err == ERR_OK || rec.framing == FRAME_LATE || rec.framing == FRAME_KEEP) {
      if (rec.end_cycle - rec.last_beat_cycle != int64_t(drain_)) {
        std::printf("  %s: end %ld cycles after the last beat, expected %u\n", rec.name.c_str(),
                    long(rec.end_cycle - rec.last_beat_cycle), drain_);
        bad = true;
      }
    }
    if (rec.expect_seqs) {
      std::vector<Lz4Seq>  got_seqs;
      std::vector<uint8_t> got_lits;
      while (seq_at < seqs_.size()) {
        got_seqs.push_back(seqs_[seq_at++]);
        if (got_seqs.back().last) break;
      }
      uint32_t lit_total = 0;
      for (const Lz4Seq &seq : got_seqs) lit_total += seq.lit_len;
      if (lit_at + lit_total > lits_.size()) {
        std::printf("  %s: literal queue short by %zu bytes\n", rec.name.c_str(),
                    lit_at + lit_total - lits_.size());
        bad = true;
      } else {
        got_lits.assign(lits_.begin() + long(lit_at), lits_.begin() + long(lit_at + lit_total));
        lit_at += lit_total;
      }
      if (!(got_seqs == rec.model.seqs)) {
        std::printf("  %s: %zu sequences, model %zu\n", rec.name.c_str(), got_seqs.size(),
                    rec.model.seqs.size());
        for (size_t i = 0; i < std::max(got_seqs.size(), rec.model.seqs.size()); i++) {
          const Lz4Seq a = i < got_seqs.size() ? got_seqs[i] : Lz4Seq{};
          const Lz4Seq b = i < rec.model.seqs.size() ? rec.model.seqs[i] : Lz4Seq{};
          if (a == b) continue;
          std::printf("    seq %zu: rtl lit %u match %u off %u last %d | model lit %u match %u "
                      "off %u last %d\n", i, a.lit_len, a.match_len, a.offset, a.last,
                      b.lit_len, b.match_len, b.offset, b.last);
          break;
        }
        bad = true;
      } else if (got_lits != rec.model.literals) {
        std::printf("  %s: literal bytes differ from the model\n", rec.name.c_str());
        bad = true;
      }
      if (rec.end_lz4_len != rec.model.lz4_len && rec.expect_err == ERR_OK) {
        std::printf("  %s: lz4_len %u, model %u\n", rec.name.c_str(), rec.end_lz4_len,
                    rec.model.lz4_len);
        bad = true;
      }
      if (rec.expect_err == ERR_OK && rec.end_compressed != rec.model.compressed) {
        std::printf("  %s: compressed %d, model %d\n", rec.name.c_str(), rec.end_compressed,
                    rec.model.compressed);
        bad = true;
      }
      // liblz4 must turn the block made of the hardware sequences back into the record
      if (!bad) {
        const std::vector<uint8_t> block = lz4c_block(got_seqs, got_lits);
        std::vector<uint8_t> plain(length + 1);
        const int n = LZ4_decompress_safe(reinterpret_cast<const char *>(block.data()),
                                          reinterpret_cast<char *>(plain.data()),
                                          int(block.size()), int(length));
        if (n != int(length) || !std::equal(rec.seen.begin(), rec.seen.end(), plain.begin())) {
          std::printf("  %s: liblz4 returned %d for %u bytes\n", rec.name.c_str(), n, length);
          bad = true;
        }
        if (block.size() != rec.model.lz4_len) {
          std::printf("  %s: block %zu bytes, lz4_len %u\n", rec.name.c_str(), block.size(),
                      rec.model.lz4_len);
          bad = true;
        }
      }
      if (rec.name.rfind("text", 0) == 0 && rec.expect_err == ERR_OK) {
        const int bound = LZ4_compressBound(int(length));
        std::vector<char> ref(size_t(bound) + 1);
        const int ref_len = LZ4_compress_default(reinterpret_cast<const char *>(rec.data.data()),
                                                 ref.data(), int(length), bound);
        hw_bytes += rec.model.lz4_len;
        ref_bytes += uint64_t(ref_len);
        plain_bytes += length;
        text_records++;
      }
    }
    if (bad) errors_++;
  }
  if (seq_at != seqs_.size() || lit_at != lits_.size()) {
    std::printf("  %zu extra sequences and %zu extra literal bytes\n", seqs_.size() - seq_at,
                lits_.size() - lit_at);
    errors_++;
  }
  uint64_t seq_total = 0, dropped = 0, extended = 0, ref_limited = 0;
  for (const Record &rec : recs_) {
    seq_total += rec.model.seqs.size();
    dropped += rec.model.dropped;
    extended += rec.model.extended;
    ref_limited += rec.model.ref_limited;
  }
  std::printf("  %s: %lu sequences, %lu positions lost a bank, %lu matches grown backwards, "
              "%lu stopped at the record start\n", group, (unsigned long)seq_total,
              (unsigned long)dropped, (unsigned long)extended, (unsigned long)ref_limited);
  if (text_records > 0) {
    std::printf("  %s: text %d records, %lu bytes: hardware %lu, liblz4 default %lu, ratio "
                "%.3f\n", group, text_records, (unsigned long)plain_bytes,
                (unsigned long)hw_bytes, (unsigned long)ref_bytes,
                double(hw_bytes) / double(ref_bytes));
  }
  return errors_;
}

void Bench::run_for(int64_t cycles) {
  for (int64_t i = 0; i < cycles; i++) cycle();
}

// Reset in the middle of traffic: every ready and valid must be low while
// rst_n is low, and the records in flight are dropped.
void Bench::reset_midway() {
  top_->rst_n = 0;
  for (int i = 0; i < 3; i++) {
    top_->clk = 0;
    top_->eval();
    if (top_->seal_in_tready || top_->job_ready || top_->start_valid || top_->end_valid ||
        top_->seq_valid || top_->lit_avail != 0 || top_->cand_valid) {
      std::printf("  reset: a ready or valid is high during reset\n");
      errors_++;
    }
    top_->clk = 1;
    top_->eval();
  }
  top_->rst_n = 1;
  now_ = 0;
  recs_.clear();
  job_next_ = beat_rec_ = beat_index_ = start_next_ = end_next_ = 0;
  offering_ = false;
  seqs_.clear();
  lits_.clear();
  raw_queue_.clear();
  raw_pending_.clear();
  frees_.clear();
}

int Bench::run(const char *group) {
  const int64_t limit = 200000 + int64_t(recs_.size()) * 8000;
  int64_t quiet = 0;
  while (now_ < limit) {
    cycle();
    if (Verilated::gotError()) break;
    const bool done = end_next_ == recs_.size() && raw_queue_.empty() && raw_pending_.empty() &&
                      frees_.empty() && !top_->seq_valid && top_->lit_avail == 0;
    quiet = done ? quiet + 1 : 0;
    if (quiet > 64) break;
  }
  if (quiet <= 64) {
    std::printf("  %s: timed out at cycle %ld with %zu of %zu records ended\n", group, long(now_),
                end_next_, recs_.size());
    errors_++;
  }
  if (Verilated::gotError()) {
    std::printf("  %s: assertion failed\n", group);
    errors_++;
  }
  const int result = check(group);
  std::printf("%s %s: %zu records, %ld cycles\n", result ? "FAIL" : "PASS", group, recs_.size(),
              long(now_));
  top_->final();
#if VM_COVERAGE
  const std::string path = std::string("coverage_") + group + ".dat";
  ctx_->coveragep()->write(path.c_str());
#endif
  return result;
}

// ============================================================================
// Groups
// ============================================================================

Record make(const std::string &name, std::vector<uint8_t> data) {
  Record rec;
  rec.name = name;
  rec.data = std::move(data);
  return rec;
}

void add_directed(Bench &bench) {
  auto &rng = bench.rng();
  const uint32_t max_rec = bench.max_rec();

  for (uint32_t length : {0u, 1u, 2u, 7u, 8u, 9u, 11u, 12u, 13u, 16u, 17u, 20u, 24u}) {
    bench.add(make("short" + std::to_string(length), period_bytes(rng, 3, length)));
  }

  // Matches ending at every offset of a window
  for (uint32_t shift = 0; shift < 8; shift++) {
    for (uint32_t run = 4; run < 44; run += 3) {
      std::vector<uint8_t> unit = random_bytes(rng, 48);
      std::vector<uint8_t> data = random_bytes(rng, shift);
      data.insert(data.end(), unit.begin(), unit.end());
      data.insert(data.end(), unit.begin(), unit.begin() + run);
      const std::vector<uint8_t> tail = random_bytes(rng, 24);
      data.insert(data.end(), tail.begin(), tail.end());
      bench.add(make("end" + std::to_string(shift) + "_" + std::to_string(run), data));
    }
  }

  // Offsets 1 to 16 and runs of one byte
  for (uint32_t period = 1; period <= 16; period++) {
    std::vector<uint8_t> data = period_bytes(rng, period, 100 + period);
    const std::vector<uint8_t> tail = random_bytes(rng, 20);
    data.insert(data.end(), tail.begin(), tail.end());
    bench.add(make("period" + std::to_string(period), data));
  }
  bench.add(make("run200", std::vector<uint8_t>(200, 'a')));
  bench.add(make("run_max", std::vector<uint8_t>(max_rec, 0x55)));

  // Matches that run into the L - 5 limit and candidates at the L - 12 limit
  for (uint32_t length = 14; length <= 40; length++) {
    bench.add(make("limit" + std::to_string(length), period_bytes(rng, 5, length)));
  }

  // Two matches per window, back to back, with literal bytes between
  {
    std::vector<uint8_t> data;
    const std::vector<uint8_t> a = random_bytes(rng, 8);
    const std::vector<uint8_t> b = random_bytes(rng, 8);
    for (int i = 0; i < 40; i++) {
      const std::vector<uint8_t> &src = (i % 3) ? a : b;
      data.insert(data.end(), src.begin(), src.begin() + 4 + (i % 5));
      data.push_back(uint8_t(rng()));
    }
    bench.add(make("dense", data));
  }

  // The previous record in a buffer ends with the byte that sits before a
  // match whose reference is near position 0.
  {
    std::vector<uint8_t> fill = random_bytes(rng, max_rec);
    for (uint32_t i = max_rec - 16; i < max_rec; i++) fill[i] = 'Q';
    bench.add(make("prev_tail", fill));
    bench.add(make("spacer", random_bytes(rng, 40)));
    std::vector<uint8_t> data;
    const char *head = "ABCDEFGHIJKLMNOP";
    for (int rep = 0; rep < 3; rep++) {
      data.insert(data.end(), head, head + 16);
      for (int q = 0; q < 8; q++) data.push_back('Q');
    }
    const std::vector<uint8_t> tail = random_bytes(rng, 24);
    data.insert(data.end(), tail.begin(), tail.end());
    bench.add(make("start_limit", data));
  }
}

void add_large(Bench &bench) {
  auto &rng = bench.rng();
  const uint32_t max_rec = bench.max_rec();
  bench.add(make("text_full_a", text_bytes(rng, max_rec)));
  bench.add(make("random_full", random_bytes(rng, max_rec)));
  bench.add(make("text_full_b", text_bytes(rng, max_rec)));
  bench.add(make("text_full_c", text_bytes(rng, max_rec - 5)));
  // A long literal run followed by a record with a sequence in every window
  std::vector<uint8_t> tail_run = text_bytes(rng, 96);
  const std::vector<uint8_t> noise = random_bytes(rng, max_rec - 96);
  tail_run.insert(tail_run.end(), noise.begin(), noise.end());
  bench.add(make("long_literals", tail_run));
  bench.add(make("every_window", period_bytes(rng, 9, max_rec)));
}

void add_random(Bench &bench, int count, bool with_errors) {
  auto &rng = bench.rng();
  const uint32_t max_rec = bench.max_rec();
  for (int i = 0; i < count; i++) {
    const uint32_t kind   = uint32_t(rng() % 4);
    const uint32_t length = (rng() % 4 == 0) ? uint32_t(rng() % 40)
                                             : uint32_t(rng() % (max_rec + 1));
    std::vector<uint8_t> data;
    if (kind == 0) {
      data = random_bytes(rng, length);
    } else if (kind == 1) {
      data = period_bytes(rng, 1 + uint32_t(rng() % 20), length);
    } else {
      data = text_bytes(rng, length);
    }
    Record rec = make((kind >= 2 ? "text_rand" : "rand") + std::to_string(i), data);
    if (with_errors) {
      const uint32_t pick = uint32_t(rng() % 12);
      if (pick == 0) rec.job_err = ERR_NO_KEY;
      if (pick == 1) rec.job_err = ERR_LENGTH;
      if (pick == 2) rec.zeroize = true;
      if (pick == 3) rec.framing = FRAME_EARLY;
      if (pick == 4) rec.framing = FRAME_LATE;
      if (pick == 5) rec.framing = FRAME_KEEP;
      rec.frame_beat = uint32_t(rng() % (length / 8 + 1));
    }
    bench.add(rec);
  }
}

void add_text(Bench &bench, int count) {
  auto &rng = bench.rng();
  for (int i = 0; i < count; i++) {
    bench.add(make("text_corpus" + std::to_string(i), text_bytes(rng, bench.max_rec())));
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  std::string only;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (!std::strncmp(argv[i], "+group=", 7)) only = argv[i] + 7;
  }

  int failures = 0;
  auto want = [&](const char *name) { return only.empty() || only == name; };

  if (want("directed")) {
    Bench bench(seed, Knobs{});
    add_directed(bench);
    failures += bench.run("directed") != 0;
  }
  if (want("directed_stall")) {
    Knobs knobs;
    knobs.beat_percent  = 70;
    knobs.admit_percent = 60;
    knobs.ready_percent = 40;
    knobs.random_pop    = true;
    knobs.free_delay    = 60;
    Bench bench(seed + 1, knobs);
    add_directed(bench);
    failures += bench.run("directed_stall") != 0;
  }
  if (want("large")) {
    Knobs knobs;
    knobs.ready_percent = 90;
    Bench bench(seed + 2, knobs);
    add_large(bench);
    failures += bench.run("large") != 0;
  }
  if (want("random")) {
    Knobs knobs;
    knobs.beat_percent  = 85;
    knobs.admit_percent = 80;
    knobs.ready_percent = 70;
    knobs.random_pop    = true;
    knobs.free_delay    = 200;
    Bench bench(seed + 3, knobs);
    add_random(bench, 150, true);
    failures += bench.run("random") != 0;
  }
  if (want("reset")) {
    Knobs knobs;
    knobs.beat_percent  = 90;
    knobs.ready_percent = 50;
    knobs.random_pop    = true;
    Bench bench(seed + 5, knobs);
    add_random(bench, 12, false);
    bench.run_for(3000 + int64_t(bench.rng()() % 2000));
    bench.reset_midway();
    add_directed(bench);
    failures += bench.run("reset") != 0;
  }
  if (want("text")) {
    Bench bench(seed + 4, Knobs{});
    add_text(bench, 8);
    failures += bench.run("text") != 0;
  }

  std::printf("%s\n", failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
