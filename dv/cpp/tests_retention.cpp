// =============================================================================
// tests_retention.cpp : retention faults while the export holds the test
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <set>
#include <string>
#include <sys/stat.h>
#include <tuple>
#include <vector>

#include "Vcm_tb_top.h"
#include "cm_diag_model.h"
#include "cm_diag_run.h"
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
// Receiver patterns
// =============================================================================
// Ready low for about a thousand cycles at a time, with short stretches that
// drain
ReadyPattern held_low() { return ReadyPattern{{{1200, 0}, {300, 100}, {700, 0}, {200, 40}}}; }

ReadyPattern random_pattern(Rng& r) {
  static const StretchDraw kDraw{{0, 0, 0, 3, 15, 50, 100}, 100, 2500, 20, 1000};
  ReadyPattern p;
  add_stretches(r, p, 3 + r.below(6), kDraw);
  p.stretches.push_back(Stretch{100 + r.below(400), 100});
  return p;
}

// =============================================================================
// Runs
// =============================================================================
// The expected outcome and stream of StreamRun come from the model on the
// timing observed on the bus
struct RetRun : StreamRun {
  ReadyPattern                   ready;
  std::array<uint64_t, kNumMems> seeds{};
  std::array<Repair, kNumMems>   func{};   // collar repair registers before the run

  // Design
  Capture                  capture;
  std::vector<SigTransfer> sigs;
  rm::BusTiming            timing;
  uint32_t                 spare = 0;

  // Model on its own schedule
  rm::RunOutcome untimed;
  uint64_t       stall_gaps  = 0;
  uint64_t       stall_fails = 0;   // failing reads the own schedule misses
};

RunSeed run_seed{1299709, 7919, 611953};

std::vector<std::unique_ptr<MacroModel>> model_macros(Harness& h, const RetRun& r) {
  return run_macros(h, r.cfg.mem_en, r.seeds, r.faults);
}

rm::RunOutcome model_outcome(Harness& h, const RetRun& r,
                             std::vector<std::unique_ptr<MacroModel>>& own,
                             const rm::BusTiming* timing) {
  return run_outcome(h, r.cfg, r.func, own, timing);
}

// Fresh macro contents with the faults, and the model on its own schedule
RetRun arm(Harness& h, const rm::RunCfg& cfg, const std::vector<Inject>& faults,
           const ReadyPattern& ready) {
  RetRun r;
  r.cfg    = cfg;
  r.faults = faults;
  r.ready  = ready;
  reseed_run(h, cfg.mem_en, run_seed, r.seeds, r.func);
  const uint32_t mask = cfg.mem_en & present_mask(h.table());
  for (const Inject& f : faults) {
    if (!h.check(((mask >> f.mem) & 1u) != 0, "fault on memory %u outside the run", f.mem))
      continue;
    h.macro(f.mem).add_fault(f.fault);
  }
  std::vector<std::unique_ptr<MacroModel>> own = model_macros(h, r);
  r.untimed = model_outcome(h, r, own, nullptr);
  return r;
}

uint64_t run_bound(const Harness& h, const RetRun& r) {
  const uint64_t n = 20000 + pass_cycle_allowance(h, r.untimed.algorithm, r.cfg);
  // Stream estimate from the own schedule, with room for the decays
  uint64_t nibbles = 0;
  for (const MemoryPrediction& p : predict_run(h.table(), r.untimed, r.cfg.analysis_mode))
    for (const Group& g : p.groups) nibbles += g.nibbles;
  return n + (4 * nibbles + 2000) * r.ready.period() / r.ready.ready_cycles() + r.ready.period();
}

// Start, follow the ready pattern until done, read the registers and take the
// cycle of every read and write at the macros
void drive(Harness& h, RetRun& r) {
  load_run(h, r.cfg);
  const size_t sigs_before = h.sig_log().size();
  h.sink_ready(100, r.ready.percent_at(0));
  install_capture(h, &r.capture);
  r.start = h.start_measured();

  const uint64_t limit = h.now() + run_bound(h, r);
  h.check(h.wait_until([&h] { return !h.done_pin(); }, 16), "done falls after the start");
  while (!h.done_pin()) {
    if (h.now() >= limit) {
      h.error("run did not end within %llu cycles", (unsigned long long)(limit - r.start));
      break;
    }
    h.sink_ready(100, r.ready.percent_at(h.now() - r.start));
    h.cycle();
  }
  r.end = h.now();

  h.sink_ready(100, 100);
  check_quiet_after_done(h, r.capture);
  h.on_sample = nullptr;

  read_run_regs(h, r);
  r.spare = h.rd(reg::SPARE);
  r.sigs.assign(h.sig_log().begin() + long(sigs_before), h.sig_log().end());

  for (const MacroAccess& a : h.macro_log())
    if (a.test) r.timing[a.mem].push_back(rm::TimedOp{a.write, a.addr, a.cycle});
}

// Failing main reads of the timed model that the own schedule does not have
uint64_t extra_fails(const rm::MemRun& timed, const rm::MemRun& own) {
  using Key = std::tuple<unsigned, unsigned, uint32_t, unsigned>;
  std::set<Key> seen;
  for (const rm::FailRead& f : own.fails)
    if (f.run == rm::RunKind::MAIN) seen.insert(Key{f.pass, f.elem, f.laddr, f.rpos});
  uint64_t n = 0;
  for (const rm::FailRead& f : timed.fails)
    if (f.run == rm::RunKind::MAIN && !seen.count(Key{f.pass, f.elem, f.laddr, f.rpos})) ++n;
  return n;
}

// The model on the observed timing, its stream, and the macros it leaves
// against the testbench macros after the same idle time
void predict(Harness& h, RetRun& r) {
  std::vector<std::unique_ptr<MacroModel>> own = model_macros(h, r);
  r.exp = model_outcome(h, r, own, &r.timing);
  h.check(r.exp.timing_error().empty(), "bus agrees with the model: %s",
          r.exp.timing_error().c_str());

  predict_stream(h, r);

  h.cycle(MacroModel::kRetentionCycles + 1);
  for (unsigned id = 0; id < kNumMems; ++id) {
    if (!own[id]) continue;
    const rm::MemRun& m = r.exp.mems[id];
    r.stall_gaps += m.stall_gaps;
    r.stall_fails += extra_fails(m, r.untimed.mems[id]);
    check_array(h, id, *own[id]);
  }
}

// =============================================================================
// Comparisons
// =============================================================================
// Registers, signatures, stream and invariants of a run against the model
void compare(Harness& h, RetRun& r) {
  check_ended(h, r);
  check_counters(h, r, r.groups.size());
  if (r.cfg.repair_en || r.cfg.spare_en) h.expect_eq(r.spare, r.exp.spare_bits, "SPARE");
  check_monitor(h, r.capture);

  std::vector<uint64_t> sigs;
  for (unsigned m = 0; m < kNumMems; ++m)
    if (r.exp.mems[m].sig_offered) sigs.push_back(signature_of(m, r.exp.mems[m]));
  h.check(r.sigs.size() == sigs.size(), "%zu signatures taken, model %zu", r.sigs.size(),
          sigs.size());
  for (size_t i = 0; i < std::min(sigs.size(), r.sigs.size()); ++i)
    h.expect_eq(r.sigs[i].value, sigs[i], "signature");

  StreamDecoder dec(h.table());
  dec.push(r.capture.nibbles);
  for (const std::string& e : dec.errors()) h.error("decoder: %s", e.c_str());
  h.check(dec.stray_nibbles() == 0 && dec.dropped_groups() == 0 && !dec.in_group(),
          "every nibble in a whole group");
  compare_groups(h, dec.groups(), r.groups, 0, r.groups.size(), "stream");
  compare_nibbles(h, r.capture.nibbles, 0, r.stream);
  check_invariants_all(h, r, dec.groups());
  h.note("%llu cycles, %zu groups, %llu records, %llu partial, %zu nibbles, %llu stall cycles, "
         "%llu stall gaps, %llu failing reads from stalls",
         (unsigned long long)(r.end - r.start), r.groups.size(), (unsigned long long)r.records,
         (unsigned long long)r.partials, r.stream.size(),
         (unsigned long long)r.capture.monitor.stalls(), (unsigned long long)r.stall_gaps,
         (unsigned long long)r.stall_fails);
}

RetRun full_run(Harness& h, const rm::RunCfg& cfg, const std::vector<Inject>& faults,
                const ReadyPattern& ready) {
  RetRun r = arm(h, cfg, faults, ready);
  drive(h, r);
  predict(h, r);
  compare(h, r);
  return r;
}

// =============================================================================
// Faults
// =============================================================================
// A run of stuck cells on IO 3 that fills the CAM within one element, with a
// second IO on every third word so that reads also hit entries of a full CAM
std::vector<Inject> cam_filler(const Harness& h, unsigned mem, uint32_t base, unsigned length) {
  const MemCfg& c = h.mem(mem);
  std::vector<Inject> v;
  for (uint32_t a = 0; a < length; ++a) {
    v.push_back(Inject{mem, Fault::stuck(at(c, base + a, 3), 1)});
    if (a % 3 == 0) v.push_back(Inject{mem, Fault::stuck(at(c, base + a, 5), 0)});
  }
  return v;
}

// Retention victims of both values below, inside and above the filler, on
// IOs that the filler leaves alone
std::vector<Inject> victims(const Harness& h, unsigned mem, Rng& r) {
  const MemCfg& c = h.mem(mem);
  const uint32_t n = c.words();
  std::vector<Inject> v;
  const uint32_t where[] = {n / 8, n / 4 + 7, n / 2, 5 * n / 8 + 3, 3 * n / 4, n - 2};
  for (unsigned k = 0; k < 6; ++k) {
    unsigned io = 6 + r.below(c.width - 6);
    v.push_back(Inject{mem, Fault::retention(at(c, where[k], io), int(k % 2))});
  }
  return v;
}

// Filler and victims on every memory of the list
std::vector<Inject> held_faults(Harness& h, const std::vector<unsigned>& mems) {
  std::vector<Inject> f;
  for (unsigned mem : mems) {
    const MemCfg& c = h.mem(mem);
    const std::vector<Inject> fill = cam_filler(h, mem, c.words() / 4, 16);
    const std::vector<Inject> v    = victims(h, mem, h.rng());
    f.insert(f.end(), fill.begin(), fill.end());
    f.insert(f.end(), v.begin(), v.end());
  }
  return f;
}

uint32_t mask_of(const std::vector<unsigned>& mems) {
  uint32_t mask = 0;
  for (unsigned mem : mems) mask |= 1u << mem;
  return mask;
}

// Random faults of every other type on words apart from the filler
Fault random_fault(Rng& r, const MemCfg& c) {
  const CellRef v = cell_of(c, r.below(c.words()), r.below(c.width));
  CellRef a = cell_of(c, r.below(c.words()), r.below(c.width));
  if (a == v) a.bit = (a.bit + 1) % c.width;
  switch (r.below(8)) {
    case 0: return Fault::stuck(v, int(r.below(2)));
    case 1: return Fault::transition(v, r.chance(50));
    case 2: return Fault::stuck_open(v);
    case 3: return Fault::inversion(a, r.chance(50), v);
    case 4: return Fault::idempotent(a, r.chance(50), v, int(r.below(2)));
    case 5: return Fault::state(a, int(r.below(2)), v, int(r.below(2)));
    default: return Fault::retention(v, int(r.below(2)));
  }
}

}  // namespace

// =============================================================================
// Export held low
// =============================================================================
// Ready low for long stretches while the CAM is full: the test waits with
// every macro idle, the retention victims decay, and the model takes the
// decay from the observed bus. March C- alone never idles long enough, so
// every retention failure comes from a stall. The second round adds the spare
// and verify passes, whose reads follow the decays of the main passes.
CM_TEST(retention_export_held_low, kTestTable, 12'000'000) {
  const std::vector<unsigned> mems = {0u, 2u, 11u};
  const std::vector<Inject> f    = held_faults(h, mems);
  const uint32_t mask            = mask_of(mems);
  for (unsigned round = 0; round < 2; ++round) {
    rm::RunCfg cfg = analysis_cfg(mask);
    cfg.repair_en = round == 1;
    cfg.spare_en  = round == 1;
    h.note("round %u: repair %u", round, round);
    const RetRun r = full_run(h, cfg, f, held_low());
    for (unsigned mem : mems) {
      const rm::MemRun& m = r.exp.mems[mem];
      const MemoryPrediction* p = nullptr;
      for (const MemoryPrediction& x : r.pred)
        if (x.mem == mem) p = &x;
      h.check(p && p->partials > 0, "memory %u: the CAM fills", mem);
      if (round == 1) h.check(m.spare_run && m.analyzed, "memory %u: spare passes replayed", mem);
      h.check(m.stall_gaps > 0 && extra_fails(m, r.untimed.mems[mem]) > 0,
              "memory %u: stalls of %llu gaps decay the victims", mem,
              (unsigned long long)m.stall_gaps);
    }
  }
}

// The fault-analysis program of the cases folder with its two pauses, long
// enough for retention in the first round and too short in the second, and
// stalls on top
CM_TEST(retention_export_fault_analysis_case, kTestTable, 12'000'000) {
  rm::ProgramFile file;
  std::string err;
  if (!h.check(rm::load_program_file(cases_dir() + "/fault_analysis.uc", file, err),
               "program file: %s", err.c_str()))
    return;
  const std::vector<unsigned> mems = {0u, 11u};
  const std::vector<Inject> f    = held_faults(h, mems);
  const uint32_t mask            = mask_of(mems);
  for (uint32_t pause : {150u, 30u}) {
    rm::RunCfg cfg = analysis_cfg(mask, nullptr, pause);
    cfg.use_store = true;
    cfg.ucode     = file.words;
    h.note("pause %u", pause);
    const RetRun r = full_run(h, cfg, f, held_low());
    for (unsigned mem : mems)
      h.check(r.exp.mems[mem].stall_gaps > 0, "memory %u: the test stalls", mem);
  }
}

// Random fault maps with retention victims, random ready patterns and
// algorithms, on fixed seeds
CM_TEST(retention_export_random_ready, kTestTable, 30'000'000) {
  Rng r(h.seed() ^ 0x7e7e11ull);
  const rm::Algorithm fa = rm::fault_analysis_algorithm();
  rm::Algorithm dbl;
  dbl.elements = {element(false, {{true, 1}}),
                  element(true, {{false, 1}, {false, 1}, {true, 0}, {false, 0}}),
                  element(false, {{false, 0}, {true, 1}, {false, 1}, {false, 1}, {true, 0}})};
  const rm::Algorithm* algs[] = {nullptr, &fa, &dbl};
  const unsigned pool[] = {0u, 2u, 11u};
  uint64_t stall_fails = 0;
  for (unsigned round = 0; round < 4; ++round) {
    uint32_t mask = 0;
    std::vector<Inject> f;
    for (unsigned m : pool) {
      if (r.chance(50)) continue;
      mask |= 1u << m;
      const MemCfg& c = h.mem(m);
      const std::vector<Inject> fill = cam_filler(h, m, r.below(c.words() - 40), 12 + r.below(24));
      f.insert(f.end(), fill.begin(), fill.end());
      const unsigned n = 3 + r.below(8);
      for (unsigned k = 0; k < n; ++k) {
        const CellRef v = cell_of(c, r.below(c.words()), 6 + r.below(c.width - 6));
        f.push_back(Inject{m, k % 2 ? Fault::retention(v, int(r.below(2))) : random_fault(r, c)});
      }
    }
    if (!mask) mask = 1u << 2;
    const rm::Algorithm* alg = algs[round % 3];
    rm::RunCfg cfg = analysis_cfg(mask, alg, 20 + r.below(150));
    cfg.repair_en = r.chance(30);
    cfg.spare_en  = r.chance(30);
    const ReadyPattern ready = random_pattern(r);
    h.note("round %u: mask 0x%x, %zu faults, %s, pause %u, repair %d, spare %d, ready %s", round,
           mask, f.size(), alg ? alg->describe().c_str() : "ROM", cfg.pause_len,
           int(cfg.repair_en), int(cfg.spare_en), ready.describe().c_str());
    const unsigned before = h.errors();
    const RetRun run = full_run(h, cfg, f, ready);
    stall_fails += run.stall_fails;
    if (h.errors() != before) {
      for (const Inject& x : f) h.note("  memory %u: %s", x.mem, x.fault.describe().c_str());
      break;
    }
  }
  h.check(stall_fails > 0, "stalls decay retention victims in some round (%llu failing reads)",
          (unsigned long long)stall_fails);
}

// Chip memories behind two and three bus stages, where more reads are in
// flight and the CAM is full at fewer entries
CM_TEST(retention_export_chip_stages, kChipTable, 8'000'000) {
  const std::vector<unsigned> mems = {23u, 27u};
  const std::vector<Inject> f    = held_faults(h, mems);
  const uint32_t mask            = mask_of(mems);
  const RetRun run = full_run(h, analysis_cfg(mask), f, held_low());
  for (unsigned mem : mems)
    h.check(run.exp.mems[mem].stall_gaps > 0, "memory %u: the test stalls", mem);
}
