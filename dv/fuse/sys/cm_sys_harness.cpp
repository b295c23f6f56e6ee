// =============================================================================
// cm_sys_harness.cpp : clock, resets, ports and monitors of the system bench
// =============================================================================

#include "cm_sys_harness.h"
#include "cm_wide_port.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "Vcm_sys_tb_top.h"
#include "Vcm_sys_tb_top__Dpi.h"
#include "svdpi.h"
#include "verilated.h"

namespace cm {
namespace sys {

namespace {

Harness* g_current = nullptr;

constexpr unsigned kMaxMessages    = 8;
constexpr size_t   kFuncLogCap     = 100'000;
constexpr unsigned kApbAccessLimit = 64;
constexpr unsigned kSigW           = 55;

uint64_t fnv(const std::string& s) {
  uint64_t h = 1469598103934665603ull;
  for (char c : s) h = (h ^ uint8_t(c)) * 1099511628211ull;
  return h;
}

unsigned ceil_log2(unsigned v) {
  unsigned b = 0;
  while ((1u << b) < v) ++b;
  return b;
}

bool image_window(uint32_t addr) { return (addr & 0xfffu) >= freg::IMAGE; }

}  // namespace

Harness* current_harness() { return g_current; }

std::vector<TestInfo>& test_registry() {
  static std::vector<TestInfo> r;
  return r;
}

fuse::Table derived_fuse_table(const MemTable& table) {
  fuse::Table t;
  for (unsigned i = 0; i < table.size() && i < kNumMems; ++i)
    if (table[i].present)
      t.set(int(i), int(table[i].row_bits()), int(ceil_log2(table[i].width)));
  return t;
}

// =============================================================================
// Construction
// =============================================================================
Harness::Harness(const std::string& test, uint64_t seed, uint64_t cycle_limit, int argc,
                 char** argv)
    : test_(test),
      seed_(seed ^ fnv(test)),
      cycle_limit_(cycle_limit),
      rng_(seed ^ fnv(test) ^ 0x5eedull),
      fuse_table_(derived_fuse_table(test_table())) {
  ctx_ = std::make_unique<VerilatedContext>();
  ctx_->commandArgs(argc, argv);
  if (!ctx_->commandArgsPlusMatch("verilator+rand+reset+")[0]) ctx_->randReset(2);
  ctx_->randSeed(int(ctx_->randSeed() + (seed_ & 0xffff)));
  ctx_->fatalOnError(false);
  // Assertions are switched on once the resets have settled the random state
  ctx_->assertOn(false);
  g_current = this;

  macros_.resize(kNumMems);
  collar_.resize(kNumMems);
  func_.resize(kNumMems);
  for (unsigned id : present()) reseed_macro(id, seed_ * 1000003ull + id);

  fuse_macro_ = std::make_unique<fuse::FuseMacro>(fuse::kChipArray, uint32_t(seed_));
  fuse_model_ = std::make_unique<fuse::FuseModel>(fuse_table_, fuse::kChipArray);
  fuse_model_->set_reset_timing(fuse::Timing());
  fuse_macro_->set_timing(fuse_model_->timing());

  top_ = std::make_unique<Vcm_sys_tb_top>(ctx_.get(), "top");
  top_->clk_i            = 0;
  top_->mbist_rst_ni     = 0;
  top_->fuse_rst_ni      = 0;
  top_->collar_rst_ni    = 0;
  top_->mbist_psel_i     = 0;
  top_->mbist_penable_i  = 0;
  top_->fuse_psel_i      = 0;
  top_->fuse_penable_i   = 0;
  top_->start_i          = 0;
  top_->exp_ready_i      = 1;
  top_->dist_req_i       = 0;
  top_->test_en_i        = 0;
  top_->fuse_supply_ok_i = 1;
  top_->fuse_rdata_i     = 0;
  top_->func_ce_i        = 0;
  eval();

  // Tables: the MBIST table against the C++ copy, the fuse table as built
  // against the one derived here from the C++ copy
  if (table_entries_seen_ != kNumMems)
    error("table check: %u of %u entries seen from the SystemVerilog top", table_entries_seen_,
          kNumMems);
  if (macro_inits_seen_ != present().size())
    error("table check: %u macro shells for %zu present memories", macro_inits_seen_,
          present().size());
  for (unsigned i = 0; i < kNumMems; ++i) {
    const uint64_t e      = get_field(top_->fuse_table_o, 9 * i, 9);
    const bool present_sv = (e >> 8) & 1u;
    const unsigned row_sv = unsigned((e >> 4) & 0xfu);
    const unsigned io_sv  = unsigned(e & 0xfu);
    const fuse::MemCfg& f = fuse_table_[int(i)];
    const bool same = present_sv == f.present &&
                      (!f.present || (int(row_sv) == f.row_bits && int(io_sv) == f.io_bits));
    if (!same)
      error("table check: fuse entry %u built as present %d row %u io %u, derived %d %d %d", i,
            int(present_sv), row_sv, io_sv, int(f.present), f.row_bits, f.io_bits);
  }

  // Power-on: every reset low until the first flow releases them
  cycle(3);
  checks_on_ = true;
  ctx_->assertOn(true);
}

Harness::~Harness() {
  if (top_) top_->final();
  top_.reset();
  if (g_current == this) g_current = nullptr;
}

std::vector<unsigned> Harness::present() const {
  std::vector<unsigned> v;
  for (unsigned i = 0; i < kNumMems; ++i)
    if (table()[i].present) v.push_back(i);
  return v;
}

uint32_t Harness::present_mask() const { return cm::present_mask(table()); }

MacroModel& Harness::macro(unsigned id) {
  if (id >= kNumMems || !macros_[id]) throw std::out_of_range("no macro at this memory ID");
  return *macros_[id];
}

void Harness::reseed_macro(unsigned id, uint64_t seed) {
  Repair keep;
  if (macros_.at(id)) keep = macros_[id]->repair();
  macros_[id] = std::make_unique<MacroModel>(mem(id), seed);
  macros_[id]->set_repair(keep);
}

void Harness::set_collar_rst(unsigned id, bool rst_n) {
  const uint32_t m = 1u << id;
  collar_rst_next_ = rst_n ? (collar_rst_next_ | m) : (collar_rst_next_ & ~m);
}

void Harness::set_supply_ok(bool v) { supply_ok_ = v; }

void Harness::set_fuse_timing(const fuse::Timing& t) {
  fuse_model_->timing() = t;
  fuse_macro_->set_timing(t);
}

bool Harness::done_pin() const { return top_->done_o; }
bool Harness::go_pin() const { return top_->go_o; }
bool Harness::load_done_pin() const { return top_->load_done_o; }
bool Harness::load_ok_pin() const { return top_->load_ok_o; }

// =============================================================================
// Checks
// =============================================================================
void Harness::check_fuse_macro() {
  const auto& v = fuse_macro_->violations();
  if (!v.empty())
    error("fuse macro rules broken %zu times:\n%s", v.size(),
          fuse_macro_->violation_text(4).c_str());
  fuse_macro_->clear_violations();
}

void Harness::check_sim_errors() {
  if (!ctx_->gotError()) return;
  ctx_->gotError(false);
  ctx_->gotFinish(false);
  if (!checks_on_) return;
  error("simulation reported an error (assertion or $error, printed above)");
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
    drive_phase();
    sample_phase();
    rising_edge();
    top_->clk_i = 0;
    eval();
  }
}

bool Harness::wait_until(const std::function<bool()>& cond, uint64_t max_cycles) {
  for (uint64_t i = 0; i < max_cycles; ++i) {
    if (cond()) return true;
    cycle();
  }
  return cond();
}

// Inputs of the cycle, set between edges with the clock low
void Harness::drive_phase() {
  // Resets
  if (fuse_rst_next_ != fuse_rst_in_) fuse_reset_events(fuse_rst_in_, fuse_rst_next_);
  mbist_rst_in_       = mbist_rst_next_;
  fuse_rst_in_        = fuse_rst_next_;
  collar_rst_         = collar_rst_next_;
  top_->mbist_rst_ni  = mbist_rst_in_;
  top_->fuse_rst_ni   = fuse_rst_in_;
  top_->collar_rst_ni = collar_rst_;

  // Pins
  top_->start_i = start_pin_;
  if (dist_req_ && !dist_req_q_) fuse_model_->distribute();
  dist_req_q_         = dist_req_;
  top_->dist_req_i    = dist_req_;
  top_->fuse_supply_ok_i = supply_ok_;
  fuse_macro_->set_supply_ok(supply_ok_);
  top_->exp_ready_i   = 1;

  apb_drive(Port::MBIST);
  apb_drive(Port::FUSE);

  // Functional ports: idle ones carry random address and data
  uint32_t ce = 0;
  uint32_t we = 0;
  for (unsigned id = 0; id < kNumMems; ++id) {
    FuncDrive& f        = func_[id];
    const bool active   = f.active && mem(id).present;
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

  eval();
  if (fall_cond_[0] && mbist_rst_in_ && fall_cond_[0](*this)) fall_between_edges(Port::MBIST);
  if (fall_cond_[1] && fuse_rst_in_ && fall_cond_[1](*this)) fall_between_edges(Port::FUSE);
}

void Harness::rst_low_when(Port block, std::function<bool(Harness&)> cond) {
  fall_cond_[unsigned(block)] = std::move(cond);
  fall_[unsigned(block)]      = PinFall();
}

// The inputs of the cycle are evaluated with the pin high, then the pin falls
// and both blocks are evaluated again before the edge
void Harness::fall_between_edges(Port block) {
  PinFall& f = fall_[unsigned(block)];
  f.fired    = true;
  f.cycle    = cycle_;
  f.before   = snapshot();
  fall_cond_[unsigned(block)] = nullptr;
  if (block == Port::MBIST) {
    mbist_rst_in_      = false;
    mbist_rst_next_    = false;
    top_->mbist_rst_ni = 0;
  } else {
    fuse_rst_in_      = false;
    fuse_rst_next_    = false;
    top_->fuse_rst_ni = 0;
  }
  eval();
  f.after = snapshot();
}

PortSnapshot Harness::snapshot() const {
  PortSnapshot p;
  p.mbist_pready = top_->mbist_pready_o;
  p.fuse_ready   = top_->rep_ready_o;
  p.sig_valid    = top_->sig_valid_o;
  p.exp_valid    = top_->exp_valid_o;
  p.fuse_pready  = top_->fuse_pready_o;
  p.fuse_irq     = top_->fuse_irq_o;
  p.sig_ready    = top_->sig_ready_o;
  p.rep_valid    = top_->rep_valid_o;
  p.load_done    = top_->load_done_o;
  p.load_ok      = top_->load_ok_o;
  p.read         = top_->fuse_read_o;
  p.pulse        = top_->fuse_pulse_o;
  p.pgm_en       = top_->fuse_pgm_en_o;
  p.sig          = sig_value();
  p.rep_mem      = top_->rep_mem_o;
  p.rep          = top_->rep_repair_o & ((uint64_t{1} << kRepairW) - 1);
  return p;
}

std::string PortSnapshot::handshake_changes(const PortSnapshot& o) const {
  std::string s;
  note_change(s, mbist_pready, o.mbist_pready, "MBIST pready_o");
  note_change(s, fuse_ready, o.fuse_ready, "MBIST fuse_ready_o");
  note_change(s, sig_valid, o.sig_valid, "MBIST sig_valid_o");
  note_change(s, exp_valid, o.exp_valid, "MBIST exp_valid_o");
  note_change(s, fuse_pready, o.fuse_pready, "fuse pready_o");
  note_change(s, fuse_irq, o.fuse_irq, "fuse irq_o");
  note_change(s, sig_ready, o.sig_ready, "fuse sig_ready_o");
  note_change(s, rep_valid, o.rep_valid, "fuse rep_valid_o");
  note_change(s, load_done, o.load_done, "fuse load_done_o");
  note_change(s, load_ok, o.load_ok, "fuse load_ok_o");
  return s;
}

bool Harness::sig_valid() const { return top_->sig_valid_o; }
bool Harness::sig_ready() const { return top_->sig_ready_o; }
bool Harness::rep_valid() const { return top_->rep_valid_o; }
bool Harness::rep_ready() const { return top_->rep_ready_o; }
uint64_t Harness::sig_value() const { return uint64_t(top_->sig_o) & ((uint64_t{1} << kSigW) - 1); }

// Outputs of the cycle, before the edge that ends it
void Harness::sample_phase() {
  // Fuse macro, which answers within the cycle
  fuse::FuseMacro::Pins pins;
  pins.rst_n  = fuse_rst_in_;
  pins.addr   = top_->fuse_addr_o;
  pins.read   = top_->fuse_read_o;
  pins.margin = top_->fuse_margin_o;
  pins.pgm_en = top_->fuse_pgm_en_o;
  pins.pulse  = top_->fuse_pulse_o;
  top_->fuse_rdata_i = fuse_macro_->step(pins);
  eval();

  if (checks_on_) check_reset_outputs();
  apb_sample(Port::MBIST);
  apb_sample(Port::FUSE);
  monitor_streams();
  if (on_sample) on_sample(*this);
}

void Harness::rising_edge() {
  top_->clk_i = 1;
  eval();
  const bool fuse_was = fuse_s2_;
  mbist_s2_ = mbist_s1_;
  mbist_s1_ = mbist_rst_in_;
  fuse_s2_  = fuse_s1_;
  fuse_s1_  = fuse_rst_in_;
  // The internal reset clears the fuse controller at this edge, after the
  // transfers of the cycle that it ends
  if (fuse_was && !fuse_s2_) {
    fuse_model_->reset();
    fuse_macro_->set_timing(fuse_model_->timing());
  }
  ++cycle_;
  check_sim_errors();
  if (cycle_ >= cycle_limit_) {
    char buf[96];
    std::snprintf(buf, sizeof buf, "watchdog: cycle limit %llu reached",
                  (unsigned long long)cycle_limit_);
    throw Watchdog(buf);
  }
}

// The release of a fuse reset clears the model and the timing registers and
// starts the power-up load over the fuses as they are
void Harness::fuse_reset_events(bool old_pin, bool new_pin) {
  if (!old_pin && new_pin) {
    fuse_model_->reset();
    fuse_macro_->set_timing(fuse_model_->timing());
    last_load_    = fuse_model_->load(fuse_macro_->cells());
    load_release_ = cycle_;
  }
}

// =============================================================================
// Monitors
// =============================================================================
void Harness::check_reset_outputs() {
  if (reset_errors_ >= kMaxMessages) return;
  std::string bad;
  if (mbist_internal_reset()) {
    if (top_->mbist_pready_o) bad += " MBIST PREADY";
    if (top_->rep_ready_o) bad += " MBIST fuse ready";
    if (top_->sig_valid_o) bad += " signature valid";
    if (top_->exp_valid_o) bad += " export valid";
  }
  if (!mbist_s2_ && (top_->done_o || top_->go_o || top_->mbist_irq_o))
    bad += " MBIST done, go or irq";
  if (fuse_internal_reset()) {
    if (top_->fuse_pready_o) bad += " fuse PREADY";
    if (top_->sig_ready_o) bad += " signature ready";
    if (top_->rep_valid_o) bad += " repair valid";
    if (top_->load_done_o) bad += " load_done";
    if (top_->load_ok_o) bad += " load_ok";
    if (top_->fuse_irq_o) bad += " fuse irq";
  }
  // The macro's strobe, pulse and enable fall with the pin itself
  if (fuse_in_reset() && (top_->fuse_read_o || top_->fuse_pulse_o || top_->fuse_pgm_en_o))
    bad += " fuse strobe, pulse or enable";
  if (bad.empty()) return;
  ++reset_errors_;
  error("high during reset:%s", bad.c_str());
}

void Harness::monitor_streams() {
  // Repair output into the MBIST fuse port
  const bool rv       = top_->rep_valid_o;
  const bool rr       = top_->rep_ready_o;
  const uint64_t rval = (uint64_t(top_->rep_mem_o) << kRepairW) |
                        (top_->rep_repair_o & ((uint64_t{1} << kRepairW) - 1));
  if (checks_on_ && !fuse_internal_reset() && rep_wait_ && (!rv || rval != rep_wait_value_) &&
      stream_errors_ < kMaxMessages) {
    ++stream_errors_;
    error("repair output withdrawn or changed while waiting: 0x%llx -> %s0x%llx",
          (unsigned long long)rep_wait_value_, rv ? "" : "invalid ", (unsigned long long)rval);
  }
  rep_wait_       = rv && !rr && !fuse_internal_reset();
  rep_wait_value_ = rval;
  // The outputs are known only once the power-on resets have asserted
  if (checks_on_ && rv && !rr && first_rep_wait_ == 0) first_rep_wait_ = cycle_;
  if (checks_on_ && rv && rr) {
    RepEvent e;
    e.cycle  = cycle_;
    e.mem    = top_->rep_mem_o;
    e.repair = Repair::unpack(top_->rep_repair_o);
    rep_log_.push_back(e);
    std::string why;
    const bool allowed = fuse_model_->transfer(int(e.mem), e.repair.pack(), &why);
    check(allowed, "repair output: %s", why.c_str());
  }

  // Signature port into the signature input
  const bool sv       = top_->sig_valid_o;
  const bool sr       = top_->sig_ready_o;
  const uint64_t sval = uint64_t(top_->sig_o) & ((uint64_t{1} << kSigW) - 1);
  if (checks_on_ && !mbist_internal_reset() && sig_wait_ && (!sv || sval != sig_wait_value_) &&
      stream_errors_ < kMaxMessages) {
    ++stream_errors_;
    error("signature withdrawn or changed while waiting: 0x%llx -> %s0x%llx",
          (unsigned long long)sig_wait_value_, sv ? "" : "invalid ", (unsigned long long)sval);
  }
  sig_wait_       = sv && !sr && !mbist_internal_reset();
  sig_wait_value_ = sval;
  if (checks_on_ && sv && sr) {
    SigEvent e;
    e.cycle  = cycle_;
    e.mem    = unsigned(sval & 31u);
    e.status = unsigned((sval >> 5) & 3u);
    e.repair = Repair::unpack(sval >> 7);
    sig_log_.push_back(e);
    fuse_model_->capture(int(e.mem), fuse::SigStatus(e.status), e.repair.pack());
  }

  if (checks_on_ && top_->exp_valid_o && top_->exp_ready_i) ++exp_transfers_;
}

// =============================================================================
// APB masters
// =============================================================================
#define CM_SYS_APB_PINS(p)                                                   \
  CData& psel    = (p) == Port::MBIST ? top_->mbist_psel_i : top_->fuse_psel_i;       \
  CData& penable = (p) == Port::MBIST ? top_->mbist_penable_i : top_->fuse_penable_i; \
  CData& pwrite  = (p) == Port::MBIST ? top_->mbist_pwrite_i : top_->fuse_pwrite_i;   \
  SData& paddr   = (p) == Port::MBIST ? top_->mbist_paddr_i : top_->fuse_paddr_i;    \
  IData& pwdata  = (p) == Port::MBIST ? top_->mbist_pwdata_i : top_->fuse_pwdata_i;   \
  CData& pstrb   = (p) == Port::MBIST ? top_->mbist_pstrb_i : top_->fuse_pstrb_i;     \
  CData& pprot   = (p) == Port::MBIST ? top_->mbist_pprot_i : top_->fuse_pprot_i;

void Harness::apb_drive(Port port) {
  CM_SYS_APB_PINS(port)
  ApbMaster& m = apb_[unsigned(port)];
  switch (m.state) {
    case ApbState::IDLE:
      if (m.busy) {
        m.state      = ApbState::SETUP;
        m.reset_seen = port == Port::MBIST ? mbist_internal_reset() : fuse_internal_reset();
        m.prot       = rng_.below(8);
        m.noise      = uint32_t(rng_.next());
      }
      break;
    case ApbState::SETUP:
      m.state             = ApbState::ACCESS;
      m.txn.access_cycles = 1;
      break;
    case ApbState::ACCESS:
      ++m.txn.access_cycles;
      break;
  }

  if (m.state == ApbState::IDLE) {
    psel    = 0;
    penable = 0;
    pprot   = rng_.below(8);
    pwrite  = rng_.below(2);
    paddr   = rng_.below(1u << 12);
    pwdata  = uint32_t(rng_.next());
    pstrb   = rng_.below(16);
    return;
  }
  psel    = 1;
  penable = m.state == ApbState::ACCESS;
  pprot   = m.prot;
  pwrite  = m.txn.write;
  paddr   = m.txn.addr & 0xfffu;
  pwdata  = m.txn.write ? m.txn.wdata : m.noise;
  pstrb   = m.txn.write ? (m.txn.strb & 0xfu) : 0u;
}

void Harness::apb_sample(Port port) {
  ApbMaster& m = apb_[unsigned(port)];
  if (m.state != ApbState::ACCESS) return;
  const bool mb      = port == Port::MBIST;
  const char* name   = mb ? "MBIST" : "fuse";
  if (mb ? mbist_internal_reset() : fuse_internal_reset()) m.reset_seen = true;
  const bool pready  = mb ? top_->mbist_pready_o : top_->fuse_pready_o;
  // A register access takes one wait state; the fuse image window one to six
  const unsigned most = (!mb && image_window(m.txn.addr)) ? 7u : 2u;
  if (pready) {
    if (!m.reset_seen && (m.txn.access_cycles < 2 || m.txn.access_cycles > most) &&
        apb_errors_ < kMaxMessages) {
      ++apb_errors_;
      error("%s APB %s 0x%03x completed after %u access cycles", name,
            m.txn.write ? "write" : "read", m.txn.addr, m.txn.access_cycles);
    }
    m.txn.done      = true;
    m.txn.rdata     = mb ? top_->mbist_prdata_o : top_->fuse_prdata_o;
    m.txn.err       = mb ? top_->mbist_pslverr_o : top_->fuse_pslverr_o;
    m.txn.end_cycle = cycle_;
    m.state         = ApbState::IDLE;
    m.busy          = false;
    return;
  }
  if (m.txn.access_cycles >= kApbAccessLimit) {
    error("%s APB %s 0x%03x: no PREADY in %u access cycles", name, m.txn.write ? "write" : "read",
          m.txn.addr, kApbAccessLimit);
    m.state = ApbState::IDLE;
    m.busy  = false;
  }
}

ApbResult Harness::apb(Port port, bool write, uint32_t addr, uint32_t data, unsigned strb) {
  ApbMaster& m = apb_[unsigned(port)];
  if (m.busy) throw std::logic_error("APB transfer started while one is in flight");
  m.txn       = ApbResult();
  m.txn.write = write;
  m.txn.addr  = addr;
  m.txn.wdata = data;
  m.txn.strb  = strb;
  m.busy      = true;
  while (m.busy) cycle();
  return m.txn;
}

uint32_t Harness::rd(Port port, uint32_t addr) {
  const ApbResult r = apb(port, false, addr);
  check(r.done && !r.err, "%s read of 0x%03x ended with PSLVERR or no PREADY",
        port == Port::MBIST ? "MBIST" : "fuse", addr);
  return r.rdata;
}

void Harness::wr(Port port, uint32_t addr, uint32_t data) {
  const ApbResult r = apb(port, true, addr, data);
  check(r.done && !r.err, "%s write of 0x%08x to 0x%03x ended with PSLVERR or no PREADY",
        port == Port::MBIST ? "MBIST" : "fuse", data, addr);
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

void Harness::func_write(unsigned id, uint32_t addr, const Word& data) {
  func_drive(id, true, addr, data);
  cycle();
}

Word Harness::func_read(unsigned id, uint32_t addr) {
  const size_t first = func_log_.size();
  func_drive(id, false, addr, zero_word());
  cycle();
  const uint64_t access_cycle = cycle_ - 1;
  if (mem(id).latency > 1) cycle(mem(id).latency - 1);
  const Word seen = masked(get_word(top_->func_rdata_o, id * kMaxWidth), mem(id).width);
  const FuncAccess* hit = nullptr;
  for (size_t i = first; i < func_log_.size(); ++i)
    if (func_log_[i].mem == id && func_log_[i].cycle == access_cycle && !func_log_[i].write)
      hit = &func_log_[i];
  if (!check(hit != nullptr, "functional read of memory %u address 0x%x did not reach the macro",
             id, addr))
    return seen;
  check(seen == hit->data, "functional read of memory %u address 0x%x: port %s, macro %s", id,
        addr, to_hex(seen, mem(id).width).c_str(), to_hex(hit->data, mem(id).width).c_str());
  return seen;
}

// =============================================================================
// DPI entries
// =============================================================================
void Harness::dpi_table_entry(unsigned index, const MemCfg& e, unsigned stage) {
  ++table_entries_seen_;
  if (index >= kNumMems) {
    error("table check: index %u out of range", index);
    return;
  }
  if (!(e == table()[index]))
    error("table check: entry %u differs: SystemVerilog %s, C++ %s", index, e.describe().c_str(),
          table()[index].describe().c_str());
  if (stage != unsigned(test_stage_after()[index]))
    error("table check: stage after %u differs: SystemVerilog %u, C++ %d", index, stage,
          int(test_stage_after()[index]));
}

void Harness::dpi_macro_init(unsigned id, const MemCfg& e) {
  ++macro_inits_seen_;
  if (id >= kNumMems || !(e == table()[id]) || !e.present)
    error("table check: macro shell %u has %s", id, e.describe().c_str());
}

// The collar model follows the collar's inputs and predicts its macro ports;
// the array is then accessed with the ports as driven
void Harness::dpi_macro_cycle(unsigned id, bool ce, bool we, uint32_t addr, const Word& wdata,
                              uint64_t repair, unsigned mon_sel, unsigned mon_cmd,
                              uint32_t mon_addr, const Word& mon_data, bool mon_rst_n,
                              bool mon_func_ce, bool mon_func_we, uint32_t mon_func_addr,
                              const Word& mon_func_wdata, Word& rdata) {
  rdata = zero_word();
  if (id >= kNumMems || !macros_[id]) return;
  const MemCfg& c         = mem(id);
  CollarModel& col        = collar_[id];
  MacroModel& m           = *macros_[id];
  const bool test_en      = (mon_sel >> 7) & 1u;
  const unsigned sel_mem  = (mon_sel >> 2) & 31u;
  const unsigned ovr      = mon_sel & 3u;
  const bool collar_reset = !col.s2;
  const bool test         = !collar_reset && test_en && sel_mem == id;

  // Expected macro ports
  bool e_ce;
  bool e_we;
  uint32_t e_addr;
  Word e_wdata;
  Repair e_rep;
  if (test) {
    e_ce    = mon_cmd == 1 || mon_cmd == 2;
    e_we    = mon_cmd == 2;
    e_addr  = mon_addr & (c.words() - 1);
    e_wdata = masked(mon_data, c.width);
    switch (ovr) {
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
    std::string bad;
    if (ce != e_ce) bad += " ce";
    if (ce && e_ce && we != e_we) bad += " we";
    if (ce && e_ce && addr != e_addr) bad += " addr";
    if (ce && e_ce && we && e_we && act_wdata != e_wdata) bad += " wdata";
    if (!act_rep.same_effect(e_rep)) bad += " repair";
    if (!bad.empty() && port_errors_ < kMaxMessages) {
      ++port_errors_;
      error("collar %u macro ports differ in%s (%s mode, sel 0x%02x cmd %u): repair %s, "
            "expected %s",
            id, bad.c_str(), test ? "test" : collar_reset ? "reset" : "functional", mon_sel,
            mon_cmd, act_rep.describe().c_str(), e_rep.describe().c_str());
    }
  }
  if (!test && !collar_reset) {
    col.port      = act_rep;
    col.port_seen = true;
  }

  // Array access
  try {
    m.set_repair(act_rep);
    if (ce) {
      const uint32_t a = addr & (c.words() - 1);
      if (we)
        m.write(a, act_wdata);
      else
        rdata = m.read(a);
      if (!test && func_log_.size() < kFuncLogCap) {
        FuncAccess acc;
        acc.cycle = cycle_;
        acc.mem   = id;
        acc.write = we;
        acc.addr  = a;
        acc.data  = we ? act_wdata : rdata;
        func_log_.push_back(acc);
      }
    } else {
      m.idle_cycle();
    }
  } catch (const std::exception& ex) {
    error("macro %u: %s", id, ex.what());
  }

  // Collar state at this edge: repair load, then the reset synchronizer
  if (!collar_reset && mon_cmd == 3 && sel_mem == id) {
    col.func = Repair::unpack(mon_data[0] & ((uint64_t{1} << kRepairW) - 1));
    repair_log_.push_back(RepairCmd{cycle_, id, col.func});
  }
  col.s2 = col.s1;
  col.s1 = mon_rst_n;
  if (!col.s2) col.func = Repair{};
}

}  // namespace sys
}  // namespace cm

// =============================================================================
// DPI functions
// =============================================================================
using cm::sys::current_harness;

static cm::MemCfg cfg_from_dpi(svBit present, unsigned a, unsigned c, unsigned w, unsigned l,
                               unsigned s, svBit swap, unsigned rx, unsigned cx) {
  cm::MemCfg e = cm::mem_entry(a, c, w, l, s, swap != 0, rx, cx);
  e.present    = present != 0;
  return e;
}

void cm_sys_dpi_table_entry(unsigned int index, svBit present, unsigned int addr_bits,
                            unsigned int col_bits, unsigned int width, unsigned int latency,
                            unsigned int stages, svBit row_swap, unsigned int row_xor,
                            unsigned int col_xor, unsigned int stage_after) {
  if (cm::sys::Harness* h = current_harness())
    h->dpi_table_entry(index,
                       cfg_from_dpi(present, addr_bits, col_bits, width, latency, stages,
                                    row_swap, row_xor, col_xor),
                       stage_after);
}

void cm_dpi_macro_init(unsigned int mem_id, svBit present, unsigned int addr_bits,
                       unsigned int col_bits, unsigned int width, unsigned int latency,
                       unsigned int stages, svBit row_swap, unsigned int row_xor,
                       unsigned int col_xor) {
  if (cm::sys::Harness* h = current_harness())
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
  if (cm::sys::Harness* h = current_harness())
    h->dpi_macro_cycle(mem_id, ce != 0, we != 0, addr, cm::from_sv(wdata), repair,
                       mon_sel[0] & 0xffu, mon_cmd[0] & 3u, mon_addr, cm::from_sv(mon_data),
                       mon_rst_n != 0, mon_func_ce != 0, mon_func_we != 0, mon_func_addr,
                       cm::from_sv(mon_func_wdata), out);
  cm::to_sv(out, rdata);
}
