// =============================================================================
// tests_regs.cpp : register, pin, interrupt, meeting-request and abort tests
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <map>
#include <vector>

#include "cm_harness.h"

using namespace cm;

namespace {

// =============================================================================
// Helpers
// =============================================================================
struct RegInfo {
  uint32_t    addr;
  const char* name;
};

const std::vector<RegInfo>& read_only_regs() {
  static const std::vector<RegInfo> v = {
      {reg::STATUS, "STATUS"},     {reg::ERROR, "ERROR"},       {reg::RESULT0, "RESULT0"},
      {reg::RESULT1, "RESULT1"},   {reg::SIG0, "SIG0"},         {reg::SIG1, "SIG1"},
      {reg::SPARE, "SPARE"},       {reg::FAIL_CNT, "FAIL_CNT"}, {reg::REC_CNT, "REC_CNT"},
      {reg::PART_CNT, "PART_CNT"}, {reg::GRP_CNT, "GRP_CNT"},   {reg::ID, "ID"}};
  return v;
}

uint32_t all_present(Harness& h) { return present_mask(h.table()); }

// Stuck-at fault at logical address laddr, IO io, with no repair
void inject_stuck(Harness& h, unsigned mem, uint32_t laddr, unsigned io, int value) {
  h.macro(mem).add_fault(Fault::stuck(cell_of(h.mem(mem), laddr, io), value));
}

// Failing reads of March C- main passes on one stuck-at cell, by March theory:
// r0 reads (three per background) expect the background bit, r1 reads (two)
// its inverse
unsigned march_c_stuck_fails(const MemCfg& c, unsigned io, int value) {
  unsigned n = 0;
  for (unsigned k = 0; k < c.backgrounds(); ++k) {
    const int bit = get_bit(background(k, c.width), io);
    n += (bit != value ? 3 : 0) + (bit == value ? 2 : 0);
  }
  return n;
}

bool status_coherent(uint32_t s) {
  const bool busy = s & reg::ST_BUSY;
  const bool done = s & reg::ST_DONE;
  const bool go   = s & reg::ST_GO;
  if (busy && (done || go)) return false;
  if (go && !done) return false;
  return true;
}

// A fault-free run of mem_en from the START write to done; returns the
// offset of the first cycle with done high from the cycle of the write
uint64_t measure_run(Harness& h, uint32_t ctrl, uint32_t mem_en) {
  h.configure(ctrl, mem_en);
  const uint64_t s = h.start_measured();
  const uint64_t d = h.wait_run_end(h.run_cycles_bound(mem_en));
  return d ? d - s : 0;
}

}  // namespace

// =============================================================================
// Reset values and access types
// =============================================================================
CM_TEST(regs_reset_values, kBothTables, 20000) {
  const std::vector<std::pair<RegInfo, uint32_t>> expect = {
      {{reg::CTRL, "CTRL"}, reg::CTRL_RESET},
      {{reg::CMD, "CMD"}, 0},
      {{reg::MEM_EN, "MEM_EN"}, all_present(h)},
      {{reg::PAUSE_LEN, "PAUSE_LEN"}, reg::PAUSE_LEN_RESET},
      {{reg::STATUS, "STATUS"}, 0},
      {{reg::ERROR, "ERROR"}, 0},
      {{reg::IRQ_EN, "IRQ_EN"}, 0},
      {{reg::IRQ_STATUS, "IRQ_STATUS"}, 0},
      {{reg::RESULT0, "RESULT0"}, 0},
      {{reg::RESULT1, "RESULT1"}, 0},
      {{reg::SIG0, "SIG0"}, 0},
      {{reg::SIG1, "SIG1"}, 0},
      {{reg::SPARE, "SPARE"}, 0},
      {{reg::FAIL_CNT, "FAIL_CNT"}, 0},
      {{reg::REC_CNT, "REC_CNT"}, 0},
      {{reg::PART_CNT, "PART_CNT"}, 0},
      {{reg::GRP_CNT, "GRP_CNT"}, 0},
      {{reg::ID, "ID"}, reg::ID_VALUE},
  };
  for (const auto& e : expect) {
    const ApbResult r = h.apb_read(e.first.addr);
    h.check(!r.err, "reset read of %s ended with PSLVERR", e.first.name);
    h.expect_eq(r.rdata, e.second, e.first.name);
  }
  for (unsigned i = 0; i < kUcodeDepth; ++i) {
    const ApbResult r = h.apb_read(reg::UCODE + 4 * i);
    h.check(!r.err && r.rdata == 0, "UCODE[%u] after reset: 0x%x err %d", i, r.rdata, int(r.err));
  }
  h.check(!h.done_pin() && !h.go_pin() && !h.irq(), "pins after reset: done %d go %d irq %d",
          int(h.done_pin()), int(h.go_pin()), int(h.irq()));

  // The pins are low in every cycle from the rising reset input on
  h.set_rst(false);
  h.cycle(4);
  h.set_rst(true);
  for (unsigned c = 0; c < 6; ++c) {
    h.check(!h.irq() && !h.done_pin() && !h.go_pin(),
            "pins %u cycles after the reset input rose: irq %d done %d go %d", c, int(h.irq()),
            int(h.done_pin()), int(h.go_pin()));
    h.cycle(1);
  }
  h.check(!h.bus_sel().test_en, "test enable set after reset");
  h.check(h.fuse_ready(), "fuse port not ready while idle after reset");
}

CM_TEST(regs_rw_fields, kBothTables, 60000) {
  struct Field {
    uint32_t    addr;
    uint32_t    mask;
    const char* name;
  };
  const std::vector<Field> fields = {{reg::CTRL, 0xf, "CTRL"},
                                     {reg::MEM_EN, all_present(h), "MEM_EN"},
                                     {reg::PAUSE_LEN, 0x00ff'ffff, "PAUSE_LEN"},
                                     {reg::IRQ_EN, 0x3, "IRQ_EN"}};
  for (const Field& f : fields) {
    std::vector<uint32_t> values = {0xffff'ffff, 0, 0xa5a5'a5a5, 0x5a5a'5a5a};
    for (unsigned i = 0; i < 4; ++i) values.push_back(uint32_t(h.rng().next()));
    for (uint32_t v : values) {
      h.wr(f.addr, v);
      h.expect_eq(h.rd(f.addr), v & f.mask, f.name);
    }
  }

  // Microcode store, every word distinct
  std::vector<uint32_t> words(kUcodeDepth);
  for (unsigned i = 0; i < kUcodeDepth; ++i) {
    words[i] = uint32_t(h.rng().next());
    h.wr(reg::UCODE + 4 * i, words[i]);
  }
  for (unsigned i = 0; i < kUcodeDepth; ++i) {
    const uint32_t r = h.rd(reg::UCODE + 4 * i);
    h.check(r == (words[i] & 0x1f), "UCODE[%u]: read 0x%x, wrote 0x%x", i, r, words[i]);
  }

  // CMD reads as zero, and a write of zero does nothing
  h.wr(reg::CMD, 0);
  h.expect_eq(h.rd(reg::CMD), 0, "CMD read");
  h.cycle(20);
  h.expect_eq(h.rd(reg::STATUS), 0, "STATUS after a CMD write of zero");
  h.check(h.test_selects() == 0, "a CMD write of zero started a run");
}

CM_TEST(regs_write_strobes, kTestTable, 60000) {
  h.wr(reg::PAUSE_LEN, 0);
  h.check(!h.apb_write(reg::PAUSE_LEN, 0xaabb'ccdd, 0x5).err, "strobed write ended with PSLVERR");
  h.expect_eq(h.rd(reg::PAUSE_LEN), 0x00bb'00dd, "PAUSE_LEN after bytes 0 and 2");
  h.check(!h.apb_write(reg::PAUSE_LEN, 0x1122'3344, 0xa).err, "strobed write ended with PSLVERR");
  h.expect_eq(h.rd(reg::PAUSE_LEN), 0x00bb'33dd, "PAUSE_LEN after bytes 1 and 3");

  h.check(!h.apb_write(reg::CTRL, 0xf, 0x0).err, "write without strobes ended with PSLVERR");
  h.expect_eq(h.rd(reg::CTRL), reg::CTRL_RESET, "CTRL after a write without strobes");
  h.check(!h.apb_write(reg::CTRL, 0xf, 0xe).err, "strobed write ended with PSLVERR");
  h.expect_eq(h.rd(reg::CTRL), reg::CTRL_RESET, "CTRL after a write without byte 0");

  h.wr(reg::MEM_EN, 0);
  h.check(!h.apb_write(reg::MEM_EN, 0xffff'ffff, 0x8).err, "strobed write ended with PSLVERR");
  h.expect_eq(h.rd(reg::MEM_EN), all_present(h) & 0xff00'0000, "MEM_EN after byte 3");
  h.check(!h.apb_write(reg::MEM_EN, 0xffff'ffff, 0x2).err, "strobed write ended with PSLVERR");
  h.expect_eq(h.rd(reg::MEM_EN), all_present(h) & 0xff00'ff00, "MEM_EN after byte 1");

  h.wr(reg::UCODE + 12, 0x5);
  h.check(!h.apb_write(reg::UCODE + 12, 0x1f, 0xe).err, "strobed write ended with PSLVERR");
  h.expect_eq(h.rd(reg::UCODE + 12), 0x5, "UCODE[3] after a write without byte 0");

  h.wr(reg::IRQ_EN, 0);
  h.check(!h.apb_write(reg::IRQ_EN, 0x3, 0x2).err, "strobed write ended with PSLVERR");
  h.expect_eq(h.rd(reg::IRQ_EN), 0, "IRQ_EN after a write without byte 0");

  // START without byte 0 starts nothing
  h.wr(reg::MEM_EN, 1);
  h.check(!h.apb_write(reg::CMD, reg::CMD_START, 0xe).err, "strobed CMD write ended with PSLVERR");
  h.cycle(30);
  h.check(h.test_selects() == 0 && !(h.rd(reg::STATUS) & reg::ST_BUSY),
          "START without byte 0 started a run");
}

CM_TEST(regs_read_only_errors, kTestTable, 200000) {
  // Leave results, a count and done behind, then try to overwrite them
  inject_stuck(h, 0, 0x3c, 3, 0);
  measure_run(h, 0, 1u << 0);
  std::map<uint32_t, uint32_t> before;
  for (const RegInfo& r : read_only_regs()) before[r.addr] = h.rd(r.addr);
  h.check(before[reg::RESULT0] != 0 && before[reg::FAIL_CNT] != 0 &&
              (before[reg::STATUS] & reg::ST_DONE),
          "no run state to protect: RESULT0 0x%x FAIL_CNT %u STATUS 0x%x", before[reg::RESULT0],
          before[reg::FAIL_CNT], before[reg::STATUS]);

  for (const RegInfo& r : read_only_regs()) {
    for (uint32_t v : {0xffff'ffffu, 0u, ~before[r.addr]}) {
      const ApbResult w = h.apb_write(r.addr, v);
      h.check(w.err, "write of 0x%x to read-only %s ended without PSLVERR", v, r.name);
    }
  }
  for (const RegInfo& r : read_only_regs()) {
    const uint32_t now = h.rd(r.addr);
    h.check(now == before[r.addr], "%s changed by a refused write: 0x%x -> 0x%x", r.name,
            before[r.addr], now);
  }
  h.check(h.test_selects() == 1, "refused writes started a run");
}

CM_TEST(regs_unmapped_errors, kBothTables, 60000) {
  h.wr(reg::CTRL, 0xb);
  h.wr(reg::MEM_EN, 0x1);
  h.wr(reg::PAUSE_LEN, 0x123);
  h.wr(reg::IRQ_EN, 0x1);
  h.wr(reg::UCODE, 0x9);
  h.wr(reg::UCODE + 4 * 63, 0x16);
  const std::vector<uint32_t> holes = {0x048, 0x04c, 0x050, 0x07c, 0x080, 0x0c0, 0x0f8, 0x0fc,
                                       0x200, 0x204, 0x2fc, 0x300, 0x400, 0x800, 0xffc};
  for (uint32_t a : holes) {
    const ApbResult r = h.apb_read(a);
    h.check(r.err, "read of unmapped 0x%03x ended without PSLVERR", a);
    const ApbResult w = h.apb_write(a, 0xffff'ffff);
    h.check(w.err, "write of unmapped 0x%03x ended without PSLVERR", a);
  }
  h.expect_eq(h.rd(reg::CTRL), 0xb, "CTRL after unmapped writes");
  h.expect_eq(h.rd(reg::MEM_EN), 0x1, "MEM_EN after unmapped writes");
  h.expect_eq(h.rd(reg::PAUSE_LEN), 0x123, "PAUSE_LEN after unmapped writes");
  h.expect_eq(h.rd(reg::IRQ_EN), 0x1, "IRQ_EN after unmapped writes");
  h.expect_eq(h.rd(reg::IRQ_STATUS), 0, "IRQ_STATUS after unmapped writes");
  h.expect_eq(h.rd(reg::UCODE), 0x9, "UCODE[0] after unmapped writes");
  h.expect_eq(h.rd(reg::UCODE + 4 * 63), 0x16, "UCODE[63] after unmapped writes");
  h.check(h.test_selects() == 0, "unmapped writes started a run");
}

CM_TEST(regs_low_address_bits_ignored, kBothTables, 20000) {
  for (uint32_t low = 1; low < 4; ++low) {
    const ApbResult r = h.apb_read(reg::ID + low);
    h.check(!r.err && r.rdata == reg::ID_VALUE, "read of ID at 0x%03x: 0x%x err %d",
            reg::ID + low, r.rdata, int(r.err));
    h.check(!h.apb_write(reg::PAUSE_LEN + low, 0x100 * low).err, "write to PAUSE_LEN + %u", low);
    h.expect_eq(h.rd(reg::PAUSE_LEN), 0x100 * low, "PAUSE_LEN written with low address bits");
    h.check(!h.apb_write(reg::UCODE + 4 * 9 + low, low).err, "write to UCODE[9] + %u", low);
    h.expect_eq(h.rd(reg::UCODE + 4 * 9), low, "UCODE[9] written with low address bits");
    h.check(h.apb_read(0x048 + low).err, "unmapped 0x%03x with low bits", 0x048 + low);
  }
}

// =============================================================================
// Writes while busy
// =============================================================================
CM_TEST(regs_busy_errors, kTestTable, 200000) {
  h.load_ucode(march_c_program());
  h.configure(reg::CTRL_REPAIR_EN, 1u << 0, 0x400);
  h.start_measured();
  h.cycle(4);
  h.check(h.rd(reg::STATUS) & reg::ST_BUSY, "not busy after START");

  struct Attempt {
    uint32_t    addr;
    uint32_t    value;
    uint32_t    keep;
    const char* name;
  };
  const std::vector<Attempt> refused = {
      {reg::CTRL, 0x3, reg::CTRL_REPAIR_EN, "CTRL"},
      {reg::MEM_EN, 0x0, 0x1, "MEM_EN"},
      {reg::PAUSE_LEN, 0x55, 0x400, "PAUSE_LEN"},
      {reg::UCODE, 0x0, march_c_program()[0], "UCODE[0]"},
      {reg::UCODE + 4 * 63, 0x1f, 0x0, "UCODE[63]"},
  };
  for (const Attempt& a : refused) {
    const ApbResult w = h.apb_write(a.addr, a.value);
    h.check(w.err, "write to %s while busy ended without PSLVERR", a.name);
    h.expect_eq(h.rd(a.addr), a.keep, a.name);
  }

  // START while busy, alone and with ABORT; the ABORT must be ignored
  h.check(h.apb_write(reg::CMD, reg::CMD_START).err, "START while busy ended without PSLVERR");
  h.check(h.apb_write(reg::CMD, reg::CMD_START | reg::CMD_ABORT).err,
          "START with ABORT while busy ended without PSLVERR");
  h.cycle(40);
  const uint32_t s = h.rd(reg::STATUS);
  h.check((s & reg::ST_BUSY) && !(s & reg::ST_ABORTED) && !(s & reg::ST_DONE),
          "run disturbed by a refused START with ABORT: STATUS 0x%x", s);

  // Allowed while busy
  h.check(!h.apb_write(reg::IRQ_EN, 0x3).err, "IRQ_EN write while busy ended with PSLVERR");
  h.expect_eq(h.rd(reg::IRQ_EN), 0x3, "IRQ_EN written while busy");
  h.check(!h.apb_write(reg::IRQ_STATUS, 0x3).err, "IRQ_STATUS write while busy ended with PSLVERR");

  h.check(h.wait_run_end(h.run_cycles_bound(1)) != 0, "run did not end");
  const uint32_t e = h.rd(reg::STATUS);
  h.check((e & reg::ST_DONE) && (e & reg::ST_GO) && !(e & reg::ST_ABORTED) && !(e & reg::ST_BUSY),
          "STATUS after the run: 0x%x", e);
  h.check(h.result(0) == Result::PASS, "memory 0 did not pass");
  h.check(h.test_selects() == 1 && h.done_rises() == 1, "runs seen: %u selections, %u done rises",
          h.test_selects(), h.done_rises());
}

CM_TEST(regs_start_clears_status, kTestTable, 400000) {
  // Run A: no memory, leaves ERROR and both interrupt bits
  h.configure(0, 0);
  h.start_measured();
  h.check(h.wait_run_end(2000) != 0, "empty run did not end");
  h.expect_eq(h.rd(reg::ERROR), reg::ERR_NO_MEMORY, "ERROR after an empty mask");
  h.expect_eq(h.rd(reg::IRQ_STATUS), reg::IRQ_DONE | reg::IRQ_ERROR, "IRQ_STATUS after run A");

  // Run B: a stuck cell in memory 0, memory 2 good, no repair
  const unsigned io = 3;
  inject_stuck(h, 0, 0x51, io, 0);
  h.configure(0, (1u << 0) | (1u << 2));
  h.start_measured();
  h.expect_eq(h.rd(reg::ERROR), 0, "ERROR right after START");
  h.check(h.wait_run_end(h.run_cycles_bound(5)) != 0, "run B did not end");
  h.expect_eq(h.rd(reg::ERROR), 0, "ERROR after run B");
  h.check(h.result(0) == Result::FAIL && h.result(2) == Result::PASS, "results after run B: 0x%x",
          h.rd(reg::RESULT0));
  h.expect_eq(h.rd(reg::FAIL_CNT), march_c_stuck_fails(h.mem(0), io, 0), "FAIL_CNT of run B");
  const uint32_t sb = h.rd(reg::STATUS);
  h.check((sb & reg::ST_DONE) && !(sb & reg::ST_GO), "STATUS after run B: 0x%x", sb);
  h.check(!h.go_pin() && h.done_pin(), "pins after run B: done %d go %d", int(h.done_pin()),
          int(h.go_pin()));

  // Run C: START clears the run state, not the interrupt status
  h.apb_gap(0, 0);
  h.start_measured();
  const uint32_t sc = h.rd(reg::STATUS);
  h.check((sc & reg::ST_BUSY) && !(sc & (reg::ST_DONE | reg::ST_GO | reg::ST_ABORTED)),
          "STATUS right after START: 0x%x", sc);
  h.expect_eq(h.rd(reg::RESULT0), 0, "RESULT0 right after START");
  h.expect_eq(h.rd(reg::RESULT1), 0, "RESULT1 right after START");
  h.expect_eq(h.rd(reg::FAIL_CNT), 0, "FAIL_CNT right after START");
  h.expect_eq(h.rd(reg::SPARE), 0, "SPARE right after START");
  h.expect_eq(h.rd(reg::IRQ_STATUS), reg::IRQ_DONE | reg::IRQ_ERROR,
              "IRQ_STATUS right after START");
  h.check(!h.done_pin(), "done pin high while the next run is busy");
  h.check(h.wait_run_end(h.run_cycles_bound(5)) != 0, "run C did not end");
}

CM_TEST(regs_status_progress, kTestTable, 400000) {
  const uint32_t mask = (1u << 0) | (1u << 2) | (1u << 11);
  h.configure(0, mask);
  h.apb_gap(0, 2);
  h.start_measured();
  std::vector<unsigned> order;
  unsigned bad = 0;
  uint32_t s = 0;
  do {
    s = h.rd(reg::STATUS);
    const unsigned ph  = reg::st_phase(s);
    const unsigned cur = reg::st_cur_mem(s);
    if (!status_coherent(s) && bad++ < 3) h.error("incoherent STATUS 0x%x", s);
    if (s & reg::ST_BUSY) {
      // Analysis does not run for a memory whose main passes did not fail
      const bool allowed = ph == unsigned(Phase::SELECT) || ph == unsigned(Phase::MAIN) ||
                           ph == unsigned(Phase::RELEASE);
      if (!allowed && bad++ < 3) h.error("phase %u in a fault-free run without repair", ph);
      if (ph == unsigned(Phase::MAIN) && (order.empty() || order.back() != cur)) order.push_back(cur);
    }
  } while ((s & reg::ST_BUSY) && h.now() < 300000);
  h.check(order == std::vector<unsigned>({0, 2, 11}), "memories seen in the main phase: %zu",
          order.size());
  const uint32_t e = h.rd(reg::STATUS);
  h.check(reg::st_phase(e) == unsigned(Phase::IDLE) && (e & reg::ST_DONE) && (e & reg::ST_GO),
          "STATUS after the run: 0x%x", e);
}

// =============================================================================
// Pins and interrupt
// =============================================================================
CM_TEST(pins_start_production_run, kTestTable, 1'500'000) {
  // Reset values: production mode, ROM, repair enabled, every memory
  h.set_start_pin(true);
  h.cycle(4);
  h.set_start_pin(false);
  const uint64_t bound = h.run_cycles_bound(all_present(h));
  h.check(h.wait_until([&h] { return h.done_pin(); }, bound), "production run did not end");
  h.check(h.go_pin(), "go low after a fault-free production run");
  const uint32_t s = h.rd(reg::STATUS);
  h.check((s & reg::ST_DONE) && (s & reg::ST_GO) && !(s & reg::ST_BUSY), "STATUS 0x%x", s);
  for (unsigned id = 0; id < kNumMems; ++id) {
    const Result want = h.mem(id).present ? Result::PASS : Result::UNTESTED;
    const Result got  = h.result(id);
    h.check(got == want, "memory %u result %u, expected %u", id, unsigned(got), unsigned(want));
  }
  h.check(h.test_selects() == h.present().size(), "%u test selections for %zu memories",
          h.test_selects(), h.present().size());
  std::vector<unsigned> order;
  for (const BusOp& op : h.bus_log())
    if (op.sel.test_en && (order.empty() || order.back() != op.sel.mem_id))
      order.push_back(op.sel.mem_id);
  h.check(order == h.present(), "memories not tested once each in ascending order");

  // Done holds; a start pin edge while busy is ignored; a held pin starts once
  h.cycle(50);
  h.check(h.done_pin() && h.go_pin(), "done or go fell while idle");
  h.wr(reg::MEM_EN, 1u << 0);
  const unsigned selects = h.test_selects();
  h.set_start_pin(true);
  h.cycle(3);
  h.set_start_pin(false);
  h.check(h.wait_until([&h] { return !h.done_pin(); }, 8), "done did not fall at the pin start");
  h.cycle(300);
  h.set_start_pin(true);
  h.cycle(3);
  h.set_start_pin(false);
  h.cycle(300);
  h.set_start_pin(true);
  h.check(h.wait_until([&h] { return h.done_pin(); }, h.run_cycles_bound(1)),
          "second pin run did not end");
  h.cycle(200);
  h.set_start_pin(false);
  h.cycle(10);
  h.check(h.test_selects() == selects + 1, "%u runs from pin edges during a run",
          h.test_selects() - selects);
  h.check(h.done_pin() && h.go_pin(), "pins after the second run: done %d go %d",
          int(h.done_pin()), int(h.go_pin()));
}

CM_TEST(pins_go_low_on_fail, kTestTable, 400000) {
  inject_stuck(h, 2, 0x1f0, 35, 1);
  h.configure(0, (1u << 0) | (1u << 2));
  h.set_start_pin(true);
  h.cycle(3);
  h.set_start_pin(false);
  h.check(h.wait_until([&h] { return h.done_pin(); }, h.run_cycles_bound(5)), "run did not end");
  h.check(!h.go_pin(), "go high with a failing memory");
  h.check(h.result(0) == Result::PASS && h.result(2) == Result::FAIL, "RESULT0 0x%x",
          h.rd(reg::RESULT0));
  const uint32_t s = h.rd(reg::STATUS);
  h.check((s & reg::ST_DONE) && !(s & reg::ST_GO), "STATUS 0x%x", s);
  h.expect_eq(h.rd(reg::FAIL_CNT), march_c_stuck_fails(h.mem(2), 35, 1), "FAIL_CNT");
}

CM_TEST(irq_done_and_error, kTestTable, 200000) {
  h.configure(0, 1u << 0);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(1)) != 0, "run did not end");
  h.expect_eq(h.rd(reg::IRQ_STATUS), reg::IRQ_DONE, "IRQ_STATUS after a good run");
  h.check(!h.irq(), "interrupt with IRQ_EN clear");

  h.wr(reg::IRQ_EN, reg::IRQ_DONE);
  h.cycle(2);
  h.check(h.irq(), "no interrupt with DONE pending and enabled");
  h.wr(reg::IRQ_STATUS, reg::IRQ_ERROR);
  h.expect_eq(h.rd(reg::IRQ_STATUS), reg::IRQ_DONE, "IRQ_STATUS after clearing ERROR only");
  h.wr(reg::IRQ_STATUS, reg::IRQ_DONE);
  h.expect_eq(h.rd(reg::IRQ_STATUS), 0, "IRQ_STATUS after clearing DONE");
  h.cycle(2);
  h.check(!h.irq(), "interrupt after clearing");

  // Empty mask, also through absent memories only
  h.wr(reg::MEM_EN, 0x2);
  h.expect_eq(h.rd(reg::MEM_EN), 0, "MEM_EN with absent memories only");
  const size_t ops = h.bus_log().size();
  h.start_measured();
  h.check(h.wait_run_end(2000) != 0, "empty run did not end");
  h.expect_eq(h.rd(reg::ERROR), reg::ERR_NO_MEMORY, "ERROR after an empty mask");
  h.expect_eq(h.rd(reg::IRQ_STATUS), reg::IRQ_DONE | reg::IRQ_ERROR, "IRQ_STATUS after error");
  const uint32_t s = h.rd(reg::STATUS);
  h.check((s & reg::ST_DONE) && !(s & reg::ST_GO), "STATUS after an empty mask: 0x%x", s);
  h.check(!h.go_pin(), "go high after an error");
  bool accessed = false;
  for (size_t i = ops; i < h.bus_log().size(); ++i)
    accessed |= h.bus_log()[i].cmd == Cmd::READ || h.bus_log()[i].cmd == Cmd::WRITE;
  h.check(!accessed, "an empty mask run accessed a memory");

  h.check(h.irq(), "no interrupt for DONE");
  h.wr(reg::IRQ_EN, reg::IRQ_ERROR);
  h.cycle(2);
  h.check(h.irq(), "no interrupt for ERROR");
  h.wr(reg::IRQ_STATUS, reg::IRQ_DONE);
  h.cycle(2);
  h.check(h.irq(), "ERROR interrupt lost when DONE was cleared");
  h.wr(reg::IRQ_EN, reg::IRQ_DONE);
  h.cycle(2);
  h.check(!h.irq(), "interrupt from a disabled bit");
  h.wr(reg::IRQ_STATUS, reg::IRQ_ERROR);
  h.expect_eq(h.rd(reg::IRQ_STATUS), 0, "IRQ_STATUS after clearing both");
}

// =============================================================================
// Requests that meet
// =============================================================================
CM_TEST(meet_start_write_and_run_end, kTestTable, 400000) {
  const uint32_t mask = 1u << 0;
  const uint64_t d = measure_run(h, 0, mask);
  h.check(d > 10, "run too short to time: %llu", (unsigned long long)d);

  // The write completes in the cycle before done shows: the run is still busy
  h.apb_gap(0, 0);
  const uint64_t s1 = h.start_measured();
  const unsigned id = h.apb_post_ending_at(s1 + d - 1, true, reg::CMD, reg::CMD_START);
  h.wait_apb(id);
  const ApbResult& w = h.apb_result(id);
  h.check(w.end_cycle == s1 + d - 1, "write ended at %llu, aimed at %llu",
          (unsigned long long)w.end_cycle, (unsigned long long)(s1 + d - 1));
  h.check(w.err, "START in the run's last cycle ended without PSLVERR");
  const unsigned selects = h.test_selects();
  h.cycle(200);
  h.check(h.done_pin() && h.test_selects() == selects, "a refused START started a run");
  const uint32_t st = h.rd(reg::STATUS);
  h.check((st & reg::ST_DONE) && !(st & reg::ST_BUSY), "STATUS 0x%x", st);

  // A START whose access phase begins once done shows is accepted
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "run did not end");
  const unsigned id2 = h.apb_post_ending_at(h.now() + 2, true, reg::CMD, reg::CMD_START);
  h.wait_apb(id2);
  h.check(!h.apb_result(id2).err, "START right after the run end ended with PSLVERR");
  h.check(h.wait_until([&h] { return !h.done_pin(); }, 8), "START after the run end started nothing");
  h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "last run did not end");
}

CM_TEST(meet_abort_write_and_run_end, kTestTable, 400000) {
  const uint32_t mask = 1u << 0;
  const uint64_t d = measure_run(h, 0, mask);
  for (int off = -3; off <= 1; ++off) {
    h.apb_gap(0, 0);
    const uint64_t s = h.start_measured();
    const unsigned id = h.apb_post_ending_at(s + d + uint64_t(off), true, reg::CMD, reg::CMD_ABORT);
    h.wait_apb(id);
    h.check(!h.apb_result(id).err, "ABORT at offset %d ended with PSLVERR", off);
    h.check(h.wait_until([&h] { return h.done_pin(); }, 40), "no done after ABORT at offset %d", off);
    h.cycle(30);
    const uint32_t st = h.rd(reg::STATUS);
    const bool aborted = st & reg::ST_ABORTED;
    h.check((st & reg::ST_DONE) && !(st & reg::ST_BUSY), "STATUS 0x%x at offset %d", st, off);
    // An abort that lands after memory 0 was released may leave its result;
    // the specification leaves that case open
    const Result r0 = h.result(0);
    h.check(aborted ? !(st & reg::ST_GO) && (r0 == Result::UNTESTED || r0 == Result::PASS)
                    : (st & reg::ST_GO) && r0 == Result::PASS,
            "offset %d: aborted %d with STATUS 0x%x RESULT0 0x%x", off, int(aborted), st,
            h.rd(reg::RESULT0));
    h.check(!h.bus_sel().test_en, "test enable left set at offset %d", off);
  }
}

CM_TEST(meet_status_read_and_done, kTestTable, 600000) {
  const uint32_t mask = 1u << 0;
  const uint64_t d = measure_run(h, 0, mask);
  // Read data is taken in the first access cycle, so aim it at d - 2 .. d + 1
  unsigned old_seen = 0;
  unsigned new_seen = 0;
  for (int off = -3; off <= 0; ++off) {
    h.apb_gap(0, 0);
    const uint64_t s = h.start_measured();
    const unsigned id = h.apb_post_ending_at(s + d + uint64_t(off) + 1, false, reg::STATUS);
    h.wait_apb(id);
    const uint32_t v = h.apb_result(id).rdata;
    const bool was_old = v & reg::ST_BUSY;
    const bool was_new = (v & reg::ST_DONE) && (v & reg::ST_GO) && !(v & reg::ST_BUSY);
    h.check(was_old != was_new && status_coherent(v),
            "STATUS read at offset %d returned 0x%x, neither the old nor the new value", off, v);
    old_seen += was_old;
    new_seen += was_new;
    h.check(h.wait_until([&h] { return h.done_pin(); }, 20), "run did not end");
  }
  h.check(old_seen > 0 && new_seen > 0, "sweep did not straddle done: %u old, %u new", old_seen,
          new_seen);
}

CM_TEST(meet_irq_clear_and_event, kTestTable, 600000) {
  // Cycle c runs from rising edge c, where now() becomes c, to edge c + 1, and
  // irq() or done_pin() read in cycle c (at now() == c, or by on_sample) show
  // the state registered at edge c. A transfer's end_cycle is the cycle with
  // PREADY high: it completes at edge end_cycle + 1, a write takes effect at
  // edge end_cycle, and wait_apb() returns at now() == end_cycle + 1, after
  // that edge, so a write's effect is found by sampling every cycle.
  const uint32_t mask = 1u << 0;
  h.configure(0, mask);

  // Event edge ev and done edge from the START write, from a run started with
  // DONE clear and enabled
  h.wr(reg::IRQ_EN, reg::IRQ_DONE);
  h.apb_gap(0, 0);
  const uint64_t s0 = h.start_measured();
  uint64_t irq_rise  = 0;
  uint64_t done_rise = 0;
  h.on_sample = [&irq_rise, &done_rise](Harness& x) {
    if (!irq_rise && x.irq()) irq_rise = x.now();
    if (!done_rise && x.done_pin()) done_rise = x.now();
  };
  h.check(h.wait_until([&] { return irq_rise != 0 && done_rise != 0; }, h.run_cycles_bound(mask)),
          "no interrupt or no done");
  h.on_sample = nullptr;
  const uint64_t ev = irq_rise - s0;
  const uint64_t dn = done_rise - s0;
  h.check(irq_rise > s0 + 8, "irq rose %llu edges after START", (unsigned long long)ev);
  h.note("event edge START + %llu, done pin from START + %llu", (unsigned long long)ev,
         (unsigned long long)dn);

  // IRQ_EN writes with DONE pending: irq changes at the edge ending the
  // first access cycle, so it first shows the new value in cycle end_cycle
  for (const uint32_t en_value : {0u, reg::IRQ_DONE}) {
    const bool want    = en_value != 0;
    uint64_t   changed = 0;
    h.on_sample = [&changed, want](Harness& x) {
      if (!changed && x.irq() == want) changed = x.now();
    };
    const unsigned en = h.apb_post_ending_at(h.now() + 4, true, reg::IRQ_EN, en_value);
    h.wait_apb(en);
    h.cycle(8);
    h.on_sample = nullptr;
    const uint64_t en_end = h.apb_result(en).end_cycle;
    h.check(!h.apb_result(en).err, "IRQ_EN write ended with PSLVERR");
    if (!h.check(changed != 0, "IRQ_EN write of %u did not change irq", en_value)) continue;
    const long long lat = (long long)changed - (long long)en_end;
    h.check(lat == 0,
            "IRQ_EN write of %u shows %lld cycles after its completing cycle, expected 0",
            en_value, lat);
  }

  // Clears taking effect one edge before, at, and one and two edges after
  // the event edge s + ev; a clear takes effect at the edge starting its
  // end_cycle, so that cycle is aimed at directly
  const int offsets[]     = {-1, 0, 1, 2};
  const bool expect_set[] = {true, true, false, false};
  for (unsigned k = 0; k < 4; ++k) {
    h.check(h.rd(reg::IRQ_STATUS) & reg::IRQ_DONE, "DONE not pending before the clear");
    h.apb_gap(0, 0);
    const uint64_t s = h.start_measured();
    uint64_t run_done = 0;
    h.on_sample = [&run_done](Harness& x) {
      if (!run_done && x.done_pin()) run_done = x.now();
    };
    const uint64_t end = s + ev + uint64_t(int64_t(offsets[k]));
    const unsigned id  = h.apb_post_ending_at(end, true, reg::IRQ_STATUS, reg::IRQ_DONE);
    h.wait_apb(id);
    h.check(h.apb_result(id).end_cycle == end, "clear not at the aimed cycle");
    h.check(h.wait_until([&run_done] { return run_done != 0; }, 40), "run did not end");
    h.on_sample = nullptr;
    h.check(run_done == s + dn, "clear %d: done in cycle %llu of the run, first run %llu",
            offsets[k], (unsigned long long)(run_done - s), (unsigned long long)dn);
    const bool set = h.rd(reg::IRQ_STATUS) & reg::IRQ_DONE;
    h.check(set == expect_set[k], "clear %d edges from the event: DONE %d, expected %d",
            offsets[k], int(set), int(expect_set[k]));
    if (!set) {
      h.start_measured();
      h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "run did not end");
    }
  }
}

CM_TEST(meet_start_pin_and_write, kTestTable, 1'200'000) {
  // The pin rises off cycles from the write's completing cycle. The
  // synchronizer delays the pin by two or three cycles, so an early pin wins
  // and the write is refused as START while busy, and from some offset on the
  // write wins. Either way exactly one run starts.
  const uint32_t mask = 1u << 0;
  h.configure(0, mask);
  bool accepted_before = false;
  for (int off = -6; off <= 3; ++off) {
    const unsigned selects = h.test_selects();
    const unsigned rises   = h.done_rises();
    const uint64_t wend    = h.now() + 12;
    const uint64_t pin_at  = wend + uint64_t(off);
    h.on_sample = [pin_at](Harness& x) {
      x.set_start_pin(x.now() + 1 >= pin_at && x.now() + 1 < pin_at + 4);
    };
    const unsigned w = h.apb_post_ending_at(wend, true, reg::CMD, reg::CMD_START);
    h.wait_apb(w);
    h.cycle(8);
    h.on_sample = nullptr;
    h.set_start_pin(false);
    const bool err = h.apb_result(w).err;
    h.check(h.apb_result(w).end_cycle == wend, "offset %d: write not at the aimed cycle", off);
    h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "run did not end at offset %d", off);
    h.cycle(20);
    h.check(h.test_selects() == selects + 1 && h.done_rises() == rises + 1,
            "offset %d: %u runs started", off, h.test_selects() - selects);
    h.check(!(accepted_before && err), "offset %d: write refused after a later pin lost", off);
    if (off <= -6) h.check(err, "offset %d: pin far ahead, write not refused", off);
    if (off >= 0) h.check(!err, "offset %d: pin not ahead, write refused", off);
    accepted_before |= !err;
  }
}

// =============================================================================
// Abort
// =============================================================================
CM_TEST(abort_each_phase_24_cycles, kTestTable, 3'000'000) {
  // Stuck cell in memory 0 so that the spare, repair and verify passes run;
  // microcode so that the program check runs; memory 2 stays untested after
  // an abort in 0. The signature is taken at once.
  const uint32_t mask = (1u << 0) | (1u << 2);
  const uint32_t ctrl = reg::CTRL_ALG | reg::CTRL_REPAIR_EN | reg::CTRL_SPARE_EN;
  inject_stuck(h, 0, 0x97, 5, 1);
  h.load_ucode(march_c_program());
  h.configure(ctrl, mask);

  // Phase at every cycle offset from the START write, from three polled runs
  std::map<uint64_t, unsigned> trace;
  for (unsigned lag = 0; lag < 3; ++lag) {
    h.apb_gap(0, 0);
    const uint64_t s = h.start_measured();
    h.cycle(lag);
    for (;;) {
      const ApbResult r = h.apb_read(reg::STATUS);
      trace[r.setup_cycle + 1 - s] = reg::st_phase(r.rdata);
      if (!(r.rdata & reg::ST_BUSY)) break;
      if (h.now() - s > 400000) break;
    }
    h.check(h.wait_until([&h] { return h.done_pin(); }, 100), "traced run did not end");
  }
  std::map<unsigned, std::pair<uint64_t, uint64_t>> window;
  for (const auto& t : trace) {
    if (!window.count(t.second)) window[t.second] = {t.first, t.first};
    window[t.second].second = t.first;
  }
  const std::vector<Phase> wanted = {Phase::CHECK,   Phase::SELECT,  Phase::MAIN,
                                     Phase::SPARE_A, Phase::SPARE_B, Phase::ANALYZE,
                                     Phase::REPAIR,  Phase::VERIFY,  Phase::RELEASE};
  for (Phase p : wanted) {
    if (!window.count(unsigned(p))) {
      h.error("phase %u never seen in STATUS during the traced runs", unsigned(p));
      continue;
    }
    // First stretch of the phase: aim at its middle
    const uint64_t first = window[unsigned(p)].first;
    uint64_t last = first;
    while (trace.count(last + 1) && trace[last + 1] == unsigned(p)) ++last;
    const uint64_t aim = first + (last - first) / 2;

    const size_t ops = h.bus_log().size();
    h.apb_gap(0, 0);
    const uint64_t s   = h.start_measured();
    const unsigned id  = h.apb_post_ending_at(s + aim + 1, true, reg::CMD, reg::CMD_ABORT);
    h.wait_apb(id);
    const ApbResult& a = h.apb_result(id);
    h.check(!a.err, "ABORT in phase %u ended with PSLVERR", unsigned(p));
    // Done set at the latest by the edge ending cycle end + 24 shows in cycle end + 25
    h.wait_until([&h] { return h.done_pin(); }, 64);
    const uint64_t took = h.now() - a.end_cycle;
    h.check(h.done_pin() && took <= 25, "phase %u: done %llu cycles after the ABORT write",
            unsigned(p), (unsigned long long)took);
    const uint32_t st = h.rd(reg::STATUS);
    h.check((st & reg::ST_DONE) && (st & reg::ST_ABORTED) && !(st & reg::ST_GO) &&
                !(st & reg::ST_BUSY),
            "phase %u: STATUS after abort 0x%x", unsigned(p), st);
    // In the release phase the memory's result is already known, and the
    // specification leaves open whether it is kept
    const Result r0 = h.result(0);
    const bool known = r0 == Result::REPAIRED || r0 == Result::FAIL;
    h.check((r0 == Result::UNTESTED || (p == Phase::RELEASE && known)) &&
                h.result(2) == Result::UNTESTED,
            "phase %u: RESULT0 after abort 0x%x", unsigned(p), h.rd(reg::RESULT0));
    h.check(!h.bus_sel().test_en, "phase %u: test enable left set", unsigned(p));
    uint64_t last_access = 0;
    for (size_t i = ops; i < h.bus_log().size(); ++i)
      if (h.bus_log()[i].cmd == Cmd::READ || h.bus_log()[i].cmd == Cmd::WRITE)
        last_access = h.bus_log()[i].cycle;
    h.check(last_access <= a.end_cycle + 1, "phase %u: bus access %llu cycles after the abort",
            unsigned(p), (unsigned long long)(last_access - a.end_cycle));
    h.cycle(10);
  }
}

// =============================================================================
// Signature port and export stream
// =============================================================================
CM_TEST(signature_offered_for_repair_only, kTestTable, 600000) {
  // A fault-free memory needs no repair: nothing is offered
  h.sink_ready(30, 100);
  h.configure(reg::CTRL_REPAIR_EN | reg::CTRL_SPARE_EN, (1u << 0) | (1u << 11));
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound((1u << 0) | (1u << 11))) != 0, "run did not end");
  h.check(h.sig_valid_cycles() == 0, "signature offered for fault-free memories");

  // One stuck cell: repaired, one signature, held until taken
  const MemCfg& c = h.mem(0);
  const uint32_t bad = 0xa7;
  const unsigned io  = 6;
  inject_stuck(h, 0, bad, io, 1);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound((1u << 0) | (1u << 11))) != 0, "run did not end");
  h.check(h.result(0) == Result::REPAIRED && h.result(11) == Result::PASS && h.go_pin(),
          "one stuck cell not repaired: RESULT0 0x%x go %d", h.rd(reg::RESULT0), int(h.go_pin()));
  h.check(h.sig_log().size() == 1, "%zu signatures for one repaired memory", h.sig_log().size());
  h.check(h.sig_withdrawals() == 0 && h.sig_payload_changes() == 0,
          "signature not held: %u withdrawals, %u payload changes", h.sig_withdrawals(),
          h.sig_payload_changes());
  if (!h.sig_log().empty()) {
    const uint64_t sig = h.sig_log()[0].value;
    h.check((sig & 0x1f) == 0 && ((sig >> 5) & 3) == 2, "signature 0x%llx: memory %u status %u",
            (unsigned long long)sig, unsigned(sig & 0x1f), unsigned((sig >> 5) & 3));
    h.check(Repair::unpack(sig >> 7) == h.collar_func_repair(0),
            "signature repair %s, collar holds %s", Repair::unpack(sig >> 7).describe().c_str(),
            h.collar_func_repair(0).describe().c_str());
    h.expect_eq(h.rd(reg::SIG0), uint32_t(sig), "SIG0");
    h.expect_eq(h.rd(reg::SIG1), uint32_t(sig >> 32), "SIG1");
  }

  // The loaded repair covers the cell for the functional port
  for (const Word& d : {mask_word(c.width), zero_word()}) {
    h.func_write(0, bad, d);
    const Word back = h.func_read(0, bad);
    h.check(back == d, "repaired address reads %s after writing %s", to_hex(back, c.width).c_str(),
            to_hex(d, c.width).c_str());
  }
}

CM_TEST(signature_withdrawn_by_abort, kTestTable, 300000) {
  inject_stuck(h, 0, 0x31, 2, 0);
  h.sink_ready(0, 100);
  h.configure(reg::CTRL_REPAIR_EN | reg::CTRL_SPARE_EN, 1u << 0);
  h.start_measured();
  h.check(h.wait_until([&h] { return h.sig_valid_cycles() > 20; }, h.run_cycles_bound(1)),
          "no signature offered");
  const ApbResult a = h.apb_write(reg::CMD, reg::CMD_ABORT);
  h.check(h.wait_until([&h] { return h.done_pin(); }, 30), "abort with the signature pending hung");
  h.check(h.now() - a.end_cycle <= 25, "done %llu cycles after the abort",
          (unsigned long long)(h.now() - a.end_cycle));
  h.cycle(5);
  h.check(h.sig_withdrawals() == 1 && h.sig_transfers() == 0,
          "signature not withdrawn: %u withdrawals, %u transfers", h.sig_withdrawals(),
          h.sig_transfers());
  const uint32_t st = h.rd(reg::STATUS);
  h.check((st & reg::ST_ABORTED) && !(st & reg::ST_BUSY), "STATUS 0x%x", st);
  h.sink_ready(100, 100);
  h.cycle(20);
  h.check(h.sig_transfers() == 0, "withdrawn signature offered again");
}

CM_TEST(export_stream_framing, kTestTable, 900000) {
  inject_stuck(h, 0, 0x12, 1, 1);
  inject_stuck(h, 0, 0x90, 5, 0);
  inject_stuck(h, 11, 0x40, 100, 0);
  const uint32_t mask = (1u << 0) | (1u << 11);

  // Production mode exports nothing
  h.sink_ready(100, 50);
  h.configure(reg::CTRL_REPAIR_EN, mask);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "production run did not end");
  h.check(h.exp_valid_cycles() == 0, "export in production mode: %u valid cycles",
          h.exp_valid_cycles());

  // Fault-analysis mode with a slow receiver: whole groups, held payload
  h.configure(reg::CTRL_MODE | reg::CTRL_REPAIR_EN, mask);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(mask) * 2) != 0, "analysis run did not end");
  const std::vector<ExpBeat>& beats = h.exp_beats();
  unsigned groups = 0;
  bool open = false;
  unsigned bad = 0;
  for (const ExpBeat& b : beats) {
    if (b.first) {
      if (open && bad++ < 3) h.error("group without a last nibble before cycle %llu",
                                     (unsigned long long)b.cycle);
      open = true;
      ++groups;
    } else if (!open && bad++ < 3) {
      h.error("nibble outside a group at cycle %llu", (unsigned long long)b.cycle);
    }
    if (b.last) open = false;
  }
  h.check(!open, "last group not closed");
  h.check(groups > 0, "no group exported for failing reads in fault-analysis mode");
  h.expect_eq(h.rd(reg::GRP_CNT), groups, "GRP_CNT against the groups received");
  h.check(h.rd(reg::REC_CNT) >= groups, "REC_CNT %u below the group count %u",
          h.rd(reg::REC_CNT), groups);
  h.check(h.exp_withdrawals() == 0 && h.exp_payload_changes() == 0,
          "export not held: %u withdrawals, %u payload changes", h.exp_withdrawals(),
          h.exp_payload_changes());
}

CM_TEST(export_cut_by_abort, kTestTable, 300000) {
  inject_stuck(h, 0, 0x12, 1, 1);
  h.configure(reg::CTRL_MODE, 1u << 0);
  h.sink_ready(100, 100);
  h.start_measured();
  h.check(h.wait_until([&h] { return h.exp_transfers() >= 2 && !h.exp_beats().back().last; },
                       h.run_cycles_bound(1)),
          "no group in progress");
  h.sink_ready(100, 0);
  h.cycle(30);
  const ApbResult a = h.apb_write(reg::CMD, reg::CMD_ABORT);
  h.check(h.wait_until([&h] { return h.done_pin(); }, 30), "abort with export ready low hung");
  h.check(h.now() - a.end_cycle <= 25, "done %llu cycles after the abort",
          (unsigned long long)(h.now() - a.end_cycle));
  h.cycle(5);
  h.check(h.exp_withdrawals() == 1, "export valid not withdrawn once: %u", h.exp_withdrawals());
  const size_t n = h.exp_beats().size();
  h.sink_ready(100, 100);
  h.cycle(50);
  h.check(h.exp_beats().size() == n, "export continued after the abort");
}

CM_TEST(regs_start_with_abort_while_idle, kTestTable, 100000) {
  h.configure(0, 1u << 0);
  const ApbResult w = h.apb_write(reg::CMD, reg::CMD_START | reg::CMD_ABORT);
  h.check(!w.err, "START with ABORT while idle ended with PSLVERR");
  h.check(h.wait_run_end(h.run_cycles_bound(1)) != 0, "START with ABORT started no run");
  const uint32_t st = h.rd(reg::STATUS);
  h.check((st & reg::ST_DONE) && (st & reg::ST_GO) && !(st & reg::ST_ABORTED),
          "START with ABORT: STATUS 0x%x", st);
  h.check(h.result(0) == Result::PASS, "memory 0 not tested");
}

CM_TEST(regs_abort_while_idle, kBothTables, 20000) {
  const uint32_t before = h.rd(reg::STATUS);
  const ApbResult a = h.apb_write(reg::CMD, reg::CMD_ABORT);
  h.check(!a.err, "ABORT while idle ended with PSLVERR");
  h.cycle(30);
  h.expect_eq(h.rd(reg::STATUS), before, "STATUS after ABORT while idle");
  h.expect_eq(h.rd(reg::IRQ_STATUS), 0, "IRQ_STATUS after ABORT while idle");
  h.check(h.test_selects() == 0 && !h.done_pin(), "ABORT while idle started or ended a run");
}

// =============================================================================
// Chip table
// =============================================================================
CM_TEST(chip_staged_memories_run, kChipTable, 400000) {
  // Memories behind no, two and three return stages, with latency 1
  const uint32_t mask = (1u << 1) | (1u << 23) | (1u << 24) | (1u << 27);
  inject_stuck(h, 27, 0x3a, 21, 0);
  h.configure(0, mask);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "run did not end");
  h.check(h.result(1) == Result::PASS && h.result(24) == Result::PASS &&
              h.result(23) == Result::PASS && h.result(27) == Result::FAIL,
          "results 0x%x 0x%x", h.rd(reg::RESULT0), h.rd(reg::RESULT1));
  h.expect_eq(h.rd(reg::FAIL_CNT), march_c_stuck_fails(h.mem(27), 21, 0), "FAIL_CNT");
  h.check(h.return_checks() > 50000 && h.port_checks() > 1000000, "monitors idle");
}

// =============================================================================
// Fuse load and STATUS
// =============================================================================
// STATUS read in each cycle from one before the transfer of a fuse value to
// two after its REPAIR command, after reset and after a failing run. The
// phase stays idle, and busy, done, go and aborted keep their values.
CM_TEST(fuse_load_keeps_phase, kTestTable, 200000) {
  const unsigned mem      = 2;
  const MemCfg& c         = h.mem(mem);
  const uint32_t run_bits = reg::ST_BUSY | reg::ST_DONE | reg::ST_GO | reg::ST_ABORTED;
  for (unsigned round = 0; round < 2; ++round) {
    if (round == 1) {
      inject_stuck(h, 0, 0x21, 5, 1);
      h.configure(0, 1u << 0);
      h.start_measured();
      h.check(h.wait_run_end(h.run_cycles_bound(1u << 0)) != 0, "run did not end");
      h.cycle(20);
    }
    const uint32_t before = h.rd(reg::STATUS);
    const uint32_t want   = round == 0 ? 0u : reg::ST_DONE;
    h.check(reg::st_phase(before) == unsigned(Phase::IDLE) && (before & run_bits) == want,
            "round %u: STATUS 0x%08x before the fuse loads", round, before);

    std::vector<bool> seen(8, false);
    for (int offset = -1; offset <= 5; ++offset) {
      Repair r;
      r.row_en[0] = true;
      r.row[0]    = c.phys_row((11 * unsigned(offset + 2) + round) % c.rows());
      r.io_en[0]  = true;
      r.io_pos[0] = unsigned(offset + 1 + 4 * round);
      h.cycle(8);

      // The read takes STATUS at the end of the cycle before its completing edge
      unsigned read = 0;
      unsigned fuse = 0;
      if (offset <= 1) {
        read = h.apb_post_ending_at(h.now() + 4, false, reg::STATUS);
        h.cycle(unsigned(1 - offset));
        fuse = h.fuse_post(mem, r);
      } else {
        fuse = h.fuse_post(mem, r);
        read = h.apb_post_ending_at(h.now() + 1 + unsigned(offset), false, reg::STATUS);
      }
      h.wait_apb(read);
      h.check(h.wait_until([&h, fuse] { return h.fuse_txn(fuse).done; }, 16),
              "round %u: fuse value not taken", round);
      h.cycle(6);
      const ApbResult& a = h.apb_result(read);
      const long at      = long(a.end_cycle) - 1 - long(h.fuse_txn(fuse).accept_cycle);
      if (at >= -1 && at <= 6) seen[size_t(at + 1)] = true;
      h.check(!a.err && reg::st_phase(a.rdata) == unsigned(Phase::IDLE) &&
                  (a.rdata & run_bits) == want,
              "round %u: STATUS 0x%08x read %ld cycles after the fuse transfer, 0x%08x before",
              round, a.rdata, at, before);
      h.check(h.collar_func_repair(mem) == r, "round %u: collar %u repair %s, sent %s", round,
              mem, h.collar_func_repair(mem).describe().c_str(), r.describe().c_str());
    }
    for (int at = -1; at <= 5; ++at)
      h.check(seen[size_t(at + 1)], "round %u: no STATUS read %d cycles after a fuse transfer",
              round, at);
    const uint32_t after = h.rd(reg::STATUS);
    h.check(reg::st_phase(after) == unsigned(Phase::IDLE) && (after & run_bits) == want,
            "round %u: STATUS 0x%08x after the fuse loads", round, after);
  }
}
