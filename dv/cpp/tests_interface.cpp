// =============================================================================
// tests_interface.cpp : cycle-exact port, register and meeting rules
// =============================================================================

#include <algorithm>
#include <array>
#include <climits>
#include <cstdio>
#include <functional>
#include <map>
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
using cm::test::cell;
using cm::test::check_landing;
using cm::test::run_cfg;
using cm::test::spare_col_cell;
using cm::test::spare_row_cell;
namespace rm = cm::ref;

namespace {

// =============================================================================
// Timing
// =============================================================================
// Cycle c runs from rising edge c to edge c + 1. An access happens in its
// first access cycle, which ends one cycle before the transfer completes. A
// pin edge happens in cycle P + 2, P being the cycle whose ending edge first
// samples the pin high.
constexpr unsigned kSyncEdges  = 2;
constexpr unsigned kPinPulse   = 4;
constexpr unsigned kAbortDone  = 24;
constexpr unsigned kFuseSel    = 2;
constexpr unsigned kFuseCmd    = 3;
constexpr uint64_t kSigMask    = (uint64_t{1} << 55) - 1;
constexpr uint64_t kRepairMask = (uint64_t{1} << kRepairW) - 1;

using FaultList = std::vector<std::pair<unsigned, Fault>>;

// Releases the reset input in the low phase of the next cycle; returns with
// now() at the first cycle after the internal reset releases
uint64_t release_reset(Harness& h) {
  h.set_rst(true);
  h.cycle(kSyncEdges);
  return h.now();
}

// =============================================================================
// Reference model
// =============================================================================
cm::test::RunSeed seeds{8191, 4111, 131071};

rm::RunOutcome predict(Harness& h, const rm::RunCfg& cfg, uint32_t touch, const FaultList& faults) {
  return cm::test::predict_faults(h, cfg, touch, faults, seeds);
}

// Controller-side reads and writes of a run, in issue order
std::vector<BusOp> issued_ops(const Harness& h, size_t from) {
  std::vector<BusOp> v;
  for (size_t i = from; i < h.bus_log().size(); ++i)
    if (h.bus_log()[i].cmd == Cmd::READ || h.bus_log()[i].cmd == Cmd::WRITE)
      v.push_back(h.bus_log()[i]);
  return v;
}

// Failing reads among the first issued operations of the model, which must
// match the bus in kind and address
uint64_t model_fails_of_prefix(Harness& h, const rm::MemRun& run, const std::vector<BusOp>& seen,
                               const char* what) {
  std::vector<const rm::BusOp*> ops;
  for (const rm::BusOp& b : run.ops)
    if (b.kind != rm::BusKind::REPAIR) ops.push_back(&b);
  uint64_t fails = 0;
  unsigned bad = 0;
  h.check(seen.size() <= ops.size(), "%s: %zu operations issued, model has %zu", what,
          seen.size(), ops.size());
  for (size_t i = 0; i < std::min(seen.size(), ops.size()); ++i) {
    const bool same =
        unsigned(seen[i].cmd) == unsigned(ops[i]->kind) && seen[i].addr == ops[i]->addr;
    if (!same && bad++ < 3)
      h.error("%s: operation %zu cmd %u addr 0x%x, model cmd %u addr 0x%x", what, i,
              unsigned(seen[i].cmd), seen[i].addr, unsigned(ops[i]->kind), ops[i]->addr);
    fails += ops[i]->fail;
  }
  return fails;
}

// =============================================================================
// Repairs
// =============================================================================
Repair make_repair(const MemCfg& c, unsigned spare, uint32_t lrow, unsigned pos) {
  Repair r;
  r.row_en[spare] = true;
  r.row[spare]    = c.phys_row(lrow % c.rows());
  r.io_en[0]      = true;
  r.io_pos[0]     = pos % c.width;
  return r;
}


// =============================================================================
// Runs started by the pin
// =============================================================================
constexpr int64_t kBehind = INT64_MIN;

struct Access {
  bool     write = false;
  uint32_t addr  = 0;
  uint32_t data  = 0;
  int64_t  at    = kBehind;   // first access cycle from the pin edge, or right behind the previous
};

struct PinRun {
  uint64_t               edge = 0;   // cycle of the pin edge
  uint64_t               done = 0;   // first cycle with done high after the edge
  uint64_t               irq  = 0;   // first cycle with irq high after the edge
  std::vector<ApbResult> access;
};

// Pin edge in a cycle a few cycles ahead. The first access happens in cycle
// edge + offset, the others in their own cycle or right behind the previous
// one. The run is followed to its end; extra is called in every cycle.
PinRun pin_run(Harness& h, int64_t offset, const std::vector<Access>& accesses, uint64_t bound,
               const std::function<void(Harness&, const PinRun&)>& extra = nullptr) {
  PinRun r;
  h.set_start_pin(false);
  h.apb_gap(0, 0);
  h.check(h.wait_until([&h] { return h.apb_idle(); }, 64), "APB master busy");
  h.cycle(kPinPulse);
  r.edge = h.now() + 12 + uint64_t(offset < 0 ? -offset : 0);
  const uint64_t pin_at = r.edge - kSyncEdges;
  bool low = false;
  h.on_sample = [&r, &low, pin_at, &extra](Harness& x) {
    const uint64_t next = x.now() + 1;
    x.set_start_pin(next >= pin_at && next < pin_at + kPinPulse);
    if (x.now() > r.edge + 1) {
      if (!x.done_pin())
        low = true;
      else if (low && r.done == 0)
        r.done = x.now();
      if (x.irq() && r.irq == 0) r.irq = x.now();
    }
    if (extra) extra(x, r);
  };
  std::vector<unsigned> ids;
  for (size_t i = 0; i < accesses.size(); ++i) {
    const Access& a = accesses[i];
    const int64_t aim = i == 0 ? offset : a.at;
    if (aim == kBehind) {
      ids.push_back(h.apb_post(a.write, a.addr, a.data));
      continue;
    }
    if (!ids.empty()) h.wait_apb(ids.back());
    const uint64_t end = uint64_t(int64_t(r.edge) + aim) + 1;
    ids.push_back(h.apb_post_ending_at(end, a.write, a.addr, a.data));
    h.wait_apb(ids.back());
    h.check(h.apb_result(ids.back()).end_cycle == uint64_t(int64_t(r.edge) + aim) + 1,
            "access %zu ended in cycle %llu, aimed at %llu", i,
            (unsigned long long)h.apb_result(ids.back()).end_cycle,
            (unsigned long long)(int64_t(r.edge) + aim + 1));
  }
  for (unsigned id : ids) h.wait_apb(id);
  for (unsigned id : ids) r.access.push_back(h.apb_result(id));
  h.check(h.wait_until([&r, &h] { return r.done != 0 && h.now() > r.done + 4; }, bound),
          "pin run from cycle %llu did not end", (unsigned long long)r.edge);
  h.on_sample = nullptr;
  h.set_start_pin(false);
  return r;
}

uint64_t pin_run_length(Harness& h, uint64_t bound) {
  const PinRun r = pin_run(h, 0, {}, bound);
  return r.done ? r.done - r.edge : 0;
}

std::string at(const char* what, int64_t offset) {
  char buf[128];
  std::snprintf(buf, sizeof buf, "%s at %+lld", what, (long long)offset);
  return buf;
}

}  // namespace

// =============================================================================
// SPARE and START
// =============================================================================
// Spare row 1 and spare column 0 of memory 0 are bad, so the spare run leaves
// SPARE set. START of a clean run on memory 2 clears it, and a run without
// spare passes leaves it zero.
CM_TEST(regs_spare_cleared_by_start, kTestTable, 4'000'000) {
  const MemCfg& c = h.mem(0);
  FaultList faults = {{0u, Fault::stuck(cell(c, 50, 0, 2), 1)}};
  for (unsigned b : {0u, 2u, 4u})
    faults.push_back({0u, Fault::stuck(spare_row_cell(c, 1, 0, b), 1)});
  for (unsigned r : {9u, 70u, 130u})
    faults.push_back({0u, Fault::stuck(spare_col_cell(c, r, 0, 0), 0)});
  const uint32_t ctrl = reg::CTRL_SPARE_EN;

  const rm::RunOutcome a = predict(h, run_cfg(ctrl, 1u << 0), 1u << 0, faults);
  h.check(a.mems[0].spare_run && a.spare_bits == (0x2u | 0x4u), "model SPARE 0x%x", a.spare_bits);
  h.configure(ctrl, 1u << 0);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(1u << 0) * 4) != 0, "spare run did not end");
  h.expect_eq(h.rd(reg::SPARE), a.spare_bits, "SPARE after the run with spare passes");

  const rm::RunOutcome b = predict(h, run_cfg(ctrl, 1u << 2), 1u << 2, {});
  h.check(!b.mems[2].spare_run && b.spare_bits == 0, "model runs spare passes on a clean memory");
  h.configure(ctrl, 1u << 2);
  h.apb_gap(0, 0);
  h.start_measured();
  h.expect_eq(h.rd(reg::SPARE), 0, "SPARE right after START");
  h.check(h.wait_run_end(h.run_cycles_bound(1u << 2)) != 0, "clean run did not end");
  h.expect_eq(h.rd(reg::SPARE), b.spare_bits, "SPARE after a run without spare passes");
  h.check(h.result(2) == Result::PASS && h.go_pin(), "clean memory 2 did not pass");
}

// =============================================================================
// Collar reset
// =============================================================================
// Functional writes in every cycle around a collar reset of memory 2. The
// internal reset is active from the second edge after the input falls to the
// second after it rises: writes in those cycles never reach the macro, and
// the one in the first cycle after the release does.
CM_TEST(reset_collar_func_access_ignored, kTestTable, 200000) {
  const unsigned mem = 2;
  const MemCfg& c    = h.mem(mem);
  const unsigned span = 16;
  const uint32_t base = 0x40;
  std::vector<Word> before(span);
  for (unsigned k = 0; k < span; ++k) {
    before[k] = h.rng().word(c.width);
    h.func_write(mem, base + k, before[k]);
  }
  h.cycle(4);

  const uint64_t start = h.now();
  const uint64_t fall  = start + 2;
  const uint64_t rise  = fall + 6;
  const size_t first   = h.macro_log().size();
  std::vector<Word> data(span);
  for (unsigned k = 0; k < span; ++k) {
    if (h.now() == fall) h.set_collar_rst(mem, false);
    if (h.now() == rise) h.set_collar_rst(mem, true);
    data[k] = h.rng().word(c.width);
    h.func_drive(mem, true, base + k, data[k]);
    h.cycle();
  }
  h.cycle(4);

  for (unsigned k = 0; k < span; ++k) {
    const uint64_t cyc = start + k;
    const bool in_reset = cyc >= fall + kSyncEdges && cyc <= rise + kSyncEdges - 1;
    unsigned hits = 0;
    for (size_t i = first; i < h.macro_log().size(); ++i) {
      const MacroAccess& m = h.macro_log()[i];
      hits += m.mem == mem && m.cycle == cyc && m.write && !m.test && m.addr == base + k;
    }
    h.check(hits == (in_reset ? 0u : 1u),
            "write in cycle %+lld from the fall (collar reset %s): %u macro writes",
            (long long)(cyc - fall), in_reset ? "active" : "inactive", hits);
    const Word back = h.func_read(mem, base + k);
    h.check(back == masked(in_reset ? before[k] : data[k], c.width),
            "address 0x%x written in cycle %+lld from the fall reads %s", base + k,
            (long long)(cyc - fall), to_hex(back, c.width).c_str());
  }
}

// A fuse value for memory 2 whose REPAIR reaches the collar while its internal
// reset is active is lost and must be sent again. The REPAIR comes in cycle 3
// from the fuse transfer; the collar reset input rises so that the command
// falls in the middle of the reset, in its last cycle, or in the first cycle
// after the release.
CM_TEST(reset_collar_repair_load_lost, kTestTable, 300000) {
  const unsigned mem = 2;
  const MemCfg& c    = h.mem(mem);
  struct Case {
    int  cmd_from_rise;   // REPAIR cycle minus the cycle in which the input rises
    bool lost;
  };
  const Case cases[] = {{-2, true}, {1, true}, {2, false}};
  unsigned k = 0;
  for (const Case& cs : cases) {
    char what[96];
    std::snprintf(what, sizeof what, "REPAIR %+d cycles from the collar reset rise",
                  cs.cmd_from_rise);
    const uint32_t lrow = 30 + 7 * k;
    const Repair r = make_repair(c, k & 1u, lrow, 5 + k);
    ++k;

    h.set_collar_rst(mem, false);
    h.cycle(6);
    const uint64_t a    = h.now() + 8;
    const uint64_t cmd  = a + kFuseCmd;
    const uint64_t rise = uint64_t(int64_t(cmd) - cs.cmd_from_rise);
    const size_t ops    = h.collar_log().size();
    unsigned id = ~0u;
    while (h.now() < std::max(cmd, rise) + 6) {
      if (h.now() == a) id = h.fuse_post(mem, r);
      if (h.now() == rise) h.set_collar_rst(mem, true);
      h.cycle();
    }
    h.check(id != ~0u && h.fuse_txn(id).done && h.fuse_txn(id).accept_cycle == a,
            "%s: fuse value not taken in cycle %llu", what, (unsigned long long)a);
    unsigned loads = 0;
    for (size_t i = ops; i < h.collar_log().size(); ++i) {
      const BusOp& op = h.collar_log()[i];
      if (op.cmd != Cmd::REPAIR || op.where != int(mem)) continue;
      ++loads;
      h.check(op.cycle == cmd && (op.data[0] & kRepairMask) == r.pack(),
              "%s: REPAIR at the collar in cycle %llu, expected %llu", what,
              (unsigned long long)op.cycle, (unsigned long long)cmd);
    }
    h.check(loads == 1, "%s: %u REPAIR commands at the collar", what, loads);
    check_landing(h, mem, lrow, cs.lost ? Repair{} : r, what);
    if (cs.lost) {
      h.fuse_post(mem, r);
      h.cycle(12);
      check_landing(h, mem, lrow, r, std::string(what) + ", sent again");
    }
  }
}

// =============================================================================
// Start pin
// =============================================================================
// The pin is low through the reset and rises in the first, second or third
// cycle after the internal reset releases. High at the first edge after the
// release, it has not been sampled low and is ignored. Otherwise the edge
// happens in P + 2 and sets BUSY at the edge ending P + 3, so a STATUS read
// in P + 3 returns BUSY clear and one in P + 4 BUSY set.
CM_TEST(pins_start_edge_after_reset, kTestTable, 600000) {
  struct Case {
    unsigned high_from;   // pin high from the first cycle after the release plus this
    int      read_at;     // STATUS read in P + read_at, or no read
  };
  const Case cases[] = {{0, 0}, {1, 3}, {1, 4}, {2, 4}};
  for (const Case& cs : cases) {
    char what[96];
    std::snprintf(what, sizeof what, "pin high from release + %u", cs.high_from);
    h.on_sample = nullptr;
    h.set_start_pin(false);
    h.set_rst(false);
    h.cycle(4);
    const uint64_t first   = release_reset(h);
    const uint64_t pin_at  = first + cs.high_from;
    const unsigned selects = h.test_selects();
    h.set_start_pin(pin_at <= first);
    h.on_sample = [pin_at](Harness& x) { x.set_start_pin(x.now() + 1 >= pin_at); };
    if (cs.read_at > 0) {
      const uint64_t access = pin_at + unsigned(cs.read_at);
      const unsigned id = h.apb_post_ending_at(access + 1, false, reg::STATUS);
      h.wait_apb(id);
      const ApbResult& r = h.apb_result(id);
      h.check(r.end_cycle == access + 1 && !r.err, "%s: STATUS read not at the aimed cycle", what);
      const bool busy = r.rdata & reg::ST_BUSY;
      h.check(busy == (cs.read_at >= 4), "%s: STATUS read in P + %d returned 0x%08x", what,
              cs.read_at, r.rdata);
    }
    h.cycle(40);
    if (cs.high_from == 0) {
      h.check(h.test_selects() == selects && !h.done_pin() && !(h.rd(reg::STATUS) & reg::ST_BUSY),
              "%s: the pin high at the first edge after the reset started a run", what);
      // Sampled low, its next edge starts a run
      h.on_sample = nullptr;
      h.set_start_pin(false);
      h.cycle(4);
      h.set_start_pin(true);
      h.cycle(40);
      h.check(h.rd(reg::STATUS) & reg::ST_BUSY, "%s: next edge started no run", what);
    } else {
      h.check(h.rd(reg::STATUS) & reg::ST_BUSY, "%s: the edge started no run", what);
    }
    h.on_sample = nullptr;
    const ApbResult ab = h.apb_write(reg::CMD, reg::CMD_ABORT);
    h.check(!ab.err, "%s: ABORT ended with PSLVERR", what);
    h.check(h.wait_until([&h] { return h.done_pin(); }, 64), "%s: aborted run did not end", what);
    h.set_start_pin(false);
    h.cycle(4);
  }
}

// A START run of memory 0 ends in cycle L, and a pin pulse makes its edge
// happen in L - 1, L or L + 1. Only the edge after the run's last cycle
// starts a second run.
CM_TEST(meet_pin_edge_and_run_end, kTestTable, 600000) {
  const uint32_t mask = 1u << 0;
  h.configure(0, mask);
  h.apb_gap(0, 0);
  const uint64_t s0 = h.start_measured();
  const uint64_t d0 = h.wait_run_end(h.run_cycles_bound(mask));
  h.check(d0 > s0 + 20, "reference run too short");
  const uint64_t d = d0 - s0;

  for (int off = -1; off <= 1; ++off) {
    h.cycle(8);
    const unsigned selects = h.test_selects();
    h.apb_gap(0, 0);
    const uint64_t s     = h.start_measured();
    const uint64_t last  = s + d - 1;
    const uint64_t p     = uint64_t(int64_t(last) + off) - kSyncEdges;
    uint64_t done_rise   = 0;
    bool low             = false;
    h.on_sample = [p, &done_rise, &low](Harness& x) {
      const uint64_t next = x.now() + 1;
      x.set_start_pin(next >= p && next < p + kPinPulse);
      if (!x.done_pin())
        low = true;
      else if (low && done_rise == 0)
        done_rise = x.now();
    };
    h.check(h.wait_until([&] { return h.now() > p + 60; }, d + 200), "pin pulse not reached");
    h.on_sample = nullptr;
    h.set_start_pin(false);
    h.check(done_rise == last + 1, "edge at %+d: run ended with done in cycle %llu, expected %llu",
            off, (unsigned long long)done_rise, (unsigned long long)(last + 1));
    if (off <= 0) {
      h.check(h.test_selects() == selects + 1 && h.done_pin() &&
                  !(h.rd(reg::STATUS) & reg::ST_BUSY),
              "%s", at("pin edge in the run's last cycle", off).c_str());
    } else {
      h.check(h.test_selects() == selects + 2 || (h.rd(reg::STATUS) & reg::ST_BUSY),
              "%s", at("pin edge after the run's last cycle started no run", off).c_str());
      h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "second run did not end");
    }
  }
}

// =============================================================================
// Fuse port
// =============================================================================
// A value for an absent memory is sent like any other: its selection in
// cycle 2 and its REPAIR in cycle 3, with zero address, and no collar takes
// it. While a value is sent the controller is idle: configuration writes in
// each cycle of the send end without error and apply, and BUSY stays clear.
CM_TEST(fuse_load_idle_and_absent_memory, kTestTable, 200000) {
  unsigned absent = 0;
  while (absent < kNumMems && h.mem(absent).present) ++absent;
  if (!h.check(absent < kNumMems, "no absent memory in the table")) return;
  std::array<Repair, kNumMems> before{};
  for (unsigned id : h.present()) before[id] = h.collar_func_repair(id);

  Repair r;
  r.row_en[0] = true;
  r.row[0]    = 0x2a5;
  r.row_en[1] = true;
  r.row[1]    = 0x13c;
  r.io_en[1]  = true;
  r.io_pos[1] = 0x5b;
  const size_t ops = h.bus_log().size();
  std::map<uint64_t, Sel> sels;
  const uint64_t a = h.now() + 4;
  unsigned id = ~0u;
  h.on_sample = [&sels](Harness& x) { sels[x.now()] = x.bus_sel(); };
  while (h.now() < a + 10) {
    if (h.now() == a) id = h.fuse_post(absent, r);
    h.cycle();
  }
  h.on_sample = nullptr;
  h.check(id != ~0u && h.fuse_txn(id).done && h.fuse_txn(id).accept_cycle == a,
          "value for absent memory %u not taken at once", absent);
  const Sel s2 = sels[a + kFuseSel];
  h.check(!s2.test_en && s2.mem_id == absent && s2.ovr == 0,
          "selection 0x%02x in cycle 2 of the send, expected memory %u", s2.bits(), absent);
  unsigned loads = 0;
  for (size_t i = ops; i < h.bus_log().size(); ++i) {
    const BusOp& op = h.bus_log()[i];
    if (op.cmd != Cmd::REPAIR) continue;
    ++loads;
    Word want = zero_word();
    want[0]   = r.pack();
    h.check(op.cycle == a + kFuseCmd && op.sel.mem_id == absent && !op.sel.test_en &&
                op.addr == 0 && op.data == want,
            "REPAIR for absent memory %u in cycle %llu (expected %llu), sel 0x%02x addr 0x%x "
            "data 0x%llx",
            absent, (unsigned long long)op.cycle, (unsigned long long)(a + kFuseCmd),
            op.sel.bits(), op.addr, (unsigned long long)op.data[0]);
  }
  h.check(loads == 1, "%u REPAIR commands for one value", loads);
  for (unsigned m : h.present())
    h.check(h.collar_func_repair(m) == before[m], "collar %u took the value for memory %u", m,
            absent);

  // Accesses in each cycle of a send to memory 6
  const Repair r6 = make_repair(h.mem(6), 1, 44, 17);
  for (unsigned kind = 0; kind < 2; ++kind) {
    for (unsigned k = 0; k <= kFuseCmd; ++k) {
      const uint64_t t     = h.now() + 8;
      const uint32_t value = 0x8u | (k & 3u);
      h.on_sample = [t, &r6](Harness& x) {
        if (x.now() + 1 == t) x.fuse_post(6, r6);
      };
      const unsigned w = kind == 0 ? h.apb_post_ending_at(t + k + 1, true, reg::CTRL, value)
                                   : h.apb_post_ending_at(t + k + 1, false, reg::STATUS);
      h.wait_apb(w);
      h.cycle(6);
      h.on_sample = nullptr;
      const ApbResult& res = h.apb_result(w);
      h.check(res.end_cycle == t + k + 1 && !res.err,
              "%s in cycle %u of a send ended with PSLVERR %d", kind ? "STATUS read" : "CTRL write",
              k, int(res.err));
      if (kind == 0)
        h.expect_eq(h.rd(reg::CTRL), value, "CTRL written during a send");
      else
        h.check(!(res.rdata & reg::ST_BUSY), "BUSY set in cycle %u of a send: 0x%08x", k,
                res.rdata);
    }
  }
  h.check(h.collar_func_repair(6) == r6, "memory 6 repair not loaded");
  h.check(h.test_selects() == 0, "a fuse load started a run");
}

// ABORT while a value is sent. Without a run it has no effect, and the
// REPAIR is sent. A run started by START in the cycle of the fuse transfer
// waits for the REPAIR, and an ABORT right behind it stops the run before any
// memory is tested.
CM_TEST(meet_abort_write_and_fuse_load, kTestTable, 400000) {
  const uint32_t mask = (1u << 0) | (1u << 2);
  h.configure(0, mask);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(mask)) != 0, "first run did not end");
  const uint32_t st0 = h.rd(reg::STATUS);
  const uint32_t r0  = h.rd(reg::RESULT0);

  for (unsigned k = 0; k <= kFuseCmd; ++k) {
    const Repair r = make_repair(h.mem(11), k & 1u, 9 + k, 3 + k);
    const uint64_t t = h.now() + 8;
    const size_t ops = h.bus_log().size();
    const unsigned selects = h.test_selects();
    unsigned fid = ~0u;
    h.on_sample = [t, &r, &fid](Harness& x) {
      if (x.now() + 1 == t) fid = x.fuse_post(11, r);
    };
    const unsigned w = h.apb_post_ending_at(t + k + 1, true, reg::CMD, reg::CMD_ABORT);
    h.wait_apb(w);
    h.cycle(30);
    h.on_sample = nullptr;
    h.check(!h.apb_result(w).err, "ABORT in cycle %u of a send ended with PSLVERR", k);
    h.check(fid != ~0u && h.fuse_txn(fid).accept_cycle == t, "value not taken in cycle %llu",
            (unsigned long long)t);
    unsigned loads = 0;
    for (size_t i = ops; i < h.bus_log().size(); ++i)
      if (h.bus_log()[i].cmd == Cmd::REPAIR) {
        ++loads;
        h.check(h.bus_log()[i].cycle == t + kFuseCmd &&
                    (h.bus_log()[i].data[0] & kRepairMask) == r.pack(),
                "ABORT in cycle %u of a send: REPAIR in cycle %llu, expected %llu", k,
                (unsigned long long)h.bus_log()[i].cycle, (unsigned long long)(t + kFuseCmd));
      }
    h.check(loads == 1, "ABORT in cycle %u of a send: %u REPAIR commands", k, loads);
    h.expect_eq(h.rd(reg::STATUS), st0, at("STATUS after an ABORT during a send", k).c_str());
    h.expect_eq(h.rd(reg::RESULT0), r0, at("RESULT0 after an ABORT during a send", k).c_str());
    h.check(h.test_selects() == selects && h.done_pin(), "ABORT during a send started a run");
    h.check(h.collar_func_repair(11) == r, "memory 11 repair not loaded");
  }

  // START in the cycle of the transfer, ABORT three cycles later
  const Repair r = make_repair(h.mem(6), 0, 61, 20);
  const uint64_t t = h.now() + 8;
  const size_t ops = h.bus_log().size();
  const unsigned selects = h.test_selects();
  uint64_t first_test = 0;
  h.on_sample = [t, &r, &first_test](Harness& x) {
    if (x.now() + 1 == t) x.fuse_post(6, r);
    if (first_test == 0 && x.bus_sel().test_en) first_test = x.now();
  };
  const unsigned sw = h.apb_post_ending_at(t + 1, true, reg::CMD, reg::CMD_START);
  const unsigned aw = h.apb_post(true, reg::CMD, reg::CMD_ABORT);
  h.wait_apb(aw);
  const uint64_t abort_end = h.apb_result(aw).end_cycle;
  h.check(h.wait_until([&h] { return h.done_pin(); }, kAbortDone + 8), "aborted run did not end");
  const uint64_t done_at = h.now();
  h.cycle(20);
  h.on_sample = nullptr;
  h.check(!h.apb_result(sw).err && !h.apb_result(aw).err, "START or ABORT ended with PSLVERR");
  h.check(abort_end == t + 4, "ABORT completed in cycle %llu, expected %llu",
          (unsigned long long)abort_end, (unsigned long long)(t + 4));
  h.check(done_at <= abort_end + kAbortDone + 1, "done %llu cycles after the ABORT",
          (unsigned long long)(done_at - abort_end));
  uint64_t load = 0;
  for (size_t i = ops; i < h.bus_log().size(); ++i)
    if (h.bus_log()[i].cmd == Cmd::REPAIR) load = h.bus_log()[i].cycle;
  h.check(load == t + kFuseCmd, "REPAIR in cycle %llu, expected %llu", (unsigned long long)load,
          (unsigned long long)(t + kFuseCmd));
  h.check(issued_ops(h, ops).empty(), "%zu reads or writes after an abort before any memory",
          issued_ops(h, ops).size());
  h.note("first test-mode selection in cycle %llu (transfer and START in %llu, ABORT in %llu, "
         "done in %llu), %u selections",
         (unsigned long long)first_test, (unsigned long long)t, (unsigned long long)(abort_end - 1),
         (unsigned long long)done_at, h.test_selects() - selects);
  const uint32_t st = h.rd(reg::STATUS);
  h.check((st & reg::ST_DONE) && (st & reg::ST_ABORTED) && !(st & reg::ST_GO) &&
              !(st & reg::ST_BUSY),
          "STATUS 0x%08x after the ABORT of a run waiting for a REPAIR", st);
  h.expect_eq(h.rd(reg::RESULT0), 0, "RESULT0 after an abort before any memory");
  h.check(h.collar_func_repair(6) == r, "memory 6 repair not loaded");
}

// =============================================================================
// Test bus fields
// =============================================================================
// Memory 2 with a stuck cell runs main, spare, repair and verify passes. Each
// request carries the model's command, address, override and data: the
// expected data for a read, the write data, and the repair value alone for a
// REPAIR. After reset and between runs the selection is idle and names the
// memory it last named. The harness checks the fields in every cycle.
CM_TEST(bus_request_fields_and_idle_selection, kTestTable, 3'000'000) {
  h.check(h.bus_sel().bits() == 0, "selection 0x%02x after reset", h.bus_sel().bits());
  const unsigned mem  = 2;
  const MemCfg& c     = h.mem(mem);
  const uint32_t mask = 1u << mem;
  const uint32_t ctrl = reg::CTRL_REPAIR_EN | reg::CTRL_SPARE_EN;
  const rm::RunOutcome exp =
      predict(h, run_cfg(ctrl, mask), mask, {{mem, Fault::stuck(cell_of(c, 0x77, 9), 1)}});
  h.check(exp.mems[mem].spare_run && exp.mems[mem].repair_loaded, "model runs no repair flow");
  h.configure(ctrl, mask);
  const size_t from = h.bus_log().size();
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(mask) * 4) != 0, "run did not end");
  h.cycle(20);

  std::vector<const BusOp*> seen;
  for (size_t i = from; i < h.bus_log().size(); ++i) seen.push_back(&h.bus_log()[i]);
  const std::vector<rm::BusOp>& ops = exp.mems[mem].ops;
  h.check(seen.size() == ops.size(), "%zu requests, model %zu", seen.size(), ops.size());
  unsigned bad = 0;
  for (size_t i = 0; i < std::min(seen.size(), ops.size()); ++i) {
    const BusOp& b     = *seen[i];
    const rm::BusOp& e = ops[i];
    bool same = unsigned(b.cmd) == unsigned(e.kind) && b.sel.mem_id == mem;
    if (e.kind == rm::BusKind::REPAIR) {
      Word want = zero_word();
      want[0]   = e.data[0] & kRepairMask;
      same &= b.addr == 0 && b.data == want;
    } else {
      same &= b.sel.test_en && b.sel.ovr == unsigned(e.ovr) && b.addr == e.addr &&
              masked(b.data, c.width) == masked(e.data, c.width);
    }
    if (!same && bad++ < 4)
      h.error("request %zu in cycle %llu: cmd %u sel 0x%02x addr 0x%x data %s, model cmd %u ovr "
              "%u addr 0x%x data %s",
              i, (unsigned long long)b.cycle, unsigned(b.cmd), b.sel.bits(), b.addr,
              to_hex(b.data, c.width).c_str(), unsigned(e.kind), unsigned(e.ovr), e.addr,
              to_hex(e.data, c.width).c_str());
  }
  h.check(bad == 0, "%u requests differ from the model", bad);

  const Sel after = h.bus_sel();
  h.check(!after.test_en && after.ovr == 0 && after.mem_id == mem,
          "selection 0x%02x after the run, expected memory %u idle", after.bits(), mem);
  const Repair r = make_repair(h.mem(6), 0, 12, 30);
  h.fuse_post(6, r);
  h.cycle(40);
  const Sel fused = h.bus_sel();
  h.check(!fused.test_en && fused.ovr == 0 && fused.mem_id == 6,
          "selection 0x%02x after a fuse load to memory 6", fused.bits());
  h.check(h.field_checks() > 10000, "bus field monitor idle");
}

// =============================================================================
// Register reads
// =============================================================================
// Reads of unmapped addresses end with PSLVERR and return zero, while idle
// and during a run
CM_TEST(regs_error_read_returns_zero, kTestTable, 200000) {
  const std::vector<uint32_t> holes = {0x048, 0x04c, 0x0fc, 0x200, 0x7f8, 0xffc};
  for (unsigned round = 0; round < 2; ++round) {
    if (round == 1) {
      h.configure(0, 1u << 31);
      h.start_measured();
      h.cycle(100);
    }
    for (uint32_t a : holes) {
      const ApbResult r = h.apb_read(a);
      h.check(r.err && r.rdata == 0, "%s read of unmapped 0x%03x: PSLVERR %d, data 0x%08x",
              round ? "busy" : "idle", a, int(r.err), r.rdata);
    }
  }
  h.check(h.rd(reg::STATUS) & reg::ST_BUSY, "run not in progress");
  h.wr(reg::CMD, reg::CMD_ABORT);
  h.check(h.wait_until([&h] { return h.done_pin(); }, 64), "aborted run did not end");
}

// =============================================================================
// Interrupt timing
// =============================================================================
// STATUS and ERROR take their final values at the edge ending the run's last
// cycle L, IRQ_STATUS and irq_o one edge later. Reads in L, L + 1 and L + 2
// show each step. A clean run of memory 0 sets DONE; an empty mask ends with
// NO_MEMORY and sets both interrupt bits. A W1C clear drops irq_o at the
// edge at which it takes effect.
CM_TEST(irq_one_edge_after_status, kTestTable, 900000) {
  h.wr(reg::IRQ_EN, reg::IRQ_DONE | reg::IRQ_ERROR);
  for (unsigned variant = 0; variant < 2; ++variant) {
    const uint32_t mask  = variant ? 0u : 1u << 0;
    const uint32_t err   = variant ? reg::ERR_NO_MEMORY : 0u;
    const uint32_t bits  = reg::IRQ_DONE | (variant ? reg::IRQ_ERROR : 0u);
    const uint64_t bound = h.run_cycles_bound(mask) + 200;
    const char* name     = variant ? "empty mask" : "clean run";
    h.configure(0, mask);
    h.wr(reg::IRQ_STATUS, reg::IRQ_DONE | reg::IRQ_ERROR);
    const PinRun ref = pin_run(h, 0, {}, bound);
    const uint64_t d = ref.done - ref.edge;
    h.check(ref.irq == ref.done + 1, "%s: irq first high %lld cycles after done",
            name, (long long)ref.irq - (long long)ref.done);

    for (const uint32_t addr : {reg::STATUS, reg::ERROR, reg::IRQ_STATUS}) {
      for (int k = 0; k <= 2; ++k) {
        h.wr(reg::IRQ_STATUS, reg::IRQ_DONE | reg::IRQ_ERROR);
        const PinRun r = pin_run(h, int64_t(d) - 1 + k, {Access{false, addr, 0}}, bound);
        h.check(r.done - r.edge == d, "%s: run length %llu, reference %llu", name,
                (unsigned long long)(r.done - r.edge), (unsigned long long)d);
        const uint32_t v = r.access[0].rdata;
        h.check(!r.access[0].err, "%s: read ended with PSLVERR", name);
        if (addr == reg::STATUS) {
          const bool ok = k == 0 ? (v & reg::ST_BUSY) && !(v & reg::ST_DONE)
                                 : !(v & reg::ST_BUSY) && (v & reg::ST_DONE) &&
                                       bool(v & reg::ST_GO) == (variant == 0);
          h.check(ok, "%s: STATUS read in L + %d returned 0x%08x", name, k, v);
        } else if (addr == reg::ERROR) {
          h.check(v == (k == 0 ? 0u : err), "%s: ERROR read in L + %d returned 0x%x", name, k, v);
        } else {
          h.check(v == (k <= 1 ? 0u : bits), "%s: IRQ_STATUS read in L + %d returned 0x%x", name,
                  k, v);
        }
      }
    }
  }

  // W1C clear: IRQ_STATUS and irq_o change at the edge ending the first
  // access cycle
  h.check(h.irq(), "no interrupt pending before the clear");
  uint64_t fell = 0;
  h.on_sample = [&fell](Harness& x) {
    if (fell == 0 && !x.irq()) fell = x.now();
  };
  const unsigned w = h.apb_post_ending_at(h.now() + 6, true, reg::IRQ_STATUS,
                                          reg::IRQ_DONE | reg::IRQ_ERROR);
  h.wait_apb(w);
  h.cycle(4);
  h.on_sample = nullptr;
  h.check(fell == h.apb_result(w).end_cycle,
          "irq fell in cycle %llu, clear's first access cycle %llu",
          (unsigned long long)fell, (unsigned long long)(h.apb_result(w).end_cycle - 1));
}

// =============================================================================
// Reads meeting updates
// =============================================================================
// STATUS read in the run's last cycle L returns BUSY set and DONE clear, and
// in L + 1 the final value. A read in the cycle of the update that sets BUSY
// (pin edge in t, update at the edge ending t + 1) returns the old value.
CM_TEST(meet_status_read_in_last_cycle, kTestTable, 600000) {
  const uint32_t mask = 1u << 0;
  h.configure(0, mask);
  const uint64_t bound = h.run_cycles_bound(mask);
  const uint64_t d     = pin_run_length(h, bound);
  h.check(d > 20, "run too short: %llu", (unsigned long long)d);
  const uint32_t old_value = h.rd(reg::STATUS);
  h.check((old_value & reg::ST_DONE) && (old_value & reg::ST_GO) && !(old_value & reg::ST_BUSY),
          "STATUS 0x%08x after the first run", old_value);

  struct Case {
    int64_t offset;   // from the pin edge
    bool    busy;
  };
  const Case cases[] = {{1, false}, {2, true}, {int64_t(d) - 1, true}, {int64_t(d), false}};
  for (const Case& cs : cases) {
    const PinRun r = pin_run(h, cs.offset, {Access{false, reg::STATUS, 0}}, bound);
    const uint32_t v = r.access[0].rdata;
    h.check(r.done - r.edge == d, "run length %llu, reference %llu",
            (unsigned long long)(r.done - r.edge), (unsigned long long)d);
    bool ok;
    if (cs.offset == 1)
      ok = v == old_value;
    else if (cs.busy)
      ok = (v & reg::ST_BUSY) && !(v & (reg::ST_DONE | reg::ST_GO | reg::ST_ABORTED));
    else
      ok = !(v & reg::ST_BUSY) && (v & reg::ST_DONE) && (v & reg::ST_GO);
    h.check(ok && !r.access[0].err, "STATUS read %lld cycles from the pin edge (run length %llu) "
            "returned 0x%08x", (long long)cs.offset, (unsigned long long)d, v);
  }
}

// =============================================================================
// Abort
// =============================================================================
// ABORT writes happening in L - 1, L and L + 1 of a clean run of memory 0.
// In L - 1 it aborts, taking effect in L, when memory 0 is past its release
// and keeps its result. In L it is ignored and the run ends with ABORTED
// clear, at its normal cycle. In L + 1 the controller is idle.
CM_TEST(meet_abort_write_in_last_cycle, kTestTable, 600000) {
  const uint32_t mask = 1u << 0;
  h.configure(0, mask);
  const uint64_t bound = h.run_cycles_bound(mask);
  const uint64_t d     = pin_run_length(h, bound);
  const PinRun check_last = pin_run(h, int64_t(d) - 1, {Access{false, reg::STATUS, 0}}, bound);
  h.check((check_last.access[0].rdata & reg::ST_BUSY) && check_last.done - check_last.edge == d,
          "STATUS 0x%08x in the cycle before done", check_last.access[0].rdata);

  for (int off = -1; off <= 1; ++off) {
    const int64_t offset = int64_t(d) - 1 + off;
    const PinRun r = pin_run(h, offset, {Access{true, reg::CMD, reg::CMD_ABORT}}, bound);
    const std::string what = at("ABORT from the run's last cycle", off);
    h.check(!r.access[0].err, "%s: PSLVERR", what.c_str());
    const uint32_t st = h.rd(reg::STATUS);
    const Result r0   = h.result(0);
    if (off < 0) {
      h.check((st & reg::ST_DONE) && (st & reg::ST_ABORTED) && !(st & reg::ST_GO) &&
                  !(st & reg::ST_BUSY) && !h.go_pin(),
              "%s: STATUS 0x%08x, expected aborted", what.c_str(), st);
      h.check(r0 == Result::PASS, "%s: memory 0 released before the abort has result %u",
              what.c_str(), unsigned(r0));
    } else {
      h.check((st & reg::ST_DONE) && (st & reg::ST_GO) && !(st & reg::ST_ABORTED) &&
                  !(st & reg::ST_BUSY) && h.go_pin() && r0 == Result::PASS,
              "%s: STATUS 0x%08x RESULT0 %u, expected a normal end",
              what.c_str(), st, unsigned(r0));
      h.check(r.done - r.edge == d, "%s: done %llu cycles from the edge, normal %llu",
              what.c_str(),
              (unsigned long long)(r.done - r.edge), (unsigned long long)d);
    }
  }
}

// A second ABORT while the first one is stopping memory 31 has no effect: the
// run ends in the same cycle with the same status. The second one comes right
// behind the first, and in the last cycle of the aborted run.
CM_TEST(meet_abort_during_abort, kTestTable, 600000) {
  const uint32_t mask = 1u << 31;
  h.configure(0, mask);
  const uint64_t bound  = h.run_cycles_bound(mask);
  const int64_t  offset = 5000;
  const Access abort{true, reg::CMD, reg::CMD_ABORT};
  const PinRun one = pin_run(h, offset, {abort}, bound);
  const uint64_t a  = one.done - one.edge;
  const uint32_t st = h.rd(reg::STATUS);
  h.check((st & reg::ST_ABORTED) && (st & reg::ST_DONE) && !one.access[0].err,
          "single ABORT: STATUS 0x%08x", st);
  h.check(a > uint64_t(offset) + 4, "abort took %lld cycles, too few to meet a second ABORT",
          (long long)(a - uint64_t(offset)));

  for (unsigned v = 0; v < 2; ++v) {
    Access second = abort;
    if (v == 1) second.at = int64_t(a) - 1;
    const PinRun two = pin_run(h, offset, {abort, second}, bound);
    const char* what = v ? "ABORT in the aborted run's last cycle" : "ABORT right behind ABORT";
    h.check(!two.access[0].err && !two.access[1].err, "%s: PSLVERR", what);
    h.check(two.access[1].end_cycle - 1 < two.done, "%s: second ABORT after the run ended", what);
    h.check(two.done - two.edge == a, "%s: done %llu cycles from the edge, single ABORT %llu", what,
            (unsigned long long)(two.done - two.edge), (unsigned long long)a);
    h.expect_eq(h.rd(reg::STATUS), st, (std::string(what) + ": STATUS").c_str());
    h.expect_eq(h.rd(reg::RESULT1), 0, (std::string(what) + ": RESULT1").c_str());
  }
}

// The signature of memory 0 waits with ready low, and an ABORT completes in
// cycle E, where the abort takes effect. Valid stays high through E and
// falls at the edge ending it. Ready high in E - 1 or E gives a transfer, and
// memory 0 keeps its result because the fuse controller holds its signature.
// Ready high in E + 1 finds valid low, and memory 0 stays untested.
CM_TEST(meet_abort_and_signature_transfer, kTestTable, 2'000'000) {
  const uint32_t mask = 1u << 0;
  const uint32_t ctrl = reg::CTRL_REPAIR_EN;
  const MemCfg& c     = h.mem(0);
  for (int ready_at = -1; ready_at <= 2; ++ready_at) {
    const char* what = ready_at == 2 ? "ready never high" : nullptr;
    char buf[64];
    if (!what) {
      std::snprintf(buf, sizeof buf, "ready in E%+d", ready_at);
      what = buf;
    }
    const rm::RunOutcome exp =
        predict(h, run_cfg(ctrl, mask), mask,
                {{0u, Fault::stuck(cell_of(c, uint32_t(0x5c + ready_at), 4), 1)}});
    if (!h.check(exp.mems[0].sig_offered, "%s: model offers no signature", what)) return;
    const uint64_t sig = cm::test::signature_of(0, exp.mems[0]);
    h.configure(ctrl, mask);
    h.sink_ready(0, 100);
    h.start_measured();
    Vcm_tb_top* top = h.top();
    const uint64_t wait = h.run_cycles_bound(mask) * 4;
    if (!h.check(h.wait_until([top] { return bool(top->sig_valid_o); }, wait),
                 "%s: no signature offered", what))
      return;
    h.check((top->sig_o & kSigMask) == sig, "%s: signature 0x%014llx, model 0x%014llx", what,
            (unsigned long long)(top->sig_o & kSigMask), (unsigned long long)sig);
    h.cycle(3);
    const uint64_t e     = h.now() + 8;
    const uint64_t ready = ready_at == 2 ? 0 : uint64_t(int64_t(e) + ready_at);
    const size_t taken   = h.sig_log().size();
    std::map<uint64_t, bool> valid;
    h.on_sample = [ready, &valid, top](Harness& x) {
      valid[x.now()] = top->sig_valid_o;
      x.sink_ready(x.now() + 1 == ready ? 100 : 0, 100);
    };
    const unsigned w = h.apb_post_ending_at(e, true, reg::CMD, reg::CMD_ABORT);
    h.wait_apb(w);
    h.check(h.wait_until([&h] { return h.done_pin(); }, kAbortDone + 4), "%s: no done", what);
    h.cycle(6);
    h.on_sample = nullptr;
    h.sink_ready(100, 100);

    h.check(!h.apb_result(w).err && h.apb_result(w).end_cycle == e, "%s: ABORT not clean", what);
    // A transfer in E - 1 ends the offer by itself
    h.check(valid[e - 1] && valid[e] == (ready_at != -1) && !valid[e + 1] && !valid[e + 2],
            "%s: signature valid %d %d %d in E-1, E, E+1", what, int(valid[e - 1]), int(valid[e]),
            int(valid[e + 1]));
    const size_t n = h.sig_log().size() - taken;
    if (ready_at == -1 || ready_at == 0) {
      h.check(n == 1 && h.sig_log().back().cycle == ready && h.sig_log().back().value == sig,
              "%s: %zu transfers, expected one in cycle %llu", what, n, (unsigned long long)ready);
    } else {
      h.check(n == 0, "%s: %zu transfers after valid fell", what, n);
    }
    const uint32_t st = h.rd(reg::STATUS);
    h.check((st & reg::ST_ABORTED) && (st & reg::ST_DONE) && !(st & reg::ST_GO),
            "%s: STATUS 0x%08x", what, st);
    const bool taken_sig = ready_at == -1 || ready_at == 0;
    h.expect_eq(h.rd(reg::RESULT0), taken_sig ? unsigned(exp.mems[0].result) : 0u,
                (std::string(what) + (taken_sig ? ": RESULT0, result kept" : ": RESULT0, untested"))
                    .c_str());
    h.expect_eq(h.rd(reg::SIG0), uint32_t(sig), (std::string(what) + ": SIG0").c_str());
    h.expect_eq(h.rd(reg::SIG1), uint32_t(sig >> 32), (std::string(what) + ": SIG1").c_str());
  }
}

// The receiver stalls on a nibble in mid-group, and an ABORT completes in
// cycle E. Export valid stays high through E and falls at the edge ending it;
// ready high in E gives a transfer, in E + 1 none. Memory 0 stays untested.
CM_TEST(meet_abort_and_export_transfer, kTestTable, 2'000'000) {
  const uint32_t mask = 1u << 0;
  const uint32_t ctrl = reg::CTRL_MODE;
  const MemCfg& c     = h.mem(0);
  for (int ready_at = 0; ready_at <= 1; ++ready_at) {
    const std::string what = at("export ready in E", ready_at);
    FaultList faults;
    for (unsigned k = 0; k < 6; ++k)
      faults.push_back({0u, Fault::stuck(cell_of(c, 0x21 + 31 * k, k), 1)});
    predict(h, run_cfg(ctrl, mask), mask, faults);
    h.configure(ctrl, mask);
    h.sink_ready(100, 100);
    const size_t first = h.exp_beats().size();
    h.start_measured();
    Vcm_tb_top* top = h.top();
    auto mid_group = [&]() {
      if (!top->exp_valid_o || top->exp_last_o || top->exp_first_o) return false;
      return h.exp_beats().size() > first && !h.exp_beats().back().last;
    };
    if (!h.check(h.wait_until(mid_group, h.run_cycles_bound(mask) * 2), "%s: no group",
                 what.c_str()))
      return;
    h.sink_ready(100, 0);
    const uint64_t e     = h.now() + 8;
    const uint64_t ready = uint64_t(int64_t(e) + ready_at);
    const size_t sent    = h.exp_beats().size();
    std::map<uint64_t, bool> valid;
    h.on_sample = [ready, &valid, top](Harness& x) {
      valid[x.now()] = top->exp_valid_o;
      x.sink_ready(100, x.now() + 1 == ready ? 100 : 0);
    };
    const unsigned w = h.apb_post_ending_at(e, true, reg::CMD, reg::CMD_ABORT);
    h.wait_apb(w);
    h.check(h.wait_until([&h] { return h.done_pin(); }, kAbortDone + 4), "%s: no done",
            what.c_str());
    h.cycle(6);
    h.on_sample = nullptr;
    h.sink_ready(100, 100);

    h.check(!h.apb_result(w).err && h.apb_result(w).end_cycle == e, "%s: ABORT not clean",
            what.c_str());
    h.check(valid[e - 1] && valid[e] && !valid[e + 1] && !valid[e + 2],
            "%s: export valid %d %d %d in E-1, E, E+1", what.c_str(), int(valid[e - 1]),
            int(valid[e]), int(valid[e + 1]));
    const size_t n = h.exp_beats().size() - sent;
    if (ready_at == 0)
      h.check(n == 1 && h.exp_beats().back().cycle == e && !h.exp_beats().back().last,
              "%s: %zu nibbles, expected one in cycle E", what.c_str(), n);
    else
      h.check(n == 0, "%s: %zu nibbles after valid fell", what.c_str(), n);
    const uint32_t st = h.rd(reg::STATUS);
    h.check((st & reg::ST_ABORTED) && (st & reg::ST_DONE), "%s: STATUS 0x%08x", what.c_str(), st);
    h.expect_eq(h.rd(reg::RESULT0), 0, (what + ": RESULT0, memory untested").c_str());
  }
}

// =============================================================================
// Counters and abort
// =============================================================================
// Memory 31 reads failing addresses 16 to 79 in its second element. The
// ABORT lands while those reads are in flight, and FAIL_CNT counts every
// failing read issued before the run stopped, as the model gives them.
CM_TEST(abort_fail_count_reads_in_flight, kTestTable, 1'000'000) {
  const unsigned mem  = 31;
  const MemCfg& c     = h.mem(mem);
  const uint32_t mask = 1u << mem;
  FaultList faults;
  for (uint32_t a = 16; a < 80; ++a)
    faults.push_back({mem, Fault::stuck(cell_of(c, a, a % c.width), 1)});
  const rm::RunOutcome exp = predict(h, run_cfg(0, mask), mask, faults);
  h.configure(0, mask);
  const size_t from = h.bus_log().size();
  h.start_measured();
  auto reached = [&h]() {
    if (h.bus_log().empty()) return false;
    const BusOp& b = h.bus_log().back();
    return b.cmd == Cmd::READ && b.addr >= 40 && b.addr < 80 && b.cycle + 2 >= h.now();
  };
  if (!h.check(h.wait_until(reached, h.run_cycles_bound(mask)), "failing reads not reached"))
    return;
  const unsigned w = h.apb_post_ending_at(h.now() + 2, true, reg::CMD, reg::CMD_ABORT);
  h.wait_apb(w);
  const uint64_t abort_cycle = h.apb_result(w).end_cycle - 1;
  h.check(h.wait_until([&h] { return h.done_pin(); }, kAbortDone + 4), "aborted run did not end");
  h.cycle(10);

  const std::vector<BusOp> seen = issued_ops(h, from);
  const uint64_t want = model_fails_of_prefix(h, exp.mems[mem], seen, "abort in flight");
  unsigned in_flight = 0;
  for (const BusOp& b : seen)
    in_flight += b.cmd == Cmd::READ && b.addr >= 16 && b.addr < 80 && b.cycle + 8 >= abort_cycle;
  h.check(in_flight > 0, "no failing read issued in the 8 cycles before the ABORT");
  h.check(want > 16, "model counts only %llu failing reads", (unsigned long long)want);
  h.expect_eq(h.rd(reg::FAIL_CNT), want, "FAIL_CNT after the abort");
  const uint32_t st = h.rd(reg::STATUS);
  h.check((st & reg::ST_ABORTED) && (st & reg::ST_DONE), "STATUS 0x%08x", st);
  h.expect_eq(h.rd(reg::RESULT1), 0, "RESULT1, memory 31 untested");
}

// Memory 0 fails at 20 addresses in its second element, more than the CAM
// keeps open, so the first group carries partial records. The receiver
// stalls on that group's last nibble and the run is aborted: the group is
// cut, but its records were taken from the CAM, so REC_CNT and PART_CNT
// count them and GRP_CNT does not count the group.
CM_TEST(abort_counts_cut_group, kTestTable, 1'000'000) {
  const unsigned mem  = 0;
  const MemCfg& c     = h.mem(mem);
  const uint32_t mask = 1u << mem;
  const uint32_t ctrl = reg::CTRL_MODE;
  FaultList faults;
  for (unsigned k = 0; k < 20; ++k)
    faults.push_back({mem, Fault::stuck(cell_of(c, 10 + 12 * k, k % c.width), 1)});
  const rm::RunOutcome exp = predict(h, run_cfg(ctrl, mask), mask, faults);
  std::vector<diag::Group> groups;
  for (const diag::MemoryPrediction& p : diag::predict_run(h.table(), exp, true)) {
    h.check(p.error.empty(), "model CAM events: %s", p.error.c_str());
    groups.insert(groups.end(), p.groups.begin(), p.groups.end());
  }
  if (!h.check(groups.size() > 1, "model predicts %zu groups", groups.size())) return;
  unsigned partial = 0;
  for (const diag::Record& r : groups[0].records) partial += r.partial;
  h.check(partial > 0, "first group has no partial record (%zu records)", groups[0].records.size());

  h.configure(ctrl, mask);
  h.sink_ready(100, 100);
  const size_t first = h.exp_beats().size();
  const size_t from  = h.bus_log().size();
  h.start_measured();
  Vcm_tb_top* top = h.top();
  if (!h.check(h.wait_until([top] { return top->exp_valid_o && top->exp_last_o; },
                            h.run_cycles_bound(mask)),
               "first group end not reached"))
    return;
  h.sink_ready(100, 0);
  h.cycle(4);
  const ApbResult a = h.apb_write(reg::CMD, reg::CMD_ABORT);
  h.check(!a.err, "ABORT ended with PSLVERR");
  h.check(h.wait_until([&h] { return h.done_pin(); }, kAbortDone + 4), "aborted run did not end");
  h.cycle(10);
  h.sink_ready(100, 100);

  bool any_last = false;
  for (size_t i = first; i < h.exp_beats().size(); ++i) any_last |= h.exp_beats()[i].last;
  h.check(!any_last, "the first group's last nibble was transferred");
  h.expect_eq(h.rd(reg::REC_CNT), groups[0].records.size(), "REC_CNT of the cut group");
  h.expect_eq(h.rd(reg::PART_CNT), partial, "PART_CNT of the cut group");
  h.expect_eq(h.rd(reg::GRP_CNT), 0, "GRP_CNT with the only group cut");
  const uint64_t fails = model_fails_of_prefix(h, exp.mems[mem], issued_ops(h, from), "cut group");
  h.expect_eq(h.rd(reg::FAIL_CNT), fails, "FAIL_CNT after the abort");
}
