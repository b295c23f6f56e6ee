// =============================================================================
// cm_sys_main.cpp : test runner of the system bench
// =============================================================================

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "cm_runner.h"
#include "cm_sys_harness.h"

namespace {

struct Suite : cm::runner::SuiteDefaults {
  using Harness = cm::sys::Harness;
  using Test    = cm::sys::TestInfo;

  static std::vector<Test>& registry() { return cm::sys::test_registry(); }
  static bool held(const Test&) { return true; }
  static std::string missing() { return "no such test"; }
  static std::unique_ptr<Harness> open(const Test& t, uint64_t seed, int argc, char** argv) {
    return std::make_unique<Harness>(t.name, seed, t.cycle_limit, argc, argv);
  }
  static void close(Harness& h) { h.check_fuse_macro(); }
};

}  // namespace

int main(int argc, char** argv) { return cm::runner::run<Suite>(argc, argv); }
