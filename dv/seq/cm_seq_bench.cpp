// =============================================================================
// cm_seq_bench.cpp : sequencer unit tests against the reference model
// =============================================================================

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vcm_seq_tb.h"
#include "cm_ref_model.h"
#include "verilated.h"

using namespace cm;
using namespace cm::ref;

namespace {

std::string g_cases = "dv/tests/cases";
bool g_verbose = false;
int g_argc = 0;
char** g_argv = nullptr;

constexpr unsigned kMaxInflight = 11;
constexpr unsigned kAbortBound  = 24;

// =============================================================================
// Memory table (cm_seq_tb.sv)
// =============================================================================
const MemTable& seq_table() {
  static const MemTable t = [] {
    MemTable x(kNumMems);
    x[0]  = mem_entry(8, 0, 8, 1, 0, true, 0x05a, 0x0);
    x[2]  = mem_entry(8, 2, 16, 2, 1, false, 0x013, 0x2);
    x[5]  = mem_entry(9, 1, 256, 3, 0, true, 0x0c3, 0x1);
    x[9]  = mem_entry(8, 3, 36, 2, 3, false, 0x006, 0x5);
    x[31] = mem_entry(8, 1, 8, 3, 3, true, 0x0a5, 0x1);
    return x;
  }();
  return t;
}

// =============================================================================
// Stimulus and observations
// =============================================================================
struct FailRule {
  unsigned mem;
  int      run   = -1;
  int      bkg   = -1;
  int      elem  = -1;
  int64_t  index = -1;
  int      rpos  = -1;
};

struct ObsOp {
  uint64_t cycle = 0;
  unsigned mem   = 0;
  bool     write = false;
  int      pol   = 0;
  unsigned bkg   = 0;
  unsigned run   = 0;
  unsigned elem  = 0;
  unsigned rpos  = 0;
  bool     down  = false;
  bool     fast_row = false;
  bool     first = false;
  bool     adv   = false;
  bool     last_elem = false;
  uint32_t index = 0;
  bool     sel_test_en = false;
  unsigned sel_mem = 0;
  unsigned sel_ovr = 0;
};

struct InFlight {
  uint64_t due;
  bool     read;
  bool     fail;
  unsigned run;
};

struct PhaseMark {
  uint64_t cycle;
  unsigned mem;
  unsigned phase;
};

struct Offer {
  uint64_t cycle;
  unsigned mem;
  unsigned status;
};

struct Load {
  uint64_t cycle;
  unsigned mem;
  uint64_t value;
};

bool rule_hit(const std::vector<FailRule>& rules, unsigned mem, unsigned run, unsigned bkg,
              unsigned elem, uint32_t index, unsigned rpos) {
  for (const FailRule& r : rules) {
    if (r.mem != mem) continue;
    if (r.run >= 0 && unsigned(r.run) != run) continue;
    if (r.bkg >= 0 && unsigned(r.bkg) != bkg) continue;
    if (r.elem >= 0 && unsigned(r.elem) != elem) continue;
    if (r.index >= 0 && uint32_t(r.index) != index) continue;
    if (r.rpos >= 0 && unsigned(r.rpos) != rpos) continue;
    return true;
  }
  return false;
}

// =============================================================================
// Bench
// =============================================================================
class Bench {
 public:
  // Stand-in settings
  unsigned credit_low_pct = 0;     // chance per cycle that a low burst starts
  unsigned credit_burst   = 6;     // longest burst
  int      retire_extra   = 3;     // retire after round trip plus this
  unsigned analyze_delay  = 5;     // 0: done in the cycle of the request
  unsigned sig_delay      = 4;     // 0: done in the cycle of the offer
  bool     sig_hold       = false; // fuse controller never ready
  bool     bira_repairable = true;
  Repair   repair_value;
  std::vector<FailRule> fails;
  bool     scramble_cfg   = false;
  std::function<void(Bench&)> on_cycle;  // may drive abort_i for this cycle

  // Observations
  std::vector<ObsOp>     ops;
  std::vector<PhaseMark> phases;
  std::vector<Offer>     offers;
  std::vector<Load>      loads;
  std::vector<uint8_t>   credit_hist;
  std::vector<uint64_t>  held_reads_by_phase = std::vector<uint64_t>(16, 0);
  uint64_t cycle = 0;
  uint64_t mem_starts = 0;
  uint64_t max_inflight_seen = 0;
  unsigned errors = 0;
  unsigned checks = 0;
  std::string name;

  explicit Bench(const std::string& test) : name(test) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(g_argc, g_argv);
    if (!ctx_->commandArgsPlusMatch("verilator+rand+reset+")[0]) ctx_->randReset(2);
    ctx_->fatalOnError(false);
    ctx_->assertOn(true);
    top_ = std::make_unique<Vcm_seq_tb>(ctx_.get(), "seq");
    rng_ = Rng(0x5e9ull ^ std::hash<std::string>()(test));
    clear_inputs();
    top_->rst_ni = 0;
    top_->clk_i  = 0;
    top_->eval();
    for (int i = 0; i < 4; ++i) edge();
    top_->rst_ni = 1;
    top_->eval();
    for (int i = 0; i < 3; ++i) edge();
  }

  ~Bench() { top_->final(); }

  Vcm_seq_tb& top() { return *top_; }
  bool sim_error() const { return ctx_->gotError(); }

  // Fold a sub-bench into this one
  void absorb(Bench& x) {
    x.check(!x.sim_error(), "assertion or $error in the design");
    checks += x.checks;
    errors += x.errors;
  }
  Rng& rng() { return rng_; }

  bool check(bool ok, const char* fmt, ...) __attribute__((format(printf, 3, 4))) {
    ++checks;
    if (ok) return true;
    ++errors;
    if (errors <= 20) {
      char buf[1024];
      va_list ap;
      va_start(ap, fmt);
      std::vsnprintf(buf, sizeof buf, fmt, ap);
      va_end(ap);
      std::printf("  [%s] cycle %llu: %s\n", name.c_str(), (unsigned long long)cycle, buf);
    }
    return false;
  }

  void load_program(const Program& p) {
    for (unsigned i = 0; i < kUcodeDepth; ++i) {
      top_->ucode_we_i    = 1;
      top_->ucode_addr_i  = i;
      top_->ucode_wdata_i = p[i] & 0x1fu;
      edge();
    }
    top_->ucode_we_i = 0;
    top_->eval();
    // Read back through the read port
    for (unsigned i = 0; i < kUcodeDepth; ++i) {
      top_->ucode_addr_i = i;
      top_->eval();
      const unsigned comb = top_->ucode_rdata_o;
      edge();
      const unsigned reg = top_->ucode_rdata_o;
      check(comb == (p[i] & 0x1fu) || reg == (p[i] & 0x1fu),
            "microcode word %u reads back 0x%x/0x%x, written 0x%x", i, comb, reg, p[i] & 0x1fu);
    }
  }

  // Start a run and clock until done (or the watchdog)
  bool run(const RunCfg& cfg, uint64_t limit) {
    cfg_ = cfg;
    drive_cfg(cfg);
    top_->start_i = 1;
    step();
    top_->start_i = 0;
    const uint64_t t0 = cycle;
    while (cycle - t0 < limit) {
      step();
      if (top_->st_done_o && !top_->st_busy_o && inflight_.empty()) {
        for (int i = 0; i < 4; ++i) step();
        return true;
      }
    }
    check(false, "watchdog: run not done after %llu cycles", (unsigned long long)limit);
    return false;
  }

  uint64_t start_cycle() const { return start_cycle_; }

  // Predicted outcome for the same configuration and stand-ins
  RunOutcome predict(const RunCfg& cfg) const {
    RefModel m(seq_table());
    std::vector<MacroModel*> none(kNumMems, nullptr);
    RunHooks hooks;
    const std::vector<FailRule> rules = fails;
    hooks.force_fail = [rules](unsigned mem, const SeqOp& s) {
      return rule_hit(rules, mem, unsigned(s.run), s.bkg, s.elem, s.index, s.rpos);
    };
    const bool rep   = bira_repairable;
    const Repair val = repair_value;
    hooks.analysis = [rep, val](unsigned, const MemRun&) {
      AnalysisResult a;
      a.repairable   = rep;
      a.needs_repair = true;
      a.repair       = val;
      return a;
    };
    hooks.pre_idle = 0;
    return m.run(cfg, none, nullptr, hooks);
  }

  void step() {
    drive_standins();
    settle();
    if (on_cycle) {
      on_cycle(*this);
      settle();
    }
    sample();
    edge_update();
  }

  unsigned phase() const { return top_->st_phase_o; }

 private:
  void clear_inputs() {
    top_->start_i = 0;
    top_->abort_i = 0;
    top_->cfg_mode_i = 0;
    top_->cfg_alg_i = 0;
    top_->cfg_repair_en_i = 1;
    top_->cfg_spare_en_i = 0;
    top_->cfg_mem_en_i = 0;
    top_->cfg_pause_len_i = 0x400;
    top_->ucode_we_i = 0;
    top_->ucode_addr_i = 0;
    top_->ucode_wdata_i = 0;
    top_->addr_last_i = 0;
    top_->read_credit_i = 1;
    top_->read_retire_i = 0;
    top_->cmp_fail_i = 0;
    top_->cmp_run_i = 0;
    top_->pipe_busy_i = 0;
    top_->analyze_done_i = 0;
    top_->bira_repairable_i = 0;
    top_->bira_needs_repair_i = 0;
    top_->bira_bad_spares_i = 0;
    top_->repair_value_i = 0;
    top_->sig_done_i = 0;
    top_->fuse_valid_i = 0;
    top_->fuse_mem_i = 0;
    top_->fuse_repair_i = 0;
  }

  void drive_cfg(const RunCfg& c) {
    top_->cfg_mode_i      = c.analysis_mode;
    top_->cfg_alg_i       = c.use_store;
    top_->cfg_repair_en_i = c.repair_en;
    top_->cfg_spare_en_i  = c.spare_en;
    top_->cfg_mem_en_i    = c.mem_en;
    top_->cfg_pause_len_i = c.pause_len & 0xffffffu;
  }

  void edge() {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }

  uint32_t count_for(unsigned run) const {
    const unsigned a = top_->mc_addr_bits_o, c = top_->mc_col_bits_o;
    if (run == unsigned(RunKind::SPARE_B)) return 4u << c;
    return 1u << a;
  }

  void drive_standins() {
    // Retire: at most one operation leaves per cycle
    top_->read_retire_i = 0;
    top_->cmp_fail_i    = 0;
    top_->cmp_run_i     = 0;
    if (!inflight_.empty() && inflight_.front().due == cycle) {
      const InFlight f = inflight_.front();
      top_->read_retire_i = f.read;
      top_->cmp_fail_i    = f.read && f.fail;
      top_->cmp_run_i     = f.run;
    }
    top_->pipe_busy_i = !inflight_.empty();

    // Credit in bursts
    if (credit_left_ == 0 && credit_low_pct && rng_.chance(credit_low_pct))
      credit_left_ = 1 + rng_.below(credit_burst);
    top_->read_credit_i = credit_left_ == 0;
    if (credit_left_) --credit_left_;

    // Analysis and signature
    top_->analyze_done_i      = 0;
    top_->bira_repairable_i   = bira_repairable;
    top_->bira_needs_repair_i = 1;
    top_->bira_bad_spares_i   = 0;
    top_->repair_value_i      = repair_value.pack();
    if (analyze_wait_ > 0 && --analyze_wait_ == 0) top_->analyze_done_i = 1;
    top_->sig_done_i = 0;
    if (!sig_hold && sig_wait_ > 0 && --sig_wait_ == 0) top_->sig_done_i = 1;

    if (scramble_cfg && top_->st_busy_o && cycle > start_cycle_ + 1) {
      top_->cfg_mode_i      = rng_.below(2);
      top_->cfg_alg_i       = rng_.below(2);
      top_->cfg_repair_en_i = rng_.below(2);
      top_->cfg_spare_en_i  = rng_.below(2);
      top_->cfg_mem_en_i    = uint32_t(rng_.next());
      top_->cfg_pause_len_i = rng_.below(1u << 24);
    }
  }

  // Settle the combinational stand-ins: the address generator's last flag
  // for the operation on op_o, and the zero-delay analysis and signature
  void settle() {
    for (int it = 0; it < 4; ++it) {
      top_->eval();
      const bool valid = top_->op_kind_o != 0;
      const uint32_t n = count_for(top_->op_run_o);
      bool last;
      if (valid && top_->op_first_o) last = n == 1;
      else last = pos_ + 1 == n;
      top_->addr_last_i = last;
      if (analyze_delay == 0) top_->analyze_done_i = top_->analyze_o;
      if (sig_delay == 0 && !sig_hold) top_->sig_done_i = top_->sig_offer_o;
    }
    top_->eval();
  }

  void sample() {
    credit_hist.push_back(top_->read_credit_i);
    const bool busy = top_->st_busy_o;
    if (top_->start_i) start_cycle_ = cycle;

    // Phase trace
    if (busy) {
      const unsigned ph = top_->st_phase_o, mem = top_->st_cur_mem_o;
      if (phases.empty() || phases.back().phase != ph || phases.back().mem != mem)
        phases.push_back(PhaseMark{cycle, mem, ph});
    }

    // Run configuration holds
    if (busy && cycle > start_cycle_ + 1) {
      const bool same = top_->rc_mode_o == cfg_.analysis_mode && top_->rc_alg_o == cfg_.use_store &&
                        top_->rc_repair_en_o == cfg_.repair_en &&
                        top_->rc_spare_en_o == cfg_.spare_en && top_->rc_mem_en_o == cfg_.mem_en &&
                        top_->rc_pause_len_o == (cfg_.pause_len & 0xffffffu);
      if (!same && !cfg_reported_) {
        cfg_reported_ = true;
        check(false, "run configuration output differs from the configuration at start");
      }
    }

    // Memory entry on the sequencer output
    if (top_->op_kind_o != 0) {
      const MemCfg& c = seq_table()[top_->mem_id_o & 31u];
      if (!(c.present && top_->mc_present_o && top_->mc_addr_bits_o == c.addr_bits &&
            top_->mc_col_bits_o == c.col_bits && top_->mc_width_o == c.width &&
            top_->mc_latency_o == c.latency && top_->mc_stages_o == c.stages) &&
          !mc_reported_) {
        mc_reported_ = true;
        check(false, "memory entry output with an operation does not match table entry %u",
              top_->mem_id_o);
      }
    }

    // In-flight count: reads issued in earlier cycles that have not left
    const unsigned inflight = top_->inflight_o;
    max_inflight_seen = std::max<uint64_t>(max_inflight_seen, inflight);
    if (inflight > kMaxInflight && !inflight_reported_) {
      inflight_reported_ = true;
      check(false, "inflight_o %u above %u", inflight, kMaxInflight);
    }
    const int diff = int(inflight) - int(reads_out_);
    if ((diff > 1 || diff < -1) && !inflight_diff_reported_) {
      inflight_diff_reported_ = true;
      check(false, "inflight_o %u, reads issued in earlier cycles and not retired %llu", inflight,
            (unsigned long long)reads_out_);
    }

    // Operation
    if (top_->op_kind_o != 0) {
      ObsOp o;
      o.cycle     = cycle;
      o.mem       = top_->mem_id_o;
      o.write     = top_->op_kind_o == 2;
      o.pol       = top_->op_pol_o;
      o.bkg       = top_->op_bkg_o;
      o.run       = top_->op_run_o;
      o.elem      = top_->op_elem_o;
      o.rpos      = top_->op_rpos_o;
      o.down      = top_->op_order_o;
      o.fast_row  = top_->op_step_o;
      o.first     = top_->op_first_o;
      o.adv       = top_->op_adv_o;
      o.last_elem = top_->op_last_elem_o;
      o.sel_test_en = top_->sel_test_en_o;
      o.sel_mem   = top_->sel_mem_id_o;
      o.sel_ovr   = top_->sel_ovr_o;
      if (o.first) pos_ = 0;
      const uint32_t n = count_for(o.run);
      o.index = o.down ? n - 1 - pos_ : pos_;
      check(top_->op_kind_o == 1 || top_->op_kind_o == 2, "operation kind %u", top_->op_kind_o);
      ops.push_back(o);

      if (!o.write) {
        const bool prev = credit_hist.size() >= 2 ? credit_hist[credit_hist.size() - 2] : true;
        if (!prev && !top_->read_credit_i)
          check(false, "read issued with the read credit low in this and the previous cycle");
      }
      const bool fail = !o.write && rule_hit(fails, o.mem, o.run, o.bkg, o.elem, o.index, o.rpos);
      const unsigned rt = seq_table()[o.mem & 31u].round_trip();
      inflight_.push_back(InFlight{cycle + rt + unsigned(retire_extra), !o.write, fail, o.run});
      if (!o.write) ++reads_out_;
    } else if (busy && !top_->read_credit_i && (top_->st_phase_o == 3 || top_->st_phase_o == 4 ||
                                               top_->st_phase_o == 5 || top_->st_phase_o == 8 ||
                                               top_->st_phase_o == 2)) {
      ++held_reads_by_phase[top_->st_phase_o];
    }

    // Repair loads, offers, analysis requests
    if (top_->rload_o) loads.push_back(Load{cycle, top_->mem_id_o, uint64_t(top_->rload_value_o)});
    if (top_->sig_offer_o && !offer_prev_) {
      offers.push_back(Offer{cycle, top_->mem_id_o, top_->sig_status_o});
      sig_wait_ = sig_delay;
    }
    if (top_->analyze_o && !analyze_armed_ && analyze_delay > 0) {
      analyze_armed_ = true;
      analyze_wait_  = analyze_delay;
    }
    if (!top_->analyze_o) analyze_armed_ = false;
    if (top_->mem_start_o && !mem_start_prev_) ++mem_starts;
  }

  void edge_update() {
    offer_prev_     = top_->sig_offer_o;
    sig_done_prev_  = top_->sig_done_i;
    mem_start_prev_ = top_->mem_start_o;
    if (top_->abort_i) abort_seen_ = true;
    if (top_->op_kind_o != 0 && top_->op_adv_o) ++pos_;
    if (!inflight_.empty() && inflight_.front().due == cycle) {
      if (inflight_.front().read) --reads_out_;
      inflight_.erase(inflight_.begin());
    }
    edge();
    ++cycle;
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vcm_seq_tb> top_;
  Rng rng_;
  RunCfg cfg_;
  std::vector<InFlight> inflight_;
  uint64_t reads_out_ = 0;
  uint32_t pos_ = 0;
  unsigned credit_left_ = 0;
  unsigned analyze_wait_ = 0;
  bool analyze_armed_ = false;
  unsigned sig_wait_ = 0;
  bool offer_prev_ = false;
  bool sig_done_prev_ = false;
  bool mem_start_prev_ = false;
  bool abort_seen_ = false;
  uint64_t start_cycle_ = 0;
  bool cfg_reported_ = false;
  bool mc_reported_ = false;
  bool inflight_reported_ = false;
  bool inflight_diff_reported_ = false;
};

// =============================================================================
// Comparisons
// =============================================================================
std::string op_text(const ObsOp& o) {
  char b[200];
  std::snprintf(b, sizeof b, "mem %u %s%d bkg %u run %u elem %u rpos %u %s/%s idx %u f%d a%d l%d",
                o.mem, o.write ? "w" : "r", o.pol, o.bkg, o.run, o.elem, o.rpos,
                o.down ? "down" : "up", o.fast_row ? "row" : "col", o.index, o.first, o.adv,
                o.last_elem);
  return b;
}

std::string op_text(unsigned mem, const SeqOp& s) {
  ObsOp o;
  o.mem = mem;
  o.write = s.write;
  o.pol = s.pol;
  o.bkg = s.bkg;
  o.run = unsigned(s.run);
  o.elem = s.elem;
  o.rpos = s.rpos;
  o.down = s.down;
  o.fast_row = s.fast_row;
  o.index = s.index;
  o.first = s.first;
  o.adv = s.adv;
  o.last_elem = s.last_elem;
  return op_text(o);
}

struct Expected {
  unsigned mem;
  const SeqOp* op;
};

std::vector<Expected> flatten(const RunOutcome& o) {
  std::vector<Expected> v;
  for (unsigned m = 0; m < kNumMems; ++m)
    for (const ref::BusOp& b : o.mems[m].ops)
      if (b.kind != BusKind::REPAIR) v.push_back(Expected{m, &b.op});
  return v;
}

// Exact operation stream; with timing, the idle gaps too
void compare_ops(Bench& b, const RunOutcome& exp, bool timing) {
  const std::vector<Expected> e = flatten(exp);
  b.check(b.ops.size() == e.size(), "%zu operations issued, model %zu", b.ops.size(), e.size());
  const size_t n = std::min(b.ops.size(), e.size());
  unsigned reported = 0;
  for (size_t i = 0; i < n && reported < 3; ++i) {
    const ObsOp& o = b.ops[i];
    const SeqOp& s = *e[i].op;
    const bool same = o.mem == e[i].mem && o.write == s.write && o.pol == s.pol &&
                      o.bkg == s.bkg && o.run == unsigned(s.run) && o.elem == s.elem &&
                      (s.write || o.rpos == s.rpos) && o.down == s.down &&
                      o.fast_row == s.fast_row && o.first == s.first && o.adv == s.adv &&
                      o.last_elem == s.last_elem && o.index == s.index;
    if (!same) {
      ++reported;
      b.check(false, "operation %zu: seen %s, model %s", i, op_text(o).c_str(),
              op_text(e[i].mem, s).c_str());
    }
    // Selection seen by the operation
    static const unsigned ovr_of_run[4] = {0, 1, 2, 3};
    if (!(o.sel_test_en && o.sel_mem == o.mem && o.sel_ovr == ovr_of_run[o.run & 3u])) {
      ++reported;
      b.check(false, "operation %zu (%s) under selection test_en %d mem %u ovr %u", i,
              op_text(o).c_str(), o.sel_test_en, o.sel_mem, o.sel_ovr);
    }
    if (timing && i > 0 && !s.phase_first) {
      const uint64_t gap = o.cycle - b.ops[i - 1].cycle - 1;
      if (gap < s.gap_min || gap > s.gap_max) {
        ++reported;
        b.check(false, "operation %zu (%s): %llu idle cycles before it, allowed %llu to %llu", i,
                op_text(o).c_str(), (unsigned long long)gap, (unsigned long long)s.gap_min,
                (unsigned long long)s.gap_max);
      }
    }
  }
}

std::vector<unsigned> expected_phases(const RunCfg& cfg, const RunOutcome& exp,
                                      std::vector<unsigned>* mems) {
  std::vector<unsigned> v;
  if (cfg.use_store) {
    v.push_back(unsigned(Phase::CHECK));
    if (mems) mems->push_back(~0u);
  }
  for (unsigned m = 0; m < kNumMems; ++m)
    for (Phase p : exp.mems[m].phases) {
      v.push_back(unsigned(p));
      if (mems) mems->push_back(m);
    }
  return v;
}

// The memory shown during SELECT and a SELECT after the last memory are
// checked by status_select_phase alone; an analysis phase after spare passes
// with repair disabled is accepted (the specification leaves it open).
void compare_phases(Bench& b, const RunCfg& cfg, const RunOutcome& exp) {
  std::vector<unsigned> mems;
  const std::vector<unsigned> want = expected_phases(cfg, exp, &mems);
  std::vector<PhaseMark> seen;
  for (size_t i = 0; i < b.phases.size(); ++i) {
    const PhaseMark& p = b.phases[i];
    if (p.phase == unsigned(Phase::IDLE)) continue;
    if (p.phase == unsigned(Phase::CHECK) && !cfg.use_store) continue;
    if (p.phase == unsigned(Phase::SELECT) && i + 1 == b.phases.size()) continue;
    if (p.phase == unsigned(Phase::ANALYZE) && !cfg.repair_en && !seen.empty() &&
        seen.back().phase == unsigned(Phase::SPARE_B))
      continue;
    seen.push_back(p);
  }
  if (g_verbose) {
    for (const PhaseMark& p : b.phases) {
      uint64_t first = ~0ull, last = 0;
      for (const ObsOp& o : b.ops)
        if (o.mem == p.mem) {
          first = std::min(first, o.cycle);
          last  = std::max(last, o.cycle);
        }
      std::printf("    cycle %llu mem %u phase %s (ops of mem %u: %llu..%llu)\n",
                  (unsigned long long)p.cycle, p.mem, phase_name(Phase(p.phase)), p.mem,
                  (unsigned long long)first, (unsigned long long)last);
    }
  }
  std::string s_seen, s_want;
  for (const PhaseMark& p : seen)
    s_seen += std::to_string(p.mem) + ":" + phase_name(Phase(p.phase)) + " ";
  for (size_t i = 0; i < want.size(); ++i)
    s_want += (mems[i] == ~0u ? std::string("-") : std::to_string(mems[i])) + ":" +
              phase_name(Phase(want[i])) + " ";
  bool same = seen.size() == want.size();
  for (size_t i = 0; same && i < want.size(); ++i)
    same = seen[i].phase == want[i] &&
           (mems[i] == ~0u || want[i] == unsigned(Phase::SELECT) || seen[i].mem == mems[i]);
  b.check(same, "phase sequence\n      seen  %s\n      model %s", s_seen.c_str(), s_want.c_str());
}

void compare_end(Bench& b, const RunOutcome& exp, bool aborted = false) {
  Vcm_seq_tb& t = b.top();
  b.check(t.st_done_o && !t.st_busy_o, "done %d busy %d at the end", t.st_done_o, t.st_busy_o);
  b.check(bool(t.st_aborted_o) == aborted, "aborted %d", t.st_aborted_o);
  b.check(bool(t.st_go_o) == (exp.go && !aborted && !exp.error), "go %d, model %d", t.st_go_o,
          exp.go && !aborted && !exp.error);
  b.check(t.st_err_o == exp.error, "error bits 0x%x, model 0x%x (%s)", t.st_err_o, exp.error,
          error_name(exp.error));
  const uint64_t res = t.result_o;
  const uint64_t want = uint64_t(exp.result_reg(0)) | (uint64_t(exp.result_reg(1)) << 32);
  b.check(res == want, "results 0x%016llx, model 0x%016llx", (unsigned long long)res,
          (unsigned long long)want);
  b.check(!t.sel_test_en_o, "selection still in test mode after the run");
  b.check(t.inflight_o == 0, "inflight_o %u after the run", t.inflight_o);
  b.check(!t.sig_offer_o, "signature offer pending after the run");
}

void compare_flow(Bench& b, const RunOutcome& exp) {
  std::vector<Offer> want_offers;
  std::vector<Load> want_loads;
  for (unsigned m = 0; m < kNumMems; ++m) {
    const MemRun& r = exp.mems[m];
    if (r.sig_offered) want_offers.push_back(Offer{0, m, unsigned(r.sig_status)});
    if (r.repair_loaded) want_loads.push_back(Load{0, m, r.repair.pack()});
  }
  b.check(b.offers.size() == want_offers.size(), "%zu signature offers, model %zu",
          b.offers.size(), want_offers.size());
  for (size_t i = 0; i < std::min(b.offers.size(), want_offers.size()); ++i)
    b.check(b.offers[i].mem == want_offers[i].mem && b.offers[i].status == want_offers[i].status,
            "offer %zu: memory %u status %u, model memory %u status %u", i, b.offers[i].mem,
            b.offers[i].status, want_offers[i].mem, want_offers[i].status);
  b.check(b.loads.size() == want_loads.size(), "%zu repair loads, model %zu", b.loads.size(),
          want_loads.size());
  for (size_t i = 0; i < std::min(b.loads.size(), want_loads.size()); ++i)
    b.check(b.loads[i].mem == want_loads[i].mem && b.loads[i].value == want_loads[i].value,
            "repair load %zu: memory %u value 0x%012llx, model memory %u value 0x%012llx", i,
            b.loads[i].mem, (unsigned long long)b.loads[i].value, want_loads[i].mem,
            (unsigned long long)want_loads[i].value);

  // A load sits between the spare passes and the verify passes of its memory
  for (const Load& l : b.loads) {
    uint64_t last_spare = 0, first_verify = ~0ull;
    for (const ObsOp& o : b.ops) {
      if (o.mem != l.mem) continue;
      if (o.run == 1 || o.run == 2) last_spare = std::max(last_spare, o.cycle);
      if (o.run == 3) first_verify = std::min(first_verify, o.cycle);
    }
    b.check(l.cycle > last_spare && l.cycle < first_verify,
            "repair load of memory %u at %llu, spare ops end %llu, verify starts %llu", l.mem,
            (unsigned long long)l.cycle, (unsigned long long)last_spare,
            (unsigned long long)first_verify);
  }
}

RunCfg rom_cfg(uint32_t mask) {
  RunCfg c;
  c.use_store = false;
  c.repair_en = false;
  c.spare_en  = false;
  c.mem_en    = mask;
  return c;
}

uint64_t run_limit(const RunCfg& cfg, const RunOutcome& exp) {
  uint64_t n = 2000;
  for (unsigned m = 0; m < kNumMems; ++m) n += exp.mems[m].ops.size() * 4;
  const Algorithm& a = exp.algorithm;
  n += uint64_t(a.pause_elements()) * cfg.pause_len * 4 * 9 * 4 + 1000;
  return n;
}

// Full run with every comparison
bool full_run(Bench& b, const RunCfg& cfg, bool timing) {
  const RunOutcome exp = b.predict(cfg);
  if (cfg.use_store) b.load_program(cfg.ucode);
  b.run(cfg, run_limit(cfg, exp));
  compare_ops(b, exp, timing);
  compare_phases(b, cfg, exp);
  compare_end(b, exp);
  compare_flow(b, exp);
  return true;
}

// =============================================================================
// Tests
// =============================================================================
struct SeqTest {
  const char* name;
  std::function<void(Bench&)> body;
};

std::vector<SeqTest>& tests() {
  static std::vector<SeqTest> t;
  return t;
}

struct Reg {
  Reg(const char* n, std::function<void(Bench&)> f) { tests().push_back(SeqTest{n, std::move(f)}); }
};

#define SEQ_TEST(name)                                    \
  static void seq_##name(Bench& b);                       \
  static Reg reg_##name(#name, seq_##name);               \
  static void seq_##name(Bench& b)

bool load_case(Bench& b, const std::string& file, Program& p, std::string* expect = nullptr) {
  ProgramFile f;
  std::string err;
  if (!b.check(load_program_file(g_cases + "/" + file, f, err), "%s", err.c_str())) return false;
  p = f.words;
  if (expect) *expect = f.expect;
  return true;
}

// March C- from the ROM, credit high: exact stream and turnaround
SEQ_TEST(rom_march_exact) {
  full_run(b, rom_cfg((1u << 0) | (1u << 2) | (1u << 9)), true);
}

SEQ_TEST(rom_march_wide) {
  full_run(b, rom_cfg((1u << 5) | (1u << 31)), true);
}

// Every legal program file, on two memories
SEQ_TEST(store_programs) {
  const char* files[] = {"march_c_minus.uc", "march_c_minus_fast_row.uc", "order_step_mix.uc",
                         "double_read.uc",   "retention_pause.uc",        "pause_first_last.uc",
                         "fault_analysis.uc", "largest_program.uc",       "only_end.uc",
                         "only_pause.uc",    "elem_8_ops.uc",             "after_end_ignored.uc",
                         "many_elements.uc"};
  for (const char* f : files) {
    Bench x(std::string("store_programs/") + f);
    RunCfg cfg = rom_cfg((1u << 2) | (1u << 31));
    cfg.use_store = true;
    cfg.pause_len = 37 + unsigned(std::string(f).size());
    if (!load_case(x, f, cfg.ucode)) continue;
    full_run(x, cfg, true);
    b.absorb(x);
    if (x.errors) std::printf("  program %s: %u errors\n", f, x.errors);
  }
}

// Pause length exact to the turnaround, long and short pauses
SEQ_TEST(pause_lengths) {
  for (uint32_t p : {1u, 2u, 64u, 300u, 4097u}) {
    Bench x("pause_lengths/" + std::to_string(p));
    RunCfg cfg = rom_cfg(1u << 0);
    cfg.use_store = true;
    cfg.pause_len = p;
    if (!load_case(x, "retention_pause.uc", cfg.ucode)) continue;
    full_run(x, cfg, true);
    b.absorb(x);
  }
}

// Read credit dropped in bursts in every phase: nothing lost, order kept
SEQ_TEST(credit_all_phases) {
  b.credit_low_pct = 15;
  b.credit_burst   = 9;
  b.fails = {FailRule{2, 0, 1, 3, 77, -1}, FailRule{9, 0, 0, 1, -1, -1}};
  b.repair_value.row_en[1] = true;
  b.repair_value.row[1]    = 0x2a;
  b.repair_value.io_en[0]  = true;
  b.repair_value.io_pos[0] = 5;
  RunCfg cfg = rom_cfg((1u << 0) | (1u << 2) | (1u << 9));
  cfg.repair_en = true;
  full_run(b, cfg, false);
  for (unsigned ph : {2u, 3u, 4u, 5u, 8u})
    b.check(b.held_reads_by_phase[ph] > 0 || ph == 2,
            "credit never held in phase %s", phase_name(Phase(ph)));
  std::printf("  credit low cycles by phase: select %llu main %llu spare_a %llu spare_b %llu verify %llu\n",
              (unsigned long long)b.held_reads_by_phase[2], (unsigned long long)b.held_reads_by_phase[3],
              (unsigned long long)b.held_reads_by_phase[4], (unsigned long long)b.held_reads_by_phase[5],
              (unsigned long long)b.held_reads_by_phase[8]);
}

SEQ_TEST(credit_store_program) {
  b.credit_low_pct = 25;
  b.credit_burst   = 4;
  b.fails = {FailRule{31, 0, 2, 2, 200, 1}};
  RunCfg cfg = rom_cfg((1u << 31) | (1u << 0));
  cfg.use_store = true;
  cfg.spare_en  = true;
  cfg.pause_len = 70;
  load_case(b, "order_step_mix.uc", cfg.ucode);
  full_run(b, cfg, false);
}

// Configuration inputs change during the run
SEQ_TEST(config_sampled_at_start) {
  b.scramble_cfg = true;
  b.fails = {FailRule{2, 0, 3, 5, 10, -1}};
  RunCfg cfg = rom_cfg((1u << 2) | (1u << 9));
  cfg.spare_en = true;
  full_run(b, cfg, true);
}

// Main passes fail with repair enabled: spare A, spare B, analysis, repair
// load, verify and the signature wait
SEQ_TEST(repair_flow) {
  b.fails = {FailRule{2, 0, 0, 1, 5, -1}, FailRule{2, 0, 4, 5, 250, -1},
             FailRule{2, 1, 1, 2, -1, -1}, FailRule{2, 2, -1, 3, 7, -1}};
  b.analyze_delay = 17;
  b.sig_delay     = 40;
  b.repair_value.row_en[0] = true;
  b.repair_value.row[0]    = 0x11;
  b.repair_value.io_en[0]  = b.repair_value.io_en[1] = true;
  b.repair_value.io_pos[0] = 3;
  b.repair_value.io_pos[1] = 9;
  RunCfg cfg = rom_cfg((1u << 0) | (1u << 2) | (1u << 9));
  cfg.repair_en = true;
  full_run(b, cfg, true);
  // The offer is held for the whole wait
  for (const Offer& o : b.offers) {
    uint64_t next_op = ~0ull;
    for (const ObsOp& op : b.ops)
      if (op.cycle > o.cycle) {
        next_op = op.cycle;
        break;
      }
    b.check(next_op == ~0ull || next_op > o.cycle + b.sig_delay,
            "next memory started %llu cycles after the offer, before the signature was taken",
            (unsigned long long)(next_op - o.cycle));
  }
}

// As the top ties the analyzer today: done at once, never repairable
SEQ_TEST(repair_unrepairable_zero_delay) {
  b.fails = {FailRule{0, 0, 2, 4, 100, -1}};
  b.analyze_delay   = 0;
  b.sig_delay       = 0;
  b.bira_repairable = false;
  RunCfg cfg = rom_cfg((1u << 0) | (1u << 2));
  cfg.repair_en = true;
  full_run(b, cfg, true);
}

SEQ_TEST(verify_fails) {
  b.fails = {FailRule{9, 0, 0, 5, 3, -1}, FailRule{9, 3, 2, 2, 40, -1}};
  b.repair_value.row_en[0] = true;
  RunCfg cfg = rom_cfg((1u << 9) | (1u << 31));
  cfg.repair_en = true;
  full_run(b, cfg, true);
}

SEQ_TEST(spare_only) {
  b.fails = {FailRule{0, 0, 3, 1, 0, -1}};
  RunCfg cfg = rom_cfg((1u << 0) | (1u << 2));
  cfg.spare_en = true;
  full_run(b, cfg, true);
}

SEQ_TEST(fail_without_enables) {
  b.fails = {FailRule{2, 0, 1, 5, 255, -1}};
  full_run(b, rom_cfg((1u << 2) | (1u << 9)), true);
}

SEQ_TEST(pass_with_repair_enabled) {
  RunCfg cfg = rom_cfg((1u << 0) | (1u << 31));
  cfg.repair_en = true;
  cfg.spare_en  = true;
  full_run(b, cfg, true);
}

// Faults in spare and verify passes only do not change a passing memory
SEQ_TEST(fails_outside_main_ignored) {
  b.fails = {FailRule{0, 1, -1, -1, -1, -1}, FailRule{0, 3, -1, -1, -1, -1}};
  RunCfg cfg = rom_cfg(1u << 0);
  cfg.repair_en = true;
  full_run(b, cfg, true);
}

// Analysis mode changes nothing on the operation stream
SEQ_TEST(analysis_mode_stream) {
  b.fails = {FailRule{2, 0, 2, 3, 20, -1}};
  RunCfg cfg = rom_cfg(1u << 2);
  cfg.analysis_mode = true;
  cfg.spare_en      = true;
  full_run(b, cfg, true);
}

// Program check: every malformed file is rejected with its cause
SEQ_TEST(program_errors) {
  const char* files[] = {"bad_no_end.uc",      "bad_no_end_full_elem.uc", "bad_read_first.uc",
                         "bad_empty_elem.uc",  "bad_empty_elem_end.uc",   "bad_long_elem.uc",
                         "bad_elem_9_ops.uc",  "bad_pause_in_elem.uc",    "bad_first_fault.uc"};
  for (const char* f : files) {
    Bench x(std::string("program_errors/") + f);
    RunCfg cfg = rom_cfg((1u << 0) | (1u << 2));
    cfg.use_store = true;
    std::string expect;
    if (!load_case(x, f, cfg.ucode, &expect)) continue;
    const RunOutcome exp = x.predict(cfg);
    x.check(error_name(exp.error) == expect, "model %s, file %s", error_name(exp.error),
            expect.c_str());
    x.load_program(cfg.ucode);
    x.run(cfg, 200);
    const uint64_t took = x.cycle - x.start_cycle();
    x.check(x.ops.empty(), "%zu operations issued for a malformed program", x.ops.size());
    compare_end(x, exp);
    bool tested = false;
    for (const PhaseMark& p : x.phases) tested = tested || p.phase >= unsigned(Phase::SELECT);
    x.check(!tested, "a memory phase was entered");
    x.check(took <= 64 + 16, "check took %llu cycles", (unsigned long long)took);
    b.absorb(x);
    if (x.errors) std::printf("  program %s: %u errors\n", f, x.errors);
  }
}

SEQ_TEST(no_memory) {
  for (uint32_t mask : {0u, 0x2u | 0x8u}) {
    Bench x("no_memory/" + std::to_string(mask));
    RunCfg cfg = rom_cfg(mask);
    const RunOutcome exp = x.predict(cfg);
    x.run(cfg, 200);
    x.check(x.ops.empty(), "operations issued with no memory");
    compare_end(x, exp);
    b.absorb(x);
  }
}

// STATUS names the memory being selected, and no SELECT follows the last one
SEQ_TEST(status_select_phase) {
  RunCfg cfg = rom_cfg((1u << 2) | (1u << 9));
  const RunOutcome exp = b.predict(cfg);
  b.run(cfg, run_limit(cfg, exp));
  compare_end(b, exp);
  for (size_t i = 0; i < b.phases.size(); ++i) {
    const PhaseMark& p = b.phases[i];
    if (p.phase != unsigned(Phase::SELECT)) continue;
    unsigned next_mem = ~0u;
    for (size_t k = i + 1; k < b.phases.size(); ++k)
      if (b.phases[k].phase == unsigned(Phase::MAIN)) {
        next_mem = b.phases[k].mem;
        break;
      }
    b.check(next_mem != ~0u, "SELECT phase at cycle %llu with no memory after it",
            (unsigned long long)p.cycle);
    if (next_mem != ~0u)
      b.check(p.mem == next_mem, "SELECT phase at cycle %llu shows memory %u, selects %u",
              (unsigned long long)p.cycle, p.mem, next_mem);
  }
}

// Two runs back to back: results and stream of the second run alone
SEQ_TEST(second_run) {
  b.fails = {FailRule{0, 0, 1, 2, 9, -1}};
  RunCfg cfg = rom_cfg((1u << 0) | (1u << 2));
  const RunOutcome first = b.predict(cfg);
  b.run(cfg, run_limit(cfg, first));
  compare_end(b, first);
  b.ops.clear();
  b.phases.clear();
  b.fails.clear();
  cfg.mem_en = 1u << 2;
  const RunOutcome exp = b.predict(cfg);
  b.run(cfg, run_limit(cfg, exp));
  compare_ops(b, exp, true);
  compare_end(b, exp);
}

// =============================================================================
// Abort
// =============================================================================
void abort_in(Bench& b, unsigned phase, bool at_offer, uint64_t delay) {
  b.fails = {FailRule{2, 0, 0, 1, 3, -1}};
  b.analyze_delay = 30;
  b.sig_hold      = at_offer;
  b.repair_value.row_en[0] = true;
  RunCfg cfg = rom_cfg((1u << 0) | (1u << 2) | (1u << 9));
  cfg.repair_en = true;
  if (phase == unsigned(Phase::CHECK)) {
    cfg.use_store = true;
    cfg.ucode = encode_program(march_c_minus());
  }
  const RunOutcome exp = b.predict(cfg);
  if (cfg.use_store) b.load_program(cfg.ucode);

  uint64_t seen_at = 0, abort_at = 0, done_at = 0;
  unsigned abort_mem = 0;
  bool armed = true;
  b.on_cycle = [&](Bench& x) {
    Vcm_seq_tb& t = x.top();
    t.abort_i = 0;
    if (abort_at && !done_at && t.st_done_o && !t.st_busy_o && t.st_aborted_o) done_at = x.cycle;
    if (!armed) return;
    // The select of memory 2 follows the last operation of memory 0
    bool mem2 = t.st_cur_mem_o == 2;
    if (phase == unsigned(Phase::SELECT))
      mem2 = !x.ops.empty() && x.ops.back().mem == 0;
    const bool hit = at_offer ? bool(t.sig_offer_o)
                              : (t.st_busy_o && t.st_phase_o == phase &&
                                 (phase == unsigned(Phase::CHECK) || mem2));
    if (hit && !seen_at) seen_at = x.cycle;
    if (seen_at && x.cycle >= seen_at + delay) {
      t.abort_i = 1;
      abort_at  = x.cycle;
      abort_mem = phase == unsigned(Phase::SELECT) ? 2u : unsigned(t.st_cur_mem_o);
      armed     = false;
    }
  };
  b.run(cfg, run_limit(cfg, exp));
  for (int i = 0; i < 30 && !done_at; ++i) b.step();

  const char* what = at_offer ? "signature wait" : phase_name(Phase(phase));
  if (!b.check(abort_at != 0, "phase %s never seen in memory 2", what)) return;
  b.check(done_at != 0 && done_at - abort_at <= kAbortBound,
          "abort in %s: done and aborted %llu cycles after the abort", what,
          (unsigned long long)(done_at ? done_at - abort_at : 9999));
  std::printf("  abort in %s: %llu cycles\n", what, (unsigned long long)(done_at - abort_at));
  Vcm_seq_tb& t = b.top();
  b.check(t.st_done_o && t.st_aborted_o && !t.st_busy_o && !t.st_go_o,
          "after abort: done %d aborted %d busy %d go %d", t.st_done_o, t.st_aborted_o,
          t.st_busy_o, t.st_go_o);
  b.check(!t.sel_test_en_o, "selection still in test mode after abort");
  b.check(!t.sig_offer_o, "signature offer not withdrawn");
  b.check(t.inflight_o == 0, "reads in flight after abort");
  size_t late = 0;
  for (const ObsOp& o : b.ops) late += o.cycle > abort_at + 1;
  b.check(late == 0, "%zu operations issued more than one cycle after the abort", late);

  // Earlier memories, and a memory already in its release phase, keep their
  // results. The memory in test and later ones stay untested.
  const uint64_t res = t.result_o;
  const bool kept    = phase == unsigned(Phase::RELEASE);
  for (unsigned m = 0; m < kNumMems; ++m) {
    const unsigned got = (res >> (2 * m)) & 3u;
    const unsigned want = (phase != unsigned(Phase::CHECK) && (m < abort_mem || (kept && m == abort_mem)))
                              ? unsigned(exp.mems[m].result)
                              : 0u;
    b.check(got == want, "memory %u result %u after abort, expected %u", m, got, want);
  }
  b.on_cycle = nullptr;
}

SEQ_TEST(abort_check) { abort_in(b, unsigned(Phase::CHECK), false, 3); }
SEQ_TEST(abort_select) { abort_in(b, unsigned(Phase::SELECT), false, 0); }
SEQ_TEST(abort_main) { abort_in(b, unsigned(Phase::MAIN), false, 1234); }
SEQ_TEST(abort_spare_a) { abort_in(b, unsigned(Phase::SPARE_A), false, 300); }
SEQ_TEST(abort_spare_b) { abort_in(b, unsigned(Phase::SPARE_B), false, 50); }
SEQ_TEST(abort_analyze) { abort_in(b, unsigned(Phase::ANALYZE), false, 5); }
SEQ_TEST(abort_repair) { abort_in(b, unsigned(Phase::REPAIR), false, 0); }
SEQ_TEST(abort_verify) { abort_in(b, unsigned(Phase::VERIFY), false, 777); }
SEQ_TEST(abort_release) { abort_in(b, unsigned(Phase::RELEASE), false, 0); }
SEQ_TEST(abort_signature_wait) { abort_in(b, 0, true, 20); }

// Abort in a long pause element stops the pause at once
SEQ_TEST(abort_pause) {
  RunCfg cfg = rom_cfg((1u << 0) | (1u << 2));
  cfg.use_store = true;
  cfg.pause_len = 200000;
  load_case(b, "retention_pause.uc", cfg.ucode);
  b.load_program(cfg.ucode);
  uint64_t last_op = 0, abort_at = 0, done_at = 0;
  b.on_cycle = [&](Bench& x) {
    Vcm_seq_tb& t = x.top();
    t.abort_i = 0;
    if (!x.ops.empty()) last_op = x.ops.back().cycle;
    if (!abort_at && !x.ops.empty() && x.ops.back().elem == 0 && x.ops.back().mem == 0 &&
        x.cycle > last_op + 5000) {
      t.abort_i = 1;
      abort_at  = x.cycle;
    }
    if (abort_at && !done_at && t.st_done_o && !t.st_busy_o) done_at = x.cycle;
  };
  b.run(cfg, 250000);
  b.check(abort_at && done_at && done_at - abort_at <= kAbortBound,
          "abort in a pause took %llu cycles", (unsigned long long)(done_at - abort_at));
  b.check(b.top().st_aborted_o && !b.top().st_go_o && b.top().result_o == 0,
          "aborted, no go, every memory untested");
  b.on_cycle = nullptr;
}

// Abort while a read credit burst holds the sequencer
SEQ_TEST(abort_credit_low) {
  RunCfg cfg = rom_cfg(1u << 5);
  const RunOutcome exp = b.predict(cfg);
  uint64_t abort_at = 0, done_at = 0;
  b.on_cycle = [&](Bench& x) {
    Vcm_seq_tb& t = x.top();
    t.abort_i = 0;
    if (x.cycle == x.start_cycle() + 3000) {
      t.read_credit_i = 0;
    } else if (x.cycle > x.start_cycle() + 3000 && !done_at) {
      t.read_credit_i = 0;
    }
    if (x.cycle == x.start_cycle() + 3010) {
      t.abort_i = 1;
      abort_at  = x.cycle;
    }
    if (abort_at && !done_at && t.st_done_o && !t.st_busy_o) done_at = x.cycle;
  };
  b.run(cfg, run_limit(cfg, exp));
  b.check(abort_at && done_at && done_at - abort_at <= kAbortBound,
          "abort with credit low took %llu cycles", (unsigned long long)(done_at - abort_at));
  b.check(b.top().st_aborted_o && !b.top().st_go_o, "aborted flag");
  b.on_cycle = nullptr;
}

}  // namespace

// =============================================================================
// Runner
// =============================================================================
int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
  std::vector<std::string> wanted;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    if (a.rfind("+cases=", 0) == 0) g_cases = a.substr(7);
    else if (a == "+verbose") g_verbose = true;
    else if (a[0] != '+' && a[0] != '-') wanted.push_back(a);
  }
  Verilated::commandArgs(argc, argv);

  unsigned passed = 0, failed = 0;
  for (const SeqTest& t : tests()) {
    if (!wanted.empty() && std::find(wanted.begin(), wanted.end(), t.name) == wanted.end())
      continue;
    Bench b(t.name);
    try {
      t.body(b);
    } catch (const std::exception& e) {
      b.check(false, "exception: %s", e.what());
    }
    b.check(!b.sim_error(), "assertion or $error in the design");
    const bool ok = b.errors == 0 && b.checks > 0;
    std::printf("%s %s (%u checks, %u errors)\n", ok ? "PASS" : "FAIL", t.name, b.checks,
                b.errors);
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
