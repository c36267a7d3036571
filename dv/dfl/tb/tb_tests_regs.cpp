// ============================================================================
// tb_tests_regs.cpp : DEFLATE register accesses timed to a completion push
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <vector>

#include "Vade_dfl_top.h"
#include "tb_tests.h"
#include "tb_timed_access.h"

namespace tb {

namespace {

// ============================================================================
// Timing around the push
// ============================================================================

constexpr int kFirstOffset = -4;
constexpr int kLastOffset = 8;
constexpr uint32_t kIrqCpl = 0x1;
constexpr uint32_t kIrqErr = 0x2;
constexpr uint32_t kCtrlIrqCpl = 0x103;
constexpr uint64_t kTail = 48;

uint32_t cpl_count(Env& env) { return (env.reg_read(kRegStatus) >> 8) & 0x1f; }

// Every beat offered and taken, no completion poll, the CPL interrupt enabled
void quiet_block(Env& env) {
  env.poll_completions = false;
  env.run_until([&env] { return env.axi_idle(); }, 1000);
  env.job_gap_max = 0;
  env.axi_delay_max = 0;
  env.axi_ready_probability = 1.0;
  for (int op = 0; op < 2; ++op) {
    env.in_valid_probability[op] = 1.0;
    env.out_ready_probability[op] = 1.0;
  }
  env.reg_write(kRegCtrl, kCtrlIrqCpl);
}

// The job's cycles on an idle block, counted from its first input beat
struct JobTiming {
  long last_beat = 0;  // last output beat
  long push = 0;       // completion push
};

// Runs job id, already submitted, with the access offered at first input
// beat + from_first. The watch goes on kTail cycles past the last output
// beat and the access.
bool run_timed(Env& env, int id, const std::shared_ptr<TimedAccess>& access, long from_first) {
  env.run_until([&env] { return env.axi_idle(); }, 1000);
  if (!env.run_until([&env, id] { return env.job(id).first_in_cycle != 0; }, 100000)) {
    env.fail("job %d took no input", id);
    return false;
  }
  if (access->offered) access->offer_cycle = env.job(id).first_in_cycle + static_cast<uint64_t>(from_first);
  if (access->offered && access->offer_cycle <= env.cycle() + 1) {
    env.fail("test error: access aimed at cycle %llu, already past",
             static_cast<unsigned long long>(access->offer_cycle));
    return false;
  }
  watch(env, access);
  const bool finished = env.run_until(
      [&env, id, access] {
        const JobRecord& job = env.job(id);
        if (!job.out_done || (access->offered && !access->done)) return false;
        const uint64_t end = std::max(job.last_out_cycle, access->offered ? access->offer_cycle : 0);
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
  const JobRecord& job = env.job(id);
  const uint64_t rise = watch_only->irq.first(true, watch_only->watch_start);
  if (rise == kNever) env.fail("calibration: irq did not rise for job %d", id);
  timing.last_beat = static_cast<long>(job.last_out_cycle - job.first_in_cycle);
  timing.push = static_cast<long>(rise - 1 - job.first_in_cycle);
  std::printf("calibration: last output beat %ld and push %ld cycles after the first input beat\n", timing.last_beat,
              timing.push);
  return timing;
}

JobTiming calibrate(Env& env, const std::vector<uint8_t>& input) {
  return calibrate(env, [&env, &input] { return env.compress(input); });
}

// Push cycle of a job as calibrated, after a check of its last output beat
uint64_t calibrated_push(Env& env, int id, const JobTiming& timing) {
  const JobRecord& job = env.job(id);
  if (job.last_out_cycle != job.first_in_cycle + static_cast<uint64_t>(timing.last_beat)) {
    env.fail("job %d: last output beat %ld cycles after the first input beat, calibrated %ld", id,
             static_cast<long>(job.last_out_cycle - job.first_in_cycle), timing.last_beat);
  }
  return job.first_in_cycle + static_cast<uint64_t>(timing.push);
}

// Push cycle of a timed job from its irq rise, or the calibrated one
uint64_t push_cycle(Env& env, int id, const TimedAccess& access, const JobTiming& timing) {
  const JobRecord& job = env.job(id);
  const uint64_t predicted = calibrated_push(env, id, timing);
  const uint64_t rise = access.irq.first(true, access.watch_start);
  if (rise == kNever) return predicted;
  if (rise - 1 != predicted) {
    env.fail("job %d: irq rose %ld cycles after the first input beat, calibrated %ld", id,
             static_cast<long>(rise - job.first_in_cycle), timing.push + 1);
  }
  return rise - 1;
}

// CPL0 to CPL2 of a job's completion as the model gives them, for an entry
// that a CPL3 read popped before CPL0 could see it
void take_unseen(Env& env, int id, uint32_t crc) {
  const JobRecord& job = env.job(id);
  const uint32_t word0 = 1u | static_cast<uint32_t>(job.job.op) << 1 | static_cast<uint32_t>(job.expect.status) << 4 |
                         static_cast<uint32_t>(job.job.tag) << 16;
  env.take_completion(word0, job.expect.in_bytes, job.expect.out_bytes, crc);
}

struct Head {
  uint32_t words[3] = {};
};

Head read_head(Env& env) {
  Head head;
  for (int i = 0; i < 3; ++i) head.words[i] = env.reg_read(kRegCpl0 + 4 * static_cast<uint32_t>(i));
  if (!(head.words[0] & 1)) env.fail("CPL0 reads 0x%08x, expected a valid head entry", head.words[0]);
  return head;
}

// Waits for every submitted job's output packet and for count unread entries
bool wait_entries(Env& env, uint32_t count) {
  const size_t jobs = env.job_count();
  const bool sent = env.run_until(
      [&env, jobs] {
        for (size_t id = 0; id < jobs; ++id) {
          if (!env.job(static_cast<int>(id)).out_done) return false;
        }
        return true;
      },
      400000);
  for (int i = 0; sent && i < 100; ++i) {
    if (cpl_count(env) == count) return true;
  }
  env.fail("CPL_COUNT did not reach %u", count);
  return false;
}

void drain(Env& env, uint32_t expected) {
  for (uint32_t popped = 0; popped < expected; ++popped) {
    if (!env.pop_completion()) {
      env.fail("completion %u of %u missing", popped + 1, expected);
      return;
    }
  }
  const uint32_t left = cpl_count(env);
  if (left != 0) env.fail("CPL_COUNT %u after popping the %u entries", left, expected);
}

void finish(Env& env) {
  env.reg_write(kRegCtrl, 0x3);
  env.poll_completions = true;
  env.compress(text_bytes(9, 300));
  env.run_until_idle();
}

// One CPL3 read aimed offset cycles from the push of the job that submit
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
  trial.read->address = kRegCpl3;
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

// The first completion is pushed into an empty queue while CPL3 is read. A
// read up to the push cycle sees an empty queue, reads zero and pops
// nothing, so the entry stays. A later read pops it.
void empty_sweep(Env& env, const char* name, const std::function<int()>& submit) {
  const JobTiming timing = calibrate(env, submit);
  drain(env, 1);
  long last_empty = -100;
  long first_popped = 100;
  for (int offset = kFirstOffset; offset <= kLastOffset && env.errors() == 0; ++offset) {
    PopTrial trial;
    if (!pop_trial(env, submit, timing, offset, trial)) return;
    const uint32_t crc = env.job(trial.id).expect.crc;
    std::printf("%s into an empty queue: CPL3 read %+ld cycles from the push returns 0x%08x, CPL_COUNT %u after\n",
                name, trial.at, trial.value, trial.count);
    if (trial.at <= 0) {
      if (trial.value != 0 || trial.count != 1) {
        env.fail("%s: CPL3 read %+ld cycles from the first push: 0x%08x and CPL_COUNT %u, expected 0 and 1", name,
                 trial.at, trial.value, trial.count);
      }
      drain(env, 1);
      last_empty = std::max(last_empty, trial.at);
    } else {
      if (trial.value != crc || trial.count != 0) {
        env.fail("%s: CPL3 read %+ld cycles after the push: 0x%08x and CPL_COUNT %u, expected CRC 0x%08x and 0", name,
                 trial.at, trial.value, trial.count, crc);
      }
      if (trial.value == crc) take_unseen(env, trial.id, crc);
      first_popped = std::min(first_popped, trial.at);
    }
  }
  if (last_empty != 0 || first_popped != 1) {
    env.fail("%s: the read in the push cycle was not hit: last read of an empty queue %+ld, first pop %+ld", name,
             last_empty, first_popped);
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
    env.compress(text_bytes(200 + offset, 50));
    if (!wait_entries(env, 1)) return;
    const Head head = read_head(env);
    PopTrial trial;
    if (!pop_trial(env, submit, timing, offset, trial)) return;
    std::printf("%s onto one entry: CPL3 read %+ld cycles from the push returns 0x%08x, CPL_COUNT %u after\n", name,
                trial.at, trial.value, trial.count);
    env.take_completion(head.words[0], head.words[1], head.words[2], trial.value);
    if (trial.count != 1) {
      env.fail("%s: CPL3 read %+ld cycles from a push onto one entry: CPL_COUNT %u, expected 1", name, trial.at,
               trial.count);
    }
    hit = hit || trial.at == 0;
    drain(env, 1);
  }
  if (!hit) env.fail("%s: no CPL3 read landed in the push cycle", name);
}

using Sweep = std::function<void(const char*, const std::function<int()>&)>;

// A sweep for a compress job and for a decompress job of zlib's stream of
// the same input
void both_directions(Env& env, uint64_t text_seed, const Sweep& sweep) {
  quiet_block(env);
  const std::vector<uint8_t> input = text_bytes(text_seed, 600);
  const std::vector<uint8_t> stream = zlib_deflate(input, 6);
  sweep("compress", [&env, &input] { return env.compress(input); });
  if (env.errors() == 0) {
    sweep("decompress", [&env, &stream, &input] {
      return env.decompress(stream, static_cast<uint32_t>(input.size()));
    });
  }
  finish(env);
}

}  // namespace

// ============================================================================
// CPL3 read against a completion push
// ============================================================================

TB_TEST(dfl_cpl_pop_push_empty) {
  both_directions(env, 71, [&env](const char* name, const std::function<int()>& submit) {
    empty_sweep(env, name, submit);
  });
}

TB_TEST(dfl_cpl_pop_push_busy) {
  both_directions(env, 72, [&env](const char* name, const std::function<int()>& submit) {
    busy_sweep(env, name, submit);
  });
}

// Fifteen unread entries and one job in flight use the whole credit. A pop
// around the push leaves fifteen entries, and job_ready stays low until the
// pop.
TB_TEST(dfl_cpl_pop_push_near_full) {
  quiet_block(env);
  const std::vector<uint8_t> input = text_bytes(73, 600);
  const JobTiming timing = calibrate(env, input);
  drain(env, 1);
  if (env.errors()) return;

  const uint32_t kEntries = 15;
  for (int offset = -1; offset <= 1 && env.errors() == 0; ++offset) {
    for (uint32_t i = 0; i < kEntries; ++i) env.compress(text_bytes(100 + 20 * offset + i, 20 + 7 * i));
    if (!wait_entries(env, kEntries)) return;
    const Head head = read_head(env);
    PopTrial trial;
    if (!pop_trial(env, [&env, &input] { return env.compress(input); }, timing, offset, trial)) return;
    const uint64_t pop = trial.read->ar_cycle;
    const uint64_t ready = trial.read->job_ready.first(true, env.job(trial.id).accept_cycle + 1);
    std::printf("%u entries queued: CPL3 read %+ld cycles from the push, CPL_COUNT %u after, job_ready high again "
                "%s cycles from the read\n",
                kEntries, trial.at, trial.count, cycles_from(ready, pop).c_str());
    env.take_completion(head.words[0], head.words[1], head.words[2], trial.value);
    if (trial.count != kEntries) {
      env.fail("CPL3 read %+ld cycles from a push onto %u entries: CPL_COUNT %u, expected %u", trial.at, kEntries,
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
TB_TEST(dfl_irq_w1c_push) {
  const std::vector<uint8_t> input = text_bytes(74, 600);
  clear_sweep(env, kIrqCpl, [&env, &input] { return env.compress(input); });
  finish(env);
}

// A decompress job that fails on its reserved block type sets ERR as well
TB_TEST(dfl_irq_w1c_push_err) {
  clear_sweep(env, kIrqErr, [&env] { return env.decompress({0x07}, 100); });
  env.decompress({0x07}, 100);
  finish(env);
}

// IRQ_STATUS.CPL is still set from the completion before. A clear ahead of
// the push takes irq low until the cycle after the push, one in the push
// cycle leaves irq high throughout, and a later one takes it low for good.
TB_TEST(dfl_irq_w1c_push_set) {
  quiet_block(env);
  const std::vector<uint8_t> input = text_bytes(75, 600);
  const JobTiming timing = calibrate(env, input);
  drain(env, 1);
  if (env.errors()) return;

  for (int offset = -2; offset <= 2 && env.errors() == 0; ++offset) {
    if (!(env.reg_read(kRegIrqStatus) & kIrqCpl)) {
      env.compress(text_bytes(76, 40));
      if (!wait_entries(env, 1)) return;
      drain(env, 1);
    }
    auto clear = std::make_shared<TimedAccess>();
    clear->write = true;
    clear->address = kRegIrqStatus;
    clear->data = kIrqCpl;
    const int id = env.compress(input);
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
