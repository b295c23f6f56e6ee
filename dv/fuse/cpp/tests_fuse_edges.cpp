// =============================================================================
// tests_fuse_edges.cpp : rst_ni falling between clock edges
// =============================================================================

#include <cstdio>
#include <vector>

#include "cm_fuse_harness.h"

using namespace cm::fuse;

// =============================================================================
// APB transfer met by rst_ni between edges
// =============================================================================
// The master is not reset with the block and reads ID back to back. rst_ni
// falls between edges in the setup, first or second access cycle, while the
// block is idle or gives a pulse. No handshake output changes before the
// edge, and the pulse ends in the cycle rst_ni falls. A transfer whose second
// access cycle comes before the internal reset asserts completes in it, and
// one that has not reached it is seen again from the release.
CM_TEST(apb_reset_between_edges, kShort, 400'000) {
  static const char* const phase_name[] = {"setup", "first access", "second access"};
  h.power_up();
  h.wait_quiet(20'000);
  h.apb_hold_through_reset(true);
  for (unsigned phase = 0; phase < 3; ++phase) {
    for (unsigned pulse = 0; pulse < 2; ++pulse) {
      char what[96];
      std::snprintf(what, sizeof what, "rst_ni falls in the %s cycle%s", phase_name[phase],
                    pulse ? " of a read during a pulse" : " of a read");
      if (pulse) {
        h.cells() = FuseCells(h.model().array_bits());
        h.reload(what);
        for (const Record& r : random_records(h, 3, true))
          h.capture(unsigned(r.mem), SigStatus::REPAIRED, r.value);
        h.wait_quiet(50'000);
        h.wr(reg::CMD, reg::CMD_PROGRAM);
        if (!h.check(h.wait_until([&] { return h.pulse_pin(); }, 100'000), "%s: no pulse", what)) continue;
      }

      int hit = -1;
      h.pin_low_when(
          [&](Harness& x) {
            if (pulse && !x.pulse_pin()) return false;
            const int cur = x.apb_current();
            if (cur < 0) return false;
            const ApbResult& t = x.apb_result(unsigned(cur));
            if (t.write || (t.addr & 0xffcu) != reg::ID) return false;
            const bool access = x.apb_in_access();
            const bool at     = phase == 0   ? !access
                                : phase == 1 ? access && !x.pready()
                                             : access && x.pready();
            if (at) hit = cur;
            return at;
          },
          2 + unsigned(h.rand(3)));
      h.apb_gap(0, 0);
      for (unsigned n = 0; n < 400 && !h.pin_fall().fired; ++n) h.apb_wait(h.apb_post(false, reg::ID));
      h.apb_gap(0, 2);
      const PinFall f = h.pin_fall();
      if (!h.check(f.fired && hit >= 0, "%s: not reached", what)) {
        h.pin_low_when(nullptr, 2);
        continue;
      }
      h.wait_until([&] { return !h.in_reset(); }, 100);
      h.apb_wait(unsigned(hit));
      const ApbResult r = h.apb_result(unsigned(hit));

      const std::string changed = f.before.handshake_changes(f.after);
      h.check(changed.empty(), "%s: handshake outputs changed when rst_ni fell: %s", what, changed.c_str());
      h.check(!f.after.read && !f.after.pulse && !f.after.pgm_en,
              "%s: macro outputs after rst_ni fell: %s", what, f.after.describe().c_str());
      if (pulse) h.check(f.before.pulse, "%s: no pulse high before rst_ni fell", what);

      // Second access cycle in the cycle of the fall or the next, both before
      // the internal reset asserts; otherwise a new transfer from the release
      const uint64_t end = phase == 2 ? f.cycle : phase == 1 ? f.cycle + 1 : h.release_cycle() + 1;
      h.check(r.done && !r.err && r.rdata == CM_FUSE_ID_VALUE && r.end_cycle == end &&
                  r.reset_seen == (phase == 0),
              "%s: read ended in cycle %llu (fall in %llu, release in %llu), expected %llu, data 0x%08x, "
              "PSLVERR %d, met by the internal reset %d",
              what, (unsigned long long)r.end_cycle, (unsigned long long)f.cycle,
              (unsigned long long)h.release_cycle(), (unsigned long long)end, r.rdata, int(r.err),
              int(r.reset_seen));
      h.wait_quiet(100'000);
      h.check_state(what);
    }
  }
  h.apb_hold_through_reset(false);
}
