// =============================================================================
// cm_harness.cpp : clock, reset, bus models and monitors around the testbench
// =============================================================================

#include "cm_harness.h"
#include "cm_wide_port.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "Vcm_tb_top.h"
#include "Vcm_tb_top__Dpi.h"
#include "svdpi.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace cm {

namespace {

Harness* g_current = nullptr;

constexpr unsigned kMaxPortMessages = 8;
constexpr size_t kMacroLogCap = 2'000'000;
constexpr uint64_t kReturnSettle = 16;

uint64_t fnv(const std::string& s) {
  uint64_t h = 1469598103934665603ull;
  for (char c : s) h = (h ^ uint8_t(c)) * 1099511628211ull;
  return h;
}

}  // namespace

Harness* current_harness() { return g_current; }

std::vector<TestInfo>& test_registry() {
  static std::vector<TestInfo> r;
  return r;
}

// =============================================================================
// Construction
// =============================================================================
Harness::Harness(unsigned table_sel, const std::string& test, uint64_t seed, uint64_t cycle_limit,
                 int argc, char** argv)
    : table_sel_(table_sel),
      test_(test),
      seed_(seed ^ fnv(test)),
      cycle_limit_(cycle_limit),
      rng_(seed ^ fnv(test) ^ 0x5eedull) {
  ctx_ = std::make_unique<VerilatedContext>();
  ctx_->commandArgs(argc, argv);
  if (!ctx_->commandArgsPlusMatch("verilator+rand+reset+")[0]) ctx_->randReset(2);
  ctx_->randSeed(int(ctx_->randSeed() + (seed_ & 0xffff)));
  ctx_->fatalOnError(false);
  // Assertions are switched on once the reset has settled the random state
  ctx_->assertOn(false);
  g_current = this;

  macros_.resize(kNumMems);
  macro_seed_.assign(kNumMems, 0);
  collar_.resize(kNumMems);
  func_.resize(kNumMems);
  pending_collar_rst_.assign(kNumMems, -1);
  pending_collar_rst_high_.assign(kNumMems, false);
  for (unsigned id : present()) reseed_macro(id, seed_ * 1000003ull + id);

  top_ = std::make_unique<Vcm_tb_top>(ctx_.get(), "top");
  top_->clk_i          = 0;
  top_->rst_ni         = 0;
  top_->collar_rst_ni  = 0;
  top_->psel_i         = 0;
  top_->penable_i      = 0;
  top_->start_i        = 0;
  top_->fuse_valid_i   = 0;
  top_->func_ce_i      = 0;
  top_->sig_ready_i    = 1;
  top_->exp_ready_i    = 1;
  rst_in_              = false;
  eval();
  capture_sel();

  if (table_entries_seen_ != kNumMems)
    error("table check: %u of %u entries seen from the SystemVerilog top", table_entries_seen_,
          kNumMems);
  if (macro_inits_seen_ != present().size())
    error("table check: %u macro shells for %zu present memories", macro_inits_seen_,
          present().size());
  const std::vector<unsigned> st = stages_from_placement(stage_after());
  for (unsigned id : present())
    if (st[id] != mem(id).stages)
      error("table check: memory %u stages field %u, placement gives %u", id, mem(id).stages,
            st[id]);

  reset();
}

Harness::~Harness() {
  if (top_) top_->final();
  top_.reset();
  if (g_current == this) g_current = nullptr;
}

const MemTable& Harness::table() const { return table_sel_ ? chip_table() : test_table(); }

const std::vector<StageKind>& Harness::stage_after() const {
  return table_sel_ ? chip_stage_after() : test_stage_after();
}

std::vector<unsigned> Harness::present() const {
  std::vector<unsigned> v;
  for (unsigned i = 0; i < kNumMems; ++i)
    if (table()[i].present) v.push_back(i);
  return v;
}

MacroModel& Harness::macro(unsigned id) {
  if (id >= kNumMems || !macros_[id]) throw std::out_of_range("no macro at this memory ID");
  return *macros_[id];
}

void Harness::reseed_macro(unsigned id, uint64_t seed) {
  Repair keep;
  if (macros_.at(id)) keep = macros_[id]->repair();
  macros_[id] = std::make_unique<MacroModel>(mem(id), seed);
  macros_[id]->set_repair(keep);
  macro_seed_[id] = seed;
}

// =============================================================================
// Checks
// =============================================================================
void Harness::check_sim_errors() {
  if (!ctx_->gotError()) return;
  ctx_->gotError(false);
  ctx_->gotFinish(false);
  // Assertions fire on the random initial state until the reset has settled
  if (!checks_on_) return;
  error("simulation reported an error (assertion or $error, printed above)");
  // A property that keeps failing prints every cycle, so the test ends here
  throw Watchdog("stopped at the first simulation error");
}

// =============================================================================
// Clock
// =============================================================================
void Harness::eval() {
  ctx_->timeInc(1);
  top_->eval();
}

void Harness::cycle(unsigned n) {
  for (unsigned i = 0; i < n; ++i) {
    low_phase();
    sample_phase();
    rising_edge();
    high_phase();
    falling_edge();
  }
}

bool Harness::wait_until(const std::function<bool()>& cond, uint64_t max_cycles) {
  for (uint64_t i = 0; i < max_cycles; ++i) {
    if (cond()) return true;
    cycle();
  }
  return cond();
}

void Harness::low_phase() {
  // Resets
  if (pending_rst_ >= 0 && !pending_rst_high_) {
    const bool v = pending_rst_ != 0;
    if (rst_in_ && !v) on_pin_fall();
    rst_in_       = v;
    top_->rst_ni  = v;
    pending_rst_  = -1;
  }
  for (unsigned id = 0; id < kNumMems; ++id) {
    if (pending_collar_rst_[id] < 0 || pending_collar_rst_high_[id]) continue;
    const uint32_t m = 1u << id;
    collar_rst_ = pending_collar_rst_[id] ? (collar_rst_ | m) : (collar_rst_ & ~m);
    pending_collar_rst_[id] = -1;
    ret_dontcare_until_ = cycle_ + kReturnSettle;
  }
  top_->collar_rst_ni = collar_rst_;

  // Pins and bus models
  top_->start_i = start_pin_;
  apb_drive();

  if (!fuse_queue_.empty()) {
    const FuseTxn& f    = fuse_txn_[fuse_queue_.front()];
    top_->fuse_valid_i  = 1;
    top_->fuse_mem_i    = f.mem;
    top_->fuse_repair_i = f.repair.pack();
  } else {
    top_->fuse_valid_i  = 0;
    top_->fuse_mem_i    = rng_.below(32);
    top_->fuse_repair_i = rng_.next() & ((uint64_t{1} << kRepairW) - 1);
  }

  // Functional ports: idle ones carry random address and data
  uint32_t ce = 0;
  uint32_t we = 0;
  for (unsigned id = 0; id < kNumMems; ++id) {
    FuncDrive& f = func_[id];
    if (!f.active && mem(id).present && ((traffic_mask_ >> id) & 1u) && rng_.below(100) < traffic_pct_) {
      f.active = true;
      f.we     = rng_.chance(50);
      f.addr   = rng_.below(mem(id).words());
      f.data   = rng_.word(mem(id).width);
    }
    const bool active = f.active && mem(id).present;
    const uint32_t addr = active ? f.addr : rng_.below(1u << kAddrW);
    const Word data     = active ? f.data : rng_.word(kMaxWidth);
    if (active) ce |= 1u << id;
    if (active ? f.we : rng_.chance(50)) we |= 1u << id;
    set_field(top_->func_addr_i, id * kAddrW, kAddrW, addr);
    set_word(top_->func_wdata_i, id * kMaxWidth, data);
    f.active = false;
  }
  top_->func_ce_i = ce;
  top_->func_we_i = we;

  top_->sig_ready_i = rng_.below(100) < sig_ready_pct_;
  top_->exp_ready_i = rng_.below(100) < exp_ready_pct_;

  eval();
  if (fall_cond_ && rst_in_ && pending_rst_ < 0 && fall_cond_(*this)) fall_between_edges();
  check_sel_stable("between edges, clock low");
  check_sim_errors();
}

void Harness::rst_low_when(std::function<bool(Harness&)> cond) {
  fall_cond_ = std::move(cond);
  pin_fall_  = PinFall();
}

// The return channel settles again, and a master reset with the controller
// leaves the bus
void Harness::on_pin_fall() {
  ret_dontcare_until_ = cycle_ + kReturnSettle;
  if (apb_with_rst_) apb_master_reset();
}

// The inputs of the cycle are evaluated with the input high, then it falls
// and the controller is evaluated again before the edge
void Harness::fall_between_edges() {
  pin_fall_.fired  = true;
  pin_fall_.cycle  = cycle_;
  pin_fall_.before = snapshot();
  fall_cond_       = nullptr;
  rst_in_          = false;
  top_->rst_ni     = 0;
  on_pin_fall();
  eval();
  pin_fall_.after = snapshot();
}

PortSnapshot Harness::snapshot() const {
  PortSnapshot p;
  p.pready     = top_->pready_o;
  p.fuse_ready = top_->fuse_ready_o;
  p.sig_valid  = top_->sig_valid_o;
  p.exp_valid  = top_->exp_valid_o;
  p.done       = top_->done_o;
  p.go         = top_->go_o;
  p.irq        = top_->irq_o;
  return p;
}

std::string PortSnapshot::handshake_changes(const PortSnapshot& o) const {
  std::string s;
  note_change(s, pready, o.pready, "pready_o");
  note_change(s, fuse_ready, o.fuse_ready, "fuse_ready_o");
  note_change(s, sig_valid, o.sig_valid, "sig_valid_o");
  note_change(s, exp_valid, o.exp_valid, "exp_valid_o");
  return s;
}

void Harness::sample_phase() {
  const bool in_reset = !rst_s2_;

  // Ports closed while the controller's internal reset is active
  if (checks_on_ && in_reset) {
    if (top_->pready_o) check(false, "PREADY high during the controller reset");
    if (top_->fuse_ready_o) check(false, "fuse ready high during the controller reset");
    if (top_->exp_valid_o) check(false, "export valid high during the controller reset");
    if (top_->sig_valid_o) check(false, "signature valid high during the controller reset");
  }

  apb_sample();

  // Fuse port
  if (top_->fuse_valid_i && top_->fuse_ready_o && !fuse_queue_.empty()) {
    FuseTxn& f      = fuse_txn_[fuse_queue_.front()];
    f.done          = true;
    f.accept_cycle  = cycle_;
    fuse_sel_at_    = cycle_ + 2;
    fuse_sel_mem_   = f.mem;
    fuse_queue_.pop_front();
  }

  // Sinks, with the hold rule of valid and payload outside the reset
  const uint64_t sig_value = top_->sig_o & ((uint64_t{1} << 55) - 1);
  const unsigned exp_value = (top_->exp_data_o & 0xfu) | (unsigned(top_->exp_first_o) << 4) |
                             (unsigned(top_->exp_last_o) << 5);
  if (!in_reset) {
    if (sig_waiting_ && !top_->sig_valid_o) ++sig_withdrawals_;
    if (sig_waiting_ && top_->sig_valid_o && sig_value != sig_waiting_value_) ++sig_changes_;
    if (exp_waiting_ && !top_->exp_valid_o) ++exp_withdrawals_;
    if (exp_waiting_ && top_->exp_valid_o && exp_value != exp_waiting_value_) ++exp_changes_;
  }
  sig_waiting_ = top_->sig_valid_o && !top_->sig_ready_i && !in_reset;
  exp_waiting_ = top_->exp_valid_o && !top_->exp_ready_i && !in_reset;
  sig_waiting_value_ = sig_value;
  exp_waiting_value_ = exp_value;
  // The outputs are known only once the power-on reset has asserted
  if (checks_on_ && top_->sig_valid_o) {
    ++sig_valid_cycles_;
    if (top_->sig_ready_i) {
      ++sig_transfers_;
      sig_log_.push_back(SigTransfer{cycle_, sig_value});
    }
  }
  if (checks_on_ && top_->exp_valid_o) {
    ++exp_valid_cycles_;
    if (top_->exp_ready_i) {
      ++exp_transfers_;
      exp_beats_.push_back(ExpBeat{cycle_, top_->exp_data_o & 0xfu, bool(top_->exp_first_o),
                                   bool(top_->exp_last_o)});
    }
  }

  // A run ends after its release, so done never shows with a memory in test
  if (checks_on_ && top_->done_o && ((top_->tbus_sel_o >> 7) & 1u) && done_sel_errors_ < 1) {
    ++done_sel_errors_;
    error("done high while the selection still has test enable (0x%02x)",
          unsigned(top_->tbus_sel_o));
  }

  // Run events
  if (checks_on_) {
    if (top_->done_o && !done_seen_) ++done_rises_;
    const bool ten = (top_->tbus_sel_o >> 7) & 1u;
    if (ten && !test_en_seen_) ++test_selects_;
    test_en_seen_ = ten;
  }
  done_seen_ = top_->done_o;
  if (on_sample) on_sample(*this);

  // Controller-side bus log
  const unsigned cmd = unsigned(get_field(top_->tbus_req_o, 270, 2));
  if (cmd != 0) {
    BusOp op;
    op.cycle = cycle_;
    op.where = -1;
    op.sel   = Sel::from_bits(top_->tbus_sel_o);
    op.cmd   = Cmd(cmd);
    op.addr  = uint32_t(get_field(top_->tbus_req_o, 256, kAddrW));
    op.data  = get_word(top_->tbus_req_o, 0);
    bus_log_.push_back(op);
  }

  if (checks_on_) check_bus_fields();
  prev_sel_ = top_->tbus_sel_o;

  // Return channel: the OR of the reads due in this cycle, zero otherwise
  Word expected = zero_word();
  for (size_t i = 0; i < pending_ret_.size();) {
    if (pending_ret_[i].cycle == cycle_) {
      expected = or_word(expected, pending_ret_[i].data);
      pending_ret_[i] = pending_ret_.back();
      pending_ret_.pop_back();
    } else if (pending_ret_[i].cycle < cycle_) {
      pending_ret_[i] = pending_ret_.back();
      pending_ret_.pop_back();
    } else {
      ++i;
    }
  }
  if (checks_on_ && cycle_ >= ret_dontcare_until_) {
    const Word seen = get_word(top_->tbus_rdata_o, 0);
    ++return_checks_;
    if (seen != expected && port_errors_ < kMaxPortMessages) {
      ++port_errors_;
      error("return channel: seen %s, expected %s", to_hex(seen, 64).c_str(),
            to_hex(expected, 64).c_str());
    }
  }
}

void Harness::rising_edge() {
  top_->clk_i = 1;
  eval();
  rst_s2_ = rst_s1_;
  rst_s1_ = rst_in_;
  ++cycle_;
  capture_sel();
  check_sim_errors();
  if (cycle_ >= cycle_limit_) {
    char buf[96];
    std::snprintf(buf, sizeof buf, "watchdog: cycle limit %llu reached",
                  (unsigned long long)cycle_limit_);
    throw Watchdog(buf);
  }
}

void Harness::high_phase() {
  bool changed = false;
  if (pending_rst_ >= 0 && pending_rst_high_) {
    const bool v = pending_rst_ != 0;
    if (rst_in_ && !v) on_pin_fall();
    rst_in_       = v;
    top_->rst_ni  = v;
    pending_rst_  = -1;
    changed       = true;
  }
  for (unsigned id = 0; id < kNumMems; ++id) {
    if (pending_collar_rst_[id] < 0 || !pending_collar_rst_high_[id]) continue;
    const uint32_t m = 1u << id;
    collar_rst_ = pending_collar_rst_[id] ? (collar_rst_ | m) : (collar_rst_ & ~m);
    pending_collar_rst_[id] = -1;
    ret_dontcare_until_ = cycle_ + kReturnSettle;
    changed = true;
  }
  if (!changed) return;
  top_->collar_rst_ni = collar_rst_;
  eval();
  check_sel_stable("between edges, clock high");
}

void Harness::falling_edge() {
  top_->clk_i = 0;
  eval();
  check_sel_stable("at the falling edge");
}

// =============================================================================
// Selection monitor
// =============================================================================
// Request fields in every cycle, and the selection in reset and while done is
// high, where no run is in progress. A READ must carry a background word of
// the memory, or its inverse, in the used bits.
void Harness::check_bus_fields() {
  ++field_checks_;
  const unsigned cmd  = unsigned(get_field(top_->tbus_req_o, 270, 2));
  const uint32_t addr = uint32_t(get_field(top_->tbus_req_o, 256, 14));
  const Word data     = get_word(top_->tbus_req_o, 0);
  const Sel sel       = Sel::from_bits(top_->tbus_sel_o);
  std::string bad;
  if (cmd == unsigned(Cmd::IDLE) && (addr != 0 || !is_zero(data))) bad = "IDLE with address or data";
  if (cmd == unsigned(Cmd::REPAIR) && (addr != 0 || data != masked(data, kRepairW)))
    bad = "REPAIR with address or data above the repair value";
  if (cmd == unsigned(Cmd::READ) && sel.mem_id < kNumMems && mem(sel.mem_id).present) {
    if (expected_words_.empty()) expected_words_.resize(kNumMems);
    std::vector<Word>& set = expected_words_[sel.mem_id];
    const unsigned w = mem(sel.mem_id).width;
    if (set.empty())
      for (unsigned k = 0; k < mem(sel.mem_id).backgrounds(); ++k) {
        set.push_back(masked(background(k, w), w));
        set.push_back(invert_word(masked(background(k, w), w), w));
      }
    if (std::find(set.begin(), set.end(), masked(data, w)) == set.end())
      bad = "READ whose data is no background word";
  }
  if (!rst_s2_ && (top_->tbus_sel_o != 0 || cmd != 0)) bad = "selection or request in reset";
  if (rst_s2_ && top_->done_o) {
    const unsigned last = Sel::from_bits(prev_sel_).mem_id;
    const unsigned want = cycle_ == fuse_sel_at_ ? fuse_sel_mem_ : last;
    if (sel.test_en || sel.ovr != 0 || sel.mem_id != want) bad = "selection outside a run";
  }
  if (bad.empty() || field_errors_ >= kMaxPortMessages) return;
  ++field_errors_;
  error("bus: %s: sel 0x%02x (previous 0x%02x) cmd %u addr 0x%x data %s", bad.c_str(),
        unsigned(top_->tbus_sel_o), prev_sel_, cmd, addr, to_hex(data, 64).c_str());
}

void Harness::capture_sel() {
  sel_seen_ = top_->tbus_sel_o;
  seg_sel_seen_.resize(kNumMems);
  seg_cmd_seen_.resize(kNumMems);
  for (unsigned i = 0; i < kNumMems; ++i) {
    seg_sel_seen_[i] = uint8_t(get_field(top_->seg_sel_o, i * 8, 8));
    seg_cmd_seen_[i] = uint8_t((top_->seg_cmd_o >> (2 * i)) & 3u);
  }
}

void Harness::check_sel_stable(const char* where) {
  if (!checks_on_) return;
  ++sel_checks_;
  if (top_->tbus_sel_o != sel_seen_ && port_errors_ < kMaxPortMessages) {
    ++port_errors_;
    error("controller selection changed %s: 0x%02x -> 0x%02x", where, sel_seen_,
          unsigned(top_->tbus_sel_o));
  }
  for (unsigned i = 0; i < kNumMems; ++i) {
    if (!mem(i).present) continue;
    const unsigned s = unsigned(get_field(top_->seg_sel_o, i * 8, 8));
    const unsigned c = unsigned((top_->seg_cmd_o >> (2 * i)) & 3u);
    if ((s != seg_sel_seen_[i] || c != seg_cmd_seen_[i]) && port_errors_ < kMaxPortMessages) {
      ++port_errors_;
      error("collar %u selection or command changed %s: sel 0x%02x -> 0x%02x, cmd %u -> %u", i,
            where, seg_sel_seen_[i], s, seg_cmd_seen_[i], c);
    }
  }
}

Sel Harness::bus_sel() const { return Sel::from_bits(top_->tbus_sel_o); }

void Harness::clear_logs() {
  bus_log_.clear();
  collar_log_.clear();
  macro_log_.clear();
}

// =============================================================================
// Resets
// =============================================================================
void Harness::set_rst(bool rst_n, bool high_phase) {
  pending_rst_      = rst_n ? 1 : 0;
  pending_rst_high_ = high_phase;
}

void Harness::set_collar_rst(unsigned id, bool rst_n, bool high_phase) {
  pending_collar_rst_.at(id)      = rst_n ? 1 : 0;
  pending_collar_rst_high_.at(id) = high_phase;
}

void Harness::reset(unsigned low_cycles) {
  set_rst(false);
  for (unsigned id = 0; id < kNumMems; ++id) set_collar_rst(id, false);
  apb_cancel();
  fuse_cancel();
  cycle(3);
  checks_on_ = true;
  ctx_->assertOn(true);
  if (low_cycles > 3) cycle(low_cycles - 3);
  set_rst(true);
  for (unsigned id = 0; id < kNumMems; ++id) set_collar_rst(id, true);
  cycle(3);
}

// =============================================================================
// APB master
// =============================================================================
unsigned Harness::apb_post(bool write, uint32_t addr, uint32_t data, unsigned strb) {
  ApbResult r;
  r.write = write;
  r.addr  = addr;
  r.wdata = data;
  r.strb  = strb;
  apb_txn_.push_back(r);
  apb_queue_.push_back(unsigned(apb_txn_.size() - 1));
  return unsigned(apb_txn_.size() - 1);
}

bool Harness::apb_idle() const { return apb_queue_.empty() && apb_state_ == ApbState::IDLE; }

void Harness::apb_cancel() {
  apb_queue_.clear();
  apb_state_    = ApbState::IDLE;
  apb_cur_      = -1;
  apb_gap_left_ = 0;
}

// The transfer in progress and the queue are lost, and the master leaves the
// bus at once, without waiting for the next edge
void Harness::apb_master_reset() {
  if (apb_cur_ >= 0) apb_queue_.push_front(unsigned(apb_cur_));
  for (unsigned id : apb_queue_) {
    apb_txn_[id].dropped    = true;
    apb_txn_[id].drop_cycle = cycle_;
  }
  apb_cancel();
  top_->psel_i    = 0;
  top_->penable_i = 0;
}

void Harness::apb_drive() {
  const bool master_in_reset = apb_with_rst_ && !rst_in_;
  switch (apb_state_) {
    case ApbState::IDLE:
      if (apb_gap_left_ > 0) {
        --apb_gap_left_;
      } else if (!apb_queue_.empty() && !master_in_reset) {
        apb_cur_ = int(apb_queue_.front());
        apb_queue_.pop_front();
        apb_state_ = ApbState::SETUP;
        apb_txn_[size_t(apb_cur_)].setup_cycle = cycle_;
        apb_reset_seen_ = !rst_s2_;
        apb_prot_  = rng_.below(8);
        apb_noise_ = uint32_t(rng_.next());
      }
      break;
    case ApbState::SETUP:
      apb_state_ = ApbState::ACCESS;
      apb_txn_[size_t(apb_cur_)].access_cycles = 1;
      break;
    case ApbState::ACCESS:
      ++apb_txn_[size_t(apb_cur_)].access_cycles;
      break;
  }

  if (apb_state_ == ApbState::IDLE) {
    top_->pprot_i   = rng_.below(8);
    top_->psel_i    = 0;
    top_->penable_i = 0;
    top_->pwrite_i  = rng_.below(2);
    top_->paddr_i   = rng_.below(1u << 12);
    top_->pwdata_i  = uint32_t(rng_.next());
    top_->pstrb_i   = rng_.below(16);
    return;
  }
  const ApbResult& t = apb_txn_[size_t(apb_cur_)];
  top_->pprot_i   = apb_prot_;
  top_->psel_i    = 1;
  top_->penable_i = apb_state_ == ApbState::ACCESS;
  top_->pwrite_i  = t.write;
  top_->paddr_i   = t.addr & 0xfff;
  top_->pwdata_i  = t.write ? t.wdata : apb_noise_;
  top_->pstrb_i   = t.write ? (t.strb & 0xf) : 0;
}

void Harness::apb_sample() {
  if (apb_state_ != ApbState::ACCESS) return;
  ApbResult& t = apb_txn_[size_t(apb_cur_)];
  if (!rst_s2_) apb_reset_seen_ = true;
  if (top_->pready_o) {
    if (!apb_reset_seen_ && t.access_cycles != 2) {
      ++apb_bad_waits_;
      error("APB %s 0x%03x completed after %u access cycles, expected 2",
            t.write ? "write" : "read", t.addr, t.access_cycles);
    }
    t.done      = true;
    t.rdata     = top_->prdata_o;
    t.err       = top_->pslverr_o;
    t.end_cycle = cycle_;
    apb_state_  = ApbState::IDLE;
    apb_cur_    = -1;
    apb_gap_left_ = gap_lo_ + rng_.below(gap_hi_ - gap_lo_ + 1);
    return;
  }
  if (!apb_reset_seen_ && t.access_cycles == 2) {
    ++apb_bad_waits_;
    error("APB %s 0x%03x: PREADY low in the second access cycle", t.write ? "write" : "read",
          t.addr);
  }
}

ApbResult Harness::apb_read(uint32_t addr) {
  const unsigned id = apb_post(false, addr);
  wait_apb(id);
  return apb_txn_[id];
}

ApbResult Harness::apb_write(uint32_t addr, uint32_t data, unsigned strb) {
  const unsigned id = apb_post(true, addr, data, strb);
  wait_apb(id);
  return apb_txn_[id];
}

uint32_t Harness::rd(uint32_t addr) {
  const ApbResult r = apb_read(addr);
  if (r.dropped)
    error("read of 0x%03x dropped by the master's reset", addr);
  else
    check(!r.err, "read of 0x%03x ended with PSLVERR", addr);
  return r.rdata;
}

void Harness::wr(uint32_t addr, uint32_t data) {
  const ApbResult r = apb_write(addr, data);
  if (r.dropped)
    error("write of 0x%08x to 0x%03x dropped by the master's reset", data, addr);
  else
    check(!r.err, "write of 0x%08x to 0x%03x ended with PSLVERR", data, addr);
}

// =============================================================================
// Pins, fuse port, sinks
// =============================================================================
bool Harness::done_pin() const { return top_->done_o; }
bool Harness::go_pin() const { return top_->go_o; }
bool Harness::irq() const { return top_->irq_o; }

unsigned Harness::fuse_post(unsigned mem_id, const Repair& r) {
  FuseTxn t;
  t.mem    = mem_id;
  t.repair = r;
  fuse_txn_.push_back(t);
  fuse_queue_.push_back(unsigned(fuse_txn_.size() - 1));
  return unsigned(fuse_txn_.size() - 1);
}

bool Harness::fuse_idle() const { return fuse_queue_.empty(); }
bool Harness::fuse_ready() const { return top_->fuse_ready_o; }
void Harness::fuse_cancel() { fuse_queue_.clear(); }

void Harness::sink_ready(unsigned sig_percent, unsigned exp_percent) {
  sig_ready_pct_ = sig_percent;
  exp_ready_pct_ = exp_percent;
}

// =============================================================================
// Functional ports
// =============================================================================
void Harness::func_drive(unsigned id, bool we, uint32_t addr, const Word& data) {
  FuncDrive& f = func_.at(id);
  f.active     = true;
  f.we         = we;
  f.addr       = addr & (mem(id).words() - 1);
  f.data       = masked(data, mem(id).width);
}

Word Harness::func_rdata(unsigned id) const {
  return masked(get_word(top_->func_rdata_o, id * kMaxWidth), mem(id).width);
}

Word Harness::func_read(unsigned id, uint32_t addr) {
  const size_t first = macro_log_.size();
  func_drive(id, false, addr, zero_word());
  cycle();
  const uint64_t access_cycle = cycle_ - 1;
  if (mem(id).latency > 1) cycle(mem(id).latency - 1);
  const Word seen = func_rdata(id);
  const MacroAccess* hit = nullptr;
  for (size_t i = first; i < macro_log_.size(); ++i)
    if (macro_log_[i].mem == id && macro_log_[i].cycle == access_cycle && !macro_log_[i].write &&
        !macro_log_[i].test)
      hit = &macro_log_[i];
  if (!check(hit != nullptr, "functional read of memory %u address 0x%x did not reach the macro",
             id, addr))
    return seen;
  check(hit->addr == (addr & (mem(id).words() - 1)),
        "functional read of memory %u: macro address 0x%x, driven 0x%x", id, hit->addr, addr);
  check(seen == hit->data, "functional read of memory %u address 0x%x: port %s, macro %s", id,
        addr, to_hex(seen, mem(id).width).c_str(), to_hex(hit->data, mem(id).width).c_str());
  return seen;
}

void Harness::func_write(unsigned id, uint32_t addr, const Word& data) {
  func_drive(id, true, addr, data);
  cycle();
}

// =============================================================================
// Run helpers
// =============================================================================
void Harness::configure(uint32_t ctrl, uint32_t mem_en, uint32_t pause) {
  wr(reg::CTRL, ctrl);
  wr(reg::MEM_EN, mem_en);
  wr(reg::PAUSE_LEN, pause);
}

void Harness::load_ucode(const std::vector<uint32_t>& words) {
  for (unsigned i = 0; i < kUcodeDepth; ++i)
    wr(reg::UCODE + 4 * i, i < words.size() ? words[i] : uc_end());
}

void Harness::start_apb() { wr(reg::CMD, reg::CMD_START); }

bool Harness::wait_done(uint64_t max_cycles) {
  return wait_until([this] { return done_pin(); }, max_cycles);
}

Result Harness::result(unsigned id) {
  const uint32_t v = rd(id < 16 ? reg::RESULT0 : reg::RESULT1);
  return Result((v >> (2 * (id % 16))) & 3u);
}

uint64_t Harness::run_cycles_bound(uint32_t mem_en) const {
  uint64_t n = 1000;
  for (unsigned id : present()) {
    if (!((mem_en >> id) & 1u)) continue;
    const MemCfg& c = table()[id];
    // main, both spare and verify passes, with room for the turnarounds
    n += 4ull * c.backgrounds() * (10ull * c.words() + 64) + 256;
  }
  return n;
}

// The register's flop is public and writable in the testbench build only.
// The write lands between edges, so the next rising edge starts from it. The
// register's hold assertion sees the load as a change without enable, so the
// assertions are off for that one edge, and the call returns after it.
void Harness::deposit_counter(unsigned index, uint32_t value) {
  const std::string suffix = ".u_regs.g_count[" + std::to_string(index) + "].u_count";
  const VerilatedScopeNameMap* scopes = ctx_->scopeNameMap();
  const VerilatedVar* var = nullptr;
  if (scopes)
    for (const auto& kv : *scopes) {
      const std::string name = kv.first;
      if (name.size() >= suffix.size() &&
          name.compare(name.size() - suffix.size(), suffix.size(), suffix) == 0)
        var = kv.second->varFind("value_q");
    }
  if (!check(var && var->datap() && var->entSize() == sizeof(uint32_t),
             "counter %u: no writable 32-bit value_q in the build", index))
    return;
  *static_cast<uint32_t*>(var->datap()) = value;
  top_->eval();
  const bool asserts = ctx_->assertOn();
  ctx_->assertOn(false);
  cycle();
  ctx_->assertOn(asserts);
}

uint64_t Harness::start_measured() {
  const ApbResult r = apb_write(reg::CMD, reg::CMD_START);
  check(!r.err, "START ended with PSLVERR");
  return r.end_cycle;
}

uint64_t Harness::wait_run_end(uint64_t max_cycles) {
  const uint64_t limit = cycle_ + max_cycles;
  if (done_pin() && !wait_until([this] { return !done_pin(); }, 16)) {
    error("done pin did not fall after the start");
    return 0;
  }
  while (!done_pin()) {
    if (cycle_ >= limit) {
      error("run did not end within %llu cycles", (unsigned long long)max_cycles);
      return 0;
    }
    cycle();
  }
  return cycle_;
}

unsigned Harness::apb_post_ending_at(uint64_t end_cycle, bool write, uint32_t addr, uint32_t data,
                                     unsigned strb) {
  apb_gap(0, 0);
  if (!wait_until([this] { return apb_idle(); }, 64)) error("APB master busy");
  if (end_cycle < cycle_ + 2) {
    error("transfer cannot end at cycle %llu, now %llu", (unsigned long long)end_cycle,
          (unsigned long long)cycle_);
    return apb_post(write, addr, data, strb);
  }
  while (cycle_ < end_cycle - 2) cycle();
  return apb_post(write, addr, data, strb);
}

void Harness::wait_apb(unsigned id) {
  while (!apb_txn_.at(id).done && !apb_txn_[id].dropped) cycle();
}

std::vector<uint32_t> march_c_program() {
  return {uc_elem(false, false), uc_write(false),
          uc_elem(false, false), uc_read(false), uc_write(true),
          uc_elem(false, false), uc_read(true),  uc_write(false),
          uc_elem(true, false),  uc_read(false), uc_write(true),
          uc_elem(true, false),  uc_read(true),  uc_write(false),
          uc_elem(false, false), uc_read(false),
          uc_end()};
}

uint64_t Harness::run_cycles_bound() const {
  uint64_t n = 1000;
  for (unsigned id : present()) {
    const MemCfg& c = table()[id];
    n += uint64_t(c.backgrounds()) * (10ull * c.words() + 24) + 64;
  }
  return n;
}

// =============================================================================
// DPI entries
// =============================================================================
void Harness::dpi_table_entry(unsigned table_sel, unsigned index, const MemCfg& e,
                              unsigned stage) {
  ++table_entries_seen_;
  if (table_sel != table_sel_) {
    error("table check: SystemVerilog top built for table %u, C++ expects %u", table_sel,
          table_sel_);
    return;
  }
  if (index >= kNumMems) {
    error("table check: index %u out of range", index);
    return;
  }
  if (!(e == table()[index]))
    error("table check: entry %u differs: SystemVerilog %s, C++ %s", index, e.describe().c_str(),
          table()[index].describe().c_str());
  if (stage != unsigned(stage_after()[index]))
    error("table check: stage after %u differs: SystemVerilog %u, C++ %d", index, stage,
          int(stage_after()[index]));
}

void Harness::dpi_macro_init(unsigned id, const MemCfg& e) {
  ++macro_inits_seen_;
  if (id >= kNumMems || !(e == table()[id]) || !e.present)
    error("table check: macro shell %u has %s", id, e.describe().c_str());
}

void Harness::dpi_macro_cycle(unsigned id, bool ce, bool we, uint32_t addr, const Word& wdata,
                              uint64_t repair, unsigned mon_sel, unsigned mon_cmd,
                              uint32_t mon_addr, const Word& mon_data, bool mon_rst_n,
                              bool mon_func_ce, bool mon_func_we, uint32_t mon_func_addr,
                              const Word& mon_func_wdata, Word& rdata) {
  rdata = zero_word();
  if (id >= kNumMems || !macros_[id]) return;
  const MemCfg& c  = mem(id);
  CollarModel& col = collar_[id];
  MacroModel& m    = *macros_[id];
  const Sel sel    = Sel::from_bits(mon_sel);
  const bool collar_reset = !col.s2;
  const bool test  = !collar_reset && sel.test_en && sel.mem_id == id;
  const Cmd cmd    = Cmd(mon_cmd);

  // Expected macro ports, from the collar's inputs
  bool e_ce;
  bool e_we;
  uint32_t e_addr;
  Word e_wdata;
  Repair e_rep;
  if (test) {
    e_ce    = cmd == Cmd::READ || cmd == Cmd::WRITE;
    e_we    = cmd == Cmd::WRITE;
    e_addr  = mon_addr & (c.words() - 1);
    e_wdata = masked(mon_data, c.width);
    switch (sel.ovr) {
      case 0:  e_rep = Repair{}; break;
      case 1:  e_rep = override_spare_a(c); break;
      case 2:  e_rep = override_spare_b(c); break;
      default: e_rep = col.func; break;
    }
  } else {
    e_ce    = mon_func_ce && !collar_reset;
    e_we    = mon_func_we;
    e_addr  = mon_func_addr & (c.words() - 1);
    e_wdata = masked(mon_func_wdata, c.width);
    e_rep   = col.func;
  }

  const Repair act_rep = Repair::unpack(repair);
  const Word act_wdata = masked(wdata, c.width);
  if (checks_on_) {
    ++port_checks_;
    std::string bad;
    if (ce != e_ce) bad += " ce";
    if (ce && e_ce && we != e_we) bad += " we";
    if (ce && e_ce && addr != e_addr) bad += " addr";
    if (ce && e_ce && we && e_we && act_wdata != e_wdata) bad += " wdata";
    if (!act_rep.same_effect(e_rep)) bad += " repair";
    if (!bad.empty() && port_errors_ < kMaxPortMessages) {
      ++port_errors_;
      error("collar %u macro ports differ in%s (%s mode, sel 0x%02x cmd %u): ce %d/%d we %d/%d "
            "addr 0x%x/0x%x repair %s / expected %s",
            id, bad.c_str(), test ? "test" : collar_reset ? "reset" : "functional", mon_sel,
            mon_cmd, int(ce), int(e_ce), int(we), int(e_we), addr, e_addr,
            act_rep.describe().c_str(), e_rep.describe().c_str());
    }
  }

  // Bus requests at this collar
  if (mon_cmd != 0 && sel.mem_id == id) {
    BusOp op;
    op.cycle = cycle_;
    op.where = int(id);
    op.sel   = sel;
    op.cmd   = cmd;
    op.addr  = mon_addr;
    op.data  = mon_data;
    collar_log_.push_back(op);
  }

  // Access the array with the ports as driven
  try {
    m.set_repair(act_rep);
    if (ce) {
      const uint32_t a = addr & (c.words() - 1);
      if (we)
        m.write(a, act_wdata);
      else
        rdata = m.read(a);
      if (macro_log_.size() < kMacroLogCap) {
        MacroAccess acc;
        acc.cycle  = cycle_;
        acc.mem    = id;
        acc.write  = we;
        acc.test   = test;
        acc.addr   = a;
        acc.data   = we ? act_wdata : rdata;
        acc.repair = act_rep;
        macro_log_.push_back(acc);
      }
      if (!we && test && checks_on_)
        pending_ret_.push_back(PendingRet{cycle_ + c.latency + return_stages(stage_after(), id),
                                          rdata});
    } else {
      m.idle_cycle();
    }
  } catch (const std::exception& ex) {
    error("macro %u: %s", id, ex.what());
  }

  // Collar state at this edge: repair load, then the reset synchronizer
  if (!collar_reset && cmd == Cmd::REPAIR && sel.mem_id == id)
    col.func = Repair::unpack(mon_data[0] & ((uint64_t{1} << kRepairW) - 1));
  col.s2 = col.s1;
  col.s1 = mon_rst_n;
  if (!col.s2) col.func = Repair{};
}

}  // namespace cm

// =============================================================================
// DPI functions
// =============================================================================
using cm::current_harness;

static cm::MemCfg cfg_from_dpi(svBit present, unsigned a, unsigned c, unsigned w, unsigned l,
                               unsigned s, svBit swap, unsigned rx, unsigned cx) {
  cm::MemCfg e = cm::mem_entry(a, c, w, l, s, swap != 0, rx, cx);
  e.present    = present != 0;
  return e;
}

void cm_dpi_table_entry(unsigned int table_sel, unsigned int index, svBit present,
                        unsigned int addr_bits, unsigned int col_bits, unsigned int width,
                        unsigned int latency, unsigned int stages, svBit row_swap,
                        unsigned int row_xor, unsigned int col_xor, unsigned int stage_after) {
  if (cm::Harness* h = current_harness())
    h->dpi_table_entry(table_sel, index,
                       cfg_from_dpi(present, addr_bits, col_bits, width, latency, stages,
                                    row_swap, row_xor, col_xor),
                       stage_after);
}

void cm_dpi_macro_init(unsigned int mem_id, svBit present, unsigned int addr_bits,
                       unsigned int col_bits, unsigned int width, unsigned int latency,
                       unsigned int stages, svBit row_swap, unsigned int row_xor,
                       unsigned int col_xor) {
  if (cm::Harness* h = current_harness())
    h->dpi_macro_init(mem_id, cfg_from_dpi(present, addr_bits, col_bits, width, latency, stages,
                                           row_swap, row_xor, col_xor));
}

void cm_dpi_macro_cycle(unsigned int mem_id, svBit ce, svBit we, unsigned int addr,
                        const svBitVecVal* wdata, unsigned long long repair,
                        const svBitVecVal* mon_sel, const svBitVecVal* mon_cmd,
                        unsigned int mon_addr, const svBitVecVal* mon_data, svBit mon_rst_n,
                        svBit mon_func_ce, svBit mon_func_we, unsigned int mon_func_addr,
                        const svBitVecVal* mon_func_wdata, svBitVecVal* rdata) {
  cm::Word out = cm::zero_word();
  if (cm::Harness* h = current_harness())
    h->dpi_macro_cycle(mem_id, ce != 0, we != 0, addr, cm::from_sv(wdata), repair,
                       mon_sel[0] & 0xffu, mon_cmd[0] & 3u, mon_addr, cm::from_sv(mon_data),
                       mon_rst_n != 0, mon_func_ce != 0, mon_func_we != 0, mon_func_addr,
                       cm::from_sv(mon_func_wdata), out);
  cm::to_sv(out, rdata);
}
