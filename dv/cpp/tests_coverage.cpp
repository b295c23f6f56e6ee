// =============================================================================
// tests_coverage.cpp : spare-pass, pause and abort corner tests
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <vector>

#include "Vcm_tb_top.h"
#include "cm_harness.h"
#include "cm_ref_model.h"
#include "cm_test_run.h"

using namespace cm;
using namespace cm::test;
namespace rm = cm::ref;

namespace {

// =============================================================================
// Run against the model
// =============================================================================
struct RunSeen {
  rm::RunOutcome     exp;
  std::vector<BusOp> bus;
  bool               ran = false;
};

RunSeed run_seed{6151, 98317, 393241};

// The model, then the design on the same configuration
RunSeen run_both(Harness& h, const rm::RunCfg& cfg, const std::vector<Inject>& faults) {
  RunSeen out;
  const uint32_t mask = cfg.mem_en & present_mask(h.table());
  if (!model_run(h, cfg, faults, run_seed, out.exp)) return out;
  load_run(h, cfg);
  h.start_measured();
  out.ran = h.wait_run_end(6 * h.run_cycles_bound(mask) + 4096) != 0;
  out.bus = controller_ops(h);
  return out;
}

// Registers and every bus operation against the model. The idle gaps are
// checked only where the read credit cannot hold an operation, that is in a
// run without failing reads.
void compare_run(Harness& h, const RunSeen& seen, bool check_gaps) {
  const rm::RunOutcome& e = seen.exp;
  if (!h.check(seen.ran, "run ended")) return;

  const uint32_t status = h.rd(reg::STATUS);
  h.check((status & reg::ST_DONE) && !(status & reg::ST_BUSY) && !(status & reg::ST_ABORTED),
          "STATUS 0x%08x: done, not busy, not aborted", status);
  h.check(bool(status & reg::ST_GO) == e.go, "GO %d, model %d", int(bool(status & reg::ST_GO)),
          int(e.go));
  h.expect_eq(h.rd(reg::ERROR), e.error, "ERROR");
  h.expect_eq(h.rd(reg::RESULT0), e.result_reg(0), "RESULT0");
  h.expect_eq(h.rd(reg::RESULT1), e.result_reg(1), "RESULT1");
  h.expect_eq(h.rd(reg::FAIL_CNT), e.fail_cnt, "FAIL_CNT");
  h.expect_eq(h.rd(reg::SPARE), e.spare_bits, "SPARE");

  std::vector<std::pair<unsigned, const rm::BusOp*>> exp;
  for (unsigned m = 0; m < kNumMems; ++m)
    for (const rm::BusOp& b : e.mems[m].ops) exp.push_back({m, &b});
  h.check(seen.bus.size() == exp.size(), "%zu bus operations, model %zu", seen.bus.size(),
          exp.size());

  unsigned wrong = 0;
  unsigned bad_gaps = 0;
  for (size_t i = 0; i < std::min(seen.bus.size(), exp.size()); ++i) {
    const BusOp& b     = seen.bus[i];
    const unsigned mem = exp[i].first;
    const rm::BusOp& x = *exp[i].second;
    if (!same_op(h, b, mem, x) && wrong++ < 4)
      h.error("bus operation %zu at cycle %llu: memory %u override %u command %u address 0x%x, "
              "model memory %u override %u kind %u address 0x%x (%s pass %u element %u)",
              i, (unsigned long long)b.cycle, b.sel.mem_id, b.sel.ovr, unsigned(b.cmd), b.addr,
              mem, unsigned(x.ovr), unsigned(x.kind), x.addr, rm::run_name(x.op.run), x.op.bkg,
              x.op.elem);

    if (check_gaps && i > 0 && x.kind != rm::BusKind::REPAIR && !x.op.phase_first &&
        seen.bus[i - 1].cmd != Cmd::REPAIR) {
      const uint64_t gap = b.cycle - seen.bus[i - 1].cycle - 1;
      if ((gap < x.op.gap_min || gap > x.op.gap_max) && bad_gaps++ < 4)
        h.error("bus operation %zu (%s pass %u element %u): %llu idle cycles before it, "
                "allowed %llu to %llu",
                i, rm::run_name(x.op.run), x.op.bkg, x.op.elem, (unsigned long long)gap,
                (unsigned long long)x.op.gap_min, (unsigned long long)x.op.gap_max);
    }
  }
  h.check(wrong == 0, "%u bus operations differ from the model", wrong);
  if (check_gaps) h.check(bad_gaps == 0, "%u idle gaps outside the bounds", bad_gaps);
}

CellRef main_cell(const MemCfg& c, uint32_t lrow, uint32_t lcol, unsigned io) {
  return cell_of(c, c.laddr_of(lrow, lcol), io);
}

CellRef spare_column_cell(const MemCfg& c, uint32_t lrow, uint32_t lcol, unsigned k) {
  CellRef r = main_cell(c, lrow, lcol, 0);
  r.bit = c.width + k;
  return r;
}

rm::Algorithm march_c_fast_row() {
  rm::Algorithm a = rm::march_c_minus();
  for (rm::Element& e : a.elements) e.fast_row = true;
  return a;
}

}  // namespace

// =============================================================================
// Spare passes with fast-row stepping
// =============================================================================
// March C- from the store with every element in fast-row order, on memories
// with 2 and 4 columns per row. A main-pass fail starts both spare passes, and
// spare pass B takes its row from the low two index bits (section 3.1).
CM_TEST(cov_fast_row_spare_passes, kTestTable, 3'000'000) {
  for (unsigned mem : {2u, 6u}) {
    const MemCfg& c = h.mem(mem);
    rm::RunCfg cfg;
    cfg.use_store = true;
    cfg.repair_en = true;
    cfg.mem_en    = 1u << mem;
    cfg.ucode     = rm::encode_program(march_c_fast_row());
    const RunSeen seen = run_both(h, cfg, {Inject{mem, Fault::stuck(main_cell(c, 37, 1, 5), 1)}});
    const rm::MemRun& r = seen.exp.mems[mem];
    h.check(r.spare_run, "memory %u: model runs the spare passes", mem);
    h.check(r.result == rm::Result::REPAIRED, "memory %u: model repairs one stuck cell (%s)", mem,
            rm::result_name(r.result));
    compare_run(h, seen, false);
  }
}

// =============================================================================
// Both spare columns failing on one row outside the spare rows
// =============================================================================
// In spare pass B the spare rows sit on logical rows 2 and 3, so logical rows
// 0 and 1 read the spare columns through IOs W-2 and W-1 (sections 5.3 and 6).
// Both spare-column cells of one such row stuck at 1 fail together on every
// read of 0 there.
CM_TEST(cov_spare_columns_fail_together, kTestTable, 3'000'000) {
  struct Case {
    unsigned mem;
    uint32_t lrow;
    uint32_t lcol;
  };
  for (const Case& k : {Case{2, 0, 1}, Case{0, 1, 0}, Case{11, 0, 6}}) {
    const MemCfg& c = h.mem(k.mem);
    rm::RunCfg cfg;
    cfg.repair_en = true;
    cfg.mem_en    = 1u << k.mem;
    const std::vector<Inject> faults = {
        Inject{k.mem, Fault::stuck(main_cell(c, 40, 0, 3), 0)},
        Inject{k.mem, Fault::stuck(spare_column_cell(c, k.lrow, k.lcol, 0), 1)},
        Inject{k.mem, Fault::stuck(spare_column_cell(c, k.lrow, k.lcol, 1), 1)}};
    const RunSeen seen = run_both(h, cfg, faults);
    const rm::MemRun& r = seen.exp.mems[k.mem];
    h.check(r.spare_run && r.spare_fails > 0,
            "memory %u: model sees the spare columns fail in the spare passes (%llu reads)",
            k.mem, (unsigned long long)r.spare_fails);
    h.check(r.main_fails > 0, "memory %u: model sees the main-array fault", k.mem);
    compare_run(h, seen, false);
  }
}

// =============================================================================
// Pause elements of length zero
// =============================================================================
// With PAUSE_LEN 0 a pause element adds no idle cycle to the turnaround
// (section 3.2). The macro model lets a retention fault decay only after 64
// idle cycles, so the fault stays hidden.
CM_TEST(cov_pause_zero_length, kTestTable, 1'500'000) {
  rm::Algorithm a;
  auto element = [](bool down, bool pause, std::vector<rm::MarchOp> ops) {
    rm::Element e;
    e.down  = down;
    e.pause = pause;
    e.ops   = std::move(ops);
    return e;
  };
  const rm::MarchOp w0{true, 0}, w1{true, 1}, r0{false, 0}, r1{false, 1};
  a.elements = {element(false, false, {w0}),      element(false, true, {}),
                element(false, false, {r0, w1}),  element(false, true, {}),
                element(false, true, {}),         element(true, false, {r1, w0, r0}),
                element(false, true, {})};

  rm::RunCfg cfg;
  cfg.use_store = true;
  cfg.repair_en = false;
  cfg.mem_en    = (1u << 0) | (1u << 2);
  cfg.pause_len = 0;
  cfg.ucode     = rm::encode_program(a);
  const rm::ProgramCheck pc = rm::check_program(cfg.ucode);
  h.check(pc.error == 0 && pc.algorithm.pause_elements() == 4, "program legal with 4 pauses");

  const MemCfg& c = h.mem(0);
  const RunSeen seen = run_both(h, cfg, {Inject{0, Fault::retention(main_cell(c, 21, 0, 6), 0)}});
  h.check(seen.exp.mems[0].main_fails == 0, "model: retention fault hidden without a pause");
  h.check(seen.exp.go, "model: go set");
  compare_run(h, seen, true);
}

// =============================================================================
// Abort at every cycle of an export window
// =============================================================================
// Fault-analysis runs with enough failing reads to fill the CAM and a slow
// export sink, aborted at successive cycles. Each abort ends the run within
// 24 cycles with done and the aborted flag, and cuts the export stream, which
// sends nothing more (section 10.3). A clean run follows the sweep.
CM_TEST(cov_abort_sweep_during_export, kTestTable, 3'000'000) {
  const unsigned mem = 0;
  const MemCfg& c = h.mem(mem);
  unsigned late = 0;
  unsigned leaks = 0;
  unsigned flags = 0;
  unsigned exported = 0;

  for (unsigned offset = 400; offset < 700; ++offset) {
    h.reseed_macro(mem, h.seed() * 31ull + offset);
    Rng r(offset * 2654435761ull + 17);
    for (unsigned i = 0; i < 40; ++i)
      h.macro(mem).add_fault(
          Fault::stuck(cell_of(c, r.below(c.words()), r.below(c.width)), int(r.below(2))));

    h.sink_ready(100, 35);
    h.configure(reg::CTRL_MODE, 1u << mem);
    const size_t beats_before = h.exp_beats().size();
    const uint64_t start = h.start_measured();
    const unsigned id = h.apb_post_ending_at(start + offset, true, reg::CMD, reg::CMD_ABORT);
    h.wait_apb(id);
    const ApbResult& w = h.apb_result(id);

    // Done set by the edge that ends cycle end + 24 shows in cycle end + 25
    uint64_t done_at = 0;
    for (unsigned i = 0; i <= 64 && !done_at; ++i) {
      if (h.done_pin()) done_at = h.now();
      else h.cycle();
    }
    if (!done_at || done_at - w.end_cycle > 25) {
      if (late++ < 4)
        h.error("abort %u cycles after the start: done %s%llu cycles after the abort write",
                offset, done_at ? "" : "not seen in ",
                (unsigned long long)((done_at ? done_at : h.now()) - w.end_cycle));
    }
    const uint32_t st = h.rd(reg::STATUS);
    if (!(st & reg::ST_DONE) || !(st & reg::ST_ABORTED) || (st & reg::ST_BUSY)) ++flags;

    const size_t beats = h.exp_beats().size();
    exported += beats > beats_before;
    h.sink_ready(100, 100);
    h.cycle(40);
    if (h.exp_beats().size() != beats || h.top()->exp_valid_o) ++leaks;
    h.clear_logs();
  }
  h.check(late == 0, "%u aborts took more than 24 cycles to set done", late);
  h.check(flags == 0, "%u aborts left STATUS without done and aborted, or busy", flags);
  h.check(leaks == 0, "%u aborts let the export stream go on", leaks);
  h.check(exported > 0, "export stream active before the aborts (%u runs)", exported);

  h.reseed_macro(mem, h.seed() + 5);
  h.configure(0, 1u << mem);
  h.start_measured();
  h.check(h.wait_run_end(h.run_cycles_bound(1u << mem)) != 0, "clean run after the sweep ended");
  const uint32_t st = h.rd(reg::STATUS);
  h.check((st & reg::ST_GO) && !(st & reg::ST_ABORTED), "clean run: STATUS 0x%08x", st);
  h.check(h.result(mem) == Result::PASS, "clean run: memory %u passes", mem);
}
