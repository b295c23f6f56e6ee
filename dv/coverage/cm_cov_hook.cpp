// =============================================================================
// cm_cov_hook.cpp : coverage data file of each model context
// =============================================================================

#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// A process can build several contexts in turn (one per test or sub-bench),
// each with its own counters. Each one gets its own file, numbered in order
// after the name given by +verilator+coverage+file+, so none overwrites
// another.
extern "C" void cm_cov_dump() {
  static unsigned count = 0;
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope->contextp();

  std::string stem = context->coverageFilename();
  const std::string suffix = ".dat";
  if (stem.size() > suffix.size() &&
      stem.compare(stem.size() - suffix.size(), suffix.size(), suffix) == 0)
    stem.resize(stem.size() - suffix.size());

  context->coveragep()->write(stem + "_" + std::to_string(count++) + suffix);
}
