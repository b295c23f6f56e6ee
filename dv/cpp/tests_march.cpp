// =============================================================================
// tests_march.cpp : algorithm, fault, latency, microcode and cycle-bound tests
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <sys/stat.h>
#include <vector>

#include "cm_harness.h"
#include "cm_ref_model.h"
#include "cm_test_run.h"

using namespace cm;
using namespace cm::test;
namespace rm = cm::ref;

namespace {

// =============================================================================
// Run helpers
// =============================================================================
struct SelMark {
  uint64_t cycle;
  Sel      sel;
};

struct Outcome {
  rm::RunOutcome        exp;
  uint32_t              status   = 0;
  uint32_t              error    = 0;
  uint32_t              result0  = 0;
  uint32_t              result1  = 0;
  uint32_t              fail_cnt = 0;
  uint32_t              spare    = 0;
  uint32_t              sig0     = 0;
  uint32_t              sig1     = 0;
  uint64_t              start    = 0;
  uint64_t              end      = 0;
  unsigned              selects  = 0;   // test-mode selections in the run
  std::vector<SelMark>  sels;
  std::vector<BusOp>    bus;
  bool                  ran      = false;
};

struct Options {
  bool     compare_spare = false;
  bool     compare_sig   = false;
  uint64_t limit         = 0;
};

bool load_case(Harness& h, const std::string& name, rm::Program& words,
               std::string* expect = nullptr) {
  rm::ProgramFile f;
  std::string err;
  if (!h.check(rm::load_program_file(cases_dir() + "/" + name, f, err), "program file: %s",
               err.c_str()))
    return false;
  words = f.words;
  if (expect) *expect = f.expect;
  return true;
}

rm::RunCfg rom_cfg(uint32_t mask) {
  rm::RunCfg c;
  c.repair_en = false;
  c.spare_en  = false;
  c.mem_en    = mask;
  return c;
}

rm::RunCfg store_cfg(uint32_t mask, const rm::Program& p, uint32_t pause = 100) {
  rm::RunCfg c = rom_cfg(mask);
  c.use_store = true;
  c.ucode     = p;
  c.pause_len = pause;
  return c;
}

uint64_t model_cycles(const Harness& h, const rm::RunCfg& cfg) {
  uint64_t n = 4000;
  const rm::ProgramCheck pc = rm::check_program(cfg.ucode);
  const rm::Algorithm a = cfg.use_store ? pc.algorithm : rm::march_c_minus();
  for (unsigned id : h.present()) {
    if (!((cfg.mem_en >> id) & 1u)) continue;
    const MemCfg& c = h.mem(id);
    const uint64_t per_pass = uint64_t(a.ops_per_address()) * c.words() +
                              uint64_t(a.pause_elements()) * cfg.pause_len +
                              4ull * a.elements.size() + 64;
    n += 4ull * c.backgrounds() * per_pass + 2048;
  }
  return n;
}

RunSeed run_seed{7919, 104729, 15485863};

// The model, then the design on the same configuration, and the results
Outcome march_run(Harness& h, const rm::RunCfg& cfg, const std::vector<Inject>& faults,
                  const Options& opt = Options()) {
  Outcome out;
  if (!model_run(h, cfg, faults, run_seed, out.exp)) return out;
  load_run(h, cfg);
  std::vector<SelMark>* sels = &out.sels;
  h.on_sample = [sels](Harness& x) {
    const Sel s = x.bus_sel();
    if (sels->empty() || sels->back().sel.bits() != s.bits()) sels->push_back(SelMark{x.now(), s});
  };
  const unsigned selects_before = h.test_selects();
  out.start = h.start_measured();
  out.end   = h.wait_run_end(opt.limit ? opt.limit : model_cycles(h, cfg));
  out.ran = out.end != 0;

  out.status   = h.rd(reg::STATUS);
  out.error    = h.rd(reg::ERROR);
  out.result0  = h.rd(reg::RESULT0);
  out.result1  = h.rd(reg::RESULT1);
  out.fail_cnt = h.rd(reg::FAIL_CNT);
  out.spare    = h.rd(reg::SPARE);
  out.sig0     = h.rd(reg::SIG0);
  out.sig1     = h.rd(reg::SIG1);
  h.on_sample = nullptr;
  out.selects = h.test_selects() - selects_before;
  out.bus = controller_ops(h);

  // The selection is back in functional mode when done rises
  for (const SelMark& s : out.sels)
    if (s.cycle >= out.end && s.sel.test_en)
      h.check(false, "selection 0x%02x at cycle %llu, done rose at %llu", s.sel.bits(),
              (unsigned long long)s.cycle, (unsigned long long)out.end);
  if (!out.sels.empty() && out.sels.back().sel.test_en)
    h.check(false, "selection still in test mode after the run");
  return out;
}

// =============================================================================
// Comparisons
// =============================================================================
struct Flat {
  unsigned           mem;
  const rm::BusOp*   op;
};

std::vector<Flat> flatten(const rm::RunOutcome& o) {
  std::vector<Flat> v;
  for (unsigned m = 0; m < kNumMems; ++m)
    for (const rm::BusOp& b : o.mems[m].ops) v.push_back(Flat{m, &b});
  return v;
}

const char* cmd_name(Cmd c) {
  switch (c) {
    case Cmd::IDLE: return "idle";
    case Cmd::READ: return "read";
    case Cmd::WRITE: return "write";
    case Cmd::REPAIR: return "repair";
  }
  return "?";
}

std::string model_op_text(const Harness& h, unsigned mem, const rm::BusOp& b) {
  char buf[256];
  const unsigned w = h.mem(mem).width;
  std::snprintf(buf, sizeof buf, "mem %u ovr %u %s addr 0x%x data %s (run %s pass %u elem %u)",
                mem, unsigned(b.ovr),
                b.kind == rm::BusKind::READ    ? "read"
                : b.kind == rm::BusKind::WRITE ? "write"
                                               : "repair",
                b.addr, to_hex(b.data, b.kind == rm::BusKind::REPAIR ? 48 : w).c_str(),
                rm::run_name(b.op.run), b.op.bkg, b.op.elem);
  return buf;
}

std::string bus_op_text(const Harness& h, const BusOp& b) {
  char buf[256];
  const unsigned mem = b.sel.mem_id;
  const unsigned w   = h.mem(mem).present ? h.mem(mem).width : 64;
  std::snprintf(buf, sizeof buf, "cycle %llu sel te %d mem %u ovr %u %s addr 0x%x data %s",
                (unsigned long long)b.cycle, int(b.sel.test_en), mem, b.sel.ovr, cmd_name(b.cmd),
                b.addr, to_hex(b.data, b.cmd == Cmd::REPAIR ? 48 : w).c_str());
  return buf;
}

// Operations that the read credit may hold (specification 3.2): a failing
// read of a main or spare pass sends a summary to the analyzer queue and, in
// fault-analysis mode, fills the CAM. The hold is allowed after it in its
// element and through the next element of the memory, which covers the reads
// in flight across the boundary and the queue draining. Verify passes send no
// summary, and every other operation keeps the strict bound.
std::vector<bool> credit_holds(const std::vector<Flat>& exp) {
  std::vector<bool> hold(exp.size(), false);
  std::vector<long> elem_of(exp.size(), -1);
  std::vector<size_t> first_fail;
  std::vector<unsigned> elem_mem;
  const rm::BusOp* last = nullptr;
  unsigned last_mem = 0;
  for (size_t i = 0; i < exp.size(); ++i) {
    const rm::BusOp& e = *exp[i].op;
    if (e.kind == rm::BusKind::REPAIR) continue;
    if (!last || exp[i].mem != last_mem || e.op.run != last->op.run ||
        e.op.bkg != last->op.bkg || e.op.elem != last->op.elem) {
      first_fail.push_back(SIZE_MAX);
      elem_mem.push_back(exp[i].mem);
    }
    last     = &e;
    last_mem = exp[i].mem;
    elem_of[i] = long(first_fail.size()) - 1;
    if (e.fail && e.op.run != rm::RunKind::VERIFY)
      first_fail.back() = std::min(first_fail.back(), i);
  }
  for (size_t i = 0; i < exp.size(); ++i) {
    const long x = elem_of[i];
    if (x < 0) continue;
    const bool here = first_fail[size_t(x)] < i;
    const bool before = x > 0 && first_fail[size_t(x - 1)] != SIZE_MAX &&
                        elem_mem[size_t(x - 1)] == elem_mem[size_t(x)];
    hold[i] = here || before;
  }
  return hold;
}

// Every bus operation against the model's sequence in order and content, and
// the idle gaps before it: within the bounds of specification 3.2, or at
// least the programmed pauses where the credit may hold it
bool compare_bus(Harness& h, const Outcome& out) {
  const std::vector<Flat> exp = flatten(out.exp);
  bool ok = h.check(out.bus.size() == exp.size(), "%zu bus operations, model %zu",
                    out.bus.size(), exp.size());
  const std::vector<bool> may_hold = credit_holds(exp);
  unsigned held = 0;

  unsigned reported = 0;
  const size_t n = std::min(out.bus.size(), exp.size());
  for (size_t i = 0; i < n; ++i) {
    const BusOp& b     = out.bus[i];
    const rm::BusOp& e = *exp[i].op;
    const unsigned mem = exp[i].mem;
    if (!same_op(h, b, mem, e)) {
      ok = false;
      if (reported++ < 4)
        h.check(false, "bus operation %zu: seen %s, model %s", i, bus_op_text(h, b).c_str(),
                model_op_text(h, mem, e).c_str());
    }
    if (i > 0 && e.kind != rm::BusKind::REPAIR && !e.op.phase_first &&
        out.bus[i - 1].cmd != Cmd::REPAIR) {
      const uint64_t gap = b.cycle - out.bus[i - 1].cycle - 1;
      const bool long_ok = may_hold[i] && gap > e.op.gap_max;
      held += long_ok;
      if (gap < e.op.gap_min || (gap > e.op.gap_max && !long_ok)) {
        ok = false;
        if (reported++ < 4)
          h.check(false, "bus operation %zu (%s): %llu idle cycles before it, allowed %llu..%llu",
                  i, model_op_text(h, mem, e).c_str(), (unsigned long long)gap,
                  (unsigned long long)e.op.gap_min, (unsigned long long)e.op.gap_max);
      }
    }
  }
  if (reported > 4) h.check(false, "%u bus mismatches in all", reported);
  if (n) h.check(ok, "every bus operation as the model predicts");
  if (held) h.note("%u operations held by the read credit after failing reads", held);
  return ok;
}

// Test-mode macro reads: address and data as the model's macro returned them
bool compare_reads(Harness& h, const Outcome& out) {
  std::vector<const MacroAccess*> seen;
  for (const MacroAccess& a : h.macro_log())
    if (a.test && !a.write) seen.push_back(&a);
  std::vector<std::pair<unsigned, const rm::BusOp*>> exp;
  for (unsigned m = 0; m < kNumMems; ++m)
    for (const rm::BusOp& b : out.exp.mems[m].ops)
      if (b.kind == rm::BusKind::READ) exp.push_back({m, &b});
  bool ok = h.check(seen.size() == exp.size(), "%zu test-mode macro reads, model %zu", seen.size(),
                    exp.size());
  unsigned reported = 0;
  for (size_t i = 0; i < std::min(seen.size(), exp.size()); ++i) {
    const unsigned m = exp[i].first;
    const unsigned w = h.mem(m).width;
    const rm::BusOp& e = *exp[i].second;
    if (seen[i]->mem != m || seen[i]->addr != e.addr || masked(seen[i]->data, w) != e.rdata) {
      ok = false;
      if (reported++ < 3)
        h.check(false, "macro read %zu: memory %u address 0x%x data %s, model memory %u address 0x%x data %s",
                i, seen[i]->mem, seen[i]->addr, to_hex(seen[i]->data, w).c_str(), m, e.addr,
                to_hex(e.rdata, w).c_str());
    }
  }
  return ok;
}

// One idle bus cycle on either side of every selection change
void check_selection_guard(Harness& h, const Outcome& out) {
  unsigned bad = 0;
  size_t k = 0;
  for (size_t i = 1; i < out.sels.size(); ++i) {
    const uint64_t t = out.sels[i].cycle;
    while (k < out.bus.size() && out.bus[k].cycle + 1 < t) ++k;
    for (size_t j = k; j < out.bus.size() && out.bus[j].cycle <= t; ++j)
      if (out.bus[j].cycle + 1 >= t) {
        if (bad++ < 3)
          h.check(false, "selection 0x%02x -> 0x%02x at cycle %llu with a %s in cycle %llu",
                  out.sels[i - 1].sel.bits(), out.sels[i].sel.bits(), (unsigned long long)t,
                  cmd_name(out.bus[j].cmd), (unsigned long long)out.bus[j].cycle);
      }
  }
  h.check(bad == 0, "idle bus cycle on both sides of %zu selection changes", out.sels.size());
}

void check_registers(Harness& h, const Outcome& out, const Options& opt) {
  const rm::RunOutcome& e = out.exp;
  h.check(out.ran, "run ended");
  h.expect_eq(out.error, e.error, "ERROR");
  h.check((out.status & reg::ST_DONE) && !(out.status & reg::ST_BUSY) &&
              !(out.status & reg::ST_ABORTED),
          "STATUS 0x%08x: done, not busy, not aborted", out.status);
  h.check(bool(out.status & reg::ST_GO) == e.go, "GO %d, model %d",
          int(bool(out.status & reg::ST_GO)), int(e.go));
  h.check(h.go_pin() == e.go, "go pin %d, model %d", int(h.go_pin()), int(e.go));
  h.expect_eq(out.result0, e.result_reg(0), "RESULT0");
  h.expect_eq(out.result1, e.result_reg(1), "RESULT1");
  h.expect_eq(out.fail_cnt, e.fail_cnt, "FAIL_CNT");
  if (opt.compare_spare) h.expect_eq(out.spare, e.spare_bits, "SPARE");
  if (opt.compare_sig) {
    // Last signature offered in the run
    int last = -1;
    for (unsigned m = 0; m < kNumMems; ++m)
      if (e.mems[m].sig_offered) last = int(m);
    uint64_t sig = 0;
    if (last >= 0) {
      const rm::MemRun& r = e.mems[unsigned(last)];
      sig = uint64_t(last) | (uint64_t(unsigned(r.sig_status)) << 5) |
            (r.sig_repair.pack() << 7);
    }
    h.expect_eq(out.sig0, uint32_t(sig), "SIG0");
    h.expect_eq(out.sig1, uint32_t(sig >> 32), "SIG1");
  }
  unsigned tested = 0;
  for (unsigned m = 0; m < kNumMems; ++m) tested += e.mems[m].tested;
  h.check(out.selects == tested, "%u test-mode selections, %u memories tested", out.selects,
          tested);
}

// Everything the model predicts
bool compare_all(Harness& h, const Outcome& out, const Options& opt = Options()) {
  const unsigned before = h.errors();
  check_registers(h, out, opt);
  compare_bus(h, out);
  compare_reads(h, out);
  check_selection_guard(h, out);
  return h.errors() == before;
}

// =============================================================================
// Cycle bounds
// =============================================================================
struct Bounds {
  unsigned mem = 0;
  uint64_t max_pass = 0;
  uint64_t mem_cycles = 0;
  bool     ok = false;
};

// Pass lengths from the first access of each pass to the first access of the
// next, and the memory from its first access to the release of its selection
std::vector<Bounds> measure_bounds(Harness& h, const Outcome& out) {
  std::vector<Bounds> v;
  const std::vector<Flat> exp = flatten(out.exp);
  if (exp.size() != out.bus.size()) return v;
  for (unsigned m = 0; m < kNumMems; ++m) {
    const rm::MemRun& r = out.exp.mems[m];
    if (!r.tested || r.ops.empty()) continue;
    Bounds b;
    b.mem = m;
    std::vector<uint64_t> pass_start;
    uint64_t first = 0, last = 0;
    bool any = false;
    for (size_t i = 0; i < exp.size(); ++i) {
      if (exp[i].mem != m) continue;
      const rm::SeqOp& s = exp[i].op->op;
      if (!any) first = out.bus[i].cycle;
      any  = true;
      last = out.bus[i].cycle;
      if (s.first && s.elem == 0 && s.run == rm::RunKind::MAIN) pass_start.push_back(out.bus[i].cycle);
    }
    for (size_t p = 1; p < pass_start.size(); ++p)
      b.max_pass = std::max(b.max_pass, pass_start[p] - pass_start[p - 1]);
    uint64_t release = 0;
    for (const SelMark& s : out.sels)
      if (s.cycle > last && (!s.sel.test_en || s.sel.mem_id != m)) {
        release = s.cycle;
        break;
      }
    b.mem_cycles = release ? release - first : ~0ull;
    const MemCfg& c = h.mem(m);
    b.ok = b.max_pass <= rm::march_pass_bound(c) && b.mem_cycles <= rm::march_memory_bound(c);
    v.push_back(b);
  }
  return v;
}

void print_bounds(Harness& h, const std::vector<Bounds>& v) {
  std::printf("    %-4s %-14s %6s %4s %2s %10s %10s %10s %10s\n", "mem", "name", "N", "W", "B",
              "max pass", "10N+24", "memory", "B(10N+24)");
  for (const Bounds& b : v) {
    const MemCfg& c = h.mem(b.mem);
    std::printf("    %-4u %-14s %6u %4u %2u %10llu %10llu %10llu %10llu %s\n", b.mem,
                c.name.c_str(), c.words(), c.width, c.backgrounds(),
                (unsigned long long)b.max_pass, (unsigned long long)rm::march_pass_bound(c),
                (unsigned long long)b.mem_cycles, (unsigned long long)rm::march_memory_bound(c),
                b.ok ? "" : "OVER");
  }
}

// Memory failing with repair enabled: passes and analysis within
// 3B(10N + 24) + B(40 x 2^C + 24) + 512 cycles; the signature wait is added
// from the cycles the signature port was valid
void check_repair_bound(Harness& h, const Outcome& out, unsigned mem) {
  uint64_t first = 0, last = 0;
  bool any = false;
  const std::vector<Flat> exp = flatten(out.exp);
  for (size_t i = 0; i < std::min(exp.size(), out.bus.size()); ++i)
    if (out.bus[i].sel.mem_id == mem) {
      if (!any) first = out.bus[i].cycle;
      any  = true;
      last = out.bus[i].cycle;
    }
  if (!h.check(any, "memory %u accessed", mem)) return;
  uint64_t release = 0;
  for (const SelMark& s : out.sels)
    if (s.cycle > last && (!s.sel.test_en || s.sel.mem_id != mem)) {
      release = s.cycle;
      break;
    }
  const MemCfg& c = h.mem(mem);
  const uint64_t bound = rm::march_repair_bound(c) + h.sig_valid_cycles();
  h.check(release && release - first <= bound,
          "memory %u failing with repair: %llu cycles from first access to release, bound %llu",
          mem, (unsigned long long)(release ? release - first : 0), (unsigned long long)bound);
}

void check_bounds(Harness& h, const Outcome& out, bool print) {
  const std::vector<Bounds> v = measure_bounds(h, out);
  if (!h.check(!v.empty(), "cycle bounds measured")) return;
  if (print) print_bounds(h, v);
  for (const Bounds& b : v) {
    const MemCfg& c = h.mem(b.mem);
    h.check(b.max_pass <= rm::march_pass_bound(c), "memory %u: pass of %llu cycles, bound %llu",
            b.mem, (unsigned long long)b.max_pass, (unsigned long long)rm::march_pass_bound(c));
    h.check(b.mem_cycles <= rm::march_memory_bound(c),
            "memory %u: %llu cycles from first access to release, bound %llu", b.mem,
            (unsigned long long)b.mem_cycles, (unsigned long long)rm::march_memory_bound(c));
  }
}

// =============================================================================
// Faults
// =============================================================================
// A fault alone on one memory with March C-: the model's detection against
// March theory, then the design against the model
void fault_alone(Harness& h, unsigned mem, const Fault& f, int theory_detects) {
  rm::RunCfg cfg = rom_cfg(1u << mem);
  const Outcome out = march_run(h, cfg, {Inject{mem, f}});
  const bool detected = out.exp.mems[mem].main_fails > 0;
  h.note("%s on memory %u: model %s, %zu failing reads", f.describe().c_str(), mem,
         detected ? "detects" : "passes", out.exp.mems[mem].fails.size());
  if (theory_detects >= 0)
    h.check(detected == bool(theory_detects), "March C- theory: %s %s", f.describe().c_str(),
            theory_detects ? "detected" : "not detected");
  compare_all(h, out);
}

// =============================================================================
// Fault-free March C-
// =============================================================================
CM_TEST(march_rom_test_table_small, kTestTable, 1'500'000) {
  const rm::RunCfg cfg = rom_cfg((1u << 0) | (1u << 2) | (1u << 11));
  const Outcome out = march_run(h, cfg, {});
  compare_all(h, out);
  check_bounds(h, out, h.verbose);
}

CM_TEST(march_rom_test_table_large, kTestTable, 3'000'000) {
  const rm::RunCfg cfg = rom_cfg((1u << 6) | (1u << 19) | (1u << 31));
  const Outcome out = march_run(h, cfg, {});
  compare_all(h, out);
  check_bounds(h, out, h.verbose);
}

CM_TEST(march_rom_chip_sample, kChipTable, 3'000'000) {
  const rm::RunCfg cfg = rom_cfg((1u << 1) | (1u << 3) | (1u << 22) | (1u << 23) | (1u << 24) |
                                 (1u << 27));
  const Outcome out = march_run(h, cfg, {});
  compare_all(h, out);
  check_bounds(h, out, h.verbose);
}

// Bounds of specification section 3.2 at N = 256 and 16K, W = 8 and 256
CM_TEST(march_cycle_bounds, kChipTable, 3'000'000) {
  const rm::RunCfg cfg = rom_cfg((1u << 0) | (1u << 10) | (1u << 16));
  const Outcome out = march_run(h, cfg, {});
  compare_all(h, out);
  check_bounds(h, out, true);
}

CM_TEST(march_cycle_bounds_test_table, kTestTable, 1'500'000) {
  const rm::RunCfg cfg = rom_cfg((1u << 0) | (1u << 19));
  const Outcome out = march_run(h, cfg, {});
  compare_all(h, out);
  check_bounds(h, out, true);
}

// =============================================================================
// Fault types, alone, by March C- theory and the model
// =============================================================================
CM_TEST(fault_sa0, kTestTable, 400'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::stuck(cell(c, 77, 1, 30), 0), 1);
}

CM_TEST(fault_sa1, kTestTable, 400'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::stuck(cell(c, 3, 0, 0), 1), 1);
}

CM_TEST(fault_tf_up, kTestTable, 400'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::transition(cell(c, 200, 1, 17), true), 1);
}

CM_TEST(fault_tf_down, kTestTable, 400'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::transition(cell(c, 128, 0, 35), false), 1);
}

// March C- does not guarantee stuck-open detection: the model decides
CM_TEST(fault_sof, kTestTable, 400'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::stuck_open(cell(c, 19, 1, 4)), -1);
}

CM_TEST(fault_af_also, kTestTable, 400'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::decoder(cell(c, 10, 0, 0), cell(c, 99, 1, 0), false), 1);
}

CM_TEST(fault_af_map, kTestTable, 400'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::decoder(cell(c, 150, 1, 0), cell(c, 12, 0, 0), true), 1);
}

CM_TEST(fault_cf_in, kTestTable, 800'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::inversion(cell(c, 40, 0, 7), true, cell(c, 41, 1, 9)), 1);
  fault_alone(h, 2, Fault::inversion(cell(c, 90, 1, 2), false, cell(c, 5, 0, 2)), 1);
}

CM_TEST(fault_cf_id, kTestTable, 1'600'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::idempotent(cell(c, 60, 0, 3), true, cell(c, 61, 0, 3), 0), 1);
  fault_alone(h, 2, Fault::idempotent(cell(c, 60, 0, 3), false, cell(c, 61, 0, 3), 1), 1);
  fault_alone(h, 2, Fault::idempotent(cell(c, 61, 1, 3), true, cell(c, 20, 0, 8), 1), 1);
  fault_alone(h, 2, Fault::idempotent(cell(c, 61, 1, 3), false, cell(c, 20, 0, 8), 0), 1);
}

CM_TEST(fault_cf_st, kTestTable, 1'600'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::state(cell(c, 33, 0, 12), 1, cell(c, 34, 0, 12), 0), 1);
  fault_alone(h, 2, Fault::state(cell(c, 33, 0, 12), 0, cell(c, 34, 0, 12), 1), 1);
  fault_alone(h, 2, Fault::state(cell(c, 34, 1, 1), 1, cell(c, 2, 1, 22), 1), 1);
  fault_alone(h, 2, Fault::state(cell(c, 34, 1, 1), 0, cell(c, 2, 1, 22), 0), 1);
}

// Without a pause no run of 64 idle cycles occurs: March C- misses retention
CM_TEST(fault_drf_no_pause, kTestTable, 400'000) {
  const MemCfg& c = h.mem(2);
  fault_alone(h, 2, Fault::retention(cell(c, 101, 1, 6), 0), 0);
}

CM_TEST(fault_intra_word_coupling, kTestTable, 800'000) {
  const MemCfg& c = h.mem(0);
  fault_alone(h, 0, Fault::inversion(cell(c, 17, 0, 1), true, cell(c, 17, 0, 6)), -1);
  fault_alone(h, 0, Fault::state(cell(c, 200, 0, 7), 1, cell(c, 200, 0, 0), 0), -1);
}

// Faults at the first and last address, reached by up and down elements
CM_TEST(fault_first_last_address, kTestTable, 3'000'000) {
  for (unsigned mem : {0u, 2u}) {
    const MemCfg& c = h.mem(mem);
    const uint32_t last = c.words() - 1;
    const std::vector<Inject> faults = {
        Inject{mem, Fault::stuck(cell_of(c, 0, 0), 1)},
        Inject{mem, Fault::stuck(cell_of(c, last, c.width - 1), 0)},
        Inject{mem, Fault::transition(cell_of(c, 0, c.width - 1), false)},
        Inject{mem, Fault::transition(cell_of(c, last, 0), true)},
        Inject{mem, Fault::inversion(cell_of(c, 0, 3), true, cell_of(c, last, 3))},
        Inject{mem, Fault::idempotent(cell_of(c, last, 4), false, cell_of(c, 0, 4), 1)}};
    const rm::RunCfg rom = rom_cfg(1u << mem);
    const Outcome a = march_run(h, rom, faults);
    h.check(a.exp.mems[mem].result == rm::Result::FAIL, "model detects the faults");
    compare_all(h, a);

    for (const char* f : {"march_c_minus_fast_row.uc", "order_step_mix.uc"}) {
      rm::Program p;
      if (!load_case(h, f, p)) continue;
      const rm::RunCfg st = store_cfg(1u << mem, p);
      const Outcome b = march_run(h, st, faults);
      compare_all(h, b);
    }
  }
}

// =============================================================================
// Spare rows and columns
// =============================================================================
// Every spare cell is read in spare pass A or B: each spare fault alone adds
// failing spare reads in the model, and the design matches the model
CM_TEST(march_spare_cells, kTestTable, 6'000'000) {
  const unsigned mem = 2;
  const MemCfg& c = h.mem(mem);
  const unsigned w = c.width;
  const Inject trigger{mem, Fault::stuck(cell(c, 100, 0, 9), 1)};
  const std::vector<Inject> spare_faults = {
      Inject{mem, Fault::stuck(spare_row_cell(c, 0, 1, 5), 1)},
      Inject{mem, Fault::stuck(spare_row_cell(c, 1, 0, w - 1), 0)},
      Inject{mem, Fault::stuck(spare_row_cell(c, 0, 0, w - 2), 1)},
      Inject{mem, Fault::transition(spare_row_cell(c, 1, 1, 0), true)},
      Inject{mem, Fault::stuck(spare_col_cell(c, 1, 0, 0), 1)},
      Inject{mem, Fault::stuck(spare_col_cell(c, 57, 1, 1), 0)},
      Inject{mem, Fault::transition(spare_col_cell(c, 3, 1, 1), false)},
      Inject{mem, Fault::stuck(spare_row_cell(c, 1, 1, w + 1), 1)}};

  rm::RunCfg cfg = rom_cfg(1u << mem);
  cfg.spare_en = true;
  const Outcome base = march_run(h, cfg, {trigger});
  compare_all(h, base);
  h.check(base.exp.mems[mem].spare_run, "spare passes run after a failing main read");
  const uint64_t base_spare = base.exp.mems[mem].spare_fails;

  for (const Inject& sf : spare_faults) {
    const Outcome out = march_run(h, cfg, {trigger, sf});
    h.check(out.exp.mems[mem].spare_fails > base_spare,
            "%s: model sees it in the spare passes (%llu failing spare reads, %llu without)",
            sf.fault.describe().c_str(), (unsigned long long)out.exp.mems[mem].spare_fails,
            (unsigned long long)base_spare);
    h.check(out.exp.mems[mem].main_fails == base.exp.mems[mem].main_fails,
            "%s: not seen in the main passes", sf.fault.describe().c_str());
    compare_all(h, out);
  }
}

// SPARE names the spares with more than two failing positions
CM_TEST(march_spare_register, kTestTable, 2'000'000) {
  const unsigned mem = 0;
  const MemCfg& c = h.mem(mem);
  std::vector<Inject> faults = {Inject{mem, Fault::stuck(cell(c, 50, 0, 2), 1)}};
  for (unsigned b : {0u, 2u, 4u}) faults.push_back(Inject{mem, Fault::stuck(spare_row_cell(c, 1, 0, b), 1)});
  for (unsigned r : {9u, 70u, 130u}) faults.push_back(Inject{mem, Fault::stuck(spare_col_cell(c, r, 0, 0), 0)});
  rm::RunCfg cfg = rom_cfg(1u << mem);
  cfg.spare_en = true;
  Options opt;
  opt.compare_spare = true;
  const Outcome out = march_run(h, cfg, faults, opt);
  h.expect_eq(out.exp.spare_bits, 0x2u | 0x4u, "model SPARE (spare row 1, spare column 0)");
  compare_all(h, out, opt);
}

// =============================================================================
// Latency, back-to-back reads and bus stages
// =============================================================================
void latency_test(Harness& h, std::vector<unsigned> mems) {
  uint32_t mask = 0;
  std::vector<Inject> faults;
  for (unsigned m : mems) {
    mask |= 1u << m;
    const MemCfg& c = h.mem(m);
    faults.push_back(Inject{m, Fault::stuck(cell_of(c, 5, 1), 0)});
    faults.push_back(Inject{m, Fault::stuck(cell_of(c, 6, c.width - 1), 1)});
    faults.push_back(Inject{m, Fault::transition(cell_of(c, c.words() / 2, 2), true)});
  }
  const rm::RunCfg rom = rom_cfg(mask);
  const Outcome a = march_run(h, rom, faults);
  compare_all(h, a);

  rm::Program p;
  if (load_case(h, "double_read.uc", p)) {
    const rm::RunCfg st = store_cfg(mask, p);
    const Outcome b = march_run(h, st, faults);
    compare_all(h, b);
    unsigned back_to_back = 0;
    for (size_t i = 1; i < b.bus.size(); ++i)
      back_to_back += b.bus[i].cmd == Cmd::READ && b.bus[i - 1].cmd == Cmd::READ &&
                      b.bus[i].addr == b.bus[i - 1].addr && b.bus[i].cycle == b.bus[i - 1].cycle + 1;
    h.check(back_to_back > 0, "back-to-back reads of one address seen (%u)", back_to_back);
  }
}

CM_TEST(march_latency_1, kTestTable, 2'000'000) { latency_test(h, {0, 11}); }
CM_TEST(march_latency_2, kTestTable, 2'000'000) { latency_test(h, {2, 19}); }
CM_TEST(march_latency_3, kTestTable, 4'000'000) { latency_test(h, {6, 31}); }

// Memories behind bus stages, with and without request registers
CM_TEST(march_stage, kChipTable, 3'000'000) {
  std::vector<Inject> faults;
  uint32_t mask = 0;
  for (unsigned m : {23u, 27u, 22u}) {
    const MemCfg& c = h.mem(m);
    mask |= 1u << m;
    faults.push_back(Inject{m, Fault::stuck(cell_of(c, 0, 0), 1)});
    faults.push_back(Inject{m, Fault::transition(cell_of(c, c.words() - 1, c.width - 1), false)});
  }
  const rm::RunCfg cfg = rom_cfg(mask);
  const Outcome out = march_run(h, cfg, faults);
  compare_all(h, out);
}

// =============================================================================
// Microcode
// =============================================================================
void program_run(Harness& h, const char* file, uint32_t mask, uint32_t pause,
                 const std::vector<Inject>& faults) {
  rm::Program p;
  std::string expect;
  if (!load_case(h, file, p, &expect)) return;
  const rm::RunCfg cfg = store_cfg(mask, p, pause);
  const Outcome out = march_run(h, cfg, faults);
  h.check(rm::error_name(out.exp.error) == expect, "%s: model %s, file expects %s", file,
          rm::error_name(out.exp.error), expect.c_str());
  compare_all(h, out);
}

CM_TEST(ucode_march_c_minus, kTestTable, 1'500'000) {
  const MemCfg& c = h.mem(2);
  program_run(h, "march_c_minus.uc", (1u << 0) | (1u << 2), 100,
              {Inject{2, Fault::stuck(cell(c, 9, 1, 3), 1)}});
}

CM_TEST(ucode_order_step, kTestTable, 3'000'000) {
  const MemCfg& c0 = h.mem(0);
  const MemCfg& c2 = h.mem(2);
  const std::vector<Inject> faults = {
      Inject{0, Fault::transition(cell(c0, 30, 0, 5), false)},
      Inject{2, Fault::inversion(cell(c2, 70, 0, 1), true, cell(c2, 3, 1, 1))}};
  program_run(h, "march_c_minus_fast_row.uc", (1u << 0) | (1u << 2), 100, faults);
  program_run(h, "order_step_mix.uc", (1u << 0) | (1u << 2), 100, faults);
}

CM_TEST(ucode_double_read, kTestTable, 1'000'000) {
  const MemCfg& c = h.mem(11);
  program_run(h, "double_read.uc", 1u << 11, 100,
              {Inject{11, Fault::stuck(cell(c, 12, 5, 100), 1)},
               Inject{11, Fault::stuck_open(cell(c, 40, 2, 7))}});
}

// Retention fault: caught only with a pause of 64 cycles or more
CM_TEST(ucode_pause_retention, kTestTable, 3'000'000) {
  const MemCfg& c = h.mem(0);
  const std::vector<Inject> faults = {Inject{0, Fault::retention(cell(c, 44, 0, 3), 0)}};
  rm::Program p;
  if (!load_case(h, "retention_pause.uc", p)) return;
  for (uint32_t pause : {300u, 40u}) {
    const rm::RunCfg cfg = store_cfg(1u << 0, p, pause);
    const Outcome out = march_run(h, cfg, faults);
    const bool detected = out.exp.mems[0].main_fails > 0;
    h.check(detected == (pause >= 64), "pause %u: model %s the retention fault", pause,
            detected ? "detects" : "misses");
    compare_all(h, out);
  }
}

CM_TEST(ucode_pause_first_last, kTestTable, 1'000'000) {
  const MemCfg& c = h.mem(0);
  program_run(h, "pause_first_last.uc", 1u << 0, 90,
              {Inject{0, Fault::retention(cell(c, 255, 0, 7), 1)}});
}

CM_TEST(ucode_largest_program, kTestTable, 3'000'000) {
  const MemCfg& c = h.mem(2);
  program_run(h, "largest_program.uc", (1u << 0) | (1u << 2), 100,
              {Inject{2, Fault::stuck(cell(c, 255, 1, 35), 0)}});
}

CM_TEST(ucode_elem_8_ops, kTestTable, 1'000'000) {
  program_run(h, "elem_8_ops.uc", 1u << 0, 100, {});
}

CM_TEST(ucode_only_end, kTestTable, 200'000) {
  program_run(h, "only_end.uc", (1u << 0) | (1u << 2), 100, {});
  program_run(h, "only_pause.uc", 1u << 0, 120, {});
  program_run(h, "after_end_ignored.uc", 1u << 0, 100, {});
}

CM_TEST(ucode_many_pauses, kTestTable, 1'000'000) {
  program_run(h, "many_elements.uc", 1u << 0, 5, {});
}

CM_TEST(ucode_fault_analysis, kTestTable, 2'000'000) {
  const MemCfg& c = h.mem(2);
  const std::vector<Inject> faults = {
      Inject{2, Fault::retention(cell(c, 300, 1, 20), 1)},
      Inject{2, Fault::stuck_open(cell(c, 17, 0, 11))},
      Inject{2, Fault::transition(cell(c, 2, 1, 0), true)}};
  program_run(h, "fault_analysis.uc", 1u << 2, 200, faults);
  rm::Program p;
  if (load_case(h, "fault_analysis.uc", p)) {
    const rm::ProgramCheck pc = rm::check_program(p);
    h.check(pc.algorithm.describe() == rm::fault_analysis_algorithm().describe(),
            "fault_analysis.uc is the algorithm of section 9: %s", pc.algorithm.describe().c_str());
  }
}

// Each malformed program: its cause, done, no go, no memory selected
CM_TEST(ucode_malformed, kTestTable, 400'000) {
  const char* files[] = {"bad_no_end.uc",     "bad_no_end_full_elem.uc", "bad_read_first.uc",
                         "bad_empty_elem.uc", "bad_empty_elem_end.uc",   "bad_long_elem.uc",
                         "bad_elem_9_ops.uc", "bad_pause_in_elem.uc",    "bad_first_fault.uc"};
  for (const char* f : files) {
    rm::Program p;
    std::string expect;
    if (!load_case(h, f, p, &expect)) continue;
    const rm::RunCfg cfg = store_cfg(present_mask(h.table()), p);
    const Outcome out = march_run(h, cfg, {}, Options{false, false, 400});
    h.check(rm::error_name(out.exp.error) == expect, "%s: model %s, file %s", f,
            rm::error_name(out.exp.error), expect.c_str());
    h.expect_eq(out.error, out.exp.error, f);
    h.check(out.bus.empty() && out.selects == 0, "%s: no memory selected", f);
    h.check((out.status & reg::ST_DONE) && !(out.status & reg::ST_GO) && !(out.status & reg::ST_BUSY),
            "%s: STATUS 0x%08x", f, out.status);
    h.check(out.result0 == 0 && out.result1 == 0, "%s: every memory untested", f);
    h.check(out.end - out.start <= 64 + 16, "%s: check took %llu cycles", f,
            (unsigned long long)(out.end - out.start));
  }
}

// =============================================================================
// Random fault maps
// =============================================================================
Fault random_fault(Rng& r, const MemCfg& c) {
  auto any_cell = [&](bool spare_ok) {
    CellRef x = cell_of(c, r.below(c.words()), r.below(c.width));
    if (spare_ok && r.chance(15)) x.bit = c.width + r.below(2);
    if (spare_ok && r.chance(10)) {
      x.spare_row = int(r.below(2));
      x.bit       = r.below(c.width + 2);
    }
    return x;
  };
  switch (r.below(10)) {
    case 0: return Fault::stuck(any_cell(true), 0);
    case 1: return Fault::stuck(any_cell(true), 1);
    case 2: return Fault::transition(any_cell(true), true);
    case 3: return Fault::transition(any_cell(true), false);
    case 4: return Fault::stuck_open(any_cell(false));
    case 5: return Fault::decoder(any_cell(false), any_cell(false), r.chance(50));
    case 6: return Fault::inversion(any_cell(false), r.chance(50), any_cell(false));
    case 7: return Fault::idempotent(any_cell(false), r.chance(50), any_cell(false), int(r.below(2)));
    case 8: return Fault::state(any_cell(false), int(r.below(2)), any_cell(false), int(r.below(2)));
    default: return Fault::retention(any_cell(true), int(r.below(2)));
  }
}

CM_TEST(fault_random_maps, kTestTable, 12'000'000) {
  Rng r(0xfa017ull);
  const char* programs[] = {nullptr, "order_step_mix.uc", "double_read.uc", "fault_analysis.uc",
                            "retention_pause.uc"};
  for (unsigned round = 0; round < 8; ++round) {
    const unsigned mems[] = {0u, 2u, 11u};
    uint32_t mask = 0;
    std::vector<Inject> faults;
    for (unsigned m : mems) {
      if (r.chance(30)) continue;
      mask |= 1u << m;
      const unsigned n = r.below(6);
      for (unsigned k = 0; k < n; ++k) faults.push_back(Inject{m, random_fault(r, h.mem(m))});
    }
    if (!mask) mask = 1u;
    const char* prog = programs[r.below(5)];
    rm::RunCfg cfg = rom_cfg(mask);
    if (prog) {
      rm::Program p;
      if (!load_case(h, prog, p)) continue;
      cfg = store_cfg(mask, p, 64 + r.below(200));
    }
    cfg.spare_en      = r.chance(50);
    cfg.analysis_mode = r.chance(30);
    h.note("round %u: mask 0x%x, %zu faults, %s, spare %d", round, mask, faults.size(),
           prog ? prog : "ROM", int(cfg.spare_en));
    const Outcome out = march_run(h, cfg, faults);
    if (!compare_all(h, out)) {
      for (const Inject& f : faults)
        h.note("  memory %u: %s", f.mem, f.fault.describe().c_str());
      break;
    }
  }
}

// =============================================================================
// Repair
// =============================================================================
// One stuck cell with repair enabled: repaired through a spare, verified,
// signature offered
CM_TEST(repair_single_cell, kTestTable, 2'000'000) {
  const MemCfg& c = h.mem(0);
  rm::RunCfg cfg = rom_cfg(1u << 0);
  cfg.repair_en = true;
  Options opt;
  opt.compare_spare = true;
  opt.compare_sig   = true;
  const Outcome out = march_run(h, cfg, {Inject{0, Fault::stuck(cell(c, 33, 0, 4), 1)}}, opt);
  h.check(out.exp.mems[0].result == rm::Result::REPAIRED, "model repairs a single cell");
  compare_all(h, out, opt);
  const rm::MemRun& m = out.exp.mems[0];
  const std::vector<rm::Cell> cells = {rm::Cell{c.phys_row(33), 4}};
  h.check(rm::repair_covers(c, m.repair, cells, {}, {}), "model repair covers the cell");
  h.check(h.collar_func_repair(0).same_effect(m.repair), "collar holds the model repair: %s",
          h.collar_func_repair(0).describe().c_str());
  check_repair_bound(h, out, 0);
}

// A failing column with more faults than the spares cover, plus two more
// failing columns: unrepairable
CM_TEST(repair_unrepairable_columns, kTestTable, 2'000'000) {
  const MemCfg& c = h.mem(0);
  std::vector<Inject> faults;
  for (unsigned io : {1u, 4u, 6u})
    for (unsigned r : {10u, 90u, 170u, 250u}) faults.push_back(Inject{0, Fault::stuck(cell(c, r, 0, io), 1)});
  rm::RunCfg cfg = rom_cfg(1u << 0);
  cfg.repair_en = true;
  Options opt;
  opt.compare_spare = true;
  opt.compare_sig   = true;
  const Outcome out = march_run(h, cfg, faults, opt);
  h.check(out.exp.mems[0].result == rm::Result::FAIL && !out.exp.mems[0].repair_loaded,
          "model reports the memory unrepairable");
  compare_all(h, out, opt);
  check_repair_bound(h, out, 0);
}

// Bad wordline and bad bitline together
CM_TEST(repair_wordline_bitline, kTestTable, 2'000'000) {
  const MemCfg& c = h.mem(2);
  std::vector<Inject> faults;
  for (unsigned io = 0; io < c.width; io += 5) faults.push_back(Inject{2, Fault::stuck(cell(c, 77, 1, io), 1)});
  for (unsigned r : {3u, 60u, 130u, 201u}) faults.push_back(Inject{2, Fault::stuck(cell(c, r, 0, 12), 0)});
  rm::RunCfg cfg = rom_cfg(1u << 2);
  cfg.repair_en = true;
  Options opt;
  opt.compare_spare = true;
  opt.compare_sig   = true;
  const Outcome out = march_run(h, cfg, faults, opt);
  h.check(out.exp.mems[2].result == rm::Result::REPAIRED, "model repairs a wordline and a bitline");
  compare_all(h, out, opt);
  check_repair_bound(h, out, 2);
}

// =============================================================================
// Program check ahead of the mask, and unused argument bits
// =============================================================================
// A malformed program with an empty memory mask reports its program fault
// alone, and a legal one with the same mask reports NO_MEMORY
CM_TEST(ucode_malformed_empty_mask, kTestTable, 200'000) {
  const char* files[] = {"bad_no_end.uc", "bad_read_first.uc", "bad_empty_elem.uc",
                         "bad_long_elem.uc", "bad_pause_in_elem.uc", "only_end.uc"};
  for (const char* f : files) {
    rm::Program p;
    std::string expect;
    if (!load_case(h, f, p, &expect)) continue;
    const rm::RunCfg cfg = store_cfg(0, p);
    const Outcome out = march_run(h, cfg, {}, Options{false, false, 400});
    const uint32_t want = expect == "OK" ? rm::kErrNoMemory : rm::error_from_name(expect);
    h.check(out.exp.error == want, "%s: model 0x%x, file %s with an empty mask", f,
            out.exp.error, expect.c_str());
    h.expect_eq(out.error, out.exp.error, (std::string(f) + ": ERROR").c_str());
    h.check(out.bus.empty() && out.selects == 0, "%s: no memory selected", f);
    h.check((out.status & reg::ST_DONE) && !(out.status & reg::ST_GO) &&
                !(out.status & reg::ST_BUSY),
            "%s: STATUS 0x%08x", f, out.status);
    h.check(out.result0 == 0 && out.result1 == 0, "%s: every memory untested", f);
  }
}

// READ, WRITE and END words with their unused argument bits set run as the
// same words without them
CM_TEST(ucode_unused_arg_bits, kTestTable, 1'500'000) {
  constexpr uint8_t kArg0 = 1u << 2;
  constexpr uint8_t kArg1 = 1u << 3;
  constexpr uint8_t kArg2 = 1u << 4;
  const std::vector<uint8_t> clean = {
      rm::uc_elem(false, false, false), rm::uc_write(0),
      rm::uc_elem(false, false, false), rm::uc_read(0), rm::uc_write(1),
      rm::uc_elem(false, false, true),
      rm::uc_elem(true, true, false),   rm::uc_read(1), rm::uc_write(0), rm::uc_read(0),
      rm::uc_elem(false, true, false),  rm::uc_read(0),
      rm::uc_end()};
  std::vector<uint8_t> noisy = clean;
  const uint8_t noise[] = {kArg1, kArg2, kArg1 | kArg2};
  unsigned k = 0;
  for (uint8_t& w : noisy) {
    const rm::UcCode code = rm::UcCode(w & 3u);
    if (code == rm::UcCode::READ || code == rm::UcCode::WRITE) w |= noise[k++ % 3];
    if (code == rm::UcCode::END) w |= kArg0 | kArg1 | kArg2;
  }
  rm::Program p{};
  rm::Program q{};
  std::copy(noisy.begin(), noisy.end(), p.begin());
  std::copy(clean.begin(), clean.end(), q.begin());
  const rm::ProgramCheck pc = rm::check_program(p);
  const rm::ProgramCheck qc = rm::check_program(q);
  h.check(pc.error == 0 && pc.algorithm.describe() == qc.algorithm.describe(),
          "model: program with unused bits gives %s (0x%x), clean %s",
          pc.algorithm.describe().c_str(), pc.error, qc.algorithm.describe().c_str());

  const MemCfg& c0 = h.mem(0);
  const MemCfg& c2 = h.mem(2);
  const std::vector<Inject> faults = {
      Inject{0, Fault::transition(cell(c0, 90, 0, 6), true)},
      Inject{2, Fault::stuck(cell(c2, 14, 1, 33), 0)}};
  const Outcome out = march_run(h, store_cfg((1u << 0) | (1u << 2), p, 80), faults);
  h.check(out.exp.mems[0].main_fails > 0 && out.exp.mems[2].main_fails > 0,
          "model sees both faults");
  compare_all(h, out);
}

// =============================================================================
// Verify passes that fail
// =============================================================================
// A stuck cell repaired by the analysis, and a second stuck cell that wakes
// at the first access through a functional repair. The main and spare passes
// pass over the second cell, the verify passes through the loaded repair see
// it, and the memory fails with its repair offered in the signature and kept
// in the collar.
CM_TEST(repair_verify_fails, kTestTable, 3'000'000) {
  for (unsigned mem : {0u, 2u}) {
    const MemCfg& c     = h.mem(mem);
    const uint32_t lrow = 33;
    const uint32_t addr = c.laddr_of(lrow, 0);
    const Inject repaired{mem, Fault::stuck(cell(c, lrow, 0, 4), 1)};
    const Inject woken{mem, Fault::through_repair(Fault::stuck(cell(c, 100, 0, 6), 0))};
    rm::RunCfg cfg = rom_cfg(1u << mem);
    cfg.repair_en = true;
    Options opt;
    opt.compare_spare = true;
    opt.compare_sig   = true;
    const size_t sigs = h.sig_log().size();
    const Outcome out = march_run(h, cfg, {repaired, woken}, opt);
    const rm::MemRun& m = out.exp.mems[mem];

    // The model sees the woken cell in the verify passes only
    bool outside = false;
    for (const rm::FailRead& f : m.fails)
      outside |= f.run != rm::RunKind::VERIFY && f.laddr != addr;
    h.check(!outside && m.main_fails > 0 && m.repair_loaded && m.verify_fails > 0 &&
                m.result == rm::Result::FAIL && m.sig_offered &&
                m.sig_status == rm::Result::FAIL,
            "memory %u: model main %llu, verify %llu failing reads, result %s", mem,
            (unsigned long long)m.main_fails, (unsigned long long)m.verify_fails,
            rm::result_name(m.result));
    compare_all(h, out, opt);
    h.check(h.result(mem) == Result::FAIL && !(out.status & reg::ST_GO) && !h.go_pin(),
            "memory %u: result %u, STATUS 0x%08x", mem, unsigned(h.result(mem)), out.status);

    // Signature on the port: fail with the repair loaded
    const uint64_t sig = uint64_t(mem) | (uint64_t(3) << 5) | (m.repair.pack() << 7);
    h.check(h.sig_log().size() == sigs + 1 && h.sig_log().back().value == sig,
            "memory %u: %zu signatures, last 0x%014llx, model 0x%014llx", mem,
            h.sig_log().size() - sigs,
            (unsigned long long)(h.sig_log().empty() ? 0 : h.sig_log().back().value),
            (unsigned long long)sig);

    // The collar keeps the repair: a functional write to the repaired row
    // lands where the repair sends it and reads back
    const Repair kept = h.collar_func_repair(mem);
    h.check(kept.same_effect(m.repair), "memory %u: collar repair %s, model %s", mem,
            kept.describe().c_str(), m.repair.describe().c_str());
    const uint32_t prow = cell(c, lrow, 0, 0).prow;
    const bool row_hit  = (kept.row_en[0] && kept.row[0] == prow) ||
                         (kept.row_en[1] && kept.row[1] == prow);
    h.check(row_hit || kept.io_en[0], "memory %u: repair misses row %u", mem, lrow);
    for (unsigned round = 0; round < 2; ++round)
      check_landing(h, mem, lrow, kept, "repair kept after the failed verify");
  }
}

// =============================================================================
// Failing read count
// =============================================================================
// FAIL_CNT saturates at 2^32 - 1, out of reach of a simulated run. Every read
// of memory 31 fails here: IO 0 stuck at 0 fails each r1, IO 15 stuck at 1
// each r0 of the solid background, and IO 2^(k-1) stuck at 0 each r0 of
// background k. The count of 102,400 is held to the model past 16 bits.
CM_TEST(march_fail_count_past_16_bits, kTestTable, 1'500'000) {
  const unsigned mem = 31;
  const MemCfg& c    = h.mem(mem);
  std::vector<Inject> faults;
  for (uint32_t a = 0; a < c.words(); ++a) {
    faults.push_back(Inject{mem, Fault::stuck(cell_of(c, a, 0), 0)});
    faults.push_back(Inject{mem, Fault::stuck(cell_of(c, a, 15), 1)});
    for (unsigned k = 1; k < c.backgrounds(); ++k)
      faults.push_back(Inject{mem, Fault::stuck(cell_of(c, a, 1u << (k - 1)), 0)});
  }
  const Outcome out = march_run(h, rom_cfg(1u << mem), faults);
  h.check(out.exp.fail_cnt == 10ull * c.backgrounds() * c.words() / 2,
          "model counts %u failing reads, every read of the run", out.exp.fail_cnt);
  h.check(out.exp.fail_cnt > 0xffffu, "model count past 16 bits");
  compare_all(h, out);
}

}  // namespace
