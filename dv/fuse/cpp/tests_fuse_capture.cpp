// =============================================================================
// tests_fuse_capture.cpp : signature capture, image writes and their meetings
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "cm_fuse_harness.h"

using namespace cm::fuse;

namespace {

constexpr uint64_t kEnableBits = 0x3ull | (0x3ull << 30);

unsigned pick_mem(Harness& h) {
  const std::vector<unsigned> m = present_mems(h.table());
  return m[h.rand(m.size())];
}

// The same canonical value with noise in every bit that canonical() clears
uint64_t noisy(Harness& h, unsigned mem, uint64_t v) {
  const uint64_t all = make_repair(repair_row_en(v), 0x3fff, 0x3fff, repair_io_en(v), 0xff, 0xff);
  const uint64_t foot = h.table().canonical(int(mem), all) | kEnableBits;
  return v | (h.rng()() & kRepairMask & ~foot);
}

// Last transfer of a memory at or after a cycle, nullptr when none
const RepTransfer* last_sent(Harness& h, unsigned mem, uint64_t from = 0) {
  const RepTransfer* last = nullptr;
  for (const RepTransfer& t : h.rep_log())
    if (t.mem == mem && t.cycle >= from) last = &t;
  return last;
}

void image_write(Harness& h, unsigned mem, uint64_t value) {
  h.wr(reg::image_lo(mem), uint32_t(value));
  h.wr(reg::image_hi(mem), uint32_t(value >> 32));
}

void blank_start(Harness& h) {
  h.power_up();
  h.wait_quiet(50'000);
}

}  // namespace

// =============================================================================
// Kinds of capture
// =============================================================================
CM_TEST(capture_kinds, kShort, 100'000) {
  blank_start(h);
  h.check_state("blank");

  // Repaired, with noise outside the memory's fields
  const unsigned a = pick_mem(h);
  const uint64_t va = h.table().canonical(int(a), full_repair(h.rng()));
  h.capture(a, SigStatus::REPAIRED, noisy(h, a, va));
  h.wait_quiet(20'000);
  h.check_state("repaired signature");
  const RepTransfer* ta = last_sent(h, a);
  h.check(ta && ta->value == va, "memory %u not sent its canonical value", a);

  // The same canonical value again changes nothing and sends nothing
  const size_t sent = h.rep_log().size();
  const uint64_t again = noisy(h, a, va);
  h.check(h.table().canonical(int(a), again) == va, "test value not canonical-equal");
  h.capture(a, SigStatus::REPAIRED, again);
  h.wait_quiet(20'000);
  h.check(h.rep_log().size() == sent, "an unchanged value was sent again");
  h.check_state("unchanged value");

  // Unrepairable, untested and pass
  const unsigned b = pick_mem(h);
  h.capture(b, SigStatus::UNREPAIRABLE, full_repair(h.rng()));
  h.capture(b, SigStatus::UNTESTED, full_repair(h.rng()));
  h.capture(a, SigStatus::PASS, full_repair(h.rng()));
  h.wait_quiet(20'000);
  h.check(h.rep_log().size() == sent, "unrepairable, untested or pass changed the image");
  h.check_state("unrepairable, untested and pass");

  // A value with no enable is a valid zero entry
  h.capture(a, SigStatus::REPAIRED, h.rng()() & kRepairMask & ~kEnableBits);
  h.wait_quiet(20'000);
  h.check(h.model().entry(int(a)).valid && h.model().entry(int(a)).value == 0, "model: cleared entry");
  h.check_state("cleared repair");

  // Image window write, bits 47:32 from IMAGE_HI above the staged IMAGE_LO
  const unsigned c = pick_mem(h);
  const uint64_t vc = random_repair(h.rng());
  image_write(h, c, vc);
  h.wait_quiet(20'000);
  h.check_state("image window write");
  const RepTransfer* tc = last_sent(h, c);
  h.check(tc && tc->value == h.table().canonical(int(c), vc), "memory %u not sent the written value", c);

  // Absent memories: taken, ABSENT, no change; image writes refused; reads zero
  if (h.build() == Build::TABLE) {
    unsigned absent = 0;
    while (h.table().present(int(absent))) ++absent;
    h.capture(absent, SigStatus::REPAIRED, full_repair(h.rng()));
    h.wait_quiet(20'000);
    h.wr(reg::image_lo(absent), 0xffffffffu);
    h.wr_err(reg::image_hi(absent), 0xffffu, "absent memory");
    h.wait_quiet(20'000);
    h.check_state("absent memory");
    h.check(h.model().errors() & kErrAbsent, "model: ABSENT");
  }
}

// =============================================================================
// Capture rate with valid held and the receiver stalled
// =============================================================================
CM_TEST(capture_rate, kFast | kChip, 100'000) {
  blank_start(h);
  h.rep_force(0);
  const size_t first = h.sig_log().size();
  const unsigned n = 96;
  for (unsigned i = 0; i < n; ++i) {
    const unsigned m = pick_mem(h);
    const SigStatus st = i % 9 == 4 ? SigStatus::UNREPAIRABLE : i % 11 == 7 ? SigStatus::PASS
                                                                            : SigStatus::REPAIRED;
    h.sig_push(m, st, full_repair(h.rng()));
  }
  h.wait_until([&] { return h.sig_idle(); }, 20 * n);
  const auto& log = h.sig_log();
  h.check(log.size() - first == n, "%zu of %u signatures taken with the receiver stalled",
          log.size() - first, n);
  uint64_t worst = 0;
  for (size_t i = first + 1; i < log.size(); ++i) worst = std::max(worst, log[i].cycle - log[i - 1].cycle);
  const double mean = log.size() > first + 1
                          ? double(log.back().cycle - log[first].cycle) / double(log.size() - first - 1)
                          : 0.0;
  h.measure("capture with valid held: %.2f cycles per signature on average, %llu at most (budget 4)",
            mean, (unsigned long long)worst);
  h.check(worst <= 4, "signatures taken %llu cycles apart with valid held, budget 4",
          (unsigned long long)worst);

  h.rep_pattern(100);
  h.wait_quiet(50'000);
  h.check_state("after the stalled captures");
}

// =============================================================================
// Refusal during the load's read passes and during PROGRAM
// =============================================================================
CM_TEST(capture_refused_load, kShort, 100'000) {
  int at = 0;
  for (int s = 0; s < 4; ++s) at = preload(h, session_of(h.table(), random_records(h, 12, true)), at);

  // Signatures waiting from before the release; an image write during the passes
  const unsigned m = pick_mem(h);
  h.sig_push(m, SigStatus::REPAIRED, full_repair(h.rng()));
  h.sig_push(pick_mem(h), SigStatus::REPAIRED, full_repair(h.rng()));
  h.power_up();
  h.cycle(20);
  h.wr(reg::image_lo(m), 0x12345678u);
  const ApbResult r = h.apb_write(reg::image_hi(m), 0x0000beefu);
  h.check(r.err, "IMAGE_HI write during the load's read passes without PSLVERR");
  h.check(h.sig_log().empty(), "signature taken during the read passes");
  h.wait_quiet(100'000);
  h.check(h.sig_log().size() == 2, "waiting signatures not taken after the load");
  if (h.sig_log().size() == 2)
    h.check(h.sig_log()[0].cycle > h.release_cycle(), "signature taken before the load");
  h.check_state("captures after the read passes");
}

CM_TEST(capture_refused_program, kShort, 100'000) {
  blank_start(h);
  for (const Record& r : random_records(h, 4, true)) h.capture(unsigned(r.mem), SigStatus::REPAIRED, r.value);
  h.wait_quiet(20'000);

  // Signature offered and image write tried while the sequence runs
  const size_t taken = h.sig_log().size();
  h.wr(reg::CMD, reg::CMD_PROGRAM);
  const unsigned m = pick_mem(h);
  h.sig_push(m, SigStatus::REPAIRED, full_repair(h.rng()), 10);
  h.wait_until([&] { return h.pulse_rises() > 3; }, 100'000);
  h.wr(reg::image_lo(m), 0xcafef00du);
  const ApbResult r = h.apb_write(reg::image_hi(m), 0x1234u);
  h.check(r.err, "IMAGE_HI write during PROGRAM without PSLVERR");
  h.check(h.sig_log().size() == taken, "signature taken while PROGRAM runs");
  const ProgramCheck p = h.wait_program(h.program_bound());
  h.check(p.predicted.outcome == PgmResult::OK, "model: PROGRAM ok");
  h.wait_quiet(20'000);
  h.check(h.sig_log().size() == taken + 1, "signature not taken after PROGRAM");
  h.check_state("capture after PROGRAM");

  // The late capture goes into the next session and survives a reset
  h.program();
  h.wait_quiet(20'000);
  h.check_state("second PROGRAM");
  h.reload("load of both sessions");
}

// =============================================================================
// Signature held through a reset of the fuse controller and its load
// =============================================================================
CM_TEST(capture_through_reset, kShort, 100'000) {
  const auto recs = random_records(h, 8, true);
  preload(h, session_of(h.table(), recs), 0);
  blank_start(h);
  h.check_state("fused repairs");

  const unsigned m   = unsigned(recs[h.rand(recs.size())].mem);
  const uint64_t v2  = h.table().canonical(int(m), full_repair(h.rng()));
  h.pin_low(5);
  h.cycle(2);
  h.sig_push(m, SigStatus::REPAIRED, v2);
  h.rep_pattern(60, 5, 5, 30);
  h.wait_until([&] { return !h.in_reset(); }, 100);
  const uint64_t release = h.release_cycle();
  h.wait_quiet(100'000);
  h.check(h.sig_log().size() == 1 && h.sig_log()[0].cycle > release, "held signature not taken after the load");
  const RepTransfer* t = last_sent(h, m, release);
  h.check(t && t->value == v2, "the new value of memory %u was not sent last", m);
  h.check_state("held signature after the load");

  // Fused by the next PROGRAM, sent last again after the next load
  h.program();
  h.wait_quiet(20'000);
  h.check_state("program of the held signature");
  h.reload("load of the new value");
  const RepTransfer* u = last_sent(h, m, h.release_cycle());
  h.check(u && u->value == v2, "memory %u not restored to the new value", m);
}

// =============================================================================
// Capture meeting a held or stalled transfer of the same memory
// =============================================================================
CM_TEST(capture_meets_transfer, kShort, 100'000) {
  blank_start(h);
  for (int offset = -2; offset <= 4; ++offset) {
    for (int mode = 0; mode < 2; ++mode) {
      const unsigned m = pick_mem(h);
      const uint64_t v1 = h.table().canonical(int(m), full_repair(h.rng()));
      const uint64_t v2 = h.table().canonical(int(m), full_repair(h.rng()) ^ 0x5ull);
      uint64_t t;
      if (mode == 0) {
        // Held: the receiver stalls with v1 offered, ready rises at t
        h.rep_force(0);
        h.capture(m, SigStatus::REPAIRED, v1);
        h.wait_until([&] { return h.rep_valid() && h.rep_mem() == m; }, 200);
        h.cycle(5 + unsigned(h.rand(10)));
        t = h.now() + 4;
      } else {
        // Taken: always ready, v1 goes out as soon as the distributor takes it
        h.rep_force(1);
        h.sig_push(m, SigStatus::REPAIRED, v1);
        t = h.now() + 3;
      }
      const uint64_t end = t + 12;
      while (h.now() < end) {
        if (mode == 0 && h.now() == t) h.rep_force(1);
        if (int64_t(h.now()) == int64_t(t) + offset) h.sig_push(m, SigStatus::REPAIRED, v2);
        h.cycle();
      }
      h.rep_pattern(100);
      h.wait_quiet(20'000);
      const RepTransfer* last = last_sent(h, m);
      h.check(last && last->value == v2, "offset %d mode %d: last transfer of memory %u not the new value",
              offset, mode, m);
      h.check_state("capture meeting a transfer");
    }
  }
}

CM_TEST(image_write_meets_transfer, kShort, 100'000) {
  blank_start(h);
  for (int offset = -4; offset <= 4; ++offset) {
    const unsigned m = pick_mem(h);
    const uint64_t v1 = h.table().canonical(int(m), full_repair(h.rng()));
    const uint64_t v2 = h.table().canonical(int(m), full_repair(h.rng()) ^ 0x9ull);
    h.rep_force(0);
    h.capture(m, SigStatus::REPAIRED, v1);
    h.wait_until([&] { return h.rep_valid() && h.rep_mem() == m; }, 200);
    h.wr(reg::image_lo(m), uint32_t(v2));
    h.apb_gap(0, 0);
    h.cycle(4);
    const uint64_t t = h.now() + 6;
    unsigned id = ~0u;
    while (h.now() < t + 16) {
      if (h.now() == t) h.rep_force(1);
      if (int64_t(h.now()) == int64_t(t) + offset) id = h.apb_post_now(true, reg::image_hi(m), uint32_t(v2 >> 32));
      h.cycle();
    }
    if (id != ~0u) {
      h.apb_wait(id);
      h.check(!h.apb_result(id).err, "IMAGE_HI write meeting a transfer ended with PSLVERR");
    }
    h.apb_gap(0, 2);
    h.rep_pattern(100);
    h.wait_quiet(20'000);
    const RepTransfer* last = last_sent(h, m);
    h.check(last && last->value == v2, "offset %d: last transfer of memory %u not the written value",
            offset, m);
    h.check_state("image write meeting a transfer");
  }
}

// Signature and IMAGE_HI write for the same memory around the same cycle
CM_TEST(capture_meets_image_write, kShort, 100'000) {
  blank_start(h);
  for (int offset = -3; offset <= 5; ++offset) {
    const unsigned m = pick_mem(h);
    const uint64_t vs = h.table().canonical(int(m), full_repair(h.rng()));
    const uint64_t vw = h.table().canonical(int(m), full_repair(h.rng()) ^ 0x3ull);
    h.wr(reg::image_lo(m), uint32_t(vw));
    h.apb_gap(0, 0);
    h.cycle(3);
    // The write's first access cycle is s + 1
    const uint64_t s = h.now() + 4;
    unsigned id = ~0u;
    while (h.now() < s + 14) {
      if (h.now() == s) id = h.apb_post_now(true, reg::image_hi(m), uint32_t(vw >> 32));
      if (int64_t(h.now()) == int64_t(s) + 1 + offset) h.sig_push(m, SigStatus::REPAIRED, vs);
      h.cycle();
    }
    h.apb_wait(id);
    h.apb_gap(0, 2);
    h.wait_quiet(20'000);
    const SigTransfer& st = h.sig_log().back();
    const ApbResult& w    = h.apb_result(id);
    // The write takes effect at the edge before PREADY; a signature at that
    // edge or before is captured first
    const uint64_t want = st.cycle <= w.end_cycle - 1 ? vw : vs;
    h.check(h.model().entry(int(m)).value == want, "model order differs from the edges");
    h.check_state("signature meeting an image write");
  }
}

// Image window reads racing a capture of the same entry
CM_TEST(image_read_meets_capture, kShort, 100'000) {
  blank_start(h);
  for (int offset = -2; offset <= 6; ++offset) {
    const unsigned m  = pick_mem(h);
    const uint64_t v1 = h.table().canonical(int(m), full_repair(h.rng()));
    const uint64_t v2 = h.table().canonical(int(m), full_repair(h.rng()) ^ 0x6ull);
    h.capture(m, SigStatus::REPAIRED, v1);
    h.wait_quiet(20'000);
    h.apb_gap(0, 0);
    const uint64_t s = h.now() + 2;
    unsigned lo = ~0u, hi = ~0u;
    while (h.now() < s + 20) {
      if (h.now() == s) {
        lo = h.apb_post_now(false, reg::image_lo(m));
        hi = h.apb_post(false, reg::image_hi(m));
      }
      if (int64_t(h.now()) == int64_t(s) + offset) h.sig_push(m, SigStatus::REPAIRED, v2);
      h.cycle();
    }
    h.apb_wait(hi);
    h.apb_gap(0, 2);
    const uint32_t rlo = h.apb_result(lo).rdata;
    const uint32_t rhi = h.apb_result(hi).rdata & 0xffffu;
    h.check(rlo == uint32_t(v1) || rlo == uint32_t(v2), "offset %d: IMAGE_LO 0x%08x is neither value",
            offset, rlo);
    h.check(rhi == uint32_t(v1 >> 32) || rhi == uint32_t(v2 >> 32),
            "offset %d: IMAGE_HI value 0x%04x is neither value", offset, rhi);
    h.wait_quiet(20'000);
    h.check_state("image read meeting a capture");
  }
}

// =============================================================================
// Captures in progress when LOAD or PROGRAM is accepted
// =============================================================================
CM_TEST(capture_meets_command, kShort, 100'000) {
  const auto fused = random_records(h, 6, true);
  preload(h, session_of(h.table(), fused), 0);
  blank_start(h);
  for (int cmd = 0; cmd < 2; ++cmd) {
    for (int before = 0; before <= 3; ++before) {
      const unsigned m = cmd == 0 ? unsigned(fused[h.rand(fused.size())].mem) : pick_mem(h);
      const uint64_t v = h.table().canonical(int(m), full_repair(h.rng()));
      h.apb_gap(0, 0);
      h.cycle(2);
      // Command accepted at the edge ending cycle e; signature at e - before
      const uint64_t e = h.now() + 6;
      while (h.now() < e + 2) {
        if (h.now() == e - 1) h.apb_post_now(true, reg::CMD, cmd == 0 ? reg::CMD_LOAD : reg::CMD_PROGRAM);
        if (h.now() == e - uint64_t(before)) h.sig_push(m, SigStatus::REPAIRED, v);
        h.cycle();
      }
      h.apb_gap(0, 2);
      h.check(!h.sig_log().empty() && h.sig_log().back().cycle == e - uint64_t(before),
              "signature not taken in cycle %llu", (unsigned long long)(e - uint64_t(before)));
      if (cmd == 1) h.wait_program(h.program_bound());
      h.wait_quiet(200'000);
      h.check_state(cmd == 0 ? "capture in progress at LOAD" : "capture in progress at PROGRAM");
      if (cmd == 0)
        h.check(h.model().discarded(), "model: DISCARDED after a LOAD that met a capture");
      else
        h.check(h.model().last_len() > 0 && !(h.model().dirty_mask() & (1u << m)),
                "model: the capture is part of the session");
    }
  }
  h.reload("load of the sessions");
}

// =============================================================================
// Offers withdrawn while capture is refused
// =============================================================================
namespace {

bool value_sent(Harness& h, unsigned mem, uint64_t value, uint64_t from) {
  for (const RepTransfer& t : h.rep_log())
    if (t.mem == mem && t.value == value && t.cycle >= from) return true;
  return false;
}

// Valid high for the given cycles, then dropped without a transfer, as the
// MBIST does on its own abort or reset; returns the cycles valid was high
unsigned withdrawn_offer(Harness& h, unsigned mem, SigStatus st, uint64_t value, unsigned hold) {
  h.sig_push(mem, st, value);
  unsigned high = 0;
  for (unsigned i = 0; i < hold; ++i) {
    h.cycle();
    if (h.sig_valid()) ++high;
  }
  h.sig_clear();
  h.cycle();
  return high;
}

unsigned unrepairable_count(Harness& h) {
  return CM_FUSE_FIELD_GET(h.rd(reg::COUNT), CM_FUSE_COUNT_UNREPAIRABLE);
}

int absent_mem(const Table& t) {
  for (int m = 0; m < kNumMems; ++m)
    if (!t.present(m)) return m;
  return -1;
}

// A repaired offer of the given value, an unrepairable one and, on the test
// table, a repaired one of an absent memory, each withdrawn
void withdrawn_offers(Harness& h, unsigned mem, uint64_t value, const char* where) {
  struct Offer {
    unsigned  mem;
    SigStatus status;
    uint64_t  value;
  };
  std::vector<Offer> offers = {{mem, SigStatus::REPAIRED, value},
                               {pick_mem(h), SigStatus::UNREPAIRABLE, full_repair(h.rng())}};
  const int absent = absent_mem(h.table());
  if (absent >= 0) offers.push_back({unsigned(absent), SigStatus::REPAIRED, full_repair(h.rng())});

  const size_t taken = h.sig_log().size();
  for (const Offer& o : offers) {
    h.cycle(1 + unsigned(h.rand(6)));
    const unsigned hold = 1 + unsigned(h.rand(12));
    const unsigned high = withdrawn_offer(h, o.mem, o.status, o.value, hold);
    h.check(high == hold, "%s: offer of memory %u valid for %u of %u cycles", where, o.mem, high, hold);
  }
  h.check(h.sig_log().size() == taken, "%s: %zu withdrawn offers taken", where, h.sig_log().size() - taken);
}

}  // namespace

CM_TEST(capture_withdrawn, kShort, 200'000) {
  int at = 0;
  for (int s = 0; s < 3; ++s) at = preload(h, session_of(h.table(), random_records(h, 8, true)), at);

  // Held through the reset, withdrawn in the read passes of the power-up load
  const unsigned m1 = pick_mem(h);
  const uint64_t v1 = h.table().canonical(int(m1), full_repair(h.rng()));
  h.sig_push(m1, SigStatus::REPAIRED, v1);
  const uint64_t release = h.power_up();
  const Entry& e1 = h.model().entry(int(m1));
  h.check(!(e1.valid && e1.value == v1), "test setup: memory %u already fused with the offered value", m1);
  const long reads = h.read_rises() + 1 + long(h.rand(8));
  h.check(h.wait_until([&] { return h.read_rises() >= reads; }, 2'000), "load: no read strobe after the release");
  h.check(h.sig_valid(), "load: the offer held through the reset was dropped early");
  h.sig_clear();
  h.cycle();

  // Raised and withdrawn within the passes, which go on after them
  withdrawn_offers(h, m1, v1, "load");
  const long last = h.read_rises();
  h.check(h.wait_until([&] { return h.read_rises() > last; }, 500),
          "load: the read passes ended before the last offer was withdrawn");
  h.wait_quiet(100'000);
  h.check_state("offers withdrawn during the load");
  h.check(h.sig_log().empty(), "load: %zu withdrawn offers taken", h.sig_log().size());
  h.check(!value_sent(h, m1, v1, release), "load: withdrawn value of memory %u sent", m1);
  h.expect_eq(unrepairable_count(h), h.model().unrepairable(), "UNREPAIRABLE count after the load");

  // A later offer is taken at once and sent
  uint64_t from = h.now();
  h.capture(m1, SigStatus::REPAIRED, v1, 6);
  h.wait_quiet(20'000);
  h.check_state("offer after the load");
  const Entry& c1 = h.model().entry(int(m1));
  h.check(c1.valid && c1.dirty && c1.value == v1, "model: memory %u not captured after the load", m1);
  const RepTransfer* t1 = last_sent(h, m1, from);
  h.check(t1 && t1->value == v1, "memory %u not sent its value after the load", m1);

  // Withdrawn while PROGRAM runs, with its session's entries dirty
  for (const Record& r : random_records(h, 4, true)) h.capture(unsigned(r.mem), SigStatus::REPAIRED, r.value);
  h.wait_quiet(20'000);
  const unsigned m2 = pick_mem(h);
  const uint64_t v2 = h.table().canonical(int(m2), full_repair(h.rng()));
  const Entry& e2   = h.model().entry(int(m2));
  h.check(!(e2.valid && e2.value == v2), "test setup: memory %u already holds the offered value", m2);
  const size_t taken = h.sig_log().size();
  from = h.now();
  h.wr(reg::CMD, reg::CMD_PROGRAM);
  h.check(h.wait_until([&] { return h.pulses_since_program() >= 2; }, 100'000), "program: no pulse");
  withdrawn_offers(h, m2, v2, "program");

  // Entries, their dirty and pending bits read back before the sequence ends
  for (unsigned m : {m1, m2}) {
    h.expect_eq(h.rd(reg::image_lo(m)), h.model().image_lo(int(m)), "IMAGE_LO during PROGRAM");
    h.expect_eq(h.rd(reg::image_hi(m)), h.model().image_hi(int(m)), "IMAGE_HI during PROGRAM");
  }
  h.expect_eq(reg::st_seq(h.rd(reg::STATUS)), unsigned(Seq::PROGRAM), "STATUS.SEQ after the withdrawn offers");
  const ProgramCheck p = h.wait_program(h.program_bound());
  h.check(p.predicted.outcome == PgmResult::OK, "model: PROGRAM ok");
  h.wait_quiet(20'000);
  h.check_state("offers withdrawn during PROGRAM");
  h.check(h.sig_log().size() == taken, "program: %zu withdrawn offers taken", h.sig_log().size() - taken);
  h.check(!value_sent(h, m2, v2, from), "program: withdrawn value of memory %u sent", m2);
  h.expect_eq(unrepairable_count(h), h.model().unrepairable(), "UNREPAIRABLE count after PROGRAM");

  // Later offers are taken, counted and programmed
  from = h.now();
  h.capture(m2, SigStatus::REPAIRED, v2, 6);
  h.capture(pick_mem(h), SigStatus::UNREPAIRABLE, full_repair(h.rng()), 6);
  h.wait_quiet(20'000);
  h.check_state("offers after PROGRAM");
  const Entry& c2 = h.model().entry(int(m2));
  h.check(c2.valid && c2.dirty && c2.value == v2, "model: memory %u not captured after PROGRAM", m2);
  h.check(h.model().unrepairable() == 1, "model: one unrepairable signature counted");
  const RepTransfer* t2 = last_sent(h, m2, from);
  h.check(t2 && t2->value == v2, "memory %u not sent its value after PROGRAM", m2);
  h.program();
  h.wait_quiet(20'000);
  h.check_state("PROGRAM of the later offer");
  h.reload("load after the withdrawn offers");
}

// =============================================================================
// Image window accesses under back-to-back captures
// =============================================================================
namespace {

constexpr unsigned kWindowWaits = 6;
constexpr uint32_t kHiCompared  = CM_FUSE_IMAGE_HI_VALUE_MASK | CM_FUSE_IMAGE_HI_VALID_MASK;

// A capture lands within 4 cycles of its transfer. One cycle more covers an
// IMAGE_HI write, which the harness sees in the cycle after its edge.
constexpr uint64_t kLandCycles = 6;

struct EntryView {
  uint64_t cycle = 0;
  uint32_t lo    = 0;
  uint32_t hi    = 0;
};

bool window_access(bool write, uint32_t addr) {
  const uint32_t a = addr & 0xffcu;
  if (a < reg::image_lo(0) || a > reg::image_hi(kNumMems - 1)) return false;
  return !write || (a & 4u);
}

unsigned window_mem(uint32_t addr) { return ((addr & 0xffcu) - reg::image_lo(0)) / 8; }

std::string window_name(uint32_t addr) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "IMAGE_%s(%u)", (addr & 4u) ? "HI" : "LO", window_mem(addr));
  return buf;
}

// Watches the APB transfers it posts and the signature port, cycle by cycle
class WindowWatch {
 public:
  explicit WindowWatch(Harness& h) : h_(h) {
    for (unsigned m = 0; m < kNumMems; ++m) record(m);
    sig_seen_ = h_.sig_log().size();
    h_.on_sample = [this](Harness&) { sample(); };
  }
  ~WindowWatch() { h_.on_sample = nullptr; }
  WindowWatch(const WindowWatch&) = delete;
  WindowWatch& operator=(const WindowWatch&) = delete;

  unsigned post(bool write, uint32_t addr, uint32_t data = 0) { return watch(h_.apb_post(write, addr, data)); }
  unsigned post_now(bool write, uint32_t addr, uint32_t data = 0) {
    return watch(h_.apb_post_now(write, addr, data));
  }
  bool settled() const { return open_.empty(); }

  unsigned worst_read  = 0;
  unsigned worst_write = 0;
  unsigned reads       = 0;
  unsigned writes      = 0;

 private:
  unsigned watch(unsigned id) {
    open_.push_back(id);
    return id;
  }

  void record(unsigned m) {
    const uint32_t lo = h_.model().image_lo(int(m));
    const uint32_t hi = h_.model().image_hi(int(m)) & kHiCompared;
    auto& list = history_[m];
    if (list.empty() || list.back().lo != lo || list.back().hi != hi) list.push_back(EntryView{h_.now(), lo, hi});
  }

  void sample() {
    for (unsigned m = 0; m < kNumMems; ++m) record(m);

    // A wait past the bound, reported when it happens rather than when the
    // harness gives up on the transfer
    if (h_.apb_in_access() && !h_.pready() && h_.apb_access_cycles() == kWindowWaits + 1) {
      const unsigned id = unsigned(h_.apb_current());
      const ApbResult& t = h_.apb_result(id);
      if (std::find(open_.begin(), open_.end(), id) != open_.end() && window_access(t.write, t.addr))
        h_.error("%s %s set up in cycle %llu: PREADY still low in access cycle %u",
                 window_name(t.addr).c_str(), t.write ? "write" : "read",
                 (unsigned long long)t.setup_cycle, kWindowWaits + 1);
    }
    while (!open_.empty() && h_.apb_result(open_.front()).done) {
      finish(open_.front());
      open_.pop_front();
    }

    signature_rules();
  }

  void signature_rules() {
    const auto& log = h_.sig_log();
    const bool taken = log.size() > sig_seen_;
    sig_seen_ = log.size();
    if (taken) {
      ready_wait_ = 0;
      valid_wait_ = 0;
      return;
    }
    if (ready_wait_ >= 0) {
      if (h_.sig_ready())
        ready_wait_ = -1;
      else if (++ready_wait_ == 4 && sig_errors_++ < 4)
        h_.error("sig_ready_o low 4 cycles after the transfer of cycle %llu",
                 (unsigned long long)log.back().cycle);
    }
    if (!h_.sig_valid()) {
      valid_wait_ = 0;
    } else if (++valid_wait_ == 4 && sig_errors_++ < 4) {
      h_.error("signature held valid for 4 cycles without a transfer");
    }
  }

  void finish(unsigned id) {
    // The harness checks each transfer's wait states against 1 to 6
    const ApbResult& t = h_.apb_result(id);
    const unsigned n   = t.waits;
    if (!window_access(t.write, t.addr)) return;
    const std::string name = window_name(t.addr);
    const char* dir        = t.write ? "write" : "read";
    if (t.write) {
      worst_write = std::max(worst_write, n);
      ++writes;
    } else {
      worst_read = std::max(worst_read, n);
      ++reads;
    }

    // The harness gives up on a transfer after 64 access cycles and marks it
    // with PSLVERR, so its data is not compared
    if (!h_.check(!t.reset_seen && !t.err, "%s %s ended with PSLVERR or without PREADY", name.c_str(), dir))
      return;
    if (t.write) return;

    // Any value the entry may have held from the setup to the end
    const bool high     = t.addr & 4u;
    const uint32_t seen = high ? t.rdata & kHiCompared : t.rdata;
    const auto& list    = history_[window_mem(t.addr)];
    std::string held;
    bool ok = false;
    for (size_t k = 0; k < list.size() && list[k].cycle < t.end_cycle; ++k) {
      if (k + 1 < list.size() && list[k + 1].cycle + kLandCycles <= t.setup_cycle) continue;
      const uint32_t v = high ? list[k].hi : list[k].lo;
      ok = ok || v == seen;
      char buf[16];
      std::snprintf(buf, sizeof buf, " %08x", v);
      held += buf;
    }
    h_.check(ok, "%s read in cycles %llu to %llu returned %08x, the entry held%s", name.c_str(),
             (unsigned long long)t.setup_cycle, (unsigned long long)t.end_cycle, seen, held.c_str());
  }

  Harness& h_;
  std::array<std::vector<EntryView>, kNumMems> history_;
  std::deque<unsigned> open_;
  size_t sig_seen_    = 0;
  int ready_wait_     = -1;
  unsigned valid_wait_ = 0;
  unsigned sig_errors_ = 0;
};

unsigned nearest_present(const Table& t, unsigned m) {
  for (unsigned d = 0; d < unsigned(kNumMems); ++d) {
    if (m >= d && t.present(int(m - d))) return m - d;
    if (m + d < unsigned(kNumMems) && t.present(int(m + d))) return m + d;
  }
  return m;
}

uint64_t fresh_value(Harness& h, unsigned mem, uint64_t last) {
  for (;;) {
    const uint64_t v = h.table().canonical(int(mem), full_repair(h.rng()));
    if (v != last) return v;
  }
}

std::array<uint64_t, kNumMems> entry_values(Harness& h) {
  std::array<uint64_t, kNumMems> v{};
  for (int m = 0; m < kNumMems; ++m) v[size_t(m)] = h.model().entry(m).valid ? h.model().entry(m).value : ~0ull;
  return v;
}

bool stream_done(Harness& h) { return h.sig_idle() && !h.sig_valid(); }

}  // namespace

CM_TEST(image_read_under_captures, kShort | kSmall, 300'000) {
  blank_start(h);
  h.rep_force(1);
  unsigned worst_read = 0, worst_write = 0, reads = 0, writes = 0;
  auto tally = [&](const WindowWatch& w) {
    worst_read  = std::max(worst_read, w.worst_read);
    worst_write = std::max(worst_write, w.worst_write);
    reads += w.reads;
    writes += w.writes;
  };

  // 32 signatures back to back from cycle 0, IMAGE_LO(20) set up in cycle 9.
  // An absent memory of the test table is replaced by the nearest present
  // one, the lower one on a tie.
  const unsigned target = nearest_present(h.table(), 20);
  for (int round = 0; round < 2; ++round) {
    if (round == 1) {
      h.capture(target, SigStatus::REPAIRED, full_repair(h.rng()));
      h.wait_quiet(20'000);
    }
    auto last = entry_values(h);
    WindowWatch w(h);
    const size_t taken = h.sig_log().size();
    const uint64_t start = h.now();
    for (unsigned i = 0; i < 32; ++i) {
      const unsigned m = nearest_present(h.table(), i % 16);
      last[m]          = fresh_value(h, m, last[m]);
      h.sig_push(m, SigStatus::REPAIRED, last[m]);
    }
    h.cycle(9);
    const unsigned id = w.post_now(false, reg::image_lo(target));
    h.apb_wait(id);
    h.check(h.sig_log().size() > taken && h.sig_log()[taken].cycle == start,
            "round %d: first signature not taken in its first cycle", round);
    h.check(h.wait_until([&] { return stream_done(h); }, 32 * 4 + 16), "round %d: stream not taken", round);
    h.check(h.sig_log().size() - taken == 32, "round %d: %zu of 32 signatures taken", round,
            h.sig_log().size() - taken);
    tally(w);
    h.wait_quiet(20'000);
    h.check_state("window read under 32 signatures");
  }

  // Stream to one memory, then alternating between two, read back to back
  const std::vector<unsigned> present = present_mems(h.table());
  const unsigned one   = present[h.rand(present.size())];
  unsigned other       = present[h.rand(present.size())];
  while (other == one) other = present[h.rand(present.size())];
  for (const std::vector<unsigned>& mems : {std::vector<unsigned>{one}, std::vector<unsigned>{one, other}}) {
    auto last = entry_values(h);
    WindowWatch w(h);
    h.apb_gap(0, 0);
    const unsigned count = 48;
    for (unsigned i = 0; i < count; ++i) {
      const unsigned m = mems[i % mems.size()];
      last[m]          = fresh_value(h, m, last[m]);
      h.sig_push(m, SigStatus::REPAIRED, last[m]);
    }
    const uint64_t limit = h.now() + count * 4 + 64;
    unsigned k = 0;
    while (!stream_done(h) && h.now() < limit) {
      if (h.apb_idle()) {
        const unsigned m = mems[k++ % mems.size()];
        w.post(false, reg::image_lo(m));
        w.post(false, reg::image_hi(m));
      }
      h.cycle();
    }
    h.check(stream_done(h), "stream of %zu memories not taken within %u cycles", mems.size(), count * 4 + 64);
    h.wait_until([&] { return h.apb_idle(); }, 200);
    h.check(w.settled() && w.reads >= 4, "%u window reads during the stream of %zu memories", w.reads, mems.size());
    tally(w);
    h.apb_gap(0, 2);
    h.wait_quiet(20'000);
    h.check_state(mems.size() == 1 ? "window reads of a streamed entry" : "window reads of two streamed entries");
  }

  // Random traffic, receiver always ready and then with backpressure
  WindowWatch w(h);
  auto last = entry_values(h);
  for (int phase = 0; phase < 2; ++phase) {
    if (phase == 0)
      h.rep_force(1);
    else
      h.rep_pattern(55, 8, 1, 10);
    unsigned focus = present[h.rand(present.size())];
    const uint64_t end = h.now() + 2000;
    while (h.now() < end) {
      if (h.sig_idle()) {
        const bool near  = h.table().present(int(focus)) && h.chance(35);
        const unsigned m = near ? focus : present[h.rand(present.size())];
        if (h.chance(90)) {
          if (last[m] == ~0ull || !h.chance(10)) last[m] = fresh_value(h, m, last[m]);
          h.sig_push(m, SigStatus::REPAIRED, last[m]);
        } else {
          h.sig_push(m, SigStatus(h.rand(4)), full_repair(h.rng()));
        }
      }
      if (h.apb_idle()) {
        if (h.chance(15)) {
          const bool near  = h.table().present(int(focus)) && h.chance(50);
          const unsigned m = near ? focus : present[h.rand(present.size())];
          const uint64_t v = random_repair(h.rng());
          w.post(true, reg::image_lo(m), uint32_t(v));
          w.post(true, reg::image_hi(m), uint32_t(v >> 32) | (uint32_t(h.rng()()) & 0xffff0000u));
        } else {
          if (h.chance(30)) focus = h.chance(90) ? present[h.rand(present.size())] : unsigned(h.rand(kNumMems));
          const bool low_first = h.chance(75);
          w.post(false, low_first ? reg::image_lo(focus) : reg::image_hi(focus));
          w.post(false, low_first ? reg::image_hi(focus) : reg::image_lo(focus));
        }
      }
      h.cycle();
    }
  }
  h.check(h.wait_until([&] { return stream_done(h) && h.apb_idle(); }, 400), "random traffic did not drain");
  h.check(w.settled(), "window accesses left open");
  tally(w);
  h.measure("image window under back-to-back captures: worst %u wait states in %u reads and %u in %u IMAGE_HI "
            "writes (bound %u)",
            worst_read, reads, worst_write, writes, kWindowWaits);
  h.rep_pattern(100);
  h.wait_quiet(50'000);
  h.check_state("random traffic with window accesses");
}
