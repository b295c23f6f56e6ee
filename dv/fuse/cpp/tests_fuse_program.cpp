// =============================================================================
// tests_fuse_program.cpp : PROGRAM with weak, dead and stray fuses, aborts, resets
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "cm_fuse_harness.h"

using namespace cm::fuse;

namespace {

void fresh(Harness& h) { h.cells() = FuseCells(kChipArray); }

// Captures by signature or by image window, alternately
void capture_records(Harness& h, const std::vector<Record>& recs) {
  bool apb = false;
  for (const Record& r : recs) {
    if (apb) {
      h.wr(reg::image_lo(unsigned(r.mem)), uint32_t(r.value));
      h.wr(reg::image_hi(unsigned(r.mem)), uint32_t(r.value >> 32));
    } else {
      h.capture(unsigned(r.mem), SigStatus::REPAIRED, r.value);
    }
    apb = !apb;
  }
  h.wait_quiet(50'000);
}

// The session PROGRAM would write now, and where
Bits next_session(Harness& h) { return session_of(h.table(), h.model().dirty_records()); }

// One of the session's ones in a bit range relative to its start
int one_in(Harness& h, const Bits& session, int first, int last) {
  std::vector<int> ones;
  for (int i = first; i <= last && i < int(session.size()); ++i)
    if (session[size_t(i)]) ones.push_back(i);
  if (ones.empty()) return -1;
  return ones[h.rand(ones.size())];
}

ProgramCheck program_checked(Harness& h, const char* where) {
  const ProgramCheck p = h.program();
  h.wait_quiet(100'000);
  h.check_state(where);
  return p;
}

// Waits for the n-th pulse of the running sequence to be high for a cycle
bool wait_pulse(Harness& h, long n, uint64_t max_cycles) {
  return h.wait_until([&] { return h.pulses_since_program() >= n && h.pulse_pin(); }, max_cycles);
}

}  // namespace

// =============================================================================
// Outcomes without programming
// =============================================================================
CM_TEST(program_nothing, kShort, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);
  const ProgramCheck p = program_checked(h, "PROGRAM with nothing dirty");
  h.check(p.predicted.outcome == PgmResult::NOTHING, "model: NOTHING");
  h.check(h.pulse_rises() == 0 && h.pgm_en_rises() == 0, "program enable or pulse with nothing dirty");
}

CM_TEST(program_refused, kShort, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);
  capture_records(h, random_records(h, 3, true));

  // Supply low
  h.set_supply(false);
  h.cycle(6);
  ProgramCheck p = program_checked(h, "PROGRAM without supply");
  h.check(p.predicted.outcome == PgmResult::REFUSED && (p.predicted.errors & kErrNoSupply),
          "model: REFUSED with NO_SUPPLY");
  h.check(h.pulse_rises() == 0 && h.pgm_en_rises() == 0, "program enable or pulse without supply");
  h.set_supply(true);
  h.cycle(6);

  // A marker fuse that never programs: the first header fails and leaves P,
  // the filler at the same place fails again and closes the array
  const Bits s = next_session(h);
  h.cells().set_dead(h.model().append() + int(h.rand(kMarkerW)));
  p = program_checked(h, "marker fuse dead");
  h.check(p.predicted.outcome == PgmResult::FAILED, "model: FAILED");
  p = program_checked(h, "filler over the failed header");
  h.check(h.model().closed(), "model: array closed");
  p = program_checked(h, "PROGRAM on a closed array");
  h.check(p.predicted.outcome == PgmResult::REFUSED && (p.predicted.errors & kErrClosed),
          "model: REFUSED with CLOSED");

  // Format lock and no supply together set both causes
  fresh(h);
  Bits hd(kHeaderW, 0);
  Header x;
  x.marker = 0xF;
  x.length = 7;
  put_header(hd, 0, x);
  preload(h, hd, 0);
  h.reload("format error");
  capture_records(h, random_records(h, 2));
  h.set_supply(false);
  h.cycle(6);
  p = program_checked(h, "format lock and no supply");
  h.check(p.predicted.errors == (kErrFormat | kErrNoSupply), "model: FORMAT and NO_SUPPLY");
  h.set_supply(true);
  (void)s;
}

CM_TEST(program_no_fit, kShort, 100'000) {
  // A void session leaves room for exactly the session, then one bit less
  for (int extra = 0; extra < 2; ++extra) {
    fresh(h);
    const auto recs = random_records(h, 5, true);
    const int len   = session_len(h.table(), recs);
    Bits v(kHeaderW, 0);
    Header x;
    x.marker   = 0xF;
    x.void_bit = true;
    x.length   = kChipArray - len + extra;
    put_header(v, 0, x);
    preload(h, v, 0);
    h.reload("void session before the end");
    capture_records(h, recs);
    const ProgramCheck p = program_checked(h, extra ? "session one bit too long" : "session exactly fits");
    h.check(extra ? p.predicted.no_fit : p.predicted.outcome == PgmResult::OK,
            "model: %s", extra ? "NO_FIT" : "OK");
    if (!extra) h.reload("load of the session at the end");
  }

  // Strays whose fillers leave no room: the first filler fits and stays, the
  // second does not; then a filler that does not fit at all
  for (int c = 0; c < 2; ++c) {
    fresh(h);
    const auto recs = random_records(h, 5, true);
    const int len   = session_len(h.table(), recs);
    const int v     = kChipArray - len - (c == 0 ? 60 : 20);
    Bits vh(kHeaderW, 0);
    Header x;
    x.marker   = 0xF;
    x.void_bit = true;
    x.length   = v;
    put_header(vh, 0, x);
    preload(h, vh, 0);
    h.reload("void session before the strays");
    capture_records(h, recs);
    if (c == 0) {
      h.cells().set_stray(v + 20);
      h.cells().set_stray(v + 21 + len - 3);
    } else {
      h.cells().set_stray(v + 30);
    }
    const ProgramCheck p = program_checked(h, c == 0 ? "second filler without room" : "filler without room");
    h.check(p.predicted.no_fit && p.predicted.fillers.size() == (c == 0 ? 1u : 0u),
            "model: NO_FIT after %d fillers", 1 - c);
    h.reload("load after NO_FIT");
  }
}

// =============================================================================
// Program, reset and load
// =============================================================================
CM_TEST(program_reload, kShort, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);
  const auto first = random_records(h, 8);
  capture_records(h, first);
  ProgramCheck p = program_checked(h, "first session");
  h.check(p.predicted.outcome == PgmResult::OK, "model: OK");
  h.reload("first session loaded");

  // A later session replaces some repairs and clears one
  std::vector<Record> second;
  for (size_t i = 0; i < first.size(); i += 2) {
    Record r = first[i];
    r.value  = i == 0 ? 0 : h.table().canonical(r.mem, full_repair(h.rng()));
    second.push_back(r);
  }
  capture_records(h, second);
  p = program_checked(h, "second session");
  h.reload("both sessions loaded");
  h.check(h.model().entry(first[0].mem).valid && h.model().entry(first[0].mem).value == 0,
          "model: memory %d cleared", first[0].mem);

  // Once more with the receiver stalling
  h.rep_pattern(40, 5, 10, 100);
  capture_records(h, random_records(h, 6, true));
  program_checked(h, "third session");
  h.reload("three sessions with a slow receiver");
}

CM_TEST(gl_program_reload, kChip, 400'000) {
  h.power_up();
  h.wait_quiet(20'000);
  capture_records(h, random_records(h, 3, true));
  const ProgramCheck p = program_checked(h, "session at the chip's timing");
  h.check(p.predicted.outcome == PgmResult::OK, "model: OK");
  h.reload("session loaded at the chip's timing");
  capture_records(h, random_records(h, 2));
  program_checked(h, "second session at the chip's timing");
  h.reload("both sessions at the chip's timing");
}

// =============================================================================
// Weak fuses and the pulse limit
// =============================================================================
CM_TEST(program_weak_fuses, kShort, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);

  // Fuses that need 2 and 3 pulses, in the length field, the marker and the body
  capture_records(h, random_records(h, 6, true));
  Bits s = next_session(h);
  int at = h.model().append();
  h.cells().set_weak(at + one_in(h, s, kLenPos, kHeaderW - 1), 2);
  h.cells().set_weak(at + int(h.rand(kMarkerW)), 3);
  for (int k = 0; k < 4; ++k) {
    const int b = one_in(h, s, kHeaderW, int(s.size()) - 1);
    if (b >= 0) h.cells().set_weak(at + b, 2 + k % 2);
  }
  ProgramCheck p = program_checked(h, "weak fuses");
  h.check(p.predicted.outcome == PgmResult::OK && p.predicted.retries > 0, "model: OK with retries");
  h.reload("session with weak fuses");

  // A body fuse that needs 4 pulses fails at the limit of 3; the next
  // PROGRAM writes the session again after the voided one
  capture_records(h, random_records(h, 4, true));
  s  = next_session(h);
  at = h.model().append();
  h.cells().set_weak(at + one_in(h, s, kHeaderW, int(s.size()) - 1), 4);
  p = program_checked(h, "fuse beyond the pulse limit");
  h.check(p.predicted.outcome == PgmResult::FAILED && (p.predicted.errors & kErrProgram),
          "model: FAILED with PROGRAM");
  p = program_checked(h, "second attempt");
  h.check(p.predicted.outcome == PgmResult::OK, "model: OK");
  h.reload("load after the failed session");

  // A limit of 5 lets it pass; a limit of 0 acts as 1
  h.wr(reg::T_LIMIT, 5);
  capture_records(h, random_records(h, 3, true));
  s  = next_session(h);
  at = h.model().append();
  h.cells().set_weak(at + one_in(h, s, kHeaderW, int(s.size()) - 1), 5);
  p = program_checked(h, "limit 5");
  h.check(p.predicted.outcome == PgmResult::OK, "model: OK");
  h.wr(reg::T_LIMIT, 0);
  capture_records(h, random_records(h, 3, true));
  s  = next_session(h);
  at = h.model().append();
  h.cells().set_weak(at + one_in(h, s, kHeaderW, int(s.size()) - 1), 2);
  p = program_checked(h, "limit 0");
  h.check(p.predicted.outcome == PgmResult::FAILED, "model: FAILED at a limit of 0");
  h.wr(reg::T_LIMIT, 3);
  program_checked(h, "limit 3 again");
  h.reload("load after the limit changes");
}

// =============================================================================
// Fuses that fail in the header length, the marker and the body
// =============================================================================
CM_TEST(program_fail_header_body, kShort, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);
  for (int where = 0; where < 4; ++where) {
    capture_records(h, random_records(h, 4, true));
    const Bits s = next_session(h);
    const int at = h.model().append();
    const int len = int(s.size());
    const char* name = "";
    switch (where) {
      case 0: {
        // Dead length bit other than weight 16, which every filler needs
        std::vector<int> bits;
        for (int k = 0; k < kLenW; ++k)
          if (((len >> k) & 1) && k != 4) bits.push_back(kLenPos + k);
        h.cells().set_dead(at + bits[h.rand(bits.size())]);
        name = "dead length fuse";
        break;
      }
      case 1:
        h.cells().set_weak(at + one_in(h, s, kLenPos, kHeaderW - 1), 4);
        name = "length fuse beyond the pulse limit";
        break;
      case 2:
        h.cells().set_weak(at + int(h.rand(kMarkerW)), 4);
        name = "marker fuse beyond the pulse limit";
        break;
      default:
        h.cells().set_dead(at + one_in(h, s, kHeaderW, len - 1));
        name = "dead body fuse";
        break;
    }
    ProgramCheck p = program_checked(h, name);
    h.check(p.predicted.outcome == PgmResult::FAILED, "%s: model FAILED", name);
    p = program_checked(h, "PROGRAM after the failure");
    h.check(p.predicted.outcome == PgmResult::OK, "%s: model OK on the second PROGRAM", name);
    h.reload("load restoring the second session");
  }
}

// =============================================================================
// Stray fuses
// =============================================================================
CM_TEST(program_stray, kShort, 100'000) {
  // At bit 0 of a blank array
  h.cells().set_stray(0);
  h.power_up();
  h.wait_quiet(20'000);
  h.check_state("stray fuse at bit 0");
  capture_records(h, random_records(h, 4, true));
  ProgramCheck p = program_checked(h, "program over the stray fuse");
  h.check(p.predicted.outcome == PgmResult::OK && p.predicted.fillers.size() == 1, "model: filler and OK");
  h.reload("load after the filler at bit 0");

  // Inside the next session's range
  capture_records(h, random_records(h, 5, true));
  const int at = h.model().append();
  h.cells().set_stray(at + 16 + int(h.rand(h.model().dirty_session_len() - 16)));
  h.reload("blank header with a stray fuse after it");
  capture_records(h, random_records(h, 5, true));
  p = program_checked(h, "program over a stray fuse in the range");
  h.check(p.predicted.outcome == PgmResult::OK && !p.predicted.fillers.empty(), "model: filler and OK");
  h.reload("load after the filler in the range");

  // In bit 15 of the next header: the filler is at least 1024 bits long
  capture_records(h, random_records(h, 2));
  h.cells().set_stray(h.model().append() + kHeaderW - 1);
  h.reload("stray fuse in the length's top bit");
  capture_records(h, random_records(h, 2));
  p = program_checked(h, "filler of 1024 bits or more");
  h.reload("load after the long filler");
}

// =============================================================================
// Reset during programming
// =============================================================================
CM_TEST(program_reset, kShort, 200'000) {
  h.power_up();
  h.wait_quiet(20'000);
  struct Point {
    const char* name;
    int kind;   // 0 header pulse, 1 header margin read, 2 body pulse, 3 blank check, 4 hold
    bool cut_programs;
  };
  const Point points[] = {{"header pulse", 0, false},   {"header margin read", 1, false},
                          {"body pulse", 2, false},     {"blank check", 3, false},
                          {"hold after the last pulse", 4, false}, {"header pulse that programs", 0, true},
                          {"body pulse that programs", 2, true}};
  for (const Point& pt : points) {
    // Each point on a blank array, so that every one has room for its sessions
    fresh(h);
    h.reload(pt.name);
    const auto recs = random_records(h, 4, true);
    capture_records(h, recs);
    h.macro().set_cut_pulse_programs(pt.cut_programs);
    if (pt.kind == 4) h.wr(reg::T_PGM, (200u << 16) | h.reset_timing().t_setup);
    const Bits s = next_session(h);
    int header_pulses = 0;
    for (int i = 0; i < kHeaderW; ++i) header_pulses += s[size_t(i)] && i != kVoidPos;
    long total = 0;
    for (uint8_t b : s) total += b;
    h.wr(reg::CMD, reg::CMD_PROGRAM);
    bool reached = false;
    switch (pt.kind) {
      case 0:
        reached = wait_pulse(h, 1 + long(h.rand(uint64_t(header_pulses))), 200'000);
        break;
      case 1:
        reached = h.wait_until([&] { return h.pulses_since_program() >= 2 && h.read_pin(); }, 200'000);
        break;
      case 2:
        reached = wait_pulse(h, header_pulses + 1 + long(h.rand(uint64_t(total - header_pulses))), 400'000);
        break;
      case 3:
        reached = h.wait_until([&] { return h.read_pin(); }, 2'000);
        break;
      default:
        reached = h.wait_until([&] { return h.pulses_since_program() >= total && !h.pulse_pin(); }, 400'000);
        h.cycle(unsigned(4 * (h.reset_timing().read_cycles() + 2)));
        reached = reached && h.pgm_en();
        break;
    }
    h.check(reached, "%s: point not reached", pt.name);
    const bool pulse_before = h.pulse_pin();
    h.pin_low(3);
    h.cycle(1);
    h.check(!h.pulse_pin() && !h.pgm_en() && !h.read_pin(), "%s: macro outputs high in the cycle rst_ni fell",
            pt.name);
    (void)pulse_before;
    h.wait_until([&] { return !h.in_reset(); }, 100);
    h.wait_quiet(100'000);
    h.check_state(pt.name);

    // The reset lost the captures; capture them again and program
    h.macro().set_cut_pulse_programs(false);
    capture_records(h, recs);
    // A session that the reset met after its last pulse may be complete
    const ProgramCheck p = program_checked(h, "PROGRAM after the reset");
    h.check(p.predicted.outcome == PgmResult::OK || p.predicted.outcome == PgmResult::NOTHING,
            "%s: model %s after the reset", pt.name, pgm_result_name(p.predicted.outcome));
    h.reload("load after the reset and PROGRAM");
  }
}

// =============================================================================
// ABORT
// =============================================================================
namespace {

// The sequence PROGRAM would run now without an ABORT, with its actions
ProgramResult plan(Harness& h) {
  FuseModel m = h.model();
  FuseCells c = h.cells();
  return m.program(c);
}

// Index of the first action of the plan that satisfies a condition, -1 none
template <class Cond>
long find_action(const ProgramResult& r, Cond cond) {
  for (size_t i = 0; i < r.action_log.size(); ++i)
    if (cond(i, r.action_log[i])) return long(i);
  return -1;
}

// Posts ABORT once action k - 1 has risen, so that it takes effect before
// action k; with k = 0 during a normal read of the first blank check
bool abort_before(Harness& h, long k, uint64_t max_cycles) {
  bool ok;
  if (k == 0)
    ok = h.wait_until([&] { return h.read_pin() && !h.margin_pin(); }, max_cycles);
  else
    ok = h.wait_until([&] { return h.program_actions() >= k; }, max_cycles);
  h.apb_post_now(true, reg::CMD, reg::CMD_ABORT);
  return ok;
}

}  // namespace

CM_TEST(program_abort, kShort, 200'000) {
  struct Point {
    const char* name;
    PgmResult   want;
  };
  const Point points[] = {
      {"blank check before the first header", PgmResult::ABORTED},
      {"session header's margin read before its first pulse", PgmResult::ABORTED},
      {"session header pulse", PgmResult::ABORTED},
      {"body word operation before its first pulse", PgmResult::ABORTED},
      {"body pulse inside a round", PgmResult::ABORTED},
      {"last pulse, no further pulse needed", PgmResult::OK},
      {"filler header", PgmResult::ABORTED},
      {"blank check after a filler", PgmResult::ABORTED},
      {"after the last word is verified", PgmResult::OK},
      {"session header whose marker fuse then fails", PgmResult::FAILED},
      {"body word whose fuse then fails", PgmResult::FAILED},
      {"filler whose next filler does not fit", PgmResult::REFUSED},
      {"blank check whose filler does not fit", PgmResult::REFUSED},
  };
  int index = 0;
  for (const Point& pt : points) {
    const int kind = index++;
    fresh(h);
    std::vector<Record> recs = random_records(h, 4, true);
    int len = session_len(h.table(), recs);
    int room_end = 0;
    if (kind >= 11) {
      // A void session leaves room for a filler of 21 bits and the session,
      // and a second stray needs a filler that does not fit; or room for no
      // filler of 31 bits
      Bits v(kHeaderW, 0);
      Header x;
      x.marker   = 0xF;
      x.void_bit = true;
      x.length   = kChipArray - len - (kind == 11 ? 60 : 20);
      put_header(v, 0, x);
      preload(h, v, 0);
      room_end = x.length;
    }
    h.reload(pt.name);
    capture_records(h, recs);
    const int at = h.model().append();
    if (kind == 6 || kind == 11) h.cells().set_stray(at + 20);
    if (kind == 7 || kind == 12) h.cells().set_stray(at + 30);
    if (kind == 11) h.cells().set_stray(at + 21 + len - 3);
    if (kind == 9) h.cells().set_dead(at + int(h.rand(kMarkerW)));
    int weak = -1;
    if (kind == 10) {
      const Bits s = next_session(h);
      weak = at + one_in(h, s, kHeaderW, len - 1);
      h.cells().set_weak(weak, 4);
    }
    // A long hold leaves room for an ABORT after the last word is verified
    h.wr(reg::T_PGM, ((kind == 8 ? 200u : h.reset_timing().t_hold) << 16) | h.reset_timing().t_setup);

    // Target action from the sequence PROGRAM would run
    const ProgramResult r = plan(h);
    const auto& log = r.action_log;
    auto is_header = [](const ActionRec& a) {
      return a.step == PgmStep::SESSION_HEADER || a.step == PgmStep::FILLER_HEADER;
    };
    long k = -1;
    switch (kind) {
      case 0:
        k = 0;
        break;
      case 1:
        k = 1;
        break;
      case 2: {
        std::vector<long> pulses;
        for (size_t i = 0; i < log.size(); ++i)
          if (log[i].pulse && log[i].step == PgmStep::SESSION_HEADER) pulses.push_back(long(i));
        if (!pulses.empty()) k = pulses[h.rand(pulses.size())];
        break;
      }
      case 3: {
        // First margin read of a body word operation after the first
        std::vector<long> starts;
        for (size_t i = 1; i < log.size(); ++i)
          if (!log[i].pulse && log[i].step == PgmStep::SESSION_BODY && log[i].op != log[i - 1].op &&
              log[i - 1].step == PgmStep::SESSION_BODY)
            starts.push_back(long(i));
        if (!starts.empty()) k = starts[h.rand(starts.size())];
        break;
      }
      case 4: {
        std::vector<long> inner;
        for (size_t i = 1; i < log.size(); ++i)
          if (log[i].pulse && log[i - 1].pulse && log[i].step == PgmStep::SESSION_BODY) inner.push_back(long(i));
        if (!inner.empty()) k = inner[h.rand(inner.size())];
        break;
      }
      case 5:
        // After the last pulse, before the read that verifies it
        k = long(log.size()) - 1;
        break;
      case 6: {
        std::vector<long> filler;
        for (size_t i = 1; i < log.size(); ++i)
          if (log[i].step == PgmStep::FILLER_HEADER) filler.push_back(long(i));
        if (!filler.empty()) k = filler[h.rand(filler.size())];
        break;
      }
      case 7:
        k = find_action(r, [](size_t, const ActionRec& a) { return a.step == PgmStep::SESSION_HEADER; });
        break;
      case 8:
        k = long(log.size());
        break;
      case 9:
        k = find_action(r, [&](size_t, const ActionRec& a) { return a.pulse && is_header(a); });
        if (k >= 0) k += 1;
        break;
      case 10: {
        // After the weak fuse's last pulse, before the read that fails it
        for (size_t i = 0; i < log.size(); ++i)
          if (log[i].pulse && log[i].addr == weak) k = long(i) + 1;
        break;
      }
      case 11:
        k = find_action(r, [](size_t, const ActionRec& a) { return a.pulse; }) + 1;
        break;
      default:
        k = 0;
        break;
    }
    if (!h.check(k >= 0, "%s: no such point in the planned sequence", pt.name)) continue;

    h.apb_gap(0, 0);
    h.wr(reg::CMD, reg::CMD_PROGRAM);
    bool reached = true;
    if (kind == 7) {
      // The normal reads of the blank check follow the filler's last verify
      reached = h.wait_until([&] { return h.program_actions() >= k; }, 200'000) &&
                h.wait_until([&] { return h.read_pin() && !h.margin_pin(); }, 2'000);
      h.apb_post_now(true, reg::CMD, reg::CMD_ABORT);
    } else if (kind == 8) {
      reached = h.wait_until([&] { return h.program_actions() >= k && !h.read_pin(); }, 400'000);
      h.cycle(4);
      reached = reached && h.pgm_en();
      h.apb_post_now(true, reg::CMD, reg::CMD_ABORT);
    } else {
      reached = abort_before(h, k, 400'000);
    }
    h.check(reached, "%s: point not reached", pt.name);
    const ProgramCheck p = h.wait_program(h.program_bound());
    h.apb_gap(0, 2);
    h.wait_quiet(100'000);
    h.check_state(pt.name);
    h.check(kind == 8 || (p.abort_action == k && !p.abort_edge_met),
            "%s: ABORT seen before action %d, meant before action %ld", pt.name, p.abort_action, k);
    h.check(p.predicted.outcome == pt.want, "%s: model outcome %s", pt.name,
            pgm_result_name(p.predicted.outcome));
    if (kind >= 11)
      h.check(p.predicted.no_fit && p.predicted.fillers.size() == (kind == 11 ? 1u : 0u) && room_end > 0,
              "%s: model NO_FIT after %d fillers", pt.name, kind == 11 ? 1 : 0);

    // The dirty entries are kept; the next PROGRAM writes them
    if (p.predicted.outcome == PgmResult::ABORTED || kind == 10) {
      const ProgramCheck q = program_checked(h, "PROGRAM after ABORT");
      h.check(q.predicted.outcome == PgmResult::OK, "%s: model OK after ABORT", pt.name);
    }
    h.reload("load after ABORT");
  }
}

CM_TEST(program_abort_meets, kShort, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);

  // ABORT while nothing runs changes nothing
  capture_records(h, random_records(h, 3, true));
  h.wr(reg::CMD, reg::CMD_ABORT);
  h.wait_quiet(10'000);
  h.check_state("ABORT while idle");

  // PROGRAM and ABORT in one write: PROGRAM runs to its end
  h.wr(reg::CMD, reg::CMD_PROGRAM | reg::CMD_ABORT);
  const ProgramCheck p = h.wait_program(h.program_bound());
  h.check(p.predicted.outcome == PgmResult::OK, "model: OK");
  h.wait_quiet(20'000);
  h.check_state("PROGRAM with ABORT in one write");

  // ABORT in the length pass of a PROGRAM with nothing dirty: NOTHING stands
  h.apb_gap(0, 0);
  h.wr(reg::CMD, reg::CMD_PROGRAM);
  h.apb_post_now(true, reg::CMD, reg::CMD_ABORT);
  const ProgramCheck q = h.wait_program(h.program_bound());
  h.apb_gap(0, 2);
  h.check(q.predicted.outcome == PgmResult::NOTHING, "model: NOTHING");
  h.wait_quiet(20'000);
  h.check_state("ABORT after a PROGRAM with nothing dirty");
  h.reload("load of the session");
}

// =============================================================================
// Supply lost while programming
// =============================================================================
CM_TEST(program_supply_loss, kShort, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);
  for (int where = 0; where < 2; ++where) {
    capture_records(h, random_records(h, 4, true));
    const Bits s = next_session(h);
    int header_pulses = 0;
    for (int i = 0; i < kHeaderW; ++i) header_pulses += s[size_t(i)] && i != kVoidPos;
    long total = 0;
    for (uint8_t b : s) total += b;
    h.wr(reg::CMD, reg::CMD_PROGRAM);
    const long n = where == 0 ? 1 + long(h.rand(uint64_t(header_pulses - 1)))
                              : header_pulses + 1 + long(h.rand(uint64_t(total - header_pulses - 1)));
    h.check(wait_pulse(h, n, 400'000), "pulse %ld not reached", n);
    h.cycle(1);
    h.set_supply(false);
    const ProgramCheck p = h.wait_program(h.program_bound());
    h.set_supply(true);
    h.wait_quiet(100'000);
    h.check_state(where == 0 ? "supply lost in the header" : "supply lost in the body");
    h.check(p.predicted.outcome == PgmResult::FAILED && (p.predicted.errors & kErrNoSupply),
            "model: FAILED with NO_SUPPLY");
    program_checked(h, "PROGRAM after the supply returned");
    h.reload("load after the supply loss");
  }
}

// Supply-good dropped at each offset after the margin read before a body
// pulse, so that its synchronized value falls before, in and after the cycle
// before that pulse rises
CM_TEST(program_supply_edge, kShort, 200'000) {
  for (unsigned offset = 0; offset <= 12; ++offset) {
    fresh(h);
    h.reload("blank array");
    capture_records(h, random_records(h, 3, true));
    const ProgramResult r = plan(h);
    long k = -1;
    for (size_t i = 1; i < r.action_log.size() && k < 0; ++i)
      if (r.action_log[i].pulse && r.action_log[i].step == PgmStep::SESSION_BODY && !r.action_log[i - 1].pulse)
        k = long(i);
    if (!h.check(k > 0, "offset %u: no body pulse after a margin read in the plan", offset)) continue;
    h.wr(reg::CMD, reg::CMD_PROGRAM);
    const bool reached = h.wait_until([&] { return h.program_actions() >= k; }, 100'000);
    h.check(reached, "offset %u: margin read before the body pulse not reached", offset);
    h.cycle(offset);
    h.set_supply(false);
    const ProgramCheck p = h.wait_program(h.program_bound());
    h.set_supply(true);
    h.cycle(4);
    h.wait_quiet(20'000);
    h.check_state("supply lost next to a pulse");
    h.check(p.predicted.outcome == PgmResult::FAILED && (p.predicted.errors & kErrNoSupply),
            "offset %u: model FAILED with NO_SUPPLY", offset);
    program_checked(h, "PROGRAM after the supply returned");
    h.reload("load after the supply loss");
  }
}
