// =============================================================================
// tests_counters.cpp : diagnosis counter saturation by backdoor preload
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "Vcm_tb_top.h"
#include "cm_diag_model.h"
#include "cm_diag_run.h"
#include "cm_harness.h"
#include "cm_ref_model.h"
#include "cm_stream.h"
#include "cm_test_run.h"

using namespace cm;
using namespace cm::diag;
using namespace cm::test;
namespace rm = cm::ref;

namespace {

// =============================================================================
// Counters
// =============================================================================
constexpr unsigned kNumCounters = 4;
constexpr uint32_t kCountMax    = 0xFFFF'FFFFu;
constexpr unsigned kClearCycles = 4;
constexpr unsigned kStallCycles = 8;

struct CounterInfo {
  uint32_t    addr;
  const char* name;
};

const std::array<CounterInfo, kNumCounters> kCounters = {{{reg::FAIL_CNT, "FAIL_CNT"},
                                                          {reg::REC_CNT, "REC_CNT"},
                                                          {reg::PART_CNT, "PART_CNT"},
                                                          {reg::GRP_CNT, "GRP_CNT"}}};

using Counts = std::array<uint64_t, kNumCounters>;

uint64_t saturated(uint64_t preload, uint64_t events) {
  return std::min<uint64_t>(kCountMax, preload + events);
}

// =============================================================================
// Runs
// =============================================================================
RunSeed run_seed{7919, 2689, 104729};

// A run of consecutive stuck words on one memory: the CAM fills, so the run
// makes failing reads, whole and partial records and groups
StreamRun prepare(Harness& h, unsigned mem) {
  const MemCfg& c = h.mem(mem);
  std::vector<Inject> faults;
  const uint32_t base = c.words() / 4;
  for (uint32_t a = 0; a < 24; ++a) {
    faults.push_back(Inject{mem, Fault::stuck(at(c, base + a, 3), 1)});
    if (a % 3 == 0) faults.push_back(Inject{mem, Fault::stuck(at(c, base + a, 5), 0)});
  }
  StreamRun r;
  r.cfg    = analysis_cfg(1u << mem);
  r.faults = faults;
  model_run(h, r.cfg, faults, run_seed, r.exp);
  predict_stream(h, r);
  return r;
}

Counts model_counts(const StreamRun& r) {
  return {r.exp.fail_cnt, r.records, r.partials, r.groups.size()};
}

uint64_t run_limit(const Harness& h, const StreamRun& r) {
  return 8000 + pass_cycle_allowance(h, r.exp.algorithm, r.cfg) + r.stream.size() * 40;
}

// Configure and START; returns the capture index of the run's first nibble
size_t launch(Harness& h, StreamRun& r, Capture& cap, unsigned ready_pct) {
  load_run(h, r.cfg);
  h.sink_ready(100, ready_pct);
  install_capture(h, &cap);
  const size_t first = cap.nibbles.size();
  r.start = h.start_measured();
  return first;
}

// Every counter reads zero once START has taken effect
void check_cleared(Harness& h, const char* what) {
  h.cycle(kClearCycles);
  for (const CounterInfo& k : kCounters)
    h.expect_eq(h.rd(k.addr), 0, (std::string(what) + ": " + k.name + " after START").c_str());
}

// Preload before the first read of the run, so every event of the run comes
// after it
bool preload_before_reads(Harness& h, const Counts& preload, const char* what) {
  for (unsigned i = 0; i < kNumCounters; ++i) h.deposit_counter(i, uint32_t(preload[i]));
  size_t reads = 0;
  for (const BusOp& b : controller_ops(h)) reads += b.cmd == Cmd::READ;
  h.note("%s: preload done at cycle %llu", what, (unsigned long long)h.now());
  return h.check(reads == 0, "%s: %zu reads issued before the preload", what, reads);
}

// Wait for done, then the run's outcome and stream against the model
void finish(Harness& h, StreamRun& r, Capture& cap, size_t first, const char* what) {
  r.end = h.wait_run_end(run_limit(h, r));
  h.check(r.end != 0, "%s: run ended", what);
  check_quiet_after_done(h, cap);
  h.on_sample = nullptr;
  read_run_regs(h, r);
  check_ended(h, r);
  check_monitor(h, cap);
  compare_nibbles(h, cap.nibbles, first, r.stream);

  StreamDecoder dec(h.table());
  for (size_t i = first; i < cap.nibbles.size(); ++i) dec.push(cap.nibbles[i]);
  for (const std::string& e : dec.errors()) h.error("%s: decoder: %s", what, e.c_str());
  h.expect_eq(dec.groups().size(), r.groups.size(),
              (std::string(what) + ": groups decoded against the model").c_str());
}

void check_counts(Harness& h, const StreamRun& r, const Counts& expect, const char* what) {
  const Counts seen = {r.fail_cnt, r.rec_cnt, r.part_cnt, r.grp_cnt};
  for (unsigned i = 0; i < kNumCounters; ++i)
    h.expect_eq(seen[i], expect[i], (std::string(what) + ": " + kCounters[i].name).c_str());
}

// Distinct steps below saturation, each under the counter's event count
Counts saturating_steps(const Counts& events) {
  Counts k = {events[0] - 1, 5, 2, events[3] / 2};
  for (unsigned i = 1; i < kNumCounters; ++i)
    for (unsigned j = 0; j < i; ++j)
      while (k[i] == k[j]) --k[i];
  return k;
}

}  // namespace

// =============================================================================
// Saturation
// =============================================================================
// Three fault-analysis runs of March C- on memory 0, the same faults each
// time. The counters are loaded by the testbench backdoor once START has
// cleared them and before the first read, so each counts every event of the
// run from its preload. Run A preloads each counter a different number of
// steps below 0xFFFF_FFFF, fewer than its events, and all four stop there.
// Run B preloads them far enough below to end at or under 0xFFFF_FFFF,
// across the carries into bits 16 and 31, and each ends at preload plus
// events. Run C loads GRP_CNT while the export stream is held between groups
// and counts the groups completed after the load from the stream. Every
// START clears the counters of the run before.
CM_TEST(counters_saturate_backdoor, kTestTable, 6'000'000) {
  const unsigned mem = 0;

  // Backdoor reaches the registers
  for (unsigned i = 0; i < kNumCounters; ++i) h.deposit_counter(i, 0x1234'5670u + i);
  h.cycle(2);
  for (unsigned i = 0; i < kNumCounters; ++i)
    h.expect_eq(h.rd(kCounters[i].addr), 0x1234'5670u + i,
                (std::string("backdoor load of ") + kCounters[i].name).c_str());

  // Run A: every counter saturates
  {
    Capture cap;
    StreamRun r        = prepare(h, mem);
    const Counts ev    = model_counts(r);
    h.note("model: %llu failing reads, %llu records, %llu partial, %llu groups",
           (unsigned long long)ev[0], (unsigned long long)ev[1], (unsigned long long)ev[2],
           (unsigned long long)ev[3]);
    if (!h.check(ev[0] >= 8 && ev[1] >= 8 && ev[2] >= 4 && ev[3] >= 8,
                 "model run makes enough events of each counter"))
      return;
    const Counts k = saturating_steps(ev);
    Counts preload{};
    Counts expect{};
    for (unsigned i = 0; i < kNumCounters; ++i) {
      h.check(k[i] >= 1 && k[i] < ev[i], "%s: step %llu under %llu events", kCounters[i].name,
              (unsigned long long)k[i], (unsigned long long)ev[i]);
      preload[i] = kCountMax - k[i];
      expect[i]  = saturated(preload[i], ev[i]);
      h.check(expect[i] == kCountMax, "%s: run A saturates", kCounters[i].name);
    }

    const size_t first = launch(h, r, cap, 40 + h.rng().below(61));
    check_cleared(h, "run A");
    if (!preload_before_reads(h, preload, "run A")) return;
    finish(h, r, cap, first, "run A");
    check_counts(h, r, expect, "run A");
  }

  // Run B: START clears, preload plus events without saturation
  {
    Capture cap;
    StreamRun r     = prepare(h, mem);
    const Counts ev = model_counts(r);
    const Counts preload = {kCountMax - ev[0] - 7, kCountMax - ev[1], 0x0000'FFFFu - ev[2] / 2,
                            0x7FFF'FFFFu - ev[3] / 2};
    Counts expect{};
    for (unsigned i = 0; i < kNumCounters; ++i) expect[i] = preload[i] + ev[i];
    h.check(expect[1] == kCountMax && expect[0] == kCountMax - 7,
            "run B ends at and under saturation");

    const size_t first = launch(h, r, cap, 40 + h.rng().below(61));
    check_cleared(h, "run B");
    if (!preload_before_reads(h, preload, "run B")) return;
    finish(h, r, cap, first, "run B");
    check_counts(h, r, expect, "run B");
  }

  // Run C: GRP_CNT loaded while the stream is held between two groups
  {
    Capture cap;
    StreamRun r     = prepare(h, mem);
    const Counts ev = model_counts(r);

    const size_t first = launch(h, r, cap, 100);
    check_cleared(h, "run C");
    auto lasts_from = [&cap](size_t from) {
      uint64_t n = 0;
      for (size_t i = from; i < cap.nibbles.size(); ++i) n += cap.nibbles[i].last;
      return n;
    };
    const uint64_t hold_after = std::max<uint64_t>(2, ev[3] / 3);
    if (!h.check(h.wait_until([&] { return lasts_from(first) >= hold_after; },
                              run_limit(h, r)),
                 "run C: %llu groups sent", (unsigned long long)hold_after))
      return;

    // Hold the sink, so no group completes around the load
    h.sink_ready(100, 0);
    const size_t held = cap.nibbles.size();
    h.cycle(kStallCycles);
    h.check(cap.nibbles.size() == held, "run C: nothing transferred while ready is low");
    const uint64_t done_groups = lasts_from(first);
    if (!h.check(done_groups + 3 <= ev[3], "run C: %llu of %llu groups sent before the load",
                 (unsigned long long)done_groups, (unsigned long long)ev[3]))
      return;
    const uint64_t step    = ev[3] - done_groups - 2;
    const uint32_t preload = kCountMax - uint32_t(step);
    h.deposit_counter(3, preload);
    h.note("run C: GRP_CNT loaded 0x%08x after %llu of %llu groups", preload,
           (unsigned long long)done_groups, (unsigned long long)ev[3]);
    const size_t load_index = cap.nibbles.size();
    h.cycle(kStallCycles);
    h.sink_ready(100, 100);

    finish(h, r, cap, first, "run C");
    const uint64_t after = lasts_from(load_index);
    h.expect_eq(after, ev[3] - done_groups, "run C: groups completed after the load");
    h.check(after > step, "run C: %llu groups after the load pass the %llu steps to saturation",
            (unsigned long long)after, (unsigned long long)step);
    const Counts expect = {ev[0], ev[1], ev[2], saturated(preload, after)};
    check_counts(h, r, expect, "run C");
  }

  // A new START clears the saturated GRP_CNT
  {
    Capture cap;
    StreamRun r = prepare(h, mem);
    const size_t first = launch(h, r, cap, 100);
    check_cleared(h, "run D");
    finish(h, r, cap, first, "run D");
    check_counts(h, r, model_counts(r), "run D");
  }
}
