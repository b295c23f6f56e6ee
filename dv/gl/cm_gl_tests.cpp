// =============================================================================
// cm_gl_tests.cpp : production March C- on the controller netlist
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <utility>
#include <vector>

#include "cm_harness.h"
#include "cm_ref_model.h"

using namespace cm;
namespace rm = cm::ref;

namespace {

// =============================================================================
// Memories of the test
// =============================================================================
// angle_buf_0 (512 x 256, behind two bus stages) carries the fault, so the
// comparator runs at its full width. cpu_cache_tag (256 x 22, behind three
// bus stages) runs clean.
constexpr unsigned kFaultMem = 16;
constexpr unsigned kCleanMem = 27;
constexpr unsigned kFaultIo  = 201;
constexpr uint32_t kFaultRow = 37;
constexpr uint32_t kFaultCol = 1;

struct RunSeen {
  uint32_t status   = 0;
  uint32_t error    = 0;
  uint32_t result0  = 0;
  uint32_t result1  = 0;
  uint32_t fail_cnt = 0;
  uint32_t sig0     = 0;
  uint32_t sig1     = 0;
  bool     done_pin = false;
  bool     go_pin   = false;
  uint64_t cycles   = 0;
  std::vector<BusOp>       bus;
  std::vector<SigTransfer> sigs;
};

// =============================================================================
// Run on the netlist and the model
// =============================================================================
rm::RunOutcome model_run(Harness& h, const rm::RunCfg& cfg, unsigned mem,
                         const std::vector<Fault>& faults, uint64_t seed) {
  h.reseed_macro(mem, seed);
  MacroModel twin(h.mem(mem), seed);
  for (const Fault& f : faults) {
    h.macro(mem).add_fault(f);
    twin.add_fault(f);
  }
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  macros[mem] = &twin;
  std::array<Repair, kNumMems> func{};
  for (unsigned id : h.present()) func[id] = h.collar_func_repair(id);
  rm::RefModel model(h.table());
  return model.run(cfg, macros, &func);
}

uint32_t ctrl_of(const rm::RunCfg& c) {
  return (c.analysis_mode ? reg::CTRL_MODE : 0u) | (c.use_store ? reg::CTRL_ALG : 0u) |
         (c.repair_en ? reg::CTRL_REPAIR_EN : 0u) | (c.spare_en ? reg::CTRL_SPARE_EN : 0u);
}

RunSeen netlist_run(Harness& h, const rm::RunCfg& cfg, uint64_t limit) {
  RunSeen s;
  h.cycle(unsigned(rm::RunHooks().pre_idle) + 8);
  h.configure(ctrl_of(cfg), cfg.mem_en, cfg.pause_len);
  h.clear_logs();
  const size_t sigs_before = h.sig_log().size();
  const uint64_t start = h.start_measured();
  const uint64_t end   = h.wait_run_end(limit);
  s.cycles   = end ? end - start : 0;
  s.done_pin = h.done_pin();
  s.go_pin   = h.go_pin();
  s.status   = h.rd(reg::STATUS);
  s.error    = h.rd(reg::ERROR);
  s.result0  = h.rd(reg::RESULT0);
  s.result1  = h.rd(reg::RESULT1);
  s.fail_cnt = h.rd(reg::FAIL_CNT);
  s.sig0     = h.rd(reg::SIG0);
  s.sig1     = h.rd(reg::SIG1);
  for (const BusOp& b : h.bus_log())
    if (b.where < 0 && b.cmd != Cmd::IDLE) s.bus.push_back(b);
  s.sigs.assign(h.sig_log().begin() + long(sigs_before), h.sig_log().end());
  return s;
}

// =============================================================================
// Comparisons
// =============================================================================
// SIG0 and SIG1 keep the last signature of an earlier run when this run
// offers none
uint64_t model_signature(const rm::RunOutcome& e, uint64_t before) {
  int last = -1;
  for (unsigned m = 0; m < kNumMems; ++m)
    if (e.mems[m].sig_offered) last = int(m);
  if (last < 0) return before;
  const rm::MemRun& r = e.mems[unsigned(last)];
  return uint64_t(last) | (uint64_t(unsigned(r.sig_status)) << 5) | (r.sig_repair.pack() << 7);
}

void compare_registers(Harness& h, const RunSeen& s, const rm::RunOutcome& e, uint64_t sig) {
  h.check(s.cycles != 0, "run ended");
  h.check(s.done_pin, "done pin high after the run");
  h.check((s.status & reg::ST_DONE) && !(s.status & reg::ST_BUSY) &&
              !(s.status & reg::ST_ABORTED),
          "STATUS 0x%08x: done, not busy, not aborted", s.status);
  h.check(bool(s.status & reg::ST_GO) == e.go, "STATUS GO %d, model %d",
          int(bool(s.status & reg::ST_GO)), int(e.go));
  h.check(s.go_pin == e.go, "go pin %d, model %d", int(s.go_pin), int(e.go));
  h.expect_eq(s.error, e.error, "ERROR");
  h.expect_eq(s.result0, e.result_reg(0), "RESULT0");
  h.expect_eq(s.result1, e.result_reg(1), "RESULT1");
  h.expect_eq(s.fail_cnt, e.fail_cnt, "FAIL_CNT");
  h.expect_eq(s.sig0, uint32_t(sig), "SIG0");
  h.expect_eq(s.sig1, uint32_t(sig >> 32), "SIG1");

  // Signature port
  unsigned offered = 0;
  for (unsigned m = 0; m < kNumMems; ++m) offered += e.mems[m].sig_offered;
  h.check(s.sigs.size() == offered, "%zu signature transfers, model %u", s.sigs.size(), offered);
  if (offered && !s.sigs.empty()) h.expect_eq(s.sigs.back().value, sig, "signature port");
}

// Order and content of every bus operation
void compare_bus(Harness& h, const RunSeen& s, const rm::RunOutcome& e) {
  std::vector<std::pair<unsigned, const rm::BusOp*>> exp;
  for (unsigned m = 0; m < kNumMems; ++m)
    for (const rm::BusOp& b : e.mems[m].ops) exp.push_back({m, &b});
  h.check(s.bus.size() == exp.size(), "%zu bus operations, model %zu", s.bus.size(),
          exp.size());

  unsigned wrong = 0;
  for (size_t i = 0; i < std::min(s.bus.size(), exp.size()); ++i) {
    const BusOp& b      = s.bus[i];
    const unsigned mem  = exp[i].first;
    const rm::BusOp& x  = *exp[i].second;
    const unsigned w    = h.mem(mem).width;
    bool same           = b.sel.mem_id == mem && unsigned(b.cmd) == unsigned(x.kind);
    if (x.kind == rm::BusKind::REPAIR) {
      same = same && (b.data[0] & ((uint64_t{1} << kRepairW) - 1)) == x.data[0];
    } else {
      same = same && b.sel.test_en && b.sel.ovr == unsigned(x.ovr) && b.addr == x.addr;
      if (x.kind == rm::BusKind::WRITE) same = same && masked(b.data, w) == x.data;
    }
    if (!same && wrong++ < 4)
      h.check(false, "bus operation %zu at cycle %llu: memory %u command %u address 0x%x, "
                     "model memory %u command %u address 0x%x",
              i, (unsigned long long)b.cycle, b.sel.mem_id, unsigned(b.cmd), b.addr, mem,
              unsigned(x.kind), x.addr);
  }
  h.check(wrong == 0, "every bus operation as the model predicts (%u differ)", wrong);
}

void report(const char* what, const RunSeen& s, const rm::RunOutcome& e, unsigned mem) {
  std::printf("    %-10s memory %2u  %6llu cycles  %6zu operations  FAIL_CNT %3u  result %s"
              "  go %d\n",
              what, mem, (unsigned long long)s.cycles, s.bus.size(), s.fail_cnt,
              rm::result_name(e.mems[mem].result), int(e.go));
}

}  // namespace

// =============================================================================
// Production run with one fault, then a clean run
// =============================================================================
CM_TEST(gl_march_production, kChipTable, 400'000) {
  const uint32_t present = present_mask(h.table());

  // Reset values
  h.expect_eq(h.rd(reg::ID), reg::ID_VALUE, "ID");
  h.expect_eq(h.rd(reg::CTRL), reg::CTRL_RESET, "CTRL after reset");
  h.expect_eq(h.rd(reg::MEM_EN), present, "MEM_EN after reset");
  h.expect_eq(h.rd(reg::PAUSE_LEN), reg::PAUSE_LEN_RESET, "PAUSE_LEN after reset");
  h.expect_eq(h.rd(reg::STATUS), 0, "STATUS after reset");
  h.check(!h.done_pin() && !h.go_pin(), "done and go pins low after reset");

  // One stuck-at cell, production mode and ROM algorithm with repair, as
  // after reset
  rm::RunCfg cfg;
  cfg.mem_en = 1u << kFaultMem;
  const MemCfg& c = h.mem(kFaultMem);
  const Fault fault = Fault::stuck(cell_of(c, c.laddr_of(kFaultRow, kFaultCol), kFaultIo), 1);
  const rm::RunOutcome faulty = model_run(h, cfg, kFaultMem, {fault}, h.seed() * 7919ull + 1);
  h.check(faulty.mems[kFaultMem].main_fails > 0, "model detects %s", fault.describe().c_str());
  const RunSeen a = netlist_run(h, cfg, 300'000);
  report("fault", a, faulty, kFaultMem);
  const uint64_t sig = model_signature(faulty, 0);
  h.check(faulty.mems[kFaultMem].sig_offered, "model offers a signature for the faulty memory");
  compare_registers(h, a, faulty, sig);
  compare_bus(h, a, faulty);

  // No fault
  cfg.mem_en = 1u << kCleanMem;
  const rm::RunOutcome clean = model_run(h, cfg, kCleanMem, {}, h.seed() * 7919ull + 2);
  h.check(clean.mems[kCleanMem].result == rm::Result::PASS && clean.go,
          "model passes the clean memory");
  const RunSeen b = netlist_run(h, cfg, 60'000);
  report("clean", b, clean, kCleanMem);
  compare_registers(h, b, clean, model_signature(clean, sig));
  compare_bus(h, b, clean);
}
