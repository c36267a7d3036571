// ============================================================================
// ade_cov_dump.cpp : coverage file writer for the testbench
// ============================================================================

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Counts go to ADE_COV_DIR, one file per test and seed, because the runner
// starts several tests at once from the same folder.
extern "C" void ade_cov_write(const char* name) {
  const char* folder = std::getenv("ADE_COV_DIR");
  if (folder == nullptr || *folder == '\0') return;
  Verilated::threadContextp()->coveragep()->write(std::string(folder) + "/" + name);
}
