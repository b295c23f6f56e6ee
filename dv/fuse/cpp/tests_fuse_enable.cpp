// =============================================================================
// tests_fuse_enable.cpp : program enable hold after a sequence with no pulse
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <vector>

#include "cm_fuse_harness.h"

using namespace cm::fuse;

namespace {

constexpr unsigned kMem   = 5;
constexpr uint64_t kValue = 0x3;
constexpr unsigned kRead  = 1;
constexpr uint64_t kRiseBound = 2000;

// First window of program enable from a given cycle on, as seen at the pin
struct Window {
  uint64_t from = 0;
  bool     rose = false;
  uint64_t rise = 0;
  bool     fell = false;
  uint64_t fall = 0;
};

void watch(Harness& h, Window& w) {
  h.on_sample = [&w](Harness& x) {
    if (x.now() < w.from || w.fell) return;
    if (!w.rose && x.pgm_en()) {
      w.rose = true;
      w.rise = x.now();
    } else if (w.rose && !x.pgm_en()) {
      w.fell = true;
      w.fall = x.now();
    }
  };
}

// Blank array, the timing written, then the one repair captured
void prepare(Harness& h, unsigned t_setup, unsigned t_hold, const char* where) {
  h.cells() = FuseCells(h.model().array_bits());
  h.reload(where);
  h.wr(reg::T_READ, kRead);
  h.wr(reg::T_PGM, (t_hold << 16) | t_setup);
  h.capture(kMem, SigStatus::REPAIRED, kValue);
  h.wait_quiet(50'000);
}

// PROGRAM set up in the next cycle; returns its first access cycle
uint64_t post_program(Harness& h) {
  h.check(h.wait_until([&] { return h.apb_idle(); }, 64), "APB master busy before PROGRAM");
  h.apb_post_now(true, reg::CMD, reg::CMD_PROGRAM);
  return h.now() + 1;
}

// Cycles from the PROGRAM write's first access cycle to the rise of program
// enable, from a sequence that the reset then ends
long rise_delay(Harness& h, unsigned t_setup, unsigned t_hold) {
  prepare(h, t_setup, t_hold, "blank array for the probe");
  Window w;
  w.from = h.now();
  watch(h, w);
  const uint64_t at = post_program(h);
  const bool rose = h.wait_until([&] { return w.rose; }, kRiseBound);
  h.on_sample = nullptr;
  h.pin_low(2);
  h.cycle(1);
  h.wait_until([&] { return !h.in_reset(); }, 100);
  if (!h.check(rose, "probe: program enable did not rise within %llu cycles of PROGRAM",
               (unsigned long long)kRiseBound))
    return -1;
  return long(w.rise - at);
}

// Specification section 7.1: with no pulse, high through the last cycle of
// the setup, c + max(T_SETUP, 1) - 1, and T_HOLD cycles after it
uint64_t last_high(uint64_t rise, unsigned t_setup, unsigned t_hold) {
  return rise + std::max(t_setup, 1u) - 1 + t_hold;
}

// The window closes at the hold's end; enable low before it is an error
void check_window(Harness& h, const Window& w, uint64_t at, unsigned t_setup, unsigned t_hold,
                  const char* what) {
  const uint64_t last = last_high(w.rise, t_setup, t_hold);
  h.note("%s: PROGRAM in cycle 0, enable rose in %llu and fell in %llu, expected high through %llu",
         what, (unsigned long long)(w.rise - at), (unsigned long long)(w.fall - at),
         (unsigned long long)(last - at));
  h.check(w.fell && w.fall == last + 1,
          "%s: program enable rose in cycle %llu and fell in cycle %llu (PROGRAM in cycle 0), expected "
          "high through cycle %llu = c + max(T_SETUP %u, 1) - 1 + T_HOLD %u and low from %llu",
          what, (unsigned long long)(w.rise - at), (unsigned long long)(w.fall - at),
          (unsigned long long)(last - at), t_setup, t_hold, (unsigned long long)(last + 1 - at));
}

}  // namespace

// =============================================================================
// ABORT at the session header's start
// =============================================================================
// The ABORT write's first access cycle lies 0, 1 and 2 cycles before the
// cycle c in which program enable rises for the session header. The
// sequence ends ABORTED with no pulse, and program enable, if it rose, stays
// high through c + max(T_SETUP, 1) - 1 + T_HOLD.
CM_TEST(program_enable_hold_abort, kShort, 400'000) {
  constexpr unsigned kSetup = 2;
  constexpr unsigned kHold  = 23;
  for (unsigned before = 0; before <= 2; ++before) {
    char what[64];
    std::snprintf(what, sizeof what, "ABORT %u cycles before the enable rise", before);
    const long delay = rise_delay(h, kSetup, kHold);
    if (delay < 0) return;
    if (!h.check(delay >= long(before) + 3, "%s: enable rises %ld cycles after PROGRAM, too early for "
                 "a second write", what, delay))
      return;

    prepare(h, kSetup, kHold, what);
    Window w;
    w.from = h.now();
    watch(h, w);
    const long pulses = h.pulse_rises();
    const uint64_t at    = post_program(h);
    const uint64_t c     = at + uint64_t(delay);
    const uint64_t abort = c - before;
    while (h.now() + 1 < abort) h.cycle();
    const unsigned abort_id = h.apb_post_now(true, reg::CMD, reg::CMD_ABORT);
    const ProgramCheck p = h.wait_program(h.program_bound());
    h.wait_until([&] { return w.fell || (!w.rose && h.now() > c + 2 * kHold); }, 4 * kHold + 200);
    h.on_sample = nullptr;
    h.wait_quiet(50'000);
    h.check_state(what);

    const ApbResult& a = h.apb_result(abort_id);
    h.check(a.done && !a.err && a.setup_cycle + 1 == abort,
            "%s: ABORT write done %d, PSLVERR %d, first access in cycle %llu, meant %llu", what,
            int(a.done), int(a.err), (unsigned long long)(a.setup_cycle + 1 - at),
            (unsigned long long)(abort - at));
    h.check(p.predicted.outcome == PgmResult::ABORTED, "%s: model %s, expected ABORTED", what,
            pgm_result_name(p.predicted.outcome));
    h.check(p.predicted.pulses == 0 && h.pulse_rises() == pulses,
            "%s: %ld pulses given, model %d, expected none", what, h.pulse_rises() - pulses,
            p.predicted.pulses);
    if (w.rose) {
      h.check(w.rise == c, "%s: program enable rose in cycle %llu, the probe's sequence in %llu", what,
              (unsigned long long)(w.rise - at), (unsigned long long)(c - at));
      check_window(h, w, at, kSetup, kHold, what);
    } else {
      h.note("%s: program enable did not rise", what);
    }
  }
}

// =============================================================================
// Supply lost in the cycle program enable rises
// =============================================================================
// Supply-good falls in the cycle c in which program enable rises for the
// session header. The sequence ends FAILED with NO_SUPPLY and no pulse, and
// program enable stays high through c + max(T_SETUP, 1) - 1 + T_HOLD and
// falls right after.
CM_TEST(program_enable_hold_no_supply, kShort, 2'000'000) {
  // Each setup from 2 to 7 with a hold drawn from 32 to 63, and the corners
  std::vector<std::pair<unsigned, unsigned>> timing;
  for (unsigned s = 2; s <= 7; ++s) timing.push_back({s, 32 + unsigned(h.rand(32))});
  timing.push_back({4, 51});
  timing.push_back({2, 32});
  timing.push_back({7, 63});

  for (const auto& t : timing) {
    const unsigned t_setup = t.first;
    const unsigned t_hold  = t.second;
    char what[64];
    std::snprintf(what, sizeof what, "T_SETUP %u, T_HOLD %u", t_setup, t_hold);
    const long delay = rise_delay(h, t_setup, t_hold);
    if (delay < 0) return;

    prepare(h, t_setup, t_hold, what);
    Window w;
    w.from = h.now();
    watch(h, w);
    const long pulses = h.pulse_rises();
    const uint64_t at = post_program(h);
    const uint64_t c  = at + uint64_t(delay);
    while (h.now() < c) h.cycle();
    h.set_supply(false);
    const ProgramCheck p = h.wait_program(h.program_bound());
    h.wait_until([&] { return w.fell; }, 4 * t_hold + 200);
    h.on_sample = nullptr;
    h.set_supply(true);
    h.cycle(4);
    h.wait_quiet(50'000);
    h.check_state(what);

    h.check(p.predicted.outcome == PgmResult::FAILED && (p.predicted.errors & kErrNoSupply),
            "%s: model %s with %s, expected FAILED with NO_SUPPLY", what,
            pgm_result_name(p.predicted.outcome), error_names(p.predicted.errors).c_str());
    h.check(p.predicted.pulses == 0 && h.pulse_rises() == pulses,
            "%s: %ld pulses given, model %d, expected none", what, h.pulse_rises() - pulses,
            p.predicted.pulses);
    if (!h.check(w.rose && w.rise == c, "%s: program enable rose in cycle %llu (%d), supply fell in %llu",
                 what, (unsigned long long)(w.rise - at), int(w.rose), (unsigned long long)(c - at)))
      continue;
    check_window(h, w, at, t_setup, t_hold, what);
  }
}
