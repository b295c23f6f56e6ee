// =============================================================================
// cm_bira_main.cpp : analyzer and repair unit tests and runner
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vcm_bira_tb.h"
#include "cm_bira_model.h"
#include "verilated.h"

namespace bira {

constexpr unsigned RES_REPAIRED    = 2;
constexpr unsigned RES_FAIL        = 3;
constexpr unsigned QUEUE_LIMIT     = 12;
constexpr unsigned ANALYSIS_BUDGET = 512;

// Trace of summaries and phases, and of every input
static bool g_trace        = false;
static bool g_trace_inputs = false;

// =============================================================================
// Bench
// =============================================================================
class Bench {
 public:
  Bench(int argc, char** argv) : ctx_(new VerilatedContext) {
    ctx_->commandArgs(argc, argv);
    ctx_->errorLimit(1 << 30);
    top = new Vcm_bira_tb(ctx_.get());
    idle_inputs();
    reset();
  }
  ~Bench() {
    top->final();
    delete top;
  }

  // Inputs settle in their own evaluation before the rising edge, so that no
  // input changes in the same evaluation as the clock.
  void tick() {
    top->eval();
    if (g_trace_inputs) {
      std::printf("IN %llu rst %u ms %u fv %u run %u sr %u si %u prow %u cnt %u p %u %u inf %u"
                  " an %u off %u rdy %u ab %u st %u\n",
                  static_cast<unsigned long long>(cycle), top->rst_ni, top->mem_start_i,
                  top->fsum_valid_i, top->fsum_run_i, top->fsum_spare_row_i, top->fsum_spare_idx_i,
                  top->fsum_prow_i, top->fsum_count_i, top->fsum_pos0_i, top->fsum_pos1_i,
                  top->inflight_i, top->analyze_i, top->offer_i, top->sig_ready_i, top->abort_i,
                  top->status_i);
    }
    ctx_->timeInc(1);
    top->clk_i = 1;
    top->eval();
    ctx_->timeInc(1);
    top->clk_i = 0;
    top->eval();
    cycle++;
  }

  void idle_inputs() {
    top->mem_start_i  = 0;
    top->fsum_valid_i = 0;
    top->fsum_run_i   = 0;
    top->inflight_i   = 0;
    top->analyze_i    = 0;
    top->offer_i      = 0;
    top->sig_ready_i  = 0;
    top->abort_i      = 0;
    top->eval();
  }

  void reset() {
    idle_inputs();
    top->rst_ni = 0;
    for (int i = 0; i < 3; i++) tick();
    top->rst_ni = 1;
    tick();
  }

  void set_memory(const Shape& sh, unsigned mem_id) {
    top->mem_id_i        = mem_id;
    top->cfg_addr_bits_i = sh.addr_bits;
    top->cfg_col_bits_i  = sh.col_bits;
    top->cfg_width_i     = sh.width;
    top->cfg_latency_i   = sh.latency;
    top->cfg_stages_i    = sh.stages;
    top->cfg_row_swap_i  = sh.row_swap;
    top->cfg_row_xor_i   = sh.row_xor;
    top->cfg_col_xor_i   = sh.col_xor;
  }

  void mem_start() {
    if (g_trace) std::printf("    cycle %llu: mem_start_i\n", static_cast<unsigned long long>(cycle));
    top->mem_start_i = 1;
    tick();
    top->mem_start_i = 0;
    top->eval();
  }

  void drive(const Summary& s) {
    top->fsum_valid_i     = s.valid;
    top->fsum_run_i       = s.run;
    top->fsum_spare_row_i = s.spare_row;
    top->fsum_spare_idx_i = s.spare_idx;
    top->fsum_prow_i      = s.prow;
    top->fsum_count_i     = s.count;
    top->fsum_pos0_i      = s.pos0;
    top->fsum_pos1_i      = s.pos1;
  }

  int assertions() const { return ctx_->errorCount(); }

  Vcm_bira_tb* top = nullptr;
  uint64_t     cycle = 0;

 private:
  std::unique_ptr<VerilatedContext> ctx_;
};

// =============================================================================
// One memory through the analyzer
// =============================================================================
enum class Pace { DENSE, NEAR, SPARSE };
enum class SigMode { READY_FIRST, DELAYED, ABORT };

struct MapOpts {
  Pace     pace          = Pace::NEAR;
  SigMode  sig           = SigMode::DELAYED;
  unsigned ready_delay   = 2;
  unsigned abort_after   = 2;
  unsigned mem_id        = 3;
  bool     drain_wait    = false;
  bool     verify_fails  = false;
  bool     start_now     = false;
  uint64_t seed          = 1;
};

struct MapResult {
  std::vector<std::string> errors;
  bool     finished        = false;
  bool     dut_repairable  = false;
  bool     good_claim      = false;
  bool     ref_repairable  = false;
  std::string ref_reason;
  RefResult ref;
  bool     ref_differs     = false;
  Solution exh;
  bool     miss            = false;
  Repair   repair;
  unsigned bad_spares      = 0;
  unsigned row_used        = 0;
  unsigned row[2]          = {0, 0};
  unsigned io_used         = 0;
  unsigned io[2]           = {0, 0};
  uint64_t summaries       = 0;
  uint64_t held            = 0;
  uint64_t cycles          = 0;
  unsigned analysis_cycles = 0;
  unsigned max_inflight    = 0;

  std::string dut_text() const {
    std::ostringstream out;
    out << "repairable=" << dut_repairable << " row_used=" << (row_used >> 1) << (row_used & 1)
        << " row0=" << row[0] << " row1=" << row[1] << " io_used=" << (io_used >> 1)
        << (io_used & 1) << " io0=" << io[0] << " io1=" << io[1] << " bad_spares=0x" << std::hex
        << bad_spares << std::dec << " repair_o: " << to_string(repair);
    return out.str();
  }

  std::string ref_text() const {
    std::ostringstream out;
    out << "repairable=" << ref.repairable << " row_used=" << (ref.row_used >> 1)
        << (ref.row_used & 1) << " row0=" << ref.row[0] << " row1=" << ref.row[1]
        << " io_used=" << (ref.io_used >> 1) << (ref.io_used & 1) << " io0=" << ref.io[0]
        << " io1=" << ref.io[1] << " bad_spares=0x" << std::hex << ref.bad_spares << std::dec
        << " (" << ref.reason << ")";
    return out.str();
  }
};

// Repair value that specification 8.4 derives from an analyzer result
static Repair repair_from_result(const MapResult& r, unsigned W, std::string* problem) {
  Repair rep;
  for (int k = 0; k < 2; k++) {
    rep.row_en[k] = (r.row_used >> k) & 1u;
    rep.row[k]    = r.row[k];
  }
  switch (r.io_used) {
    case 1:
      rep.io_en[0]  = true;
      rep.io_pos[0] = r.io[0];
      break;
    case 2:
      rep.io_en[0]  = true;
      rep.io_en[1]  = true;
      rep.io_pos[0] = r.io[1];
      rep.io_pos[1] = W - 1;
      break;
    case 3: {
      unsigned a = std::min(r.io[0], r.io[1]);
      unsigned b = std::max(r.io[0], r.io[1]);
      if (a == b && problem) *problem = "both spare columns on IO " + std::to_string(a);
      rep.io_en[0]  = true;
      rep.io_en[1]  = true;
      rep.io_pos[0] = a;
      rep.io_pos[1] = b - 1;
      break;
    }
    default: break;
  }
  return rep;
}

static bool same_repair(const Repair& a, const Repair& b) {
  for (int k = 0; k < 2; k++) {
    if (a.row_en[k] != b.row_en[k]) return false;
    if (a.row_en[k] && a.row[k] != b.row[k]) return false;
    if (a.io_en[k] != b.io_en[k] || a.io_pos[k] != b.io_pos[k]) return false;
  }
  return true;
}

static uint64_t signature(unsigned mem_id, unsigned status, uint64_t repair_bits) {
  return uint64_t(mem_id & 31u) | (uint64_t(status & 3u) << 5) | (repair_bits << 7);
}

static std::string hex(uint64_t v) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "0x%llx", static_cast<unsigned long long>(v));
  return buf;
}

using ErrFn = std::function<void(const std::string&)>;

// The memory's table entry changes in the cycle of mem_start_i, as the
// sequencer registers both at one edge
static void begin_memory(Bench& b, const Shape& sh, unsigned mem_id, const ErrFn& err,
                         bool start_now = false) {
  b.idle_inputs();
  if (!start_now) b.tick();
  b.set_memory(sh, mem_id);
  b.mem_start();
  b.tick();
  if (b.top->done_o) err("done_o still high after mem_start_i");
}

// Issue plan: failing reads by index, passing reads (-1) and idle cycles (-2)
static std::vector<int> plan_reads(const std::vector<FailRead>& reads, Pace pace,
                                   std::mt19937_64& rng) {
  std::vector<int> plan;
  Run run = Run::MAIN;
  for (size_t i = 0; i < reads.size(); i++) {
    if (reads[i].run != run) {
      run = reads[i].run;
      for (unsigned k = 0, n = 1 + unsigned(rng() % 3); k < n; k++) plan.push_back(-2);
    }
    uint64_t cap  = pace == Pace::DENSE ? 0 : pace == Pace::NEAR ? 6 : rng() % 24;
    uint64_t pass = std::min<uint64_t>(reads[i].gap, cap);
    for (uint64_t k = 0; k < pass; k++) plan.push_back(-1);
    if (pace == Pace::SPARSE && rng() % 4 == 0) {
      for (unsigned k = 0, n = unsigned(rng() % 6); k < n; k++) plan.push_back(-2);
    }
    plan.push_back(int(i));
  }
  return plan;
}

// Issues the plan under the read credit and presents the summary of every
// failing read F cycles after its issue. Stops early after max_cycles, with
// reads still in flight.
static void feed(Bench& b, const Shape& sh, const std::vector<FailRead>& reads,
                 const std::vector<int>& plan, uint64_t max_cycles, MapResult& r,
                 const ErrFn& err) {
  const unsigned F = sh.inflight();
  std::deque<std::pair<uint64_t, int>> pipe;
  size_t   p     = 0;
  unsigned stall = 0;
  for (uint64_t cyc = 0; (p < plan.size() || !pipe.empty()) && cyc < max_cycles; cyc++) {
    unsigned inflight = unsigned(pipe.size());
    int present = -3;
    if (!pipe.empty() && pipe.front().first + F == b.cycle) {
      present = pipe.front().second;
      pipe.pop_front();
    }
    r.max_inflight      = std::max(r.max_inflight, inflight);
    b.top->inflight_i   = inflight;
    b.top->fsum_valid_i = 0;
    b.top->eval();
    bool credit = b.top->credit_o;

    if (p < plan.size()) {
      int op = plan[p];
      if (op == -2) {
        p++;
      } else if (credit) {
        pipe.push_back({b.cycle, op});
        p++;
        stall = 0;
      } else {
        r.held++;
        if (++stall > 4096) {
          err("credit_o low for 4096 cycles with " + std::to_string(inflight) + " reads in flight");
          return;
        }
      }
    }
    if (present >= 0) {
      Summary s = make_summary(reads[present], sh);
      b.drive(s);
      r.summaries++;
      if (g_trace) {
        std::printf("    cycle %llu: summary run %u spare_row %u idx %u prow %u count %u pos %u %u"
                    " | inflight %u credit %u busy %u\n",
                    static_cast<unsigned long long>(b.cycle), s.run, s.spare_row, s.spare_idx,
                    s.prow, s.count, s.pos0, s.pos1, inflight, credit, unsigned(b.top->busy_o));
      }
    }
    b.tick();
    b.top->fsum_valid_i = 0;
  }
  b.top->inflight_i = 0;
}

MapResult run_map(Bench& b, const FaultMap& map, const MapOpts& o) {
  MapResult r;
  std::mt19937_64 rng(o.seed);
  const Shape&   sh      = map.shape;
  const unsigned W       = sh.width;
  const int      asserts = b.assertions();
  const uint64_t start   = b.cycle;
  ErrFn err = [&](const std::string& s) { r.errors.push_back(s); };

  begin_memory(b, sh, o.mem_id, err, o.start_now);
  std::vector<bool> detected;
  std::vector<FailRead> reads = all_reads(map, map.seed, &detected);
  for (size_t c = 0; c < detected.size(); c++) {
    if (!detected[c]) err("testbench: injected cell " + std::to_string(c) + " never fails a read");
  }
  r.ref            = reference_analysis(map, reads);
  r.ref_repairable = r.ref.repairable;
  r.ref_reason     = r.ref.reason;
  feed(b, sh, reads, plan_reads(reads, o.pace, rng), UINT64_MAX, r, err);

  // Queue drain, then the analysis request
  if (o.drain_wait) {
    for (int i = 0; i < 200; i++) b.tick();
    for (unsigned n = 0; n < QUEUE_LIMIT; n++) {
      b.top->inflight_i = n;
      b.top->eval();
      if (!b.top->credit_o) {
        err("credit_o low with an idle analyzer and " + std::to_string(n) + " reads in flight");
        break;
      }
    }
    b.top->inflight_i = QUEUE_LIMIT;
    b.top->eval();
    if (b.top->credit_o) err("credit_o high with 12 reads in flight");
    b.top->inflight_i = 0;
    b.top->eval();
  } else {
    for (unsigned k = 0, n = unsigned(rng() % 3); k < n; k++) b.tick();
  }
  if (b.top->done_o) err("done_o high before analyze_i");
  if (g_trace) std::printf("    cycle %llu: analyze_i\n", static_cast<unsigned long long>(b.cycle));
  b.top->analyze_i = 1;
  b.tick();
  b.top->analyze_i = 0;
  b.top->eval();
  unsigned n = 1;
  while (!b.top->done_o && n < 20000) {
    b.tick();
    n++;
  }
  r.analysis_cycles = n;
  if (g_trace) {
    std::printf("    cycle %llu: done_o after %u cycles, repairable %u row_used %u io_used %u\n",
                static_cast<unsigned long long>(b.cycle), n, unsigned(b.top->res_repairable_o),
                unsigned(b.top->res_row_used_o), unsigned(b.top->res_io_used_o));
  }
  if (!b.top->done_o) {
    err("no done_o within 20000 cycles of analyze_i");
    r.cycles = b.cycle - start;
    return r;
  }
  if (n > ANALYSIS_BUDGET) {
    err("analysis took " + std::to_string(n) + " cycles, over the 512 of specification 3.2");
  }
  for (int i = 0; i < 2; i++) {
    b.tick();
    if (!b.top->done_o) err("done_o fell before mem_start_i");
  }
  r.finished = true;

  // Result
  r.dut_repairable = b.top->res_repairable_o;
  r.bad_spares     = b.top->res_bad_spares_o;
  r.row_used       = b.top->res_row_used_o;
  r.row[0]         = b.top->res_row0_o;
  r.row[1]         = b.top->res_row1_o;
  r.io_used        = b.top->res_io_used_o;
  r.io[0]          = b.top->res_io0_o;
  r.io[1]          = b.top->res_io1_o;
  r.repair         = decode_repair(b.top->repair_o);
  r.exh            = exhaustive(map);

  if (!b.top->res_needs_repair_o) err("needs_repair clear after failing main reads");
  unsigned bad = bad_spares(map);
  if (r.bad_spares != bad) err("bad_spares " + hex(r.bad_spares) + ", expected " + hex(bad));
  if (r.ref.bad_spares != bad) {
    err("testbench: reference analyzer bad spares " + hex(r.ref.bad_spares) + ", map " + hex(bad));
  }

  // Result against the reference analyzer: rows and IOs of the used spares
  bool same = r.dut_repairable == r.ref.repairable;
  if (same && r.dut_repairable) {
    same = r.row_used == r.ref.row_used && r.io_used == r.ref.io_used;
    for (unsigned k = 0; k < 2 && same; k++) {
      if (((r.row_used >> k) & 1u) && r.row[k] != r.ref.row[k]) same = false;
      if (((r.io_used >> k) & 1u) && r.io[k] != r.ref.io[k]) same = false;
    }
  }
  if (!same) {
    r.ref_differs = true;
    err("analyzer result " + r.dut_text() + " differs from the reference analyzer " + r.ref_text());
  }
  std::vector<std::string> left;
  if (r.dut_repairable) {
    std::string problem;
    Repair expect = repair_from_result(r, W, &problem);
    if (!problem.empty()) err(problem);
    for (int k = 0; k < 2; k++) {
      if (((r.row_used >> k) & 1u) && r.row[k] >= sh.rows()) {
        err("spare row " + std::to_string(k) + " on row " + std::to_string(r.row[k]) +
            " outside the memory");
      }
      if (((r.io_used >> k) & 1u) && r.io[k] >= W) {
        err("spare column " + std::to_string(k) + " on IO " + std::to_string(r.io[k]) +
            " outside the width");
      }
    }
    if (!same_repair(expect, r.repair)) {
      err("repair_o " + to_string(r.repair) + " does not encode the result, expected " +
          to_string(expect));
    }
    left = uncovered(map, r.repair);
    for (const std::string& s : left) err("claimed repair leaves a failing cell: " + s);
    if (!r.exh.repairable) {
      err("analyzer claims repairable, the exhaustive allocator finds no repair");
    }
  }
  r.good_claim = r.dut_repairable && left.empty();
  r.miss       = r.exh.repairable && !r.dut_repairable;

  // Signature offer
  enum { PENDING, TAKEN, ABORTED } state = PENDING;
  unsigned status = (r.dut_repairable && left.empty() && !o.verify_fails) ? RES_REPAIRED : RES_FAIL;
  uint64_t loaded = r.dut_repairable ? uint64_t(b.top->repair_o) : 0;
  uint64_t sig    = signature(o.mem_id, status, loaded);
  b.top->eval();
  if (b.top->sig_valid_o) err("sig_valid_o high before the offer");
  b.top->status_i = status;
  b.top->offer_i  = 1;
  unsigned seen_valid = 0;
  bool     hold       = false;
  uint64_t held_sig   = 0;
  int      mark       = -1;
  int      done_at    = -1;
  bool     reported   = false;
  for (int c = 0; c < 96; c++) {
    bool abort_now = false;
    switch (o.sig) {
      case SigMode::READY_FIRST: b.top->sig_ready_i = 1; break;
      case SigMode::DELAYED: b.top->sig_ready_i = seen_valid >= o.ready_delay; break;
      case SigMode::ABORT:
        abort_now          = state == PENDING && seen_valid > o.abort_after;
        b.top->sig_ready_i = state == ABORTED;
        break;
    }
    b.top->abort_i = abort_now;
    b.top->eval();
    bool     valid = b.top->sig_valid_o;
    bool     ready = b.top->sig_ready_i;
    uint64_t s     = b.top->sig_o;

    if (state != PENDING && valid && !reported) {
      err(state == TAKEN ? "sig_valid_o high again after the transfer"
                         : "sig_valid_o high after abort_i");
      reported = true;
    }
    if (hold && !(valid && s == held_sig)) {
      err("signature dropped or changed before sig_ready_i");
    }
    if (state == PENDING && valid && s != sig) err("sig_o " + hex(s) + ", expected " + hex(sig));
    if (b.top->offer_done_o && done_at < 0) {
      done_at = c;
      if (o.sig != SigMode::ABORT && state == PENDING && !(valid && ready)) {
        err("offer_done_o before the signature was taken");
      }
    }
    hold     = state == PENDING && valid && !ready && !abort_now;
    held_sig = s;
    if (state == PENDING && valid && ready && !abort_now) {
      state = TAKEN;
      mark  = c;
    }
    if (abort_now) {
      state = ABORTED;
      mark  = c;
    }
    if (valid) seen_valid++;
    b.tick();
    b.top->offer_i = 0;
    b.top->abort_i = 0;
    if (state != PENDING && c >= mark + 8) break;
  }
  b.top->sig_ready_i = 0;
  b.top->eval();
  if (seen_valid == 0) {
    err("no signature offered within 96 cycles");
  } else if (o.sig != SigMode::ABORT) {
    if (state != TAKEN) err("signature never taken");
    if (done_at < 0 || done_at > mark + 3) err("offer_done_o missing after the transfer");
    if (uint64_t(b.top->last_sig_o) != sig) {
      err("last_sig_o " + hex(b.top->last_sig_o) + ", expected " + hex(sig));
    }
  }
  if (b.top->spare_health_o != bad) {
    err("spare_health_o " + hex(b.top->spare_health_o) + ", expected " + hex(bad));
  }
  if (!b.top->done_o) err("done_o fell before mem_start_i");

  if (b.assertions() != asserts) {
    err(std::to_string(b.assertions() - asserts) + " RTL assertion failures");
  }
  r.cycles = b.cycle - start;
  return r;
}

// =============================================================================
// Directed maps
// =============================================================================
static Shape directed_shape(bool permuted) {
  return make_shape(permuted ? "64x4x32 permuted" : "64x4x32", 8, 2, 32, 3, 0, permuted,
                    permuted ? 0x09 : 0, permuted ? 3 : 0);
}

class Builder {
 public:
  Builder(const Shape& sh, const std::string& what) {
    map_.shape = sh;
    map_.seed  = 77;
    map_.defects.push_back(what);
  }
  Builder& cell(int spare, uint32_t row, uint32_t mux, uint32_t col, Kind kind = Kind::SA1,
                unsigned bkg = 0, unsigned elem = 0) {
    Cell c;
    c.spare = spare;
    c.row   = row;
    c.mux   = mux;
    c.col   = col;
    c.kind  = kind;
    c.bkg   = bkg;
    c.elem  = elem;
    map_.add(c);
    return *this;
  }
  Builder& at(uint32_t row, uint32_t mux, uint32_t col, Kind kind = Kind::SA1) {
    return cell(-1, row, mux, col, kind);
  }
  Builder& late(uint32_t row, uint32_t mux, uint32_t col, unsigned bkg, unsigned elem) {
    return cell(-1, row, mux, col, Kind::LATE, bkg, elem);
  }
  Builder& wordline(uint32_t row, bool spare_cols) {
    for (uint32_t m = 0; m < map_.shape.muxes(); m++) {
      for (uint32_t c = 0; c < map_.shape.width + (spare_cols ? 2 : 0); c++) {
        at(row, m, c, (c + m) % 2 ? Kind::SA0 : Kind::SA1);
      }
    }
    return *this;
  }
  Builder& bitline(uint32_t col, bool spare_rows) {
    for (uint32_t m = 0; m < map_.shape.muxes(); m++) {
      for (uint32_t r = 0; r < map_.shape.rows(); r++) at(r, m, col, r % 3 ? Kind::SA1 : Kind::SA0);
      if (spare_rows) {
        cell(0, 0, m, col);
        cell(1, 0, m, col, Kind::SA0);
      }
    }
    return *this;
  }
  FaultMap map() const { return map_; }

 private:
  FaultMap map_;
};

struct Test {
  std::string                               name;
  std::function<bool(Bench&, std::string&)> run;
};

static std::string join(const std::vector<std::string>& v, size_t limit = 6) {
  std::string out;
  for (size_t i = 0; i < v.size() && i < limit; i++) out += (i ? "; " : "") + v[i];
  if (v.size() > limit) out += "; ... (" + std::to_string(v.size()) + " in all)";
  return out;
}

// Runs one directed map and checks the expected outcome against both the
// analyzer and the exhaustive allocator
static bool directed(Bench& b, const FaultMap& map, bool expect, const MapOpts& o,
                     std::string& detail) {
  MapResult r = run_map(b, map, o);
  std::vector<std::string> errs = r.errors;
  if (r.finished) {
    if (r.exh.repairable != expect) {
      errs.push_back(std::string("testbench: exhaustive allocator says ") +
                     (r.exh.repairable ? "repairable" : "unrepairable"));
    }
    if (r.dut_repairable != expect) {
      errs.push_back(std::string("analyzer reports ") +
                     (r.dut_repairable ? "repairable" : "unrepairable") + ", expected " +
                     (expect ? "repairable" : "unrepairable"));
    }
  }
  std::ostringstream out;
  out << r.summaries << " summaries, " << r.held << " cycles held, analysis "
      << r.analysis_cycles << " cycles";
  if (r.finished) out << ", " << r.dut_text();
  if (!errs.empty()) {
    out << "\n    " << join(errs, 12) << "\n" << map.describe();
    if (r.exh.repairable) out << "    exhaustive solution: " << to_string(r.exh.repair) << "\n";
    out << "    reference analyzer: "
        << (r.ref_repairable ? std::string("repairable") : "unrepairable, " + r.ref_reason) << "\n";
    b.reset();
  }
  detail = out.str();
  return errs.empty();
}

static std::vector<Test> directed_tests() {
  std::vector<Test> t;
  const Shape plain = directed_shape(false);
  const Shape perm  = directed_shape(true);
  const unsigned W  = plain.width;
  const unsigned B  = plain.backgrounds();

  t.push_back({"three_isolated_cells", [=](Bench& b, std::string& d) {
    FaultMap m = Builder(perm, "three isolated stuck cells")
                     .at(3, 0, 5).at(10, 1, 17, Kind::SA0).at(20, 2, 29).map();
    return directed(b, m, true, MapOpts(), d);
  }});

  t.push_back({"eight_stored_then_row_must_repair", [=](Bench& b, std::string& d) {
    // Eight cells fail in the first element, the ninth only under background 1
    FaultMap m = Builder(perm, "eight stored cells, a ninth makes row 1 must-repair")
                     .at(1, 0, 1).at(1, 0, 2).at(2, 0, 4).at(2, 0, 5)
                     .at(3, 0, 10).at(4, 0, 10).at(5, 0, 11).at(6, 0, 11)
                     .late(1, 1, 3, 1, 1).map();
    return directed(b, m, true, MapOpts(), d);
  }});

  t.push_back({"one_read_two_cells_onto_seven", [=](Bench& b, std::string& d) {
    FaultMap m = Builder(perm, "seven stored cells, one read adds two cells in row 1")
                     .at(1, 0, 1).at(2, 0, 4).at(2, 0, 5)
                     .at(3, 0, 10).at(4, 0, 10).at(5, 0, 11).at(6, 0, 11)
                     .late(1, 1, 2, 1, 1).late(1, 1, 3, 1, 1).map();
    return directed(b, m, true, MapOpts(), d);
  }});

  t.push_back({"wordline_and_bitline", [=](Bench& b, std::string& d) {
    FaultMap m = Builder(perm, "bad wordline 7 and bad bitline 12, through the spares")
                     .wordline(7, true).bitline(12, true).map();
    return directed(b, m, true, MapOpts(), d);
  }});

  t.push_back({"two_wordlines_and_a_cell", [=](Bench& b, std::string& d) {
    FaultMap m = Builder(perm, "bad wordlines 7 and 20, bad cell at row 40 IO 5")
                     .wordline(7, true).wordline(20, true).at(40, 1, 5).map();
    return directed(b, m, true, MapOpts(), d);
  }});

  // Column 14 reaches three cells in the final element of the last pass, the
  // cascade takes rows and columns, and row 9 IO 27 fails only in the read
  // right behind the trigger.
  auto cascade = [=](Pace pace) {
    return [=](Bench& b, std::string& d) {
      Builder bl(plain, "must-repair cascade in the final element, cell seen by one read");
      bl.at(1, 0, 3).at(1, 0, 9).at(4, 0, 20).at(5, 0, 20).at(2, 0, 14).at(3, 0, 14);
      for (uint32_t m = 0; m < 4; m++) bl.late(8, m, 14, B - 1, 5);
      for (uint32_t r = 9; r <= 16; r++) bl.late(r, 0, 14, B - 1, 5);
      bl.late(9, 0, 27, B - 1, 5);
      MapOpts o;
      o.pace = pace;
      return directed(b, bl.map(), true, o, d);
    };
  };
  t.push_back({"cascade_back_to_back_dense", cascade(Pace::DENSE)});
  t.push_back({"cascade_back_to_back_march", cascade(Pace::NEAR)});

  t.push_back({"spare_row_defect_other_row_used", [=](Bench& b, std::string& d) {
    FaultMap m = Builder(perm, "bad wordline 10, spare row 0 fails at column 5")
                     .wordline(10, false).cell(0, 0, 1, 5, Kind::SA0).map();
    return directed(b, m, true, MapOpts(), d);
  }});

  t.push_back({"spare_row_defect_both_rows_needed", [=](Bench& b, std::string& d) {
    FaultMap m = Builder(perm, "bad wordlines 10 and 30, spare row 0 fails at column 5, cell on IO 5")
                     .wordline(10, false).wordline(30, false).cell(0, 0, 1, 5, Kind::SA0)
                     .at(45, 0, 5).map();
    return directed(b, m, true, MapOpts(), d);
  }});

  t.push_back({"dead_spare_column_behind_must_repair_io", [=](Bench& b, std::string& d) {
    Builder bl(perm, "bitline on IO W-2, spare column 0 dead");
    bl.bitline(W - 2, false);
    for (uint32_t r = 0; r < plain.rows(); r++) bl.at(r, r % 4, W, Kind::SA0);
    return directed(b, bl.map(), true, MapOpts(), d);
  }});

  t.push_back({"spare_cells_seen_in_pass_b", [=](Bench& b, std::string& d) {
    // Spare column 1 fails on the row of logical row 1 and spare row 0 at
    // column W-1, cells that only spare pass B reads.
    Builder bl(perm, "bitlines 3 and 7, spare column 1 fails on logical row 1, spare row 0 at W-1");
    bl.bitline(3, false).bitline(7, false);
    bl.at(perm.phys_row(1), 2, W + 1, Kind::SA0).cell(0, 0, 3, W - 1);
    return directed(b, bl.map(), true, MapOpts(), d);
  }});

  // A spare-row cell at the crossing with a spare column belongs to the
  // spare row alone, so the spare column keeps its single failing row.
  t.push_back({"spare_row_crossing_at_w_plus_1", [=](Bench& b, std::string& d) {
    Builder bl(perm, "bitlines 3 and 7, spare row 0 fails at W+1, spare column 1 and IO 15 fail on row 40");
    bl.bitline(3, false).bitline(7, false);
    bl.cell(0, 0, 1, W + 1).at(40, 2, W + 1, Kind::SA0).at(40, 0, 15);
    return directed(b, bl.map(), true, MapOpts(), d);
  }});

  t.push_back({"spare_row_crossing_at_w", [=](Bench& b, std::string& d) {
    Builder bl(perm, "bitlines 3 and 7, spare row 1 fails at W, spare column 0 and IO 15 fail on row 40");
    bl.bitline(3, false).bitline(7, false);
    bl.cell(1, 0, 2, W, Kind::SA0).at(40, 1, W).at(40, 0, 15);
    return directed(b, bl.map(), true, MapOpts(), d);
  }});

  t.push_back({"three_failing_columns_unrepairable", [=](Bench& b, std::string& d) {
    Builder bl(perm, "IOs 4, 9 and 17 fail on five rows each");
    for (uint32_t r : {2u, 11u, 23u, 40u, 58u}) bl.at(r, 0, 4).at(r + 1, 1, 9).at(r, 3, 17);
    return directed(b, bl.map(), false, MapOpts(), d);
  }});

  t.push_back({"failing_column_spare_columns_dead", [=](Bench& b, std::string& d) {
    Builder bl(perm, "IO 6 fails on six rows, both spare columns fail on three rows");
    for (uint32_t r : {1u, 9u, 17u, 33u, 41u, 60u}) bl.at(r, 2, 6);
    for (uint32_t r : {5u, 25u, 50u}) bl.at(r, 0, W).at(r + 1, 1, W + 1);
    return directed(b, bl.map(), false, MapOpts(), d);
  }});

  t.push_back({"credit_and_drain", [=](Bench& b, std::string& d) {
    FaultMap m = Builder(perm, "partial bitline and cells, analysis after the queue drains")
                     .at(3, 0, 5).at(4, 0, 5).at(5, 0, 5).at(6, 0, 5).at(30, 2, 9).map();
    MapOpts o;
    o.drain_wait = true;
    o.pace       = Pace::DENSE;
    return directed(b, m, true, o, d);
  }});

  t.push_back({"fault_free_credit", [=](Bench& b, std::string& d) {
    b.idle_inputs();
    b.set_memory(perm, 1);
    b.mem_start();
    std::vector<std::string> errs;
    for (int cycle = 0; cycle < 40; cycle++) {
      unsigned n = unsigned(cycle % 12);
      b.top->inflight_i = n;
      b.top->eval();
      if (!b.top->credit_o) errs.push_back("credit_o low with " + std::to_string(n) + " reads in flight");
      b.tick();
    }
    b.top->inflight_i = 0;
    d = errs.empty() ? "credit high for 0 to 11 reads in flight with no summary" : join(errs);
    return errs.empty();
  }});

  // Three isolated stuck cells under each way of taking the signature
  const auto signature_test = [&](const char* name, SigMode sig, unsigned ready_delay,
                                  unsigned abort_after, bool verify_fails, unsigned mem_id) {
    t.push_back({name, [=](Bench& b, std::string& d) {
      FaultMap m = Builder(perm, "three isolated stuck cells").at(3, 0, 5).at(10, 1, 17).at(20, 2, 29).map();
      MapOpts o;
      o.sig          = sig;
      o.ready_delay  = ready_delay;
      o.abort_after  = abort_after;
      o.verify_fails = verify_fails;
      o.mem_id       = mem_id;
      return directed(b, m, true, o, d);
    }});
  };
  //             name                       signature             delay abort  verify memory
  signature_test("signature_ready_first",   SigMode::READY_FIRST,  2,    2,     false, 31);
  signature_test("signature_ready_late",    SigMode::DELAYED,      20,   2,     false, 17);
  signature_test("signature_abort",         SigMode::ABORT,        2,    4,     false, 3);
  signature_test("signature_verify_failed", SigMode::DELAYED,      5,    2,     true,  3);

  t.push_back({"signature_unrepairable", [=](Bench& b, std::string& d) {
    Builder bl(perm, "IOs 4, 9 and 17 fail on five rows each");
    for (uint32_t r : {2u, 11u, 23u, 40u, 58u}) bl.at(r, 0, 4).at(r + 1, 1, 9).at(r, 3, 17);
    MapOpts o;
    o.ready_delay = 7;
    o.mem_id      = 9;
    return directed(b, bl.map(), false, o, d);
  }});

  // The second memory needs all four spares, so a must-repair line or a
  // stored cell left from the first makes it unrepairable, and its result
  // must equal the reference analyzer's
  t.push_back({"mem_start_clears_state", [=](Bench& b, std::string& d) {
    // Half of a memory that marks IO 12 and row 30 must-repair, then a new memory
    FaultMap first = Builder(perm, "bitline 12 and wordline 30").bitline(12, false)
                         .wordline(30, false).map();
    std::vector<FailRead> reads = all_reads(first, first.seed, nullptr);
    std::vector<int> plan;
    std::vector<FailRead> half;
    for (size_t i = 0; i < reads.size() / 2; i++) {
      plan.push_back(int(i));
      half.push_back(reads[i]);
    }
    MapResult part;
    std::vector<std::string> errs;
    ErrFn err = [&](const std::string& s) { errs.push_back(s); };
    RefResult marked = reference_analysis(first, half);
    if (!(marked.repairable && (marked.row_used & 1u) && marked.row[0] == 30 &&
          (marked.io_used & 1u) && marked.io[0] == 12)) {
      errs.push_back("testbench: the first half does not make row 30 and IO 12 must-repair");
    }
    begin_memory(b, perm, 2, err);
    feed(b, perm, reads, plan, UINT64_MAX, part, err);
    b.tick();
    std::string more;
    FaultMap second = Builder(perm, "four isolated stuck cells, row 30 and IO 12 good")
                          .at(3, 0, 5).at(10, 1, 17).at(20, 2, 29).at(45, 3, 9).map();
    bool ok = directed(b, second, true, MapOpts(), more);
    d = errs.empty() ? more : join(errs) + "; " + more;
    return ok && errs.empty();
  }});

  t.push_back({"reset_mid_traffic", [=](Bench& b, std::string& d) {
    FaultMap first = Builder(perm, "bitline 12 and wordline 30").bitline(12, false)
                         .wordline(30, false).map();
    std::vector<FailRead> reads = all_reads(first, first.seed, nullptr);
    std::vector<int> plan;
    for (size_t i = 0; i < reads.size(); i++) plan.push_back(int(i));
    MapResult part;
    std::vector<std::string> errs;
    ErrFn err = [&](const std::string& s) { errs.push_back(s); };
    begin_memory(b, perm, 2, err);
    feed(b, perm, reads, plan, 40, part, err);
    b.idle_inputs();
    b.top->rst_ni = 0;
    b.tick();
    b.tick();
    b.top->eval();
    if (b.top->sig_valid_o) errs.push_back("sig_valid_o high in reset");
    if (b.top->done_o) errs.push_back("done_o high in reset");

    // The new memory starts in the first cycle after the reset ends
    b.top->rst_ni     = 1;
    b.top->inflight_i = 11;
    b.top->eval();
    if (b.top->done_o) errs.push_back("done_o high after the reset");
    if (!b.top->credit_o) errs.push_back("credit_o low after the reset with 11 reads in flight");
    b.top->inflight_i = 0;
    MapOpts o;
    o.start_now = true;
    std::string more;
    FaultMap second = Builder(perm, "four isolated stuck cells after a reset")
                          .at(3, 0, 5).at(10, 1, 17).at(20, 2, 29).at(45, 3, 9).map();
    bool ok = directed(b, second, true, o, more);
    d = errs.empty() ? more : join(errs) + "; " + more;
    return ok && errs.empty();
  }});
  t.push_back({"reset_with_signature_pending", [=](Bench& b, std::string& d) {
    FaultMap m = Builder(perm, "three isolated stuck cells").at(3, 0, 5).at(10, 1, 17).at(20, 2, 29).map();
    std::vector<FailRead> reads = all_reads(m, m.seed, nullptr);
    std::mt19937_64 rng(5);
    MapResult part;
    std::vector<std::string> errs;
    ErrFn err = [&](const std::string& s) { errs.push_back(s); };
    begin_memory(b, perm, 6, err);
    feed(b, perm, reads, plan_reads(reads, Pace::NEAR, rng), UINT64_MAX, part, err);
    b.top->analyze_i = 1;
    b.tick();
    b.top->analyze_i = 0;
    for (int i = 0; i < 600 && !b.top->done_o; i++) b.tick();
    b.top->status_i = RES_REPAIRED;
    b.top->offer_i  = 1;
    b.tick();
    b.top->offer_i = 0;
    for (int i = 0; i < 16 && !b.top->sig_valid_o; i++) b.tick();
    if (!b.top->sig_valid_o) errs.push_back("no signature offered");
    b.top->rst_ni = 0;
    b.top->eval();
    b.tick();
    b.top->sig_ready_i = 1;
    for (int i = 0; i < 3; i++) {
      b.top->eval();
      if (b.top->sig_valid_o) errs.push_back("sig_valid_o high in reset");
      b.tick();
    }
    b.top->rst_ni = 1;
    for (int i = 0; i < 4; i++) {
      b.top->eval();
      if (b.top->sig_valid_o) errs.push_back("sig_valid_o high after the reset");
      b.tick();
    }
    b.top->sig_ready_i = 0;
    b.top->eval();
    if (uint64_t(b.top->last_sig_o) != 0) errs.push_back("last_sig_o " + hex(b.top->last_sig_o) + " after the reset, expected 0");
    if (b.top->done_o) errs.push_back("done_o high after the reset");
    std::string more;
    bool ok = directed(b, m, true, MapOpts(), more);
    d = errs.empty() ? more : join(errs) + "; " + more;
    return ok && errs.empty();
  }});
  return t;
}

// =============================================================================
// Random maps
// =============================================================================
struct ShapeStats {
  uint64_t maps = 0, exh = 0, dut = 0, ref = 0, dut_only = 0, misses = 0, ref_misses = 0;
  uint64_t failed = 0, ref_differs = 0;
  uint64_t cycles = 0, held = 0;
};

struct RandomStats {
  std::vector<ShapeStats> shapes;
  uint64_t exh = 0, dut = 0, maps = 0, failed = 0, ref_differs = 0;
  bool     ran = false;
};

static RandomStats g_random;

static bool random_maps(Bench& b, uint64_t count, uint64_t seed, std::string& detail) {
  RandomStats& st = g_random;
  st              = RandomStats();
  st.ran          = true;
  const auto& shapes = random_shapes();
  st.shapes.resize(shapes.size());
  unsigned printed = 0;
  std::mt19937_64 rng(seed);
  for (uint64_t i = 0; i < count; i++) {
    FaultMap map = random_map(seed * 1000003ull + i);
    size_t si    = 0;
    while (si < shapes.size() && shapes[si].name != map.shape.name) si++;
    MapOpts o;
    unsigned p = unsigned(rng() % 100);
    o.pace        = p < 40 ? Pace::DENSE : p < 80 ? Pace::NEAR : Pace::SPARSE;
    p             = unsigned(rng() % 100);
    o.sig         = p < 30 ? SigMode::READY_FIRST : p < 95 ? SigMode::DELAYED : SigMode::ABORT;
    o.ready_delay = unsigned(rng() % 6);
    o.abort_after = unsigned(rng() % 4);
    o.mem_id      = unsigned(rng() % 32);
    o.drain_wait  = rng() % 20 == 0;
    o.seed        = rng();

    MapResult r = run_map(b, map, o);
    ShapeStats& ss = st.shapes[si];
    ss.maps++;
    ss.cycles += r.cycles;
    ss.held += r.held;
    st.maps++;
    if (r.finished && r.exh.repairable) {
      ss.exh++;
      st.exh++;
      if (r.good_claim) {
        ss.dut++;
        st.dut++;
      }
    }
    if (r.finished && r.exh.repairable && r.ref_repairable) ss.ref++;
    if (r.ref_differs) {
      ss.ref_differs++;
      st.ref_differs++;
    }
    if (r.good_claim && !r.ref_repairable) {
      ss.dut_only++;
      if (g_trace) {
        std::printf("  ANALYZER ONLY map %llu: analyzer %s\n%s    reference analyzer: %s\n",
                    static_cast<unsigned long long>(i), r.dut_text().c_str(),
                    map.describe().c_str(), r.ref_reason.c_str());
      }
    }
    if (r.miss) {
      ss.misses++;
      ss.ref_misses += r.ref_repairable ? 0 : 1;
      std::printf("  MISS map %llu (seed %llu): analyzer %s\n%s    exhaustive solution: %s\n"
                  "    reference analyzer: %s\n",
                  static_cast<unsigned long long>(i), static_cast<unsigned long long>(map.seed),
                  r.dut_text().c_str(), map.describe().c_str(), to_string(r.exh.repair).c_str(),
                  r.ref_repairable ? "repairable (design fault suspected)"
                                   : ("unrepairable, " + r.ref_reason).c_str());
    }
    if (!r.errors.empty()) {
      ss.failed++;
      st.failed++;
      if (printed++ < 20) {
        std::printf("  FAILED map %llu (seed %llu): %s\n    analyzer %s\n%s",
                    static_cast<unsigned long long>(i), static_cast<unsigned long long>(map.seed),
                    join(r.errors, 8).c_str(), r.finished ? r.dut_text().c_str() : "(no result)",
                    map.describe().c_str());
        if (r.exh.repairable) {
          std::printf("    exhaustive solution: %s\n", to_string(r.exh.repair).c_str());
        }
      } else {
        std::printf("  FAILED map %llu (seed %llu): %s\n", static_cast<unsigned long long>(i),
                    static_cast<unsigned long long>(map.seed), join(r.errors, 8).c_str());
      }
      b.reset();
    }
    std::fflush(stdout);
  }
  std::ostringstream out;
  out << st.maps << " maps, " << st.failed << " with a failed check, " << st.ref_differs
      << " with a result other than the reference analyzer's";
  for (size_t s = 0; s < shapes.size(); s++) {
    const ShapeStats& ss = st.shapes[s];
    out << "\n    " << shapes[s].name << ": " << ss.maps << " maps, " << ss.exh
        << " repairable (exhaustive), " << ss.dut << " repaired by the analyzer, " << ss.ref
        << " by the reference analyzer, " << ss.dut_only << " repaired by the analyzer alone, "
        << ss.misses << " misses (" << ss.ref_misses
        << " also missed by the reference), " << ss.ref_differs << " differ from the reference, "
        << ss.failed << " failed, " << ss.cycles
        << " cycles, " << ss.held << " held";
  }
  detail = out.str();
  return st.failed == 0 && st.maps == count;
}

}  // namespace bira

// =============================================================================
// Runner
// =============================================================================
int main(int argc, char** argv) {
  using namespace bira;
  uint64_t    maps = 10000;
  uint64_t    seed = 1;
  std::string only;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--maps") && i + 1 < argc) maps = std::strtoull(argv[++i], nullptr, 0);
    else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
    else if (!std::strcmp(argv[i], "--only") && i + 1 < argc) only = argv[++i];
    else if (!std::strcmp(argv[i], "--trace")) g_trace = true;
    else if (!std::strcmp(argv[i], "--trace-inputs")) g_trace_inputs = true;
  }

  Bench bench(argc, argv);
  std::vector<Test> tests;
  tests.push_back({"alloc_selfcheck", [](Bench&, std::string& d) {
    int n = alloc_selfcheck(d);
    while (!d.empty() && d.back() == '\n') d.pop_back();
    return n == 0;
  }});
  for (Test& t : directed_tests()) tests.push_back(t);
  tests.push_back({"random_maps", [&](Bench& b, std::string& d) { return random_maps(b, maps, seed, d); }});
  tests.push_back({"repair_rate", [&](Bench&, std::string& d) {
    if (!g_random.ran) {
      d = "random_maps did not run";
      return false;
    }
    double rate = g_random.exh ? 100.0 * double(g_random.dut) / double(g_random.exh) : 0.0;
    char buf[160];
    std::snprintf(buf, sizeof buf, "repair rate %.2f%% (%llu of %llu repairable maps), target 98%%",
                  rate, static_cast<unsigned long long>(g_random.dut),
                  static_cast<unsigned long long>(g_random.exh));
    d = buf;
    return g_random.exh > 0 && rate >= 98.0;
  }});

  unsigned passed = 0, failed = 0;
  for (Test& t : tests) {
    if (!only.empty() && t.name.find(only) == std::string::npos &&
        !(only == "random_maps" && t.name == "repair_rate")) {
      continue;
    }
    std::string detail;
    bool ok = false;
    try {
      ok = t.run(bench, detail);
    } catch (const std::exception& e) {
      detail = std::string("exception: ") + e.what();
    }
    std::printf("%s %s: %s\n", ok ? "PASS" : "FAIL", t.name.c_str(), detail.c_str());
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
