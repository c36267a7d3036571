// ============================================================================
// tb_tests_regs.cpp : register accesses timed to a completion push
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <vector>

#include "Vade_cte_top.h"
#include "corpus.h"
#include "tb_data.h"
#include "tb_tests.h"
#include "tb_timed_access.h"

namespace tb {

namespace {

// ============================================================================
// Timing around the push
// ============================================================================

constexpr int kFirstOffset = -4;
constexpr int kLastOffset = 8;
constexpr int kContext = 2;
constexpr uint32_t kIrqCpl = 0x1;
constexpr uint32_t kIrqErr = 0x2;
constexpr uint32_t kCtrlIrqCpl = 0x103;
constexpr uint64_t kTail = 48;

uint32_t cpl_count(Env& env) { return (env.reg_read(kRegStatus) >> 8) & 0x1f; }

// A context with its setup done, every beat offered and taken, no completion
// poll and the CPL interrupt enabled
void quiet_block(Env& env) {
  env.job_gap_max = 0;
  env.in_valid_probability = 1.0;
  env.out_ready_probability = 1.0;
  env.load_key(random_key(env, kContext, false));
  env.run_until_idle();
  env.poll_completions = false;
  env.run_until([&env] { return env.axi_idle(); }, 1000);
  env.reg_write(kRegCtxSel, kContext);
  for (int i = 0; i < 5000; ++i) {
    const uint32_t state = env.reg_read(kRegCtxState);
    if ((state & 3) != 1 && ((state >> 5) & 1) == 0) break;
  }
  env.reg_write(kRegCtrl, kCtrlIrqCpl);
}

// The job's cycles on an idle block, counted from its first input beat
struct JobTiming {
  long last_beat = 0;  // last output beat
  long push = 0;       // completion push
};

bool sent(Env& env, int id) { return env.last_out_cycle.count(id) != 0; }

// Runs job id, already submitted, with the access offered at first input
// beat + from_first. The watch goes on kTail cycles past the last output
// beat and the access.
bool run_timed(Env& env, int id, const std::shared_ptr<TimedAccess>& access, long from_first) {
  env.run_until([&env] { return env.axi_idle(); }, 1000);
  if (!env.run_until([&env, id] { return env.first_in_cycle.count(id) != 0; }, 100000)) {
    env.fail("job %d took no input", id);
    return false;
  }
  if (access->offered) access->offer_cycle = env.first_in_cycle[id] + static_cast<uint64_t>(from_first);
  if (access->offered && access->offer_cycle <= env.cycle() + 1) {
    env.fail("test error: access aimed at cycle %llu, already past",
             static_cast<unsigned long long>(access->offer_cycle));
    return false;
  }
  watch(env, access);
  const bool finished = env.run_until(
      [&env, id, access] {
        if (!sent(env, id) || (access->offered && !access->done)) return false;
        const uint64_t end = std::max(env.last_out_cycle[id], access->offered ? access->offer_cycle : 0);
        return env.cycle() >= end + kTail;
      },
      200000);
  unwatch(env);
  if (!finished) env.fail("job %d or the timed access did not finish", id);
  return finished;
}

// The push cycle is the one before irq rises, with only the bits under test
// enabled: a completion sets its IRQ_STATUS bits in the cycle it is pushed,
// and is visible from the next.
JobTiming calibrate(Env& env, const std::function<int()>& submit) {
  env.reg_write(kRegIrqStatus, kIrqCpl | kIrqErr);
  auto watch_only = std::make_shared<TimedAccess>();
  watch_only->offered = false;
  const int id = submit();
  JobTiming timing;
  if (!run_timed(env, id, watch_only, 0)) return timing;
  const uint64_t rise = watch_only->irq.first(true, watch_only->watch_start);
  if (rise == kNever) env.fail("calibration: irq did not rise for job %d", id);
  timing.last_beat = static_cast<long>(env.last_out_cycle[id] - env.first_in_cycle[id]);
  timing.push = static_cast<long>(rise - 1 - env.first_in_cycle[id]);
  std::printf("calibration: last output beat %ld and push %ld cycles after the first input beat\n", timing.last_beat,
              timing.push);
  return timing;
}

JobTiming calibrate(Env& env, const std::vector<uint8_t>& input) {
  return calibrate(env, [&env, &input] { return env.seal(kContext, input, 0); });
}

// Push cycle of a job as calibrated, after a check of its last output beat
uint64_t calibrated_push(Env& env, int id, const JobTiming& timing) {
  const uint64_t first = env.first_in_cycle[id];
  if (env.last_out_cycle[id] != first + static_cast<uint64_t>(timing.last_beat)) {
    env.fail("job %d: last output beat %ld cycles after the first input beat, calibrated %ld", id,
             static_cast<long>(env.last_out_cycle[id] - first), timing.last_beat);
  }
  return first + static_cast<uint64_t>(timing.push);
}

// Push cycle of a timed job from its irq rise, or the calibrated one
uint64_t push_cycle(Env& env, int id, const TimedAccess& access, const JobTiming& timing) {
  const uint64_t predicted = calibrated_push(env, id, timing);
  const uint64_t rise = access.irq.first(true, access.watch_start);
  if (rise == kNever) return predicted;
  if (rise - 1 != predicted) {
    env.fail("job %d: irq rose %ld cycles after the first input beat, calibrated %ld", id,
             static_cast<long>(rise - env.first_in_cycle[id]), timing.push + 1);
  }
  return rise - 1;
}

// CPL0 of a successful job of the test context, for an entry that a CPL1
// read popped before CPL0 could see it
uint32_t ok_word0(int id, int op) {
  return 1u | static_cast<uint32_t>(op) << 1 | static_cast<uint32_t>(id & 0xff) << 8 |
         static_cast<uint32_t>(kContext) << 16;
}

// Waits for the output packet of every job up to last_id and for count
// unread entries
bool wait_entries(Env& env, int last_id, uint32_t count) {
  const bool done = env.run_until(
      [&env, last_id] {
        for (int id = 0; id <= last_id; ++id) {
          if (!sent(env, id)) return false;
        }
        return true;
      },
      400000);
  for (int i = 0; done && i < 100; ++i) {
    if (cpl_count(env) == count) return true;
  }
  env.fail("CPL_COUNT did not reach %u", count);
  return false;
}

// Pops and checks the expected number of entries, as a host would, and
// returns the last CPL1 word
uint32_t drain(Env& env, uint32_t expected) {
  uint32_t word1 = 0;
  for (uint32_t popped = 0; popped < expected; ++popped) {
    const uint32_t word0 = env.reg_read(kRegCpl0);
    if (!(word0 & 1)) {
      env.fail("completion %u of %u missing", popped + 1, expected);
      return 0;
    }
    word1 = env.reg_read(kRegCpl1);
    env.take_completion(word0, word1);
  }
  const uint32_t left = cpl_count(env);
  if (left != 0) env.fail("CPL_COUNT %u after popping the %u entries", left, expected);
  return word1;
}

void finish(Env& env) {
  env.reg_write(kRegCtrl, 0x3);
  env.poll_completions = true;
  env.seal(kContext, ade::corpus_text(9, 300), 0);
  env.run_until_idle();
}

// One CPL1 read aimed offset cycles from the push of the job that submit
// queues
struct PopTrial {
  int id = -1;
  long at = 0;  // read cycle against the push
  uint32_t value = 0;
  uint32_t count = 0;  // CPL_COUNT after
  std::shared_ptr<TimedAccess> read;
};

bool pop_trial(Env& env, const std::function<int()>& submit, const JobTiming& timing, int offset,
               PopTrial& trial) {
  env.reg_write(kRegIrqStatus, kIrqCpl);
  trial.read = std::make_shared<TimedAccess>();
  trial.read->address = kRegCpl1;
  trial.id = submit();
  if (!run_timed(env, trial.id, trial.read, timing.push + offset)) return false;
  const uint64_t push = push_cycle(env, trial.id, *trial.read, timing);
  trial.at = static_cast<long>(trial.read->ar_cycle) - static_cast<long>(push);
  trial.value = trial.read->read_value;
  trial.count = cpl_count(env);
  return true;
}

// IRQ_STATUS clear of one bit swept around the push of the job that submit
// queues, with only that bit enabled on irq. The same job runs in every
// trial, so it completes the same way.
void clear_sweep(Env& env, uint32_t bit, const std::function<int()>& submit) {
  quiet_block(env);
  env.reg_write(kRegCtrl, 0x3 | bit << 8);
  const JobTiming timing = calibrate(env, submit);
  drain(env, 1);
  if (env.errors()) return;

  const char* name = bit == kIrqCpl ? "CPL" : "ERR";
  bool hit = false;
  for (int offset = kFirstOffset; offset <= kLastOffset && env.errors() == 0; ++offset) {
    env.reg_write(kRegIrqStatus, kIrqCpl | kIrqErr);
    auto clear = std::make_shared<TimedAccess>();
    clear->write = true;
    clear->address = kRegIrqStatus;
    clear->data = bit;
    const int id = submit();
    if (!run_timed(env, id, clear, timing.push + offset - 1)) return;
    const uint64_t push = push_cycle(env, id, *clear, timing);
    const long at = static_cast<long>(clear->effect_cycle()) - static_cast<long>(push);
    const uint64_t rise = clear->irq.first(true, clear->watch_start);
    const uint64_t fall = rise == kNever ? kNever : clear->irq.first(false, rise);
    const uint32_t status = env.reg_read(kRegIrqStatus) & (kIrqCpl | kIrqErr);
    std::printf("%s clear %+ld cycles from the push: irq rise %s, fall %s, IRQ_STATUS 0x%x\n", name, at,
                cycles_from(rise, push).c_str(), cycles_from(fall, push).c_str(), status);

    // Every completion sets CPL, and this job sets ERR too when bit is ERR
    const bool kept = at <= 0;
    const uint32_t expected = (kIrqCpl | bit) & (kept ? ~0u : ~bit);
    if (rise != push + 1) {
      env.fail("%s clear %+ld cycles from the push: irq did not rise in the cycle after the push", name, at);
    }
    if (status != expected) {
      env.fail("%s clear %+ld cycles from the push leaves IRQ_STATUS 0x%x, expected 0x%x", name, at, status, expected);
    }
    const uint64_t expected_fall = kept ? kNever : clear->effect_cycle() + 1;
    if (rise != kNever && fall != expected_fall) {
      env.fail("%s clear %+ld cycles from the push: irq fall %s from the push, expected %s", name, at,
               cycles_from(fall, push).c_str(), kept ? "none" : "the cycle after the clear");
    }
    hit = hit || at == 0;
    drain(env, 1);
  }
  if (!hit) env.fail("no %s clear took effect in the push cycle", name);
}

// The first completion is pushed into an empty queue while CPL1 is read. A
// read up to the push cycle sees an empty queue and pops nothing, so the
// entry stays. A later read pops it.
void empty_sweep(Env& env, const char* name, int op, const std::function<int()>& submit) {
  const JobTiming timing = calibrate(env, submit);
  const uint32_t length = drain(env, 1) & 0xffff;
  long last_kept = -100;
  long first_popped = 100;
  for (int offset = kFirstOffset; offset <= kLastOffset && env.errors() == 0; ++offset) {
    PopTrial trial;
    if (!pop_trial(env, submit, timing, offset, trial)) return;
    std::printf("%s into an empty queue: CPL1 read %+ld cycles from the push returns 0x%08x, CPL_COUNT %u after\n",
                name, trial.at, trial.value, trial.count);
    if (trial.at <= 0) {
      if (trial.count != 1) {
        env.fail("%s: CPL1 read %+ld cycles from the first push: CPL_COUNT %u, expected 1", name, trial.at,
                 trial.count);
      }
      drain(env, trial.count);
      last_kept = std::max(last_kept, trial.at);
    } else {
      if ((trial.value & 0xffff) != length || trial.count != 0) {
        env.fail("%s: CPL1 read %+ld cycles after the push: 0x%08x and CPL_COUNT %u, expected LEN %u and 0", name,
                 trial.at, trial.value, trial.count, length);
      }
      env.take_completion(ok_word0(trial.id, op), trial.value);
      first_popped = std::min(first_popped, trial.at);
    }
  }
  if (last_kept != 0 || first_popped != 1) {
    env.fail("%s: the read in the push cycle was not hit: last read of an empty queue %+ld, first pop %+ld", name,
             last_kept, first_popped);
  }
}

// One older entry of another job waits while the next completion is
// pushed. Wherever the read falls, it pops the older entry and CPL_COUNT ends
// at one.
void busy_sweep(Env& env, const char* name, const std::function<int()>& submit) {
  const JobTiming timing = calibrate(env, submit);
  drain(env, 1);
  bool hit = false;
  for (int offset = kFirstOffset; offset <= kLastOffset && env.errors() == 0; ++offset) {
    const int older = env.seal(kContext, ade::corpus_text(200 + offset, 40), 0);
    if (!wait_entries(env, older, 1)) return;
    const uint32_t word0 = env.reg_read(kRegCpl0);
    PopTrial trial;
    if (!pop_trial(env, submit, timing, offset, trial)) return;
    std::printf("%s onto one entry: CPL1 read %+ld cycles from the push returns 0x%08x, CPL_COUNT %u after\n", name,
                trial.at, trial.value, trial.count);
    env.take_completion(word0, trial.value);
    if (trial.count != 1) {
      env.fail("%s: CPL1 read %+ld cycles from a push onto one entry: CPL_COUNT %u, expected 1", name, trial.at,
               trial.count);
    }
    hit = hit || trial.at == 0;
    drain(env, 1);
  }
  if (!hit) env.fail("%s: no CPL1 read landed in the push cycle", name);
}

using Sweep = std::function<void(const char*, int, const std::function<int()>&)>;

// A sweep for a seal and for an open of the record that seal gives
void both_directions(Env& env, uint64_t text_seed, const Sweep& sweep) {
  quiet_block(env);
  const std::vector<uint8_t> input = ade::corpus_text(text_seed, 600);
  const int sealed = env.seal(kContext, input, 0);
  if (!wait_entries(env, sealed, 1)) return;
  drain(env, 1);
  const std::vector<uint8_t> record = env.sealed_records[sealed];
  sweep("seal", ade::kSeal, [&env, &input] { return env.seal(kContext, input, 0); });
  if (env.errors() == 0) sweep("open", ade::kOpen, [&env, &record] { return env.open(kContext, record); });
  finish(env);
}

}  // namespace

// ============================================================================
// CPL1 read against a completion push
// ============================================================================

TB_TEST(cpl_pop_push_empty) {
  both_directions(env, 81, [&env](const char* name, int op, const std::function<int()>& submit) {
    empty_sweep(env, name, op, submit);
  });
}

TB_TEST(cpl_pop_push_busy) {
  both_directions(env, 82, [&env](const char* name, int, const std::function<int()>& submit) {
    busy_sweep(env, name, submit);
  });
}

// Fifteen unread entries and one job in flight use the whole credit. A pop
// around the push leaves fifteen entries, and job_ready stays low until the
// pop.
TB_TEST(cpl_pop_push_near_full) {
  quiet_block(env);
  const std::vector<uint8_t> input = ade::corpus_text(83, 600);
  const JobTiming timing = calibrate(env, input);
  drain(env, 1);
  if (env.errors()) return;

  const uint32_t kEntries = 15;
  for (int offset = -1; offset <= 1 && env.errors() == 0; ++offset) {
    int last = -1;
    for (uint32_t i = 0; i < kEntries; ++i) {
      last = env.seal(kContext, ade::corpus_text(100 + 20 * offset + i, 20 + 7 * i), 0);
    }
    if (!wait_entries(env, last, kEntries)) return;
    const uint32_t word0 = env.reg_read(kRegCpl0);
    PopTrial trial;
    if (!pop_trial(env, [&env, &input] { return env.seal(kContext, input, 0); }, timing, offset, trial)) return;
    const uint64_t pop = trial.read->ar_cycle;
    const uint64_t ready = trial.read->job_ready.first(true, env.accept_cycle[trial.id] + 1);
    std::printf("%u entries queued: CPL1 read %+ld cycles from the push, CPL_COUNT %u after, job_ready high again "
                "%s cycles from the read\n",
                kEntries, trial.at, trial.count, cycles_from(ready, pop).c_str());
    env.take_completion(word0, trial.value);
    if (trial.count != kEntries) {
      env.fail("CPL1 read %+ld cycles from a push onto %u entries: CPL_COUNT %u, expected %u", trial.at, kEntries,
               trial.count, kEntries);
    }
    if (ready <= pop || ready == kNever) {
      env.fail("job_ready with the credit used up: high again %s cycles from the pop, expected after it",
               cycles_from(ready, pop).c_str());
    }
    if (offset == 0 && trial.at != 0) env.fail("the read aimed at the push cycle landed %+ld cycles from it", trial.at);
    drain(env, kEntries);
  }
  finish(env);
}

// ============================================================================
// IRQ_STATUS clear against a completion
// ============================================================================

// With the bit clear before, irq rises in the cycle after the push whatever
// the clear does, because only that bit is enabled. A clear that takes
// effect in the push cycle or earlier leaves the bit set, and a later one
// takes irq low in the cycle after it takes effect.
TB_TEST(irq_w1c_push) {
  const std::vector<uint8_t> input = ade::corpus_text(84, 600);
  clear_sweep(env, kIrqCpl, [&env, &input] { return env.seal(kContext, input, 0); });
  finish(env);
}

// A seal of a context with no key fails with NO_KEY and sets ERR as well
TB_TEST(irq_w1c_push_err) {
  const std::vector<uint8_t> input = ade::corpus_text(87, 300);
  clear_sweep(env, kIrqErr, [&env, &input] { return env.seal(kContext + 1, input, 0); });
  env.seal(kContext + 1, input, 0);
  finish(env);
}

// IRQ_STATUS.CPL is still set from the completion before. A clear ahead of
// the push takes irq low until the cycle after the push, one in the push
// cycle leaves irq high throughout, and a later one takes it low for good.
TB_TEST(irq_w1c_push_set) {
  quiet_block(env);
  const std::vector<uint8_t> input = ade::corpus_text(85, 600);
  const JobTiming timing = calibrate(env, input);
  drain(env, 1);
  if (env.errors()) return;

  for (int offset = -2; offset <= 2 && env.errors() == 0; ++offset) {
    if (!(env.reg_read(kRegIrqStatus) & kIrqCpl)) {
      const int setter = env.seal(kContext, ade::corpus_text(86, 40), 0);
      if (!wait_entries(env, setter, 1)) return;
      drain(env, 1);
    }
    auto clear = std::make_shared<TimedAccess>();
    clear->write = true;
    clear->address = kRegIrqStatus;
    clear->data = kIrqCpl;
    const int id = env.seal(kContext, input, 0);
    if (!run_timed(env, id, clear, timing.push + offset - 1)) return;

    // irq shows the push only after a dip, so the calibrated cycle stands
    const uint64_t push = calibrated_push(env, id, timing);
    const long at = static_cast<long>(clear->effect_cycle()) - static_cast<long>(push);
    const uint32_t status = env.reg_read(kRegIrqStatus);
    const uint64_t fall = clear->irq.first(false, clear->watch_start);
    const uint64_t rise = fall == kNever ? kNever : clear->irq.first(true, fall);
    std::printf("clear %+ld cycles from the push with CPL set: irq fall %s, rise %s, IRQ_STATUS 0x%x\n", at,
                cycles_from(fall, push).c_str(), cycles_from(rise, push).c_str(), status);
    if (!clear->irq.at(clear->watch_start)) env.fail("irq low before the clear with IRQ_STATUS.CPL set");
    const bool kept = at <= 0;
    if ((status & kIrqCpl) != (kept ? kIrqCpl : 0)) {
      env.fail("clear %+ld cycles from the push leaves IRQ_STATUS.CPL %u, expected %d", at, status & kIrqCpl, kept);
    }
    const uint64_t expected_fall = at == 0 ? kNever : clear->effect_cycle() + 1;
    const uint64_t expected_rise = at < 0 ? push + 1 : kNever;
    if (fall != expected_fall || rise != expected_rise) {
      env.fail("clear %+ld cycles from the push with CPL set: irq fall %s and rise %s from the push", at,
               cycles_from(fall, push).c_str(), cycles_from(rise, push).c_str());
    }
    if (offset != at) env.fail("clear aimed %+d cycles from the push took effect at %+ld", offset, at);
    drain(env, 1);
  }
  finish(env);
}

}  // namespace tb
