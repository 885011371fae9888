// ============================================================================
// jf_cov_dump.cpp : coverage data file writer for the coverage builds
// ============================================================================

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {
int models_registered = 0;
}

// One data file per model, so a testbench that builds a model per seed keeps
// every seed
extern "C" int jf_cov_register() { return models_registered++; }

extern "C" int jf_cov_period() {
  const char *text = std::getenv("JF_COVERAGE_PERIOD");
  return text ? std::atoi(text) : 0;
}

extern "C" void jf_cov_zero() {
  const VerilatedScope *scope = static_cast<const VerilatedScope *>(svGetScope());
  scope->contextp()->coveragep()->zero();
}

// The counters belong to the context of the calling model, which is not
// always the default context
extern "C" void jf_cov_write(int index) {
  const char *prefix = std::getenv("JF_COVERAGE_FILE");
  if (!prefix) return;
  const VerilatedScope *scope = static_cast<const VerilatedScope *>(svGetScope());
  std::string name = std::string(prefix) + "." + std::to_string(index) + ".dat";
  scope->contextp()->coveragep()->write(name);
}
