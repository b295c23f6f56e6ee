// =============================================================================
// cm_fuse_main.cpp : test runner of the fuse controller testbench
// =============================================================================

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "cm_fuse_harness.h"
#include "cm_runner.h"

#ifndef CM_FUSE_BUILD
#define CM_FUSE_BUILD 0
#endif

namespace {

constexpr cm::fuse::Build kBuild = cm::fuse::Build(CM_FUSE_BUILD);

struct Suite : cm::runner::SuiteDefaults {
  using Harness = cm::fuse::Harness;
  using Test    = cm::fuse::TestInfo;

  static std::vector<Test>& registry() { return cm::fuse::test_registry(); }
  static bool held(const Test& t) { return t.build_mask & (1u << CM_FUSE_BUILD); }
  static std::string missing() {
    return std::string("no such test in the ") + cm::fuse::build_name(kBuild) + " build";
  }
  static std::unique_ptr<Harness> open(const Test& t, uint64_t seed, int argc, char** argv) {
    return std::make_unique<Harness>(kBuild, t.name, seed, t.cycle_limit, argc, argv);
  }
  static void close(Harness& h) { h.finish(); }
  static std::vector<std::string> measures(const Harness& h) { return h.measures(); }
};

}  // namespace

int main(int argc, char** argv) { return cm::runner::run<Suite>(argc, argv); }
