// =============================================================================
// cm_test_run.h : model and design runs of the top-level tests
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <cstdlib>
#include <memory>
#include <string>
#include <utility>
#include <sys/stat.h>
#include <vector>

#include "cm_harness.h"
#include "cm_ref_model.h"

namespace cm::test {

// Microcode cases, found from the usual build folders or CM_CASES
inline std::string cases_dir() {
  if (const char* e = std::getenv("CM_CASES")) return e;
  for (const char* p : {"dv/tests/cases", "../dv/tests/cases", "../../dv/tests/cases",
                        "../../../dv/tests/cases"}) {
    struct stat st;
    if (stat(p, &st) == 0 && S_ISDIR(st.st_mode)) return p;
  }
  return "dv/tests/cases";
}

struct Inject {
  unsigned mem;
  Fault    fault;
};

// Macro contents of a run are seeded from the harness seed, the memory and the
// run number, with multipliers and a run count of each test file's own, so
// that adding a run to one file leaves the contents of the others unchanged.
struct RunSeed {
  uint64_t per_seed;
  uint64_t per_mem;
  uint64_t per_run;
  unsigned runs = 0;
};

inline uint32_t ctrl_bits(const ref::RunCfg& c) {
  return (c.analysis_mode ? reg::CTRL_MODE : 0u) | (c.use_store ? reg::CTRL_ALG : 0u) |
         (c.repair_en ? reg::CTRL_REPAIR_EN : 0u) | (c.spare_en ? reg::CTRL_SPARE_EN : 0u);
}

// Run configuration of CTRL bits and a memory mask, the inverse of ctrl_bits
inline ref::RunCfg run_cfg(uint32_t ctrl, uint32_t mask) {
  ref::RunCfg c;
  c.analysis_mode = ctrl & reg::CTRL_MODE;
  c.use_store     = ctrl & reg::CTRL_ALG;
  c.repair_en     = ctrl & reg::CTRL_REPAIR_EN;
  c.spare_en      = ctrl & reg::CTRL_SPARE_EN;
  c.mem_en        = mask;
  c.pause_len     = reg::PAUSE_LEN_RESET;
  return c;
}

// Cycles that the test passes of the enabled memories may take, four times
// their operations, pauses and element turnarounds, before any export stall
inline uint64_t pass_cycle_allowance(const Harness& h, const ref::Algorithm& a,
                                     const ref::RunCfg& cfg) {
  uint64_t n = 0;
  for (unsigned id : h.present()) {
    if (!((cfg.mem_en >> id) & 1u)) continue;
    const MemCfg& c = h.mem(id);
    n += 4ull * c.backgrounds() *
         (uint64_t(a.ops_per_address()) * c.words() + a.pause_elements() * cfg.pause_len +
          8ull * a.elements.size() + 64);
  }
  return n;
}

// =============================================================================
// Model run
// =============================================================================
// Fresh macro contents on both sides and the same faults on both, then the
// model on the configuration. A fault on a memory outside the run is an error,
// is left out, and makes the result false.
inline bool model_run(Harness& h, const ref::RunCfg& cfg, const std::vector<Inject>& faults,
                      RunSeed& seed, ref::RunOutcome& exp) {
  const uint32_t mask = cfg.mem_en & present_mask(h.table());
  std::vector<std::unique_ptr<MacroModel>> own(kNumMems);
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  ++seed.runs;
  for (unsigned id : h.present()) {
    if (!((mask >> id) & 1u)) continue;
    const uint64_t s = h.seed() * seed.per_seed + id * seed.per_mem + seed.runs * seed.per_run;
    h.reseed_macro(id, s);
    own[id]    = std::make_unique<MacroModel>(h.mem(id), s);
    macros[id] = own[id].get();
  }

  bool inside = true;
  for (const Inject& f : faults) {
    if (!h.check(macros[f.mem] != nullptr, "fault on memory %u outside the run", f.mem)) {
      inside = false;
      continue;
    }
    h.macro(f.mem).add_fault(f.fault);
    own[f.mem]->add_fault(f.fault);
  }

  std::array<Repair, kNumMems> func{};
  for (unsigned id : h.present()) func[id] = h.collar_func_repair(id);
  exp = ref::RefModel(h.table()).run(cfg, macros, &func);
  return inside;
}

// Fresh macro contents on the memories of touch, which need not be those of
// the run, the same faults in the testbench and the model, and the model's
// outcome from the collars' present repairs
inline ref::RunOutcome predict_faults(Harness& h, const ref::RunCfg& cfg, uint32_t touch,
                                      const std::vector<std::pair<unsigned, Fault>>& faults,
                                      RunSeed& seed) {
  ++seed.runs;
  std::vector<std::unique_ptr<MacroModel>> own(kNumMems);
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  for (unsigned id : h.present()) {
    if (!((touch >> id) & 1u)) continue;
    const uint64_t s = h.seed() * seed.per_seed + id * seed.per_mem + seed.runs * seed.per_run;
    h.reseed_macro(id, s);
    own[id]    = std::make_unique<MacroModel>(h.mem(id), s);
    macros[id] = own[id].get();
  }
  for (const auto& f : faults) {
    h.macro(f.first).add_fault(f.second);
    if (own[f.first]) own[f.first]->add_fault(f.second);
  }
  std::array<Repair, kNumMems> func{};
  for (unsigned id : h.present()) func[id] = h.collar_func_repair(id);
  ref::RunOutcome out = ref::RefModel(h.table()).run(cfg, macros, &func);
  out.func_repair     = func;
  return out;
}

// Signature port value of the model's offer for a memory
inline uint64_t signature_of(unsigned mem, const ref::MemRun& m) {
  return uint64_t(mem) | (uint64_t(m.sig_status) << 5) | (m.sig_repair.pack() << 7);
}

// =============================================================================
// Design run
// =============================================================================
// The model lets every macro idle for the retention time before its test
inline void load_run(Harness& h, const ref::RunCfg& cfg) {
  h.cycle(unsigned(ref::RunHooks().pre_idle) + 8);
  h.configure(ctrl_bits(cfg), cfg.mem_en, cfg.pause_len);
  if (cfg.use_store) h.load_ucode(std::vector<uint32_t>(cfg.ucode.begin(), cfg.ucode.end()));
  h.clear_logs();
}

// Operations on the controller's side of the bus
inline std::vector<BusOp> controller_ops(const Harness& h) {
  std::vector<BusOp> ops;
  for (const BusOp& b : h.bus_log())
    if (b.where < 0 && b.cmd != Cmd::IDLE) ops.push_back(b);
  return ops;
}

// Memory, command, override, address and write data of one operation
inline bool same_op(const Harness& h, const BusOp& b, unsigned mem, const ref::BusOp& e) {
  const unsigned w = h.mem(mem).width;
  bool same = b.sel.mem_id == mem;
  switch (e.kind) {
    case ref::BusKind::READ:
      same = same && b.cmd == Cmd::READ && b.sel.test_en && b.sel.ovr == unsigned(e.ovr) &&
             b.addr == e.addr;
      break;
    case ref::BusKind::WRITE:
      same = same && b.cmd == Cmd::WRITE && b.sel.test_en && b.sel.ovr == unsigned(e.ovr) &&
             b.addr == e.addr && masked(b.data, w) == e.data;
      break;
    case ref::BusKind::REPAIR:
      same = same && b.cmd == Cmd::REPAIR &&
             (b.data[0] & ((uint64_t{1} << kRepairW) - 1)) == e.data[0];
      break;
  }
  return same;
}

// =============================================================================
// Cells and repair landing
// =============================================================================
inline CellRef cell(const MemCfg& c, uint32_t lrow, uint32_t lcol, unsigned io) {
  return cell_of(c, c.laddr_of(lrow, lcol), io);
}

inline CellRef spare_row_cell(const MemCfg& c, int spare, uint32_t pcol, unsigned bit) {
  CellRef r;
  r.spare_row = spare;
  r.prow      = 0;
  r.pcol      = pcol & (c.cols() - 1);
  r.bit       = bit;
  return r;
}

inline CellRef spare_col_cell(const MemCfg& c, uint32_t lrow, uint32_t lcol, unsigned k) {
  CellRef r = cell(c, lrow, lcol, 0);
  r.bit     = c.width + k;
  return r;
}

// A functional write to row lrow lands where repair r puts it, in a spare row
// and with the IO shifts of r, and reads back through the functional port
inline void check_landing(Harness& h, unsigned mem, uint32_t lrow, const Repair& r,
                          const std::string& what) {
  const MemCfg& c      = h.mem(mem);
  const uint32_t laddr = c.laddr_of(lrow % c.rows(), 0);
  const uint32_t prow  = c.phys_row(c.lrow_of(laddr));
  CellRef base{-1, prow, c.phys_col(c.lcol_of(laddr)), 0};
  if (r.row_en[0] && r.row[0] == prow)
    base.spare_row = 0;
  else if (r.row_en[1] && r.row[1] == prow)
    base.spare_row = 1;
  const Word d = h.rng().word(c.width);
  h.func_write(mem, laddr, d);
  h.cycle(1);
  bool landed = true;
  for (unsigned io = 0; io < c.width; ++io) {
    CellRef x = base;
    x.bit     = io + unsigned(r.io_en[0] && io >= r.io_pos[0]) +
            unsigned(r.io_en[1] && io >= r.io_pos[1]);
    landed &= h.macro(mem).cell(x) == get_bit(d, io);
  }
  h.check(landed, "%s: write to memory %u row %u did not land as %s", what.c_str(), mem, lrow,
          r.describe().c_str());
  const Word back = h.func_read(mem, laddr);
  h.check(back == masked(d, c.width), "%s: memory %u read %s, wrote %s", what.c_str(), mem,
          to_hex(back, c.width).c_str(), to_hex(d, c.width).c_str());
}

}  // namespace cm::test
