// =============================================================================
// tests_fuse_regs.cpp : register access rules, timing, interrupts, raw read
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "cm_fuse_harness.h"

using namespace cm::fuse;

namespace {

void start_with_sessions(Harness& h, unsigned sessions) {
  int at = 0;
  for (unsigned s = 0; s < sessions; ++s)
    at = preload(h, session_of(h.table(), random_records(h, 10, true)), at);
  h.power_up();
  h.wait_quiet(100'000);
}

// Every valid entry went out after a cycle with its image value last
void check_all_sent(Harness& h, uint64_t from, const char* where) {
  for (int m = 0; m < kNumMems; ++m) {
    if (!h.model().entry(m).valid) continue;
    const RepTransfer* last = nullptr;
    for (const RepTransfer& t : h.rep_log())
      if (t.cycle >= from && int(t.mem) == m) last = &t;
    h.check(last && last->value == h.model().entry(m).value, "%s: memory %d not sent again", where, m);
  }
}

uint32_t timing_reg(const Timing& t, uint32_t addr) {
  switch (addr) {
    case reg::T_READ:  return t.t_read;
    case reg::T_PULSE: return t.t_pulse;
    case reg::T_PGM:   return t.t_setup | (t.t_hold << 16);
    default:           return t.pulse_limit;
  }
}

}  // namespace

// =============================================================================
// Access rules of the register port
// =============================================================================
CM_TEST(regs_access, kAll, 100'000) {
  start_with_sessions(h, 3);
  h.check_state("after the load");

  // Identifier at every byte address of its word; CMD reads as zero
  for (uint32_t a = 0; a < 4; ++a) h.expect_eq(h.rd(reg::ID | a), CM_FUSE_ID_VALUE, "ID");
  h.expect_eq(h.rd(reg::CMD), 0, "CMD read");

  // Reset values and writable bits of the read-write registers
  const Timing t0 = h.reset_timing();
  const uint32_t rw[] = {reg::T_READ, reg::T_PULSE, reg::T_PGM, reg::T_LIMIT};
  const uint32_t mask[] = {0xffu, 0xffffu, 0xffffffffu, 0xfu};
  for (int i = 0; i < 4; ++i) {
    h.expect_eq(h.rd(rw[i]), timing_reg(t0, rw[i]), "timing register reset value");
    h.wr(rw[i], 0xffffffffu);
    h.expect_eq(h.rd(rw[i]), mask[i], "timing register writable bits");
    h.wr(rw[i], timing_reg(t0, rw[i]));
  }
  h.expect_eq(h.rd(reg::IRQ_ENABLE), 0, "IRQ_ENABLE reset value");
  h.wr(reg::IRQ_ENABLE, 0xffffffffu);
  h.expect_eq(h.rd(reg::IRQ_ENABLE), 0xf, "IRQ_ENABLE writable bits");
  h.expect_eq(h.rd(reg::RAW_ADDR), 0, "RAW_ADDR reset value");
  h.wr(reg::RAW_ADDR, 0xffffffffu);
  h.expect_eq(h.rd(reg::RAW_ADDR), 0x1ff, "RAW_ADDR writable bits");

  // Write strobes per byte, and address bits 1:0 ignored
  h.wr(reg::T_PGM, 0x11223344u, 0x5);
  h.expect_eq(h.rd(reg::T_PGM), (timing_reg(t0, reg::T_PGM) & 0xff00ff00u) | 0x00220044u, "T_PGM strobes");
  h.wr(reg::T_PGM, timing_reg(t0, reg::T_PGM));
  h.wr(reg::IRQ_ENABLE, 0, 0);
  h.expect_eq(h.rd(reg::IRQ_ENABLE), 0xf, "IRQ_ENABLE with no strobe");
  h.wr(reg::IRQ_ENABLE | 2, 0x5);
  h.expect_eq(h.rd(reg::IRQ_ENABLE | 1), 0x5, "IRQ_ENABLE through address bits 1:0");
  h.wr(reg::IRQ_ENABLE, 0);
  h.wr(reg::RAW_ADDR, 0);

  // Unmapped addresses
  for (uint32_t a : {0x040u, 0x044u, 0x0fcu, 0x200u, 0x204u, 0x7fcu, 0xffcu}) {
    h.rd_err(a, "unmapped");
    h.wr_err(a, 0xffffffffu, "unmapped");
  }

  // Read-only registers keep their contents
  for (uint32_t a : {reg::ID, reg::STATUS, reg::APPEND, reg::LAST_LEN, reg::COUNT, reg::PULSES,
                     reg::RAW_DATA})
    h.wr_err(a, 0xffffffffu, "read-only");

  // More than one sequence command: refused, nothing starts, no distribution
  const size_t sent = h.rep_log().size();
  const long reads  = h.read_rises();
  for (uint32_t c : {reg::CMD_LOAD | reg::CMD_PROGRAM, reg::CMD_LOAD | reg::CMD_RAW_READ,
                     reg::CMD_PROGRAM | reg::CMD_RAW_READ,
                     reg::CMD_LOAD | reg::CMD_PROGRAM | reg::CMD_RAW_READ | reg::CMD_DISTRIBUTE})
    h.wr_err(reg::CMD, c, "two sequence commands");
  h.cycle(20);
  h.check(h.rep_log().size() == sent && h.read_rises() == reads, "a refused command had an effect");
  h.check_state("after the refused accesses");

  // IMAGE_HI ignores its strobes and its flag bits
  const unsigned m = present_mems(h.table())[1];
  const uint64_t v = h.table().canonical(int(m), full_repair(h.rng()));
  h.wr(reg::image_lo(m), uint32_t(v));
  h.wr(reg::image_hi(m), uint32_t(v >> 32) | 0x70000u, 0x0);
  h.wait_quiet(20'000);
  h.check(h.model().entry(int(m)).value == v, "model: IMAGE_HI write taken");
  h.check_state("IMAGE_HI write with no strobe");

  // IMAGE_LO strobes per byte into the staging register
  h.wr(reg::image_lo(m), 0xffffffffu);
  h.wr(reg::image_lo(m), 0x0u, 0x6);
  h.wr(reg::image_hi(m), 0x0u);
  h.wait_quiet(20'000);
  h.check_state("IMAGE_LO strobes");

  // Commands and timing writes while a load runs: BUSY and PSLVERR
  h.wr(reg::CMD, reg::CMD_LOAD);
  h.wr_err(reg::CMD, reg::CMD_LOAD, "LOAD during a load");
  h.wr_err(reg::CMD, reg::CMD_PROGRAM, "PROGRAM during a load");
  h.wr_err(reg::CMD, reg::CMD_RAW_READ, "RAW_READ during a load");
  h.wr_err(reg::T_READ, 9, "timing write during a load");
  h.wr_err(reg::T_LIMIT, 1, "timing write during a load");
  h.wr_err(reg::image_hi(m), 0x1234u, "image write during a load");
  h.wr(reg::CMD, reg::CMD_DISTRIBUTE);
  h.wr(reg::CMD, reg::CMD_ABORT);
  h.wait_quiet(100'000);
  h.check(h.expected_error() & kErrBusy, "BUSY expected");
  h.check_state("commands during a load");
}

// =============================================================================
// Timing registers and counters
// =============================================================================
CM_TEST(regs_timing, kShort, 100'000) {
  start_with_sessions(h, 2);

  // Strobe widths of 1 (zero acts as 1) and 9 for the next loads
  for (uint32_t tr : {0u, 9u, 1u}) {
    h.wr(reg::T_READ, tr);
    h.wr(reg::CMD, reg::CMD_LOAD);
    h.wait_quiet(200'000);
    h.check_state("load with a new strobe width");
  }

  // Pulse widths, setup and hold for the next PROGRAMs
  struct Pgm {
    uint32_t pulse, setup, hold;
  };
  for (const Pgm& p : {Pgm{3, 0, 0}, Pgm{0, 1, 1}, Pgm{5, 20, 30}, Pgm{12, 7, 0}}) {
    h.wr(reg::T_PULSE, p.pulse);
    h.wr(reg::T_PGM, p.setup | (p.hold << 16));
    for (const Record& r : random_records(h, 2, true)) h.capture(unsigned(r.mem), SigStatus::REPAIRED, r.value);
    h.wait_quiet(20'000);
    h.program();
    h.wait_quiet(20'000);
    h.check_state("PROGRAM with new timing");
  }
  h.reload("load after the timing changes");

  // The unrepairable count saturates at 255
  for (unsigned i = 0; i < 262; ++i) h.sig_push(unsigned(h.rand(32)), SigStatus::UNREPAIRABLE, 0);
  h.wait_quiet(20'000);
  h.check(h.model().unrepairable() == 255, "model: count saturated");
  h.check_state("unrepairable count saturated");
}

// =============================================================================
// Error causes, interrupt status and the interrupt pin
// =============================================================================
CM_TEST(regs_irq, kShort, 100'000) {
  start_with_sessions(h, 1);
  h.check_state("after the load");

  for (uint32_t en = 0; en < 16; en += 5) {
    h.wr(reg::IRQ_ENABLE, en);
    h.wr(reg::IRQ_STATUS, 0xf);
    h.expect_irq_clear(0xf);

    // Each event: load end, program end, raw end and an error
    h.wr(reg::CMD, reg::CMD_LOAD);
    h.wait_quiet(100'000);
    h.check_state("load end");
    h.wr(reg::CMD, reg::CMD_PROGRAM);
    h.wait_program(h.program_bound());
    h.wait_quiet(20'000);
    h.check_state("program end");
    h.wr(reg::CMD, reg::CMD_RAW_READ);
    h.wait_quiet(20'000);
    h.check_state("raw read end");
    h.capture(2, SigStatus::UNREPAIRABLE, 0);
    h.wait_quiet(20'000);
    h.check_state("error");

    // Write one to clear, bit by bit
    for (uint32_t b = 1; b < 16; b <<= 1) {
      h.wr(reg::IRQ_STATUS, b);
      h.check_state("IRQ_STATUS bit cleared");
    }
    h.wr(reg::ERROR, kErrUnrepairable);
    h.check_state("ERROR bit cleared");
  }
}

// A bit set at the edge of its write-one-to-clear stays set. The set edge is
// seen on irq_o, which follows IRQ_STATUS; the clear takes effect at the edge
// that ends the write's first access cycle.
CM_TEST(regs_w1c_same_cycle, kShort, 100'000) {
  start_with_sessions(h, 1);
  h.wr(reg::T_READ, 20);
  h.apb_gap(0, 0);
  for (int kind = 0; kind < 3; ++kind) {
    const uint32_t irq_bit = kind == 0 ? reg::IRQ_RAW_END : reg::IRQ_ERROR;
    h.wr(reg::IRQ_ENABLE, irq_bit);
    for (int offset = 0; offset < 14; ++offset) {
      h.wr(reg::IRQ_STATUS, 0xf);
      h.wr(reg::ERROR, kErrMask);
      h.expect_irq_clear(0xf);
      h.clear_error_expectation(kErrMask);
      // Event, then the clear posted some cycles later
      uint64_t post;
      if (kind == 0) {
        const ApbResult r = h.apb_write(reg::CMD, reg::CMD_RAW_READ);
        post = r.end_cycle + 16 + uint64_t(offset);
      } else {
        h.sig_push(3, SigStatus::UNREPAIRABLE, 0, 8);
        post = h.now() + 4 + uint64_t(offset);
      }
      while (h.now() < post) h.cycle();
      const uint32_t clear = kind == 2 ? kErrUnrepairable : irq_bit;
      const unsigned id = h.apb_post_now(true, kind == 2 ? reg::ERROR : reg::IRQ_STATUS, clear);
      uint64_t rise = 0;
      h.wait_until([&] { if (!rise && h.irq()) rise = h.now(); return h.apb_result(id).done && rise; }, 400);
      h.cycle(2);
      if (!h.check(rise != 0, "kind %d offset %d: irq_o never rose", kind, offset)) continue;
      const uint64_t set_edge   = rise - 1;
      const uint64_t clear_edge = h.apb_result(id).end_cycle - 1;
      const bool stays          = clear_edge <= set_edge;
      const uint32_t seen = h.rd(kind == 2 ? reg::ERROR : reg::IRQ_STATUS) & clear;
      h.check((seen != 0) == stays, "kind %d: set at edge %llu, cleared at edge %llu, bit %s", kind,
              (unsigned long long)set_edge, (unsigned long long)clear_edge, seen ? "set" : "clear");
      if (seen && kind == 2) h.expect_error_set(clear);
      if (seen && kind != 2) h.expect_irq_set(clear);
      h.wait_quiet(20'000);
      h.check_state("write one to clear meeting its event");
    }
  }
  h.apb_gap(0, 2);
}

// =============================================================================
// Raw read
// =============================================================================
CM_TEST(raw_read, kShort, 100'000) {
  const Bits s = session_of(h.table(), random_records(h, 6, true));
  preload(h, s, 0);
  // A weak fuse after one pulse reads 1 normally and 0 at a margin read
  const int weak = int(s.size()) + 11;
  h.cells().set_weak(weak, 3);
  h.cells().pulse(weak);
  h.power_up();
  h.wait_quiet(50'000);

  h.wr(reg::T_READ, 30);
  for (uint32_t margin = 0; margin < 2; ++margin) {
    h.wr(reg::RAW_ADDR, uint32_t(weak / kWordW) | (margin << 8));
    const long reads = h.read_rises();
    h.wr(reg::CMD, reg::CMD_RAW_READ);
    h.expect_eq(reg::st_seq(h.rd(reg::STATUS)), unsigned(Seq::RAW), "STATUS.SEQ during the raw read");
    h.wait_quiet(20'000);
    h.check_state(margin ? "margin raw read" : "normal raw read");
    h.check(h.read_rises() == reads + 1 && !h.macro().read_log().empty() &&
                h.macro().read_log().back().margin == bool(margin),
            "raw read: one strobe with margin %u expected", margin);
  }
  h.wr(reg::T_READ, h.reset_timing().t_read);
  for (uint32_t w = 0; w < uint32_t(kChipArray / kWordW); w += 1 + uint32_t(h.rand(9))) {
    h.wr(reg::RAW_ADDR, w);
    h.wr(reg::CMD, reg::CMD_RAW_READ);
    h.wait_quiet(20'000);
    h.expect_eq(h.rd(reg::RAW_DATA), h.cells().read_word(int(w), false), "RAW_DATA");
  }
  h.check_state("raw reads");
}

// =============================================================================
// DISTRIBUTE and dist_req_i
// =============================================================================
CM_TEST(distribute, kShort, 100'000) {
  start_with_sessions(h, 3);

  // DISTRIBUTE and a request edge send every valid entry again
  uint64_t from = h.now();
  h.wr(reg::CMD, reg::CMD_DISTRIBUTE);
  h.wait_quiet(50'000);
  check_all_sent(h, from, "DISTRIBUTE");
  from = h.now();
  h.set_dist_req(true);
  h.cycle(3);
  h.set_dist_req(false);
  h.wait_quiet(50'000);
  check_all_sent(h, from, "dist_req_i");
  h.check_state("after the requests");

  // Requests during a stalled distribution lose nothing
  h.rep_force(0);
  h.wr(reg::CMD, reg::CMD_DISTRIBUTE);
  h.cycle(30);
  h.rep_pattern(30, 10, 5, 40);
  h.cycle(60);
  from = h.now();
  h.wr(reg::CMD, reg::CMD_DISTRIBUTE);
  h.cycle(20);
  h.set_dist_req(true);
  h.cycle(2);
  h.set_dist_req(false);
  h.cycle(2);
  h.set_dist_req(true);
  h.cycle(4);
  h.set_dist_req(false);
  h.rep_pattern(100);
  h.wait_quiet(100'000);
  check_all_sent(h, from, "requests during a distribution");
  h.check_state("requests during a distribution");

  // Requests during a load act when its read passes end
  h.wr(reg::CMD, reg::CMD_LOAD);
  from = h.now();
  h.wr(reg::CMD, reg::CMD_DISTRIBUTE);
  h.set_dist_req(true);
  h.cycle(3);
  h.set_dist_req(false);
  h.wait_quiet(100'000);
  check_all_sent(h, from, "requests during a load");
  h.check_state("requests during a load");

  // A request held high through a reset is seen once after it
  h.set_dist_req(true);
  h.pin_low(4);
  h.cycle(1);
  h.wait_until([&] { return !h.in_reset(); }, 100);
  from = h.now();
  h.wait_quiet(100'000);
  h.set_dist_req(false);
  h.cycle(4);
  h.wait_quiet(100'000);
  check_all_sent(h, from, "request held through a reset");
  h.check_state("request held through a reset");
}

// =============================================================================
// APB transfers that meet a reset
// =============================================================================
CM_TEST(apb_through_reset, kShort, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);

  // A transfer that the internal reset meets in its access phase is never
  // completed; a master reset with the block then drops it
  unsigned id = h.apb_post_now(true, reg::IRQ_ENABLE, 0x3);
  h.pin_low_when([id](Harness& x) { return x.apb_current() == int(id) && !x.apb_in_access(); }, 3);
  h.cycle(4);
  h.check(h.apb_result(id).done && h.apb_result(id).reset_seen, "transfer not dropped at the reset");
  h.wait_until([&] { return !h.in_reset(); }, 100);
  h.wait_quiet(20'000);
  h.expect_eq(h.rd(reg::IRQ_ENABLE), 0, "IRQ_ENABLE after a write cut by the reset");

  // A master that holds PSEL and PENABLE through the reset, set up in the
  // cycle rst_ni falls, makes a new transfer from the release, with one wait
  // state counted from there
  h.apb_hold_through_reset(true);
  for (int i = 0; i < 2; ++i) {
    id = i == 0 ? h.apb_post_now(true, reg::IRQ_ENABLE, 0x5) : h.apb_post_now(false, reg::ID);
    h.pin_low(2 + unsigned(h.rand(3)));
    h.apb_wait(id);
    const ApbResult r = h.apb_result(id);
    h.check(r.reset_seen && !r.err, "transfer held through the reset ended with PSLVERR");
    h.check(r.end_cycle == h.release_cycle() + 1, "transfer held through the reset ended in cycle %llu, "
            "release in %llu", (unsigned long long)r.end_cycle, (unsigned long long)h.release_cycle());
    if (i == 1) h.expect_eq(r.rdata, CM_FUSE_ID_VALUE, "ID read held through the reset");
    h.wait_quiet(20'000);
    // The next reset clears IRQ_ENABLE again, so the write is read back here
    if (i == 0) h.expect_eq(h.rd(reg::IRQ_ENABLE), 5, "IRQ_ENABLE written through the reset");
  }

  // A command held through the reset meets the power-up load, which runs from
  // the first cycle after the release, so it is refused with BUSY
  id = h.apb_post_now(true, reg::CMD, reg::CMD_RAW_READ);
  h.pin_low(2 + unsigned(h.rand(3)));
  h.apb_wait(id);
  const ApbResult cmd = h.apb_result(id);
  h.check(cmd.reset_seen && cmd.err, "RAW_READ held through the reset was not refused by the power-up load");
  h.check(cmd.end_cycle == h.release_cycle() + 1, "RAW_READ held through the reset ended in cycle %llu, "
          "release in %llu", (unsigned long long)cmd.end_cycle, (unsigned long long)h.release_cycle());
  h.wait_quiet(20'000);
  h.check(h.expected_error() & kErrBusy, "BUSY expected after the refused RAW_READ");
  h.check_state("after a command held through the reset");
  h.apb_hold_through_reset(false);
  h.check_state("after the transfers held through resets");
}
