// =============================================================================
// tests_stress.cpp : random mixed runs with aborts and resets
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <set>
#include <string>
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
// Ready patterns
// =============================================================================
ReadyPattern always_ready() { return ReadyPattern{{{1000, 100}}}; }

ReadyPattern random_ready(Rng& r, bool long_stall) {
  static const StretchDraw kDraw{{0, 0, 2, 10, 30, 60, 100, 100}, 50, 3000, 10, 800};
  if (!long_stall && r.chance(25)) return always_ready();
  ReadyPattern p;
  add_stretches(r, p, 2 + r.below(5), kDraw);
  if (long_stall) p.stretches.insert(p.stretches.begin(), Stretch{400 + r.below(2500), 0});
  p.stretches.push_back(Stretch{50 + r.below(300), 100});
  return p;
}

// =============================================================================
// Stimulus
// =============================================================================
enum class Action { NONE, ABORT, CTRL_RESET, COLLAR_RESET };
enum class Moment { CYCLE, SPARE, ANALYSIS, REPAIR_LOAD, VERIFY, MID_GROUP, SIG_PENDING, SIG_TAKEN };

const char* action_name(Action a) {
  switch (a) {
    case Action::NONE: return "none";
    case Action::ABORT: return "abort";
    case Action::CTRL_RESET: return "controller reset";
    case Action::COLLAR_RESET: return "collar reset";
  }
  return "?";
}

const char* moment_name(Moment m) {
  switch (m) {
    case Moment::CYCLE: return "cycle";
    case Moment::SPARE: return "spare pass";
    case Moment::ANALYSIS: return "analysis";
    case Moment::REPAIR_LOAD: return "repair load";
    case Moment::VERIFY: return "verify pass";
    case Moment::MID_GROUP: return "mid-group";
    case Moment::SIG_PENDING: return "signature pending";
    case Moment::SIG_TAKEN: return "signature taken";
  }
  return "?";
}

struct Disturb {
  Action   action     = Action::NONE;
  Moment   moment     = Moment::CYCLE;
  uint64_t offset     = 0;      // CYCLE: cycles after the start
  int      mem        = -1;     // memory whose phase arms it
  size_t   arm_op     = 0;      // controller operations of mem that arm it
  unsigned delay      = 0;      // cycles from arming to the action
  unsigned hold       = 2;      // reset low cycles
  bool     high_phase = false;  // reset edge in the clock-high phase
  unsigned collar     = 0;      // collar of a collar reset
  unsigned min_nibbles = 1;     // MID_GROUP: nibbles of the group already sent
};

struct Program {
  std::string name;    // "ROM" or a case file
  rm::Program words{};
  bool        rom = true;
};

struct Plan {
  rm::RunCfg          cfg;
  std::string         alg_name;
  std::vector<Inject> faults;
  ReadyPattern        exp_ready;
  ReadyPattern        sig_ready;
  unsigned            traffic = 0;   // functional traffic percent on memories outside the run
  bool                pin_start = false;
  bool                poll      = true;    // STATUS reads ahead of an abort
  uint64_t            trace_from = 0;      // STATUS reads from this cycle of the run on
  Disturb             disturb;
};

const char* kGoodCases[] = {"march_c_minus.uc",    "march_c_minus_fast_row.uc", "fault_analysis.uc",
                            "double_read.uc",      "order_step_mix.uc",         "pause_first_last.uc",
                            "retention_pause.uc",  "elem_8_ops.uc",             "many_elements.uc",
                            "only_end.uc",         "only_pause.uc",             "after_end_ignored.uc",
                            "largest_program.uc"};
const char* kBadCases[] = {"bad_elem_9_ops.uc", "bad_empty_elem.uc",   "bad_no_end.uc",
                           "bad_pause_in_elem.uc", "bad_read_first.uc", "bad_first_fault.uc"};

bool load_case(Harness& h, const std::string& name, rm::Program& words) {
  rm::ProgramFile f;
  std::string err;
  if (!h.check(rm::load_program_file(cases_dir() + "/" + name, f, err), "program file %s: %s",
               name.c_str(), err.c_str()))
    return false;
  words = f.words;
  return true;
}

// -----------------------------------------------------------------------------
// Faults
// -----------------------------------------------------------------------------
CellRef any_cell(Rng& r, const MemCfg& c) {
  return cell_of(c, r.below(c.words()), r.below(c.width));
}

// A cell of a spare row or of a spare column
CellRef spare_cell(Rng& r, const MemCfg& c) {
  CellRef x;
  if (r.chance(50)) {
    x.spare_row = int(r.below(2));
    x.prow      = 0;
    x.pcol      = r.below(c.cols());
    x.bit       = r.below(c.width + 2);
  } else {
    x     = any_cell(r, c);
    x.bit = c.width + r.below(2);
  }
  return x;
}

// An aggressor in the victim's word row, or anywhere
CellRef aggressor_of(Rng& r, const MemCfg& c, const CellRef& v) {
  CellRef a = r.chance(60) ? v : any_cell(r, c);
  if (a.spare_row >= 0 && r.chance(50)) a = any_cell(r, c);
  if (r.chance(60)) a.pcol = r.below(c.cols());
  a.bit = r.below(c.width);
  if (a == v) a.bit = (a.bit + 1) % c.width;
  return a;
}

Fault random_fault(Rng& r, const MemCfg& c, bool spare) {
  const CellRef v = spare ? spare_cell(r, c) : any_cell(r, c);
  switch (r.below(12)) {
    case 0: return Fault::stuck(v, 0);
    case 1: return Fault::stuck(v, 1);
    case 2: return Fault::transition(v, true);
    case 3: return Fault::transition(v, false);
    case 4: return Fault::stuck_open(v);
    case 5: {
      CellRef a = any_cell(r, c);
      CellRef b = any_cell(r, c);
      if (a.same_word(b)) b = cell_of(c, (c.laddr_of_phys(a.prow, a.pcol) + 1) % c.words(), 0);
      return Fault::decoder(a, b, r.chance(50));
    }
    case 6: return Fault::inversion(aggressor_of(r, c, v), r.chance(50), v);
    case 7: return Fault::idempotent(aggressor_of(r, c, v), r.chance(50), v, int(r.below(2)));
    case 8: return Fault::state(aggressor_of(r, c, v), int(r.below(2)), v, int(r.below(2)));
    case 9:
    case 10: return Fault::retention(v, int(r.below(2)));
    default: return Fault::stuck(v, int(r.below(2)));
  }
}

// Faults of one memory: sparse, with spare cells, with a failing word line or
// bit line, or dense enough to be unrepairable
std::vector<Inject> memory_faults(Rng& r, const MemCfg& c, unsigned mem) {
  std::vector<Inject> v;
  const unsigned kind = r.below(6);
  auto add = [&](const Fault& f) { v.push_back(Inject{mem, f}); };
  switch (kind) {
    case 0: break;
    case 1:
      for (unsigned k = 1 + r.below(4); k > 0; --k) add(random_fault(r, c, false));
      break;
    case 2:
      for (unsigned k = 1 + r.below(3); k > 0; --k) add(random_fault(r, c, false));
      for (unsigned k = 1 + r.below(3); k > 0; --k) add(random_fault(r, c, true));
      break;
    case 3: {
      // Word line: three or more IOs of one word
      const uint32_t a = r.below(c.words());
      for (unsigned k = 3 + r.below(4); k > 0; --k)
        add(Fault::stuck(cell_of(c, a, r.below(c.width)), int(r.below(2))));
      // Bit line: one IO over several rows
      const unsigned io = r.below(c.width);
      for (unsigned k = 3 + r.below(4); k > 0; --k)
        add(Fault::transition(cell_of(c, r.below(c.words()), io), r.chance(50)));
      for (unsigned k = r.below(3); k > 0; --k) add(random_fault(r, c, r.chance(30)));
      break;
    }
    case 4:
      for (unsigned k = 10 + r.below(30); k > 0; --k) add(random_fault(r, c, r.chance(15)));
      break;
    default:
      for (unsigned k = 1 + r.below(6); k > 0; --k) add(random_fault(r, c, r.chance(25)));
      break;
  }
  return v;
}

// -----------------------------------------------------------------------------
// Plans
// -----------------------------------------------------------------------------
const unsigned kPool[] = {0u, 2u, 6u, 11u, 19u};

Plan random_plan(Harness& h, Rng& r, bool allow_disturb) {
  Plan p;
  rm::RunCfg& c = p.cfg;
  c.mem_en = 0;
  for (unsigned m : kPool)
    if (r.chance(45)) c.mem_en |= 1u << m;
  if (r.chance(6)) c.mem_en |= 1u << 31;
  if (!c.mem_en && !r.chance(3)) c.mem_en = 1u << kPool[r.below(5)];
  c.analysis_mode = r.chance(55);
  c.repair_en     = r.chance(65);
  c.spare_en      = r.chance(40);
  c.pause_len     = r.chance(5) ? r.below(3) : 16 + r.below(300);
  p.alg_name      = "ROM";
  if (r.chance(55)) {
    const bool bad = r.chance(5);
    const char* name = bad ? kBadCases[r.below(6)] : kGoodCases[r.below(13)];
    // The longest programs only on the smaller memories
    if (std::string(name) == "largest_program.uc" || std::string(name) == "many_elements.uc")
      c.mem_en &= (1u << 0) | (1u << 11);
    rm::Program words{};
    if (load_case(h, name, words)) {
      c.use_store = true;
      c.ucode     = words;
      p.alg_name  = name;
    }
  }

  for (unsigned m = 0; m < kNumMems; ++m)
    if ((c.mem_en >> m) & 1u) {
      const std::vector<Inject> f = memory_faults(r, h.mem(m), m);
      p.faults.insert(p.faults.end(), f.begin(), f.end());
    }

  p.traffic   = r.chance(50) ? 5 + r.below(40) : 0;
  p.pin_start = r.chance(25);

  Disturb& d = p.disturb;
  if (allow_disturb && r.chance(85)) {
    const unsigned a = r.below(10);
    d.action = a < 4 ? Action::ABORT : a < 7 ? Action::CTRL_RESET : Action::COLLAR_RESET;
    static const Moment kMoments[] = {Moment::CYCLE,       Moment::CYCLE,     Moment::SPARE,
                                      Moment::ANALYSIS,    Moment::REPAIR_LOAD, Moment::VERIFY,
                                      Moment::MID_GROUP,   Moment::SIG_PENDING};
    d.moment      = kMoments[r.below(8)];
    d.offset      = 20 + r.below(40000);
    d.delay       = r.below(4);
    d.hold        = 2 + r.below(5);
    d.high_phase  = r.chance(40);
    d.min_nibbles = 1 + r.below(6);
    // Moments of the repair path need a failing memory with repair or spares
    if (d.moment == Moment::SPARE || d.moment == Moment::ANALYSIS ||
        d.moment == Moment::REPAIR_LOAD || d.moment == Moment::VERIFY ||
        d.moment == Moment::SIG_PENDING)
      c.repair_en = true;
    if (d.moment == Moment::MID_GROUP) c.analysis_mode = true;
    if (d.moment == Moment::ANALYSIS) d.delay = r.below(60);
    if (d.moment == Moment::SIG_PENDING) d.delay = 1 + r.below(200);
  }
  p.exp_ready = random_ready(r, d.moment == Moment::MID_GROUP && d.action != Action::NONE);
  p.sig_ready = random_ready(r, d.moment == Moment::SIG_PENDING && d.action != Action::NONE);
  return p;
}

std::string plan_text(const Harness& h, const Plan& p) {
  char buf[512];
  std::snprintf(buf, sizeof buf,
                "mask 0x%08x %s %s repair %d spare %d pause %u, %zu faults, export ready %s, "
                "signature ready %s, traffic %u%%, %s start, %s at %s (offset %llu mem %d delay %u "
                "hold %u high %d collar %u)",
                p.cfg.mem_en, p.cfg.analysis_mode ? "analysis" : "production", p.alg_name.c_str(),
                int(p.cfg.repair_en), int(p.cfg.spare_en), p.cfg.pause_len, p.faults.size(),
                p.exp_ready.describe().c_str(), p.sig_ready.describe().c_str(), p.traffic,
                p.pin_start ? "pin" : "APB", action_name(p.disturb.action),
                moment_name(p.disturb.moment), (unsigned long long)p.disturb.offset,
                p.disturb.mem, p.disturb.delay, p.disturb.hold, int(p.disturb.high_phase),
                p.disturb.collar);
  (void)h;
  return buf;
}

// =============================================================================
// Runs
// =============================================================================
struct SelMark {
  uint64_t cycle;
  Sel      sel;
};

// STATUS as read in the first access cycle of a read
struct StatusMark {
  uint64_t cycle;
  uint32_t value;
};

struct Run {
  Plan                           plan;
  std::array<uint64_t, kNumMems> seeds{};
  std::array<Repair, kNumMems>   func{};   // collar repair registers before the run
  rm::RunOutcome                 untimed;

  // Design
  std::vector<Nibble>      nibbles;
  StreamMonitor            monitor;
  std::vector<SelMark>     sels;
  std::vector<SigTransfer> sigs;
  rm::BusTiming            timing;
  std::array<size_t, kNumMems> ops_seen{};
  std::array<uint64_t, kNumMems> first_op{};
  std::array<uint64_t, kNumMems> last_op{};
  std::array<bool, kNumMems>     loaded{};      // a REPAIR command of the controller
  std::array<Repair, kNumMems>   load_value{};
  size_t   bus_pos       = 0;
  uint64_t start         = 0;
  uint64_t done_cycle    = 0;   // first cycle with done high after the start
  bool     started       = false;
  unsigned group_nibbles = 0;
  bool     in_group      = false;
  uint64_t sig_wait      = 0;   // consecutive cycles of a signature offer not taken
  uint64_t sig_valid     = 0;
  unsigned sig_withdrawals = 0;
  unsigned sig_changes     = 0;

  // Disturbance
  bool     armed       = false;
  uint64_t fire_at     = 0;
  bool     fired       = false;
  uint64_t fired_cycle = 0;
  bool     released    = false;
  uint64_t release_at  = 0;
  int      abort_id    = -1;
  int      poll_id     = -1;   // STATUS read in flight ahead of the abort
  std::vector<StatusMark> polls;
  Repair   func_at_fire{};     // collar repair of the memory in test when it fired
  int      mem_at_fire = -1;

  // Registers
  uint32_t status = 0, error = 0, result0 = 0, result1 = 0, fail_cnt = 0, rec_cnt = 0;
  uint32_t part_cnt = 0, grp_cnt = 0, spare = 0, sig0 = 0, sig1 = 0;

  // Model on the observed timing
  rm::RunOutcome                exp;
  std::vector<MemoryPrediction> pred;
  std::vector<Group>            groups;
  std::vector<Nibble>           stream;
  uint64_t                      records  = 0;
  uint64_t                      partials = 0;
};

RunSeed run_seed{2750159, 15731, 1000003};

// SIG0 and SIG1 keep the last signature across runs, as START leaves them
struct Carry {
  bool     sig_known = true;
  uint64_t last_sig  = 0;
};

std::vector<std::unique_ptr<MacroModel>> model_macros(Harness& h, const Run& r) {
  return run_macros(h, r.plan.cfg.mem_en, r.seeds, r.plan.faults);
}

rm::RunOutcome model_outcome(Harness& h, const Run& r, std::vector<std::unique_ptr<MacroModel>>& own,
                             const rm::BusTiming* timing) {
  return run_outcome(h, r.plan.cfg, r.func, own, timing);
}

// Fresh macro contents with the faults, and the model on its own schedule
void arm(Harness& h, Run& r) {
  reseed_run(h, r.plan.cfg.mem_en, run_seed, r.seeds, r.func);
  for (const Inject& f : r.plan.faults) h.macro(f.mem).add_fault(f.fault);
  std::vector<std::unique_ptr<MacroModel>> own = model_macros(h, r);
  r.untimed = model_outcome(h, r, own, nullptr);
}

// Cycles a run may take: four times its passes, plus the export at the
// pattern's ready rate and every signature wait
uint64_t run_bound(const Harness& h, const Run& r) {
  uint64_t n = 30000 + pass_cycle_allowance(h, r.untimed.algorithm, r.plan.cfg);
  uint64_t nibbles = 0;
  for (const MemoryPrediction& p : predict_run(h.table(), r.untimed, r.plan.cfg.analysis_mode))
    for (const Group& g : p.groups) nibbles += g.nibbles;
  const ReadyPattern& e = r.plan.exp_ready;
  const ReadyPattern& s = r.plan.sig_ready;
  n += (4 * nibbles + 4000) * e.period() / e.ready_cycles() + e.period();
  unsigned sigs = 0;
  for (unsigned m = 0; m < kNumMems; ++m) sigs += r.untimed.mems[m].sig_offered;
  n += (sigs + 1) * (s.period() + 64 * s.period() / s.ready_cycles());
  return n;
}

// Arming of the disturbance from the controller's operations of its memory
void plan_targets(Harness& h, Run& r, Rng& rng) {
  Disturb& d = r.plan.disturb;
  if (d.action == Action::NONE) return;
  const uint32_t mask = r.plan.cfg.mem_en & present_mask(h.table());
  std::vector<unsigned> failing, tested;
  for (unsigned m = 0; m < kNumMems; ++m) {
    if (!((mask >> m) & 1u)) continue;
    tested.push_back(m);
    if (r.untimed.mems[m].spare_run) failing.push_back(m);
  }
  d.collar = tested.empty() ? h.present()[rng.below(unsigned(h.present().size()))]
                            : tested[rng.below(unsigned(tested.size()))];
  if (d.action == Action::COLLAR_RESET && rng.chance(30))
    d.collar = h.present()[rng.below(unsigned(h.present().size()))];
  if (d.moment == Moment::CYCLE || d.moment == Moment::MID_GROUP ||
      d.moment == Moment::SIG_PENDING || d.moment == Moment::SIG_TAKEN)
    return;
  if (failing.empty()) {
    d.moment = Moment::CYCLE;
    return;
  }
  const unsigned mem = failing[rng.below(unsigned(failing.size()))];
  const std::vector<rm::BusOp>& ops = r.untimed.mems[mem].ops;
  std::vector<size_t> spare, verify;
  size_t last_spare = 0;
  for (size_t i = 0; i < ops.size(); ++i) {
    if (ops[i].kind == rm::BusKind::REPAIR) continue;
    if (ops[i].op.run == rm::RunKind::SPARE_A || ops[i].op.run == rm::RunKind::SPARE_B) {
      spare.push_back(i);
      last_spare = i;
    }
    if (ops[i].op.run == rm::RunKind::VERIFY) verify.push_back(i);
  }
  d.mem = int(mem);
  if (d.collar != mem && d.action == Action::COLLAR_RESET && rng.chance(60)) d.collar = mem;
  switch (d.moment) {
    case Moment::SPARE:
      d.arm_op = spare.empty() ? 0 : spare[rng.below(unsigned(spare.size()))] + 1;
      break;
    case Moment::VERIFY:
      if (verify.empty()) {
        d.moment = Moment::ANALYSIS;
        d.arm_op = last_spare + 1;
      } else {
        d.arm_op = verify[rng.below(unsigned(verify.size()))] + 1;
      }
      break;
    default:
      d.arm_op = last_spare + 1;
      break;
  }
}

void fire(Harness& h, Run& r) {
  Disturb& d = r.plan.disturb;
  r.fired       = true;
  r.fired_cycle = h.now();
  if (!r.sels.empty() && r.sels.back().sel.test_en) r.mem_at_fire = int(r.sels.back().sel.mem_id);
  if (r.mem_at_fire >= 0) r.func_at_fire = h.collar_func_repair(unsigned(r.mem_at_fire));
  switch (d.action) {
    case Action::ABORT:
      r.abort_id = int(h.apb_post(true, reg::CMD, reg::CMD_ABORT));
      break;
    case Action::CTRL_RESET:
      r.monitor.allow_cut();
      h.set_rst(false, d.high_phase);
      r.release_at = h.now() + d.hold;
      break;
    case Action::COLLAR_RESET:
      h.set_collar_rst(d.collar, false, d.high_phase);
      r.release_at = h.now() + d.hold;
      break;
    case Action::NONE: break;
  }
  h.note("%s fired (%s), memory in test %d", action_name(d.action), moment_name(d.moment),
         r.mem_at_fire);
}

// Every cycle: capture, ready patterns, disturbance
void sample(Harness& h, Run& r) {
  Vcm_tb_top* t = h.top();
  const bool valid = t->exp_valid_o;
  const bool ready = t->exp_ready_i;
  r.monitor.sample(valid, ready, t->exp_data_o, t->exp_first_o, t->exp_last_o);

  // The monitor forgets an allowed cut at each transfer, so it is renewed:
  // at the edge ending the ABORT's second access cycle, and through a reset
  if (r.abort_id >= 0) {
    const ApbResult& w = h.apb_result(unsigned(r.abort_id));
    if (w.done && w.end_cycle == h.now()) r.monitor.allow_cut();
  }
  if (r.fired && r.plan.disturb.action == Action::CTRL_RESET &&
      (!r.released || h.internal_reset()))
    r.monitor.allow_cut();
  if (valid && ready) {
    const Nibble n{uint8_t(t->exp_data_o & 0xfu), bool(t->exp_first_o), bool(t->exp_last_o)};
    r.nibbles.push_back(n);
    if (n.first) r.group_nibbles = 0;
    ++r.group_nibbles;
    r.in_group = !n.last;
  }
  if (t->sig_valid_o) ++r.sig_valid;
  r.sig_wait = (t->sig_valid_o && !t->sig_ready_i) ? r.sig_wait + 1 : 0;

  const Sel s = h.bus_sel();
  if (r.sels.empty() || r.sels.back().sel.bits() != s.bits()) r.sels.push_back(SelMark{h.now(), s});

  const std::vector<BusOp>& log = h.bus_log();
  for (; r.bus_pos < log.size(); ++r.bus_pos) {
    const BusOp& b = log[r.bus_pos];
    if (b.where >= 0 || b.cmd == Cmd::IDLE) continue;
    const unsigned m = b.sel.mem_id & 31u;
    if (!r.ops_seen[m]++) r.first_op[m] = b.cycle;
    if (b.cmd == Cmd::REPAIR) {
      r.loaded[m]     = true;
      r.load_value[m] = Repair::unpack(b.data[0] & ((uint64_t{1} << kRepairW) - 1));
    }
    r.last_op[m] = b.cycle;
  }

  if (!r.started && !h.done_pin()) r.started = true;
  if (r.started && h.done_pin() && !r.done_cycle) r.done_cycle = h.now();

  const uint64_t rel = h.now() - r.start;
  h.sink_ready(r.plan.sig_ready.percent_at(rel), r.plan.exp_ready.percent_at(rel));

  // Disturbance
  Disturb& d = r.plan.disturb;
  if (d.action != Action::NONE && !r.fired && !r.done_cycle && r.started) {
    if (!r.armed) {
      bool hit = false;
      switch (d.moment) {
        case Moment::CYCLE: hit = rel >= d.offset; break;
        case Moment::SPARE:
        case Moment::VERIFY:
        case Moment::ANALYSIS: hit = d.mem >= 0 && r.ops_seen[unsigned(d.mem)] >= d.arm_op; break;
        case Moment::REPAIR_LOAD:
          // The first selection change after the spare passes leads to the load
          hit = d.mem >= 0 && r.ops_seen[unsigned(d.mem)] >= d.arm_op && r.sels.back().cycle == h.now();
          break;
        case Moment::MID_GROUP:
          hit = r.in_group && r.group_nibbles >= d.min_nibbles && valid;
          break;
        case Moment::SIG_PENDING: hit = r.sig_wait >= 1; break;
        case Moment::SIG_TAKEN: hit = t->sig_valid_o && t->sig_ready_i; break;
      }
      if (hit) {
        r.armed   = true;
        r.fire_at = h.now() + d.delay;
      }
    }
    if (r.armed && h.now() >= r.fire_at) fire(h, r);
  }
  if (r.fired && !r.released && r.release_at && h.now() >= r.release_at) {
    r.released = true;
    if (d.action == Action::CTRL_RESET) h.set_rst(true);
    if (d.action == Action::COLLAR_RESET) h.set_collar_rst(d.collar, true);
  }

  // STATUS reads back to back until the abort is posted, for the phase of
  // the memory in test shortly before the abort takes effect, or from the
  // first traced cycle to the end of the run
  const bool trace = r.plan.trace_from && rel >= r.plan.trace_from;
  if (((d.action == Action::ABORT && r.plan.poll) || trace) && r.started) {
    if (r.poll_id >= 0 && h.apb_result(unsigned(r.poll_id)).done) {
      const ApbResult& p = h.apb_result(unsigned(r.poll_id));
      h.check(!p.err, "STATUS read during the run ended without error");
      r.polls.push_back(StatusMark{p.end_cycle - 1, p.rdata});
      r.poll_id = -1;
    }
    if (r.poll_id < 0 && !r.fired && !r.done_cycle && h.apb_idle())
      r.poll_id = int(h.apb_post(false, reg::STATUS));
  }
}

// Start, follow the run to its end, read the registers and take the
// macro timing
void drive(Harness& h, Run& r) {
  load_run(h, r.plan.cfg);
  const uint32_t run_mask = r.plan.cfg.mem_en & present_mask(h.table());
  h.func_traffic(r.plan.traffic, present_mask(h.table()) & ~run_mask);
  const size_t sigs_before = h.sig_log().size();
  const unsigned sig_w0 = h.sig_withdrawals();
  const unsigned sig_c0 = h.sig_payload_changes();
  h.sink_ready(r.plan.sig_ready.percent_at(0), r.plan.exp_ready.percent_at(0));
  r.bus_pos = h.bus_log().size();
  h.on_sample = [&r](Harness& x) { sample(x, r); };

  if (r.plan.pin_start) {
    h.set_start_pin(true);
    r.start = h.now();
    h.cycle(3);
    h.set_start_pin(false);
  } else {
    r.start = h.start_measured();
  }

  const uint64_t limit = h.now() + run_bound(h, r);
  const Action act = r.plan.disturb.action;
  while (true) {
    if (act == Action::CTRL_RESET && r.fired) {
      if (r.released && h.now() >= r.release_at + 8) break;
    } else if (r.done_cycle) {
      const bool abort_pending = r.abort_id >= 0 && !h.apb_result(unsigned(r.abort_id)).done;
      const bool reset_pending = act == Action::COLLAR_RESET && r.fired && !r.released;
      if (!abort_pending && !reset_pending) break;
    }
    if (h.now() >= limit) {
      h.error("hang: run did not end within %llu cycles", (unsigned long long)(limit - r.start));
      break;
    }
    h.cycle();
  }
  if (act == Action::COLLAR_RESET && r.fired && !r.released) {
    h.set_collar_rst(r.plan.disturb.collar, true);
    r.released = true;
  }

  // Nothing moves once the run is over
  h.sink_ready(100, 100);
  const size_t nib_before = r.nibbles.size();
  for (unsigned i = 0; i < 40; ++i) {
    if (h.top()->exp_valid_o || h.top()->sig_valid_o) {
      h.error("export or signature valid %u cycles after the end of the run", i);
      break;
    }
    h.cycle();
  }
  h.check(r.nibbles.size() == nib_before, "no transfer after the end of the run");
  h.on_sample = nullptr;
  h.func_traffic(0, 0);
  h.cycle(4);

  read_run_regs(h, r);
  r.error    = h.rd(reg::ERROR);
  r.spare    = h.rd(reg::SPARE);
  r.sig0     = h.rd(reg::SIG0);
  r.sig1     = h.rd(reg::SIG1);
  r.sigs.assign(h.sig_log().begin() + long(sigs_before), h.sig_log().end());
  r.sig_withdrawals = h.sig_withdrawals() - sig_w0;
  r.sig_changes     = h.sig_payload_changes() - sig_c0;

  for (const MacroAccess& a : h.macro_log())
    if (a.test) r.timing[a.mem].push_back(rm::TimedOp{a.write, a.addr, a.cycle});
}

// The model on the observed timing, and its stream
void predict(Harness& h, Run& r, std::vector<std::unique_ptr<MacroModel>>& own) {
  own = model_macros(h, r);
  r.exp  = model_outcome(h, r, own, &r.timing);
  r.pred = predict_run(h.table(), r.exp, r.plan.cfg.analysis_mode);
  for (const MemoryPrediction& p : r.pred) {
    h.check(p.error.empty(), "model CAM events of memory %u: %s", p.mem, p.error.c_str());
    r.groups.insert(r.groups.end(), p.groups.begin(), p.groups.end());
    r.records += p.records;
    r.partials += p.partials;
  }
  r.stream = encode_stream(h.table(), r.groups);
}

// =============================================================================
// Comparisons
// =============================================================================
std::string header_text(const Group& g) {
  char buf[96];
  std::snprintf(buf, sizeof buf, "memory %u pass %u element %u reads %u", g.mem, g.pass, g.elem,
                g.reads);
  return buf;
}

bool same_group(const Group& a, const Group& b) {
  if (a.mem != b.mem || a.pass != b.pass || a.elem != b.elem || a.reads != b.reads ||
      a.records.size() != b.records.size())
    return false;
  for (size_t k = 0; k < a.records.size(); ++k)
    if (!a.records[k].same_content(b.records[k])) return false;
  return true;
}

// seen against expect; with prefix_ok seen may stop early, but only inside
// the groups of memory open_mem
void compare_groups(Harness& h, const std::vector<Group>& seen, const std::vector<Group>& expect,
                    int open_mem) {
  size_t need = expect.size();
  if (open_mem >= 0) {
    need = 0;
    for (const Group& g : expect)
      if (int(g.mem) < open_mem) ++need;
  }
  h.check(seen.size() >= need && seen.size() <= expect.size(),
          "%zu groups decoded, model %zu (at least %zu)", seen.size(), expect.size(), need);
  unsigned reported = 0;
  for (size_t i = 0; i < std::min(seen.size(), expect.size()); ++i) {
    if (same_group(seen[i], expect[i])) continue;
    if (reported++ >= 4) continue;
    const Group& a = seen[i];
    const Group& b = expect[i];
    std::string why = "group " + std::to_string(i) + " is " + header_text(a) + " with " +
                      std::to_string(a.records.size()) + " records, model " + header_text(b) +
                      " with " + std::to_string(b.records.size());
    for (size_t k = 0; k < std::min(a.records.size(), b.records.size()); ++k)
      if (!a.records[k].same_content(b.records[k])) {
        why += "; record " + std::to_string(k) + ": " + record_text(h.mem(b.mem), a.records[k]) +
               ", model " + record_text(h.mem(b.mem), b.records[k]);
        break;
      }
    h.error("%s", why.c_str());
  }
  if (reported > 4) h.error("%u group mismatches in all", reported);
}

void compare_nibbles(Harness& h, const std::vector<Nibble>& seen,
                     const std::vector<Nibble>& expect) {
  h.check(seen.size() == expect.size(), "%zu nibbles on the stream, model %zu", seen.size(),
          expect.size());
  for (size_t i = 0; i < std::min(seen.size(), expect.size()); ++i) {
    const Nibble& a = seen[i];
    const Nibble& b = expect[i];
    if (a.data == b.data && a.first == b.first && a.last == b.last) continue;
    h.error("nibble %zu: 0x%x first %d last %d, model 0x%x first %d last %d", i, a.data,
            int(a.first), int(a.last), b.data, int(b.first), int(b.last));
    return;
  }
}

// Physical bit column of IO io under repair r
unsigned io_column(const Repair& r, unsigned io) {
  return io + unsigned(r.io_en[0] && io >= r.io_pos[0]) + unsigned(r.io_en[1] && io >= r.io_pos[1]);
}

// Every failing main-pass cell kept out of use by the loaded repair: its row
// on a spare row, or its bit column reached by no IO
void check_coverage(Harness& h, unsigned mem, const rm::MemRun& m, const Repair& rep) {
  const MemCfg& c = h.mem(mem);
  std::vector<bool> used(c.width + 2, false);
  for (unsigned io = 0; io < c.width; ++io) {
    const unsigned col = io_column(rep, io);
    if (col < c.width + 2) used[col] = true;
  }
  unsigned bad = 0;
  for (const rm::FailRead& f : m.fails) {
    if (f.run != rm::RunKind::MAIN) continue;
    const bool row_ok = (rep.row_en[0] && rep.row[0] == f.prow) ||
                        (rep.row_en[1] && rep.row[1] == f.prow);
    if (row_ok) continue;
    for (unsigned io = 0; io < c.width; ++io) {
      if (!get_bit(f.syndrome, io) || !used[io]) continue;
      if (bad++ < 3)
        h.error("memory %u repaired with %s: failing cell row %u IO %u (pass %u element %u) "
                "still in use",
                mem, rep.describe().c_str(), f.prow, io, f.pass, f.elem);
    }
  }
  h.check(bad == 0, "memory %u: repair covers every failing main-pass cell", mem);
}

// Functional writes and reads through the repair at the failing addresses:
// the port against a copy of the macro with the expected repair
void functional_check(Harness& h, unsigned mem, const rm::MemRun& m, const Repair& rep,
                      Rng& rng) {
  const MemCfg& c = h.mem(mem);
  std::set<uint32_t> addrs;
  for (const rm::FailRead& f : m.fails)
    if (f.run == rm::RunKind::MAIN && addrs.size() < 12) addrs.insert(f.laddr);
  while (addrs.size() < 16) addrs.insert(rng.below(c.words()));
  MacroModel mirror(h.macro(mem));
  mirror.set_repair(rep);
  unsigned differ = 0, bad = 0;
  for (uint32_t a : addrs) {
    for (unsigned k = 0; k < 2; ++k) {
      const Word d = rng.word(c.width);
      h.func_write(mem, a, d);
      mirror.write(a, d);
      const Word back = h.func_read(mem, a);
      const Word want = mirror.read(a);
      for (unsigned i = 1; i < c.latency; ++i) mirror.idle_cycle();
      if (back != want && bad++ < 2)
        h.error("memory %u functional read of 0x%x through %s: %s, expected %s", mem, a,
                rep.describe().c_str(), to_hex(back, c.width).c_str(),
                to_hex(want, c.width).c_str());
      differ += back != masked(d, c.width);
    }
  }
  h.check(bad == 0, "memory %u: functional reads through the repair", mem);
  if (differ) h.note("memory %u: %u functional reads differ from the data written", mem, differ);
}

// First cycle at which the selection leaves memory mem after cycle from
uint64_t release_of(const Run& r, unsigned mem, uint64_t from) {
  for (const SelMark& s : r.sels)
    if (s.cycle > from && (!s.sel.test_en || s.sel.mem_id != mem)) return s.cycle;
  return 0;
}

// Fault-free memories of March C- within B(10N + 24) from the first access
// to the release of the selection
void check_bounds(Harness& h, const Run& r, bool march_c) {
  if (!march_c) return;
  for (unsigned m = 0; m < kNumMems; ++m) {
    const rm::MemRun& e = r.exp.mems[m];
    if (!e.tested || !e.fails.empty() || !r.ops_seen[m]) continue;
    const uint64_t rel  = release_of(r, m, r.last_op[m]);
    const MemCfg& c     = h.mem(m);
    const uint64_t span = rel ? rel - r.first_op[m] : ~0ull;
    h.check(span <= rm::march_memory_bound(c),
            "memory %u fault-free: %llu cycles from first access to release, bound %llu", m,
            (unsigned long long)span, (unsigned long long)rm::march_memory_bound(c));
  }
}

// Post-run macro contents against the model's macros after the same idle time
void compare_arrays(Harness& h, std::vector<std::unique_ptr<MacroModel>>& own, uint32_t mask) {
  h.cycle(MacroModel::kRetentionCycles + 1);
  for (unsigned id = 0; id < kNumMems; ++id)
    if (own[id] && ((mask >> id) & 1u)) check_array(h, id, *own[id]);
}

// Results of the registers: 2 bits per memory
unsigned result_of(const Run& r, unsigned m) {
  const uint32_t v = m < 16 ? r.result0 : r.result1;
  return (v >> (2 * (m % 16))) & 3u;
}

// -----------------------------------------------------------------------------
// Results an abort keeps
// -----------------------------------------------------------------------------
// A memory keeps its result when it is in or past its release phase in the
// abort's effect cycle E, or when its signature is taken at the edge ending
// E. The release phase is seen as STATUS phase 9 in a read before E, as a
// signature taken by E, or as the selection gone by E. The test is still
// short of its release with operations or a signature still due, or in a
// trailing pause. Neither side seen leaves both outcomes open: a memory with
// every operation issued whose last STATUS read came before its release
// phase. Its last reads still retire in the pass phase, and a fault-free
// memory without signature stays in release for a single cycle.
enum class Keep { NO, YES, EITHER };

struct AbortView {
  int                               open = -1;   // memory selected in E
  uint32_t                          past = 0;    // selection released by E
  std::array<Keep, kNumMems>        keep{};
  std::array<std::string, kNumMems> why;
};

// What a run showed, for the reduced cases
struct RunSeen {
  uint64_t                       sig_offset    = 0;   // last signature transfer from the start
  uint64_t                       done_offset   = 0;
  uint64_t                       effect_offset = 0;   // abort effect cycle
  std::map<uint64_t, uint32_t>   trace;               // STATUS by first access cycle
  std::array<unsigned, kNumMems> result{};            // RESULT fields
  std::array<unsigned, kNumMems> model{};
  std::array<uint64_t, kNumMems> last_op{};           // offsets from the start
  std::array<uint64_t, kNumMems> release{};
  int                            open = -1;           // memory selected when an abort took effect
  Keep                           keep = Keep::NO;
};

AbortView abort_view(Harness& h, const Run& r, uint64_t effect) {
  AbortView v;
  const uint32_t mask = r.plan.cfg.mem_en & present_mask(h.table());
  for (const SelMark& s : r.sels)
    if (s.cycle <= effect) v.open = s.sel.test_en ? int(s.sel.mem_id) : -1;
  const uint64_t pause = rm::trailing_pause(r.exp.algorithm, r.plan.cfg.pause_len);

  for (unsigned m = 0; m < kNumMems; ++m) {
    if (!((mask >> m) & 1u)) continue;
    const rm::MemRun& e = r.exp.mems[m];
    uint64_t selected = 0, released = 0;
    for (const SelMark& s : r.sels)
      if (s.sel.test_en && s.sel.mem_id == m) {
        selected = s.cycle;
        break;
      }
    if (selected) released = release_of(r, m, selected);
    bool sig_taken = false;
    for (const SigTransfer& x : r.sigs)
      sig_taken |= (x.value & 31u) == m && x.cycle <= effect;
    uint64_t phase9 = 0;
    for (const StatusMark& p : r.polls)
      if (p.cycle <= effect && reg::st_cur_mem(p.value) == m &&
          reg::st_phase(p.value) == unsigned(Phase::RELEASE) && !phase9)
        phase9 = p.cycle;

    std::string in, out;
    if (released && released <= effect) in += "selection released, ";
    if (sig_taken) in += "signature taken, ";
    if (phase9) in += "STATUS release at " + std::to_string(phase9) + ", ";
    if (!selected || selected > effect) out += "not selected, ";
    if (r.ops_seen[m] < e.ops.size())
      out += std::to_string(e.ops.size() - r.ops_seen[m]) + " operations due, ";
    if (e.sig_offered && !sig_taken) out += "signature due, ";
    if (pause && !e.ops.empty() && r.ops_seen[m] == e.ops.size() &&
        effect <= r.last_op[m] + pause)
      out += "in the trailing pause, ";

    if (released && released <= effect) v.past |= 1u << m;
    if (!in.empty() && !out.empty())
      h.error("memory %u at the abort: %sbut %s", m, in.c_str(),
              out.substr(0, out.size() - 2).c_str());
    v.keep[m] = !in.empty() ? Keep::YES : !out.empty() ? Keep::NO : Keep::EITHER;
    v.why[m]  = !in.empty() ? in : !out.empty() ? out : std::string("phase not seen, ");
    v.why[m].resize(v.why[m].size() - 2);
    if (v.keep[m] == Keep::EITHER) h.note("memory %u: phase at the abort not seen", m);
  }
  return v;
}

// -----------------------------------------------------------------------------
// Whole comparison
// -----------------------------------------------------------------------------
void compare(Harness& h, Run& r, std::vector<std::unique_ptr<MacroModel>>& own, Rng& rng,
             Carry& carry, RunSeen* out) {
  const Disturb& d = r.plan.disturb;
  const uint32_t mask = r.plan.cfg.mem_en & present_mask(h.table());
  const bool march_c = !r.plan.cfg.use_store || r.plan.alg_name == "march_c_minus.uc";

  // The action may land after the run ended, then the run is whole
  Action act = r.fired ? d.action : Action::NONE;
  uint64_t effect = r.fired_cycle;   // cycle the action took effect
  bool abort_free = false;           // abort and run end in one cycle, order free
  if (act == Action::ABORT) {
    const ApbResult& w = h.apb_result(unsigned(r.abort_id));
    h.check(!w.err, "ABORT write ended without error");
    effect = w.end_cycle;
    if (r.done_cycle && r.done_cycle < w.end_cycle) {
      act = Action::NONE;
      h.check(!(r.status & reg::ST_ABORTED), "ABORT while idle leaves ABORTED clear");
    } else if (r.done_cycle == w.end_cycle) {
      act        = Action::NONE;
      abort_free = true;
      h.note("abort met the end of the run");
    } else {
      h.check(r.done_cycle && r.done_cycle <= w.end_cycle + 24,
              "done %llu cycles after the ABORT write completed",
              (unsigned long long)(r.done_cycle ? r.done_cycle - w.end_cycle : 0));
    }
  }

  // Memory in test when the action took effect
  int open = -1;
  AbortView view;
  if (act == Action::ABORT) {
    view = abort_view(h, r, effect);
    open = view.open;
  } else if (act == Action::CTRL_RESET) {
    for (const SelMark& s : r.sels)
      if (s.cycle <= effect + 2 && s.sel.test_en) open = int(s.sel.mem_id);
    // A memory whose selection was released, with the next not yet selected,
    // counts as in test until the next memory starts
    if (open < 0) open = 0;
  }
  // Collar reset of a memory while it was selected
  int hit = -1;
  if (act == Action::COLLAR_RESET && ((mask >> d.collar) & 1u)) {
    uint64_t first = 0, last = 0;
    for (const SelMark& s : r.sels)
      if (s.sel.mem_id == d.collar && s.sel.test_en) {
        if (!first) first = s.cycle;
        last = s.cycle;
      }
    const uint64_t rel = first ? release_of(r, d.collar, last) : 0;
    const uint64_t lo = r.fired_cycle, hi = r.release_at + 4;
    if (first && lo <= (rel ? rel : ~0ull) && hi >= first) hit = int(d.collar);
  }
  const bool whole = act == Action::NONE || (act == Action::COLLAR_RESET && hit < 0);
  if (open >= 0) {
    const unsigned m = unsigned(open);
    std::string sig_cycles;
    for (const SigTransfer& x : r.sigs) sig_cycles += " " + std::to_string(x.cycle);
    h.note("%s effect %llu, done %llu, memory %d ops %zu of %zu, first %llu last %llu, release "
           "%llu, signatures at%s",
           action_name(act), (unsigned long long)effect, (unsigned long long)r.done_cycle, open,
           r.ops_seen[m], r.exp.mems[m].ops.size(), (unsigned long long)r.first_op[m],
           (unsigned long long)r.last_op[m],
           (unsigned long long)release_of(r, m, r.last_op[m]), sig_cycles.c_str());
  }
  h.note("checking as %s run, memory in test %d, collar hit %d", whole ? "whole" : "cut", open,
         hit);

  // Memories that must match the model in full
  uint32_t full = mask;
  if (act == Action::ABORT) {
    full = view.past;
  } else if (open >= 0) {
    full &= (1u << unsigned(open)) - 1u;
  }
  if (hit >= 0) full &= ~(1u << unsigned(hit));
  const bool open_kept = act == Action::ABORT && open >= 0 && view.keep[unsigned(open)] == Keep::YES;
  if (out) {
    out->open = open;
    out->keep = open >= 0 && act == Action::ABORT ? view.keep[unsigned(open)] : Keep::NO;
  }
  for (unsigned m = 0; m < kNumMems; ++m)
    if ((full >> m) & 1u)
      h.check(r.exp.mems[m].timing_error.empty(), "memory %u bus agrees with the model: %s", m,
              r.exp.mems[m].timing_error.c_str());

  // Registers
  if (act == Action::CTRL_RESET) {
    h.expect_eq(r.status, 0, "STATUS after the controller reset");
    h.expect_eq(r.result0 | r.result1 | r.error | r.fail_cnt | r.rec_cnt, 0,
                "results and counters after the controller reset");
    h.check(!h.done_pin() && !h.go_pin(), "done and go low after the controller reset");
    h.check(!h.bus_sel().test_en, "selection in functional mode after the controller reset");
  } else {
    h.check((r.status & reg::ST_DONE) && !(r.status & reg::ST_BUSY) && h.done_pin(),
            "STATUS 0x%08x: done, not busy", r.status);
    h.expect_eq(r.error, r.exp.error, "ERROR");
    if (act == Action::ABORT) {
      h.check((r.status & reg::ST_ABORTED) != 0, "STATUS 0x%08x: aborted", r.status);
      h.check(!(r.status & reg::ST_GO) && !h.go_pin(), "go low after an abort");
    } else if (!abort_free) {
      h.check(!(r.status & reg::ST_ABORTED), "STATUS 0x%08x: not aborted", r.status);
    }
    for (unsigned m = 0; m < kNumMems; ++m) {
      const unsigned seen = result_of(r, m);
      const unsigned want = unsigned(r.exp.mems[m].result);
      if ((full >> m) & 1u || !((mask >> m) & 1u)) {
        h.check(seen == want, "memory %u result %u, model %u", m, seen, want);
      } else if (act == Action::ABORT) {
        // Kept in or past the release phase, untested otherwise
        switch (view.keep[m]) {
          case Keep::YES:
            h.check(seen == want, "memory %u result %u after the abort (%s), model %u", m, seen,
                    view.why[m].c_str(), want);
            break;
          case Keep::NO:
            h.check(seen == 0, "memory %u result %u after the abort (%s), expected untested", m,
                    seen, view.why[m].c_str());
            break;
          case Keep::EITHER:
            h.check(seen == 0 || seen == want,
                    "memory %u result %u after the abort (%s), expected untested or model %u", m,
                    seen, view.why[m].c_str(), want);
            break;
        }
      } else if (open >= 0 && int(m) >= open) {
        // The memory in test and every later one stay untested
        h.check(seen == 0, "memory %u result %u after the %s, expected untested", m, seen,
                action_name(act));
      }
    }
    if (whole) {
      const bool go = (r.status & reg::ST_GO) != 0;
      if (!(abort_free && (r.status & reg::ST_ABORTED)))
        h.check(go == r.exp.go && h.go_pin() == r.exp.go, "GO %d pin %d, model %d", int(go),
                int(h.go_pin()), int(r.exp.go));
      h.expect_eq(r.fail_cnt, r.exp.fail_cnt, "FAIL_CNT");
      h.expect_eq(r.rec_cnt, r.records, "REC_CNT");
      h.expect_eq(r.part_cnt, r.partials, "PART_CNT");
      h.expect_eq(r.grp_cnt, r.groups.size(), "GRP_CNT");
      if (r.plan.cfg.repair_en || r.plan.cfg.spare_en)
        h.expect_eq(r.spare, r.exp.spare_bits, "SPARE");
      int last = -1;
      for (unsigned m = 0; m < kNumMems; ++m)
        if (r.exp.mems[m].sig_offered) last = int(m);
      if (last >= 0) {
        carry.sig_known = true;
        carry.last_sig  = signature_of(unsigned(last), r.exp.mems[unsigned(last)]);
      }
      const uint64_t sig = carry.last_sig;
      if (carry.sig_known) h.expect_eq(r.sig0, uint32_t(sig), "SIG0");
      if (carry.sig_known) h.expect_eq(r.sig1, uint32_t(sig >> 32), "SIG1");
    }
  }

  if (act == Action::CTRL_RESET) {
    carry.sig_known = true;
    carry.last_sig  = 0;
  } else if (!whole) {
    carry.sig_known = false;
  }

  // Handshakes
  for (const std::string& e : r.monitor.errors()) h.error("export handshake: %s", e.c_str());
  h.check(r.sig_changes == 0, "signature payload held while valid (%u changes)", r.sig_changes);
  if (act != Action::ABORT && act != Action::CTRL_RESET)
    h.check(r.sig_withdrawals == 0, "no signature offer withdrawn (%u)", r.sig_withdrawals);

  // Signatures in order: those of the memories in full, then at most the open one
  std::vector<uint64_t> sigs, open_sig;
  for (unsigned m = 0; m < kNumMems; ++m) {
    if (!r.exp.mems[m].sig_offered) continue;
    if ((full >> m) & 1u) sigs.push_back(signature_of(m, r.exp.mems[m]));
    else if (int(m) == open) open_sig.push_back(signature_of(m, r.exp.mems[m]));
  }
  std::vector<uint64_t> seen_sigs;
  for (const SigTransfer& s : r.sigs)
    if (hit < 0 || (s.value & 31u) != unsigned(hit)) seen_sigs.push_back(s.value);
  const bool sig_count_ok = seen_sigs.size() == sigs.size() ||
                            (seen_sigs.size() == sigs.size() + 1 && !open_sig.empty());
  h.check(sig_count_ok, "%zu signatures taken, model %zu%s", seen_sigs.size(), sigs.size(),
          open_sig.empty() ? "" : " and the open memory's");
  for (size_t i = 0; i < seen_sigs.size(); ++i) {
    const uint64_t want = i < sigs.size() ? sigs[i] : open_sig.empty() ? 0 : open_sig[0];
    h.expect_eq(seen_sigs[i], want, "signature");
  }

  // Stream
  StreamDecoder dec(h.table());
  dec.push(r.nibbles);
  for (const std::string& e : dec.errors()) h.error("decoder: %s", e.c_str());
  h.check(dec.stray_nibbles() == 0, "every nibble inside a group");
  if (act == Action::ABORT || act == Action::CTRL_RESET) {
    h.check(dec.dropped_groups() == 0, "no group cut before the %s", action_name(act));
    std::vector<Group> expect;
    for (const Group& g : r.groups)
      if (((full >> g.mem) & 1u) || int(g.mem) == open) expect.push_back(g);
    compare_groups(h, dec.groups(), expect, open);
  } else {
    h.check(dec.dropped_groups() == 0 && !dec.in_group(), "every group whole");
    std::vector<Group> seen, expect;
    for (const Group& g : dec.groups())
      if (int(g.mem) != hit) seen.push_back(g);
    for (const Group& g : r.groups)
      if (int(g.mem) != hit) expect.push_back(g);
    compare_groups(h, seen, expect, -1);
    if (whole) compare_nibbles(h, r.nibbles, r.stream);
  }
  if (r.plan.cfg.analysis_mode)
    for (unsigned m = 0; m < kNumMems; ++m) {
      if (!((full >> m) & 1u)) continue;
      const std::vector<std::string> bad =
          check_invariants(h.mem(m), m, r.exp.mems[m].fails, dec.groups());
      for (const std::string& s : bad) h.error("invariant: %s", s.c_str());
      h.check(bad.empty(), "memory %u: every failing read in exactly one record", m);
    }

  // Repairs: coverage of every failing cell by the repair the design loaded
  for (unsigned m = 0; m < kNumMems; ++m) {
    if (!((full >> m) & 1u) && !(open_kept && int(m) == open)) continue;
    if (result_of(r, m) == unsigned(Result::REPAIRED) && act != Action::CTRL_RESET &&
        h.check(r.loaded[m], "memory %u repaired with a repair load on the bus", m))
      check_coverage(h, m, r.exp.mems[m], r.load_value[m]);
  }

  // Collar repair registers
  for (unsigned m : h.present()) {
    if (int(m) == hit || (act == Action::COLLAR_RESET && m == d.collar)) continue;
    const Repair seen = h.collar_func_repair(m);
    if ((full >> m) & 1u || !((mask >> m) & 1u) || (open_kept && int(m) == open)) {
      h.check(seen == r.exp.func_repair[m], "collar %u repair %s, model %s", m,
              seen.describe().c_str(), r.exp.func_repair[m].describe().c_str());
    } else if (int(m) == open) {
      // A load cut by the action either happened whole or not at all
      const Repair loaded = r.exp.mems[m].repair_loaded ? r.exp.mems[m].repair : r.func[m];
      h.check(seen == r.func[m] || seen == loaded,
              "collar %u repair %s after the %s, before %s, load %s", m, seen.describe().c_str(),
              action_name(act), r.func[m].describe().c_str(), loaded.describe().c_str());
    } else {
      h.check(seen == r.func[m], "collar %u repair %s, untouched %s", m, seen.describe().c_str(),
              r.func[m].describe().c_str());
    }
  }

  if (whole) {
    check_bounds(h, r, march_c);
    compare_arrays(h, own, full);
    for (unsigned m = 0; m < kNumMems; ++m)
      if (((full >> m) & 1u) && r.exp.mems[m].result == rm::Result::REPAIRED &&
          !(act == Action::COLLAR_RESET && m == d.collar))
        functional_check(h, m, r.exp.mems[m], r.exp.func_repair[m], rng);
  }
}

// One run of a plan, its model and its checks; false when a check failed
bool stress_run(Harness& h, const Plan& plan, Rng& rng, Carry& carry, unsigned round,
                const char* what, RunSeen* seen = nullptr) {
  const unsigned before = h.errors();
  Run r;
  r.plan = plan;
  arm(h, r);
  plan_targets(h, r, rng);
  h.note("round %u %s: %s", round, what, plan_text(h, r.plan).c_str());
  drive(h, r);
  std::vector<std::unique_ptr<MacroModel>> own;
  predict(h, r, own);
  compare(h, r, own, rng, carry, seen);
  if (seen) {
    if (!r.sigs.empty()) seen->sig_offset = r.sigs.back().cycle - r.start;
    if (r.done_cycle) seen->done_offset = r.done_cycle - r.start;
    if (r.abort_id >= 0 && h.apb_result(unsigned(r.abort_id)).done)
      seen->effect_offset = h.apb_result(unsigned(r.abort_id)).end_cycle - r.start;
    for (const StatusMark& x : r.polls) seen->trace[x.cycle - r.start] = x.value;
    for (unsigned m = 0; m < kNumMems; ++m) {
      if (!r.ops_seen[m]) continue;
      seen->last_op[m] = r.last_op[m] - r.start;
      const uint64_t rel = release_of(r, m, r.last_op[m]);
      seen->release[m] = rel ? rel - r.start : 0;
    }
    for (unsigned m = 0; m < kNumMems; ++m) {
      seen->result[m] = result_of(r, m);
      seen->model[m]  = unsigned(r.exp.mems[m].result);
    }
  }
  if (h.errors() != before) {
    std::printf("  round %u %s failed: %s\n", round, what, plan_text(h, r.plan).c_str());
    for (const Inject& f : r.plan.faults)
      std::printf("    memory %u: %s\n", f.mem, f.fault.describe().c_str());
    for (size_t i = before; i < h.messages().size() && i < before + 12; ++i)
      std::printf("    %s\n", h.messages()[i].c_str());
    return false;
  }
  return true;
}

// Rounds of a disturbed run followed by a clean run
// CM_STRESS_ROUNDS sets the rounds of a seed sweep
void stress(Harness& h, uint64_t salt, unsigned rounds) {
  if (const char* e = std::getenv("CM_STRESS_ROUNDS")) rounds = unsigned(std::strtoul(e, nullptr, 0));
  Rng rng(h.seed() ^ salt);
  Carry carry;
  for (unsigned round = 0; round < rounds; ++round) {
    const Plan a = random_plan(h, rng, true);
    if (!stress_run(h, a, rng, carry, round, "first")) return;
    const Plan b = random_plan(h, rng, false);
    if (!stress_run(h, b, rng, carry, round, "clean")) return;
  }
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================
// Random memories, modes, algorithms, repair settings, fault maps, ready rates
// and functional traffic; each round cuts a run with an abort or a reset at a
// random moment, then runs clean against the model
CM_TEST(stress_mixed_a, kTestTable, 20'000'000) { stress(h, 0x51a7e5ull, 1); }
CM_TEST(stress_mixed_b, kTestTable, 20'000'000) { stress(h, 0x8badf00dull, 1); }
CM_TEST(stress_mixed_c, kTestTable, 20'000'000) { stress(h, 0x0ddba11ull, 1); }
CM_TEST(stress_mixed_d, kTestTable, 20'000'000) { stress(h, 0xc0ffee5ull, 1); }
CM_TEST(stress_mixed_e, kTestTable, 20'000'000) { stress(h, 0x5eed5a17ull, 1); }
CM_TEST(stress_mixed_f, kTestTable, 20'000'000) { stress(h, 0xfab1e5ull, 1); }
CM_TEST(stress_mixed_g, kTestTable, 20'000'000) { stress(h, 0x7a11ba5eull, 1); }
CM_TEST(stress_mixed_h, kTestTable, 20'000'000) { stress(h, 0xdecade5ull, 1); }

// =============================================================================
// Reduced cases
// =============================================================================
namespace {

Plan plain_plan(uint32_t mask, bool analysis, const std::vector<Inject>& faults) {
  Plan p;
  p.cfg.mem_en        = mask;
  p.cfg.analysis_mode = analysis;
  p.cfg.repair_en     = true;
  p.cfg.spare_en      = true;
  p.cfg.pause_len     = 100;
  p.alg_name          = "ROM";
  p.faults            = faults;
  p.exp_ready         = always_ready();
  p.sig_ready         = always_ready();
  return p;
}

}  // namespace

// A run that finds bad spare columns, then a fault-free run: START clears
// SPARE, and no memory of the second run runs spare passes
CM_TEST(stress_spare_cleared_by_start, kTestTable, 4'000'000) {
  Rng rng(h.seed() ^ 0x5ba4eull);
  Carry carry;
  const MemCfg& c = h.mem(0);
  // Three failing rows on each spare column overflow its record
  std::vector<Inject> faults = {Inject{0, Fault::stuck(cell_of(c, 40, 3), 1)}};
  for (unsigned k = 0; k < 6; ++k) {
    CellRef x = cell_of(c, 17 + 40 * k, 0);
    x.bit     = c.width + k % 2;
    faults.push_back(Inject{0, Fault::stuck(x, int(k / 2 % 2))});
  }
  if (!stress_run(h, plain_plan(1u << 0, false, faults), rng, carry, 0, "spare columns bad"))
    return;
  h.expect_eq(h.rd(reg::SPARE), 0xc, "SPARE after the first run, both spare columns bad");
  stress_run(h, plain_plan(1u << 0, false, {}), rng, carry, 1, "fault-free");
}

namespace {

// Up(w0) then up(r0): the shortest test that finds a stuck-at-one cell
Plan short_plan(uint32_t mask, const std::vector<Inject>& faults) {
  Plan p = plain_plan(mask, false, faults);
  rm::Algorithm alg;
  alg.elements     = {element(false, {{true, 0}}), element(false, {{false, 0}})};
  p.cfg.use_store  = true;
  p.cfg.ucode      = rm::encode_program(alg);
  p.alg_name       = alg.describe();
  p.poll           = false;
  return p;
}

// Aborts taking effect in every cycle from lo to hi, both included, against
// STATUS in those cycles of the same run without abort. Three runs read
// STATUS back to back from staggered cycles, so that every cycle is read.
// An abort keeps the result of memory mem when STATUS shows it in its
// release phase or past it, or when its signature is taken by that cycle.
void abort_sweep(Harness& h, Rng& rng, Carry& carry, const Plan& p, unsigned mem,
                 uint64_t sig_offset, uint64_t lo, uint64_t hi) {
  std::map<uint64_t, uint32_t> status;
  h.apb_gap(0, 0);
  for (unsigned k = 0; k < 3; ++k) {
    Plan t       = p;
    t.trace_from = lo - 3 + k;
    RunSeen seen;
    const bool ok = stress_run(h, t, rng, carry, k, "STATUS trace", &seen);
    status.insert(seen.trace.begin(), seen.trace.end());
    if (!ok) break;
  }
  h.apb_gap(0, 3);

  unsigned kept = 0, lost = 0;
  for (uint64_t at = lo - 3; at + 3 <= hi; ++at) {
    Plan q           = p;
    q.disturb.action = Action::ABORT;
    q.disturb.moment = Moment::CYCLE;
    q.disturb.offset = at;
    RunSeen seen;
    if (!stress_run(h, q, rng, carry, unsigned(at), "abort in a traced cycle", &seen)) return;
    const uint64_t e = seen.effect_offset;
    const auto it    = status.find(e);
    if (!h.check(it != status.end() && (it->second & reg::ST_BUSY),
                 "memory %u: STATUS busy in the traced cycle %llu", mem, (unsigned long long)e))
      continue;
    const uint32_t st = it->second;
    const bool keep   = reg::st_cur_mem(st) != mem ||
                      reg::st_phase(st) == unsigned(Phase::RELEASE) ||
                      (sig_offset && sig_offset <= e);
    const unsigned want = keep ? seen.model[mem] : 0u;
    h.check(seen.result[mem] == want,
            "memory %u: abort in cycle %llu with STATUS 0x%08x%s, result %u, expected %u", mem,
            (unsigned long long)e, st, sig_offset == e ? " and the signature taken" : "",
            seen.result[mem], want);
    h.note("memory %u: abort in cycle %llu, STATUS 0x%08x, result %u", mem,
           (unsigned long long)e, st, seen.result[mem]);
    kept += keep;
    lost += !keep;
  }
  h.check(kept > 0 && lost > 0, "memory %u: %u aborts keep the result, %u leave it untested",
          mem, kept, lost);
}

}  // namespace

// Aborts from before the signature of the only memory is taken to the end of
// its release, with a stage behind the controller or none
CM_TEST(stress_abort_in_release, kTestTable, 2'000'000) {
  Rng rng(h.seed() ^ 0xab0e7ull);
  Carry carry;
  for (unsigned mem : {0u, 11u}) {
    const MemCfg& c = h.mem(mem);
    const Plan p    = short_plan(1u << mem, {Inject{mem, Fault::stuck(cell_of(c, 40, 3), 1)}});
    RunSeen clean;
    if (!stress_run(h, p, rng, carry, 0, "signature time", &clean)) return;
    if (!h.check(clean.sig_offset > 8 && clean.done_offset > clean.sig_offset + 1,
                 "memory %u offers its signature before done", mem))
      return;
    abort_sweep(h, rng, carry, p, mem, clean.sig_offset, clean.sig_offset - 4,
                clean.done_offset - 1);
  }
}

// Aborts from the last operations of a fault-free memory, which offers no
// signature, into the selection of the next
CM_TEST(stress_abort_release_no_signature, kTestTable, 2'000'000) {
  Rng rng(h.seed() ^ 0x9a55e5ull);
  Carry carry;
  const unsigned first = 0, next = 11;
  const Plan p = short_plan((1u << first) | (1u << next), {});
  RunSeen clean;
  if (!stress_run(h, p, rng, carry, 0, "release time", &clean)) return;
  if (!h.check(clean.release[first] > clean.last_op[first] + 2,
               "memory %u released after its last operation", first))
    return;
  abort_sweep(h, rng, carry, p, first, 0, clean.last_op[first] - 2, clean.release[first] + 2);
}
