// =============================================================================
// cm_runner.h : test runner shared by the Verilated benches
// =============================================================================

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

namespace cm {

// Thrown by a harness to end the test in progress
class Watchdog : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

inline std::string vformat(const char* fmt, va_list ap) {
  char buf[1024];
  std::vsnprintf(buf, sizeof buf, fmt, ap);
  return buf;
}

// =============================================================================
// Harness base
// =============================================================================
// Cycle count, checks and messages of a test, which the runner reads
class HarnessBase {
 public:
  uint64_t now() const { return cycle_; }

  bool check(bool cond, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  bool expect_eq(uint64_t seen, uint64_t expected, const char* what);
  unsigned checks() const { return checks_; }
  unsigned errors() const { return errors_; }
  const std::vector<std::string>& messages() const { return messages_; }
  bool verbose = false;

 protected:
  uint64_t cycle_ = 0;

 private:
  unsigned checks_ = 0;
  unsigned errors_ = 0;
  std::vector<std::string> messages_;
};

inline bool HarnessBase::check(bool cond, const char* fmt, ...) {
  ++checks_;
  if (cond) return true;
  va_list ap;
  va_start(ap, fmt);
  const std::string s = vformat(fmt, ap);
  va_end(ap);
  ++errors_;
  char pre[48];
  std::snprintf(pre, sizeof pre, "[%llu] ", (unsigned long long)cycle_);
  messages_.push_back(pre + s);
  if (verbose) std::printf("  ERROR %s%s\n", pre, s.c_str());
  return false;
}

inline void HarnessBase::error(const char* fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  const std::string s = vformat(fmt, ap);
  va_end(ap);
  check(false, "%s", s.c_str());
}

inline void HarnessBase::note(const char* fmt, ...) {
  if (!verbose) return;
  va_list ap;
  va_start(ap, fmt);
  const std::string s = vformat(fmt, ap);
  va_end(ap);
  std::printf("  note [%llu] %s\n", (unsigned long long)cycle_, s.c_str());
}

inline bool HarnessBase::expect_eq(uint64_t seen, uint64_t expected, const char* what) {
  return check(seen == expected, "%s: seen 0x%llx, expected 0x%llx", what,
               (unsigned long long)seen, (unsigned long long)expected);
}

// =============================================================================
// Reset pin falls between edges
// =============================================================================
// A fall of a block's rst_ni between two edges, with the outputs just before
// and just after it in the same cycle
template <typename Snapshot>
struct PinFallOf {
  bool     fired = false;
  uint64_t cycle = 0;
  Snapshot before;
  Snapshot after;
};

// Adds "name a -> b" to a list of outputs when the two values differ
inline void note_change(std::string& list, bool before, bool after, const char* name) {
  if (before == after) return;
  list += std::string(list.empty() ? "" : ", ") + name + " " + std::to_string(int(before)) +
          " -> " + std::to_string(int(after));
}

namespace runner {

// =============================================================================
// Command line
// =============================================================================
struct Options {
  std::vector<std::string> tests;
  uint64_t seed = 1;
  bool list = false;
  bool verbose = false;
};

inline Options parse(int argc, char** argv) {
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

// =============================================================================
// Suites
// =============================================================================
// A suite names its Harness and Test types and gives registry(), held(test)
// for the tests this binary runs, missing() for the reason a named test is
// not held, and open(test, seed, argc, argv) for a fresh harness. close() runs
// after the body and may fail the test; measures() are printed ahead of the
// verdict.
struct SuiteDefaults {
  template <class Harness>
  static void close(Harness&) {}
  template <class Harness>
  static std::vector<std::string> measures(const Harness&) {
    return {};
  }
};

struct Outcome {
  std::string why;   // empty when the test passed
  unsigned checks = 0;
  uint64_t cycles = 0;
  std::vector<std::string> measures;
};

// =============================================================================
// One test
// =============================================================================
template <class Suite>
Outcome run_one(const typename Suite::Test& t, const Options& opt, int argc, char** argv) {
  Outcome o;
  try {
    const std::unique_ptr<typename Suite::Harness> owned = Suite::open(t, opt.seed, argc, argv);
    typename Suite::Harness& h = *owned;
    h.verbose = opt.verbose;
    try {
      t.body(h);
      Suite::close(h);
    } catch (const Watchdog& w) {
      h.error("%s", w.what());
    } catch (const std::exception& e) {
      h.error("exception: %s", e.what());
    }
    o.checks   = h.checks();
    o.cycles   = h.now();
    o.measures = Suite::measures(h);
    if (h.errors() > 0) {
      o.why = h.messages().front();
      if (h.errors() > 1) o.why += " (and " + std::to_string(h.errors() - 1) + " more)";
    } else if (o.checks == 0) {
      o.why = "the test checked nothing";
    }
    if (opt.verbose && h.errors() > 1)
      for (const std::string& m : h.messages()) std::printf("    %s\n", m.c_str());
  } catch (const std::exception& e) {
    o.why = std::string("harness: ") + e.what();
  }
  return o;
}

// =============================================================================
// Test list
// =============================================================================
// Runs the named tests, or every test the binary holds, and prints a verdict
// line for each and a count; exits 1 when a test failed or none ran
template <class Suite>
int run(int argc, char** argv) {
  using Test = typename Suite::Test;
  const Options opt = parse(argc, argv);

  std::vector<const Test*> tests;
  for (const Test& t : Suite::registry())
    if (Suite::held(t)) tests.push_back(&t);

  if (opt.list) {
    for (const Test* t : tests) std::printf("%s\n", t->name.c_str());
    return 0;
  }

  unsigned passed = 0;
  unsigned failed = 0;
  if (!opt.tests.empty()) {
    std::vector<const Test*> named;
    for (const std::string& name : opt.tests) {
      const Test* hit = nullptr;
      for (const Test* t : tests)
        if (t->name == name) hit = t;
      if (hit) {
        named.push_back(hit);
      } else {
        std::printf("FAIL %s: %s\n", name.c_str(), Suite::missing().c_str());
        ++failed;
      }
    }
    tests = named;
  }

  for (const Test* t : tests) {
    const Outcome o = run_one<Suite>(*t, opt, argc, argv);
    for (const std::string& m : o.measures) std::printf("  %s: %s\n", t->name.c_str(), m.c_str());
    if (o.why.empty()) {
      ++passed;
      std::printf("PASS %s (%llu cycles, %u checks)\n", t->name.c_str(),
                  (unsigned long long)o.cycles, o.checks);
    } else {
      ++failed;
      std::printf("FAIL %s: %s\n", t->name.c_str(), o.why.c_str());
    }
    std::fflush(stdout);
  }

  std::printf("%u passed, %u failed\n", passed, failed);
  if (passed + failed == 0) std::printf("no test ran\n");
  return (failed || passed + failed == 0) ? 1 : 0;
}

}  // namespace runner
}  // namespace cm
