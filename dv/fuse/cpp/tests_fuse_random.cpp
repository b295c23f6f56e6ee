// =============================================================================
// tests_fuse_random.cpp : random traffic with resets and aborts, known outputs
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "cm_fuse_harness.h"

using namespace cm::fuse;

namespace {

unsigned any_mem(Harness& h) {
  const std::vector<unsigned> m = present_mems(h.table());
  return m[h.rand(m.size())];
}

SigStatus any_status(Harness& h) {
  const unsigned r = unsigned(h.rand(20));
  return r < 14 ? SigStatus::REPAIRED : r < 16 ? SigStatus::UNREPAIRABLE : r < 18 ? SigStatus::PASS
                                                                                   : SigStatus::UNTESTED;
}

// Weak and dead fuses among the ones of the session PROGRAM would write
void damage_next_session(Harness& h) {
  const Bits s = session_of(h.table(), h.model().dirty_records());
  const int at = h.model().append();
  if (at + int(s.size()) > kChipArray) return;
  for (int k = int(h.rand(3)); k > 0; --k) {
    const int b = int(h.rand(s.size()));
    if (!s[size_t(b)]) continue;
    const unsigned kind = unsigned(h.rand(10));
    if (kind < 6)
      h.cells().set_weak(at + b, 2 + int(h.rand(3)));
    else if (kind < 7)
      h.cells().set_dead(at + b);
    else
      h.cells().set_stray(at + int(h.rand(s.size())));
  }
}

void random_program(Harness& h) {
  if (h.chance(40)) damage_next_session(h);
  h.wr(reg::CMD, reg::CMD_PROGRAM);
  const unsigned twist = unsigned(h.rand(10));
  if (twist < 2) {
    // ABORT inside a pulse
    const long n = 1 + long(h.rand(40));
    if (h.wait_until([&] { return h.pulses_since_program() >= n && h.pulse_pin(); }, 200'000) &&
        h.program_running())
      h.wr(reg::CMD, reg::CMD_ABORT);
  } else if (twist < 3) {
    // Supply lost inside a pulse, back after the sequence
    const long n = 1 + long(h.rand(40));
    if (h.wait_until([&] { return h.pulses_since_program() >= n && h.pulse_pin(); }, 200'000)) {
      h.cycle(1);
      h.set_supply(false);
    }
  } else if (twist < 4) {
    // Reset somewhere in the sequence
    h.cycle(unsigned(h.rand(3000)));
    h.pin_low(2 + unsigned(h.rand(4)));
    h.cycle(1);
    h.wait_until([&] { return !h.in_reset(); }, 100);
    return;
  }
  h.wait_program(h.program_bound());
  h.set_supply(true);
}

void random_step(Harness& h) {
  switch (h.rand(12)) {
    case 0:
    case 1:
    case 2: {
      h.sig_delays(0, unsigned(h.rand(6)));
      for (int k = 1 + int(h.rand(8)); k > 0; --k)
        h.sig_push(any_mem(h), any_status(h), random_repair(h.rng()), unsigned(h.rand(4)));
      break;
    }
    case 3: {
      const unsigned m = unsigned(h.rand(32));
      h.apb_write(reg::image_lo(m), uint32_t(h.rng()()));
      h.apb_write(reg::image_hi(m), uint32_t(h.rng()()));
      break;
    }
    case 4:
      if (h.chance(50)) {
        h.wr(reg::CMD, reg::CMD_DISTRIBUTE);
      } else {
        h.set_dist_req(true);
        h.cycle(2 + unsigned(h.rand(4)));
        h.set_dist_req(false);
        h.cycle(2);
      }
      break;
    case 5:
      h.wait_quiet(200'000);
      h.wr(reg::CMD, reg::CMD_LOAD);
      break;
    case 6:
    case 7:
      h.wait_quiet(200'000);
      random_program(h);
      break;
    case 8:
      h.cycle(unsigned(h.rand(400)));
      h.pin_low(2 + unsigned(h.rand(5)));
      h.cycle(1);
      h.wait_until([&] { return !h.in_reset(); }, 100);
      break;
    case 9:
      h.wait_quiet(200'000);
      h.wr(reg::RAW_ADDR, uint32_t(h.rand(512)));
      h.wr(reg::CMD, reg::CMD_RAW_READ);
      break;
    case 10:
      h.rep_pattern(unsigned(20 + h.rand(81)), unsigned(h.rand(8)), 1, unsigned(1 + h.rand(150)));
      break;
    default:
      h.cycle(unsigned(h.rand(200)));
      break;
  }
}

// Sequence shared by both runs of the known-output test
void known_scenario(Harness& h) {
  int at = 0;
  for (int s = 0; s < 3; ++s) at = preload(h, session_of(h.table(), random_records(h, 6, true)), at);
  h.rep_pattern(70, 5, 2, 20);
  h.power_up(3);
  h.wait_quiet(100'000);
  for (int i = 0; i < 6; ++i) h.sig_push(any_mem(h), SigStatus::REPAIRED, full_repair(h.rng()));
  h.wait_quiet(100'000);
  h.rd(reg::STATUS);
  h.program();
  h.wait_quiet(100'000);
  h.check_state("known-output run");
  h.pin_low(2);
  h.cycle(3);
  h.wait_until([&] { return !h.in_reset(); }, 100);
  h.wait_quiet(100'000);
  h.check_state("known-output run after the reset");
}

}  // namespace

// =============================================================================
// Random traffic against the model
// =============================================================================
CM_TEST(random_traffic, kShort, 3'000'000) {
  for (unsigned round = 0; round < 3; ++round) {
    h.cells() = FuseCells(kChipArray);
    int at = 0;
    for (int s = int(h.rand(4)); s > 0; --s)
      at = preload(h, session_of(h.table(), random_records(h, 1 + unsigned(h.rand(12)))), at);
    if (h.chance(30)) h.cells().set_stray(at + int(h.rand(64)));
    h.rep_pattern(unsigned(50 + h.rand(51)), unsigned(h.rand(5)), 1, 60);
    h.power_up(2 + unsigned(h.rand(5)));
    for (unsigned step = 0; step < 40; ++step) {
      random_step(h);
      if (h.model().append() > 1800) break;
      if (step % 5 == 4) {
        h.wait_quiet(400'000);
        h.check_state("random traffic");
      }
    }
    h.rep_pattern(100);
    h.wait_quiet(400'000);
    h.check_state("end of the random round");
    h.reload("load at the end of the random round");
  }
}

// =============================================================================
// Outputs known after reset: two random initial states, one trace
// =============================================================================
CM_TEST(outputs_known, kFast | kTable, 100'000) {
  h.trace_outputs = true;
  known_scenario(h);
  std::unique_ptr<Harness> g = h.twin(1);
  g->trace_outputs = true;
  known_scenario(*g);
  h.check(g->errors() == 0, "second run: %s", g->errors() ? g->messages().front().c_str() : "");

  static const char* const names[] = {"prdata_o",  "pready_o",    "pslverr_o",     "irq_o",
                                      "sig_ready_o", "rep_valid_o", "rep_mem_o",   "rep_repair_o",
                                      "load_done_o", "load_ok_o",   "fuse_addr_o", "fuse_read_o",
                                      "fuse_margin_o", "fuse_pgm_en_o", "fuse_pulse_o"};
  const auto& a = h.trace();
  const auto& b = g->trace();
  h.check(!a.empty() && a.size() == b.size(), "traces of %zu and %zu cycles", a.size(), b.size());
  const size_t n = std::min(a.size(), b.size());
  for (size_t c = 0; c < n; ++c) {
    if (a[c] == b[c]) continue;
    size_t f = 0;
    while (f < a[c].size() && a[c][f] == b[c][f]) ++f;
    h.error("outputs differ with another initial state %zu cycles after the first release: %s 0x%llx "
            "/ 0x%llx", c, names[f], (unsigned long long)a[c][f], (unsigned long long)b[c][f]);
    break;
  }
}
