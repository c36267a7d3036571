// ============================================================================
// tb_tests_sweep.cpp : open buffer read back after a failed record
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vade_cte_top.h"
#include "tb_data.h"
#include "tb_probe.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr int kBuffers = 2;

using Word = std::array<uint8_t, 16>;

// ============================================================================
// Records and their place in the buffers
// ============================================================================

struct OpenRecord {
  std::string label;
  bool fails = false;
  std::vector<uint8_t> payload;  // buffer word w holds payload bytes 16w to 16w + 15
  int buffer = -1;
  int words_written = 0;
  uint64_t alloc_cycle = 0;
};

// Expected contents of one buffer word, byte by byte where known
struct ShadowWord {
  Word value{};
  Word known{};
};

Word word_of(const ProbeValue& value) {
  Word word;
  for (int j = 0; j < 16; ++j) word[j] = static_cast<uint8_t>(value[j / 4] >> (8 * (j % 4)));
  return word;
}

bool zero(const Word& word) {
  return std::all_of(word.begin(), word.end(), [](uint8_t byte) { return byte == 0; });
}

std::string hex(const Word& word) {
  std::string text;
  char byte[4];
  for (int j = 15; j >= 0; --j) {
    std::snprintf(byte, sizeof byte, "%02x", word[j]);
    text += byte;
  }
  return text;
}

// ============================================================================
// Watch of both buffers
// ============================================================================

// Records are allocated a buffer in submission order. Every plain write
// fills the shadow from the model's payload and every sweep write zeroes it,
// so each read of a buffer must match its shadow where it is known. A buffer
// that held a failed record is checked for zero when it is allocated again.
class BufferWatch {
 public:
  BufferWatch(Env& env, KeyProbe& probe, int words, bool every_byte)
      : env_(env), probe_(probe), words_(words), every_byte_(every_byte) {
    for (auto& shadow : shadow_) shadow.resize(words_);
    for (auto& writer : writer_) writer.assign(words_, -1);
  }

  void expect(OpenRecord record) { records_.push_back(std::move(record)); }

  // Frames of cycles that have ended, in order
  void consume() {
    while (!probe_.frames.empty() && probe_.frames.begin()->first <= env_.cycle()) {
      take(probe_.frames.begin()->first, probe_.frames.begin()->second);
      probe_.frames.erase(probe_.frames.begin());
    }
  }

  int checked = 0;
  int skipped = 0;
  int residue_failures = 0;
  int written_failures = 0;

 private:
  void take(uint64_t cycle, const ProbeFrame& frame) {
    const ProbeValue* status[kBuffers];
    for (int b = 0; b < kBuffers; ++b) {
      status[b] = frame.find(kOpenWatch, b, 0);
      if (!status[b]) {
        if (!missing_reported_) env_.fail("open sweep: the probe read no buffer status (is ade_key_probe built in?)");
        missing_reported_ = true;
        return;
      }
    }

    // Contents read in this cycle, before its writes
    for (int b = 0; b < kBuffers; ++b) {
      if (!frame.find(kOpenBuffer, b, 0)) continue;
      compare_shadow(frame, b, cycle);
      const bool allocated = ((*status[b])[0] >> 24) & 1;
      if (allocated && holder_[b] >= 0 && records_[holder_[b]].fails) check_swept(frame, b, cycle);
    }

    // Writes of this cycle
    for (int b = 0; b < kBuffers; ++b) {
      const uint32_t flags = (*status[b])[0] >> 24;
      const int address = static_cast<int>((*status[b])[1]);
      const bool sweep = (flags >> 2) & 1;
      const bool plain = (flags >> 5) & 1;
      if (!sweep && !plain) continue;
      if (address >= words_) {
        env_.fail("open sweep: buffer %d written at word %d, beyond its %d words", b, address, words_);
        continue;
      }
      if (holder_[b] < 0) {
        env_.fail("open sweep: buffer %d written at word %d in cycle %llu before any allocation", b, address,
                  static_cast<unsigned long long>(cycle));
        continue;
      }
      OpenRecord& record = records_[holder_[b]];
      ShadowWord& shadow = shadow_[b][address];
      if (sweep) {
        if (!record.fails && sweep_reports_++ < 4) {
          env_.fail("open sweep: buffer %d swept at word %d while it holds %s, which passes", b, address,
                    record.label.c_str());
        }
        shadow.value.fill(0);
        shadow.known.fill(1);
        writer_[b][address] = -1;
      } else {
        // The last word of a cut record is flushed with its top bytes zero,
        // so a failed record's words are only checked for the sweep
        for (int j = 0; j < 16; ++j) {
          const size_t index = 16 * static_cast<size_t>(address) + j;
          shadow.known[j] = !record.fails && index < record.payload.size();
          shadow.value[j] = shadow.known[j] ? record.payload[index] : 0;
        }
        writer_[b][address] = holder_[b];
        record.words_written = std::max(record.words_written, address + 1);
      }
    }

    // Allocations of this cycle
    for (int b = 0; b < kBuffers; ++b) {
      if (!(((*status[b])[0] >> 24) & 1)) continue;
      if (next_ >= records_.size()) {
        env_.fail("open sweep: buffer %d allocated in cycle %llu with no record expected", b,
                  static_cast<unsigned long long>(cycle));
        continue;
      }
      if (!frame.find(kOpenBuffer, b, 0)) env_.fail("open sweep: buffer %d was not read at its allocation", b);
      holder_[b] = static_cast<int>(next_);
      records_[next_].buffer = b;
      records_[next_].alloc_cycle = cycle;
      ++next_;
    }
  }

  // Every word of the buffer matches what the records and sweeps left in it
  void compare_shadow(const ProbeFrame& frame, int b, uint64_t cycle) {
    int reported = 0;
    for (int w = 0; w < words_; ++w) {
      const ProbeValue* value = frame.find(kOpenBuffer, b, w);
      if (!value) {
        env_.fail("open sweep: the probe read no word %d of buffer %d", w, b);
        return;
      }
      const Word word = word_of(*value);
      const ShadowWord& shadow = shadow_[b][w];
      for (int j = 0; j < 16; ++j) {
        if (shadow.known[j] && word[j] != shadow.value[j]) {
          if (reported++ < 3) {
            const int writer = writer_[b][w];
            env_.fail("open sweep: cycle %llu, buffer %d word %d reads %s, expected byte %d = 0x%02x (%s)",
                      static_cast<unsigned long long>(cycle), b, w, hex(word).c_str(), j, shadow.value[j],
                      writer >= 0 ? records_[writer].label.c_str() : "swept");
          }
          break;
        }
      }
    }
  }

  // The buffer of a failed record reads zero before its next record
  void check_swept(const ProbeFrame& frame, int b, uint64_t cycle) {
    OpenRecord& failed = records_[holder_[b]];
    if (failed.words_written == 0) {
      ++skipped;
      std::printf("open sweep: %s wrote no plaintext into buffer %d\n", failed.label.c_str(), b);
      return;
    }
    ++checked;
    int own = 0;
    int older = 0;
    int first_older = -1;
    std::string older_label;
    for (int w = 0; w < words_; ++w) {
      const ProbeValue* value = frame.find(kOpenBuffer, b, w);
      if (!value || zero(word_of(*value))) continue;
      const int writer = writer_[b][w];
      if (writer == holder_[b]) {
        if (own++ == 0) {
          env_.fail("%s: buffer %d word %d, written by this record, reads %s at the next allocation (cycle %llu)",
                    failed.label.c_str(), b, w, hex(word_of(*value)).c_str(), static_cast<unsigned long long>(cycle));
        }
      } else if (older++ == 0) {
        first_older = w;
        older_label = writer >= 0 ? records_[writer].label : "no record of this test";
      }
    }
    if (own) ++written_failures;
    if (older) {
      ++residue_failures;
      std::printf("open sweep: %s wrote %d words of buffer %d, and %d other words still hold plaintext (first word "
                  "%d, from %s)\n",
                  failed.label.c_str(), failed.words_written, b, older, first_older, older_label.c_str());
      if (every_byte_ && residue_failures <= 4) {
        env_.fail("%s: %d words of buffer %d beyond the %d it wrote are not zero at the next allocation",
                  failed.label.c_str(), older, b, failed.words_written);
      }
    }
    if (own) std::printf("open sweep: %s left %d of its %d words\n", failed.label.c_str(), own, failed.words_written);
  }

  Env& env_;
  KeyProbe& probe_;
  int words_;
  bool every_byte_;
  std::deque<OpenRecord> records_;
  size_t next_ = 0;
  int holder_[kBuffers] = {-1, -1};
  std::vector<ShadowWord> shadow_[kBuffers];
  std::vector<int> writer_[kBuffers];
  bool missing_reported_ = false;
  int sweep_reports_ = 0;
};

// ============================================================================
// Cases
// ============================================================================

struct SweepRun {
  Env& env;
  BufferWatch& watch;
  const ade::KeyLoad& key;
  int ctx = 0;
  uint64_t seq = 1000;

  std::vector<uint8_t> payload(size_t length) { return random_bytes(env.rng(), length); }

  std::vector<uint8_t> record_of(const std::vector<uint8_t>& plain) {
    return valid_record(key, ctx, plain.size(), 0x00, plain, 64, seq++);
  }

  void good(const std::string& label, size_t length) {
    const std::vector<uint8_t> plain = payload(length);
    env.open(ctx, record_of(plain));
    watch.expect({label, false, plain});
  }

  // A good record, the failed one, then two good records
  void failing(const std::string& label, size_t length, const std::function<ade::Packet(std::vector<uint8_t>)>& cut,
               size_t good_max) {
    std::uniform_int_distribution<size_t> pick(16, good_max);
    good(label + ", record before", pick(env.rng()));
    const std::vector<uint8_t> plain = payload(length);
    const std::vector<uint8_t> record = record_of(plain);
    env.submit(make_open_job(ctx, record.size()), cut(record));
    watch.expect({label, true, plain});
    good(label + ", record after", pick(env.rng()));
    good(label + ", second record after", pick(env.rng()));
  }
};

ade::Packet cut_to(const std::vector<uint8_t>& record, size_t length) {
  std::vector<uint8_t> bytes(record.begin(), record.begin() + std::min(length, record.size()));
  return make_packet(bytes);
}

void open_sweep(Env& env, bool every_byte) {
  const ade::Params& params = env.model().params();
  const int words = params.max_record / 16;
  const int ctx = params.num_ctx > 4 ? 4 : 1;
  const ade::KeyLoad key = random_key(env, ctx, true);
  env.load_key(key);
  env.in_valid_probability = 0.9;
  if (!env.run_until_idle()) return;

  KeyProbe probe(env);
  BufferWatch watch(env, probe, words, every_byte);
  probe.set_mode(kProbeOpenWatch);
  SweepRun run{env, watch, key, ctx};

  // Plaintext in every word of both buffers
  run.good("full record 0", static_cast<size_t>(params.max_record));
  run.good("full record 1", static_cast<size_t>(params.max_record));

  const size_t good_max = std::min<size_t>(1500, static_cast<size_t>(params.max_record));
  const size_t lengths[] = {200, std::min<size_t>(4000, static_cast<size_t>(params.max_record) - 64)};
  for (size_t length : lengths) {
    const size_t sealed = ((length + 3 + 63) / 64) * 64 + 32;
    const size_t beats = sealed / 8;
    char label[96];

    // Early tlast at every beat, or at a spread of beats for the long record
    for (size_t beat = 1; beat < beats; ++beat) {
      if (length > 200 && beat > 4 && beat + 4 < beats && beat % 61 != 0) continue;
      std::snprintf(label, sizeof label, "length %zu, tlast at beat %zu of %zu", length, beat, beats);
      run.failing(label, length, [beat](std::vector<uint8_t> record) { return cut_to(record, 8 * beat); }, good_max);
    }

    // Late tlast
    for (size_t extra : {8, 16, 40}) {
      std::snprintf(label, sizeof label, "length %zu, tlast %zu bytes late", length, extra);
      run.failing(label, length, [&env, extra](std::vector<uint8_t> record) {
        const std::vector<uint8_t> tail = random_bytes(env.rng(), extra);
        record.insert(record.end(), tail.begin(), tail.end());
        return make_packet(record);
      }, good_max);
    }

    // Tag failure
    std::snprintf(label, sizeof label, "length %zu, wrong tag", length);
    run.failing(label, length, [](std::vector<uint8_t> record) {
      record.back() ^= 0x01;
      return make_packet(record);
    }, good_max);
  }

  // Both buffers are allocated once more after the last failed record
  run.good("closing record 0", 64);
  run.good("closing record 1", 64);

  if (!env.run_until([&] {
        watch.consume();
        return env.idle();
      }, 20000000)) {
    env.fail("open sweep: traffic did not end");
  }
  probe.set_mode(0);
  env.run_cycles(3);
  watch.consume();
  env.run_until_idle();

  std::printf("open sweep: %d failed records read back, %d wrote no plaintext, %d left words they wrote, %d left "
              "older plaintext\n",
              watch.checked, watch.skipped, watch.written_failures, watch.residue_failures);
  if (watch.checked == 0) env.fail("open sweep: no failed record was read back");
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================

// Every byte of the buffer of a failed record reads zero before its next use
TB_TEST(open_sweep_readback) { open_sweep(env, true); }

// Every word a failed record wrote reads zero before the buffer's next use
TB_TEST(open_sweep_written) { open_sweep(env, false); }

// ============================================================================
// Reset during an open
// ============================================================================

namespace {

constexpr long kVerdictCycles = 55;       // C_VERDICT
constexpr int kSynchronizerCycles = 5;    // C_READY less the NUM_CTX sweep cycles
constexpr int kResetCycles = 8;
constexpr int kSweptWords = 9;
constexpr size_t kRecordBytes = 900;

// C_OPEN_READY, release of rst_n to the first open_in beat taken
int open_input_limit(const ade::Params& params) {
  return std::min(params.max_record / 16, 256) + 3;
}

// First cycle each port is seen ready after a reset release
struct ReleaseWatch {
  uint64_t job = 0;
  uint64_t key = 0;
  uint64_t open_in = 0;
};

// Words of both buffers that hold 16 bytes of the plaintext at any offset,
// or its last bytes in the word that a raw record puts them in
int plaintext_words(Env& env, const ProbeFrame& frame, int words, const std::vector<uint8_t>& plain,
                    const char* when) {
  std::set<Word> windows;
  for (size_t i = 0; i + 16 <= plain.size(); ++i) {
    Word window;
    std::copy(plain.begin() + i, plain.begin() + i + 16, window.begin());
    windows.insert(window);
  }
  const size_t tail_word = plain.size() / 16;
  const size_t tail_bytes = plain.size() % 16;

  int found = 0;
  for (int b = 0; b < kBuffers; ++b) {
    int first = -1;
    int last = -1;
    int count = 0;
    for (int w = 0; w < words; ++w) {
      const ProbeValue* value = frame.find(kOpenBuffer, b, w);
      if (!value) {
        env.fail("open reset: the probe read no word %d of buffer %d %s", w, b, when);
        return found;
      }
      const Word word = word_of(*value);
      bool plaintext = !zero(word) && windows.count(word);
      if (!plaintext && tail_bytes >= 4 && static_cast<size_t>(w) == tail_word) {
        plaintext = std::equal(word.begin(), word.begin() + tail_bytes, plain.begin() + 16 * tail_word);
      }
      if (!plaintext) continue;
      if (first < 0) first = w;
      last = w;
      ++count;
    }
    if (count) {
      env.fail("open reset: %s, buffer %d holds plaintext of the record in %d words (words %d to %d)", when, b,
               count, first, last);
    }
    found += count;
  }
  return found;
}

// Both buffers read in full two cycles from now
const ProbeFrame* read_buffers(Env& env, KeyProbe& probe) {
  const uint64_t at = env.cycle() + 2;
  probe.read_open_buffers_at(at);
  env.run_cycles(3);
  auto frame = probe.frames.find(at);
  if (frame == probe.frames.end() || !frame->second.find(kOpenBuffer, 0, 0)) {
    env.fail("open reset: the probe did not read the buffers in cycle %llu (is ade_key_probe built in?)",
             static_cast<unsigned long long>(at));
    return nullptr;
  }
  return &frame->second;
}

// A 900-byte raw record cut by a reset, unverified or failed in its sweep.
// After the reset no buffer word may hold its plaintext, every port opens
// in the first cycle allowed and a passing record opens.
void open_reset(Env& env, bool failing) {
  const ade::Params& params = env.model().params();
  const int words = params.max_record / 16;
  const int ctx = 1;
  const int empty_ctx = 2;
  ade::KeyLoad key = random_key(env, ctx, true);
  env.load_key(key);
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  env.job_gap_max = 0;
  if (!env.run_until_idle()) return;

  KeyProbe probe(env);
  const std::vector<uint8_t> plain = random_bytes(env.rng(), kRecordBytes);
  std::vector<uint8_t> record = valid_record(key, ctx, plain.size(), 0x00, plain, 64, 7000);
  if (failing) record[record.size() - 16] ^= 0x01;
  const int id = env.open(ctx, record);

  // Plain and sweep writes seen through the buffer ports
  int plain_writes = 0;
  int sweep_writes = 0;
  auto count_writes = [&]() {
    while (!probe.frames.empty() && probe.frames.begin()->first <= env.cycle()) {
      for (int b = 0; b < kBuffers; ++b) {
        const ProbeValue* status = probe.frames.begin()->second.find(kOpenWatch, b, 0);
        if (!status) continue;
        const uint32_t flags = (*status)[0] >> 24;
        if ((flags >> 5) & 1) ++plain_writes;
        if ((flags >> 2) & 1) ++sweep_writes;
      }
      probe.frames.erase(probe.frames.begin());
    }
  };
  probe.set_mode(kProbeOpenWatch);

  const int record_words = static_cast<int>((plain.size() + 15) / 16);
  const char* what = failing ? "failed record in its sweep" : "unverified record";
  if (!failing) {
    // Reset once about half of the record's words are written
    if (!env.run_until([&] {
          count_writes();
          return plain_writes >= record_words / 2;
        }, 20000)) {
      env.fail("open reset: the record wrote %d of its %d words", plain_writes, record_words);
      return;
    }
    if (env.last_in_cycle.count(id) && env.cycle() >= env.last_in_cycle[id] + kVerdictCycles) {
      env.fail("open reset: half the words were written only after the verdict");
    }
  } else {
    // Reset kSweptWords cycles after the verdict, inside the sweep
    if (!env.run_until([&] {
          count_writes();
          return env.last_in_cycle.count(id) != 0;
        }, 20000)) {
      env.fail("open reset: the failed record was not taken");
      return;
    }
    const uint64_t at = env.last_in_cycle[id] + kVerdictCycles + kSweptWords;
    env.run_until([&] {
      count_writes();
      return env.cycle() + 1 >= at;
    }, 20000);
  }
  count_writes();
  std::printf("open reset: %s, reset at cycle %llu after %d plain and %d sweep writes\n", what,
              static_cast<unsigned long long>(env.cycle() + 1), plain_writes, sweep_writes);
  probe.set_mode(0);
  env.run_cycles(2);
  probe.frames.clear();

  // Reset, then a key load and an open on an EMPTY context offered from the release
  env.reset(kResetCycles, false);
  const uint64_t release = env.cycle();
  env.free_order = true;
  auto watch = std::make_shared<ReleaseWatch>();
  env.sample_hook = [&env, watch]() {
    Vade_cte_top* top = env.dut();
    const uint64_t cycle = env.cycle() + 1;
    if (top->job_ready && watch->job == 0) watch->job = cycle;
    if (top->key_ready && watch->key == 0) watch->key = cycle;
    if (top->open_in_tready && watch->open_in == 0) watch->open_in = cycle;
  };
  key = random_key(env, ctx, true);
  env.load_key(key);
  const int refused = env.open(empty_ctx, random_bytes(env.rng(), 96));
  const std::vector<uint8_t> next_plain = random_bytes(env.rng(), kRecordBytes);
  env.open(ctx, valid_record(key, ctx, next_plain.size(), 0x00, next_plain, 64, 7001));
  env.offer_now();

  const int limit = open_input_limit(params);
  if (!env.run_until([&] { return watch->open_in != 0; }, limit + 1000)) {
    env.fail("open reset: open_in_tready did not rise within %d cycles of the release", limit + 1000);
    env.sample_hook = nullptr;
    return;
  }
  const uint64_t ready_cycles = static_cast<uint64_t>(params.num_ctx + kSynchronizerCycles);
  std::printf("open reset: release at %llu, job_ready after %llu cycles, key_ready after %llu, open_in_tready after "
              "%llu\n",
              static_cast<unsigned long long>(release), static_cast<unsigned long long>(watch->job - release),
              static_cast<unsigned long long>(watch->key - release),
              static_cast<unsigned long long>(watch->open_in - release));
  if (watch->job - release != ready_cycles || watch->key - release != ready_cycles) {
    env.fail("open reset: job_ready after %llu cycles and key_ready after %llu, C_READY is %llu",
             static_cast<unsigned long long>(watch->job - release),
             static_cast<unsigned long long>(watch->key - release), static_cast<unsigned long long>(ready_cycles));
  }
  if (env.accept_cycle[refused] != watch->job || env.key_accept_cycles.empty() ||
      env.key_accept_cycles.back() != watch->key) {
    env.fail("open reset: a job or key offered from the release was not taken in the first ready cycle");
  }
  if (watch->open_in - release != static_cast<uint64_t>(limit)) {
    env.fail("open reset: open_in_tready rose %llu cycles after the release, C_OPEN_READY is %d",
             static_cast<unsigned long long>(watch->open_in - release), limit);
  }
  if (!env.first_in_cycle.count(refused) || env.first_in_cycle[refused] != watch->open_in) {
    env.fail("open reset: the open packet offered from the release was not taken when open_in_tready rose");
  }

  // No word holds plaintext of the record once the block takes open input
  const ProbeFrame* frame = read_buffers(env, probe);
  if (frame) plaintext_words(env, *frame, words, plain, "when open_in_tready rises");
  probe.frames.clear();
  env.sample_hook = nullptr;

  if (!env.run_until_idle()) return;
  env.free_order = false;
  frame = read_buffers(env, probe);
  if (frame) plaintext_words(env, *frame, words, plain, "after the next record");
}

}  // namespace

// A reset while an unverified record is written
TB_TEST(open_reset_unverified) { open_reset(env, false); }

// A reset while a failed record is swept
TB_TEST(open_reset_sweep) { open_reset(env, true); }

}  // namespace tb
