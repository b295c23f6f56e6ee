// =============================================================================
// cm_ratio_main.cpp : compression ratio of the export stream on the RTL
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>
#include <tuple>
#include <vector>

#include "Vcm_tb_ratio_top.h"
#include "Vcm_tb_ratio_top__Dpi.h"
#include "cm_diag_model.h"
#include "cm_dictionary.h"
#include "cm_macro_model.h"
#include "cm_ref_model.h"
#include "cm_stream.h"
#include "svdpi.h"
#include "verilated.h"

using namespace cm;
using namespace cm::diag;
namespace rm = cm::ref;

namespace {

// =============================================================================
// Setup
// =============================================================================
constexpr unsigned kMems          = 3;
constexpr double   kTargetAm      = 0.35;
constexpr double   kTargetHamming = 0.25;
constexpr unsigned kReadyPercent  = 80;
constexpr uint32_t kPauseLen      = 0x400;

constexpr uint32_t kCtrl      = 0x000;
constexpr uint32_t kCmd       = 0x004;
constexpr uint32_t kMemEn     = 0x008;
constexpr uint32_t kPauseReg  = 0x00C;
constexpr uint32_t kStatus    = 0x010;
constexpr uint32_t kFailCnt   = 0x034;
constexpr uint32_t kRecCnt    = 0x038;
constexpr uint32_t kPartCnt   = 0x03C;
constexpr uint32_t kGrpCnt    = 0x040;
constexpr uint32_t kUcode     = 0x100;

// Must equal the table of cm_tb_ratio_top
const MemTable& ratio_table() {
  static const MemTable t = [] {
    MemTable v(kNumMems);
    v[0] = mem_entry(11, 1, 64, 1, 0, false, 0, 0, "2048x64");
    v[1] = mem_entry(10, 1, 128, 1, 0, false, 0, 0, "1024x128");
    v[2] = mem_entry(9, 1, 256, 1, 0, false, 0, 0, "512x256");
    return v;
  }();
  return t;
}

std::vector<std::unique_ptr<MacroModel>> g_macros(kNumMems);
unsigned g_init_errors = 0;
unsigned g_inits       = 0;

// =============================================================================
// Fault mix of the compression ratio
// =============================================================================
// Distinct victim cells; the types of the mix with equal weight; a coupling
// aggressor anywhere in the victim's physical row, never the victim itself
std::vector<Fault> ratio_faults(const MemCfg& c, unsigned count, Rng& rng) {
  std::vector<Fault> v;
  std::set<std::tuple<uint32_t, uint32_t, uint32_t>> used;
  while (v.size() < count) {
    CellRef victim = cell_of(c, rng.below(c.words()), rng.below(c.width));
    if (!used.insert({victim.prow, victim.pcol, victim.bit}).second) continue;
    CellRef agg = victim;
    while (agg == victim) {
      agg.pcol = rng.below(c.cols());
      agg.bit  = rng.below(c.width);
    }
    switch (rng.below(7)) {
      case 0:  v.push_back(Fault::stuck(victim, 0)); break;
      case 1:  v.push_back(Fault::stuck(victim, 1)); break;
      case 2:  v.push_back(Fault::transition(victim, true)); break;
      case 3:  v.push_back(Fault::transition(victim, false)); break;
      case 4:  v.push_back(Fault::idempotent(agg, rng.chance(50), victim, int(rng.below(2)))); break;
      case 5:  v.push_back(Fault::inversion(agg, rng.chance(50), victim)); break;
      default: v.push_back(Fault::state(agg, int(rng.below(2)), victim, int(rng.below(2)))); break;
    }
  }
  return v;
}

// =============================================================================
// Simulation
// =============================================================================
class Sim {
 public:
  Sim(int argc, char** argv, uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    if (!ctx_->commandArgsPlusMatch("verilator+rand+reset+")[0]) ctx_->randReset(2);
    ctx_->fatalOnError(false);
    ctx_->assertOn(false);
    top_ = std::make_unique<Vcm_tb_ratio_top>(ctx_.get(), "top");
    top_->clk_i       = 0;
    top_->rst_ni      = 0;
    top_->psel_i      = 0;
    top_->penable_i   = 0;
    top_->exp_ready_i = 1;
    eval();
  }
  ~Sim() { top_->final(); }

  void reset() {
    top_->rst_ni = 0;
    for (unsigned i = 0; i < 6; ++i) step();
    known_ = true;
    ctx_->gotError(false);
    ctx_->assertOn(true);
    top_->rst_ni = 1;
    for (unsigned i = 0; i < 6; ++i) step();
  }

  void step() {
    top_->exp_ready_i = rng_.below(100) < kReadyPercent;
    eval();
    const bool valid = top_->exp_valid_o;
    const bool ready = top_->exp_ready_i;
    // The outputs are known only once the power-on reset has asserted
    if (known_) {
      monitor.sample(valid, ready, top_->exp_data_o, top_->exp_first_o, top_->exp_last_o);
      if (valid && ready)
        captured.push_back(Nibble{uint8_t(top_->exp_data_o & 0xfu), bool(top_->exp_first_o),
                                  bool(top_->exp_last_o)});
    }
    top_->clk_i = 1;
    eval();
    ++cycle_;
    top_->clk_i = 0;
    eval();
    if (ctx_->gotError()) {
      ++sim_errors;
      ctx_->gotError(false);
    }
    if (cycle_ >= limit_) throw std::runtime_error("watchdog: cycle limit reached");
  }

  uint32_t apb(bool write, uint32_t addr, uint32_t data, bool& err) {
    top_->psel_i    = 1;
    top_->penable_i = 0;
    top_->pwrite_i  = write;
    top_->paddr_i   = addr;
    top_->pwdata_i  = data;
    top_->pstrb_i   = 0xf;
    step();
    top_->penable_i = 1;
    for (unsigned i = 0; i < 16; ++i) {
      eval();
      const bool ready    = top_->pready_o;
      const uint32_t rd   = top_->prdata_o;
      err                 = top_->pslverr_o;
      step();
      if (ready) {
        top_->psel_i    = 0;
        top_->penable_i = 0;
        return rd;
      }
    }
    throw std::runtime_error("APB transfer without PREADY");
  }

  uint32_t rd(uint32_t addr) {
    bool err = false;
    const uint32_t v = apb(false, addr, 0, err);
    if (err) ++apb_errors;
    return v;
  }
  void wr(uint32_t addr, uint32_t data) {
    bool err = false;
    apb(true, addr, data, err);
    if (err) ++apb_errors;
  }

  bool done() const { return top_->done_o; }
  bool valid() const { return top_->exp_valid_o; }
  uint64_t cycle() const { return cycle_; }
  void set_limit(uint64_t n) { limit_ = cycle_ + n; }

  StreamMonitor       monitor;
  std::vector<Nibble> captured;
  unsigned            sim_errors = 0;
  unsigned            apb_errors = 0;

 private:
  void eval() {
    ctx_->timeInc(1);
    top_->eval();
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vcm_tb_ratio_top> top_;
  Rng rng_;
  uint64_t cycle_ = 0;
  uint64_t limit_ = ~0ull;
  bool known_ = false;
};

// =============================================================================
// One run: three memories, one algorithm, one fault count
// =============================================================================
struct Row {
  std::string alg;
  unsigned    mem = 0;
  unsigned    faults = 0;
  RatioCount  count;       // from the decoded stream
  RatioCount  predicted;   // from the model's stream
  uint64_t    partials = 0;
  uint64_t    predicted_partial = 0;
  bool        stream_ok = false;
  Resolution  res;
};

struct RunResult {
  std::vector<Row> rows;
  unsigned errors = 0;
};

RunResult run_once(int argc, char** argv, bool fa, unsigned count, uint64_t seed, bool verbose) {
  RunResult rr;
  const MemTable& table = ratio_table();
  const rm::Algorithm alg = fa ? rm::fault_analysis_algorithm() : rm::march_c_minus();
  const char* alg_name = fa ? "fault analysis" : "March C-";
  auto fail = [&](const std::string& s) {
    ++rr.errors;
    if (rr.errors <= 12) std::printf("  ERROR %s %u faults: %s\n", alg_name, count, s.c_str());
  };

  // Macros on both sides
  std::vector<std::unique_ptr<MacroModel>> own(kNumMems);
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  std::vector<Injected> injected;
  for (unsigned m = 0; m < kMems; ++m) {
    const MemCfg& c = table[m];
    const uint64_t mseed = seed * 1000003ull + m * 7919ull + count * 104729ull;
    Rng rng(mseed ^ 0xfa17ull);
    const std::vector<Fault> faults = ratio_faults(c, count, rng);
    g_macros[m] = std::make_unique<MacroModel>(c, mseed);
    own[m]      = std::make_unique<MacroModel>(c, mseed);
    for (const Fault& f : faults) {
      g_macros[m]->add_fault(f);
      own[m]->add_fault(f);
      injected.push_back(Injected{m, f});
    }
    macros[m] = own[m].get();
  }

  // Model
  rm::RunCfg cfg;
  cfg.analysis_mode = true;
  cfg.use_store     = fa;
  cfg.ucode         = rm::encode_program(alg);
  cfg.repair_en     = false;
  cfg.spare_en      = false;
  cfg.mem_en        = (1u << kMems) - 1;
  cfg.pause_len     = kPauseLen;
  const rm::RunOutcome out = rm::RefModel(table).run(cfg, macros);
  std::vector<MemoryPrediction> pred = predict_run(table, out, true);
  std::vector<Group> expect;
  uint64_t records = 0, partials = 0;
  for (MemoryPrediction& p : pred) {
    if (!p.error.empty()) fail("model: " + p.error);
    expect.insert(expect.end(), p.groups.begin(), p.groups.end());
    records += p.records;
    partials += p.partials;
  }
  const std::vector<Nibble> expect_stream = encode_stream(table, expect);

  // Design
  Sim sim(argc, argv, seed ^ (count * 31ull) ^ (fa ? 0x5a5aull : 0));
  uint64_t bound = 20000;
  for (unsigned m = 0; m < kMems; ++m) {
    const MemCfg& c = table[m];
    bound += 4ull * c.backgrounds() *
             (uint64_t(alg.ops_per_address()) * c.words() + alg.pause_elements() * kPauseLen + 256);
  }
  sim.set_limit(bound);
  try {
    sim.reset();
    for (unsigned i = 0; i < 80; ++i) sim.step();
    sim.wr(kCtrl, 1u | (fa ? 2u : 0u));
    sim.wr(kMemEn, cfg.mem_en);
    sim.wr(kPauseReg, kPauseLen);
    if (fa)
      for (unsigned i = 0; i < kUcodeDepth; ++i) sim.wr(kUcode + 4 * i, cfg.ucode[i]);
    sim.wr(kCmd, 1);
    while (!sim.done()) sim.step();
    for (unsigned i = 0; i < 64; ++i) {
      if (sim.valid()) {
        fail("export valid after done");
        break;
      }
      sim.step();
    }
    const uint32_t status = sim.rd(kStatus);
    if (!(status & 2u) || (status & 1u)) fail("STATUS not done");
    if (sim.rd(kFailCnt) != out.fail_cnt) fail("FAIL_CNT differs from the model");
    if (sim.rd(kRecCnt) != records) fail("REC_CNT differs from the model");
    if (sim.rd(kPartCnt) != partials) fail("PART_CNT differs from the model");
    if (sim.rd(kGrpCnt) != expect.size()) fail("GRP_CNT differs from the model");
  } catch (const std::exception& e) {
    fail(e.what());
  }
  if (sim.sim_errors) fail(std::to_string(sim.sim_errors) + " simulation errors (assertions)");
  if (sim.apb_errors) fail(std::to_string(sim.apb_errors) + " APB transfers with PSLVERR");
  for (const std::string& e : sim.monitor.errors()) fail("handshake: " + e);

  // Stream
  StreamDecoder dec(table);
  dec.push(sim.captured);
  for (const std::string& e : dec.errors()) fail("decoder: " + e);
  if (dec.dropped_groups() || dec.stray_nibbles() || dec.in_group())
    fail("unfinished or stray nibbles on the stream");
  if (sim.captured.size() != expect_stream.size()) {
    fail(std::to_string(sim.captured.size()) + " nibbles, model " +
         std::to_string(expect_stream.size()));
  } else {
    for (size_t i = 0; i < expect_stream.size(); ++i) {
      const Nibble& a = sim.captured[i];
      const Nibble& b = expect_stream[i];
      if (a.data != b.data || a.first != b.first || a.last != b.last) {
        fail("nibble " + std::to_string(i) + " differs from the model");
        break;
      }
    }
  }

  const std::vector<Group>& seen = dec.groups();
  if (seen.size() != expect.size())
    fail(std::to_string(seen.size()) + " groups, model " + std::to_string(expect.size()));
  for (size_t i = 0; i < std::min(seen.size(), expect.size()); ++i) {
    const Group& a = seen[i];
    const Group& b = expect[i];
    bool same = a.mem == b.mem && a.pass == b.pass && a.elem == b.elem && a.reads == b.reads &&
                a.records.size() == b.records.size();
    for (size_t k = 0; same && k < a.records.size(); ++k)
      same = a.records[k].same_content(b.records[k]);
    if (!same) {
      fail("group " + std::to_string(i) + ": " + group_text(a) + ", model " + group_text(b));
      break;
    }
  }

  // Ratio and fault map per memory, from the decoded stream; a memory whose
  // groups differ from the model gives no measurement
  Dictionary dict(alg, kPauseLen);
  const bool run_ok = rr.errors == 0;
  for (unsigned m = 0; m < kMems; ++m) {
    const MemCfg& c = table[m];
    std::vector<Group> mine;
    for (const Group& g : seen)
      if (g.mem == m) mine.push_back(g);
    const std::vector<std::string> inv = check_invariants(c, m, out.mems[m].fails, mine);
    for (const std::string& s : inv) fail("invariant: " + s);

    uint64_t main_fails = 0;
    for (const rm::FailRead& f : out.mems[m].fails) main_fails += f.run == rm::RunKind::MAIN;
    Row row;
    row.alg    = alg_name;
    row.mem    = m;
    row.faults = count;
    row.count  = ratio_count(c, alg, mine, main_fails);
    for (const MemoryPrediction& pm : pred)
      if (pm.mem == m) {
        row.predicted         = ratio_count(c, alg, pm.groups, main_fails);
        row.predicted_partial = pm.partials;
      }
    row.stream_ok = run_ok && inv.empty();
    for (const Group& g : mine)
      for (const Record& r : g.records) row.partials += r.partial;

    std::vector<Injected> here;
    for (const Injected& i : injected)
      if (i.mem == m) here.push_back(i);
    row.res = compare_map(table, fault_map(table, dict, mine), here, out.mems[m].fails);
    if (verbose) {
      std::printf("  %s %s %u faults: %s\n", alg_name, c.name.c_str(), count,
                  row.res.summary().c_str());
      for (const auto& kv : row.res.classes) std::printf("    %-44s %u\n", kv.first.c_str(), kv.second);
    }
    rr.rows.push_back(row);
  }
  return rr;
}

}  // namespace

// =============================================================================
// DPI functions of cm_tb_macro
// =============================================================================
void cm_dpi_macro_init(unsigned int mem_id, svBit present, unsigned int addr_bits,
                       unsigned int col_bits, unsigned int width, unsigned int latency,
                       unsigned int stages, svBit row_swap, unsigned int row_xor,
                       unsigned int col_xor) {
  ++g_inits;
  const MemTable& t = ratio_table();
  MemCfg e =
      mem_entry(addr_bits, col_bits, width, latency, stages, row_swap != 0, row_xor, col_xor);
  e.present = present != 0;
  if (mem_id >= kMems || !(e == t[mem_id])) ++g_init_errors;
}

void cm_dpi_macro_cycle(unsigned int mem_id, svBit ce, svBit we, unsigned int addr,
                        const svBitVecVal* wdata, unsigned long long repair,
                        const svBitVecVal* /*mon_sel*/, const svBitVecVal* /*mon_cmd*/,
                        unsigned int /*mon_addr*/, const svBitVecVal* /*mon_data*/,
                        svBit /*mon_rst_n*/, svBit /*mon_func_ce*/, svBit /*mon_func_we*/,
                        unsigned int /*mon_func_addr*/, const svBitVecVal* /*mon_func_wdata*/,
                        svBitVecVal* rdata) {
  Word out = zero_word();
  if (mem_id < kMems && g_macros[mem_id]) {
    MacroModel& m = *g_macros[mem_id];
    const MemCfg& c = m.cfg();
    m.set_repair(Repair::unpack(repair));
    if (ce) {
      const uint32_t a = addr & (c.words() - 1);
      if (we) {
        Word w = zero_word();
        for (unsigned k = 0; k < 8; ++k) w[k / 2] |= uint64_t(wdata[k]) << (32 * (k % 2));
        m.write(a, masked(w, c.width));
      } else {
        out = m.read(a);
      }
    } else {
      m.idle_cycle();
    }
  }
  for (unsigned k = 0; k < 8; ++k) rdata[k] = uint32_t(out[k / 2] >> (32 * (k % 2)));
}

// =============================================================================
// Main
// =============================================================================
int main(int argc, char** argv) {
  bool verbose = false;
  uint64_t seed = 2024;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "-v")) verbose = true;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }

  const unsigned counts[] = {100, 250, 500};
  std::vector<Row> rows;
  unsigned errors = 0;
  for (bool fa : {false, true})
    for (unsigned n : counts) {
      const RunResult r = run_once(argc, argv, fa, n, seed, verbose);
      rows.insert(rows.end(), r.rows.begin(), r.rows.end());
      errors += r.errors;
    }
  if (g_init_errors || g_inits == 0) {
    std::printf("ERROR macro shells do not match the ratio table\n");
    ++errors;
  }

  std::printf("\nCompression ratio R, fault-analysis mode, stream decoded from the RTL (seed %llu)\n",
              (unsigned long long)seed);
  std::printf("%-15s %-9s %6s %10s %8s %8s %11s %9s %9s %s\n", "algorithm", "memory", "faults",
              "fail reads", "records", "partial", "stream bits", "R addr", "R Hamming",
              "fault map (classified/detected, one type)");
  unsigned missed = 0, unmeasured = 0;
  for (const Row& r : rows) {
    const RatioCount& k = r.stream_ok ? r.count : r.predicted;
    const bool am_ok = k.r_am() <= kTargetAm;
    const bool h_ok  = k.r_h() <= kTargetHamming;
    if (r.stream_ok) missed += !am_ok + !h_ok;
    unmeasured += !r.stream_ok;
    char map[64] = "-";
    if (r.stream_ok)
      std::snprintf(map, sizeof map, "%u/%u, %u", r.res.classified, r.res.detected,
                    r.res.singletons);
    std::printf("%-15s %-9s %6u %10llu %8llu %8llu %11llu %8.1f%%%s %8.1f%%%s %s%s\n",
                r.alg.c_str(), ratio_table()[r.mem].name.c_str(), r.faults,
                (unsigned long long)k.fail_reads, (unsigned long long)k.records,
                (unsigned long long)(r.stream_ok ? r.partials : r.predicted_partial),
                (unsigned long long)k.stream_bits, 100.0 * k.r_am(), am_ok ? " " : "!",
                100.0 * k.r_h(), h_ok ? " " : "!", map,
                r.stream_ok ? "" : "  (stream differs from the model: model values)");
  }
  std::printf("%-15s %-9s %6s %10s %8s %8s %11s %8.1f%%  %8.1f%%\n", "target", "", "", "", "", "",
              "", 100.0 * kTargetAm, 100.0 * kTargetHamming);
  std::printf("%u targets missed, %u rows not measured, %u check errors\n", missed, unmeasured,
              errors);
  return (missed || unmeasured || errors) ? 1 : 0;
}
