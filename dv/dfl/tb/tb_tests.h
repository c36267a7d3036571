// ============================================================================
// tb_tests.h : named DEFLATE engine tests
// ============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>

#include "tb_env.h"

namespace tb {

using TestFunction = std::function<void(Env&)>;

std::map<std::string, TestFunction>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, TestFunction function) { test_registry()[name] = function; }
};

// Every test is named with the prefix dfl_
#define TB_TEST(name)                                                   \
  static void test_##name(::tb::Env& env);                              \
  static ::tb::TestRegistration registration_##name(#name, test_##name); \
  static void test_##name(::tb::Env& env)

}  // namespace tb
