// =============================================================================
// cm_main.cpp : test runner of the Verilated testbench
// =============================================================================

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "cm_harness.h"
#include "cm_runner.h"

#ifndef CM_TABLE_SEL
#define CM_TABLE_SEL 0
#endif

namespace {

struct Suite : cm::runner::SuiteDefaults {
  using Harness = cm::Harness;
  using Test    = cm::TestInfo;

  static std::vector<Test>& registry() { return cm::test_registry(); }
  static bool held(const Test& t) {
    return t.table_mask & (CM_TABLE_SEL ? cm::kChipTable : cm::kTestTable);
  }
  static std::string missing() {
    return std::string("no such test for the ") + (CM_TABLE_SEL ? "chip" : "test") + " table";
  }
  static std::unique_ptr<Harness> open(const Test& t, uint64_t seed, int argc, char** argv) {
    return std::make_unique<Harness>(CM_TABLE_SEL, t.name, seed, t.cycle_limit, argc, argv);
  }
};

}  // namespace

int main(int argc, char** argv) { return cm::runner::run<Suite>(argc, argv); }
