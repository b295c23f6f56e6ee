// =============================================================================
// cm_gl_fuse_tests.cpp : power-up load and PROGRAM on the fuse netlist
// =============================================================================

#include <cstdio>
#include <utility>
#include <vector>

#include "cm_fuse_harness.h"

using namespace cm::fuse;

namespace {

constexpr unsigned kPreSessions = 3;

// With an always-ready receiver and nothing else going on, every valid entry
// goes out once after a release, in ascending memory ID
void check_sent_once(Harness& h, uint64_t from, const char* where) {
  std::vector<std::pair<unsigned, uint64_t>> seen;
  for (const RepTransfer& t : h.rep_log())
    if (t.cycle >= from) seen.push_back({t.mem, t.value});
  std::vector<std::pair<unsigned, uint64_t>> want;
  for (int m = 0; m < kNumMems; ++m)
    if (h.model().entry(m).valid) want.push_back({unsigned(m), h.model().entry(m).value});
  h.check(!want.empty(), "%s: the model holds no valid entry to distribute", where);
  h.check(seen == want, "%s: %zu transfers, expected one per valid entry (%zu) in ID order", where,
          seen.size(), want.size());
}

}  // namespace

// =============================================================================
// Load of a written array, then one session
// =============================================================================
CM_TEST(gl_fuse_load_program, kChip, 400'000) {
  // Written array, the first session with every spare, later ones repeating
  // some memories with new values
  h.cells() = FuseCells(kChipArray);
  int at = 0;
  for (unsigned s = 0; s < kPreSessions; ++s) {
    const auto recs = random_records(h, 4 + 4 * s, s == 0);
    at = preload(h, session_of(h.table(), recs), at);
  }

  // Power-up load and its distribution. power_up() returns before the
  // harness has seen the release, so the release cycle is read afterwards.
  h.rep_pattern(100);
  h.power_up();
  h.wait_quiet(50'000);
  const uint64_t first = h.release_cycle();
  h.check_state("written array loaded");
  h.check(h.model().append() == at, "model: append %d, sessions end at %d", h.model().append(), at);
  h.check(h.model().load_ok(), "model: the written array loads without error");
  check_sent_once(h, first, "power-up load");

  // Captures by signature and by image window, alternately
  bool apb = false;
  for (const Record& r : random_records(h, 5, true)) {
    if (apb) {
      h.wr(reg::image_lo(unsigned(r.mem)), uint32_t(r.value));
      h.wr(reg::image_hi(unsigned(r.mem)), uint32_t(r.value >> 32));
    } else {
      h.capture(unsigned(r.mem), SigStatus::REPAIRED, r.value);
    }
    apb = !apb;
  }
  h.wait_quiet(50'000);

  // One PROGRAM session, then the array loaded again
  const ProgramCheck p = h.program();
  h.wait_quiet(100'000);
  h.check_state("after PROGRAM");
  h.check(p.ran && p.predicted.outcome == PgmResult::OK, "model: PROGRAM ends OK");
  h.check(p.pulses_seen > 0 && p.pulses_seen == long(p.predicted.pulses),
          "%ld pulses, model %d", p.pulses_seen, p.predicted.pulses);
  h.measure("session of %d bits at bit %d: %d pulses, %llu cycles", p.predicted.length,
            p.predicted.start, p.predicted.pulses, (unsigned long long)(p.end - p.accept));

  h.power_up();
  h.wait_quiet(200'000);
  const uint64_t second = h.release_cycle();
  h.check(second > p.end, "release at cycle %llu, after the session", (unsigned long long)second);
  h.check_state("programmed array loaded");
  h.check(h.model().append() == p.predicted.append, "model: append %d after the session, expected %d",
          h.model().append(), p.predicted.append);
  check_sent_once(h, second, "load after PROGRAM");
}
