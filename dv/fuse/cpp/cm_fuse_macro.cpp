// =============================================================================
// cm_fuse_macro.cpp : behavioral fuse macro with timing checks
// =============================================================================

#include "cm_fuse_macro.h"

#include <cstdio>

namespace cm {
namespace fuse {

namespace {

constexpr size_t kMaxViolations = 1000;
constexpr int    kResetSyncCycles = 2;

}  // namespace

FuseMacro::FuseMacro(int array_bits, uint32_t seed) : cells_(array_bits), rng_(seed) {}

void FuseMacro::violation(const std::string& what) {
  if (violations_.size() < kMaxViolations) violations_.push_back(Violation{cycle_, what});
}

std::string FuseMacro::violation_text(size_t max_lines) const {
  std::string s;
  for (size_t i = 0; i < violations_.size() && i < max_lines; ++i) {
    s += "  cycle " + std::to_string(violations_[i].cycle) + ": " + violations_[i].what + "\n";
  }
  if (violations_.size() > max_lines) {
    s += "  ... " + std::to_string(violations_.size() - max_lines) + " more\n";
  }
  return s;
}

void FuseMacro::clear_logs() {
  pulse_log_.clear();
  read_log_.clear();
  enable_log_.clear();
}

bool FuseMacro::pulses_within(const std::vector<std::pair<int, int>>& ranges, std::string* why) const {
  for (const PulseLog& p : pulse_log_) {
    bool inside = false;
    for (const auto& r : ranges) {
      if (p.bit >= r.first && p.bit <= r.second) inside = true;
    }
    if (!inside) {
      if (why) *why = "bit " + std::to_string(p.bit) + " pulsed in cycle " + std::to_string(p.cycle);
      return false;
    }
  }
  return true;
}

// -----------------------------------------------------------------------------
// Ends of a strobe and of a pulse, in the first cycle after the last high one
// -----------------------------------------------------------------------------
void FuseMacro::end_read(bool cut) {
  const uint64_t width = cycle_ - op_start_;
  ReadLog log;
  log.cycle  = op_start_;
  log.word   = int(op_addr_ >> 3);
  log.margin = op_margin_;
  log.cut    = cut;
  if (!cut && width != timing_.read_cycles()) {
    violation("read strobe " + std::to_string(width) + " cycles, expected " +
              std::to_string(timing_.read_cycles()));
  }
  if (!cut && op_apply_) {
    rdata_       = cells_.read_word(int(op_addr_ >> 3), op_margin_);
    rdata_valid_ = true;
    log.data     = rdata_;
  }
  read_log_.push_back(log);
  read_high_   = false;
  last_op_end_ = cycle_ - 1;
  any_op_      = true;
}

void FuseMacro::end_pulse(bool cut) {
  const uint64_t width = cycle_ - op_start_;
  PulseLog log;
  log.cycle = op_start_;
  log.bit   = int(op_addr_);
  log.width = int(width);
  log.cut   = cut;
  if (!cut && width != timing_.pulse_cycles()) {
    violation("pulse on bit " + std::to_string(op_addr_) + " " + std::to_string(width) +
              " cycles, expected " + std::to_string(timing_.pulse_cycles()));
  }
  if (op_apply_ && !cut) {
    cells_.pulse(int(op_addr_));
    log.applied = true;
  } else if (op_apply_ && cut_pulse_ == CutPulse::PROGRAMMED) {
    cells_.pulse(int(op_addr_));
    log.applied = true;
  } else if (op_apply_ && cut_pulse_ == CutPulse::WEAK) {
    cells_.make_weak_programmed(int(op_addr_));
    log.applied = true;
  }
  pulse_log_.push_back(log);
  pulse_high_      = false;
  last_op_end_     = cycle_ - 1;
  last_pulse_end_  = cycle_ - 1;
  pulse_seen_      = true;
  any_op_          = true;
}

// -----------------------------------------------------------------------------
// One cycle
// -----------------------------------------------------------------------------
uint8_t FuseMacro::step(const Pins& pins) {
  const unsigned addr = pins.addr & 0x7FF;
  // Synchronized supply-good of the cycle before this one, the cycle in
  // which the controller decides a pulse that rises now
  const bool supply_before = (supply_sync_ & 4u) != 0;

  // Reset pin low: everything stops at once
  if (!pins.rst_n) {
    if (read_high_) end_read(true);
    if (pulse_high_) end_pulse(true);
    if (pins.read || pins.pulse || pins.pgm_en) violation("macro activity while rst_ni is low");
    if (pgm_en_q_ && !enable_log_.empty() && enable_log_.back().fall == 0) {
      enable_log_.back().fall = cycle_;
      enable_log_.back().cut  = true;
    }
    rst_q_          = false;
    since_rst_rise_ = 0;
    supply_sync_    = 0;
    pgm_en_q_       = false;
    pulse_seen_     = false;
    read_q_ = pulse_q_ = false;
    rdata_valid_ = false;
    rdata_       = uint8_t(rng_());
    ++cycle_;
    return rdata_;
  }
  if (!rst_q_) since_rst_rise_ = 0;
  const bool in_reset = since_rst_rise_ < kResetSyncCycles;
  if (in_reset && (pins.read || pins.pulse || pins.pgm_en)) {
    violation("macro activity while the internal reset is active");
  }

  if (pins.read && pins.pulse) violation("read strobe and pulse high together");

  // Falling edges
  if (read_high_ && !pins.read) end_read(false);
  if (pulse_high_ && !pins.pulse) end_pulse(false);

  // Program enable rise and fall
  const uint64_t setup = timing_.t_setup ? timing_.t_setup : 1;
  if (pins.pgm_en && !pgm_en_q_) {
    pgm_rise_   = cycle_;
    pulse_seen_ = false;
    EnableLog log;
    log.rise = cycle_;
    enable_log_.push_back(log);
  }
  if (!pins.pgm_en && pgm_en_q_) {
    if (!enable_log_.empty()) enable_log_.back().fall = cycle_;
    if (pulse_seen_ && cycle_ - 1 < last_pulse_end_ + timing_.t_hold) {
      violation("program enable fell in cycle " + std::to_string(cycle_) + ", " +
                std::to_string(cycle_ - 1 - last_pulse_end_) + " cycles after the last pulse, hold " +
                std::to_string(timing_.t_hold));
    }
    const uint64_t setup_end = pgm_rise_ + setup - 1;
    if (!pulse_seen_ && !pulse_high_ && cycle_ - 1 < setup_end + timing_.t_hold) {
      violation("program enable fell in cycle " + std::to_string(cycle_) + " without a pulse, " +
                std::to_string(cycle_ - pgm_rise_) + " cycles after it rose, setup " +
                std::to_string(setup) + " and hold " + std::to_string(timing_.t_hold));
    }
  }

  // Strobe
  if (pins.read) {
    if (!read_high_) {
      if (pulse_high_ || pins.pulse) {
        // reported above
      } else if (any_op_ && cycle_ < last_op_end_ + 2) {
        violation("read strobe rose without an idle cycle after the last strobe or pulse");
      }
      read_high_ = true;
      op_start_  = cycle_;
      op_addr_   = addr;
      op_margin_ = pins.margin;
      op_bad_    = false;
      op_apply_  = true;
      if (addr & 7u) {
        violation("read address " + std::to_string(addr) + " with bits 2:0 set");
        op_apply_ = false;
      }
      if (int(addr >> 3) >= cells_.words()) {
        violation("read of word " + std::to_string(addr >> 3) + " outside the array");
        op_apply_ = false;
      }
    } else if (!op_bad_ && (addr != op_addr_ || pins.margin != op_margin_)) {
      violation("address or margin changed during a read strobe");
      op_bad_   = true;
      op_apply_ = false;
    }
    rdata_valid_ = false;
  }

  // Pulse
  if (pins.pulse) {
    if (!pulse_high_) {
      if (!pins.read && any_op_ && cycle_ < last_op_end_ + 2) {
        violation("pulse rose without an idle cycle after the last strobe or pulse");
      }
      pulse_high_ = true;
      op_start_   = cycle_;
      op_addr_    = addr;
      op_bad_     = false;
      op_apply_   = true;
      if (pins.pgm_en && !enable_log_.empty() && enable_log_.back().fall == 0) ++enable_log_.back().pulses;
      if (!pins.pgm_en) {
        violation("pulse on bit " + std::to_string(addr) + " without program enable");
        op_apply_ = false;
      } else if (cycle_ < pgm_rise_ + setup) {
        violation("pulse rose " + std::to_string(cycle_ - pgm_rise_) +
                  " cycles after program enable, setup " + std::to_string(setup));
      }
      if (!supply_before) {
        violation("pulse on bit " + std::to_string(addr) + " without supply good in the cycle before it");
        op_apply_ = false;
      }
      if (int(addr) >= cells_.size()) {
        violation("pulse on bit " + std::to_string(addr) + " outside the array");
        op_apply_ = false;
      }
    } else {
      if (!op_bad_ && addr != op_addr_) {
        violation("address changed during a pulse");
        op_bad_ = true;
      }
      if (!pins.pgm_en) violation("program enable low during a pulse");
    }
  }

  // Read data
  if (!rdata_valid_) rdata_ = uint8_t(rng_());

  rst_q_    = true;
  read_q_   = pins.read;
  pulse_q_  = pins.pulse;
  pgm_en_q_ = pins.pgm_en;
  addr_q_   = addr;
  margin_q_ = pins.margin;
  if (since_rst_rise_ < 1000000) ++since_rst_rise_;
  supply_sync_ = ((supply_sync_ << 1) | (supply_ok_ ? 1u : 0u)) & 7u;
  ++cycle_;
  return rdata_;
}

}  // namespace fuse
}  // namespace cm
