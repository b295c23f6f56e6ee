// =============================================================================
// tests_meet.cpp : start pin meetings and transfers held across reset
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "Vcm_tb_top.h"
#include "cm_diag_model.h"
#include "cm_harness.h"
#include "cm_ref_model.h"
#include "cm_stream.h"
#include "cm_test_run.h"

using namespace cm;
using cm::test::check_landing;
using cm::test::run_cfg;
namespace rm = cm::ref;

namespace {

// =============================================================================
// Timing
// =============================================================================
// The pin edge counts in the first cycle in which the synchronized pin is
// high, two edges after the pin rises. A write happens in its first access
// cycle, the cycle before PREADY rises.
constexpr unsigned kSyncEdges = 2;
// The internal reset asserts at the second rising edge after the input falls
constexpr unsigned kAssert    = 2;
constexpr unsigned kPinPulse  = 4;
constexpr unsigned kAbortDone = 24;
constexpr unsigned kResetLow  = 4;
constexpr unsigned kFuseSel   = 2;
constexpr unsigned kFuseCmd   = 3;

std::string label(const char* kind, int offset, const char* what) {
  char buf[160];
  std::snprintf(buf, sizeof buf, "%s at offset %+d: %s", kind, offset, what);
  return buf;
}

// Releases the reset input in the low phase of the next cycle; returns with
// now() at the first cycle after the internal reset releases
uint64_t release_reset(Harness& h) {
  h.set_rst(true);
  h.cycle(kSyncEdges);
  return h.now();
}

// =============================================================================
// Reference model runs
// =============================================================================
struct StuckCell {
  unsigned mem;
  uint32_t laddr;
  unsigned io;
  int      value;
};

cm::test::RunSeed seeds{7057, 4099, 65537};

rm::RunOutcome predict_faults(Harness& h, const rm::RunCfg& cfg, uint32_t touch,
                              const std::vector<std::pair<unsigned, Fault>>& faults) {
  return cm::test::predict_faults(h, cfg, touch, faults, seeds);
}

rm::RunOutcome predict(Harness& h, const rm::RunCfg& cfg, uint32_t touch,
                       const std::vector<StuckCell>& faults) {
  std::vector<std::pair<unsigned, Fault>> v;
  for (const StuckCell& f : faults)
    v.emplace_back(f.mem, Fault::stuck(cell_of(h.mem(f.mem), f.laddr, f.io), f.value));
  return predict_faults(h, cfg, touch, v);
}

// Registers, pins and collars after a run that ended normally
void compare_outcome(Harness& h, const rm::RunOutcome& exp, const std::string& what) {
  const uint32_t st = h.rd(reg::STATUS);
  h.check((st & reg::ST_DONE) && !(st & reg::ST_BUSY) && !(st & reg::ST_ABORTED),
          "%s: STATUS 0x%08x, expected done, not busy, not aborted", what.c_str(), st);
  h.check(bool(st & reg::ST_GO) == exp.go && h.go_pin() == exp.go,
          "%s: GO bit %d, go pin %d, model %d", what.c_str(), int(bool(st & reg::ST_GO)),
          int(h.go_pin()), int(exp.go));
  h.expect_eq(h.rd(reg::ERROR), exp.error, (what + ": ERROR").c_str());
  h.expect_eq(h.rd(reg::RESULT0), exp.result_reg(0), (what + ": RESULT0").c_str());
  h.expect_eq(h.rd(reg::RESULT1), exp.result_reg(1), (what + ": RESULT1").c_str());
  h.expect_eq(h.rd(reg::FAIL_CNT), exp.fail_cnt, (what + ": FAIL_CNT").c_str());
  for (unsigned id : h.present())
    h.check(h.collar_func_repair(id) == exp.func_repair[id],
            "%s: collar %u repair %s, model %s", what.c_str(), id,
            h.collar_func_repair(id).describe().c_str(), exp.func_repair[id].describe().c_str());
}

// Every controller operation of the run against the model's, with the idle
// gaps before it inside the bounds of the model's schedule
void compare_gaps(Harness& h, const rm::RunOutcome& exp, unsigned mem, const std::string& what) {
  std::vector<BusOp> seen;
  for (const BusOp& b : h.bus_log())
    if (b.where < 0 && b.cmd != Cmd::IDLE) seen.push_back(b);
  const std::vector<rm::BusOp>& ops = exp.mems[mem].ops;
  h.check(seen.size() == ops.size(), "%s: %zu bus operations, model %zu", what.c_str(),
          seen.size(), ops.size());
  unsigned bad = 0;
  uint64_t longest = 0;
  for (size_t i = 0; i < std::min(seen.size(), ops.size()); ++i) {
    const rm::BusOp& e = ops[i];
    const bool same = seen[i].sel.mem_id == mem && unsigned(seen[i].cmd) == unsigned(e.kind) &&
                      seen[i].addr == e.addr;
    if (!same && bad++ < 3)
      h.error("%s: bus operation %zu cmd %u addr 0x%x, model cmd %u addr 0x%x", what.c_str(), i,
              unsigned(seen[i].cmd), seen[i].addr, unsigned(e.kind), e.addr);
    if (i == 0 || e.kind == rm::BusKind::REPAIR || e.op.phase_first) continue;
    const uint64_t gap = seen[i].cycle - seen[i - 1].cycle - 1;
    longest = std::max(longest, gap);
    if ((gap < e.op.gap_min || gap > e.op.gap_max) && bad++ < 3)
      h.error("%s: %llu idle cycles before bus operation %zu, model %llu..%llu (pause %llu)",
              what.c_str(), (unsigned long long)gap, i, (unsigned long long)e.op.gap_min,
              (unsigned long long)e.op.gap_max, (unsigned long long)e.op.pause_before);
  }
  h.check(bad == 0, "%s: %u bus operations or gaps differ from the model, longest gap %llu",
          what.c_str(), bad, (unsigned long long)longest);
}

// =============================================================================
// Collar repair values
// =============================================================================
Repair make_repair(const MemCfg& c, unsigned spare, uint32_t lrow, unsigned pos0, int pos1) {
  Repair r;
  r.row_en[spare] = true;
  r.row[spare]    = c.phys_row(lrow % c.rows());
  r.io_en[0]      = true;
  r.io_pos[0]     = pos0 % c.width;
  if (pos1 >= 0) {
    r.io_en[1]  = true;
    r.io_pos[1] = unsigned(pos1) % c.width;
  }
  return r;
}

void fuse_load(Harness& h, unsigned mem, const Repair& r) {
  const unsigned id = h.fuse_post(mem, r);
  h.check(h.wait_until([&] { return h.fuse_txn(id).done; }, 64), "fuse value for %u not taken",
          mem);
  h.cycle(6);
  h.check(h.collar_func_repair(mem) == r, "collar %u repair not loaded", mem);
}


struct Kept {
  unsigned mem;
  uint32_t lrow;
  Repair   repair;
};

std::vector<Kept> load_kept_repairs(Harness& h) {
  std::vector<Kept> v;
  v.push_back(Kept{6, 77, make_repair(h.mem(6), 0, 77, 9, 40)});
  v.push_back(Kept{31, 300, make_repair(h.mem(31), 1, 300, 3, -1)});
  for (const Kept& k : v) fuse_load(h, k.mem, k.repair);
  return v;
}

void check_kept(Harness& h, const std::vector<Kept>& kept, const std::string& what) {
  for (const Kept& k : kept) {
    h.check(h.collar_func_repair(k.mem) == k.repair, "%s: collar %u repair %s, loaded %s",
            what.c_str(), k.mem, h.collar_func_repair(k.mem).describe().c_str(),
            k.repair.describe().c_str());
    check_landing(h, k.mem, k.lrow, k.repair, what);
  }
}

// =============================================================================
// Start pin meetings
// =============================================================================
struct Meeting {
  ApbResult write;
  uint64_t  done_rise = 0;   // first cycle with done high after it fell, or 0
};

// A write of data to addr in the cycle offset cycles after the pin edge
Meeting write_meets_pin(Harness& h, int offset, uint32_t addr, uint32_t data) {
  Meeting m;
  h.set_start_pin(false);
  h.apb_gap(0, 0);
  h.cycle(kPinPulse);
  const uint64_t write_cycle = h.now() + 16;
  const uint64_t edge_cycle  = write_cycle - uint64_t(int64_t(offset));
  const uint64_t pin_cycle   = edge_cycle - kSyncEdges;
  bool done_fell             = false;
  uint64_t* done_rise        = &m.done_rise;
  h.on_sample = [pin_cycle, done_rise, &done_fell](Harness& x) {
    const uint64_t next = x.now() + 1;
    x.set_start_pin(next >= pin_cycle && next < pin_cycle + kPinPulse);
    if (!x.done_pin()) done_fell = true;
    if (done_fell && x.done_pin() && !*done_rise) *done_rise = x.now();
  };
  const unsigned id = h.apb_post_ending_at(write_cycle + 1, true, addr, data);
  h.wait_apb(id);
  h.cycle(kAbortDone + kPinPulse);
  h.on_sample = nullptr;
  h.set_start_pin(false);
  m.write = h.apb_result(id);
  h.check(m.write.end_cycle == write_cycle + 1 && m.write.access_cycles == 2,
          "write ended at %llu after %u access cycles, aimed at %llu",
          (unsigned long long)m.write.end_cycle, m.write.access_cycles,
          (unsigned long long)(write_cycle + 1));
  return m;
}

// Old configuration, a configuration write meeting the pin edge, and the run
// checked against the model of the configuration that must apply
void config_meeting(Harness& h, const char* kind, int offset, uint32_t addr,
                    uint32_t old_ctrl, uint32_t old_mask, uint32_t new_value,
                    const std::vector<StuckCell>& faults) {
  const bool applies   = offset <= 0;
  const bool is_ctrl   = addr == reg::CTRL;
  const uint32_t ctrl  = is_ctrl && applies ? new_value : old_ctrl;
  const uint32_t mask  = !is_ctrl && applies ? new_value : old_mask;
  const uint32_t touch = old_mask | (is_ctrl ? 0u : new_value);

  h.configure(old_ctrl, old_mask);
  const rm::RunOutcome exp = predict(h, run_cfg(ctrl, mask), touch, faults);
  const unsigned runs = h.done_rises();

  const Meeting m = write_meets_pin(h, offset, addr, new_value);
  if (applies)
    h.check(!m.write.err, "%s", label(kind, offset, "write ended with PSLVERR").c_str());
  else
    h.check(m.write.err, "%s",
            label(kind, offset, "write while busy ended without PSLVERR").c_str());
  h.check(h.wait_run_end(h.run_cycles_bound(touch)) != 0, "%s",
          label(kind, offset, "run did not end").c_str());
  h.cycle(40);
  h.check(h.done_rises() == runs + 1 && h.done_pin(), "%s: %u runs",
          label(kind, offset, "one run expected").c_str(), h.done_rises() - runs);
  compare_outcome(h, exp, label(kind, offset, applies ? "new configuration" : "old configuration"));
  h.expect_eq(h.rd(addr), applies ? new_value : (is_ctrl ? old_ctrl : old_mask),
              label(kind, offset, "register after the run").c_str());
}

// =============================================================================
// Export stream
// =============================================================================
struct StreamRun {
  rm::RunCfg               cfg;
  rm::RunOutcome           exp;
  std::vector<diag::Group> groups;
  std::vector<diag::Nibble> stream;
  uint64_t                 records = 0;
  size_t                   first_beat = 0;
};

StreamRun prepare_stream(Harness& h, unsigned mem, unsigned cells) {
  StreamRun r;
  r.cfg = run_cfg(reg::CTRL_MODE, 1u << mem);
  r.cfg.pause_len = 200;
  const MemCfg& c = h.mem(mem);
  std::vector<StuckCell> faults;
  const uint32_t step = c.words() / cells;
  for (unsigned k = 0; k < cells; ++k)
    faults.push_back(StuckCell{mem, step / 2 + k * step + h.rng().below(step / 2),
                               h.rng().below(c.width), int(k & 1u)});
  r.exp = predict(h, r.cfg, 1u << mem, faults);
  for (const diag::MemoryPrediction& p : diag::predict_run(h.table(), r.exp, true)) {
    h.check(p.error.empty(), "model CAM events of memory %u: %s", p.mem, p.error.c_str());
    r.groups.insert(r.groups.end(), p.groups.begin(), p.groups.end());
    r.records += p.records;
  }
  r.stream = diag::encode_stream(h.table(), r.groups);
  h.check(r.groups.size() >= 4, "model predicts %zu groups, too few to cut", r.groups.size());
  return r;
}

void start_stream(Harness& h, StreamRun& r, unsigned ready_pct) {
  h.cycle(unsigned(rm::RunHooks().pre_idle) + 8);
  h.configure(reg::CTRL_MODE, r.cfg.mem_en, r.cfg.pause_len);
  h.sink_ready(100, ready_pct);
  r.first_beat = h.exp_beats().size();
  h.start_measured();
}

diag::Nibble nibble_of(const ExpBeat& b) {
  return diag::Nibble{uint8_t(b.data & 0xfu), b.first, b.last};
}

bool same_group_header(const diag::Group& a, const diag::Group& b) {
  return a.mem == b.mem && a.pass == b.pass && a.elem == b.elem && a.reads == b.reads;
}

}  // namespace

// =============================================================================
// Start pin edge meeting a register write
// =============================================================================
// Memory 0 with a stuck cell: production without repair fails it, with repair
// enabled repairs it. The write meets the pin edge one cycle before, in the
// same cycle and one cycle after; only the last is a write while busy.
CM_TEST(meet_pin_edge_ctrl_write, kTestTable, 3'000'000) {
  const std::vector<StuckCell> faults = {{0, 0x4d, 3, 1}};
  for (int offset = -1; offset <= 1; ++offset)
    config_meeting(h, "CTRL", offset, reg::CTRL, 0, 1u << 0, reg::CTRL_REPAIR_EN, faults);
}

// Memory 0 clean and memory 2 with a stuck cell: the mask decides which one is
// tested and whether go is set
CM_TEST(meet_pin_edge_mem_en_write, kTestTable, 3'000'000) {
  const std::vector<StuckCell> faults = {{2, 0x123, 20, 0}};
  for (int offset = -1; offset <= 1; ++offset)
    config_meeting(h, "MEM_EN", offset, reg::MEM_EN, 0, 1u << 0, 1u << 2, faults);
}

CM_TEST(meet_pin_edge_abort_write, kTestTable, 3'000'000) {
  const uint32_t mask = 1u << 2;
  for (int offset = -1; offset <= 1; ++offset) {
    h.configure(0, mask);
    const rm::RunOutcome exp = predict(h, run_cfg(0, mask), mask, {{2, 0x40, 7, 1}});
    const unsigned runs = h.done_rises();
    const Meeting m = write_meets_pin(h, offset, reg::CMD, reg::CMD_ABORT);
    h.check(!m.write.err, "%s", label("ABORT", offset, "write ended with PSLVERR").c_str());

    if (offset <= 0) {
      // Before the run there is nothing to abort, and in the edge's cycle the
      // ABORT is ignored
      h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "%s",
              label("ABORT", offset, "run did not end").c_str());
      h.cycle(40);
      h.check(h.done_rises() == runs + 1, "%s: %u runs",
              label("ABORT", offset, "one run expected").c_str(), h.done_rises() - runs);
      compare_outcome(h, exp, label("ABORT", offset, "run not aborted"));
      continue;
    }

    // In the run's first cycle the ABORT stops it before any memory is tested
    const uint64_t done_by = m.write.end_cycle + kAbortDone + 1;
    h.check(m.done_rise != 0 && m.done_rise <= done_by, "%s: done in cycle %llu, write ended %llu",
            label("ABORT", offset, "done not within 24 cycles").c_str(),
            (unsigned long long)m.done_rise, (unsigned long long)m.write.end_cycle);
    h.cycle(40);
    const uint32_t st = h.rd(reg::STATUS);
    h.check((st & reg::ST_DONE) && (st & reg::ST_ABORTED) && !(st & reg::ST_BUSY) &&
                !(st & reg::ST_GO) && !h.go_pin(),
            "%s: STATUS 0x%08x", label("ABORT", offset, "run not aborted").c_str(), st);
    h.expect_eq(h.rd(reg::RESULT0), 0, label("ABORT", offset, "RESULT0, untested").c_str());
    h.expect_eq(h.rd(reg::RESULT1), 0, label("ABORT", offset, "RESULT1, untested").c_str());
    h.check(h.done_rises() == runs + 1, "%s", label("ABORT", offset, "one run expected").c_str());
    h.check(!h.bus_sel().test_en, "%s", label("ABORT", offset, "test enable left set").c_str());
  }
}

CM_TEST(meet_pin_edge_start_write, kTestTable, 3'000'000) {
  const uint32_t mask = 1u << 0;
  for (int offset = -1; offset <= 1; ++offset) {
    h.configure(0, mask);
    const rm::RunOutcome exp = predict(h, run_cfg(0, mask), mask, {{0, 0x81, 6, 0}});
    const unsigned runs = h.done_rises();
    const Meeting m = write_meets_pin(h, offset, reg::CMD, reg::CMD_START);
    if (offset <= 0)
      h.check(!m.write.err, "%s", label("START", offset, "write ended with PSLVERR").c_str());
    else
      h.check(m.write.err, "%s",
              label("START", offset, "write while busy ended without PSLVERR").c_str());
    h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "%s",
            label("START", offset, "run did not end").c_str());
    h.cycle(40);
    h.check(h.done_rises() == runs + 1 && h.done_pin(), "%s: %u runs",
            label("START", offset, "one run expected").c_str(), h.done_rises() - runs);
    compare_outcome(h, exp, label("START", offset, "run"));
  }
}

// =============================================================================
// APB access held across the controller reset
// =============================================================================
// The master is outside the reset and keeps PSEL and PENABLE high through it.
// The reset input falls in the setup cycle, the first or the second access
// cycle, in either clock phase. A transfer whose second access cycle comes
// before the internal reset asserts completes there. One set up in the cycle
// of the fall is never completed; the master starts it again in the first
// cycle after the reset.
CM_TEST(reset_held_apb_access, kTestTable, 1'000'000) {
  const std::vector<Kept> kept = load_kept_repairs(h);
  for (unsigned v = 0; v < 6; ++v) {
    static const char* const cycle_name[] = {"setup", "first access", "second access"};
    const unsigned phase = v % 3;
    const bool high      = v >= 3;
    const bool running   = v % 2 == 0;
    char what[96];
    std::snprintf(what, sizeof what, "reset in the %s cycle, %s phase, %s", cycle_name[phase],
                  high ? "high" : "low", running ? "during a run" : "idle");

    if (running) {
      h.configure(0, 1u << 2);
      h.start_measured();
      h.cycle(300);
    }
    h.apb_gap(0, 0);
    h.check(h.wait_until([&h] { return h.apb_idle(); }, 64), "APB master busy");
    unsigned ready_in_reset = 0;
    h.on_sample = [&ready_in_reset](Harness& x) {
      if (x.internal_reset() && x.top()->pready_o) ++ready_in_reset;
    };

    // A START while idle must not start a run; a STATUS read during a run
    const unsigned selects = h.test_selects();
    const uint64_t setup   = h.now() + 2;
    const uint64_t fall    = setup + phase;
    const uint64_t rise    = fall + kResetLow;
    unsigned held = ~0u;
    while (h.now() < rise) {
      if (h.now() == setup)
        held = running ? h.apb_post(false, reg::STATUS) : h.apb_post(true, reg::CMD, reg::CMD_START);
      if (high && h.now() + 1 == fall) h.set_rst(false, true);
      if (!high && h.now() == fall) h.set_rst(false);
      h.cycle();
    }
    const uint64_t first = release_reset(h);
    h.note("%s: setup %llu, fall %llu, first cycle after the reset %llu", what,
           (unsigned long long)setup, (unsigned long long)fall, (unsigned long long)first);
    if (phase == 0) {
      h.check(held != ~0u && !h.apb_result(held).done && h.apb_result(held).setup_cycle == setup,
              "%s: held transfer completed", what);
      h.check(h.top()->psel_i && h.top()->penable_i, "%s: master not holding the access", what);
    } else {
      h.check(held != ~0u && h.apb_result(held).done && h.apb_result(held).end_cycle == setup + 2 &&
                  !h.apb_result(held).err,
              "%s: transfer not completed in its second access cycle, before the internal reset",
              what);
    }
    h.expect_eq(ready_in_reset, 0, (std::string(what) + ": PREADY cycles in reset").c_str());
    h.on_sample = nullptr;

    // Started again in the first cycle after the reset
    h.apb_cancel();
    const uint32_t value = 0x100 + v;
    const unsigned w  = h.apb_post(true, reg::PAUSE_LEN, value);
    const unsigned r  = h.apb_post(false, reg::PAUSE_LEN);
    const unsigned s  = h.apb_post(false, reg::STATUS);
    const unsigned c  = h.apb_post(false, reg::CTRL);
    h.wait_apb(c);
    const ApbResult& wr = h.apb_result(w);
    h.check(wr.setup_cycle == first && wr.access_cycles == 2 && !wr.err,
            "%s: first write after the reset set up in %llu (first cycle %llu), %u access "
            "cycles, PSLVERR %d",
            what, (unsigned long long)wr.setup_cycle, (unsigned long long)first,
            wr.access_cycles, int(wr.err));
    h.expect_eq(h.apb_result(r).rdata, value,
                (std::string(what) + ": PAUSE_LEN written in the first cycle").c_str());
    h.expect_eq(h.apb_result(s).rdata, 0, (std::string(what) + ": STATUS after the reset").c_str());
    h.expect_eq(h.apb_result(c).rdata, reg::CTRL_RESET,
                (std::string(what) + ": CTRL after the reset").c_str());
    if (!running)
      h.check(h.test_selects() == selects, "%s: the START held in reset started a run", what);
    h.cycle(60);
    h.check(!h.done_pin() && !h.bus_sel().test_en, "%s: run after the reset", what);
    check_kept(h, kept, what);
  }
}

// =============================================================================
// Fuse transfer held across the controller reset
// =============================================================================
// The fuse controller is outside the reset. A value offered before the
// internal reset asserts is taken at once and may be lost; one offered from
// the cycle of the assertion on, or waiting behind a run or a previous value,
// is held and taken in the first cycle after the reset.
CM_TEST(reset_held_fuse_transfer, kTestTable, 1'000'000) {
  struct Case {
    int  offset;    // first valid cycle from the fall
    bool running;   // offered during a run, so held from well before the fall
    bool behind;    // a second value waits behind one taken 3 cycles before the fall
  };
  const Case cases[] = {{-2, false, false}, {0, false, false}, {1, false, false},
                        {2, false, false},  {0, true, false},  {-1, false, true}};
  const unsigned mems[] = {0, 6, 11, 19, 2, 0};
  const Kept keep{31, 300, make_repair(h.mem(31), 1, 300, 3, -1)};
  fuse_load(h, keep.mem, keep.repair);

  for (unsigned k = 0; k < 6; ++k) {
    const Case& cs    = cases[k];
    const bool high   = k % 2 == 1;
    const unsigned m  = mems[k];
    const unsigned m2 = 11;
    const MemCfg& c   = h.mem(m);
    char what[96];
    std::snprintf(what, sizeof what, "fuse offer at %+d from the fall%s%s, %s phase", cs.offset,
                  cs.running ? ", during a run" : "", cs.behind ? ", behind a value" : "",
                  high ? "high" : "low");
    const Repair old_m  = h.collar_func_repair(m);
    const Repair new_m  = make_repair(c, k & 1u, 20 + 7 * k, 2 + k, int(5 + k));
    const Repair new_m2 = make_repair(h.mem(m2), 0, 40 + k, 1 + k, -1);

    if (cs.running) {
      h.configure(0, 1u << 2);
      h.start_measured();
      h.cycle(200);
    }
    std::vector<Sel> sels;
    const uint64_t fall = h.now() + 40;
    const uint64_t post = cs.running ? h.now() + 1 : fall + uint64_t(int64_t(cs.offset));
    const uint64_t rise = fall + kResetLow;
    const size_t ops    = h.bus_log().size();
    unsigned first_id   = ~0u;
    unsigned held_id    = ~0u;
    while (h.now() < rise) {
      if (h.now() == post) {
        first_id = h.fuse_post(m, new_m);
        if (cs.behind) held_id = h.fuse_post(m2, new_m2);
      }
      if (high && h.now() + 1 == fall) h.set_rst(false, true);
      if (!high && h.now() == fall) h.set_rst(false);
      h.cycle();
    }
    if (!cs.behind) held_id = cs.offset >= int(kAssert) || cs.running ? first_id : ~0u;
    const uint64_t first = release_reset(h);
    h.on_sample = [&sels](Harness& x) { sels.push_back(x.bus_sel()); };
    h.cycle(12);
    h.on_sample = nullptr;
    h.fuse_cancel();

    // Taken before the internal reset: at once, then either whole or lost
    if (cs.offset < int(kAssert) && !cs.running) {
      const FuseTxn& t = h.fuse_txn(first_id);
      h.check(t.done && t.accept_cycle == post, "%s: value offered in %llu taken in %llu (%d)",
              what, (unsigned long long)post, (unsigned long long)t.accept_cycle, int(t.done));
      const Repair now = h.collar_func_repair(m);
      h.check(now == old_m || now == new_m, "%s: collar %u repair %s, neither old nor new", what,
              m, now.describe().c_str());
      check_landing(h, m, 20 + 7 * k, now, what);
    }

    // Held through the reset: taken in its first cycle and sent with the fuse
    // timing, the selection in cycle 2 and REPAIR in cycle 3
    if (held_id == ~0u) continue;
    const unsigned hm  = cs.behind ? m2 : m;
    const Repair& want = cs.behind ? new_m2 : new_m;
    const FuseTxn& t   = h.fuse_txn(held_id);
    h.check(t.done && t.accept_cycle == first,
            "%s: held value taken in cycle %llu (%d), first cycle after the reset %llu", what,
            (unsigned long long)t.accept_cycle, int(t.done), (unsigned long long)first);
    unsigned loads = 0;
    for (size_t i = ops; i < h.bus_log().size(); ++i) {
      const BusOp& op = h.bus_log()[i];
      if (op.cmd != Cmd::REPAIR || op.cycle < first) continue;
      ++loads;
      h.check(op.cycle == first + kFuseCmd && op.sel.mem_id == hm && !op.sel.test_en &&
                  (op.data[0] & ((uint64_t{1} << kRepairW) - 1)) == want.pack(),
              "%s: REPAIR in cycle %llu (expected %llu) for memory %u, sel 0x%02x", what,
              (unsigned long long)op.cycle, (unsigned long long)(first + kFuseCmd), hm,
              op.sel.bits());
    }
    h.check(loads == 1, "%s: %u repair loads after the reset", what, loads);
    if (sels.size() > kFuseSel)
      h.check(sels[kFuseSel].mem_id == hm && !sels[kFuseSel].test_en,
              "%s: selection 0x%02x in cycle 2 of the load", what, sels[kFuseSel].bits());
    h.check(h.collar_func_repair(hm) == want, "%s: collar %u repair %s, sent %s", what, hm,
            h.collar_func_repair(hm).describe().c_str(), want.describe().c_str());
    check_landing(h, hm, cs.behind ? 40 + k : 20 + 7 * k, want, what);
  }
  check_kept(h, {keep}, "after the fuse resets");
}

// =============================================================================
// Export nibble held by a stalled receiver across the controller reset
// =============================================================================
// The receiver stalls on a group's last nibble, in mid-group, or on a first
// nibble; the reset falls and ready rises in the cycle in which the internal
// reset asserts. Nothing is transferred from the fall on, the cut group never
// gets its last nibble, and the next run's stream starts with a first nibble
// and matches the model.
CM_TEST(reset_held_export_nibble, kTestTable, 10'000'000) {
  const std::vector<Kept> kept = load_kept_repairs(h);
  const unsigned mem = 2;
  for (unsigned v = 0; v < 3; ++v) {
    const char* where = v == 0 ? "stalled on a last nibble"
                        : v == 1 ? "stalled in mid-group"
                                 : "stalled on a first nibble";
    StreamRun a = prepare_stream(h, mem, 16);
    start_stream(h, a, 100);
    Vcm_tb_top* top = h.top();
    auto stall_point = [&]() {
      if (!top->exp_valid_o) return false;
      const size_t sent = h.exp_beats().size() - a.first_beat;
      size_t in_group = 0;
      for (size_t i = h.exp_beats().size(); i > a.first_beat; --i) {
        if (h.exp_beats()[i - 1].last) break;
        ++in_group;
        if (h.exp_beats()[i - 1].first) break;
      }
      if (v == 0) return bool(top->exp_last_o) && !top->exp_first_o && in_group >= 1;
      if (v == 1) return !top->exp_last_o && !top->exp_first_o && in_group >= 2;
      return bool(top->exp_first_o) && sent > 0;
    };
    if (!h.check(h.wait_until(stall_point, h.run_cycles_bound(1u << mem) * 2), "%s: not reached",
                 where))
      return;

    // Receiver stalls
    h.sink_ready(100, 0);
    const size_t sent        = h.exp_beats().size();
    const unsigned withdrawn = h.exp_withdrawals();
    const unsigned changed   = h.exp_payload_changes();
    h.cycle(3 + h.rng().below(6));
    h.check(top->exp_valid_o && h.exp_beats().size() == sent && h.exp_withdrawals() == withdrawn &&
                h.exp_payload_changes() == changed,
            "%s: nibble not held while ready is low", where);

    // Reset, with ready raised as the internal reset asserts
    if (v == 1) {
      h.set_rst(false, true);
      h.cycle();
    } else {
      h.set_rst(false);
    }
    const uint64_t fall = h.now();
    h.cycle(kAssert);
    h.sink_ready(100, 100);
    h.cycle(kResetLow - kAssert);
    release_reset(h);
    h.cycle(50);
    size_t after_fall = 0;
    for (size_t i = a.first_beat; i < h.exp_beats().size(); ++i)
      after_fall += h.exp_beats()[i].cycle >= fall;
    h.expect_eq(after_fall, 0, (std::string(where) + ": nibbles transferred from the fall on").c_str());
    h.check(!top->exp_valid_o, "%s: export valid after the reset", where);

    // The receiver's view: whole groups as the model gives them, then the cut one
    diag::StreamDecoder dec(h.table());
    for (size_t i = a.first_beat; i < h.exp_beats().size(); ++i) dec.push(nibble_of(h.exp_beats()[i]));
    for (const std::string& e : dec.errors()) h.error("%s: decoder: %s", where, e.c_str());
    h.check(dec.in_group() == (v != 2), "%s: cut group open %d", where, int(dec.in_group()));
    if (v != 2)
      h.check(!h.exp_beats().back().last, "%s: cut group carries a last flag", where);
    h.check(dec.groups().size() < a.groups.size(), "%s: every group sent before the reset",
            where);
    for (size_t i = 0; i < std::min(dec.groups().size(), a.groups.size()); ++i) {
      const diag::Group& g = dec.groups()[i];
      const diag::Group& e = a.groups[i];
      bool same = same_group_header(g, e) && g.records.size() == e.records.size();
      for (size_t r = 0; same && r < g.records.size(); ++r)
        same = g.records[r].same_content(e.records[r]);
      h.check(same, "%s: group %zu before the reset differs from the model", where, i);
    }
    check_kept(h, kept, where);

    // Next run on a slow receiver
    StreamRun b = prepare_stream(h, mem, 10);
    start_stream(h, b, 50);
    h.check(h.wait_run_end(h.run_cycles_bound(1u << mem) * 8) != 0, "%s: next run did not end",
            where);
    h.sink_ready(100, 100);
    h.cycle(40);
    h.check(h.exp_beats().size() > b.first_beat && h.exp_beats()[b.first_beat].first,
            "%s: next run's stream does not start with a first nibble", where);
    const unsigned dropped = dec.dropped_groups();
    for (size_t i = b.first_beat; i < h.exp_beats().size(); ++i) dec.push(nibble_of(h.exp_beats()[i]));
    for (const std::string& e : dec.errors()) h.error("%s: decoder: %s", where, e.c_str());
    h.expect_eq(dec.dropped_groups() - dropped, v != 2 ? 1 : 0,
                (std::string(where) + ": cut groups dropped by the receiver").c_str());
    const size_t n = h.exp_beats().size() - b.first_beat;
    bool same = n == b.stream.size();
    for (size_t i = 0; same && i < n; ++i) {
      const ExpBeat& x        = h.exp_beats()[b.first_beat + i];
      const diag::Nibble& y   = b.stream[i];
      same = (x.data & 0xfu) == y.data && x.first == y.first && x.last == y.last;
    }
    h.check(same, "%s: next run sent %zu nibbles, model %zu, or they differ", where, n,
            b.stream.size());
    h.expect_eq(h.rd(reg::GRP_CNT), b.groups.size(), (std::string(where) + ": GRP_CNT").c_str());
    h.expect_eq(h.rd(reg::REC_CNT), b.records, (std::string(where) + ": REC_CNT").c_str());
    compare_outcome(h, b.exp, std::string(where) + ": next run");
  }
}

// =============================================================================
// Signature offer held by a stalled fuse controller across the controller reset
// =============================================================================
// Memory 0 is repaired by the run and its signature waits on ready low. The
// reset falls, and ready rises in the cycle in which the internal reset
// asserts: nothing is transferred, valid stays low after the reset, and the
// collar keeps the repair the run loaded. The next run offers the signature
// again.
CM_TEST(reset_held_signature_offer, kTestTable, 2'000'000) {
  const uint32_t mask = 1u << 0;
  const uint32_t ctrl = reg::CTRL_REPAIR_EN;
  const std::vector<StuckCell> faults = {{0, 0x66, 5, 0}};
  const std::vector<Kept> kept = load_kept_repairs(h);
  for (unsigned v = 0; v < 2; ++v) {
    const char* what = v ? "reset in the high phase" : "reset in the low phase";
    h.configure(ctrl, mask);
    const rm::RunOutcome exp = predict(h, run_cfg(ctrl, mask), mask, faults);
    const rm::MemRun& run = exp.mems[0];
    if (!h.check(run.sig_offered && run.repair_loaded, "%s: model offers no signature", what))
      return;
    const uint64_t sig = uint64_t{0} | (uint64_t(unsigned(run.sig_status)) << 5) |
                         (run.sig_repair.pack() << 7);
    h.sink_ready(0, 100);
    const unsigned taken = h.sig_transfers();
    h.start_measured();
    Vcm_tb_top* top = h.top();
    if (!h.check(h.wait_until([top] { return bool(top->sig_valid_o); }, h.run_cycles_bound(mask)),
                 "%s: no signature offered", what))
      return;
    h.cycle(5 + h.rng().below(8));
    h.check(top->sig_valid_o && (top->sig_o & ((uint64_t{1} << 55) - 1)) == sig,
            "%s: signature 0x%014llx, model 0x%014llx", what,
            (unsigned long long)(top->sig_o & ((uint64_t{1} << 55) - 1)),
            (unsigned long long)sig);

    if (v) {
      h.set_rst(false, true);
      h.cycle();
    } else {
      h.set_rst(false);
    }
    h.cycle(kAssert);
    h.sink_ready(100, 100);
    h.cycle(kResetLow - kAssert);
    release_reset(h);
    h.cycle(40);
    h.expect_eq(h.sig_transfers() - taken, 0, (std::string(what) + ": signature transfers").c_str());
    h.check(!top->sig_valid_o && !h.done_pin(), "%s: signature valid or done after the reset",
            what);
    h.check(h.collar_func_repair(0) == exp.func_repair[0], "%s: collar 0 repair %s, run loaded %s",
            what, h.collar_func_repair(0).describe().c_str(),
            exp.func_repair[0].describe().c_str());
    check_landing(h, 0, h.mem(0).logical_row(run.sig_repair.row_en[0] ? run.sig_repair.row[0]
                                                                         : run.sig_repair.row[1]),
                  exp.func_repair[0], what);
    check_kept(h, kept, what);

    // The next run offers it again and it is taken once
    const rm::RunOutcome again = predict(h, run_cfg(ctrl, mask), mask, faults);
    const unsigned before = h.sig_transfers();
    h.configure(ctrl, mask);
    h.start_measured();
    h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "%s: next run did not end", what);
    h.check(h.sig_transfers() == before + 1 && again.mems[0].sig_offered,
            "%s: %u signatures taken in the next run", what, h.sig_transfers() - before);
    compare_outcome(h, again, std::string(what) + ": next run");
  }
}

// A store write that meets the pin edge lands one edge after its access
// cycle, which is exactly the first cycle in which the program check reads
// the store. Word 0 turns into a read ahead of the first element, which the
// check refuses.
CM_TEST(meet_pin_edge_ucode_write, kTestTable, 3'000'000) {
  const uint32_t mask = 1u << 0;
  for (int offset = -1; offset <= 1; ++offset) {
    h.load_ucode({uc_elem(false, false), uc_write(false), uc_elem(false, false), uc_read(false),
                  uc_end()});
    h.configure(reg::CTRL_ALG, mask);
    const Meeting m = write_meets_pin(h, offset, reg::UCODE, uc_read(false));
    // A refused program has ended the run by now, a good one may still run
    if (m.done_rise == 0) {
      h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "offset %d: run did not end",
              offset);
    }
    h.cycle(40);
    const uint32_t err = h.rd(reg::ERROR);
    if (offset <= 0) {
      h.check(!m.write.err && (err & reg::ERR_EMPTY_ELEM) != 0,
              "offset %d: store write not applied to the run (ERROR 0x%x)", offset, err);
    } else {
      h.check(m.write.err && err == 0, "offset %d: write while busy applied (ERROR 0x%x)", offset,
              err);
    }
  }
}

// A PAUSE_LEN write meeting the pin edge. A retention cell of memory 0 decays
// in a pause of 300 cycles and not in one of 40, so the pause that applies
// shows in the result as well as in the idle gaps of the run.
CM_TEST(meet_pin_edge_pause_len_write, kTestTable, 3'000'000) {
  const uint32_t mask      = 1u << 0;
  const uint32_t ctrl      = reg::CTRL_ALG;
  const uint32_t old_pause = 40;
  const uint32_t new_pause = 300;
  const std::vector<uint32_t> program = {
      uc_elem(false, false), uc_write(false), uc_elem(false, false, true),
      uc_elem(false, false), uc_read(false),  uc_write(true),
      uc_elem(false, false, true), uc_elem(true, false), uc_read(true),
      uc_end()};
  const Fault decay = Fault::retention(cell_of(h.mem(0), 0x2c, 3), 1);

  for (int offset = -1; offset <= 1; ++offset) {
    const bool applies = offset <= 0;
    h.load_ucode(program);
    h.configure(ctrl, mask, old_pause);
    rm::RunCfg cfg = run_cfg(ctrl, mask);
    cfg.pause_len  = applies ? new_pause : old_pause;
    for (size_t i = 0; i < program.size(); ++i) cfg.ucode[i] = uint8_t(program[i]);
    const rm::RunOutcome exp = predict_faults(h, cfg, mask, {{0u, decay}});
    h.check(exp.mems[0].result == (applies ? rm::Result::FAIL : rm::Result::PASS),
            "%s: model result %s", label("PAUSE_LEN", offset, "retention cell").c_str(),
            rm::result_name(exp.mems[0].result));
    const unsigned runs = h.done_rises();
    h.clear_logs();

    const Meeting m = write_meets_pin(h, offset, reg::PAUSE_LEN, new_pause);
    if (applies)
      h.check(!m.write.err, "%s", label("PAUSE_LEN", offset, "write ended with PSLVERR").c_str());
    else
      h.check(m.write.err, "%s",
              label("PAUSE_LEN", offset, "write while busy ended without PSLVERR").c_str());
    h.check(h.wait_run_end(h.run_cycles_bound(mask) + 64ull * new_pause) != 0, "%s",
            label("PAUSE_LEN", offset, "run did not end").c_str());
    h.cycle(40);
    h.check(h.done_rises() == runs + 1 && h.done_pin(), "%s: %u runs",
            label("PAUSE_LEN", offset, "one run expected").c_str(), h.done_rises() - runs);
    const std::string what = label("PAUSE_LEN", offset, applies ? "new pause" : "old pause");
    compare_outcome(h, exp, what);
    compare_gaps(h, exp, 0, what);
    h.expect_eq(h.rd(reg::PAUSE_LEN), applies ? new_pause : old_pause,
                label("PAUSE_LEN", offset, "register after the run").c_str());
  }
}
