// ============================================================================
// tb_main.cpp : memory-encryption controller test selection and result
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_tests.h"
#include "verilated.h"

#ifndef ADE_MEC_MAX_LINES_LOG
#define ADE_MEC_MAX_LINES_LOG 27
#endif
#ifndef ADE_MEC_REQ_DEPTH
#define ADE_MEC_REQ_DEPTH 32
#endif
#ifndef ADE_MEC_META_ENTRIES
#define ADE_MEC_META_ENTRIES 64
#endif
#ifndef ADE_MEC_WALKS
#define ADE_MEC_WALKS 4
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

  tb::Build build;
  build.max_lines_log = ADE_MEC_MAX_LINES_LOG;
  build.req_depth = ADE_MEC_REQ_DEPTH;
  build.meta_entries = ADE_MEC_META_ENTRIES;
  build.walks = ADE_MEC_WALKS;

  tb::Env env(seed, build, argc, argv);
  env.reset();
  test->second(env);
  // A test that already failed is not drained, so a stuck design ends at once
  if (env.errors() == 0 && !env.stopped()) env.run_until_idle();

  std::printf("%s: %s seed %llu, %llu cycles, %llu bursts and %llu beats checked against the model, "
              "%llu data writes and %llu node write-backs checked with OpenSSL, %d errors\n",
              env.errors() ? "FAIL" : "PASS", name.c_str(), static_cast<unsigned long long>(seed),
              static_cast<unsigned long long>(env.cycle()), static_cast<unsigned long long>(env.responses_checked),
              static_cast<unsigned long long>(env.beats_checked),
              static_cast<unsigned long long>(env.image().data_writes()),
              static_cast<unsigned long long>(env.image().writebacks()), env.errors());
  return env.errors() ? 1 : 0;
}
