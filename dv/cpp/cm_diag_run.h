// =============================================================================
// cm_diag_run.h : export stream runs of the diagnosis tests
// =============================================================================

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vcm_tb_top.h"
#include "cm_diag_model.h"
#include "cm_harness.h"
#include "cm_ref_model.h"
#include "cm_stream.h"
#include "cm_test_run.h"

namespace cm::test {

// =============================================================================
// Configurations and cells
// =============================================================================
inline ref::RunCfg analysis_cfg(uint32_t mask, const ref::Algorithm* alg = nullptr,
                                uint32_t pause = 200) {
  ref::RunCfg c;
  c.analysis_mode = true;
  c.repair_en     = false;
  c.spare_en      = false;
  c.mem_en        = mask;
  c.pause_len     = pause;
  if (alg) {
    c.use_store = true;
    c.ucode     = ref::encode_program(*alg);
  }
  return c;
}

inline ref::Element element(bool down, std::vector<ref::MarchOp> ops) {
  ref::Element e;
  e.down = down;
  e.ops  = std::move(ops);
  return e;
}

inline CellRef at(const MemCfg& c, uint32_t laddr, unsigned io) { return cell_of(c, laddr, io); }

// =============================================================================
// Ready patterns
// =============================================================================
// Ready as stretches of cycles, each with the percentage of cycles in which
// ready is high, repeated from the start of the run
struct Stretch {
  uint64_t cycles;
  unsigned percent;
};

struct ReadyPattern {
  std::vector<Stretch> stretches;

  uint64_t period() const {
    uint64_t n = 0;
    for (const Stretch& s : stretches) n += s.cycles;
    return std::max<uint64_t>(n, 1);
  }

  unsigned percent_at(uint64_t t) const {
    uint64_t at = t % period();
    for (const Stretch& s : stretches) {
      if (at < s.cycles) return s.percent;
      at -= s.cycles;
    }
    return 100;
  }

  // Ready cycles per period, at least one
  uint64_t ready_cycles() const {
    uint64_t n = 0;
    for (const Stretch& s : stretches) n += s.cycles * s.percent / 100;
    return std::max<uint64_t>(n, 1);
  }

  std::string describe() const {
    std::string s;
    for (const Stretch& x : stretches)
      s += (s.empty() ? "" : " ") + std::to_string(x.cycles) + "@" + std::to_string(x.percent) +
           "%";
    return s;
  }
};

// Stretches with percentages drawn from a table; stretches of ready low
// take their length from the low range, the others from the high range
struct StretchDraw {
  std::vector<unsigned> percents;
  uint64_t              low_min;
  uint64_t              low_span;
  uint64_t              high_min;
  uint64_t              high_span;
};

inline void add_stretches(Rng& r, ReadyPattern& p, unsigned n, const StretchDraw& d) {
  for (unsigned k = 0; k < n; ++k) {
    const unsigned percent = d.percents[r.below(unsigned(d.percents.size()))];
    const uint64_t cycles  = percent == 0 ? d.low_min + r.below(unsigned(d.low_span))
                                          : d.high_min + r.below(unsigned(d.high_span));
    p.stretches.push_back(Stretch{cycles, percent});
  }
}

// =============================================================================
// Stream capture
// =============================================================================
struct Capture {
  std::vector<diag::Nibble> nibbles;
  diag::StreamMonitor       monitor;
  unsigned                  group_nibbles = 0;   // nibbles of the group in flight
  bool                      in_group      = false;
  uint64_t                  valid_cycles  = 0;
  uint64_t                  last_transfer = 0;
};

inline void install_capture(Harness& h, Capture* cap) {
  h.on_sample = [cap](Harness& x) {
    Vcm_tb_top* t = x.top();
    const bool valid = t->exp_valid_o;
    const bool ready = t->exp_ready_i;
    cap->monitor.sample(valid, ready, t->exp_data_o, t->exp_first_o, t->exp_last_o);
    if (valid) ++cap->valid_cycles;
    if (!(valid && ready)) return;
    const diag::Nibble n{uint8_t(t->exp_data_o & 0xfu), bool(t->exp_first_o),
                         bool(t->exp_last_o)};
    cap->nibbles.push_back(n);
    cap->last_transfer = x.now();
    if (n.first) cap->group_nibbles = 0;
    ++cap->group_nibbles;
    cap->in_group = !n.last;
  };
}

// =============================================================================
// Run record
// =============================================================================
// Configuration, registers after the run and the model's stream
struct StreamRun {
  ref::RunCfg         cfg;
  std::vector<Inject> faults;
  ref::RunOutcome     exp;

  // Design
  uint64_t start    = 0;
  uint64_t end      = 0;
  uint32_t status   = 0;
  uint32_t result0  = 0;
  uint32_t result1  = 0;
  uint32_t fail_cnt = 0;
  uint32_t rec_cnt  = 0;
  uint32_t part_cnt = 0;
  uint32_t grp_cnt  = 0;

  // Model
  std::vector<diag::MemoryPrediction> pred;
  std::vector<diag::Group>            groups;   // every memory in test order
  std::vector<diag::Nibble>           stream;
  uint64_t                            records  = 0;
  uint64_t                            partials = 0;
};

// Groups, records and nibbles that the model's CAM gives for the outcome
inline void predict_stream(Harness& h, StreamRun& r) {
  r.pred = diag::predict_run(h.table(), r.exp, r.cfg.analysis_mode);
  for (const diag::MemoryPrediction& p : r.pred) {
    h.check(p.error.empty(), "model CAM events of memory %u: %s", p.mem, p.error.c_str());
    r.groups.insert(r.groups.end(), p.groups.begin(), p.groups.end());
    r.records += p.records;
    r.partials += p.partials;
  }
  r.stream = diag::encode_stream(h.table(), r.groups);
}

// Forty cycles after done with neither valid nor a transfer
inline void check_quiet_after_done(Harness& h, const Capture& cap) {
  const size_t before = cap.nibbles.size();
  for (unsigned i = 0; i < 40; ++i) {
    if (h.top()->exp_valid_o) {
      h.error("export valid %u cycles after done", i);
      break;
    }
    h.cycle();
  }
  h.check(cap.nibbles.size() == before, "no transfer after done");
}

// Registers common to every run record: StreamRun and the stress runs
template <typename Run>
inline void read_run_regs(Harness& h, Run& r) {
  r.status   = h.rd(reg::STATUS);
  r.result0  = h.rd(reg::RESULT0);
  r.result1  = h.rd(reg::RESULT1);
  r.fail_cnt = h.rd(reg::FAIL_CNT);
  r.rec_cnt  = h.rd(reg::REC_CNT);
  r.part_cnt = h.rd(reg::PART_CNT);
  r.grp_cnt  = h.rd(reg::GRP_CNT);
}

// =============================================================================
// Model runs
// =============================================================================
// Fresh macro contents for the memories of a run, and the collar repair
// registers before it
inline void reseed_run(Harness& h, uint32_t mem_en, RunSeed& seed,
                       std::array<uint64_t, kNumMems>& seeds, std::array<Repair, kNumMems>& func) {
  ++seed.runs;
  const uint32_t mask = mem_en & present_mask(h.table());
  for (unsigned id : h.present()) {
    func[id] = h.collar_func_repair(id);
    if (!((mask >> id) & 1u)) continue;
    seeds[id] = h.seed() * seed.per_seed + id * seed.per_mem + seed.runs * seed.per_run;
    h.reseed_macro(id, seeds[id]);
  }
}

// The model's macros of a run, with the same contents and faults
inline std::vector<std::unique_ptr<MacroModel>> run_macros(
    Harness& h, uint32_t mem_en, const std::array<uint64_t, kNumMems>& seeds,
    const std::vector<Inject>& faults) {
  std::vector<std::unique_ptr<MacroModel>> own(kNumMems);
  const uint32_t mask = mem_en & present_mask(h.table());
  for (unsigned id : h.present())
    if ((mask >> id) & 1u) own[id] = std::make_unique<MacroModel>(h.mem(id), seeds[id]);
  for (const Inject& f : faults)
    if (own[f.mem]) own[f.mem]->add_fault(f.fault);
  return own;
}

inline ref::RunOutcome run_outcome(Harness& h, const ref::RunCfg& cfg,
                                   std::array<Repair, kNumMems> func,
                                   std::vector<std::unique_ptr<MacroModel>>& own,
                                   const ref::BusTiming* timing) {
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  for (unsigned id = 0; id < kNumMems; ++id) macros[id] = own[id].get();
  ref::RunHooks hooks;
  hooks.timing = timing;
  return ref::RefModel(h.table()).run(cfg, macros, &func, hooks);
}

// Every cell of the testbench macro, spares included, against the model's
// macro after the same idle time. The testbench idles first, for
// kRetentionCycles + 1 cycles.
inline void check_array(Harness& h, unsigned id, MacroModel& own) {
  for (unsigned k = 0; k < MacroModel::kRetentionCycles; ++k) own.idle_cycle();
  const MemCfg& c = h.mem(id);
  unsigned differ = 0;
  CellRef first;
  for (int spare = -1; spare < 2; ++spare)
    for (uint32_t row = 0; row < (spare < 0 ? c.rows() : 1u); ++row)
      for (uint32_t col = 0; col < c.cols(); ++col)
        for (uint32_t bit = 0; bit < c.width + 2; ++bit) {
          CellRef x;
          x.spare_row = spare;
          x.prow      = row;
          x.pcol      = col;
          x.bit       = bit;
          if (own.cell(x) == h.macro(id).cell(x)) continue;
          if (differ++ == 0) first = x;
        }
  h.check(differ == 0,
          "memory %u: %u cells differ from the model after the run, first row %u spare %d col %u "
          "bit %u",
          id, differ, first.prow, first.spare_row, first.pcol, first.bit);
}

// =============================================================================
// Comparisons
// =============================================================================
inline void check_ended(Harness& h, const StreamRun& r) {
  h.check((r.status & reg::ST_DONE) && !(r.status & reg::ST_BUSY) && !(r.status & reg::ST_ABORTED),
          "STATUS 0x%08x: done, not busy, not aborted", r.status);
  h.expect_eq(r.result0, r.exp.result_reg(0), "RESULT0");
  h.expect_eq(r.result1, r.exp.result_reg(1), "RESULT1");
}

inline void check_counters(Harness& h, const StreamRun& r, uint64_t groups) {
  h.expect_eq(r.fail_cnt, r.exp.fail_cnt, "FAIL_CNT");
  h.expect_eq(r.rec_cnt, r.records, "REC_CNT");
  h.expect_eq(r.part_cnt, r.partials, "PART_CNT");
  h.expect_eq(r.grp_cnt, groups, "GRP_CNT");
}

inline void check_monitor(Harness& h, const Capture& cap) {
  for (const std::string& e : cap.monitor.errors()) h.error("export handshake: %s", e.c_str());
}

inline std::string group_header(const diag::Group& g) {
  char buf[96];
  std::snprintf(buf, sizeof buf, "memory %u pass %u element %u reads %u", g.mem, g.pass, g.elem,
                g.reads);
  return buf;
}

// Decoded groups against the predicted ones, record by record
inline bool compare_groups(Harness& h, const std::vector<diag::Group>& seen,
                           const std::vector<diag::Group>& expect, size_t expect_from,
                           size_t expect_count, const char* what) {
  bool ok = h.check(seen.size() == expect_count, "%s: %zu groups decoded, model %zu", what,
                    seen.size(), expect_count);
  unsigned reported = 0;
  for (size_t i = 0; i < std::min(seen.size(), expect_count); ++i) {
    const diag::Group& a = seen[i];
    const diag::Group& b = expect[expect_from + i];
    if (a.mem != b.mem || a.pass != b.pass || a.elem != b.elem || a.reads != b.reads) {
      ok = false;
      if (reported++ < 4)
        h.error("%s: group %zu is %s, model %s", what, i, group_header(a).c_str(),
                group_header(b).c_str());
      continue;
    }
    const MemCfg& c = h.mem(b.mem);
    if (a.records.size() != b.records.size()) {
      ok = false;
      if (reported++ < 4)
        h.error("%s: group %zu (%s) has %zu records, model %zu", what, i, group_header(b).c_str(),
                a.records.size(), b.records.size());
    }
    for (size_t k = 0; k < std::min(a.records.size(), b.records.size()); ++k) {
      if (a.records[k].same_content(b.records[k])) continue;
      ok = false;
      if (reported++ < 4)
        h.error("%s: group %zu (%s) record %zu: %s, model %s", what, i, group_header(b).c_str(), k,
                diag::record_text(c, a.records[k]).c_str(),
                diag::record_text(c, b.records[k]).c_str());
    }
  }
  if (reported > 4) h.error("%s: %u group or record mismatches in all", what, reported);
  return ok;
}

inline std::string nibble_text(const std::vector<diag::Nibble>& v, size_t from, size_t to) {
  std::string s;
  for (size_t i = from; i < to && i < v.size(); ++i) {
    if (v[i].first && i != from) s += ' ';
    s += "0123456789abcdef"[v[i].data & 0xf];
    if (v[i].last) s += '|';
  }
  return s;
}

// Nibbles of the capture from index from on against the model's; false at
// the first nibble that differs
inline bool compare_nibbles(Harness& h, const std::vector<diag::Nibble>& seen, size_t from,
                            const std::vector<diag::Nibble>& expect) {
  const size_t n = seen.size() - from;
  h.check(n == expect.size(), "%zu nibbles on the stream, model %zu", n, expect.size());
  for (size_t i = 0; i < std::min(n, expect.size()); ++i) {
    const diag::Nibble& a = seen[from + i];
    const diag::Nibble& b = expect[i];
    if (a.data == b.data && a.first == b.first && a.last == b.last) continue;
    size_t g = i;
    while (g > 0 && !expect[g].first) --g;
    h.error("nibble %zu: 0x%x first %d last %d, model 0x%x first %d last %d", i, a.data,
            int(a.first), int(a.last), b.data, int(b.first), int(b.last));
    h.note("group from nibble %zu, bit 0 of each nibble first in time:", g);
    h.note("  seen  %s", nibble_text(seen, from + g, from + i + 24).c_str());
    h.note("  model %s", nibble_text(expect, g, i + 24).c_str());
    return false;
  }
  return true;
}

// Records of a fault-analysis run against the failing reads of each memory
inline void check_invariants_all(Harness& h, const StreamRun& r,
                                 const std::vector<diag::Group>& seen) {
  if (!r.cfg.analysis_mode) return;
  for (unsigned m = 0; m < kNumMems; ++m) {
    if (!r.exp.mems[m].tested) continue;
    const std::vector<std::string> bad =
        diag::check_invariants(h.mem(m), m, r.exp.mems[m].fails, seen);
    for (const std::string& s : bad) h.error("invariant: %s", s.c_str());
    h.check(bad.empty(), "memory %u: every failing read in exactly one record, syndromes exact", m);
  }
}

}  // namespace cm::test
