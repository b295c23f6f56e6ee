// =============================================================================
// tests_fuse_edges.cpp : rst_ni falling between clock edges and within transfers
// =============================================================================

#include <cstdio>
#include <memory>
#include <string>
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

// =============================================================================
// APB master reset by rst_ni
// =============================================================================
namespace {

constexpr uint64_t kLoadBudget = 6'400;

struct Access {
  const char* name;
  bool        write;
  bool        image;
  uint32_t    addr;
};

// Fuses of the test: one data session at bit 0
struct Fuses {
  std::vector<Record> records;
  Bits                bits;
};

// One fall of rst_ni against an access
struct DropCase {
  Access   access;
  unsigned phase;     // 0 the setup cycle, n the n-th access cycle
  bool     between;   // between edges, else at the start of the cycle
  unsigned low;       // cycles with rst_ni low
};

std::string phase_text(unsigned phase) {
  static const char* const nth[] = {"first", "second", "third", "fourth", "fifth", "sixth", "seventh"};
  if (phase == 0) return "setup cycle";
  return std::string(phase <= 7 ? nth[phase - 1] : "later") + " access cycle";
}

// Runs a body on a fresh bench of the same build and carries its failures
// over under the name of the case. Each case has its own bench because an
// assertion ends a bench at its first failure.
template <class Body>
void on_fresh_bench(Harness& h, uint64_t salt, const std::string& what, Body body) {
  std::unique_ptr<Harness> t = h.twin(salt);
  t->verbose = h.verbose;
  h.note("case: %s", what.c_str());
  try {
    body(*t);
    t->finish();
  } catch (const Watchdog& w) {
    t->error("%s", w.what());
  } catch (const std::exception& e) {
    t->error("exception: %s", e.what());
  }
  h.check(t->errors() == 0, "%s: %s", what.c_str(), t->errors() ? t->messages().front().c_str() : "");
}

void power_up_over(Harness& t, const Fuses& f) {
  preload(t, f.bits, 0);
  t.power_up();
  t.wait_quiet(50'000);
  t.check_state("power-up load");
}

// Registers off their reset values, RAW_DATA and an image entry written
void move_off_reset(Harness& t, std::mt19937_64& rng) {
  const Timing r = t.reset_timing();
  t.wr(reg::IRQ_ENABLE, 1 + unsigned(rng() % 15));
  t.wr(reg::T_READ, r.t_read + 1 + unsigned(rng() % 8));
  t.wr(reg::T_PULSE, r.t_pulse + 1 + unsigned(rng() % 64));
  t.wr(reg::T_PGM, (r.t_setup + 1 + unsigned(rng() % 8)) | (r.t_hold + 1 + unsigned(rng() % 8)) << 16);
  t.wr(reg::T_LIMIT, (r.pulse_limit + 1 + unsigned(rng() % 14)) & 0xfu);

  t.wr(reg::RAW_ADDR, 0);
  t.wr(reg::CMD, reg::CMD_RAW_READ);
  t.wait_quiet(10'000);
  t.wr(reg::RAW_ADDR, 1 + unsigned(rng() % 0x1ff));

  const std::vector<unsigned> mems = present_mems(t.table());
  const unsigned m = mems[rng() % mems.size()];
  t.wr(reg::image_lo(m), uint32_t(rng()));
  t.wr(reg::image_hi(m), uint32_t(rng()) & 0xffffu);
  t.wait_quiet(20'000);
  t.check_state("registers moved off their reset values");
}

// Power-up load after the reset, registers at their reset values or as the
// load leaves them, and the state against the model
void check_after_reset(Harness& t, const Fuses& f, const char* what, uint32_t irq_enable = 0) {
  t.wait_until([&] { return !t.in_reset(); }, 64);
  t.wait_quiet(100'000);
  const uint64_t load_time = t.load_done_cycle() - t.release_cycle();
  t.check(t.load_done_cycle() > t.release_cycle() && load_time <= kLoadBudget,
          "%s: load_done_o %llu cycles after the release, budget %llu", what,
          (unsigned long long)load_time, (unsigned long long)kLoadBudget);

  const Timing r = t.reset_timing();
  const struct {
    uint32_t    addr;
    uint32_t    value;
    const char* name;
  } regs[] = {
      {reg::ID, CM_FUSE_ID_VALUE, "ID"},
      {reg::CMD, 0, "CMD"},
      {reg::IRQ_ENABLE, irq_enable, "IRQ_ENABLE"},
      {reg::LAST_LEN, CM_FUSE_LAST_LEN_RESET, "LAST_LEN"},
      {reg::PULSES, CM_FUSE_PULSES_RESET, "PULSES"},
      {reg::T_READ, r.t_read, "T_READ"},
      {reg::T_PULSE, r.t_pulse, "T_PULSE"},
      {reg::T_PGM, r.t_setup | r.t_hold << 16, "T_PGM"},
      {reg::T_LIMIT, r.pulse_limit, "T_LIMIT"},
      {reg::RAW_ADDR, CM_FUSE_RAW_ADDR_RESET, "RAW_ADDR"},
      {reg::RAW_DATA, CM_FUSE_RAW_DATA_RESET, "RAW_DATA"},
      // One good session loaded
      {reg::STATUS, CM_FUSE_STATUS_LOAD_DONE_MASK | CM_FUSE_STATUS_LOAD_OK_MASK, "STATUS"},
      {reg::ERROR, 0, "ERROR"},
      {reg::IRQ_STATUS, reg::IRQ_LOAD_END, "IRQ_STATUS"},
      {reg::APPEND, uint32_t(f.bits.size()), "APPEND"},
      {reg::COUNT, 1u | uint32_t(f.records.size()) << 8, "COUNT"},
  };
  for (const auto& g : regs) {
    const uint32_t v = t.rd(g.addr);
    t.check(v == g.value, "%s: %s 0x%08x, expected 0x%08x", what, g.name, v, g.value);
  }

  // Fused entries back, valid and clean, unless a signature held through the
  // reset was taken after the load
  for (const Record& rec : f.records) {
    bool captured = false;
    for (const SigTransfer& s : t.sig_log())
      captured |= s.cycle >= t.release_cycle() && int(s.mem) == rec.mem;
    if (captured) continue;
    const uint32_t lo = t.rd(reg::image_lo(unsigned(rec.mem)));
    const uint32_t hi = t.rd(reg::image_hi(unsigned(rec.mem)));
    const uint32_t want_hi = uint32_t(rec.value >> 32) | CM_FUSE_IMAGE_HI_VALID_MASK;
    t.check(lo == uint32_t(rec.value) && hi == want_hi,
            "%s: image entry %d %08x %08x, fused %08x %08x", what, rec.mem, hi, lo, want_hi,
            uint32_t(rec.value));
  }
  t.check_state(what);
}

// Image accesses are tried until one reaches the phase, each with a
// DISTRIBUTE, signatures or both to add wait states
void run_drop(Harness& t, const DropCase& c, const Fuses& f, std::mt19937_64& rng, const std::string& what,
              bool& reached) {
  power_up_over(t, f);
  move_off_reset(t, rng);
  t.apb_reset_by_pin(true);

  unsigned id = 0;
  auto in_phase = [&](Harness& x, unsigned phase) {
    if (x.apb_current() != int(id)) return false;
    return phase == 0 ? !x.apb_in_access() : x.apb_in_access() && x.apb_access_cycles() + 1 == phase;
  };
  // Phase of the next cycle, as seen after an edge
  auto next_phase = [&](Harness& x, unsigned phase) {
    if (x.apb_current() != int(id)) return false;
    return phase == 1 ? !x.apb_in_access() : x.apb_in_access() && x.apb_access_cycles() + 1 == phase;
  };

  const unsigned tries = c.access.image ? 64 : 1;
  uint64_t fall = 0;
  bool fall_seen = false;
  t.on_sample = [&fall_seen](Harness& x) {
    if (x.rst_pin() || fall_seen) return;
    fall_seen = true;
    x.note("pready_o %d in the cycle of the fall", int(x.pready()));
  };
  for (unsigned n = 0; n < tries && !reached; ++n) {
    if (n > 0) t.wait_quiet(20'000);

    // Image port traffic
    const unsigned traffic = c.access.image ? unsigned(rng() % 4) : 0;
    if (traffic & 1) t.wr(reg::CMD, reg::CMD_DISTRIBUTE);
    if (traffic & 2) {
      const std::vector<unsigned> mems = present_mems(t.table());
      const unsigned extra = unsigned(rng() % 4);
      t.sig_push((c.access.addr - reg::image_lo(0)) / 8, SigStatus::REPAIRED, full_repair(rng), extra);
      for (unsigned k = 0; k < extra; ++k)
        t.sig_push(mems[rng() % mems.size()], SigStatus::REPAIRED, full_repair(rng));
    }

    id = t.apb_post_now(c.access.write, c.access.addr, uint32_t(rng()));
    if (c.between) {
      t.pin_low_when(
          [&](Harness& x) {
            reached = in_phase(x, c.phase);
            return reached;
          },
          c.low);
      while (!t.pin_fall().fired && !t.apb_result(id).done) t.cycle();
      if (!reached) t.pin_low_when(nullptr, 2);
      fall = t.pin_fall().cycle;
    } else {
      // The pin falls as the cycle of the phase starts
      if (c.phase > 0)
        while (!t.apb_result(id).done && !next_phase(t, c.phase)) t.cycle();
      if (t.apb_result(id).done) continue;
      reached = true;
      fall    = t.now();
      t.pin_low(c.low);
      t.cycle();
    }
  }
  t.on_sample = nullptr;
  if (!reached) return;

  const ApbResult r = t.apb_result(id);
  t.check(r.done && r.reset_seen && r.end_cycle == fall, "%s: transfer not dropped in the cycle of the fall",
          what.c_str());
  if (c.between) {
    const PortSnapshot& before = t.pin_fall().before;
    const PortSnapshot& after  = t.pin_fall().after;
    const std::string changed  = before.handshake_changes(after);
    t.check(changed.empty(), "%s: handshake outputs changed when rst_ni fell: %s", what.c_str(),
            changed.c_str());
    t.check(!after.read && !after.pulse && !after.pgm_en, "%s: macro outputs after rst_ni fell: %s",
            what.c_str(), after.describe().c_str());
  }
  check_after_reset(t, f, what.c_str());
}

}  // namespace

// The master shares rst_ni with the block and leaves its transfer in the
// cycle the pin falls, at the start of the cycle or between edges, in every
// phase of register and image window accesses. The block's register port is
// still out of reset for one or two edges, so it sees the transfer end
// without PREADY. Each case runs on its own bench, powered up over one data
// session with its registers moved off their reset values.
CM_TEST(apb_master_reset_drops, kShort, 400'000) {
  Fuses f;
  f.records = random_records(h, 4, true);
  f.bits    = session_of(h.table(), f.records);
  const std::vector<unsigned> mems = present_mems(h.table());
  const unsigned m = mems[h.rand(mems.size())];

  const Access accesses[] = {
      {"write of T_READ", true, false, reg::T_READ},
      {"read of T_READ", false, false, reg::T_READ},
      {"write of STATUS", true, false, reg::STATUS},
      {"read of STATUS", false, false, reg::STATUS},
      {"read of IMAGE_LO", false, true, reg::image_lo(m)},
      {"write of IMAGE_HI", true, true, reg::image_hi(m)},
  };
  uint64_t salt = 0;
  for (const Access& a : accesses) {
    for (const bool between : {false, true}) {
      // Register accesses have exactly one wait state, image accesses 1 to 6
      const unsigned last = a.image ? 7 : 2;
      unsigned reached_last = 0;
      for (unsigned phase = 0; phase <= last; ++phase) {
        const DropCase c{a, phase, between, 2 + unsigned(h.rand(3))};
        char what[160];
        std::snprintf(what, sizeof what, "%s, rst_ni falls %s the %s, low %u cycles", a.name,
                      between ? "between edges in" : "at the start of", phase_text(phase).c_str(), c.low);
        bool reached = false;
        on_fresh_bench(h, ++salt, what, [&](Harness& t) { run_drop(t, c, f, h.rng(), what, reached); });
        if (!reached) {
          h.check(phase > 2, "%s: the %s was never reached", a.name, phase_text(phase).c_str());
          break;
        }
        reached_last = phase;
      }
      h.measure("%s, fall %s: up to the %s", a.name, between ? "between edges" : "at a cycle start",
                phase_text(reached_last).c_str());
    }
  }

  // A transfer set up in the cycle rst_ni rises, or in the next, is in its
  // access phase when the internal reset releases, so it is a new transfer
  // from there. The load runs from that cycle, so a timing register write is
  // refused and STATUS shows the load.
  const Timing reset = h.reset_timing();
  const struct {
    Access   access;
    unsigned after;   // cycles from the rise to the setup cycle
    uint32_t data;
    bool     err;
    uint32_t rdata;
  } rise[] = {
      {{"write of IRQ_ENABLE", true, false, reg::IRQ_ENABLE}, 0, 0x5, false, 0},
      {{"read of T_READ", false, false, reg::T_READ}, 0, 0, false, reset.t_read},
      {{"write of T_READ", true, false, reg::T_READ}, 0, reset.t_read + 3, true, 0},
      {{"read of STATUS", false, false, reg::STATUS}, 0, 0, false, CM_FUSE_SEQ_LOAD},
      {{"read of ID", false, false, reg::ID}, 1, 0, false, CM_FUSE_ID_VALUE},
  };
  for (const auto& v : rise) {
    const unsigned low = 2 + unsigned(h.rand(3));
    char what[160];
    std::snprintf(what, sizeof what, "%s set up %s rst_ni rises, low %u cycles", v.access.name,
                  v.after ? "in the cycle after" : "in the cycle", low);
    on_fresh_bench(h, ++salt, what, [&](Harness& t) {
      power_up_over(t, f);
      move_off_reset(t, h.rng());
      t.apb_reset_by_pin(true);

      const uint64_t fall  = t.now();
      const uint64_t setup = fall + low + v.after;
      t.pin_low(low);
      while (t.now() < setup) t.cycle();
      const unsigned id = t.apb_post_now(v.access.write, v.access.addr, v.data);
      t.apb_wait(id);

      const ApbResult r = t.apb_result(id);
      t.check(r.setup_cycle == setup, "%s: setup in cycle %llu, expected %llu", what,
              (unsigned long long)r.setup_cycle, (unsigned long long)setup);
      t.check(r.done && r.err == v.err && r.end_cycle == t.release_cycle() + 1,
              "%s: ended in cycle %llu with PSLVERR %d, expected cycle %llu (release %llu) with PSLVERR %d", what,
              (unsigned long long)r.end_cycle, int(r.err), (unsigned long long)(t.release_cycle() + 1),
              (unsigned long long)t.release_cycle(), int(v.err));
      if (!v.access.write)
        t.check(r.rdata == v.rdata, "%s: read 0x%08x, expected 0x%08x", what, r.rdata, v.rdata);
      check_after_reset(t, f, what, v.access.addr == reg::IRQ_ENABLE ? v.data : 0);
    });
  }
}
