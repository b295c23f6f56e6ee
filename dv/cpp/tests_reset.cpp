// =============================================================================
// tests_reset.cpp : reset, fuse port and functional repair tests
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "../../sw/cm_mbist_regs.h"
#include "Vcm_tb_top.h"
#include "cm_harness.h"

using namespace cm;

namespace {

// =============================================================================
// Helpers
// =============================================================================
// Polls STATUS until the run is in phase ph of memory mem; false when the
// run ends first
bool wait_phase(Harness& h, unsigned mem, Phase ph, uint64_t max_cycles) {
  const uint64_t limit = h.now() + max_cycles;
  while (h.now() < limit) {
    const uint32_t s = h.rd(reg::STATUS);
    if (reg::st_phase(s) == unsigned(ph) && reg::st_cur_mem(s) == mem) return true;
    if (!(s & reg::ST_BUSY) && h.now() > 64) return false;
  }
  return false;
}

// Cycle in which the internal reset releases after the input rises in the
// low phase of the next cycle: two rising edges later
uint64_t release_controller_reset(Harness& h) {
  h.set_rst(true);
  const uint64_t rise = h.now();
  h.cycle(2);
  return rise + 2;
}

bool same_word_bits(const MacroModel& m, const CellRef& base, const Repair& r, const Word& d,
                    unsigned width) {
  for (unsigned io = 0; io < width; ++io) {
    CellRef c = base;
    c.bit = io + unsigned(r.io_en[0] && io >= r.io_pos[0]) + unsigned(r.io_en[1] && io >= r.io_pos[1]);
    if (m.cell(c) != get_bit(d, io)) return false;
  }
  return true;
}

// Writes d at laddr through the functional port and checks where it landed:
// spare row k when the row is repaired, else the normal row, with the IO
// shift of the expected functional repair. Reads it back.
void func_write_landing(Harness& h, unsigned mem, uint32_t laddr, const Word& d,
                        const Repair& expect, const char* when) {
  const MemCfg& c = h.mem(mem);
  const uint32_t prow = c.phys_row(c.lrow_of(laddr));
  CellRef base{-1, prow, c.phys_col(c.lcol_of(laddr)), 0};
  if (expect.row_en[0] && expect.row[0] == prow)
    base.spare_row = 0;
  else if (expect.row_en[1] && expect.row[1] == prow)
    base.spare_row = 1;
  h.func_write(mem, laddr, d);
  h.cycle(1);
  h.check(same_word_bits(h.macro(mem), base, expect, d, c.width),
          "%s: memory %u address 0x%x did not land in %s row with shift %s", when, mem, laddr,
          base.spare_row >= 0 ? "the spare" : "the normal", expect.describe().c_str());
  const Word back = h.func_read(mem, laddr);
  h.check(back == masked(d, c.width), "%s: memory %u address 0x%x read %s, wrote %s", when, mem,
          laddr, to_hex(back, c.width).c_str(), to_hex(d, c.width).c_str());
}

// Loads a repair through the fuse port and checks the bus command
void fuse_load(Harness& h, unsigned mem, const Repair& r) {
  const size_t ops = h.bus_log().size();
  const unsigned id = h.fuse_post(mem, r);
  h.check(h.wait_until([&] { return h.fuse_txn(id).done; }, 64), "fuse value not accepted");
  h.cycle(6);
  const uint64_t t = h.fuse_txn(id).accept_cycle;
  unsigned loads = 0;
  for (size_t i = ops; i < h.bus_log().size(); ++i) {
    const BusOp& op = h.bus_log()[i];
    if (op.cmd != Cmd::REPAIR) continue;
    ++loads;
    // Selection within 3 cycles, then the guard cycle, then REPAIR
    h.check(op.cycle > t && op.cycle <= t + 5, "repair load %llu cycles after the fuse transfer",
            (unsigned long long)(op.cycle - t));
    h.check(!op.sel.test_en && op.sel.mem_id == mem, "repair load with selection 0x%02x",
            op.sel.bits());
    h.check((op.data[0] & ((uint64_t{1} << kRepairW) - 1)) == r.pack(),
            "repair load data 0x%llx, expected 0x%llx", (unsigned long long)op.data[0],
            (unsigned long long)r.pack());
  }
  h.check(loads == 1, "%u repair loads for one fuse transfer", loads);
  h.check(h.collar_func_repair(mem) == r, "collar %u repair register not loaded", mem);
}

Repair repair_row_and_shift(const MemCfg& c, unsigned spare, uint32_t lrow, int pos0, int pos1) {
  Repair r;
  r.row_en[spare] = true;
  r.row[spare]    = c.phys_row(lrow);
  if (pos0 >= 0) {
    r.io_en[0]  = true;
    r.io_pos[0] = unsigned(pos0);
  }
  if (pos1 >= 0) {
    r.io_en[1]  = true;
    r.io_pos[1] = unsigned(pos1);
  }
  return r;
}

}  // namespace

// =============================================================================
// Controller reset
// =============================================================================
CM_TEST(reset_ctrl_mid_run_first_apb, kTestTable, 400000) {
  h.configure(0, (1u << 0) | (1u << 2));
  h.start_measured();
  h.check(wait_phase(h, 2, Phase::MAIN, 100000), "memory 2 main phase not reached");
  h.cycle(h.rng().below(50));
  h.check(h.bus_sel().test_en, "not in test mode before the reset");

  // Selection clears at the second rising edge after the input falls
  h.set_rst(false);
  const uint64_t fall = h.now();
  const unsigned pending = h.apb_post(false, reg::ID);
  h.cycle(1);
  h.check(h.bus_sel().test_en, "selection cleared one edge after the reset input fell");
  h.cycle(1);
  h.check(!h.bus_sel().test_en, "selection not cleared two edges after the reset input fell");
  h.check(h.now() == fall + 2, "timing slip");
  h.cycle(3);
  h.check(!h.apb_result(pending).done, "APB transfer completed in reset");

  // A transfer pending through the reset completes after it, and one
  // starting in the first cycle after it completes normally
  const uint64_t first = release_controller_reset(h);
  h.wait_apb(pending);
  h.check(h.apb_result(pending).end_cycle >= first, "transfer completed before reset ended");
  h.check(!h.apb_result(pending).err && h.apb_result(pending).rdata == reg::ID_VALUE,
          "transfer across reset: data 0x%x err %d", h.apb_result(pending).rdata,
          int(h.apb_result(pending).err));

  h.set_rst(false);
  h.cycle(4);
  const uint64_t first2 = release_controller_reset(h);
  h.check(h.now() == first2, "timing slip");
  h.apb_gap(0, 0);
  const unsigned w = h.apb_post(true, reg::PAUSE_LEN, 0x77);
  const unsigned r = h.apb_post(false, reg::PAUSE_LEN);
  h.wait_apb(r);
  h.check(h.apb_result(w).setup_cycle == first2, "first transfer did not start at the release");
  h.check(!h.apb_result(w).err && h.apb_result(w).access_cycles == 2,
          "first transfer after reset: err %d, %u access cycles", int(h.apb_result(w).err),
          h.apb_result(w).access_cycles);
  h.expect_eq(h.apb_result(r).rdata, 0x77, "PAUSE_LEN written in the first cycle after reset");

  h.expect_eq(h.rd(reg::STATUS), 0, "STATUS after reset");
  h.expect_eq(h.rd(reg::RESULT0), 0, "RESULT0 after reset");
  h.expect_eq(h.rd(reg::CTRL), reg::CTRL_RESET, "CTRL after reset");
  h.check(!h.done_pin() && !h.go_pin(), "pins after reset");

  // The controller works after the reset
  h.configure(0, 1u << 0);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(1)) != 0 && h.go_pin(), "run after reset failed");
}

CM_TEST(reset_ctrl_mid_run_first_fuse, kTestTable, 400000) {
  const MemCfg& c = h.mem(2);
  const Repair r = repair_row_and_shift(c, 1, 9, 4, -1);
  h.configure(0, 1u << 2);
  h.start_measured();
  h.check(wait_phase(h, 2, Phase::MAIN, 100000), "main phase not reached");
  h.check(!h.fuse_ready(), "fuse port ready during a run");

  h.set_rst(false);
  h.cycle(1);
  const size_t ops = h.bus_log().size();
  const unsigned id = h.fuse_post(2, r);
  h.cycle(5);
  h.check(!h.fuse_txn(id).done, "fuse value accepted in reset");
  const uint64_t first = release_controller_reset(h);
  h.cycle(6);
  h.check(h.fuse_txn(id).done && h.fuse_txn(id).accept_cycle == first,
          "fuse value accepted at %llu, reset ended at %llu",
          (unsigned long long)h.fuse_txn(id).accept_cycle, (unsigned long long)first);
  bool loaded = false;
  for (size_t i = ops; i < h.bus_log().size(); ++i) {
    const BusOp& op = h.bus_log()[i];
    if (op.cmd == Cmd::REPAIR && op.cycle <= first + 5 && !op.sel.test_en && op.sel.mem_id == 2 &&
        (op.data[0] & ((uint64_t{1} << kRepairW) - 1)) == r.pack())
      loaded = true;
  }
  h.check(loaded, "no repair load within 5 cycles of the first fuse transfer after reset");
  func_write_landing(h, 2, c.laddr_of(9, 1), h.rng().word(c.width), r, "after the fuse load");
}

CM_TEST(reset_ctrl_mid_run_first_func, kTestTable, 400000) {
  const MemCfg& c = h.mem(2);
  const Repair r = repair_row_and_shift(c, 0, 33, 0, 35);
  fuse_load(h, 2, r);
  h.configure(0, 1u << 2);
  h.start_measured();
  h.check(wait_phase(h, 2, Phase::MAIN, 100000), "main phase not reached");
  h.set_rst(false);
  h.cycle(2);
  h.check(!h.bus_sel().test_en, "selection not cleared by the reset");
  // Functional port during the controller reset, then in its first cycle after
  func_write_landing(h, 2, c.laddr_of(33, 0), h.rng().word(c.width), r, "in controller reset");
  h.set_rst(true);
  h.func_drive(2, true, c.laddr_of(33, 1), Word{0x123456789ull, 0, 0, 0});
  h.cycle(2);
  h.check(h.macro_log().size() > 0 && h.macro_log().back().write &&
              h.macro_log().back().addr == c.laddr_of(33, 1),
          "functional write in the first cycle after reset did not reach the macro");
  const Word back = h.func_read(2, c.laddr_of(33, 1));
  h.check(back == masked(Word{0x123456789ull, 0, 0, 0}, c.width), "read back %s",
          to_hex(back, c.width).c_str());
  func_write_landing(h, 2, c.laddr_of(33, 3), h.rng().word(c.width), r, "after controller reset");
}

// =============================================================================
// Collar reset
// =============================================================================
CM_TEST(reset_collar_mid_run, kTestTable, 600000) {
  const MemCfg& c2 = h.mem(2);
  const MemCfg& c0 = h.mem(0);
  const Repair r2 = repair_row_and_shift(c2, 0, 100, 7, -1);
  const Repair r0 = repair_row_and_shift(c0, 1, 200, -1, 6);
  fuse_load(h, 2, r2);
  fuse_load(h, 0, r0);

  h.configure(0, (1u << 0) | (1u << 2));
  h.start_measured();
  h.check(wait_phase(h, 2, Phase::MAIN, 100000), "memory 2 main phase not reached");
  h.cycle(2000);
  h.set_collar_rst(2, false);
  h.cycle(400);
  h.set_collar_rst(2, true);
  h.check(h.wait_run_end(h.run_cycles_bound(5)) != 0, "run did not end");

  h.check(h.result(2) == Result::FAIL, "memory 2 passed through a collar reset");
  h.check(h.result(0) == Result::PASS, "memory 0 disturbed by collar 2's reset");
  h.check(h.rd(reg::FAIL_CNT) > 0 && !h.go_pin(), "collar reset not reported");
  const Repair none;
  h.check(h.collar_func_repair(2) == none, "collar 2 repair register not cleared by its reset");
  h.check(h.collar_func_repair(0) == r0, "collar 0 repair register changed");
  func_write_landing(h, 2, c2.laddr_of(100, 0), h.rng().word(c2.width), none,
                     "after collar reset");
  func_write_landing(h, 0, c0.laddr_of(200, 0), h.rng().word(c0.width), r0,
                     "other collar after collar reset");

  // Functional access in the first cycle after a collar reset ends
  h.set_collar_rst(2, false);
  h.cycle(4);
  h.set_collar_rst(2, true);
  const uint64_t rise = h.now();
  h.cycle(2);
  h.check(h.now() == rise + 2, "timing slip");
  const Word d = h.rng().word(c2.width);
  h.func_write(2, 0x1f, d);
  h.check(h.macro_log().back().write && h.macro_log().back().cycle == rise + 2,
          "functional write in the first cycle after the collar reset did not reach the macro");
  h.check(h.func_read(2, 0x1f) == d, "functional read after the collar reset");

  // The memory tests clean again
  h.configure(0, 1u << 2);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(4)) != 0, "run did not end");
  h.check(h.result(2) == Result::PASS && h.go_pin(), "memory 2 does not pass after its reset");
}

// =============================================================================
// Resets between clock edges
// =============================================================================
CM_TEST(reset_between_edges, kTestTable, 2'000'000) {
  // Memories 11 and 19 sit behind the return stage and the request stage.
  // The selection monitor checks every evaluation between edges.
  const uint32_t mask = (1u << 11) | (1u << 19);
  for (unsigned it = 0; it < 10; ++it) {
    h.configure(0, mask);
    const uint64_t s = h.start_measured();
    const uint64_t at = s + 20 + h.rng().below(it < 5 ? 21000 : 40000);
    while (h.now() < at) h.cycle();
    const bool high = h.rng().chance(50);
    if (it % 3 == 2) {
      const unsigned mem = reg::st_cur_mem(h.rd(reg::STATUS));
      const unsigned victim = (mem == 11 || mem == 19) ? mem : 11;
      h.set_collar_rst(victim, false, high);
      h.cycle(3 + h.rng().below(6));
      h.set_collar_rst(victim, true, h.rng().chance(50));
      h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "run after collar reset did not end");
    } else {
      // Held for at least the 2-cycle minimum pulse
      h.set_rst(false, high);
      h.cycle(3 + h.rng().below(5));
      h.set_rst(true, h.rng().chance(50));
      h.cycle(3);
      h.check(!h.bus_sel().test_en, "test enable set after the reset");
    }
    h.apb_gap(0, 3);
  }
  h.configure(0, 1u << 0);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(1)) != 0 && h.go_pin(), "clean run failed");
  h.check(h.sel_checks() > 1000, "selection monitor idle");
}

// The master is not reset with the controller and reads ID back to back,
// idle and during a run. The reset input falls between edges in the setup,
// first or second access cycle of a read. No handshake output changes before
// the edge. A read whose second access cycle comes before the internal reset
// asserts completes in it; one that has not reached it is seen again from
// the first cycle after the reset and completes one cycle later.
CM_TEST(reset_apb_between_edges, kTestTable, 600000) {
  static const char* const phase_name[] = {"setup", "first access", "second access"};
  for (unsigned v = 0; v < 6; ++v) {
    const unsigned phase = v % 3;
    const bool running   = v >= 3;
    char what[96];
    std::snprintf(what, sizeof what, "input falls in the %s cycle of a read%s", phase_name[phase],
                  running ? " during a run" : "");
    if (running) {
      h.configure(0, 1u << 2);
      h.start_measured();
      h.cycle(300);
    }
    h.apb_gap(0, 0);
    h.check(h.wait_until([&h] { return h.apb_idle(); }, 64), "APB master busy");
    int hit = -1;
    h.rst_low_when([&](Harness& x) {
      const int cur = x.apb_current();
      if (cur < 0) return false;
      const ApbResult& t = x.apb_result(unsigned(cur));
      if (t.write || t.addr != reg::ID) return false;
      const bool at = phase == 0   ? x.apb_in_setup()
                      : phase == 1 ? x.apb_in_access() && t.access_cycles == 1
                                   : x.apb_in_access() && t.access_cycles == 2;
      if (at) hit = cur;
      return at;
    });
    for (unsigned n = 0; n < 64 && !h.pin_fall().fired; ++n) {
      const unsigned id = h.apb_post(false, reg::ID);
      while (!h.apb_result(id).done && !h.pin_fall().fired) h.cycle();
    }
    const PinFall f = h.pin_fall();
    if (!h.check(f.fired && hit >= 0, "%s: not reached", what)) {
      h.rst_low_when(nullptr);
      h.set_rst(true);
      h.cycle(4);
      continue;
    }
    h.cycle(3);
    const uint64_t first = release_controller_reset(h);
    h.wait_apb(unsigned(hit));
    const ApbResult r = h.apb_result(unsigned(hit));
    const std::string changed = f.before.handshake_changes(f.after);
    h.check(changed.empty(), "%s: handshake outputs changed when the input fell: %s", what,
            changed.c_str());
    const uint64_t end = phase == 2 ? f.cycle : phase == 1 ? f.cycle + 1 : first + 1;
    h.check(r.done && !r.err && r.rdata == reg::ID_VALUE && r.end_cycle == end,
            "%s: read ended in cycle %llu (fall in %llu, first cycle after the reset %llu), expected "
            "%llu, data 0x%08x, PSLVERR %d",
            what, (unsigned long long)r.end_cycle, (unsigned long long)f.cycle,
            (unsigned long long)first, (unsigned long long)end, r.rdata, int(r.err));
    h.apb_gap(0, 3);
    h.cycle(8);
    h.check(!h.done_pin() && !h.bus_sel().test_en, "%s: run after the reset", what);
  }
  h.configure(0, 1u << 0);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(1)) != 0 && h.go_pin(), "run after the resets failed");
}

// =============================================================================
// APB master reset with the controller
// =============================================================================
namespace {

struct MapReset {
  uint32_t    addr;
  std::string name;
  uint32_t    value;
};

// Reset values of the register map, as the register header gives them
std::vector<MapReset> map_reset_values(const Harness& h) {
  std::vector<MapReset> v = {
      {CM_MBIST_CTRL_OFFSET,       "CTRL",       CM_MBIST_CTRL_RESET},
      {CM_MBIST_CMD_OFFSET,        "CMD",        0},
      {CM_MBIST_MEM_EN_OFFSET,     "MEM_EN",     present_mask(h.table())},
      {CM_MBIST_PAUSE_LEN_OFFSET,  "PAUSE_LEN",  CM_MBIST_PAUSE_LEN_RESET},
      {CM_MBIST_STATUS_OFFSET,     "STATUS",     CM_MBIST_STATUS_RESET},
      {CM_MBIST_ERROR_OFFSET,      "ERROR",      CM_MBIST_ERROR_RESET},
      {CM_MBIST_IRQ_EN_OFFSET,     "IRQ_EN",     CM_MBIST_IRQ_EN_RESET},
      {CM_MBIST_IRQ_STATUS_OFFSET, "IRQ_STATUS", CM_MBIST_IRQ_STATUS_RESET},
      {CM_MBIST_RESULT0_OFFSET,    "RESULT0",    0},
      {CM_MBIST_RESULT1_OFFSET,    "RESULT1",    0},
      {CM_MBIST_SIG0_OFFSET,       "SIG0",       0},
      {CM_MBIST_SIG1_OFFSET,       "SIG1",       0},
      {CM_MBIST_SPARE_OFFSET,      "SPARE",      0},
      {CM_MBIST_FAIL_CNT_OFFSET,   "FAIL_CNT",   0},
      {CM_MBIST_REC_CNT_OFFSET,    "REC_CNT",    0},
      {CM_MBIST_PART_CNT_OFFSET,   "PART_CNT",   0},
      {CM_MBIST_GRP_CNT_OFFSET,    "GRP_CNT",    0},
      {CM_MBIST_ID_OFFSET,         "ID",         CM_MBIST_ID_VALUE},
  };
  for (unsigned i = 0; i < CM_MBIST_UCODE_DEPTH; ++i)
    v.push_back({CM_MBIST_UCODE_WORD_OFFSET(i), "UCODE[" + std::to_string(i) + "]", 0});
  return v;
}

// Every register against the map; PAUSE_LEN against written when given
void check_map_reset(Harness& h, const std::string& what, int64_t written = -1) {
  for (MapReset e : map_reset_values(h)) {
    if (written >= 0 && e.addr == CM_MBIST_PAUSE_LEN_OFFSET) e.value = uint32_t(written);
    const ApbResult r = h.apb_read(e.addr);
    h.check(!r.dropped && !r.err && r.rdata == e.value,
            "%s: %s reads 0x%08x (PSLVERR %d, dropped %d), expected 0x%08x", what.c_str(),
            e.name.c_str(), r.rdata, int(r.err), int(r.dropped), e.value);
  }
}

// A run of memory 0 that must end with GO. It leaves CTRL, MEM_EN,
// PAUSE_LEN, IRQ_EN, a store word, STATUS, RESULT0 and IRQ_STATUS away from
// their reset values for the next reset to clear.
void short_run(Harness& h, const std::string& what) {
  h.configure(reg::CTRL_SPARE_EN, 1u << 0, 0x0000'0200);
  h.wr(reg::IRQ_EN, reg::IRQ_DONE);
  h.wr(reg::UCODE + 4 * 17, uc_write(true));
  h.start_measured();
  const bool ended = h.wait_run_end(h.run_cycles_bound(1u << 0)) != 0;
  h.cycle(2);
  const uint32_t status = h.rd(reg::STATUS);
  const uint32_t result = h.rd(reg::RESULT0) & 3u;
  h.check(ended && h.go_pin() && (status & 0xfu) == (reg::ST_DONE | reg::ST_GO) &&
              result == unsigned(Result::PASS),
          "%s: run ended %d, go %d, STATUS 0x%08x, memory 0 result %u", what.c_str(), int(ended),
          int(h.go_pin()), status, result);
}

}  // namespace

// The master is reset by rst_ni. It leaves a PAUSE_LEN write or a STATUS read
// in the setup, first or second access cycle, in the cycle in which the
// input falls, at the start of that cycle or between edges, idle and in a
// run. The register port is still out of reset for the next edge or two and
// must take the master leaving without an error. Every register then reads
// its reset value and a run passes.
CM_TEST(reset_apb_master_drops, kTestTable, 2'000'000) {
  static const char* const cycle_name[] = {"setup", "first access", "second access"};
  const uint32_t dropped_write = 0x00AB'CDEF;
  h.apb_reset_with_controller(true);
  short_run(h, "run before the resets");

  for (unsigned v = 0; v < 24; ++v) {
    const unsigned phase = v % 3;
    const bool between   = (v / 3) % 2 == 1;
    const bool write     = (v / 6) % 2 == 1;
    const bool running   = v >= 12;
    char label[160];
    std::snprintf(label, sizeof label, "%s, pin falls %s of the %s cycle, %s",
                  write ? "PAUSE_LEN write" : "STATUS read",
                  between ? "between the edges" : "at the start", cycle_name[phase],
                  running ? "during a run" : "idle");
    const std::string what = label;
    h.note("%s", label);

    if (running) {
      h.configure(0, 1u << 2);
      h.start_measured();
      h.cycle(300);
      h.check(!h.done_pin() && h.bus_sel().test_en, "%s: run not in progress", label);
    }
    // Idle with the last gap drawn run out, so the setup cycle is known
    h.apb_gap(0, 0);
    h.check(h.wait_until([&h] { return h.apb_idle(); }, 64), "%s: APB master busy", label);
    h.cycle(4);

    // Master on the bus while the pin is low
    unsigned held_in_reset = 0;
    h.on_sample = [&held_in_reset](Harness& x) {
      if (!x.rst_in() && (x.top()->psel_i || x.top()->penable_i)) ++held_in_reset;
    };

    // Fall and hold
    const uint64_t setup = h.now() + 2;
    const uint64_t fall  = setup + phase;
    const uint64_t rise  = fall + 2 + h.rng().below(3);
    unsigned id = ~0u;
    if (between)
      h.rst_low_when([&id, phase](Harness& x) {
        if (id == ~0u || x.apb_current() != int(id)) return false;
        return phase == 0 ? x.apb_in_setup()
                          : x.apb_in_access() && x.apb_result(id).access_cycles == phase;
      });
    while (h.now() < rise) {
      if (h.now() == setup)
        id = write ? h.apb_post(true, reg::PAUSE_LEN, dropped_write) : h.apb_post(false, reg::STATUS);
      if (!between && h.now() == fall) h.set_rst(false);
      h.cycle();
    }
    const PinFall pin = h.pin_fall();
    if (between && !pin.fired) h.rst_low_when(nullptr);
    const uint64_t first = release_controller_reset(h);
    h.on_sample = nullptr;

    if (between)
      h.check(pin.fired && pin.cycle == fall,
              "%s: pin fell between edges %d in cycle %llu, expected %llu", label,
              int(pin.fired), (unsigned long long)pin.cycle, (unsigned long long)fall);
    const ApbResult r = h.apb_result(id);
    if (between || phase > 0)
      h.check(r.setup_cycle == setup, "%s: set up in cycle %llu, expected %llu", label,
              (unsigned long long)r.setup_cycle, (unsigned long long)setup);
    h.check(r.dropped && !r.done && r.drop_cycle == fall,
            "%s: transfer dropped %d in cycle %llu, done %d, expected dropped in %llu", label,
            int(r.dropped), (unsigned long long)r.drop_cycle, int(r.done),
            (unsigned long long)fall);
    h.expect_eq(held_in_reset, 0, (what + ": edges with PSEL or PENABLE and the pin low").c_str());
    h.check(h.now() == first && !h.internal_reset(), "%s: timing slip", label);

    check_map_reset(h, what);
    short_run(h, what + ", run after the reset");
  }

  // A master out of its reset posts while the internal reset is still
  // active, set up in the cycle the pin rises or in the next. It holds PSEL
  // and PENABLE over the release edge, or sets up at it, and in both cases
  // its first access cycle is the first cycle after the release, so it ends
  // one cycle later.
  for (unsigned k = 0; k < 2; ++k) {
    char label[128];
    std::snprintf(label, sizeof label, "PAUSE_LEN write set up %s the pin rises",
                  k == 0 ? "in the cycle" : "one cycle after");
    const std::string what = label;
    h.note("%s", label);
    h.apb_gap(0, 0);
    h.check(h.wait_until([&h] { return h.apb_idle(); }, 64), "%s: APB master busy", label);
    h.cycle(4);

    // An ID read completes, and a STATUS read queued behind it is lost to a
    // fall just after that edge, before its setup cycle
    const uint64_t setup = h.now();
    const uint64_t fall  = setup + 3;
    const uint64_t rise  = fall + 2 + h.rng().below(3);
    const unsigned done = h.apb_post(false, reg::ID);
    const unsigned lost = h.apb_post(false, reg::STATUS);
    while (h.now() < rise) {
      if (h.now() + 1 == fall) h.set_rst(false, true);
      h.cycle();
    }
    const ApbResult d = h.apb_result(done);
    const ApbResult l = h.apb_result(lost);
    h.check(d.done && d.end_cycle == fall - 1 && d.rdata == CM_MBIST_ID_VALUE,
            "%s: ID read before the fall ended %d in cycle %llu with 0x%08x", label, int(d.done),
            (unsigned long long)d.end_cycle, d.rdata);
    h.check(l.dropped && !l.done && l.setup_cycle == 0 && l.drop_cycle == fall,
            "%s: queued read not dropped before its setup cycle %llu", label,
            (unsigned long long)fall);

    const uint32_t value = 0x0000'0300 + k;
    h.set_rst(true);
    unsigned posted = ~0u;
    if (k == 0) posted = h.apb_post(true, reg::PAUSE_LEN, value);
    h.cycle();
    if (k == 1) posted = h.apb_post(true, reg::PAUSE_LEN, value);
    const uint64_t first = rise + 2;
    h.wait_apb(posted);
    const ApbResult p = h.apb_result(posted);
    h.check(p.done && !p.err && !p.dropped && p.setup_cycle == rise + k &&
                p.end_cycle == first + 1,
            "%s: set up in %llu, ended in %llu (done %d, PSLVERR %d), expected %llu with the "
            "release before cycle %llu",
            label, (unsigned long long)p.setup_cycle, (unsigned long long)p.end_cycle,
            int(p.done), int(p.err), (unsigned long long)(first + 1), (unsigned long long)first);

    check_map_reset(h, what, value);
    short_run(h, what + ", run after the reset");
  }
}

CM_TEST(reset_during_repair_load, kTestTable, 200000) {
  const MemCfg& c = h.mem(31);
  Repair old_r = repair_row_and_shift(c, 0, 7, 3, -1);
  fuse_load(h, 31, old_r);
  unsigned kept = 0;
  unsigned taken = 0;
  for (int off = -1; off <= 4; ++off) {
    Repair new_r = repair_row_and_shift(c, 1, 40 + unsigned(off + 1), 1, 12);
    new_r.row_en[0] = off % 2 == 0;
    new_r.row[0]    = c.phys_row(3);
    const Repair before = h.collar_func_repair(31);
    const uint64_t t0 = h.now();
    h.fuse_post(31, new_r);
    while (h.now() < t0 + uint64_t(off + 1)) h.cycle();
    h.set_rst(false, h.rng().chance(50));
    h.cycle(4);
    release_controller_reset(h);
    h.cycle(2);
    h.fuse_cancel();
    const Repair now = h.collar_func_repair(31);
    h.check(now == before || now == new_r, "offset %d: repair register neither old nor new: %s",
            off, now.describe().c_str());
    kept += now == before;
    taken += now == new_r;
    func_write_landing(h, 31, c.laddr_of(41, 2), h.rng().word(c.width), now, "after reset");
  }
  h.note("repair loads kept %u, taken %u", kept, taken);
  h.check(kept + taken == 6, "load outcomes");
}

// =============================================================================
// Fuse port and functional repair
// =============================================================================
CM_TEST(reset_repair_survives_run_abort_reset, kTestTable, 600000) {
  const MemCfg& c0  = h.mem(0);
  const MemCfg& c31 = h.mem(31);
  const Repair r0   = repair_row_and_shift(c0, 0, 5, -1, 3);
  Repair r31        = repair_row_and_shift(c31, 1, 100, 2, 9);
  fuse_load(h, 0, r0);
  fuse_load(h, 31, r31);

  func_write_landing(h, 0, c0.laddr_of(5, 0), h.rng().word(c0.width), r0, "repaired row");
  func_write_landing(h, 0, c0.laddr_of(6, 0), h.rng().word(c0.width), r0, "other row");
  func_write_landing(h, 31, c31.laddr_of(100, 5), h.rng().word(c31.width), r31, "repaired row");
  func_write_landing(h, 31, c31.laddr_of(101, 5), h.rng().word(c31.width), r31, "other row");

  // Survives a run with repair disabled; spare row 0 is not used by it
  const Word keep = h.rng().word(c0.width);
  func_write_landing(h, 0, c0.laddr_of(5, 0), keep, r0, "before the run");
  h.configure(0, 1u << 0);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(1)) != 0 && h.go_pin(), "run with repair disabled");
  h.check(h.collar_func_repair(0) == r0, "repair lost in a run with repair disabled");
  h.check(h.func_read(0, c0.laddr_of(5, 0)) == keep, "spare row data lost in a run without spares");
  func_write_landing(h, 0, c0.laddr_of(5, 0), h.rng().word(c0.width), r0, "after the run");

  // Survives an abort in the spare pass
  h.macro(0).add_fault(Fault::stuck(cell_of(c0, c0.laddr_of(77, 0), 2), 1));
  h.configure(reg::CTRL_SPARE_EN, 1u << 0);
  h.start_measured();
  h.check(wait_phase(h, 0, Phase::SPARE_A, 100000), "spare pass A not reached");
  h.wr(reg::CMD, reg::CMD_ABORT);
  h.check(h.wait_until([&h] { return h.done_pin(); }, 30), "abort did not end the run");
  h.check(h.collar_func_repair(0) == r0, "repair lost in an abort");
  func_write_landing(h, 0, c0.laddr_of(5, 0), h.rng().word(c0.width), r0, "after the abort");

  // Survives a controller reset in spare pass B
  h.start_measured();
  h.check(wait_phase(h, 0, Phase::SPARE_B, 100000), "spare pass B not reached");
  h.set_rst(false);
  h.cycle(4);
  release_controller_reset(h);
  h.check(h.collar_func_repair(0) == r0 && h.collar_func_repair(31) == r31,
          "repair lost in a controller reset");
  func_write_landing(h, 0, c0.laddr_of(5, 0), h.rng().word(c0.width), r0, "after the reset");
  func_write_landing(h, 31, c31.laddr_of(100, 1), h.rng().word(c31.width), r31, "after the reset");

  // A collar reset clears it
  h.set_collar_rst(31, false);
  h.cycle(4);
  h.set_collar_rst(31, true);
  h.cycle(3);
  func_write_landing(h, 31, c31.laddr_of(100, 1), h.rng().word(c31.width), Repair{},
                     "after the collar reset");
}

CM_TEST(fuse_load_waits_for_run, kTestTable, 200000) {
  h.configure(0, 1u << 0);
  h.start_measured();
  h.cycle(5);
  h.check(!h.fuse_ready(), "fuse port ready during a run");
  const size_t ops = h.bus_log().size();
  const unsigned id = h.fuse_post(11, repair_row_and_shift(h.mem(11), 0, 3, 5, 6));
  h.check(h.wait_run_end(h.run_cycles_bound(1)) != 0, "run did not end");
  h.cycle(8);
  h.check(h.fuse_txn(id).done, "fuse value not accepted after the run");
  bool early = false;
  for (size_t i = ops; i < h.bus_log().size(); ++i)
    early |= h.bus_log()[i].cmd == Cmd::REPAIR && h.bus_log()[i].sel.mem_id == 11 &&
             h.bus_log()[i].cycle <= h.fuse_txn(id).accept_cycle;
  h.check(!early, "repair load before the fuse transfer");
  h.check(h.collar_func_repair(11) == repair_row_and_shift(h.mem(11), 0, 3, 5, 6),
          "repair not loaded after the run");
}

CM_TEST(fuse_load_meets_start, kTestTable, 400000) {
  const uint32_t mask = 1u << 0;
  h.configure(0, mask);
  for (int off = -2; off <= 2; ++off) {
    const Repair r = repair_row_and_shift(h.mem(6), 0, 10 + unsigned(off + 2), 2, -1);
    const uint64_t wend = h.now() + 10;
    uint64_t first_test = 0;
    h.on_sample = [&first_test](Harness& x) {
      if (!first_test && x.bus_sel().test_en) first_test = x.now();
    };
    const size_t ops = h.bus_log().size();
    const unsigned w = h.apb_post_ending_at(wend, true, reg::CMD, reg::CMD_START);
    unsigned f = ~0u;
    while (h.now() < wend + 4) {
      if (h.now() == wend + uint64_t(off)) f = h.fuse_post(6, r);
      h.cycle();
    }
    h.wait_apb(w);
    h.check(!h.apb_result(w).err, "START ended with PSLVERR");
    h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "run did not end");
    h.cycle(8);
    h.on_sample = nullptr;
    h.check(f != ~0u && h.fuse_txn(f).done, "offset %d: fuse value not accepted", off);
    uint64_t load = 0;
    for (size_t i = ops; i < h.bus_log().size(); ++i)
      if (h.bus_log()[i].cmd == Cmd::REPAIR) load = h.bus_log()[i].cycle;
    h.check(load > 0, "offset %d: no repair load", off);
    const uint64_t acc = h.fuse_txn(f).accept_cycle;
    h.check(load > acc && load <= acc + 5, "offset %d: load %llu cycles after the fuse transfer",
            off, (unsigned long long)(load - acc));
    if (acc <= wend)
      h.check(first_test > load, "offset %d: selection at %llu before the load at %llu", off,
              (unsigned long long)first_test, (unsigned long long)load);
    h.check(h.collar_func_repair(6) == r, "offset %d: repair not loaded", off);
  }
}

CM_TEST(fuse_load_meets_func_access, kTestTable, 100000) {
  const MemCfg& c = h.mem(6);
  const Repair old_r = repair_row_and_shift(c, 0, 20, 10, -1);
  const Repair new_r = repair_row_and_shift(c, 1, 20, 30, 31);
  fuse_load(h, 6, old_r);
  const size_t acc0 = h.macro_log().size();
  const size_t ops0 = h.collar_log().size();
  h.fuse_post(6, new_r);
  for (unsigned k = 0; k < 12; ++k) {
    h.func_drive(6, true, c.laddr_of(20, k & 3), h.rng().word(c.width));
    h.cycle();
  }
  uint64_t load = 0;
  for (size_t i = ops0; i < h.collar_log().size(); ++i)
    if (h.collar_log()[i].cmd == Cmd::REPAIR) load = h.collar_log()[i].cycle;
  h.check(load > 0, "no repair load at collar 6");
  unsigned before = 0;
  unsigned after = 0;
  for (size_t i = acc0; i < h.macro_log().size(); ++i) {
    const MacroAccess& a = h.macro_log()[i];
    const Repair& want = a.cycle <= load ? old_r : new_r;
    h.check(a.repair.same_effect(want), "access in cycle %llu (load in %llu) used %s",
            (unsigned long long)a.cycle, (unsigned long long)load, a.repair.describe().c_str());
    (a.cycle <= load ? before : after) += 1;
  }
  h.check(before > 0 && after > 0, "accesses did not straddle the load: %u before, %u after",
          before, after);
}

CM_TEST(chip_fuse_repair_landing, kChipTable, 100000) {
  const unsigned mems[] = {0, 9, 17, 24, 31};
  for (unsigned m : mems) {
    const MemCfg& c = h.mem(m);
    const uint32_t lrow = (m * 37 + 11) % c.rows();
    const Repair r = repair_row_and_shift(c, m & 1, lrow, int(c.width / 3), int(c.width - 1));
    fuse_load(h, m, r);
    func_write_landing(h, m, c.laddr_of(lrow, c.cols() - 1), h.rng().word(c.width), r,
                       "repaired row");
    func_write_landing(h, m, c.laddr_of((lrow + 1) % c.rows(), 0), h.rng().word(c.width), r,
                       "other row");
  }
  // A collar reset clears one collar only
  h.set_collar_rst(17, false);
  h.cycle(4);
  h.set_collar_rst(17, true);
  h.cycle(3);
  h.check(h.collar_func_repair(17) == Repair{} && h.collar_func_repair(24).row_en[0],
          "collar reset did not act on its collar alone");
  func_write_landing(h, 17, 5, h.rng().word(h.mem(17).width), Repair{}, "after collar reset");
  func_write_landing(h, 24, 5, h.rng().word(h.mem(24).width), h.collar_func_repair(24),
                     "other collar");
}

CM_TEST(func_traffic_during_run, kTestTable, 400000) {
  // Random functional reads and writes on every collar while memories 0, 11
  // and 19 are tested: ignored by the collar in test mode, so the tested
  // memories still pass, and passed to the macro otherwise (port check)
  const uint32_t mask = (1u << 0) | (1u << 11) | (1u << 19);
  h.func_traffic(40, present_mask(h.table()));
  h.configure(0, mask);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "run did not end");
  h.func_traffic(0, 0);
  h.check(h.go_pin() && h.result(0) == Result::PASS && h.result(11) == Result::PASS &&
              h.result(19) == Result::PASS,
          "functional traffic disturbed the test: RESULT0 0x%x RESULT1 0x%x", h.rd(reg::RESULT0),
          h.rd(reg::RESULT1));
  unsigned functional = 0;
  for (const MacroAccess& a : h.macro_log()) functional += !a.test;
  h.check(functional > 10000, "only %u functional macro accesses", functional);
}

CM_TEST(fuse_load_back_to_back, kTestTable, 100000) {
  // Values offered on consecutive cycles: at most one accepted per 3 cycles,
  // each sent as one REPAIR to its own collar, in order
  const unsigned mems[] = {0, 2, 6, 11, 19, 31, 6, 0};
  std::vector<unsigned> ids;
  std::vector<Repair> values;
  const size_t ops = h.bus_log().size();
  for (unsigned k = 0; k < 8; ++k) {
    const MemCfg& c = h.mem(mems[k]);
    values.push_back(repair_row_and_shift(c, k & 1, (k * 13 + 1) % c.rows(), int(k % c.width),
                                          -1));
    ids.push_back(h.fuse_post(mems[k], values.back()));
  }
  h.check(h.wait_until([&h] { return h.fuse_idle(); }, 200), "fuse values not all accepted");
  h.cycle(8);
  for (unsigned k = 1; k < 8; ++k)
    h.check(h.fuse_txn(ids[k]).accept_cycle >= h.fuse_txn(ids[k - 1]).accept_cycle + 3,
            "fuse values %u and %u accepted %llu cycles apart", k - 1, k,
            (unsigned long long)(h.fuse_txn(ids[k]).accept_cycle -
                                 h.fuse_txn(ids[k - 1]).accept_cycle));
  std::vector<const BusOp*> loads;
  for (size_t i = ops; i < h.bus_log().size(); ++i)
    if (h.bus_log()[i].cmd == Cmd::REPAIR) loads.push_back(&h.bus_log()[i]);
  h.check(loads.size() == 8, "%zu repair loads for 8 fuse values", loads.size());
  for (unsigned k = 0; k < 8 && k < loads.size(); ++k) {
    h.check(loads[k]->sel.mem_id == mems[k] && !loads[k]->sel.test_en &&
                (loads[k]->data[0] & ((uint64_t{1} << kRepairW) - 1)) == values[k].pack(),
            "repair load %u: memory %u data 0x%llx", k, loads[k]->sel.mem_id,
            (unsigned long long)loads[k]->data[0]);
    h.check(loads[k]->cycle > h.fuse_txn(ids[k]).accept_cycle &&
                loads[k]->cycle <= h.fuse_txn(ids[k]).accept_cycle + 5,
            "repair load %u not within the fuse latency", k);
  }
  h.check(h.collar_func_repair(0) == values[7] && h.collar_func_repair(6) == values[6] &&
              h.collar_func_repair(31) == values[5],
          "collar repair registers after the loads");
}

CM_TEST(reset_start_pin_held, kTestTable, 100000) {
  // A start pin held high through the reset starts nothing; its next rising
  // edge does
  // The pin rises while the reset is low and stays high after it
  h.set_rst(false);
  h.cycle(2);
  h.set_start_pin(true);
  h.cycle(5);
  h.set_rst(true);
  h.cycle(40);
  h.check(h.test_selects() == 0 && !h.done_pin(), "a start pin held through reset started a run");
  h.expect_eq(h.rd(reg::STATUS) & reg::ST_BUSY, 0, "BUSY after reset with the pin high");
  h.wr(reg::MEM_EN, 1u << 0);
  h.set_start_pin(false);
  h.cycle(4);
  h.set_start_pin(true);
  h.check(h.wait_until([&h] { return h.done_pin(); }, h.run_cycles_bound(1)),
          "pin edge after reset did not start a run");
  h.check(h.test_selects() == 1 && h.go_pin(), "one good run expected");
  h.set_start_pin(false);
}
