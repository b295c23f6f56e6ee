// =============================================================================
// cm_macro_model.cpp : repairable SRAM macro with fault injection
// =============================================================================

#include "cm_macro_model.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

namespace cm {

// =============================================================================
// Faults
// =============================================================================
const char* fault_name(FaultType t) {
  switch (t) {
    case FaultType::SA0:     return "SA0";
    case FaultType::SA1:     return "SA1";
    case FaultType::TF_UP:   return "TF_UP";
    case FaultType::TF_DOWN: return "TF_DOWN";
    case FaultType::SOF:     return "SOF";
    case FaultType::AF:      return "AF";
    case FaultType::CF_IN:   return "CF_IN";
    case FaultType::CF_ID:   return "CF_ID";
    case FaultType::CF_ST:   return "CF_ST";
    case FaultType::DRF:     return "DRF";
  }
  return "?";
}

Fault Fault::stuck(const CellRef& v, int value) {
  Fault f;
  f.type   = value ? FaultType::SA1 : FaultType::SA0;
  f.victim = v;
  f.value  = value ? 1 : 0;
  return f;
}

Fault Fault::transition(const CellRef& v, bool up) {
  Fault f;
  f.type   = up ? FaultType::TF_UP : FaultType::TF_DOWN;
  f.victim = v;
  return f;
}

Fault Fault::stuck_open(const CellRef& v) {
  Fault f;
  f.type   = FaultType::SOF;
  f.victim = v;
  return f;
}

Fault Fault::decoder(const CellRef& a, const CellRef& b, bool map) {
  Fault f;
  f.type      = FaultType::AF;
  f.victim    = a;
  f.aggressor = b;
  f.af_map    = map;
  return f;
}

Fault Fault::inversion(const CellRef& agg, bool rise, const CellRef& v) {
  Fault f;
  f.type      = FaultType::CF_IN;
  f.victim    = v;
  f.aggressor = agg;
  f.agg_rise  = rise;
  return f;
}

Fault Fault::idempotent(const CellRef& agg, bool rise, const CellRef& v, int value) {
  Fault f = inversion(agg, rise, v);
  f.type  = FaultType::CF_ID;
  f.value = value ? 1 : 0;
  return f;
}

Fault Fault::state(const CellRef& agg, int agg_value, const CellRef& v, int value) {
  Fault f;
  f.type      = FaultType::CF_ST;
  f.victim    = v;
  f.aggressor = agg;
  f.agg_value = agg_value ? 1 : 0;
  f.value     = value ? 1 : 0;
  return f;
}

Fault Fault::retention(const CellRef& v, int value) {
  Fault f;
  f.type   = FaultType::DRF;
  f.victim = v;
  f.value  = value ? 1 : 0;
  return f;
}

Fault Fault::through_repair(const Fault& f) {
  Fault l  = f;
  l.latent = true;
  return l;
}

static std::string cell_text(const CellRef& c) {
  char buf[64];
  if (c.spare_row >= 0)
    std::snprintf(buf, sizeof buf, "(spare%d,%u,b%u)", c.spare_row, c.pcol, c.bit);
  else
    std::snprintf(buf, sizeof buf, "(%u,%u,b%u)", c.prow, c.pcol, c.bit);
  return buf;
}

std::string Fault::describe() const {
  std::string s = fault_name(type);
  s += " v" + cell_text(victim);
  switch (type) {
    case FaultType::AF:
      s += (af_map ? " maps to " : " also ") + cell_text(aggressor);
      break;
    case FaultType::CF_IN:
    case FaultType::CF_ID:
    case FaultType::CF_ST:
      s += " a" + cell_text(aggressor);
      s += type == FaultType::CF_ST ? (agg_value ? " a=1" : " a=0") : (agg_rise ? " rise" : " fall");
      if (type != FaultType::CF_IN) s += value ? " ->1" : " ->0";
      break;
    case FaultType::DRF:
      s += value ? " ->1" : " ->0";
      break;
    default:
      break;
  }
  if (latent) s += " latent";
  return s;
}

CellRef cell_of(const MemCfg& c, uint32_t laddr, unsigned io) {
  CellRef r;
  r.prow = c.phys_row(c.lrow_of(laddr));
  r.pcol = c.phys_col(c.lcol_of(laddr));
  r.bit  = io;
  return r;
}

// =============================================================================
// Array
// =============================================================================
MacroModel::MacroModel(const MemCfg& cfg, uint64_t seed) : cfg_(cfg) {
  if (!cfg.present || cfg.width < 8 || cfg.width > kMaxWidth)
    throw std::invalid_argument("MacroModel: bad memory entry");
  stride_ = (bit_cols() + 63) / 64;
  const size_t words = size_t(cfg.rows() + 2) * cfg.cols();
  array_.assign(words * stride_, 0);
  Rng rng(seed);
  for (size_t w = 0; w < words; ++w)
    for (unsigned k = 0; k < stride_; ++k) {
      const unsigned low = k * 64;
      const unsigned n   = std::min(64u, bit_cols() - low);
      array_[w * stride_ + k] = n == 64 ? rng.next() : rng.next() & ((uint64_t{1} << n) - 1);
    }
  sense_.resize(bit_cols());
  for (auto& s : sense_) s = uint8_t(rng.next() & 1);
}

size_t MacroModel::word_index(const CellRef& c) const {
  if (c.pcol >= cfg_.cols()) throw std::out_of_range("MacroModel: column");
  if (c.spare_row >= 0) {
    if (c.spare_row > 1) throw std::out_of_range("MacroModel: spare row");
    return (size_t(cfg_.rows()) + size_t(c.spare_row)) * cfg_.cols() + c.pcol;
  }
  if (c.prow >= cfg_.rows()) throw std::out_of_range("MacroModel: row");
  return size_t(c.prow) * cfg_.cols() + c.pcol;
}

bool MacroModel::raw(size_t word, unsigned bit) const {
  return (array_[word * stride_ + bit / 64] >> (bit % 64)) & 1u;
}

void MacroModel::put(size_t word, unsigned bit, bool v) {
  uint64_t& w = array_[word * stride_ + bit / 64];
  const uint64_t m = uint64_t{1} << (bit % 64);
  w = v ? (w | m) : (w & ~m);
}

bool MacroModel::cell(const CellRef& c) const {
  if (c.bit >= bit_cols()) throw std::out_of_range("MacroModel: bit");
  return raw(word_index(c), c.bit);
}

void MacroModel::set_cell(const CellRef& c, bool v) {
  if (c.bit >= bit_cols()) throw std::out_of_range("MacroModel: bit");
  put(word_index(c), c.bit, v);
}

// =============================================================================
// Fault injection
// =============================================================================
void MacroModel::add_fault(const Fault& f) {
  const size_t vi = word_index(f.victim);
  if (f.latent) {
    if (f.type == FaultType::AF || f.type == FaultType::CF_IN || f.type == FaultType::CF_ID ||
        f.type == FaultType::CF_ST)
      word_index(f.aggressor);
    latent_.push_back(f);
    return;
  }
  if (f.type != FaultType::AF && f.victim.bit >= bit_cols())
    throw std::out_of_range("MacroModel: victim bit");
  const size_t idx = faults_.size();
  faults_.push_back(f);
  switch (f.type) {
    case FaultType::SA0:
    case FaultType::SA1:
      faults_[idx].value = f.type == FaultType::SA1;
      put(vi, f.victim.bit, f.type == FaultType::SA1);
      victim_index_.emplace(vi, idx);
      break;
    case FaultType::TF_UP:
    case FaultType::TF_DOWN:
    case FaultType::SOF:
      victim_index_.emplace(vi, idx);
      break;
    case FaultType::AF:
      word_index(f.aggressor);
      victim_index_.emplace(vi, idx);
      break;
    case FaultType::CF_IN:
    case FaultType::CF_ID:
      if (f.aggressor.bit >= bit_cols()) throw std::out_of_range("MacroModel: aggressor bit");
      aggressor_index_.emplace(word_index(f.aggressor), idx);
      break;
    case FaultType::CF_ST:
      if (f.aggressor.bit >= bit_cols()) throw std::out_of_range("MacroModel: aggressor bit");
      state_faults_.push_back(idx);
      apply_state_coupling();
      break;
    case FaultType::DRF:
      retention_faults_.push_back(idx);
      break;
  }
}

void MacroModel::set_repair(const Repair& r) { repair_ = r; }

// =============================================================================
// Addressing
// =============================================================================
CellRef MacroModel::locate(uint32_t laddr) const {
  CellRef c = cell_of(cfg_, laddr, 0);
  if (repair_.row_en[0] && c.prow == repair_.row[0])
    c.spare_row = 0;
  else if (repair_.row_en[1] && c.prow == repair_.row[1])
    c.spare_row = 1;
  return c;
}

uint32_t MacroModel::io_column(unsigned io) const {
  return io + unsigned(repair_.io_en[0] && io >= repair_.io_pos[0]) +
         unsigned(repair_.io_en[1] && io >= repair_.io_pos[1]);
}

std::vector<CellRef> MacroModel::targets(const CellRef& loc, bool& and_read) const {
  and_read = false;
  auto range = victim_index_.equal_range(word_index(loc));
  size_t best = SIZE_MAX;
  for (auto it = range.first; it != range.second; ++it)
    if (faults_[it->second].type == FaultType::AF) best = std::min(best, it->second);
  if (best == SIZE_MAX) return {loc};
  const Fault& f = faults_[best];
  if (f.af_map) return {f.aggressor};
  and_read = true;
  return {loc, f.aggressor};
}

// =============================================================================
// Cell access
// =============================================================================
void MacroModel::write_cell(const CellRef& c, bool v) {
  const size_t wi  = word_index(c);
  const bool   old = raw(wi, c.bit);
  auto range = victim_index_.equal_range(wi);
  for (auto it = range.first; it != range.second; ++it) {
    const Fault& f = faults_[it->second];
    if (f.type == FaultType::AF || f.victim.bit != c.bit) continue;
    switch (f.type) {
      case FaultType::SA0:
      case FaultType::SA1:
      case FaultType::SOF:
        return;
      case FaultType::TF_UP:
        if (!old && v) return;
        break;
      case FaultType::TF_DOWN:
        if (old && !v) return;
        break;
      default:
        break;
    }
  }
  put(wi, c.bit, v);
}

bool MacroModel::read_cell(const CellRef& c) {
  const size_t wi = word_index(c);
  auto range = victim_index_.equal_range(wi);
  for (auto it = range.first; it != range.second; ++it) {
    const Fault& f = faults_[it->second];
    if (f.type == FaultType::SOF && f.victim.bit == c.bit) return sense_[c.bit] != 0;
  }
  return raw(wi, c.bit);
}

void MacroModel::apply_state_coupling() {
  for (size_t idx : state_faults_) {
    const Fault& f = faults_[idx];
    if (int(cell(f.aggressor)) == f.agg_value) write_cell(f.victim, f.value != 0);
  }
}

void MacroModel::write_word(const CellRef& loc, const Word& data) {
  const size_t wi = word_index(loc);
  std::vector<uint64_t> before(array_.begin() + long(wi * stride_),
                               array_.begin() + long((wi + 1) * stride_));

  for (unsigned io = 0; io < cfg_.width; ++io) {
    CellRef c = loc;
    c.bit     = io_column(io);
    write_cell(c, get_bit(data, io));
  }

  // Coupling effects of the transitions this write caused, in fault order
  std::vector<size_t> acting;
  auto range = aggressor_index_.equal_range(wi);
  for (auto it = range.first; it != range.second; ++it) acting.push_back(it->second);
  std::sort(acting.begin(), acting.end());
  for (size_t idx : acting) {
    const Fault& f   = faults_[idx];
    const unsigned b = f.aggressor.bit;
    const bool old   = (before[b / 64] >> (b % 64)) & 1u;
    const bool now   = raw(wi, b);
    if (old == now || now != f.agg_rise) continue;
    if (f.type == FaultType::CF_IN)
      write_cell(f.victim, !cell(f.victim));
    else
      write_cell(f.victim, f.value != 0);
  }
  apply_state_coupling();
}

// Latent faults wake in the order they were added
void MacroModel::wake_latent() {
  if (latent_.empty()) return;
  if (repair_.same_effect(Repair{}) || repair_.same_effect(override_spare_a(cfg_)) ||
      repair_.same_effect(override_spare_b(cfg_)))
    return;
  std::vector<Fault> wake;
  wake.swap(latent_);
  for (Fault& f : wake) {
    f.latent = false;
    add_fault(f);
  }
}

// =============================================================================
// Macro accesses
// =============================================================================
Word MacroModel::read(uint32_t laddr) {
  wake_latent();
  ++reads_;
  idle_run_ = 0;
  bool and_read = false;
  const std::vector<CellRef> where = targets(locate(laddr), and_read);
  Word out = zero_word();
  for (unsigned io = 0; io < cfg_.width; ++io) {
    const uint32_t col = io_column(io);
    bool v = true;
    for (const CellRef& t : where) {
      CellRef c = t;
      c.bit     = col;
      v         = v && read_cell(c);
    }
    sense_[col] = v;
    set_bit(out, io, v);
  }
  return out;
}

void MacroModel::write(uint32_t laddr, const Word& data) {
  wake_latent();
  ++writes_;
  idle_run_ = 0;
  bool and_read = false;
  for (const CellRef& t : targets(locate(laddr), and_read)) write_word(t, data);
}

void MacroModel::idle_cycle() {
  ++idle_run_;
  if (idle_run_ != kRetentionCycles) return;
  for (size_t idx : retention_faults_) {
    const Fault& f = faults_[idx];
    put(word_index(f.victim), f.victim.bit, f.value != 0);
  }
}

}  // namespace cm
