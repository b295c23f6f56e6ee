// =============================================================================
// cm_sys_main.cpp : test runner of the system bench
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <exception>
#include <string>
#include <vector>

#include "cm_sys_harness.h"

namespace {

struct Options {
  std::vector<std::string> tests;
  uint64_t seed = 1;
  bool list = false;
  bool verbose = false;
};

Options parse(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    if (a.rfind("+test=", 0) == 0) {
      o.tests.push_back(a.substr(6));
    } else if (a.rfind("+seed=", 0) == 0) {
      o.seed = std::strtoull(a.c_str() + 6, nullptr, 0);
    } else if (a == "--list") {
      o.list = true;
    } else if (a == "-v" || a == "--verbose") {
      o.verbose = true;
    } else if (a[0] != '+' && a[0] != '-') {
      o.tests.push_back(a);
    }
  }
  return o;
}

}  // namespace

int main(int argc, char** argv) {
  const Options opt = parse(argc, argv);

  std::vector<const cm::sys::TestInfo*> run;
  for (const cm::sys::TestInfo& t : cm::sys::test_registry()) run.push_back(&t);

  if (opt.list) {
    for (const cm::sys::TestInfo* t : run) std::printf("%s\n", t->name.c_str());
    return 0;
  }

  unsigned passed = 0;
  unsigned failed = 0;
  if (!opt.tests.empty()) {
    std::vector<const cm::sys::TestInfo*> chosen;
    for (const std::string& name : opt.tests) {
      const cm::sys::TestInfo* hit = nullptr;
      for (const cm::sys::TestInfo* t : run)
        if (t->name == name) hit = t;
      if (hit) {
        chosen.push_back(hit);
      } else {
        std::printf("FAIL %s: no such test\n", name.c_str());
        ++failed;
      }
    }
    run = chosen;
  }

  for (const cm::sys::TestInfo* t : run) {
    std::string why;
    unsigned checks = 0;
    uint64_t cycles = 0;
    try {
      cm::sys::Harness h(t->name, opt.seed, t->cycle_limit, argc, argv);
      h.verbose = opt.verbose;
      try {
        t->body(h);
        h.check_fuse_macro();
      } catch (const cm::sys::Watchdog& w) {
        h.error("%s", w.what());
      } catch (const std::exception& e) {
        h.error("exception: %s", e.what());
      }
      checks = h.checks();
      cycles = h.now();
      if (h.errors() > 0) {
        why = h.messages().front();
        if (h.errors() > 1) why += " (and " + std::to_string(h.errors() - 1) + " more)";
      } else if (checks == 0) {
        why = "the test checked nothing";
      }
      if (opt.verbose && h.errors() > 1)
        for (const std::string& m : h.messages()) std::printf("    %s\n", m.c_str());
    } catch (const std::exception& e) {
      why = std::string("harness: ") + e.what();
    }
    if (why.empty()) {
      ++passed;
      std::printf("PASS %s (%llu cycles, %u checks)\n", t->name.c_str(),
                  (unsigned long long)cycles, checks);
    } else {
      ++failed;
      std::printf("FAIL %s: %s\n", t->name.c_str(), why.c_str());
    }
    std::fflush(stdout);
  }

  std::printf("%u passed, %u failed\n", passed, failed);
  if (passed + failed == 0) std::printf("no test ran\n");
  return (failed || passed + failed == 0) ? 1 : 0;
}
