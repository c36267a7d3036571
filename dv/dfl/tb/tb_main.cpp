// ============================================================================
// tb_main.cpp : DEFLATE test selection and result
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_tests.h"
#include "verilated.h"

#ifndef ADE_DFL_HASH_LOG
#define ADE_DFL_HASH_LOG 13
#endif
#ifndef ADE_DFL_BLOCK_LOG
#define ADE_DFL_BLOCK_LOG 14
#endif
#ifndef ADE_DFL_DEF_WINDOW_LOG
#define ADE_DFL_DEF_WINDOW_LOG 15
#endif
#ifndef ADE_DFL_INF_WINDOW_LOG
#define ADE_DFL_INF_WINDOW_LOG 15
#endif

namespace tb {

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

}  // namespace tb

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--list") == 0) {
      for (const auto& entry : tb::test_registry()) std::printf("%s\n", entry.first.c_str());
      return 0;
    }
    if (std::strncmp(argv[i], "+test=", 6) == 0) name = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  auto test = tb::test_registry().find(name);
  if (test == tb::test_registry().end()) {
    std::printf("FAIL: unknown test '%s' (use --list)\n", name.c_str());
    return 2;
  }

  dfl::Params params;
  params.hash_log = ADE_DFL_HASH_LOG;
  params.block_log = ADE_DFL_BLOCK_LOG;
  params.def_window_log = ADE_DFL_DEF_WINDOW_LOG;
  params.inf_window_log = ADE_DFL_INF_WINDOW_LOG;

  tb::Env env(seed, params, argc, argv);
  env.reset();
  test->second(env);
  // A test that already failed is not drained, so a stuck design ends at once
  if (!env.idle() && env.errors() == 0) env.run_until_idle();
  if (env.idle() && env.errors() == 0) env.check_final_registers();

  std::string codes;
  for (int code = 0; code <= 10; ++code) {
    if (env.err_counts[code] == 0) continue;
    codes += " " + std::string(dfl::status_name(code)) + "=" + std::to_string(env.err_counts[code]);
  }
  std::printf("%s: %s seed %llu, %llu cycles, %d packets, %d completions (%s ), %d errors\n",
              env.errors() ? "FAIL" : "PASS", name.c_str(), static_cast<unsigned long long>(seed),
              static_cast<unsigned long long>(env.cycle()), env.packets_checked, env.completions_checked,
              codes.c_str(), env.errors());
  return env.errors() ? 1 : 0;
}
