// =============================================================================
// cm_fuse_harness.h : clock, reset, port models and monitors of the fuse bench
// =============================================================================

#pragma once

#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "cm_fuse_macro.h"
#include "cm_fuse_model.h"
#include "cm_fuse_regs.h"
#include "cm_runner.h"

class VerilatedContext;
class Vcm_fuse_tb_top;

namespace cm {
namespace fuse {

// =============================================================================
// Builds
// =============================================================================
// chip: chip table and timing; fast: chip table, short pulse, setup and hold;
// table: test table with absent memories, short timing; small: chip table,
// short timing and an array of kSmallArray fuses
enum class Build : unsigned { CHIP = 0, FAST = 1, TABLE = 2, SMALL = 3 };

constexpr int kSmallArray = 256;

constexpr unsigned kChip  = 1u << 0;
constexpr unsigned kFast  = 1u << 1;
constexpr unsigned kTable = 1u << 2;
constexpr unsigned kSmall = 1u << 3;
constexpr unsigned kShort = kFast | kTable;
constexpr unsigned kAll   = kChip | kFast | kTable;

const char* build_name(Build b);
Timing build_timing(Build b);   // reset values of the timing registers
Table build_table(Build b);     // the table the SystemVerilog top is built with
int build_array(Build b);       // ARRAY_BITS of the build

// =============================================================================
// Register map
// =============================================================================
namespace reg {
constexpr uint32_t ID         = CM_FUSE_ID_OFFSET;
constexpr uint32_t CMD        = CM_FUSE_CMD_OFFSET;
constexpr uint32_t STATUS     = CM_FUSE_STATUS_OFFSET;
constexpr uint32_t ERROR      = CM_FUSE_ERROR_OFFSET;
constexpr uint32_t IRQ_STATUS = CM_FUSE_IRQ_STATUS_OFFSET;
constexpr uint32_t IRQ_ENABLE = CM_FUSE_IRQ_ENABLE_OFFSET;
constexpr uint32_t APPEND     = CM_FUSE_APPEND_OFFSET;
constexpr uint32_t LAST_LEN   = CM_FUSE_LAST_LEN_OFFSET;
constexpr uint32_t COUNT      = CM_FUSE_COUNT_OFFSET;
constexpr uint32_t PULSES     = CM_FUSE_PULSES_OFFSET;
constexpr uint32_t T_READ     = CM_FUSE_T_READ_OFFSET;
constexpr uint32_t T_PULSE    = CM_FUSE_T_PULSE_OFFSET;
constexpr uint32_t T_PGM      = CM_FUSE_T_PGM_OFFSET;
constexpr uint32_t T_LIMIT    = CM_FUSE_T_LIMIT_OFFSET;
constexpr uint32_t RAW_ADDR   = CM_FUSE_RAW_ADDR_OFFSET;
constexpr uint32_t RAW_DATA   = CM_FUSE_RAW_DATA_OFFSET;
inline uint32_t image_lo(unsigned m) { return CM_FUSE_IMAGE_LO_OFFSET(m); }
inline uint32_t image_hi(unsigned m) { return CM_FUSE_IMAGE_HI_OFFSET(m); }

constexpr uint32_t CMD_LOAD       = CM_FUSE_CMD_LOAD_MASK;
constexpr uint32_t CMD_PROGRAM    = CM_FUSE_CMD_PROGRAM_MASK;
constexpr uint32_t CMD_DISTRIBUTE = CM_FUSE_CMD_DISTRIBUTE_MASK;
constexpr uint32_t CMD_ABORT      = CM_FUSE_CMD_ABORT_MASK;
constexpr uint32_t CMD_RAW_READ   = CM_FUSE_CMD_RAW_READ_MASK;

constexpr uint32_t IRQ_LOAD_END    = CM_FUSE_IRQ_LOAD_END_MASK;
constexpr uint32_t IRQ_PROGRAM_END = CM_FUSE_IRQ_PROGRAM_END_MASK;
constexpr uint32_t IRQ_ERROR       = CM_FUSE_IRQ_ERROR_MASK;
constexpr uint32_t IRQ_RAW_END     = CM_FUSE_IRQ_RAW_END_MASK;

inline unsigned st_seq(uint32_t s) { return CM_FUSE_FIELD_GET(s, CM_FUSE_STATUS_SEQ); }
inline unsigned st_result(uint32_t s) { return CM_FUSE_FIELD_GET(s, CM_FUSE_STATUS_PGM_RESULT); }
}  // namespace reg

// =============================================================================
// Records
// =============================================================================
struct ApbResult {
  bool     done        = false;
  bool     write       = false;
  uint32_t addr        = 0;
  uint32_t wdata       = 0;
  unsigned strb        = 0xf;
  uint32_t rdata       = 0;
  bool     err         = false;
  bool     reset_seen  = false;   // the reset met the transfer
  unsigned waits       = 0;       // access cycles with PREADY low
  uint64_t setup_cycle = 0;
  uint64_t end_cycle   = 0;       // cycle with PREADY high
};

struct Sig {
  unsigned  mem    = 0;
  SigStatus status = SigStatus::REPAIRED;
  uint64_t  value  = 0;
  unsigned  delay  = 0;           // cycles with valid low before it is offered
};

struct SigTransfer {
  uint64_t  cycle  = 0;
  unsigned  mem    = 0;
  SigStatus status = SigStatus::REPAIRED;
  uint64_t  value  = 0;
};

struct RepTransfer {
  uint64_t cycle = 0;
  unsigned mem   = 0;
  uint64_t value = 0;
};

// Outputs of the block in one evaluation: the handshake outputs, then the
// macro's strobe, pulse and program enable
struct PortSnapshot {
  bool pready    = false;
  bool irq       = false;
  bool sig_ready = false;
  bool rep_valid = false;
  bool load_done = false;
  bool load_ok   = false;
  bool read      = false;
  bool pulse     = false;
  bool pgm_en    = false;

  // Names of the handshake outputs that differ from another snapshot
  std::string handshake_changes(const PortSnapshot& other) const;
  std::string describe() const;
};

using PinFall = cm::PinFallOf<PortSnapshot>;

// What a PROGRAM did on the macro against the model's prediction
struct ProgramCheck {
  bool          ran        = false;
  uint64_t      accept     = 0;   // cycle that ended with the accepting edge
  uint64_t      end        = 0;   // cycle in which SEQ was seen idle again
  ProgramStim   stim;
  ProgramResult predicted;
  long          pulses_seen = 0;
  long          actions_seen = 0;  // margin reads and pulses
  int           abort_action = ProgramStim::kNever;  // actions before the ABORT's edge
  bool          abort_edge_met = false;  // an action rose in the cycle after that edge
};

using cm::Watchdog;

// =============================================================================
// Harness
// =============================================================================
class Harness : public HarnessBase {
 public:
  // The reset pin is low when the constructor returns; power_up() releases it
  Harness(Build build, const std::string& test, uint64_t seed, uint64_t cycle_limit, int argc,
          char** argv, uint64_t init_salt = 0);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  // A second harness of the same test and seed with another random initial
  // state
  std::unique_ptr<Harness> twin(uint64_t init_salt) const;

  Build build() const { return build_; }
  const Table& table() const { return table_; }
  Timing reset_timing() const { return build_timing(build_); }
  FuseModel& model() { return model_; }
  FuseMacro& macro() { return *macro_; }
  FuseCells& cells() { return macro_->cells(); }
  std::mt19937_64& rng() { return rng_; }
  uint64_t rand(uint64_t n) { return n ? rng_() % n : 0; }
  bool chance(unsigned percent) { return rand(100) < percent; }
  uint64_t seed() const { return seed_; }

  // Clock
  void cycle(unsigned n = 1);
  bool wait_until(const std::function<bool()>& cond, uint64_t max_cycles);
  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }

  // Reset pin, applied from the next cycle; pin_low drops it now and raises
  // it after the given cycles without waiting
  void set_rst(bool rst_n) { rst_next_ = rst_n; }
  void pin_low(unsigned cycles);
  // Pin low for the given cycles (if high), then high until the internal
  // reset has released; returns the first cycle out of reset
  uint64_t power_up(unsigned low_cycles = 4);
  bool rst_pin() const { return rst_in_; }
  // From the 2nd rising edge after rst_ni falls to the 2nd after it rises;
  // the handshake outputs are low only here
  bool internal_reset() const { return !rst_s2_; }
  // From the cycle with rst_ni low until the internal reset releases
  bool in_reset() const { return !rst_in_ || !rst_s2_ || closing_; }
  // Drops rst_ni for low_cycles cycles (2 at least) in the first cycle in
  // which cond holds, after the other inputs of that cycle are applied and
  // before its rising edge; pin_fall() keeps the outputs around the fall
  void pin_low_when(std::function<bool(Harness&)> cond, unsigned low_cycles);
  bool pin_fall_armed() const { return bool(fall_cond_); }
  const PinFall& pin_fall() const { return pin_fall_; }
  PortSnapshot snapshot() const;
  uint64_t release_cycle() const { return release_cycle_; }
  unsigned resets() const { return resets_; }

  // APB master
  unsigned apb_post(bool write, uint32_t addr, uint32_t data = 0, unsigned strb = 0xf);
  const ApbResult& apb_result(unsigned id) const { return apb_txn_.at(id); }
  bool apb_idle() const;
  // The transfer in progress is in its access phase, and its number
  bool apb_in_access() const { return apb_state_ == ApbState::ACCESS; }
  int apb_current() const { return apb_cur_; }
  void apb_wait(unsigned id);
  ApbResult apb_read(uint32_t addr);
  ApbResult apb_write(uint32_t addr, uint32_t data, unsigned strb = 0xf);
  uint32_t rd(uint32_t addr);                       // no PSLVERR expected
  void wr(uint32_t addr, uint32_t data, unsigned strb = 0xf);
  void wr_err(uint32_t addr, uint32_t data, const char* why);  // PSLVERR expected
  uint32_t rd_err(uint32_t addr, const char* why);  // PSLVERR and zero expected
  void apb_gap(unsigned lo, unsigned hi) { gap_lo_ = lo; gap_hi_ = hi; }
  // Posts a transfer whose setup cycle is the next cycle, with no gap
  unsigned apb_post_now(bool write, uint32_t addr, uint32_t data = 0, unsigned strb = 0xf);
  // The master keeps PSEL and PENABLE through a reset when set
  void apb_hold_through_reset(bool on) { apb_hold_reset_ = on; }
  // The master is reset by rst_ni when set. When the pin falls, at a cycle
  // start or between edges, it drops its transfer and the queued ones
  // (done, reset_seen, end_cycle the cycle of the fall) and starts none
  // until the pin is high again.
  void apb_reset_by_pin(bool on) { apb_pin_reset_ = on; }
  // Access cycles of the transfer in progress sampled so far
  unsigned apb_access_cycles() const { return apb_access_; }

  // Signature source
  void sig_push(const Sig& s) { sig_queue_.push_back(s); }
  void sig_push(unsigned mem, SigStatus st, uint64_t value, unsigned delay = 0);
  void sig_delays(unsigned lo, unsigned hi) { sig_delay_lo_ = lo; sig_delay_hi_ = hi; }
  void sig_clear() { sig_queue_.clear(); sig_offered_ = false; sig_armed_ = false; }
  bool sig_idle() const { return sig_queue_.empty(); }
  bool sig_valid() const;
  bool sig_ready() const;
  const std::vector<SigTransfer>& sig_log() const { return sig_log_; }
  // Pushes and waits for the transfer; false when the bound ran out
  bool capture(unsigned mem, SigStatus st, uint64_t value, uint64_t max_cycles = 2000);

  // Repair receiver: ready percent, and stalls of stall_lo..stall_hi cycles
  // starting with stall_percent in a cycle; force overrides the pattern
  void rep_pattern(unsigned ready_percent, unsigned stall_percent = 0, unsigned stall_lo = 0,
                   unsigned stall_hi = 0);
  void rep_force(int level) { rep_force_ = level; }   // -1 pattern, 0 low, 1 high
  bool rep_valid() const;
  unsigned rep_mem() const;
  uint64_t rep_value() const;
  const std::vector<RepTransfer>& rep_log() const { return rep_log_; }

  // Pins
  void set_dist_req(bool v) { dist_req_ = v; }
  void set_supply(bool ok);
  bool supply() const { return supply_; }
  void set_test_en(bool v) { test_en_ = v; }
  bool load_done() const;
  bool load_ok() const;
  bool irq() const;
  bool pready() const;
  bool pgm_en() const;
  bool pulse_pin() const;
  bool read_pin() const;
  bool margin_pin() const;

  // Load and program tracking
  const LoadResult& last_load() const { return last_load_; }
  uint64_t load_start_cycle() const { return load_start_; }
  uint64_t load_done_cycle() const { return load_done_at_; }  // first load_done_o after the start
  bool program_running() const { return pgm_active_; }
  // Polls STATUS until SEQ is idle, then holds the macro against the model
  ProgramCheck wait_program(uint64_t max_cycles);
  const ProgramCheck& last_program() const { return last_pgm_; }
  // PROGRAM by APB and wait_program with a bound from the session length
  ProgramCheck program();
  uint64_t program_bound() const;
  // Reset pin low, power-up load, quiet point and the state check
  void reload(const char* where, unsigned low_cycles = 4);
  long pulses_since_program() const { return pulse_rises_ - pgm_pulse_base_; }
  // Margin reads and pulses of the running or last program sequence
  long program_actions() const { return pgm_actions_; }
  long pulse_rises() const { return pulse_rises_; }
  long read_rises() const { return read_rises_; }
  long pgm_en_rises() const { return pgm_en_rises_; }

  // Waits for load_done_o, the APB master and the signature source; false
  // when the bound ran out
  bool wait_quiet(uint64_t max_cycles);
  // Registers and image against the model, at a quiet point
  void check_state(const char* where);
  void check_image(const char* where, bool flags = true);
  uint32_t expected_status() const;
  uint32_t expected_error() const { return model_.errors(); }
  uint32_t expected_irq() const { return model_.irq_status(); }
  void clear_error_expectation(uint32_t bits) { model_.clear_errors(bits); }
  // A cause or interrupt bit that the test saw set against the order of its
  // own writes
  void expect_error_set(uint32_t bits) { model_.set_error_bits(bits); }
  void expect_irq_set(uint32_t bits) { model_.set_irq_bits(bits); }
  void expect_irq_clear(uint32_t bits) { model_.clear_irq(bits); }
  uint32_t irq_enable() const { return irq_enable_; }

  // Callback in every cycle before the rising edge, outputs of that cycle
  std::function<void(Harness&)> on_sample;

  // Output trace for the known-output comparison
  bool trace_outputs = false;
  const std::vector<std::vector<uint64_t>>& trace() const { return trace_; }

  // Measures and the end-of-test checks
  void measure(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void finish();
  const std::vector<std::string>& measures() const { return measures_; }

 private:
  enum class ApbState { IDLE, SETUP, ACCESS };

  void eval();
  void low_phase();
  void sample_phase();
  void rising_edge();
  void apb_drive();
  void apb_sample();
  void apb_complete(ApbResult& t);
  void apb_drop();
  void on_cmd(uint32_t value, uint64_t edge);
  void sig_drive();
  void rep_drive();
  void macro_step();
  void monitor_rep();
  void monitor();
  void check_sim_errors();
  void on_reset_fall();
  void on_internal_reset();
  void on_reset_release();
  void fall_between_edges();
  void start_load(bool command, uint64_t edge);
  void program_accept(uint64_t edge);
  void finish_program();
  void record_trace();
  void feed_capture(int mem, SigStatus st, uint64_t value, uint64_t edge);
  void distribute(uint64_t edge);
  void advance_predictor();
  bool sequence_may_run() const;
  void check_table();

  int argc_;
  char** argv_;
  uint64_t base_seed_;
  Build build_;
  Table table_;
  std::string test_;
  uint64_t seed_;
  uint64_t cycle_limit_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vcm_fuse_tb_top> top_;
  std::unique_ptr<FuseMacro> macro_;
  FuseModel model_;
  bool checks_on_ = false;
  bool print_cycles_ = false;

  // Reset
  bool rst_in_ = false;
  bool rst_next_ = false;
  bool rst_s1_ = false;
  bool rst_s2_ = false;
  bool rst_s2_seen_ = false;
  bool closing_ = false;
  uint64_t pin_fell_at_ = 0;
  uint64_t pin_rose_at_ = 0;
  int pin_low_left_ = -1;
  uint64_t release_cycle_ = 0;
  unsigned resets_ = 0;
  std::function<bool(Harness&)> fall_cond_;
  unsigned fall_low_cycles_ = 2;
  PinFall pin_fall_;

  // Synchronized inputs as the block sees them
  bool dist_req_ = false;
  bool dreq_s1_ = false;
  bool dreq_s2_ = false;
  bool dreq_seen_ = false;
  bool supply_ = true;
  bool supply_s1_ = false;
  bool supply_s2_ = false;
  bool test_en_ = false;

  // APB
  ApbState apb_state_ = ApbState::IDLE;
  std::deque<unsigned> apb_queue_;
  std::vector<ApbResult> apb_txn_;
  int apb_cur_ = -1;
  unsigned apb_gap_left_ = 0;
  unsigned gap_lo_ = 0;
  unsigned gap_hi_ = 2;
  unsigned apb_access_ = 0;
  bool apb_hold_reset_ = false;
  bool apb_pin_reset_ = false;
  unsigned apb_prot_ = 0;
  uint32_t apb_noise_ = 0;

  // Register copies of the harness
  Timing timing_;
  uint64_t staging_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t raw_addr_ = 0;
  uint64_t raw_until_ = 0;

  // Signature source
  std::deque<Sig> sig_queue_;
  bool sig_offered_ = false;
  bool sig_armed_ = false;
  unsigned sig_wait_ = 0;
  unsigned sig_delay_lo_ = 0;
  unsigned sig_delay_hi_ = 0;
  std::vector<SigTransfer> sig_log_;
  uint64_t last_sig_xfer_ = 0;
  bool sig_xfer_in_load_ = false;

  // Receiver
  unsigned rep_pct_ = 100;
  unsigned stall_pct_ = 0;
  unsigned stall_lo_ = 0;
  unsigned stall_hi_ = 0;
  unsigned stall_left_ = 0;
  int rep_force_ = -1;
  std::vector<RepTransfer> rep_log_;
  bool rep_waiting_ = false;
  unsigned rep_wait_mem_ = 0;
  uint64_t rep_wait_value_ = 0;
  unsigned hold_errors_ = 0;

  // Macro monitor
  size_t violations_seen_ = 0;
  bool pulse_q_ = false;
  bool read_q_ = false;
  bool margin_q_ = false;
  long pulse_rises_ = 0;
  long read_rises_ = 0;
  long pgm_en_rises_ = 0;
  bool pgm_en_q_ = false;

  // Sequences
  LoadResult last_load_;
  uint64_t load_start_ = 0;
  uint64_t load_done_at_ = 0;
  bool load_window_ = false;
  bool passes_window_ = false;
  bool load_done_q_ = false;
  bool load_done_rose_ = false;
  uint64_t load_low_until_ = 0;
  uint64_t last_event_ = 0;
  bool pgm_active_ = false;
  bool pgm_closed_by_sig_ = false;
  uint64_t pgm_accept_ = 0;
  long pgm_pulse_base_ = 0;
  long pgm_en_base_ = 0;
  size_t pgm_log_base_ = 0;
  FuseCells pgm_before_;
  long pgm_actions_ = 0;
  int pgm_abort_at_ = ProgramStim::kNever;
  bool pgm_abort_probe_ = false;
  bool pgm_abort_met_ = false;
  ProgramStim pgm_stim_;
  ProgramCheck last_pgm_;
  bool supply_s2_q_ = false;
  unsigned reset_errors_ = 0;
  unsigned refuse_errors_ = 0;
  unsigned predictor_errors_ = 0;

  std::vector<std::vector<uint64_t>> trace_;

  std::vector<std::string> measures_;
};

// =============================================================================
// Helpers shared by the tests
// =============================================================================
// Random repair value, with random enables and fields beyond the widths
uint64_t random_repair(std::mt19937_64& rng);
// Random value with all four spares enabled
uint64_t full_repair(std::mt19937_64& rng);
// Records of random present memories, each memory once
std::vector<Record> random_records(Harness& h, unsigned count, bool full = false);
// Session bits of records, with the void bit when asked
Bits session_of(const Table& t, const std::vector<Record>& recs, bool void_bit = false);
// Preloads bits into the macro at a bit position; returns the next position
int preload(Harness& h, const Bits& bits, int at);
std::vector<unsigned> present_mems(const Table& t);
// Records whose session is exactly len bits long, empty when none was found
std::vector<Record> records_for_length(Harness& h, int len);
// Bit positions of the ones of a session placed at a bit
std::vector<int> session_ones(const Bits& session, int at);

// =============================================================================
// Test registry
// =============================================================================
struct TestInfo {
  std::string name;
  unsigned build_mask;
  uint64_t cycle_limit;
  std::function<void(Harness&)> body;
};

std::vector<TestInfo>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, unsigned build_mask, uint64_t cycle_limit,
                std::function<void(Harness&)> body) {
    test_registry().push_back(TestInfo{name, build_mask, cycle_limit, std::move(body)});
  }
};

#define CM_FUSE_CAT2(a, b) a##b
#define CM_FUSE_CAT(a, b) CM_FUSE_CAT2(a, b)
// CM_TEST(name, builds, cycle limit) { body using h }
#define CM_TEST(name, builds, limit)                                                      \
  static void CM_FUSE_CAT(test_body_, name)(::cm::fuse::Harness & h);                     \
  static ::cm::fuse::TestRegistrar CM_FUSE_CAT(test_reg_, name)(                          \
      #name, builds, limit, CM_FUSE_CAT(test_body_, name));                               \
  static void CM_FUSE_CAT(test_body_, name)(::cm::fuse::Harness & h)

}  // namespace fuse
}  // namespace cm
