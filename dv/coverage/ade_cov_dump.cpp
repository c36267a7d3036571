// ============================================================================
// ade_cov_dump.cpp : coverage file writer for the testbenches
// ============================================================================

#include <unistd.h>

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// The runner starts several tests at once, so every test writes its own file
// under ADE_COV_DIR. A name already taken gets the process id appended.
extern "C" void ade_cov_write(const char* name) {
  const char* folder = std::getenv("ADE_COV_DIR");
  if (folder == nullptr || *folder == '\0') return;
  std::string path = std::string(folder) + "/" + name;
  if (access((path + ".dat").c_str(), F_OK) == 0) path += "_" + std::to_string(getpid());
  Verilated::threadContextp()->coveragep()->write(path + ".dat");
}
