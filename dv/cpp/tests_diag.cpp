// =============================================================================
// tests_diag.cpp : syndrome CAM, compressor and export stream tests
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vcm_tb_top.h"
#include "cm_diag_model.h"
#include "cm_diag_run.h"
#include "cm_dictionary.h"
#include "cm_harness.h"
#include "cm_ref_model.h"
#include "cm_stream.h"
#include "cm_test_run.h"

using namespace cm;
using namespace cm::diag;
using namespace cm::test;
namespace rm = cm::ref;

namespace {

// =============================================================================
// Runs
// =============================================================================
struct DiagRun : StreamRun {
  unsigned ready_pct    = 100;
  size_t   first_nibble = 0;   // index of the run's first nibble in the capture
};

RunSeed run_seed{6151, 3571, 92821};

// Fresh macros on both sides, faults, the model and the predicted stream
DiagRun prepare(Harness& h, const rm::RunCfg& cfg, const std::vector<Inject>& faults) {
  DiagRun r;
  r.cfg    = cfg;
  r.faults = faults;
  model_run(h, cfg, faults, run_seed, r.exp);
  predict_stream(h, r);
  return r;
}

uint64_t run_limit(const Harness& h, const DiagRun& r) {
  const uint64_t n = 8000 + pass_cycle_allowance(h, r.exp.algorithm, r.cfg);
  const unsigned pct = std::max(1u, r.ready_pct);
  return n + r.stream.size() * (200ull / pct + 4) * 2;
}

// Configure and start; the export sink gets ready_pct (0 picks one at random)
void launch(Harness& h, DiagRun& r, Capture& cap, unsigned ready_pct = 0) {
  r.ready_pct = ready_pct ? ready_pct : 20 + h.rng().below(76);
  load_run(h, r.cfg);
  h.sink_ready(100, r.ready_pct);
  install_capture(h, &cap);
  r.first_nibble = cap.nibbles.size();
  r.start        = h.start_measured();
}

// Wait for the end of the run and read the registers
void finish(Harness& h, DiagRun& r, Capture& cap) {
  r.end = h.wait_run_end(run_limit(h, r));
  h.check(r.end != 0, "run ended");
  check_quiet_after_done(h, cap);
  read_run_regs(h, r);
}

// =============================================================================
// Comparisons
// =============================================================================
void decode_from(StreamDecoder& dec, const Capture& cap, size_t from) {
  for (size_t i = from; i < cap.nibbles.size(); ++i) dec.push(cap.nibbles[i]);
}

// Everything of a run that ended normally; the decoder keeps its state
// across the runs of a test
bool compare_run(Harness& h, DiagRun& r, Capture& cap, StreamDecoder& dec,
                 unsigned expect_dropped = 0) {
  const unsigned before = h.errors();
  check_ended(h, r);
  check_counters(h, r, r.groups.size());
  check_monitor(h, cap);

  const size_t groups_before  = dec.groups().size();
  const unsigned drop_before  = dec.dropped_groups();
  const unsigned stray_before = dec.stray_nibbles();
  const size_t err_before     = dec.errors().size();
  decode_from(dec, cap, r.first_nibble);
  for (size_t i = err_before; i < dec.errors().size(); ++i)
    h.error("decoder: %s", dec.errors()[i].c_str());
  h.check(dec.stray_nibbles() == stray_before, "no nibble outside a group");
  h.check(dec.dropped_groups() - drop_before == expect_dropped, "%u unfinished groups dropped, expected %u",
          dec.dropped_groups() - drop_before, expect_dropped);
  h.check(!dec.in_group(), "the last group of the run is complete");

  const std::vector<Group> seen(dec.groups().begin() + long(groups_before), dec.groups().end());
  compare_groups(h, seen, r.groups, 0, r.groups.size(), "stream");
  if (compare_nibbles(h, cap.nibbles, r.first_nibble, r.stream))
    h.check(cap.nibbles.size() - r.first_nibble == r.stream.size(),
            "every nibble as the model encodes it");
  check_invariants_all(h, r, seen);
  h.note("%zu groups, %llu records, %llu partial, %zu nibbles, ready %u%%, %llu stall cycles",
         r.groups.size(), (unsigned long long)r.records, (unsigned long long)r.partials,
         r.stream.size(), r.ready_pct, (unsigned long long)cap.monitor.stalls());
  return h.errors() == before;
}

// Dictionary analysis of the decoded stream against the injected faults
void check_fault_map(Harness& h, const DiagRun& r, const std::vector<Group>& seen,
                     bool require_all) {
  const Dictionary dict(r.exp.algorithm, r.cfg.pause_len);
  if (!h.check(dict.ok(), "dictionary: %s", dict.error().c_str())) return;
  std::vector<Injected> inj;
  for (const Inject& f : r.faults) inj.push_back(Injected{f.mem, f.fault});
  std::vector<rm::FailRead> fails;
  for (unsigned m = 0; m < kNumMems; ++m)
    fails.insert(fails.end(), r.exp.mems[m].fails.begin(), r.exp.mems[m].fails.end());
  const Resolution res = compare_map(h.table(), fault_map(h.table(), dict, seen), inj, fails);
  h.note("fault map: %s", res.summary().c_str());
  for (const auto& kv : res.classes) h.note("  %s: %u", kv.first.c_str(), kv.second);
  h.check(res.detected > 0, "the faults are detected");
  if (!require_all) return;
  for (const std::string& m : res.misses) h.error("fault map: %s", m.c_str());
  h.check(res.classified == res.detected && res.located == res.detected,
          "fault map: %u of %u detected faults located and classified", res.classified,
          res.detected);
  h.check(res.extra == 0 && res.unknown == 0, "fault map: %u extra and %u unexplained cells",
          res.extra, res.unknown);
}

// Launch, finish and compare a run on the decoder of the runs before it
void next_run(Harness& h, DiagRun r, Capture& cap, StreamDecoder& dec, unsigned expect_dropped) {
  launch(h, r, cap);
  finish(h, r, cap);
  h.on_sample = nullptr;
  compare_run(h, r, cap, dec, expect_dropped);
}

// Prepare, run and compare one run on a fresh decoder
DiagRun full_run(Harness& h, const rm::RunCfg& cfg, const std::vector<Inject>& faults,
                 bool fault_map_check = false, unsigned ready_pct = 0) {
  Capture cap;
  StreamDecoder dec(h.table());
  DiagRun r = prepare(h, cfg, faults);
  launch(h, r, cap, ready_pct);
  finish(h, r, cap);
  h.on_sample = nullptr;
  const size_t g0 = dec.groups().size();
  compare_run(h, r, cap, dec);
  if (fault_map_check) {
    const std::vector<Group> seen(dec.groups().begin() + long(g0), dec.groups().end());
    check_fault_map(h, r, seen, true);
  }
  return r;
}

// =============================================================================
// Faults
// =============================================================================
// One fault of each dictionary type, on separate words well apart; couplings
// alternate the aggressor between a lower word, a higher word and the same word.
// Retention victims stay out of these maps, which are predicted before the
// run: a stall under backpressure holds the macro idle past its retention
// time, and only a prediction from the observed bus timing follows it (see
// the retention tests).
std::vector<Inject> dictionary_faults(Harness& h, unsigned mem) {
  const MemCfg& c = h.mem(mem);
  std::vector<Inject> v;
  Rng& rng = h.rng();
  const uint32_t step = c.words() / 20;
  uint32_t addr = step / 2;
  unsigned k = 0;
  for (unsigned t = 0; t < kDictTypes; ++t) {
    const DictType dt = DictType(t);
    if (dt == DictType::DRF0 || dt == DictType::DRF1) continue;
    const unsigned vi = rng.below(c.width);
    unsigned ai = rng.below(c.width);
    const CellRef victim = at(c, addr, vi);
    CellRef agg;
    switch (k++ % 3) {
      case 0:  agg = at(c, addr - 1, ai); break;
      case 1:  agg = at(c, addr + 1, ai); break;
      default:
        if (ai == vi) ai = (vi + 1) % c.width;
        agg = at(c, addr, ai);
        break;
    }
    Fault f;
    switch (dt) {
      case DictType::SA0:         f = Fault::stuck(victim, 0); break;
      case DictType::SA1:         f = Fault::stuck(victim, 1); break;
      case DictType::TF_UP:       f = Fault::transition(victim, true); break;
      case DictType::TF_DOWN:     f = Fault::transition(victim, false); break;
      case DictType::SOF:         f = Fault::stuck_open(victim); break;
      case DictType::DRF0:        f = Fault::retention(victim, 0); break;
      case DictType::DRF1:        f = Fault::retention(victim, 1); break;
      case DictType::CFIN_RISE:   f = Fault::inversion(agg, true, victim); break;
      case DictType::CFIN_FALL:   f = Fault::inversion(agg, false, victim); break;
      case DictType::CFID_RISE_0: f = Fault::idempotent(agg, true, victim, 0); break;
      case DictType::CFID_RISE_1: f = Fault::idempotent(agg, true, victim, 1); break;
      case DictType::CFID_FALL_0: f = Fault::idempotent(agg, false, victim, 0); break;
      case DictType::CFID_FALL_1: f = Fault::idempotent(agg, false, victim, 1); break;
      case DictType::CFST_00:     f = Fault::state(agg, 0, victim, 0); break;
      case DictType::CFST_01:     f = Fault::state(agg, 0, victim, 1); break;
      case DictType::CFST_10:     f = Fault::state(agg, 1, victim, 0); break;
      case DictType::CFST_11:     f = Fault::state(agg, 1, victim, 1); break;
      case DictType::COUNT:       break;
    }
    v.push_back(Inject{mem, f});
    addr += step;
  }
  return v;
}

const rm::MarchOp kR0{false, 0};
const rm::MarchOp kR1{false, 1};
const rm::MarchOp kW0{true, 0};
const rm::MarchOp kW1{true, 1};

// Groups of one memory out of a run's prediction
const MemoryPrediction* prediction_of(const DiagRun& r, unsigned mem) {
  for (const MemoryPrediction& p : r.pred)
    if (p.mem == mem) return &p;
  return nullptr;
}

}  // namespace

// =============================================================================
// Dictionary tests: every fault type alone in its word
// =============================================================================
// March C- from the ROM in fault-analysis mode, three memories, random
// backpressure; records against the model and the fault map against the faults
CM_TEST(diag_march_c_fault_map, kTestTable, 4'000'000) {
  std::vector<Inject> f;
  for (unsigned mem : {0u, 2u, 11u}) {
    const std::vector<Inject> v = dictionary_faults(h, mem);
    f.insert(f.end(), v.begin(), v.end());
  }
  full_run(h, analysis_cfg((1u << 0) | (1u << 2) | (1u << 11)), f, true);
}

// The fault-analysis algorithm from the store, with the stuck-open faults that
// only it separates
CM_TEST(diag_fault_analysis_fault_map, kTestTable, 6'000'000) {
  const rm::Algorithm alg = rm::fault_analysis_algorithm();
  std::vector<Inject> f;
  for (unsigned mem : {0u, 2u, 6u}) {
    const std::vector<Inject> v = dictionary_faults(h, mem);
    f.insert(f.end(), v.begin(), v.end());
  }
  full_run(h, analysis_cfg((1u << 0) | (1u << 2) | (1u << 6), &alg, 200), f, true);
}

// Retention faults under the pause elements of the fault-analysis algorithm,
// few enough that the CAM never holds the test
CM_TEST(diag_retention_fault_map, kTestTable, 6'000'000) {
  const rm::Algorithm alg = rm::fault_analysis_algorithm();
  std::vector<Inject> f;
  for (unsigned mem : {0u, 2u, 6u}) {
    const MemCfg& c = h.mem(mem);
    const uint32_t q = c.words() / 4;
    f.push_back(Inject{mem, Fault::retention(at(c, q, h.rng().below(c.width)), 0)});
    f.push_back(Inject{mem, Fault::retention(at(c, 2 * q, h.rng().below(c.width)), 1)});
    f.push_back(Inject{mem, Fault::stuck_open(at(c, 3 * q, h.rng().below(c.width)))});
  }
  const DiagRun r = full_run(h, analysis_cfg((1u << 0) | (1u << 2) | (1u << 6), &alg, 200), f, true);
  for (const MemoryPrediction& p : r.pred)
    h.check(p.partials == 0 && p.max_open < p.full_limit, "memory %u: CAM below its limit", p.mem);
}

// =============================================================================
// Corner cases of the CAM
// =============================================================================
// Two failing reads of one address in an (r0,r0,w1) element give one record
// with both mask bits; the (r1,w0,r0,r0) element gives read positions 1 and 2
// where IO 1 holds 0, and position 0 alone where it holds 1
CM_TEST(diag_double_read_one_record, kTestTable, 2'000'000) {
  rm::Algorithm alg;
  alg.elements = {element(false, {kW0}), element(false, {kR0, kR0, kW1}),
                  element(true, {kR1, kW0, kR0, kR0})};
  for (unsigned mem : {0u, 19u, 31u}) {
    const MemCfg& c = h.mem(mem);
    const uint32_t laddr = c.words() / 3;
    const Fault f = Fault::stuck(at(c, laddr, 1), 1);
    const DiagRun r = full_run(h, analysis_cfg(1u << mem, &alg), {Inject{mem, f}});
    const MemoryPrediction* p = prediction_of(r, mem);
    if (!h.check(p != nullptr, "memory %u predicted", mem)) continue;
    std::vector<unsigned> e1(c.backgrounds(), 0), e2(c.backgrounds(), 0);
    for (const Group& g : p->groups)
      for (const Record& rec : g.records) {
        h.check(rec.prow == f.victim.prow && rec.pcol == f.victim.pcol && !rec.partial,
                "memory %u: whole record at the victim", mem);
        const bool one = background_bit(g.pass, 1);
        if (g.elem == 1) {
          ++e1[g.pass];
          h.check(!one && rec.mask == 0x3, "memory %u pass %u: (r0,r0,w1) record mask 0x%x", mem,
                  g.pass, rec.mask);
        }
        if (g.elem == 2) {
          ++e2[g.pass];
          h.check(rec.mask == (one ? 0x1u : 0x6u),
                  "memory %u pass %u: (r1,w0,r0,r0) record mask 0x%x", mem, g.pass, rec.mask);
        }
      }
    for (unsigned k = 0; k < c.backgrounds(); ++k)
      h.check(e1[k] == (background_bit(k, 1) ? 0u : 1u) && e2[k] == 1,
              "memory %u pass %u: %u and %u records", mem, k, e1[k], e2[k]);
  }
}

// Faults at the first and last logical address, seen by the up and the down
// elements of March C- and of the fault-analysis algorithm
CM_TEST(diag_first_last_address, kTestTable, 6'000'000) {
  const rm::Algorithm fa = rm::fault_analysis_algorithm();
  for (unsigned round = 0; round < 2; ++round)
    for (unsigned mem : {2u, 19u}) {
      const MemCfg& c = h.mem(mem);
      const uint32_t last = c.words() - 1;
      const std::vector<Inject> f = {
          Inject{mem, Fault::stuck(at(c, 0, 0), 1)},
          Inject{mem, Fault::stuck(at(c, last, c.width - 1), 0)},
          Inject{mem, Fault::inversion(at(c, 1, 2), true, at(c, 0, 3))},
          Inject{mem, Fault::idempotent(at(c, last - 1, 4), false, at(c, last, 5), 1)},
          Inject{mem, Fault::transition(at(c, last, 6), true)}};
      const DiagRun r = full_run(h, analysis_cfg(1u << mem, round ? &fa : nullptr), f);
      const MemoryPrediction* p = prediction_of(r, mem);
      if (!h.check(p != nullptr, "memory %u predicted", mem)) continue;
      const CellRef first_cell = at(c, 0, 0);
      const CellRef last_cell  = at(c, last, 0);
      bool first_up = false, first_down = false, last_up = false, last_down = false;
      for (const Group& g : p->groups) {
        const bool down = r.exp.algorithm.elements[g.elem].down;
        for (const Record& rec : g.records) {
          if (rec.prow == first_cell.prow && rec.pcol == first_cell.pcol)
            (down ? first_down : first_up) = true;
          if (rec.prow == last_cell.prow && rec.pcol == last_cell.pcol)
            (down ? last_down : last_up) = true;
        }
      }
      h.check(first_up && first_down && last_up && last_down,
              "memory %u: records of the first and last address in up and down elements", mem);
    }
}

// The CAM fills in the middle of an element while reads are in flight and the
// exporter is held: partial records, a paused test, and nothing lost once the
// exporter runs again
CM_TEST(diag_cam_fill_stalled_export, kTestTable, 8'000'000) {
  const rm::Algorithm fa = rm::fault_analysis_algorithm();
  for (unsigned mem : {31u, 0u, 19u}) {
    const MemCfg& c = h.mem(mem);
    std::vector<Inject> f;
    const uint32_t base = c.words() / 4;
    const unsigned run_len = 24;
    for (uint32_t a = 0; a < run_len; ++a) {
      f.push_back(Inject{mem, Fault::stuck(at(c, base + a, 3), 1)});
      // A second bit of the same word fails the other read of the
      // fault-analysis elements, so reads hit entries of a full CAM
      if (a % 3 == 0) f.push_back(Inject{mem, Fault::stuck(at(c, base + a, 5), 0)});
    }
    for (unsigned round = 0; round < 2; ++round) {
      Capture cap;
      StreamDecoder dec(h.table());
      DiagRun r = prepare(h, analysis_cfg(1u << mem, round ? &fa : nullptr), f);
      const MemoryPrediction* p = prediction_of(r, mem);
      h.check(p && p->partials > 0 && p->max_open == p->full_limit,
              "memory %u: the model fills the CAM (limit %u)", mem, p ? p->full_limit : 0);
      if (round) h.check(p && p->full_hits > 0, "memory %u: reads hit entries of a full CAM", mem);

      // Exporter held from the start until well after the first failing
      // element, then random
      launch(h, r, cap, 1);
      h.sink_ready(100, 0);
      const uint64_t ops_before_fail =
          uint64_t(c.words()) + uint64_t(r.exp.algorithm.elements[1].ops.size()) * base;
      const uint64_t hold = ops_before_fail + 6000;
      const uint64_t hold_end = r.start + hold;
      while (h.now() < hold_end && !h.done_pin()) h.cycle();
      uint64_t last_op = 0;
      for (const BusOp& b : h.bus_log())
        if (b.where < 0) last_op = std::max(last_op, b.cycle);
      h.check(cap.nibbles.empty(), "memory %u: nothing transferred while ready is low", mem);
      h.check(last_op + 2000 < hold_end,
              "memory %u: test paused while the exporter is held (last operation at %llu, hold "
              "ends at %llu)",
              mem, (unsigned long long)last_op, (unsigned long long)hold_end);
      r.ready_pct = 20 + h.rng().below(60);
      h.sink_ready(100, r.ready_pct);
      finish(h, r, cap);
      h.on_sample = nullptr;
      compare_run(h, r, cap, dec);
    }
  }
}

// The algorithm source changes between runs: the element markers and masks
// follow the algorithm of each run
CM_TEST(diag_algorithm_switch, kTestTable, 4'000'000) {
  const rm::Algorithm fa = rm::fault_analysis_algorithm();
  const MemCfg& c = h.mem(2);
  const std::vector<Inject> f = {Inject{2, Fault::stuck(at(c, 77, 4), 1)},
                                 Inject{2, Fault::stuck(at(c, 300, 9), 0)}};
  const rm::Algorithm* order[] = {&fa, nullptr, &fa, nullptr};
  for (const rm::Algorithm* alg : order) {
    h.note("run with %s", alg ? "the fault-analysis program" : "the ROM");
    full_run(h, analysis_cfg(1u << 2, alg), f);
  }
}

// =============================================================================
// Modes
// =============================================================================
// Production mode exports nothing and counts no record, with failing memories
CM_TEST(diag_production_no_export, kTestTable, 3'000'000) {
  std::vector<Inject> f;
  for (unsigned mem : {0u, 2u, 11u}) {
    const MemCfg& c = h.mem(mem);
    f.push_back(Inject{mem, Fault::stuck(at(c, 5, 1), 1)});
    f.push_back(Inject{mem, Fault::transition(at(c, c.words() - 3, 0), false)});
  }
  rm::RunCfg cfg = analysis_cfg((1u << 0) | (1u << 2) | (1u << 11));
  cfg.analysis_mode = false;
  Capture cap;
  DiagRun r = prepare(h, cfg, f);
  h.check(r.groups.empty() && r.exp.fail_cnt > 0, "model: failing reads and no records");
  launch(h, r, cap);
  finish(h, r, cap);
  h.on_sample = nullptr;
  h.check(cap.valid_cycles == 0, "export valid never high (%llu cycles)",
          (unsigned long long)cap.valid_cycles);
  check_counters(h, r, 0);
  h.expect_eq(r.result0, r.exp.result_reg(0), "RESULT0");
}

// Repair and spare testing in fault-analysis mode: spare and verify passes
// fail too, count in FAIL_CNT, and never reach the stream
CM_TEST(diag_spare_and_verify_not_exported, kTestTable, 6'000'000) {
  std::vector<Inject> f;
  for (unsigned mem : {0u, 2u}) {
    const MemCfg& c = h.mem(mem);
    CellRef spare_cell;
    spare_cell.spare_row = 1;
    spare_cell.pcol      = c.cols() - 1;
    spare_cell.bit       = c.width / 2;
    CellRef spare_column = at(c, c.words() / 2, 0);
    spare_column.bit     = c.width + 1;
    f.push_back(Inject{mem, Fault::stuck(at(c, c.words() / 3, 1), 1)});
    f.push_back(Inject{mem, Fault::stuck(spare_cell, 0)});
    f.push_back(Inject{mem, Fault::stuck(spare_column, 1)});
  }
  rm::RunCfg cfg = analysis_cfg((1u << 0) | (1u << 2));
  cfg.repair_en = true;
  cfg.spare_en  = true;
  const DiagRun r = full_run(h, cfg, f);
  for (unsigned mem : {0u, 2u}) {
    const rm::MemRun& m = r.exp.mems[mem];
    const bool verified =
        std::find(m.phases.begin(), m.phases.end(), rm::Phase::VERIFY) != m.phases.end();
    h.check(m.spare_fails > 0 && m.main_fails > 0 && verified,
            "memory %u: model fails in main and spare passes (%llu, %llu), verify %d", mem,
            (unsigned long long)m.main_fails, (unsigned long long)m.spare_fails, int(verified));
  }
}

// Every memory of the table in one run: groups follow the memory order
CM_TEST(diag_every_memory, kTestTable, 8'000'000) {
  std::vector<Inject> f;
  uint32_t mask = 0;
  for (unsigned mem : h.present()) {
    const MemCfg& c = h.mem(mem);
    mask |= 1u << mem;
    f.push_back(Inject{mem, Fault::stuck(at(c, c.words() / 2, c.width / 2), 1)});
    f.push_back(Inject{mem, Fault::state(at(c, 7, 0), 1, at(c, 8, c.width - 1), 0)});
  }
  const DiagRun r = full_run(h, analysis_cfg(mask), f);
  unsigned last_mem = 0;
  bool ordered = true;
  for (const Group& g : r.groups) {
    ordered = ordered && g.mem >= last_mem;
    last_mem = g.mem;
  }
  h.check(ordered && r.pred.size() == h.present().size(), "groups in memory order");
}

// =============================================================================
// Reset and abort
// =============================================================================
// A fault-rich run to cut in mid-group
std::vector<Inject> busy_faults(Harness& h, unsigned mem, unsigned n) {
  const MemCfg& c = h.mem(mem);
  std::vector<Inject> f;
  for (unsigned k = 0; k < n; ++k) {
    const uint32_t a = h.rng().below(c.words());
    f.push_back(Inject{mem, k % 2 ? Fault::stuck(at(c, a, h.rng().below(c.width)), int(k % 4 == 1))
                                  : Fault::transition(at(c, a, h.rng().below(c.width)), k % 4 == 0)});
  }
  return f;
}

// Cycle of done within the given cycles, 0 when it stays low
static uint64_t wait_done(Harness& h, unsigned cycles) {
  for (unsigned i = 0; i <= cycles; ++i) {
    if (h.done_pin()) return h.now();
    h.cycle();
  }
  return 0;
}

// Runs until a group is in flight with at least three nibbles sent
bool reach_mid_group(Harness& h, const DiagRun& r, Capture& cap) {
  const uint64_t limit = h.now() + run_limit(h, r);
  while (h.now() < limit && !h.done_pin()) {
    if (cap.in_group && cap.group_nibbles >= 3 && h.top()->exp_valid_o) return true;
    h.cycle();
  }
  return false;
}

// A fault-rich run on one memory, followed until a group is in flight
static bool run_to_mid_group(Harness& h, DiagRun& r, Capture& cap, unsigned mem,
                             const rm::Algorithm* alg) {
  r = prepare(h, analysis_cfg(1u << mem, alg), busy_faults(h, mem, 30));
  launch(h, r, cap);
  return h.check(reach_mid_group(h, r, cap), "run reaches a group in flight");
}

// Controller reset with a group in flight, then a new run: the receiver drops
// the cut group and loses none of the new run
CM_TEST(diag_reset_during_export, kTestTable, 8'000'000) {
  const rm::Algorithm fa = rm::fault_analysis_algorithm();
  for (unsigned round = 0; round < 2; ++round) {
    const unsigned mem = round ? 6u : 2u;
    Capture cap;
    StreamDecoder dec(h.table());
    DiagRun a;
    if (!run_to_mid_group(h, a, cap, mem, round ? &fa : nullptr)) return;
    // A reset input falling in the clock-high phase still lets the current
    // cycle transfer, so the cut is counted once the reset is in
    cap.monitor.allow_cut();
    h.set_rst(false, round == 1);
    h.cycle(5);
    const size_t at_reset = cap.nibbles.size();
    const unsigned cut_after = cap.in_group ? cap.group_nibbles : 0;
    h.set_rst(true);
    h.cycle(6);
    h.check(!h.top()->exp_valid_o, "export valid low after the reset");
    h.check(cut_after > 0, "the reset cut a group after %u nibbles", cut_after);

    // Groups completed before the reset are the model's first groups
    decode_from(dec, cap, a.first_nibble);
    h.check(dec.in_group() == (cut_after > 0) && dec.pending_nibbles() == cut_after,
            "decoder holds the %u nibbles of the cut group", cut_after);
    compare_groups(h, dec.groups(), a.groups, 0, dec.groups().size(), "before the reset");
    h.cycle(50);
    h.check(cap.nibbles.size() == at_reset, "no transfer between the reset and the new run");

    const rm::RunCfg next = analysis_cfg((1u << mem) | (1u << 0), round ? nullptr : &fa);
    next_run(h, prepare(h, next, busy_faults(h, mem, 12)), cap, dec, cut_after > 0 ? 1 : 0);
  }
}

// Abort with the sink's ready held low in mid-group: valid falls without a
// transfer, the run ends within 24 cycles, and the next run is whole
CM_TEST(diag_abort_ready_low_mid_group, kTestTable, 8'000'000) {
  const rm::Algorithm fa = rm::fault_analysis_algorithm();
  for (unsigned round = 0; round < 2; ++round) {
    const unsigned mem = round ? 19u : 11u;
    Capture cap;
    StreamDecoder dec(h.table());
    DiagRun a;
    if (!run_to_mid_group(h, a, cap, mem, round ? &fa : nullptr)) return;
    h.sink_ready(100, 0);
    h.cycle(4 + h.rng().below(8));
    h.check(h.top()->exp_valid_o, "valid held while ready is low");
    const size_t held = cap.nibbles.size();
    cap.monitor.allow_cut();
    const ApbResult w = h.apb_write(reg::CMD, reg::CMD_ABORT);
    h.check(!w.err, "ABORT write accepted");
    const uint64_t done_at = wait_done(h, 24);
    h.check(done_at && done_at - w.end_cycle <= 24, "done %llu cycles after the abort write",
            (unsigned long long)(done_at ? done_at - w.end_cycle : 0));
    h.check(!h.top()->exp_valid_o, "export valid low once the run is aborted");
    h.check(cap.nibbles.size() == held, "no transfer while ready is low");
    const uint32_t st = h.rd(reg::STATUS);
    h.check((st & reg::ST_ABORTED) && (st & reg::ST_DONE) && !(st & reg::ST_BUSY),
            "STATUS 0x%08x after the abort", st);
    h.sink_ready(100, 50);
    h.cycle(60);
    h.check(cap.nibbles.size() == held, "nothing exported after the abort");
    h.check(cap.monitor.cuts() >= 1, "the group in flight was cut");

    decode_from(dec, cap, a.first_nibble);
    h.check(dec.in_group(), "the cut group has no last nibble");
    compare_groups(h, dec.groups(), a.groups, 0, dec.groups().size(), "before the abort");

    const rm::RunCfg next = analysis_cfg(1u << mem, round ? nullptr : &fa);
    next_run(h, prepare(h, next, busy_faults(h, mem, 12)), cap, dec, 1);
  }
}

// Abort while a failing read is in flight: the read belongs to the aborted
// run, so it must never reach the CAM, the stream or the next run
CM_TEST(diag_abort_failing_read_in_flight, kTestTable, 8'000'000) {
  for (unsigned round = 0; round < 2; ++round) {
    const unsigned mem = round ? 19u : 11u;
    Capture cap;
    StreamDecoder dec(h.table());

    DiagRun a = prepare(h, analysis_cfg(1u << mem), busy_faults(h, mem, 6));

    // The first failing read after a third of the reads, in the model's order
    std::vector<bool> read_fails;
    for (const rm::BusOp& op : a.exp.mems[mem].ops) {
      if (op.kind == rm::BusKind::READ) read_fails.push_back(op.fail);
    }
    size_t target = read_fails.size() / 3 + h.rng().below(unsigned(read_fails.size() / 3));
    while (target < read_fails.size() && !read_fails[target]) ++target;
    if (!h.check(target < read_fails.size(), "model predicts a failing read to abort on")) return;

    launch(h, a, cap, 100);
    const auto capture = h.on_sample;
    size_t   log_pos  = h.bus_log().size();
    size_t   reads    = 0;
    bool     posted   = false;
    unsigned abort_id = 0;
    h.on_sample = [&](Harness& x) {
      capture(x);
      const std::vector<BusOp>& log = x.bus_log();
      for (; log_pos < log.size(); ++log_pos) {
        const BusOp& b = log[log_pos];
        if (b.where != -1 || b.cmd != Cmd::READ || !b.sel.test_en || b.sel.mem_id != mem) continue;
        if (reads++ == target && !posted) {
          posted   = true;
          abort_id = x.apb_post(true, reg::CMD, reg::CMD_ABORT);
        }
      }
    };

    const uint64_t limit = h.now() + run_limit(h, a);
    while (!posted && !h.done_pin() && h.now() < limit) h.cycle();
    if (!h.check(posted, "failing read %zu reached the bus", target)) return;
    h.wait_apb(abort_id);
    h.check(!h.apb_result(abort_id).err, "ABORT write accepted");
    const uint64_t done_at = wait_done(h, 24);
    h.check(done_at != 0, "done within 24 cycles of the abort");
    const size_t held = cap.nibbles.size();
    h.cycle(200);
    h.check(cap.nibbles.size() == held, "nothing exported after the abort");
    h.on_sample = capture;

    decode_from(dec, cap, a.first_nibble);
    compare_groups(h, dec.groups(), a.groups, 0, dec.groups().size(), "before the abort");

    next_run(h, prepare(h, analysis_cfg(1u << mem), busy_faults(h, mem, 12)), cap, dec, 1);
  }
}

// =============================================================================
// Random fault maps
// =============================================================================
// Every type but retention, which random maps under backpressure cannot
// predict before the run (see dictionary_faults)
Fault random_diag_fault(Rng& r, const MemCfg& c) {
  auto any_cell = [&](bool spare_ok) {
    CellRef x = cell_of(c, r.below(c.words()), r.below(c.width));
    if (spare_ok && r.chance(10)) x.bit = c.width + r.below(2);
    return x;
  };
  auto near = [&](const CellRef& v) {
    CellRef a = v;
    a.pcol = r.below(c.cols());
    a.bit  = r.below(c.width);
    if (a == v) a.bit = (a.bit + 1) % c.width;
    return a;
  };
  const CellRef v = any_cell(false);
  switch (r.below(10)) {
    case 0: return Fault::stuck(any_cell(true), 0);
    case 1: return Fault::stuck(any_cell(true), 1);
    case 2: return Fault::transition(any_cell(true), true);
    case 3: return Fault::transition(any_cell(true), false);
    case 4: return Fault::stuck_open(v);
    case 5: return Fault::decoder(v, any_cell(false), r.chance(50));
    case 6: return Fault::inversion(near(v), r.chance(50), v);
    case 7: return Fault::idempotent(near(v), r.chance(50), v, int(r.below(2)));
    case 8: return Fault::state(any_cell(false), int(r.below(2)), v, int(r.below(2)));
    default: return Fault::stuck(v, int(r.below(2)));
  }
}

// Random maps on random memories with March C-, the fault-analysis algorithm
// and a double-read program, random backpressure in every run
CM_TEST(diag_random_maps, kTestTable, 30'000'000) {
  Rng r(h.seed() ^ 0xd1a6ull);
  const rm::Algorithm fa = rm::fault_analysis_algorithm();
  rm::Algorithm dbl;
  dbl.elements = {element(false, {kW1}), element(true, {kR1, kR1, kW0, kR0}),
                  element(false, {kR0, kW1, kR1, kR1, kW0})};
  const rm::Algorithm* algs[] = {nullptr, &fa, &dbl};
  const unsigned mems[] = {0u, 2u, 6u, 11u, 19u};
  for (unsigned round = 0; round < 6; ++round) {
    uint32_t mask = 0;
    std::vector<Inject> f;
    for (unsigned m : mems) {
      if (r.chance(50)) continue;
      mask |= 1u << m;
      const unsigned n = r.below(round < 3 ? 8 : 60);
      for (unsigned k = 0; k < n; ++k) f.push_back(Inject{m, random_diag_fault(r, h.mem(m))});
    }
    if (!mask) mask = 1u << 2;
    const rm::Algorithm* alg = algs[r.below(3)];
    h.note("round %u: mask 0x%x, %zu faults, %s", round, mask, f.size(),
           alg ? alg->describe().c_str() : "ROM");
    const unsigned before = h.errors();
    full_run(h, analysis_cfg(mask, alg, 64 + r.below(100)), f);
    if (h.errors() != before) {
      for (const Inject& x : f) h.note("  memory %u: %s", x.mem, x.fault.describe().c_str());
      break;
    }
  }
}

// A sample of chip memories, wide and deep, behind bus stages
CM_TEST(diag_chip_sample, kChipTable, 12'000'000) {
  Rng r(h.seed() ^ 0xc41bull);
  std::vector<Inject> f;
  uint32_t mask = 0;
  for (unsigned m : {1u, 16u, 27u}) {
    mask |= 1u << m;
    for (unsigned k = 0; k < 20; ++k) f.push_back(Inject{m, random_diag_fault(r, h.mem(m))});
  }
  full_run(h, analysis_cfg(mask), f);
}
