// =============================================================================
// cm_fuse_harness.cpp : clock, reset, port models and monitors of the fuse bench
// =============================================================================

#include "cm_fuse_harness.h"

#include <algorithm>
#include <cstdio>

#include "Vcm_fuse_tb_top.h"
#include "verilated.h"

namespace cm {
namespace fuse {

namespace {

constexpr unsigned kMaxPortMessages = 8;
constexpr uint64_t kQuietCycles     = 8;
constexpr unsigned kApbTimeout      = 64;
constexpr uint32_t kImageBase       = 0x100;
constexpr uint32_t kImageEnd        = 0x200;

uint64_t fnv(const std::string& s) {
  uint64_t h = 1469598103934665603ull;
  for (char c : s) h = (h ^ uint8_t(c)) * 1099511628211ull;
  return h;
}

uint32_t byte_mask(unsigned strb) {
  uint32_t m = 0;
  for (unsigned i = 0; i < 4; ++i)
    if ((strb >> i) & 1u) m |= 0xffu << (8 * i);
  return m;
}

template <class Wide>
uint64_t wide_field(const Wide& w, unsigned lsb, unsigned width) {
  uint64_t v = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned b = lsb + i;
    v |= uint64_t((w[b / 32] >> (b % 32)) & 1u) << i;
  }
  return v;
}

// Registers with exactly one wait state and their writability
enum class RegKind { NONE, RO, WO, RW, W1C, IMAGE_LO, IMAGE_HI };

RegKind reg_kind(uint32_t addr) {
  const uint32_t a = addr & 0xffcu;
  if (a >= kImageBase && a < kImageEnd) return (a & 4u) ? RegKind::IMAGE_HI : RegKind::IMAGE_LO;
  switch (a) {
    case reg::ID:
    case reg::STATUS:
    case reg::APPEND:
    case reg::LAST_LEN:
    case reg::COUNT:
    case reg::PULSES:
    case reg::RAW_DATA:   return RegKind::RO;
    case reg::CMD:        return RegKind::WO;
    case reg::ERROR:
    case reg::IRQ_STATUS: return RegKind::W1C;
    case reg::IRQ_ENABLE:
    case reg::T_READ:
    case reg::T_PULSE:
    case reg::T_PGM:
    case reg::T_LIMIT:
    case reg::RAW_ADDR:   return RegKind::RW;
    default:              return RegKind::NONE;
  }
}

}  // namespace

// =============================================================================
// Builds
// =============================================================================
const char* build_name(Build b) {
  switch (b) {
    case Build::CHIP:  return "chip";
    case Build::FAST:  return "fast";
    case Build::TABLE: return "table";
    case Build::SMALL: return "small";
  }
  return "?";
}

Timing build_timing(Build b) {
  Timing t;
  if (b != Build::CHIP) {
    t.t_pulse = 8;
    t.t_setup = 4;
    t.t_hold  = 4;
  }
  return t;
}

// Same rule as the test table of cm_fuse_tb_top
Table build_table(Build b) {
  if (b != Build::TABLE) return Table::chip();
  Table t;
  for (int i = 0; i < kNumMems; ++i)
    if (i % 7 != 3) t.set(i, 1 + (i * 5) % 14, 1 + (i * 3) % 8);
  return t;
}

int build_array(Build b) { return b == Build::SMALL ? kSmallArray : kChipArray; }

std::vector<TestInfo>& test_registry() {
  static std::vector<TestInfo> r;
  return r;
}

// =============================================================================
// Construction
// =============================================================================
Harness::Harness(Build build, const std::string& test, uint64_t seed, uint64_t cycle_limit,
                 int argc, char** argv, uint64_t init_salt)
    : argc_(argc),
      argv_(argv),
      base_seed_(seed),
      build_(build),
      table_(build_table(build)),
      test_(test),
      seed_(seed ^ fnv(test)),
      cycle_limit_(cycle_limit),
      rng_(seed ^ fnv(test) ^ 0x5eedull),
      model_(build_table(build), build_array(build)),
      pgm_before_(build_array(build)) {
  ctx_ = std::make_unique<VerilatedContext>();
  ctx_->commandArgs(argc, argv);
  if (!ctx_->commandArgsPlusMatch("verilator+rand+reset+")[0]) ctx_->randReset(2);
  // A zero seed would make Verilator draw one from the system
  const uint64_t s = uint64_t(ctx_->randSeed()) + (seed_ & 0xffffu) + init_salt * 7919u;
  ctx_->randSeed(int(s % 0x7ffffffeu) + 1);
  ctx_->fatalOnError(false);
  print_cycles_ = ctx_->commandArgsPlusMatch("trace")[0] != 0;
  // Assertions are switched on once the reset has settled the random state
  ctx_->assertOn(false);

  macro_ = std::make_unique<FuseMacro>(build_array(build), uint32_t(seed_));
  macro_->set_timing(reset_timing());
  timing_ = reset_timing();
  model_.set_reset_timing(timing_);
  model_.set_edge(0);

  top_ = std::make_unique<Vcm_fuse_tb_top>(ctx_.get(), "top");
  top_->clk_i            = 0;
  top_->rst_ni           = 0;
  top_->test_en_i        = 0;
  top_->psel_i           = 0;
  top_->penable_i        = 0;
  top_->sig_valid_i      = 0;
  top_->rep_ready_i      = 0;
  top_->dist_req_i       = 0;
  top_->fuse_supply_ok_i = 1;
  top_->fuse_rdata_i     = 0;
  rst_in_   = false;
  rst_next_ = false;
  eval();
  check_table();

  cycle(3);
  checks_on_ = true;
  ctx_->assertOn(true);
}

std::unique_ptr<Harness> Harness::twin(uint64_t init_salt) const {
  return std::make_unique<Harness>(build_, test_, base_seed_, cycle_limit_, argc_, argv_, init_salt);
}

Harness::~Harness() {
  if (ctx_) Verilated::threadContextp(ctx_.get());
  if (top_) top_->final();
  top_.reset();
}

void Harness::check_table() {
  for (int i = 0; i < kNumMems; ++i) {
    const unsigned e       = unsigned(wide_field(top_->table_o, unsigned(i) * 9, 9));
    const bool present     = (e >> 8) & 1u;
    const unsigned row     = (e >> 4) & 0xfu;
    const unsigned io      = e & 0xfu;
    const MemCfg& c        = table_[i];
    const bool same = present == c.present &&
                      (!present || (int(row) == c.row_bits && int(io) == c.io_bits));
    check(same, "table check: memory %d built as present %d row %u io %u, harness %d %d %d", i,
          int(present), row, io, int(c.present), c.row_bits, c.io_bits);
  }
}

// =============================================================================
// Checks
// =============================================================================
void Harness::measure(const char* fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  measures_.push_back(vformat(fmt, ap));
  va_end(ap);
}

void Harness::check_sim_errors() {
  if (!ctx_->gotError()) return;
  ctx_->gotError(false);
  ctx_->gotFinish(false);
  if (!checks_on_) return;
  error("simulation reported an error (assertion or $error, printed above)");
  // A property that keeps failing prints every cycle, so the test ends here
  throw Watchdog("stopped at the first simulation error");
}

void Harness::finish() {
  std::string why;
  if (!model_.dist().advance(cycle_, &why)) error("repair output: %s", why.c_str());
  check(macro_->violations().empty(), "fuse macro rules broken %zu times",
        macro_->violations().size());
  if (pgm_active_ && !in_reset()) {
    // A sequence still running at the end was not checked
    error("test ended with a program sequence that was never waited for");
  }
}

// =============================================================================
// Clock
// =============================================================================
void Harness::eval() {
  // Two harnesses may live in one test; each evaluates under its own context
  Verilated::threadContextp(ctx_.get());
  ctx_->timeInc(1);
  top_->eval();
}

void Harness::cycle(unsigned n) {
  for (unsigned i = 0; i < n; ++i) {
    low_phase();
    sample_phase();
    rising_edge();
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
  // Reset pin
  if (pin_low_left_ >= 0) {
    if (pin_low_left_ == 0) {
      rst_next_     = true;
      pin_low_left_ = -1;
    } else {
      --pin_low_left_;
    }
  }
  const bool was = rst_in_;
  rst_in_        = rst_next_;
  top_->rst_ni   = rst_in_;
  if (was && !rst_in_) {
    pin_fell_at_ = cycle_;
    on_reset_fall();
  }
  if (!was && rst_in_) pin_rose_at_ = cycle_;
  if (!rst_in_) closing_ = true;

  top_->test_en_i        = test_en_;
  top_->dist_req_i       = dist_req_;
  top_->fuse_supply_ok_i = supply_;
  macro_->set_supply_ok(supply_);
  apb_drive();
  sig_drive();
  rep_drive();
  eval();
  if (fall_cond_ && rst_in_ && fall_cond_(*this)) fall_between_edges();
}

void Harness::sample_phase() {
  macro_step();
  if (!in_reset() && !rst_s2_seen_) {
    rst_s2_seen_ = true;
    on_reset_release();
  }
  monitor_rep();
  apb_sample();
  monitor();
  advance_predictor();
  if (on_sample) on_sample(*this);
  if (trace_outputs) record_trace();
  if (print_cycles_)
    std::printf("  cyc %6llu rst %d/%d psel %d pen %d pw %d a %03x rdy %d err %d rd %08x | sv %d sr %d "
                "| rv %d rr %d rm %2u | done %d ok %d irq %d | f a %4u r %d m %d en %d p %d d %02x\n",
                (unsigned long long)cycle_, int(rst_in_), int(!in_reset()), int(top_->psel_i),
                int(top_->penable_i), int(top_->pwrite_i), unsigned(top_->paddr_i), int(top_->pready_o),
                int(top_->pslverr_o), unsigned(top_->prdata_o), int(top_->sig_valid_i),
                int(top_->sig_ready_o), int(top_->rep_valid_o), int(top_->rep_ready_i),
                unsigned(top_->rep_mem_o), int(top_->load_done_o), int(top_->load_ok_o),
                int(top_->irq_o), unsigned(top_->fuse_addr_o), int(top_->fuse_read_o),
                int(top_->fuse_margin_o), int(top_->fuse_pgm_en_o), int(top_->fuse_pulse_o),
                unsigned(top_->fuse_rdata_i));
}

void Harness::rising_edge() {
  top_->clk_i = 1;
  eval();
  const bool s2_was = rst_s2_;
  rst_s2_ = rst_s1_;
  rst_s1_ = rst_in_;
  if (!rst_s2_) rst_s2_seen_ = false;
  if (!s2_was && rst_s2_) closing_ = false;
  if (s2_was && !rst_s2_) on_internal_reset();
  if (!rst_s2_) {
    dreq_s1_ = dreq_s2_ = false;
    supply_s1_ = supply_s2_ = false;
  } else {
    dreq_s2_   = dreq_s1_;
    dreq_s1_   = dist_req_;
    supply_s2_ = supply_s1_;
    supply_s1_ = supply_;
  }
  ++cycle_;
  check_sim_errors();
  top_->clk_i = 0;
  eval();
  if (cycle_ >= cycle_limit_) {
    char buf[96];
    std::snprintf(buf, sizeof buf, "watchdog: cycle limit %llu reached",
                  (unsigned long long)cycle_limit_);
    throw Watchdog(buf);
  }
}

// =============================================================================
// Reset
// =============================================================================
void Harness::pin_low(unsigned cycles) {
  rst_next_     = false;
  pin_low_left_ = int(cycles);
}

uint64_t Harness::power_up(unsigned low_cycles) {
  set_rst(false);
  pin_low_left_ = -1;
  cycle(low_cycles);
  set_rst(true);
  if (!wait_until([this] { return !in_reset(); }, 16)) error("internal reset did not release");
  // The release is recorded at the next sample, which is still this cycle
  return cycle_;
}

// The pin cuts the macro's strobe, pulse and enable at once, so a sequence in
// progress is not held to the model. The ports work on until the internal
// reset asserts.
void Harness::on_reset_fall() {
  ++resets_;
  pgm_active_        = false;
  pgm_closed_by_sig_ = false;
  if (apb_pin_reset_) apb_drop();
}

// At the edge that asserts the internal reset. Transfers up to that edge are
// checked before the reset clears the predictor; values received before the
// reset do not count after it. A master reset with the block drops its
// transfer at the same edge, and one that is not keeps it. A master reset by
// the pin has dropped it when the pin fell.
void Harness::on_internal_reset() {
  std::string why;
  if (!model_.dist().advance(cycle_, &why) && predictor_errors_ < kMaxPortMessages) {
    ++predictor_errors_;
    error("repair output: %s", why.c_str());
  }
  model_.reset();
  timing_ = reset_timing();
  macro_->set_timing(timing_);
  pgm_active_        = false;
  pgm_closed_by_sig_ = false;
  load_window_       = false;
  passes_window_     = false;
  load_done_rose_    = false;
  sig_xfer_in_load_  = false;
  irq_enable_        = 0;
  raw_addr_          = 0;
  raw_until_         = 0;
  staging_           = 0;
  rep_waiting_       = false;
  if (apb_state_ != ApbState::IDLE && !apb_hold_reset_) {
    ApbResult& t  = apb_txn_[size_t(apb_cur_)];
    t.done        = true;
    t.reset_seen  = true;
    t.end_cycle   = cycle_ + 1;
    apb_state_    = ApbState::IDLE;
    apb_cur_      = -1;
  } else if (apb_state_ != ApbState::IDLE) {
    apb_txn_[size_t(apb_cur_)].reset_seen = true;
  }
}

void Harness::pin_low_when(std::function<bool(Harness&)> cond, unsigned low_cycles) {
  fall_cond_       = std::move(cond);
  fall_low_cycles_ = std::max(2u, low_cycles);
  pin_fall_        = PinFall();
}

// Inputs of the cycle are applied and evaluated with the pin high, then the
// pin falls and the block is evaluated again before the edge. A master reset
// by the pin leaves its transfer first, so that the two snapshots differ only
// by the pin.
void Harness::fall_between_edges() {
  if (apb_pin_reset_) {
    apb_drop();
    eval();
  }
  pin_fall_.fired  = true;
  pin_fall_.cycle  = cycle_;
  pin_fall_.before = snapshot();
  fall_cond_       = nullptr;
  rst_in_          = false;
  rst_next_        = false;
  pin_low_left_    = int(fall_low_cycles_) - 1;
  closing_         = true;
  pin_fell_at_     = cycle_;
  top_->rst_ni     = 0;
  on_reset_fall();
  eval();
  pin_fall_.after = snapshot();
}

PortSnapshot Harness::snapshot() const {
  PortSnapshot p;
  p.pready    = top_->pready_o;
  p.irq       = top_->irq_o;
  p.sig_ready = top_->sig_ready_o;
  p.rep_valid = top_->rep_valid_o;
  p.load_done = top_->load_done_o;
  p.load_ok   = top_->load_ok_o;
  p.read      = top_->fuse_read_o;
  p.pulse     = top_->fuse_pulse_o;
  p.pgm_en    = top_->fuse_pgm_en_o;
  return p;
}

std::string PortSnapshot::handshake_changes(const PortSnapshot& o) const {
  std::string s;
  note_change(s, pready, o.pready, "pready_o");
  note_change(s, irq, o.irq, "irq_o");
  note_change(s, sig_ready, o.sig_ready, "sig_ready_o");
  note_change(s, rep_valid, o.rep_valid, "rep_valid_o");
  note_change(s, load_done, o.load_done, "load_done_o");
  note_change(s, load_ok, o.load_ok, "load_ok_o");
  return s;
}

std::string PortSnapshot::describe() const {
  char buf[160];
  std::snprintf(buf, sizeof buf,
                "pready %d irq %d sig_ready %d rep_valid %d load_done %d load_ok %d | read %d pulse %d "
                "pgm_en %d",
                int(pready), int(irq), int(sig_ready), int(rep_valid), int(load_done), int(load_ok),
                int(read), int(pulse), int(pgm_en));
  return buf;
}

void Harness::on_reset_release() {
  release_cycle_ = cycle_;
  if (apb_state_ == ApbState::ACCESS) apb_access_ = 0;
  // The load starts in this cycle, after the releasing edge
  start_load(false, cycle_ - 1);
}

void Harness::start_load(bool command, uint64_t edge) {
  model_.set_edge(edge);
  last_load_      = model_.load(macro_->cells(), command);
  load_start_     = edge + 1;
  load_done_at_   = 0;
  load_window_    = true;
  passes_window_  = true;
  load_low_until_ = load_start_ + 2;
  sig_xfer_in_load_ = false;
  last_event_     = cycle_;
  note("load started: append %d, sessions %d, records %d, errors %s", last_load_.append,
       last_load_.sessions, last_load_.records, error_names(last_load_.errors).c_str());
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

unsigned Harness::apb_post_now(bool write, uint32_t addr, uint32_t data, unsigned strb) {
  if (!apb_idle()) error("APB master busy when a transfer was to start at once");
  apb_gap_left_ = 0;
  return apb_post(write, addr, data, strb);
}

bool Harness::apb_idle() const { return apb_queue_.empty() && apb_state_ == ApbState::IDLE; }

void Harness::apb_wait(unsigned id) {
  while (!apb_txn_.at(id).done) cycle();
}

void Harness::apb_drive() {
  switch (apb_state_) {
    case ApbState::IDLE:
      if (apb_gap_left_ > 0) {
        --apb_gap_left_;
      } else if (!apb_queue_.empty() && (apb_pin_reset_ ? rst_in_ : apb_hold_reset_ || !in_reset())) {
        // A master that is not reset with the block may start in its reset,
        // and one reset by the pin once the pin is high
        apb_cur_ = int(apb_queue_.front());
        apb_queue_.pop_front();
        apb_state_ = ApbState::SETUP;
        apb_txn_[size_t(apb_cur_)].setup_cycle = cycle_;
        apb_prot_  = unsigned(rand(8));
        apb_noise_ = uint32_t(rng_());
      }
      break;
    case ApbState::SETUP:
      apb_state_  = ApbState::ACCESS;
      apb_access_ = 0;
      break;
    case ApbState::ACCESS:
      break;
  }

  if (apb_state_ == ApbState::IDLE) {
    top_->pprot_i   = unsigned(rand(8));
    top_->psel_i    = 0;
    top_->penable_i = 0;
    top_->pwrite_i  = unsigned(rand(2));
    top_->paddr_i   = unsigned(rand(1u << 12));
    top_->pwdata_i  = uint32_t(rng_());
    top_->pstrb_i   = unsigned(rand(16));
    return;
  }
  const ApbResult& t = apb_txn_[size_t(apb_cur_)];
  top_->pprot_i   = apb_prot_;
  top_->psel_i    = 1;
  top_->penable_i = apb_state_ == ApbState::ACCESS;
  top_->pwrite_i  = t.write;
  top_->paddr_i   = t.addr & 0xfffu;
  top_->pwdata_i  = t.write ? t.wdata : apb_noise_;
  top_->pstrb_i   = t.write ? (t.strb & 0xfu) : 0;
}

// Master reset by the pin. PSEL and PENABLE go low before the next edge, and
// the block is evaluated again by the caller. A dropped write never reaches
// apb_complete(), so the model does not expect it.
void Harness::apb_drop() {
  auto drop = [this](unsigned id) {
    ApbResult& t = apb_txn_[id];
    t.done       = true;
    t.reset_seen = true;
    t.end_cycle  = cycle_;
  };
  if (apb_state_ != ApbState::IDLE) drop(unsigned(apb_cur_));
  for (unsigned id : apb_queue_) drop(id);
  apb_queue_.clear();
  apb_state_      = ApbState::IDLE;
  apb_cur_        = -1;
  apb_access_     = 0;
  top_->psel_i    = 0;
  top_->penable_i = 0;
}

void Harness::apb_sample() {
  if (apb_state_ != ApbState::ACCESS) return;
  ApbResult& t = apb_txn_[size_t(apb_cur_)];
  if (internal_reset()) {
    t.reset_seen = true;
    apb_access_  = 0;
    return;
  }
  ++apb_access_;
  if (!top_->pready_o) {
    if (apb_access_ > kApbTimeout) {
      error("APB %s 0x%03x: no PREADY within %u access cycles", t.write ? "write" : "read",
            t.addr, kApbTimeout);
      t.done = true;
      t.err  = true;
      apb_state_ = ApbState::IDLE;
      apb_cur_   = -1;
    }
    return;
  }
  t.done      = true;
  t.rdata     = top_->prdata_o;
  t.err       = top_->pslverr_o;
  t.waits     = apb_access_ - 1;
  t.end_cycle = cycle_;
  apb_state_  = ApbState::IDLE;
  apb_cur_    = -1;
  apb_gap_left_ = gap_lo_ + unsigned(rand(gap_hi_ - gap_lo_ + 1));
  apb_complete(t);
}

void Harness::apb_complete(ApbResult& t) {
  const RegKind kind = reg_kind(t.addr);
  const uint32_t a   = t.addr & 0xffcu;
  const char* dir    = t.write ? "write" : "read";
  // The write takes effect, and read data is taken, at the edge before the
  // cycle with PREADY high
  const uint64_t edge = t.end_cycle - 1;

  // Wait states
  const bool window_wait = (kind == RegKind::IMAGE_LO && !t.write) || kind == RegKind::IMAGE_HI;
  if (window_wait) {
    check(t.waits >= 1 && t.waits <= 6, "APB %s 0x%03x took %u wait states, expected 1 to 6", dir,
          t.addr, t.waits);
  } else {
    check(t.waits == 1, "APB %s 0x%03x took %u wait states, expected 1", dir, t.addr, t.waits);
  }
  if (t.err && !t.write) check(t.rdata == 0, "read of 0x%03x with PSLVERR returned 0x%08x", t.addr, t.rdata);

  // Refusals the harness can tell on its own
  if (kind == RegKind::NONE) check(t.err, "%s of unmapped 0x%03x without PSLVERR", dir, t.addr);
  if (t.write && kind == RegKind::RO)
    check(t.err, "write to read-only 0x%03x without PSLVERR", t.addr);
  if (!t.write && kind != RegKind::NONE)
    check(!t.err, "read of 0x%03x ended with PSLVERR", t.addr);
  if (t.write && kind == RegKind::IMAGE_LO) check(!t.err, "write to IMAGE_LO ended with PSLVERR");
  const int image_mem = int((a - kImageBase) / 8);
  if (t.write && kind == RegKind::IMAGE_HI && !table_.present(image_mem))
    check(t.err, "write to IMAGE_HI of absent memory %d without PSLVERR", image_mem);
  if (t.write && kind == RegKind::IMAGE_HI && table_.present(image_mem) && t.err)
    check(passes_window_ || pgm_active_,
          "write to IMAGE_HI of memory %d ended with PSLVERR while capture was allowed", image_mem);
  if (t.write && a == reg::CMD) {
    const unsigned seqs = ((t.wdata & reg::CMD_LOAD) ? 1 : 0) + ((t.wdata & reg::CMD_PROGRAM) ? 1 : 0) +
                          ((t.wdata & reg::CMD_RAW_READ) ? 1 : 0);
    if (seqs > 1) check(t.err, "CMD write 0x%x with %u sequence bits without PSLVERR", t.wdata, seqs);
    if (seqs == 0) check(!t.err, "CMD write 0x%x without a sequence bit ended with PSLVERR", t.wdata);
    // A single sequence command is refused only while a sequence runs
    if (t.err && seqs == 1) {
      check(sequence_may_run(), "CMD write 0x%x refused while no sequence could run", t.wdata);
      model_.busy();
    }
  }

  if (!t.write || t.err) return;
  const uint32_t bm = byte_mask(t.strb);
  const uint32_t w  = t.wdata;
  switch (kind) {
    case RegKind::WO:
      on_cmd(w, edge);
      break;
    case RegKind::W1C:
      if (a == reg::ERROR)
        model_.clear_errors(w & bm);
      else
        model_.clear_irq(w & bm);
      break;
    case RegKind::RW: {
      auto merge = [&](uint32_t old, uint32_t mask) { return ((old & ~bm) | (w & bm)) & mask; };
      if (a == reg::IRQ_ENABLE) irq_enable_ = merge(irq_enable_, 0xfu);
      if (a == reg::RAW_ADDR) raw_addr_ = merge(raw_addr_, 0x1ffu);
      if (a == reg::T_READ) timing_.t_read = merge(timing_.t_read, 0xffu);
      if (a == reg::T_PULSE) timing_.t_pulse = merge(timing_.t_pulse, 0xffffu);
      if (a == reg::T_PGM) {
        const uint32_t v = merge(timing_.t_setup | (timing_.t_hold << 16), 0xffffffffu);
        timing_.t_setup  = v & 0xffffu;
        timing_.t_hold   = v >> 16;
      }
      if (a == reg::T_LIMIT) timing_.pulse_limit = merge(timing_.pulse_limit, 0xfu);
      model_.timing() = timing_;
      macro_->set_timing(timing_);
      break;
    }
    case RegKind::IMAGE_LO:
      staging_ = (staging_ & ~uint64_t(bm)) | (w & bm);
      break;
    case RegKind::IMAGE_HI: {
      if (pgm_active_) {
        pgm_closed_by_sig_ = true;
        finish_program();
      }
      if (passes_window_) sig_xfer_in_load_ = true;
      const uint64_t v = (uint64_t(w & 0xffffu) << 32) | (staging_ & 0xffffffffu);
      feed_capture(image_mem, SigStatus::REPAIRED, v, edge);
      last_event_ = cycle_;
      break;
    }
    default:
      break;
  }
}

bool Harness::sequence_may_run() const { return passes_window_ || pgm_active_ || cycle_ <= raw_until_; }

void Harness::on_cmd(uint32_t value, uint64_t edge) {
  const bool load = value & reg::CMD_LOAD;
  const bool pgm  = value & reg::CMD_PROGRAM;
  const bool raw  = value & reg::CMD_RAW_READ;
  last_event_     = cycle_;
  if ((load || pgm || raw) && pgm_active_) {
    // A sequence was accepted, so the program sequence had ended
    finish_program();
  }
  if (load || pgm || raw) {
    pgm_closed_by_sig_ = false;
    passes_window_     = false;
  }
  if (load) start_load(true, edge);
  if (pgm) program_accept(edge);
  if (raw) {
    model_.raw_read(macro_->cells(), raw_addr_);
    raw_until_ = cycle_ + 4 * (uint64_t(timing_.read_cycles()) + 2) + 16;
  }
  // ABORT placed by the actions the macro saw up to the edge at which it
  // took effect; the first one of a sequence counts
  if ((value & reg::CMD_ABORT) && !pgm && pgm_active_ && pgm_abort_at_ == ProgramStim::kNever) {
    pgm_abort_at_    = int(pgm_actions_);
    pgm_abort_probe_ = true;
    pgm_abort_met_   = false;
  }
  if (value & reg::CMD_DISTRIBUTE) distribute(edge);
}

ApbResult Harness::apb_read(uint32_t addr) {
  const unsigned id = apb_post(false, addr);
  apb_wait(id);
  return apb_txn_[id];
}

ApbResult Harness::apb_write(uint32_t addr, uint32_t data, unsigned strb) {
  const unsigned id = apb_post(true, addr, data, strb);
  apb_wait(id);
  return apb_txn_[id];
}

uint32_t Harness::rd(uint32_t addr) {
  const ApbResult r = apb_read(addr);
  check(!r.err, "read of 0x%03x ended with PSLVERR", addr);
  return r.rdata;
}

void Harness::wr(uint32_t addr, uint32_t data, unsigned strb) {
  const ApbResult r = apb_write(addr, data, strb);
  check(!r.err && !r.reset_seen, "write of 0x%08x to 0x%03x ended with PSLVERR", data, addr);
}

void Harness::wr_err(uint32_t addr, uint32_t data, const char* why) {
  const ApbResult r = apb_write(addr, data);
  check(r.err, "write of 0x%08x to 0x%03x (%s) without PSLVERR", data, addr, why);
}

uint32_t Harness::rd_err(uint32_t addr, const char* why) {
  const ApbResult r = apb_read(addr);
  check(r.err, "read of 0x%03x (%s) without PSLVERR", addr, why);
  check(r.rdata == 0, "read of 0x%03x with PSLVERR returned 0x%08x", addr, r.rdata);
  return r.rdata;
}

// =============================================================================
// Signature source and repair receiver
// =============================================================================
void Harness::sig_push(unsigned mem, SigStatus st, uint64_t value, unsigned delay) {
  Sig s;
  s.mem    = mem;
  s.status = st;
  s.value  = value;
  s.delay  = delay;
  sig_queue_.push_back(s);
}

void Harness::sig_drive() {
  if (!sig_offered_ && !sig_queue_.empty()) {
    if (!sig_armed_) {
      sig_wait_  = sig_queue_.front().delay +
                  sig_delay_lo_ + unsigned(rand(sig_delay_hi_ - sig_delay_lo_ + 1));
      sig_armed_ = true;
    }
    if (sig_wait_ > 0) {
      --sig_wait_;
    } else {
      sig_offered_ = true;
    }
  }
  if (sig_offered_) {
    const Sig& s       = sig_queue_.front();
    top_->sig_valid_i  = 1;
    top_->sig_mem_i    = s.mem;
    top_->sig_status_i = unsigned(s.status);
    top_->sig_repair_i = s.value & kRepairMask;
  } else {
    top_->sig_valid_i  = 0;
    top_->sig_mem_i    = unsigned(rand(32));
    top_->sig_status_i = unsigned(rand(4));
    top_->sig_repair_i = rng_() & kRepairMask;
  }
}

bool Harness::sig_valid() const { return top_->sig_valid_i; }
bool Harness::sig_ready() const { return top_->sig_ready_o; }

bool Harness::capture(unsigned mem, SigStatus st, uint64_t value, uint64_t max_cycles) {
  const size_t n = sig_log_.size();
  sig_push(mem, st, value);
  const bool ok = wait_until([&] { return sig_log_.size() > n; }, max_cycles);
  check(ok, "signature of memory %u not taken within %llu cycles", mem,
        (unsigned long long)max_cycles);
  return ok;
}

void Harness::rep_pattern(unsigned ready_percent, unsigned stall_percent, unsigned stall_lo,
                          unsigned stall_hi) {
  rep_pct_   = ready_percent;
  stall_pct_ = stall_percent;
  stall_lo_  = stall_lo;
  stall_hi_  = std::max(stall_lo, stall_hi);
  rep_force_ = -1;
}

void Harness::rep_drive() {
  bool ready;
  if (rep_force_ >= 0) {
    ready = rep_force_ != 0;
  } else if (stall_left_ > 0) {
    --stall_left_;
    ready = false;
  } else if (stall_pct_ && chance(stall_pct_)) {
    stall_left_ = stall_lo_ + unsigned(rand(stall_hi_ - stall_lo_ + 1));
    ready       = false;
  } else {
    ready = chance(rep_pct_);
  }
  top_->rep_ready_i = ready;
}

bool Harness::rep_valid() const { return top_->rep_valid_o; }
unsigned Harness::rep_mem() const { return top_->rep_mem_o; }
uint64_t Harness::rep_value() const { return uint64_t(top_->rep_repair_o) & kRepairMask; }

// =============================================================================
// Pins
// =============================================================================
void Harness::set_supply(bool ok) { supply_ = ok; }
bool Harness::load_done() const { return top_->load_done_o; }
bool Harness::load_ok() const { return top_->load_ok_o; }
bool Harness::irq() const { return top_->irq_o; }
bool Harness::pready() const { return top_->pready_o; }
bool Harness::pgm_en() const { return top_->fuse_pgm_en_o; }
bool Harness::pulse_pin() const { return top_->fuse_pulse_o; }
bool Harness::read_pin() const { return top_->fuse_read_o; }
bool Harness::margin_pin() const { return top_->fuse_margin_o; }

// =============================================================================
// Macro and per-cycle monitors
// =============================================================================
void Harness::macro_step() {
  FuseMacro::Pins p;
  p.rst_n  = rst_in_;
  p.addr   = top_->fuse_addr_o;
  p.read   = top_->fuse_read_o;
  p.margin = top_->fuse_margin_o;
  p.pgm_en = top_->fuse_pgm_en_o;
  p.pulse  = top_->fuse_pulse_o;
  top_->fuse_rdata_i = macro_->step(p);
  eval();

  const auto& v = macro_->violations();
  for (; violations_seen_ < v.size(); ++violations_seen_)
    if (violations_seen_ < kMaxPortMessages)
      error("fuse macro: cycle %llu: %s", (unsigned long long)v[violations_seen_].cycle,
            v[violations_seen_].what.c_str());
}

void Harness::monitor_rep() {
  const bool rst = internal_reset();

  // Hold rule, then the transfer; decided before the edge that ends the
  // cycle, so before any capture taken at that edge
  const bool rv       = top_->rep_valid_o;
  const unsigned rm   = top_->rep_mem_o;
  const uint64_t rval = rep_value();
  if (rep_waiting_ && !rst && hold_errors_ < kMaxPortMessages) {
    if (!rv || rm != rep_wait_mem_ || rval != rep_wait_value_) {
      ++hold_errors_;
      error("repair output dropped or changed before its transfer: valid %d mem %u value %s, held "
            "mem %u value %s", int(rv), rm, repair_str(rval).c_str(), rep_wait_mem_,
            repair_str(rep_wait_value_).c_str());
    }
  }
  rep_waiting_    = rv && !top_->rep_ready_i && !rst;
  rep_wait_mem_   = rm;
  rep_wait_value_ = rval;
  if (rv && top_->rep_ready_i && !rst) {
    rep_log_.push_back(RepTransfer{cycle_, rm, rval});
    check(table_.present(int(rm)), "repair output for absent memory %u", rm);
    if (table_.present(int(rm)))
      check(table_.canonical(int(rm), rval) == rval, "repair output of memory %u not canonical: %s",
            rm, repair_str(rval).c_str());
    // Checked by the predictor when it applies this edge
    model_.set_edge(cycle_);
    model_.transfer(int(rm), rval);
  }
}

void Harness::monitor() {
  const bool rst = internal_reset();

  // Handshake outputs closed while the internal reset is active, and the
  // macro's strobe, pulse and enable also while rst_ni is low
  if (checks_on_ && (rst || !rst_in_)) {
    const struct {
      bool v;
      bool closed;
      const char* name;
    } closed[] = {{bool(top_->pready_o), rst, "pready_o"},
                  {bool(top_->sig_ready_o), rst, "sig_ready_o"},
                  {bool(top_->rep_valid_o), rst, "rep_valid_o"},
                  {bool(top_->load_done_o), rst, "load_done_o"},
                  {bool(top_->load_ok_o), rst, "load_ok_o"},
                  {bool(top_->irq_o), rst, "irq_o"},
                  {bool(top_->fuse_read_o), true, "fuse_read_o"},
                  {bool(top_->fuse_pulse_o), true, "fuse_pulse_o"},
                  {bool(top_->fuse_pgm_en_o), true, "fuse_pgm_en_o"}};
    for (const auto& c : closed)
      if (c.v && c.closed && reset_errors_ < kMaxPortMessages) {
        ++reset_errors_;
        error("%s high in reset: rst_ni %d, fell %llu cycles ago, rose %llu cycles ago", c.name,
              int(rst_in_), (unsigned long long)(cycle_ - pin_fell_at_),
              (unsigned long long)(rst_in_ ? cycle_ - pin_rose_at_ : 0));
      }
  }
  if (!rst && cycle_ < load_low_until_ && (top_->load_done_o || top_->load_ok_o))
    error("load_done_o %d load_ok_o %d in cycle %llu of a load (0 is its first cycle)",
          int(top_->load_done_o), int(top_->load_ok_o), (unsigned long long)(cycle_ - load_start_));
  // With load_done_o high the read passes have ended, and load_ok_o gives
  // their result until the next load
  if (!rst && top_->load_done_o && bool(top_->load_ok_o) != model_.load_ok() && reset_errors_ < kMaxPortMessages) {
    ++reset_errors_;
    error("load_ok_o %d with load_done_o high, the last load's read passes %s", int(top_->load_ok_o),
          model_.load_ok() ? "found no error" : "found a CRC or format error");
  }

  // Macro activity
  const bool pulse = top_->fuse_pulse_o;
  const bool read  = top_->fuse_read_o;
  const bool pulse_rise = pulse && !pulse_q_;
  const bool read_rise  = read && !read_q_;
  const bool en_rise    = top_->fuse_pgm_en_o && !pgm_en_q_;
  if (pulse_rise) ++pulse_rises_;
  if (en_rise) ++pgm_en_rises_;
  pgm_en_q_ = top_->fuse_pgm_en_o;
  if (read_rise) ++read_rises_;
  pulse_q_ = pulse;
  read_q_  = read;
  if (pgm_active_) {
    const bool action = pulse_rise || (read_rise && top_->fuse_margin_o);
    if (action) ++pgm_actions_;
    if (pgm_abort_probe_) {
      pgm_abort_met_   = action;
      pgm_abort_probe_ = false;
    }
  }
  if (read_rise && passes_window_ && sig_xfer_in_load_ && refuse_errors_ < kMaxPortMessages) {
    ++refuse_errors_;
    error("capture taken during the load's read passes (a read strobe followed it)");
  }
  if ((pulse_rise || read_rise || en_rise) && pgm_closed_by_sig_ && refuse_errors_ < kMaxPortMessages) {
    ++refuse_errors_;
    error("capture taken while the program sequence ran (macro activity followed it)");
  }
  // Supply-good is checked in the cycle before a pulse rises: low here
  // refuses every pulse that has not risen yet
  if (pgm_active_ && pgm_stim_.supply_fail_pulse == ProgramStim::kNever && pgm_stim_.supply_ok &&
      !supply_s2_)
    pgm_stim_.supply_fail_pulse = int(pulse_rises_ - pgm_pulse_base_);

  // Distribute request edge: the synchronized request rises at this edge
  if (!rst && dreq_s1_ && !dreq_s2_ && !dreq_seen_) distribute(cycle_);
  dreq_seen_ = dreq_s1_ && !dreq_s2_;

  // Signature transfer
  if (top_->sig_valid_i && top_->sig_ready_o && !sig_queue_.empty() && sig_offered_ && !rst) {
    const Sig s = sig_queue_.front();
    sig_queue_.pop_front();
    sig_offered_ = false;
    sig_armed_   = false;
    if (pgm_active_) {
      pgm_closed_by_sig_ = true;
      finish_program();
    }
    if (passes_window_) sig_xfer_in_load_ = true;
    sig_log_.push_back(SigTransfer{cycle_, s.mem, s.status, s.value & kRepairMask});
    feed_capture(int(s.mem), s.status, s.value & kRepairMask, cycle_);
    last_sig_xfer_ = cycle_;
    last_event_    = cycle_;
  }

  // Load end: load_done_o rises once after the read passes, with nothing
  // pending or held, and stays high until the next load
  const bool done = top_->load_done_o && !rst;
  if (done && !load_done_q_) {
    if (!load_window_) {
      error("load_done_o rose outside a load");
    } else {
      load_window_    = false;
      passes_window_  = false;
      load_done_at_   = cycle_;
      load_done_rose_ = true;
    }
  }
  if (load_done_q_ && !done && !rst && cycle_ != load_start_)
    error("load_done_o fell %llu cycles after a load started (0 is its first cycle)",
          (unsigned long long)(cycle_ - load_start_));
  load_done_q_ = done;
  supply_s2_q_ = supply_s2_;
}

// =============================================================================
// Captures, requests and the distribution predictor
// =============================================================================
// The image of the model changes when the harness sees a capture; the
// predictor lets its pending bit land within the capture bound after the edge
// of its transfer. The predictor runs one edge behind the harness, because a
// register write is seen in the cycle after the edge at which it took effect.
void Harness::feed_capture(int mem, SigStatus st, uint64_t value, uint64_t edge) {
  model_.set_edge(edge);
  model_.capture(mem, st, value);
}

void Harness::distribute(uint64_t edge) {
  model_.set_edge(edge);
  model_.distribute();
  last_event_ = cycle_;
}

void Harness::advance_predictor() {
  if (cycle_ == 0) return;
  const uint64_t edge = cycle_ - 1;
  std::string why;
  bool ok = true;
  if (load_done_rose_) {
    load_done_rose_ = false;
    // A registered load_done_o rose from the state before this edge, a
    // combinational one from the state after it
    FuseModel before = model_;
    std::string early;
    if (before.observe_load_done(&early)) {
      model_ = std::move(before);
      ok     = model_.dist().advance(edge, &why);
    } else {
      ok = model_.dist().advance(edge, &why);
      std::string late;
      if (!model_.observe_load_done(&late))
        error("load_done_o rose while the model expects more transfers: %s", early.c_str());
    }
  } else {
    ok = model_.dist().advance(edge, &why);
  }
  if (!ok && predictor_errors_ < kMaxPortMessages) {
    ++predictor_errors_;
    error("repair output: %s", why.c_str());
  }
}

void Harness::record_trace() {
  if (!release_cycle_) return;
  const bool rst = in_reset();
  std::vector<uint64_t> v = {
      rst ? 0 : uint64_t(top_->prdata_o),   uint64_t(top_->pready_o),
      rst ? 0 : uint64_t(top_->pslverr_o),  uint64_t(top_->irq_o),
      uint64_t(top_->sig_ready_o),          uint64_t(top_->rep_valid_o),
      rst ? 0 : uint64_t(top_->rep_mem_o),  rst ? 0 : rep_value(),
      uint64_t(top_->load_done_o),          uint64_t(top_->load_ok_o),
      rst ? 0 : uint64_t(top_->fuse_addr_o), uint64_t(top_->fuse_read_o),
      rst ? 0 : uint64_t(top_->fuse_margin_o), uint64_t(top_->fuse_pgm_en_o),
      uint64_t(top_->fuse_pulse_o)};
  trace_.push_back(std::move(v));
}

// =============================================================================
// Program sequences
// =============================================================================
void Harness::program_accept(uint64_t edge) {
  pgm_active_        = true;
  pgm_closed_by_sig_ = false;
  pgm_accept_        = edge;
  pgm_before_        = macro_->cells();
  pgm_pulse_base_    = pulse_rises_;
  pgm_en_base_       = pgm_en_rises_;
  pgm_log_base_      = macro_->pulse_log().size();
  pgm_actions_       = 0;
  pgm_abort_at_      = ProgramStim::kNever;
  pgm_abort_probe_   = false;
  pgm_abort_met_     = false;
  pgm_stim_          = ProgramStim();
  // Supply-good as synchronized in the cycle of the accepting edge
  pgm_stim_.supply_ok = supply_s2_q_;
}

void Harness::finish_program() {
  if (!pgm_active_) return;
  pgm_active_ = false;
  ProgramCheck c;
  c.ran            = true;
  c.accept         = pgm_accept_;
  c.end            = cycle_;
  c.pulses_seen    = pulse_rises_ - pgm_pulse_base_;
  c.actions_seen   = pgm_actions_;
  c.abort_action   = pgm_abort_at_;
  c.abort_edge_met = pgm_abort_met_;
  last_event_      = cycle_;

  std::vector<int> seen;
  const auto& log = macro_->pulse_log();
  for (size_t i = pgm_log_base_; i < log.size(); ++i) seen.push_back(log[i].bit);

  // An ABORT is known from the action after its edge. When an action rose in
  // the cycle right after that edge, the controller may have decided it
  // before or after the ABORT, so both readings are tried.
  std::vector<ProgramStim> readings;
  ProgramStim st = pgm_stim_;
  if (pgm_abort_at_ != ProgramStim::kNever) st.abort_before_action = pgm_abort_at_;
  readings.push_back(st);
  if (pgm_abort_at_ != ProgramStim::kNever && pgm_abort_met_) {
    st.abort_before_action = pgm_abort_at_ + 1;
    readings.push_back(st);
  }
  struct Trial {
    FuseModel     model;
    FuseCells     cells;
    ProgramResult result;
    ProgramStim   stim;
    bool          same = false;
    std::string   why;
  };
  std::vector<Trial> trials;
  for (const ProgramStim& s : readings) {
    Trial t{model_, pgm_before_, ProgramResult(), s, false, std::string()};
    t.result = t.model.program(t.cells, s);
    std::vector<int> want;
    for (const PulseRec& p : t.result.pulse_log) want.push_back(p.bit);
    t.same = t.cells.same_state(macro_->cells(), &t.why) && want == seen;
    trials.push_back(std::move(t));
  }
  size_t pick = 0;
  while (pick < trials.size() && !trials[pick].same) ++pick;
  if (pick == trials.size()) pick = 0;
  Trial& t    = trials[pick];
  model_      = std::move(t.model);
  c.stim      = t.stim;
  c.predicted = t.result;

  check(t.cells.same_state(macro_->cells(), &t.why),
        "fuses after PROGRAM differ from the model (%s, outcome %s): %s",
        c.predicted.note.c_str(), pgm_result_name(c.predicted.outcome), t.why.c_str());

  // Pulse order
  std::vector<int> want;
  for (const PulseRec& p : c.predicted.pulse_log) want.push_back(p.bit);
  if (seen != want) {
    size_t k = 0;
    while (k < seen.size() && k < want.size() && seen[k] == want[k]) ++k;
    std::string a, b;
    for (size_t i = k > 2 ? k - 2 : 0; i < k + 6; ++i) {
      if (i < seen.size()) a += " " + std::to_string(seen[i]);
      if (i < want.size()) b += " " + std::to_string(want[i]);
    }
    error("PROGRAM pulses differ from the model at pulse %zu of %zu/%zu: bits%s, expected%s", k,
          seen.size(), want.size(), a.c_str(), b.c_str());
  }

  // A sequence that ends before any header leaves program enable low
  if (c.predicted.headers == 0 && c.predicted.outcome != PgmResult::ABORTED)
    check(pgm_en_rises_ == pgm_en_base_, "program enable raised by a PROGRAM that ended %s before any header",
          pgm_result_name(c.predicted.outcome));
  last_pgm_ = c;
  note("program: %s, append %d, pulses %d, abort at action %d%s", pgm_result_name(c.predicted.outcome),
       c.predicted.append, c.predicted.pulses, c.abort_action, c.abort_edge_met ? " (edge met)" : "");
}

ProgramCheck Harness::wait_program(uint64_t max_cycles) {
  const uint64_t limit = cycle_ + max_cycles;
  const bool was_active = pgm_active_;
  for (;;) {
    if (!pgm_active_ && was_active) break;
    const uint32_t s = rd(reg::STATUS);
    if (reg::st_seq(s) != unsigned(Seq::PROGRAM)) break;
    if (cycle_ >= limit) {
      error("program sequence did not end within %llu cycles", (unsigned long long)max_cycles);
      return ProgramCheck();
    }
    cycle(std::min<uint64_t>(32, std::max<uint64_t>(1, timing_.pulse_cycles() / 4)));
  }
  if (pgm_active_) finish_program();
  check(last_pgm_.ran, "no program sequence to wait for");
  return last_pgm_;
}

uint64_t Harness::program_bound() const {
  const int len  = std::max(64, model_.dirty_session_len() + 64);
  const uint64_t pulse = timing_.pulse_cycles() + 2 * (timing_.read_cycles() + 2) + 8;
  return uint64_t(len) * timing_.limit() * pulse + 2 * (timing_.t_setup + timing_.t_hold) +
         uint64_t(model_.array_bits() / kWordW) * (timing_.read_cycles() + 2) * 4 + 4000;
}

ProgramCheck Harness::program() {
  const uint64_t bound = program_bound();
  wr(reg::CMD, reg::CMD_PROGRAM);
  return wait_program(bound);
}

void Harness::reload(const char* where, unsigned low_cycles) {
  power_up(low_cycles);
  wait_quiet(200'000);
  check_state(where);
}

// =============================================================================
// Quiet points
// =============================================================================
bool Harness::wait_quiet(uint64_t max_cycles) {
  const uint64_t limit = cycle_ + max_cycles;
  for (;;) {
    const bool calm = apb_idle() && sig_queue_.empty() && !sig_offered_ && !in_reset() &&
                      top_->load_done_o && cycle_ - last_event_ > kQuietCycles && !pgm_active_;
    if (calm) {
      const uint64_t before = last_event_;
      const uint32_t st     = rd(reg::STATUS);
      if (!(st & (CM_FUSE_STATUS_PENDING_MASK | CM_FUSE_STATUS_SEQ_MASK)) && last_event_ == before &&
          !in_reset()) {
        std::string why;
        const bool idle = model_.settle_idle(&why);
        check(idle, "STATUS.PENDING low while the model expects more transfers: %s", why.c_str());
        return true;
      }
    }
    if (cycle_ >= limit) break;
    cycle(calm ? 4 : 1);
  }
  error("no quiet point within %llu cycles (load_done_o %d, signatures waiting %zu, program %d)",
        (unsigned long long)max_cycles, int(top_->load_done_o), sig_queue_.size(), int(pgm_active_));
  return false;
}

uint32_t Harness::expected_status() const {
  uint32_t s = 0;
  s |= CM_FUSE_STATUS_LOAD_DONE_MASK;
  if (model_.load_ok()) s |= CM_FUSE_STATUS_LOAD_OK_MASK;
  if (model_.stray_end()) s |= CM_FUSE_STATUS_STRAY_END_MASK;
  if (model_.discarded()) s |= CM_FUSE_STATUS_DISCARDED_MASK;
  if (model_.closed()) s |= CM_FUSE_STATUS_CLOSED_MASK;
  s |= CM_FUSE_FIELD_SET(CM_FUSE_STATUS_PGM_RESULT, unsigned(model_.pgm_result()));
  if (model_.raw_valid()) s |= CM_FUSE_STATUS_RAW_VALID_MASK;
  if (model_.format_lock()) s |= CM_FUSE_STATUS_FORMAT_LOCK_MASK;
  return s;
}

void Harness::check_image(const char* where, bool flags) {
  const uint32_t pend = CM_FUSE_IMAGE_HI_PENDING_MASK;
  for (int m = 0; m < kNumMems; ++m) {
    const uint32_t lo      = rd(reg::image_lo(unsigned(m)));
    const uint32_t hi      = rd(reg::image_hi(unsigned(m)));
    const uint32_t want_lo = model_.image_lo(m);
    const uint32_t want_hi = model_.image_hi(m) & ~pend;
    check(lo == want_lo && (hi & ~pend) == want_hi, "%s: image entry %d: seen %08x %08x, model %08x %08x", where, m, hi, lo, want_hi,
          want_lo);
    if (flags) check(!(hi & pend), "%s: image entry %d pending at a quiet point", where, m);
  }
}

void Harness::check_state(const char* where) {
  const uint32_t st = rd(reg::STATUS);
  check(st == expected_status(), "%s: STATUS 0x%04x, expected 0x%04x", where, st, expected_status());
  const uint32_t er = rd(reg::ERROR);
  check(er == expected_error(), "%s: ERROR %s, expected %s", where, error_names(er).c_str(),
        error_names(expected_error()).c_str());
  const uint32_t is = rd(reg::IRQ_STATUS);
  check(is == model_.irq_status(), "%s: IRQ_STATUS 0x%x, expected 0x%x", where, is, model_.irq_status());
  check(irq() == ((is & irq_enable_) != 0), "%s: irq_o %d with IRQ_STATUS 0x%x, IRQ_ENABLE 0x%x",
        where, int(irq()), is, irq_enable_);
  const uint32_t ap = rd(reg::APPEND);
  check(ap == uint32_t(model_.append()), "%s: APPEND %u, expected %d", where, ap, model_.append());
  const uint32_t ll = rd(reg::LAST_LEN);
  check(ll == uint32_t(model_.last_len()), "%s: LAST_LEN %u, expected %d", where, ll,
        model_.last_len());
  const uint32_t cn = rd(reg::COUNT);
  check(cn == model_.count_reg(), "%s: COUNT 0x%06x, expected 0x%06x", where, cn, model_.count_reg());
  const uint32_t pu = rd(reg::PULSES);
  check(pu == model_.pulses_reg(), "%s: PULSES 0x%08x, expected 0x%08x", where, pu,
        model_.pulses_reg());
  if (model_.raw_valid()) {
    const uint32_t rdv = rd(reg::RAW_DATA);
    check(rdv == model_.raw_data(), "%s: RAW_DATA 0x%02x, expected 0x%02x", where, rdv, model_.raw_data());
  }
  check_image(where, true);
  std::string why;
  const bool current = model_.dist().receiver_current(&why);
  check(current, "%s: receiver not current: %s", where, why.c_str());
  check(load_done() && load_ok() == model_.load_ok(), "%s: load_done_o %d load_ok_o %d, model ok %d",
        where, int(load_done()), int(load_ok()), int(model_.load_ok()));
}

// =============================================================================
// Helpers shared by the tests
// =============================================================================
uint64_t random_repair(std::mt19937_64& rng) {
  uint64_t v = rng() & kRepairMask;
  return v;
}

uint64_t full_repair(std::mt19937_64& rng) {
  return (rng() & kRepairMask) | 0x3ull | (0x3ull << 30);
}

std::vector<unsigned> present_mems(const Table& t) {
  std::vector<unsigned> v;
  for (int m = 0; m < kNumMems; ++m)
    if (t.present(m)) v.push_back(unsigned(m));
  return v;
}

std::vector<Record> random_records(Harness& h, unsigned count, bool full) {
  std::vector<unsigned> mems = present_mems(h.table());
  std::shuffle(mems.begin(), mems.end(), h.rng());
  if (count < mems.size()) mems.resize(count);
  std::sort(mems.begin(), mems.end());
  std::vector<Record> recs;
  for (unsigned m : mems) {
    const uint64_t v = full ? full_repair(h.rng()) : random_repair(h.rng());
    recs.push_back(Record{int(m), h.table().canonical(int(m), v)});
  }
  return recs;
}

Bits session_of(const Table& t, const std::vector<Record>& recs, bool void_bit) {
  Bits b = encode_session(t, recs);
  if (void_bit) b[kVoidPos] = 1;
  return b;
}

std::vector<Record> records_for_length(Harness& h, int len) {
  const std::vector<unsigned> mems = present_mems(h.table());
  for (int attempt = 0; attempt < 2000; ++attempt) {
    std::vector<unsigned> order = mems;
    std::shuffle(order.begin(), order.end(), h.rng());
    std::vector<Record> recs;
    int left = len - kHeaderW - kCrcW;
    for (unsigned m : order) {
      if (left == 0) break;
      // Masks whose record fits, the exact one preferred
      std::vector<unsigned> fit;
      int exact = -1;
      for (unsigned mask = 0; mask < 16; ++mask) {
        const uint64_t v = make_repair(mask & 3, 0, 0, mask >> 2, 0, 0);
        const int rl     = h.table().record_len(int(m), v);
        if (rl == left) exact = int(mask);
        if (rl <= left - kRecHeadW || rl == left) fit.push_back(mask);
      }
      if (fit.empty()) continue;
      unsigned mask = exact >= 0 ? unsigned(exact) : fit[h.rand(fit.size())];
      if (exact < 0 && left > 120) mask = fit.back();
      const uint64_t raw  = random_repair(h.rng());
      const uint64_t v    = (raw & ~(0x3ull | (0x3ull << 30))) | (mask & 3) | (uint64_t(mask >> 2) << 30);
      const uint64_t c    = h.table().canonical(int(m), v);
      recs.push_back(Record{int(m), c});
      left -= h.table().record_len(int(m), c);
    }
    if (left == 0) {
      std::sort(recs.begin(), recs.end(), [](const Record& a, const Record& b) { return a.mem < b.mem; });
      return recs;
    }
  }
  return {};
}

std::vector<int> session_ones(const Bits& session, int at) {
  std::vector<int> v;
  for (size_t i = 0; i < session.size(); ++i)
    if (session[i]) v.push_back(at + int(i));
  return v;
}

int preload(Harness& h, const Bits& bits, int at) {
  h.cells().preload_bits(bits, size_t(at));
  return at + int(bits.size());
}

}  // namespace fuse
}  // namespace cm
