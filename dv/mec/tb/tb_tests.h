// ============================================================================
// tb_tests.h : named memory-encryption controller tests and helpers
// ============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

using TestFunction = std::function<void(Env&)>;

std::map<std::string, TestFunction>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, TestFunction function) { test_registry()[name] = function; }
};

// Every test is named with the prefix mec_
#define TB_TEST(name)                                                   \
  static void test_##name(::tb::Env& env);                              \
  static ::tb::TestRegistration registration_##name(#name, test_##name); \
  static void test_##name(::tb::Env& env)

// ============================================================================
// Helpers shared by the tests
// ============================================================================

// A region of 2^lines_log lines at random 4 KiB aligned bases in the 40-bit
// space, data and metadata apart
Layout random_layout(Env& env, int lines_log);
int largest_lines_log(Env& env, int wanted);

// Backpressure and completion order of every channel, from a level of 0
// (none, fixed latency) to 3 (heavy, long jitter)
void set_pressure(Env& env, int level);

// Waits for every burst and the model
void settle(Env& env);

// Random host traffic on lines [first, first + count): full and partial
// writes, narrow and WRAP bursts, reads, several IDs
void random_traffic(Env& env, int bursts, uint64_t first, uint64_t count, double write_share = 0.5);

// A partial write of the byte mask over a line, as one INCR burst of 16-byte beats
int write_mask(Env& env, uint8_t id, uint64_t line, const uint8_t* bytes, uint64_t mask);

// Register expectations
void expect_reg(Env& env, uint32_t address, uint32_t value, const char* name);
void expect_error_log(Env& env, int code, uint32_t index, uint32_t level_word);
uint32_t err_count(Env& env, int code);

// Last response of a request
bool answered_ok(const Env& env, int serial);

}  // namespace tb
