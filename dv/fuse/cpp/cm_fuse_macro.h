// =============================================================================
// cm_fuse_macro.h : behavioral fuse macro with timing checks
// =============================================================================

#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "cm_fuse_model.h"

namespace cm {
namespace fuse {

class FuseMacro {
 public:
  // Controller outputs sampled in one cycle
  struct Pins {
    bool     rst_n  = true;   // rst_ni as driven by the test
    unsigned addr   = 0;      // fuse_addr_o, 11 bits
    bool     read   = false;  // fuse_read_o
    bool     margin = false;  // fuse_margin_o
    bool     pgm_en = false;  // fuse_pgm_en_o
    bool     pulse  = false;  // fuse_pulse_o
  };

  struct Violation {
    uint64_t    cycle = 0;
    std::string what;
  };

  struct PulseLog {
    uint64_t cycle = 0;   // cycle in which the pulse rose
    int      bit   = 0;
    int      width = 0;   // cycles high
    bool     applied = false;  // reached the fuse
    bool     cut   = false;    // ended by a reset
  };

  // One window of program enable, from its rise to its fall
  struct EnableLog {
    uint64_t rise   = 0;      // first high cycle
    uint64_t fall   = 0;      // first low cycle, 0 while high
    int      pulses = 0;      // pulses that rose in the window
    bool     cut    = false;  // ended by a reset
  };

  // What a pulse cut short by a reset leaves in its fuse
  enum class CutPulse { BLANK, PROGRAMMED, WEAK };

  struct ReadLog {
    uint64_t cycle  = 0;  // cycle in which the strobe rose
    int      word   = 0;
    bool     margin = false;
    uint8_t  data   = 0;
    bool     cut    = false;
  };

  explicit FuseMacro(int array_bits = kChipArray, uint32_t seed = 1);

  // Timing the controller is expected to use (register values; zero acts as 1
  // for the strobe and the pulse)
  void set_timing(const Timing& timing) { timing_ = timing; }
  const Timing& timing() const { return timing_; }

  // Supply-good as driven by the test (fuse_supply_ok_i)
  void set_supply_ok(bool ok) { supply_ok_ = ok; }
  bool supply_ok() const { return supply_ok_; }

  // Whether a pulse cut by a reset reaches its fuse (off by default)
  void set_cut_pulse_programs(bool on) { cut_pulse_ = on ? CutPulse::PROGRAMMED : CutPulse::BLANK; }
  void set_cut_pulse(CutPulse effect) { cut_pulse_ = effect; }

  // Contents and faults
  FuseCells&       cells() { return cells_; }
  const FuseCells& cells() const { return cells_; }

  // Called once a cycle with the outputs of that cycle; the returned byte is
  // driven on fuse_rdata_i before the edge that ends it. A read returns the
  // word at the end of its strobe and holds it until the next strobe rises,
  // and the data is random otherwise. A pulse reaches its fuse when it ends,
  // if it rose with program enable and the synchronized supply-good input
  // was high in the cycle before it rose. Program
  // enable must stay high through d + T_HOLD after the last cycle d of its
  // last pulse, or after the last cycle of its setup when it gave no pulse.
  uint8_t step(const Pins& pins);
  uint8_t rdata() const { return rdata_; }
  uint64_t cycle() const { return cycle_; }

  // Rule violations, each with its cycle; a test fails when any is logged
  const std::vector<Violation>& violations() const { return violations_; }
  void clear_violations() { violations_.clear(); }
  std::string violation_text(size_t max_lines = 10) const;

  // Activity
  const std::vector<PulseLog>& pulse_log() const { return pulse_log_; }
  const std::vector<ReadLog>&  read_log() const { return read_log_; }
  const std::vector<EnableLog>& enable_log() const { return enable_log_; }
  void clear_logs();
  int  pulses(int bit) const { return cells_.pulses(bit); }
  long reads() const { return static_cast<long>(read_log_.size()); }
  bool busy() const { return read_high_ || pulse_high_; }
  bool pgm_en_seen() const { return pgm_en_q_; }

  // Every pulsed bit lies in one of the ranges [first, last]
  bool pulses_within(const std::vector<std::pair<int, int>>& ranges, std::string* why = nullptr) const;

 private:
  void violation(const std::string& what);
  void end_read(bool cut);
  void end_pulse(bool cut);

  FuseCells    cells_;
  Timing       timing_;
  std::mt19937 rng_;
  bool         supply_ok_          = true;
  CutPulse     cut_pulse_ = CutPulse::BLANK;

  uint64_t cycle_ = 0;
  uint8_t  rdata_ = 0;
  bool     rdata_valid_ = false;

  // Previous cycle
  bool     rst_q_    = false;
  bool     read_q_   = false;
  bool     pulse_q_  = false;
  bool     pgm_en_q_ = false;
  unsigned addr_q_   = 0;
  bool     margin_q_ = false;
  int      since_rst_rise_ = 0;   // cycles since rst_ni rose
  unsigned supply_sync_ = 0;      // supply-good history, bit 0 the last cycle

  // Operation in progress
  bool     read_high_  = false;
  bool     pulse_high_ = false;
  uint64_t op_start_   = 0;
  unsigned op_addr_    = 0;
  bool     op_margin_  = false;
  bool     op_apply_   = false;
  bool     op_bad_     = false;   // address moved, already reported
  bool     any_op_     = false;
  uint64_t last_op_end_ = 0;      // last cycle of the last strobe or pulse

  // Program enable
  uint64_t pgm_rise_       = 0;
  bool     pulse_seen_     = false;  // a pulse since program enable rose
  uint64_t last_pulse_end_ = 0;

  std::vector<Violation> violations_;
  std::vector<PulseLog>  pulse_log_;
  std::vector<ReadLog>   read_log_;
  std::vector<EnableLog> enable_log_;
};

}  // namespace fuse
}  // namespace cm
