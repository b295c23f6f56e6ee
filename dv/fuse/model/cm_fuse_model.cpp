// =============================================================================
// cm_fuse_model.cpp : transaction-level model of the repair-fuse controller
// =============================================================================

#include "cm_fuse_model.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

namespace cm {
namespace fuse {

// =============================================================================
// Names
// =============================================================================
const char* pgm_result_name(PgmResult r) {
  switch (r) {
    case PgmResult::NONE:    return "NONE";
    case PgmResult::OK:      return "OK";
    case PgmResult::NOTHING: return "NOTHING";
    case PgmResult::REFUSED: return "REFUSED";
    case PgmResult::FAILED:  return "FAILED";
    case PgmResult::ABORTED: return "ABORTED";
  }
  return "?";
}

std::string error_names(uint32_t bits) {
  static const char* const names[] = {"NO_SUPPLY", "FORMAT", "NO_FIT",       "CRC",  "PROGRAM",
                                      "CLOSED",    "UNREPAIRABLE", "ABSENT", "BUSY"};
  std::string s;
  for (int i = 0; i < 9; ++i) {
    if (bits & (1u << i)) {
      if (!s.empty()) s += "|";
      s += names[i];
    }
  }
  return s.empty() ? "none" : s;
}

// =============================================================================
// Repair value
// =============================================================================
unsigned repair_row_en(uint64_t v) { return unsigned(v & 0x3); }
unsigned repair_io_en(uint64_t v) { return unsigned((v >> 30) & 0x3); }
unsigned repair_row(uint64_t v, int i) { return unsigned((v >> (2 + 14 * i)) & 0x3FFF); }
unsigned repair_io(uint64_t v, int i) { return unsigned((v >> (32 + 8 * i)) & 0xFF); }
unsigned repair_mask(uint64_t v) { return repair_row_en(v) | (repair_io_en(v) << 2); }

uint64_t make_repair(unsigned row_en, unsigned row0, unsigned row1, unsigned io_en, unsigned io0,
                     unsigned io1) {
  uint64_t v = 0;
  v |= uint64_t(row_en & 0x3);
  v |= uint64_t(row0 & 0x3FFF) << 2;
  v |= uint64_t(row1 & 0x3FFF) << 16;
  v |= uint64_t(io_en & 0x3) << 30;
  v |= uint64_t(io0 & 0xFF) << 32;
  v |= uint64_t(io1 & 0xFF) << 40;
  return v;
}

std::string repair_str(uint64_t v) {
  char buf[96];
  std::snprintf(buf, sizeof buf, "%012llx(r%u:%u,%u io%u:%u,%u)", (unsigned long long)(v & kRepairMask),
                repair_row_en(v), repair_row(v, 0), repair_row(v, 1), repair_io_en(v), repair_io(v, 0),
                repair_io(v, 1));
  return buf;
}

// =============================================================================
// Fuse table
// =============================================================================
Table::Table() {}

Table Table::chip() {
  // Row bits and IO bits by memory ID
  static const int widths[kNumMems][2] = {
      {8, 3},  {8, 3},  {8, 4},  {8, 5},  {8, 6},  {10, 6}, {10, 6}, {9, 6},
      {11, 5}, {11, 5}, {14, 4}, {11, 6}, {10, 7}, {10, 7}, {9, 8},  {9, 8},
      {9, 8},  {8, 8},  {9, 6},  {8, 5},  {9, 7},  {9, 7},  {7, 6},  {8, 3},
      {7, 7},  {10, 5}, {10, 5}, {7, 5},  {8, 7},  {8, 5},  {8, 5},  {10, 6}};
  Table t;
  for (int m = 0; m < kNumMems; ++m) t.set(m, widths[m][0], widths[m][1]);
  return t;
}

Table Table::uniform(int row_bits, int io_bits) {
  Table t;
  for (int m = 0; m < kNumMems; ++m) t.set(m, row_bits, io_bits);
  return t;
}

void Table::set(int mem, int row_bits, int io_bits) {
  if (mem < 0 || mem >= kNumMems || row_bits < 1 || row_bits > 14 || io_bits < 1 || io_bits > 8) {
    throw std::invalid_argument("fuse table entry out of range");
  }
  cfg_[mem].present  = true;
  cfg_[mem].row_bits = row_bits;
  cfg_[mem].io_bits  = io_bits;
}

void Table::clear(int mem) { cfg_[mem] = MemCfg(); }

uint64_t Table::canonical(int mem, uint64_t value) const {
  const MemCfg& c      = cfg_[mem];
  const unsigned rmask = (1u << c.row_bits) - 1;
  const unsigned imask = (1u << c.io_bits) - 1;
  const unsigned ren   = repair_row_en(value);
  const unsigned ien   = repair_io_en(value);
  return make_repair(ren, (ren & 1) ? repair_row(value, 0) & rmask : 0,
                     (ren & 2) ? repair_row(value, 1) & rmask : 0, ien,
                     (ien & 1) ? repair_io(value, 0) & imask : 0, (ien & 2) ? repair_io(value, 1) & imask : 0);
}

int Table::record_len(int mem, uint64_t value) const {
  const MemCfg& c = cfg_[mem];
  const unsigned m = repair_mask(value);
  int len = kRecHeadW;
  if (m & 1) len += c.row_bits;
  if (m & 2) len += c.row_bits;
  if (m & 4) len += c.io_bits;
  if (m & 8) len += c.io_bits;
  return len;
}

int Table::max_record_len(int mem) const {
  return kRecHeadW + 2 * cfg_[mem].row_bits + 2 * cfg_[mem].io_bits;
}

// =============================================================================
// Bits and CRC
// =============================================================================
uint16_t crc_step(uint16_t crc, unsigned bit) {
  const bool fb = ((bit & 1u) != 0) != ((crc >> 15) != 0);
  crc       = uint16_t(crc << 1);
  if (fb) crc ^= kCrcPoly;
  return crc;
}

uint16_t session_crc(const Bits& bits, size_t pos, int len) {
  uint16_t c = kCrcInit;
  for (size_t i = 0; i + kCrcW < size_t(len); ++i) {
    if (i == size_t(kVoidPos)) continue;
    c = crc_step(c, bits[pos + i]);
  }
  return c;
}

uint16_t session_check(const Bits& bits, size_t pos, int len) {
  uint16_t c = kCrcInit;
  for (size_t i = 0; i < size_t(len); ++i) {
    if (i == size_t(kVoidPos)) continue;
    c = crc_step(c, bits[pos + i]);
  }
  return c;
}

void put_field(Bits& bits, size_t pos, uint64_t value, int width) {
  for (int i = 0; i < width; ++i) bits[pos + i] = uint8_t((value >> i) & 1);
}

uint64_t get_field(const Bits& bits, size_t pos, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) v |= uint64_t(bits[pos + i] & 1) << i;
  return v;
}

Header read_header(const Bits& bits, size_t pos) {
  Header h;
  h.marker   = unsigned(get_field(bits, pos, kMarkerW));
  h.void_bit = bits[pos + kVoidPos] != 0;
  h.length   = int(get_field(bits, pos + kLenPos, kLenW));
  return h;
}

void put_header(Bits& bits, size_t pos, const Header& h) {
  put_field(bits, pos, h.marker, kMarkerW);
  bits[pos + kVoidPos] = h.void_bit ? 1 : 0;
  put_field(bits, pos + kLenPos, unsigned(h.length), kLenW);
}

// =============================================================================
// Records and sessions
// =============================================================================
Bits encode_record(const Table& table, const Record& rec) {
  const MemCfg& c = table[rec.mem];
  const uint64_t v = table.canonical(rec.mem, rec.value);
  const unsigned m = repair_mask(v);
  Bits out(size_t(table.record_len(rec.mem, v)), 0);
  size_t p = 0;
  put_field(out, p, unsigned(rec.mem), kMemIdW);
  p += kMemIdW;
  put_field(out, p, m, kMaskW);
  p += kMaskW;
  if (m & 1) { put_field(out, p, repair_row(v, 0), c.row_bits); p += c.row_bits; }
  if (m & 2) { put_field(out, p, repair_row(v, 1), c.row_bits); p += c.row_bits; }
  if (m & 4) { put_field(out, p, repair_io(v, 0), c.io_bits); p += c.io_bits; }
  if (m & 8) { put_field(out, p, repair_io(v, 1), c.io_bits); p += c.io_bits; }
  return out;
}

int session_len(const Table& table, const std::vector<Record>& recs) {
  int len = kHeaderW + kCrcW;
  for (const Record& r : recs) len += table.record_len(r.mem, r.value);
  return len;
}

Bits encode_session(const Table& table, std::vector<Record> recs) {
  std::sort(recs.begin(), recs.end(), [](const Record& a, const Record& b) { return a.mem < b.mem; });
  const int len = session_len(table, recs);
  Bits out(size_t(len), 0);
  Header h;
  h.marker = 0xF;
  h.length = len & kMaxLen;
  put_header(out, 0, h);
  size_t p = kHeaderW;
  for (const Record& r : recs) {
    Bits rb = encode_record(table, r);
    std::copy(rb.begin(), rb.end(), out.begin() + long(p));
    p += rb.size();
  }
  const uint16_t c = session_crc(out, 0, len);
  for (int i = 0; i < kCrcW; ++i) out[size_t(len - kCrcW + i)] = uint8_t((c >> (15 - i)) & 1);
  return out;
}

int filler_length(int reach, unsigned length_ones) {
  const unsigned ones = length_ones & unsigned(kMaxLen);
  int f = std::max(kMinLen, reach);
  while (f <= kMaxLen && (unsigned(f) & ones) != ones) ++f;
  return f;
}

Decoded decode_session(const Table& table, const Bits& bits, size_t pos, int len) {
  Decoded d;
  const size_t end = pos + size_t(len) - kCrcW;
  size_t p = pos + kHeaderW;
  while (p < end) {
    if (end - p < size_t(kRecHeadW)) {
      d.format_error = true;
      d.why = "fewer than 9 bits before the CRC field at bit " + std::to_string(p);
      return d;
    }
    const int mem     = int(get_field(bits, p, kMemIdW));
    const unsigned m  = unsigned(get_field(bits, p + kMemIdW, kMaskW));
    if (!table.present(mem)) {
      d.format_error = true;
      d.why = "record of absent memory " + std::to_string(mem) + " at bit " + std::to_string(p);
      return d;
    }
    const MemCfg& c = table[mem];
    const int rlen  = kRecHeadW + ((m & 1) ? c.row_bits : 0) + ((m & 2) ? c.row_bits : 0) +
                     ((m & 4) ? c.io_bits : 0) + ((m & 8) ? c.io_bits : 0);
    if (p + size_t(rlen) > end) {
      d.format_error = true;
      d.why = "record at bit " + std::to_string(p) + " runs into the CRC field";
      return d;
    }
    size_t q = p + kRecHeadW;
    unsigned f[4] = {0, 0, 0, 0};
    for (int k = 0; k < 4; ++k) {
      if (!(m & (1u << k))) continue;
      const int w = k < 2 ? c.row_bits : c.io_bits;
      f[k] = unsigned(get_field(bits, q, w));
      q += size_t(w);
    }
    Record r;
    r.mem   = mem;
    r.value = make_repair(m & 3, f[0], f[1], (m >> 2) & 3, f[2], f[3]);
    d.records.push_back(r);
    p += size_t(rlen);
  }
  return d;
}

// =============================================================================
// Fuse cells
// =============================================================================
FuseCells::FuseCells(int array_bits)
    : need_(size_t(array_bits), 1),
      stray_(size_t(array_bits), 0),
      preset_(size_t(array_bits), 0),
      pulses_(size_t(array_bits), 0) {
  if (array_bits < kMinArray || array_bits > kMaxArray || (array_bits & (array_bits - 1)) != 0) {
    throw std::invalid_argument("ARRAY_BITS must be a power of two, 64 to 2048");
  }
}

void FuseCells::preload(int bit, bool value) { preset_.at(size_t(bit)) = value ? 1 : 0; }

void FuseCells::preload_bits(const Bits& bits, size_t at) {
  for (size_t i = 0; i < bits.size(); ++i) {
    if (bits[i]) preload(int(at + i), true);
  }
}

void FuseCells::set_need(int bit, int pulses) { need_.at(size_t(bit)) = uint8_t(pulses); }

void FuseCells::set_stray(int bit, bool stray) { stray_.at(size_t(bit)) = stray ? 1 : 0; }

void FuseCells::make_weak_programmed(int bit) {
  const size_t b = size_t(bit);
  if (stray_.at(b) || preset_[b] || need_[b] == 0) return;
  ++pulses_[b];
  if (pulses_[b] >= int(need_[b])) need_[b] = uint8_t(std::min(pulses_[b] + 1, 255));
}

bool FuseCells::read(int bit, bool margin) const {
  const size_t b = size_t(bit);
  if (stray_[b] || preset_[b]) return true;
  if (need_[b] == 0) return false;
  return margin ? pulses_[b] >= int(need_[b]) : pulses_[b] >= 1;
}

uint8_t FuseCells::read_word(int word, bool margin) const {
  uint8_t v = 0;
  for (int i = 0; i < kWordW; ++i) {
    if (read(word * kWordW + i, margin)) v = uint8_t(v | (1u << i));
  }
  return v;
}

void FuseCells::pulse(int bit) { ++pulses_.at(size_t(bit)); }

long FuseCells::total_pulses() const {
  long n = 0;
  for (int p : pulses_) n += p;
  return n;
}

Bits FuseCells::normal_bits() const {
  Bits b(size_t(size()), 0);
  for (int i = 0; i < size(); ++i) b[size_t(i)] = read(i, false) ? 1 : 0;
  return b;
}

Bits FuseCells::margin_bits() const {
  Bits b(size_t(size()), 0);
  for (int i = 0; i < size(); ++i) b[size_t(i)] = read(i, true) ? 1 : 0;
  return b;
}

bool FuseCells::same_state(const FuseCells& other, std::string* why) const {
  if (other.size() != size()) {
    if (why) *why = "array sizes differ";
    return false;
  }
  for (int i = 0; i < size(); ++i) {
    const bool n0 = read(i, false), n1 = other.read(i, false);
    const bool m0 = read(i, true), m1 = other.read(i, true);
    if (n0 != n1 || m0 != m1 || pulses(i) != other.pulses(i)) {
      if (why) {
        char buf[160];
        std::snprintf(buf, sizeof buf,
                      "bit %d: normal %d/%d, margin %d/%d, pulses %d/%d (this/other)", i, int(n0),
                      int(n1), int(m0), int(m1), pulses(i), other.pulses(i));
        *why = buf;
      }
      return false;
    }
  }
  return true;
}

// =============================================================================
// Distribution predictor
// =============================================================================
bool DistPredictor::Held::operator<(const Held& o) const {
  if (valid != o.valid) return valid < o.valid;
  if (mem != o.mem) return mem < o.mem;
  return value < o.value;
}

bool DistPredictor::Held::operator==(const Held& o) const {
  return valid == o.valid && (!valid || (mem == o.mem && value == o.value));
}

bool DistPredictor::State::operator<(const State& o) const {
  if (pending != o.pending) return pending < o.pending;
  if (landed != o.landed) return landed < o.landed;
  return held < o.held;
}

bool DistPredictor::State::operator==(const State& o) const {
  return pending == o.pending && landed == o.landed && held == o.held;
}

DistPredictor::DistPredictor() { reset(); }

void DistPredictor::reset() {
  states_.clear();
  states_.insert(State());
  value_.fill(0);
  valid_ = 0;
  received_.fill(0);
  received_mask_ = 0;
  flight_.clear();
  sched_.clear();
  takes_closed_ = false;
}

void DistPredictor::close_takes() {
  std::set<State> out = states_;
  for (const State& s : states_) {
    if (s.held.valid || s.pending == 0) continue;
    State t = s;
    int m   = 0;
    while (!(t.pending & (1u << m))) ++m;
    t.pending &= ~(1u << m);
    t.held.valid = true;
    t.held.mem   = m;
    t.held.value = value_of(s, m);
    out.insert(t);
  }
  states_.swap(out);
}

void DistPredictor::set_value(int mem, uint64_t value) {
  close_takes();
  value_[size_t(mem)] = value;
  valid_ |= 1u << mem;
}

void DistPredictor::capture(int mem, uint64_t value) {
  close_takes();
  value_[size_t(mem)] = value;
  valid_ |= 1u << mem;
  std::set<State> out;
  for (State s : states_) {
    s.pending |= 1u << mem;
    out.insert(s);
  }
  states_.swap(out);
}

void DistPredictor::mark_pending(uint32_t mems) {
  close_takes();
  std::set<State> out;
  for (State s : states_) {
    s.pending |= mems & valid_;
    out.insert(s);
  }
  states_.swap(out);
}

void DistPredictor::clear_pending(uint32_t mems) {
  close_takes();
  std::set<State> out;
  for (State s : states_) {
    s.pending &= ~mems;
    out.insert(s);
  }
  states_.swap(out);
  valid_ &= ~mems;
}

void DistPredictor::received_now(int mem, uint64_t value) {
  received_[size_t(mem)] = value;
  received_mask_ |= 1u << mem;
}

bool DistPredictor::transfer(int mem, uint64_t value, std::string* why) {
  close_takes();
  std::set<State> out;
  for (const State& s : states_) {
    if (s.held.valid && s.held.mem == mem && s.held.value == value) {
      State t      = s;
      t.held       = Held();
      out.insert(t);
    }
  }
  if (out.empty()) {
    if (why) {
      std::string s = "transfer of memory " + std::to_string(mem) + " value " + repair_str(value) +
                      " not allowed; may come next:";
      auto next = may_come_next();
      if (next.empty()) s += " nothing";
      for (auto& n : next) s += " " + std::to_string(n.first) + "=" + repair_str(n.second);
      *why = s;
    }
    return false;
  }
  states_.swap(out);
  received_now(mem, value);
  return true;
}

// -----------------------------------------------------------------------------
// Timed events
// -----------------------------------------------------------------------------
uint64_t DistPredictor::value_of(const State& s, int mem) const {
  for (int i = s.landed - 1; i >= 0; --i) {
    const Flight& f = flight_[size_t(i)];
    if (f.capture && f.mem == mem) return f.value;
  }
  return value_[size_t(mem)];
}

uint32_t DistPredictor::valid_of(const State& s, int upto) const {
  (void)s;
  uint32_t v = valid_;
  for (int i = 0; i < upto; ++i) {
    const Flight& f = flight_[size_t(i)];
    if (f.capture) v |= 1u << f.mem;
  }
  return v;
}

// Lands the flight queue's events from the state's count up to upto
DistPredictor::State DistPredictor::land(State s, int upto) const {
  for (int i = s.landed; i < upto; ++i) {
    const Flight& f = flight_[size_t(i)];
    if (f.capture)
      s.pending |= 1u << f.mem;
    else
      s.pending |= valid_of(s, i);
  }
  s.landed = std::max(s.landed, upto);
  return s;
}

void DistPredictor::timed_capture(int mem, uint64_t value, uint64_t edge, unsigned window) {
  Flight f;
  f.capture = true;
  f.mem     = mem;
  f.value   = value;
  f.first   = edge;
  f.last    = edge + window;
  flight_.push_back(f);
  takes_closed_ = false;
}

void DistPredictor::timed_request(uint64_t edge, unsigned window) {
  Flight f;
  f.first = edge;
  f.last  = edge + window;
  flight_.push_back(f);
  takes_closed_ = false;
}

void DistPredictor::timed_transfer(int mem, uint64_t value, uint64_t edge) {
  Sched e;
  e.edge  = edge;
  e.mem   = mem;
  e.value = value;
  sched_.push_back(e);
  takes_closed_ = false;
}

void DistPredictor::timed_load(uint64_t edge, const std::array<uint64_t, kNumMems>& values, uint32_t valid,
                               uint32_t pending) {
  Sched e;
  e.edge    = edge;
  e.load    = true;
  e.values  = values;
  e.valid   = valid;
  e.pending = pending;
  sched_.push_back(e);
  takes_closed_ = false;
}

// Successors of a state at one edge: events in flight land at this edge or
// later (by their last edge at the latest), and a take is decided from the
// state before the edge. A capture of the memory taken at the same edge lets
// the distributor read the older or the newer value.
void DistPredictor::expand(const State& s, uint64_t edge, std::set<State>& out) const {
  const int n = int(flight_.size());
  int most    = s.landed;
  while (most < n && flight_[size_t(most)].first <= edge) ++most;
  int least = s.landed;
  for (int i = s.landed; i < most; ++i)
    if (flight_[size_t(i)].last <= edge) least = i + 1;
  const bool can_take = !s.held.valid && s.pending != 0;
  int m               = 0;
  if (can_take)
    while (!(s.pending & (1u << m))) ++m;
  for (int j = least; j <= most; ++j) {
    out.insert(land(s, j));
    if (!can_take) continue;
    State t = s;
    t.pending &= ~(1u << m);
    t.held.valid = true;
    t.held.mem   = m;
    t.held.value = value_of(s, m);
    t            = land(t, j);
    out.insert(t);
    bool same = false;
    for (int i = s.landed; i < j; ++i)
      if (flight_[size_t(i)].capture && flight_[size_t(i)].mem == m) same = true;
    if (same) {
      State newer      = t;
      newer.held.value = value_of(t, m);
      out.insert(newer);
      newer.pending &= ~(1u << m);
      out.insert(newer);
    }
  }
}

// Events that every state has landed leave the queue
void DistPredictor::drop_landed() {
  int low = int(flight_.size());
  for (const State& s : states_) low = std::min(low, s.landed);
  if (low == 0) return;
  for (int i = 0; i < low; ++i) {
    const Flight& f = flight_.front();
    if (f.capture) {
      value_[size_t(f.mem)] = f.value;
      valid_ |= 1u << f.mem;
    }
    flight_.pop_front();
  }
  std::set<State> out;
  for (State s : states_) {
    s.landed -= low;
    out.insert(s);
  }
  states_.swap(out);
}

bool DistPredictor::step(uint64_t edge, std::string* why) {
  // Events of this edge, transfers before a load
  std::vector<Sched> now;
  for (auto it = sched_.begin(); it != sched_.end();) {
    if (it->edge <= edge) {
      now.push_back(*it);
      it = sched_.erase(it);
    } else {
      ++it;
    }
  }
  std::stable_sort(now.begin(), now.end(), [](const Sched& a, const Sched& b) { return !a.load && b.load; });
  if (now.empty() && takes_closed_ && flight_.empty()) return true;

  bool ok = true;
  std::set<State> base = states_;
  for (const Sched& e : now) {
    if (e.load) continue;
    std::set<State> kept;
    for (State s : base) {
      if (!(s.held.valid && s.held.mem == e.mem && s.held.value == e.value)) continue;
      s.held = Held();
      kept.insert(s);
    }
    if (kept.empty()) {
      if (ok && why) {
        std::string w = "transfer of memory " + std::to_string(e.mem) + " value " + repair_str(e.value) +
                        " at edge " + std::to_string(edge) + " not allowed; may come next:";
        auto next = may_come_next();
        if (next.empty()) w += " nothing";
        for (auto& x : next) w += " " + std::to_string(x.first) + "=" + repair_str(x.second);
        *why = w;
      }
      ok = false;
    } else {
      base.swap(kept);
      received_now(e.mem, e.value);
    }
  }

  std::set<State> out;
  for (const State& s : base) expand(s, edge, out);
  const bool changed = out != states_;
  states_.swap(out);

  for (const Sched& e : now) {
    if (!e.load) continue;
    // In-flight events complete first and are then discarded by the load
    std::set<State> loaded;
    for (State s : states_) {
      int most = s.landed;
      while (most < int(flight_.size()) && flight_[size_t(most)].first <= edge) ++most;
      s = land(s, most);
      loaded.insert(s);
    }
    states_.swap(loaded);
    drop_landed();
    value_ = e.values;
    valid_ = e.valid;
    std::set<State> cleared;
    for (State s : states_) {
      s.pending = e.pending;
      cleared.insert(s);
    }
    states_.swap(cleared);
  }
  drop_landed();
  takes_closed_ = now.empty() && !changed;
  return ok;
}

bool DistPredictor::advance(uint64_t edge, std::string* why) {
  bool ok = true;
  while (edge_ < edge) {
    // Edges with nothing to apply change no state
    if (takes_closed_ && flight_.empty()) {
      uint64_t next = edge;
      for (const Sched& e : sched_) next = std::min(next, std::max(e.edge, edge_ + 1));
      edge_ = std::max(edge_, next - 1);
      if (edge_ >= edge) break;
    }
    ++edge_;
    std::string w;
    if (!step(edge_, &w)) {
      if (ok && why) *why = w;
      ok = false;
    }
  }
  return ok;
}

std::vector<std::pair<int, uint64_t>> DistPredictor::may_come_next() const {
  DistPredictor copy = *this;
  copy.close_takes();
  std::set<std::pair<int, uint64_t>> set;
  for (const State& s : copy.states_) {
    if (s.held.valid) set.insert({s.held.mem, s.held.value});
  }
  return std::vector<std::pair<int, uint64_t>>(set.begin(), set.end());
}

bool DistPredictor::may_be_idle() const {
  for (const State& s : states_) {
    if (s.pending == 0 && !s.held.valid) return true;
  }
  return false;
}

bool DistPredictor::must_be_idle() const {
  for (const State& s : states_) {
    if (s.pending != 0 || s.held.valid) return false;
  }
  return true;
}

void DistPredictor::elapse() {
  close_takes();
  std::set<State> out;
  for (const State& s : states_) {
    if (!s.held.valid && s.pending != 0) continue;
    out.insert(s);
  }
  states_.swap(out);
}

bool DistPredictor::settle_idle(std::string* why) {
  std::set<State> out;
  for (const State& s : states_) {
    if (s.pending == 0 && !s.held.valid) out.insert(s);
  }
  if (out.empty()) {
    if (why) {
      std::string s = "distribution cannot be idle; may come next:";
      for (auto& n : may_come_next()) s += " " + std::to_string(n.first) + "=" + repair_str(n.second);
      *why = s;
    }
    return false;
  }
  states_.swap(out);
  takes_closed_ = false;
  return true;
}

bool DistPredictor::pending_possible(int mem) const {
  for (const State& s : states_) {
    if (s.pending & (1u << mem)) return true;
    if (s.held.valid && s.held.mem == mem) return true;
  }
  return false;
}

bool DistPredictor::receiver_current(std::string* why) const {
  for (int m = 0; m < kNumMems; ++m) {
    if (!(valid_ & (1u << m))) continue;
    if (!(received_mask_ & (1u << m)) || received_[size_t(m)] != value_[size_t(m)]) {
      if (why) {
        *why = "memory " + std::to_string(m) + " received " +
               ((received_mask_ & (1u << m)) ? repair_str(received_[size_t(m)]) : std::string("nothing")) +
               ", image " + repair_str(value_[size_t(m)]);
      }
      return false;
    }
  }
  return true;
}

// =============================================================================
// Load time
// =============================================================================
namespace {

long span_words(long pos, long len) {
  if (len <= 0) return 0;
  return (pos + len - 1) / kWordW - pos / kWordW + 1;
}

}  // namespace

long load_cycle_estimate(const LoadResult& r, const Timing& t) {
  const long word_cycles = long(t.read_cycles()) + 1;
  long total = 0;
  for (const LoadSession& s : r.list) {
    total += span_words(s.pos, kHeaderW) * word_cycles;
    if (!s.void_bit && s.len >= kMinDataLen) {
      const long pass = std::max(span_words(s.pos, s.len) * word_cycles, long(s.len) + word_cycles);
      total += s.crc_ok ? 2 * pass : pass;
    }
  }
  if (r.end != LoadEnd::ARRAY_END && (r.list.empty() || r.list.back().pos != r.append)) {
    total += span_words(r.append, kHeaderW) * word_cycles;
  }
  return total;
}

// =============================================================================
// Controller model
// =============================================================================
FuseModel::FuseModel(const Table& table, int array_bits) : table_(table), array_bits_(array_bits) {
  reset();
}

void FuseModel::reset() {
  image_       = Image{};
  timing_      = reset_timing_;
  errors_      = 0;
  append_      = 0;
  last_len_    = 0;
  load_ok_     = false;
  stray_end_   = false;
  discarded_   = false;
  closed_      = false;
  format_lock_ = false;
  pgm_result_  = PgmResult::NONE;
  failed_header_ = -1;
  passes_done_ = false;
  load_done_   = false;
  sessions_ = records_ = unrepairable_ = pulses_ = retries_ = 0;
  irq_status_  = 0;
  raw_valid_   = false;
  raw_data_    = 0;
  dist_.reset();
}

// Every error cause sets its ERROR bit and IRQ_STATUS.ERROR
void FuseModel::raise(uint32_t errors) {
  if (!errors) return;
  errors_ |= errors & kErrMask;
  irq_status_ |= kIrqError;
}

// -----------------------------------------------------------------------------
// Capture, commands and transfers
// -----------------------------------------------------------------------------
bool FuseModel::capture(int mem, SigStatus status, uint64_t value) {
  switch (status) {
    case SigStatus::UNTESTED:
    case SigStatus::PASS:
      return false;
    case SigStatus::UNREPAIRABLE:
      ++unrepairable_;
      raise(kErrUnrepairable);
      return false;
    case SigStatus::REPAIRED:
      break;
  }
  if (!table_.present(mem)) {
    raise(kErrAbsent);
    return false;
  }
  const uint64_t c = table_.canonical(mem, value & kRepairMask);
  Entry& e = image_[size_t(mem)];
  if (e.valid && e.value == c) return false;
  e.value   = c;
  e.valid   = true;
  e.dirty   = true;
  e.pending = true;
  if (timed_)
    dist_.timed_capture(mem, c, edge_);
  else
    dist_.capture(mem, c);
  return true;
}

bool FuseModel::image_write(int mem, uint64_t value) {
  if (!table_.present(mem)) return false;
  capture(mem, SigStatus::REPAIRED, value);
  return true;
}

void FuseModel::distribute() {
  for (Entry& e : image_) {
    if (e.valid) e.pending = true;
  }
  if (timed_)
    dist_.timed_request(edge_);
  else
    dist_.mark_pending(valid_mask());
}

void FuseModel::busy() { raise(kErrBusy); }

uint8_t FuseModel::raw_read(const FuseCells& cells, uint32_t raw_addr) {
  raw_data_  = cells.read_word(int(raw_addr & 0xFFu) % cells.words(), ((raw_addr >> 8) & 1u) != 0);
  raw_valid_ = true;
  irq_status_ |= kIrqRawEnd;
  return raw_data_;
}

bool FuseModel::transfer(int mem, uint64_t value, std::string* why) {
  if (timed_) {
    dist_.timed_transfer(mem, value, edge_);
    return true;
  }
  if (!dist_.transfer(mem, value, why)) return false;
  Entry& e = image_[size_t(mem)];
  if (e.valid && e.value == value) {
    bool again = false;
    for (const auto& n : dist_.may_come_next()) {
      if (n.first == mem) again = true;
    }
    DistPredictor copy = dist_;
    copy.elapse();
    if (!again && !copy.pending_possible(mem)) e.pending = false;
  }
  if (passes_done_ && !load_done_ && dist_.must_be_idle()) load_done_ = true;
  return true;
}

bool FuseModel::load_done_may_rise() const { return passes_done_ && !load_done_ && dist_.may_be_idle(); }

bool FuseModel::observe_load_done(std::string* why) {
  if (load_done_) return true;
  if (!passes_done_) {
    if (why) *why = "load_done_o rose before the read passes ended";
    return false;
  }
  if (!dist_.settle_idle(why)) return false;
  for (Entry& e : image_) e.pending = false;
  load_done_ = true;
  return true;
}

bool FuseModel::settle_idle(std::string* why) {
  if (!dist_.settle_idle(why)) return false;
  for (Entry& e : image_) e.pending = false;
  return true;
}

// -----------------------------------------------------------------------------
// Register view
// -----------------------------------------------------------------------------
uint32_t FuseModel::image_lo(int mem) const {
  if (!table_.present(mem)) return 0;
  const Entry& e = image_[size_t(mem)];
  return e.valid ? uint32_t(e.value & 0xFFFFFFFFu) : 0;
}

uint32_t FuseModel::image_hi(int mem) const {
  if (!table_.present(mem)) return 0;
  const Entry& e = image_[size_t(mem)];
  const uint32_t value = e.valid ? uint32_t((e.value >> 32) & 0xFFFF) : 0;
  return value | (e.valid ? 1u << 16 : 0) | (e.dirty ? 1u << 17 : 0) | (e.pending ? 1u << 18 : 0);
}

uint32_t FuseModel::dirty_mask() const {
  uint32_t m = 0;
  for (int i = 0; i < kNumMems; ++i) {
    if (image_[size_t(i)].dirty) m |= 1u << i;
  }
  return m;
}

uint32_t FuseModel::valid_mask() const {
  uint32_t m = 0;
  for (int i = 0; i < kNumMems; ++i) {
    if (image_[size_t(i)].valid) m |= 1u << i;
  }
  return m;
}

uint32_t FuseModel::pending_mask() const {
  uint32_t m = 0;
  for (int i = 0; i < kNumMems; ++i) {
    if (image_[size_t(i)].pending) m |= 1u << i;
  }
  return m;
}

unsigned FuseModel::sessions() const { return unsigned(std::min(sessions_, 255L)); }
unsigned FuseModel::records() const { return unsigned(std::min(records_, 255L)); }
unsigned FuseModel::unrepairable() const { return unsigned(std::min(unrepairable_, 255L)); }
unsigned FuseModel::pulses() const { return unsigned(std::min(pulses_, 65535L)); }
unsigned FuseModel::retries() const { return unsigned(std::min(retries_, 65535L)); }

uint32_t FuseModel::count_reg() const { return sessions() | (records() << 8) | (unrepairable() << 16); }
uint32_t FuseModel::pulses_reg() const { return pulses() | (retries() << 16); }

std::vector<Record> FuseModel::dirty_records() const {
  std::vector<Record> recs;
  for (int m = 0; m < kNumMems; ++m) {
    if (image_[size_t(m)].dirty) recs.push_back(Record{m, image_[size_t(m)].value});
  }
  return recs;
}

int FuseModel::dirty_session_len() const { return session_len(table_, dirty_records()); }

// -----------------------------------------------------------------------------
// Load
// -----------------------------------------------------------------------------
LoadResult FuseModel::load(const FuseCells& cells, bool command) { return load(cells.normal_bits(), command); }

LoadResult FuseModel::load(const Bits& array, bool command) {
  if (int(array.size()) != array_bits_) throw std::invalid_argument("load: array size");
  LoadResult r;
  r.array_bits = array_bits_;
  r.discarded  = command && dirty_mask() != 0;
  discarded_   = r.discarded;

  for (Entry& e : image_) {
    e.valid = e.dirty = e.pending = false;
  }
  if (!timed_) dist_.clear_pending(~0u);
  sessions_ = records_ = 0;
  stray_end_     = false;
  format_lock_   = false;
  closed_        = false;
  load_ok_       = false;
  failed_header_ = -1;
  passes_done_   = false;
  load_done_     = false;

  const int n = array_bits_;
  int p = 0;
  for (;;) {
    if (p + kHeaderW > n) {
      r.end = LoadEnd::ARRAY_END;
      break;
    }
    r.words_read += span_words(p, kHeaderW);
    const Header h = read_header(array, size_t(p));
    if (get_field(array, size_t(p), kHeaderW) == 0) {
      r.end = LoadEnd::BLANK;
      break;
    }

    // Stray bits or a cut header end the data, whatever follows
    if (!h.all_ones_marker()) {
      r.end       = LoadEnd::STRAY;
      r.stray_end = true;
      break;
    }

    if (h.length < kMinLen || p + h.length > n) {
      r.end = LoadEnd::FORMAT;
      r.errors |= kErrFormat;
      r.why = "header at bit " + std::to_string(p) + " with length " + std::to_string(h.length);
      break;
    }

    LoadSession s;
    s.pos      = p;
    s.len      = h.length;
    s.void_bit = h.void_bit;
    ++r.sessions;

    if (h.void_bit) {
      r.list.push_back(s);
      p += h.length;
      continue;
    }
    if (h.length < kMinDataLen) {
      r.errors |= kErrCrc;
      r.list.push_back(s);
      p += h.length;
      continue;
    }

    // CRC pass
    r.words_read += span_words(p, h.length);
    if (session_check(array, size_t(p), h.length) != 0) {
      r.errors |= kErrCrc;
      r.list.push_back(s);
      p += h.length;
      continue;
    }
    s.crc_ok = true;

    // Record pass
    r.words_read += span_words(p, h.length);
    const Decoded d = decode_session(table_, array, size_t(p), h.length);
    for (const Record& rec : d.records) {
      Entry& e = image_[size_t(rec.mem)];
      e.value  = table_.canonical(rec.mem, rec.value);
      e.valid  = true;
      e.dirty  = false;
      if (!timed_) dist_.set_value(rec.mem, e.value);
      ++r.records;
      ++s.records;
    }
    r.list.push_back(s);
    if (d.format_error) {
      r.end = LoadEnd::FORMAT;
      r.errors |= kErrFormat;
      r.why = "session at bit " + std::to_string(p) + ": " + d.why;
      break;
    }
    p += h.length;
  }

  // End of the read passes
  r.append      = p;
  r.format_lock = r.end == LoadEnd::FORMAT;
  r.load_ok     = (r.errors & (kErrCrc | kErrFormat)) == 0;
  for (int m = 0; m < kNumMems; ++m) {
    Entry& e = image_[size_t(m)];
    if (e.valid) {
      e.pending = true;
      r.pending |= 1u << m;
    }
  }
  if (timed_) {
    std::array<uint64_t, kNumMems> values{};
    for (int m = 0; m < kNumMems; ++m) values[size_t(m)] = image_[size_t(m)].value;
    dist_.timed_load(edge_, values, r.pending, r.pending);
  } else {
    dist_.mark_pending(r.pending);
  }

  append_      = r.append;
  stray_end_   = r.stray_end;
  format_lock_ = r.format_lock;
  load_ok_     = r.load_ok;
  raise(r.errors);
  irq_status_ |= kIrqLoadEnd;
  sessions_    = r.sessions;
  records_     = r.records;
  passes_done_ = true;
  load_done_   = !timed_ && dist_.must_be_idle();
  return r;
}

// -----------------------------------------------------------------------------
// Program
// -----------------------------------------------------------------------------
// Word operation result
enum class OpEnd { DONE, FAIL, NO_SUPPLY, STOPPED };

// Sequencer of section 7.2 with the abort points of section 8.1. Every point
// before an action (margin read or pulse) asks whether the ABORT is known by
// then; once known it is kept and acts at the next safe point.
struct FuseModel::WordOp {
  FuseCells&         cells;
  const ProgramStim& stim;
  ProgramResult&     r;
  unsigned           limit;
  int                pulses  = 0;      // pulses of this sequence so far
  int                ops     = 0;      // header and body word operations started
  bool               pending = false;  // ABORT known
  bool               frozen  = false;  // failure handling or voiding: ABORT has no effect

  WordOp(FuseCells& c, const ProgramStim& s, ProgramResult& res, unsigned l)
      : cells(c), stim(s), r(res), limit(l) {}

  static bool at_or_after(int point, int now) { return point != ProgramStim::kNever && point >= 0 && now >= point; }

  bool supply_low() const {
    return stim.supply_fail_pulse != ProgramStim::kNever && pulses >= stim.supply_fail_pulse;
  }

  void ambiguous(const std::string& what) {
    if (r.ambiguous) return;
    r.ambiguous = true;
    r.ambiguity = what;
  }

  void known() {
    if (pending || frozen) return;
    pending        = true;
    r.abort_action = r.actions;
  }

  void before_action() {
    if (at_or_after(stim.abort_before_action, r.actions)) known();
  }

  void before_op() {
    if (at_or_after(stim.abort_before_op, ops)) known();
  }

  // Start of header h: a safe point where the sequence ends at once
  bool header_start(int h) {
    if (stim.abort_pulse == -1 && h == 0) known();
    if (at_or_after(stim.abort_before_header, h)) known();
    before_op();
    before_action();
    return pending;
  }

  // Program the bits of one word (all in one word): margin read, then
  // rounds of one pulse per bit that read 0, ascending, and a margin read.
  // In the body a known ABORT stops the operation before its next pulse.
  OpEnd run(const std::vector<int>& set, PgmStep step, bool counted) {
    if (set.empty()) return OpEnd::DONE;
    if (counted) {
      before_op();
      ++ops;
    }
    const int word = set.front() / kWordW;
    const int op   = counted ? ops - 1 : -1;
    unsigned count[kWordW] = {};
    for (;;) {
      before_action();
      ++r.actions;
      r.action_log.push_back(ActionRec{false, word * kWordW, step, op});
      const uint8_t data = cells.read_word(word, true);
      std::vector<int> zero;
      for (int b : set) {
        if (!(data & (1u << (b % kWordW)))) zero.push_back(b);
      }
      if (zero.empty()) return OpEnd::DONE;
      for (int b : zero) {
        if (count[b % kWordW] >= limit) {
          r.failed_bit = b;
          return OpEnd::FAIL;
        }
      }
      for (int b : zero) {
        before_action();
        if (at_or_after(stim.abort_before_pulse, pulses)) known();
        if (pending && step == PgmStep::SESSION_BODY) {
          if (supply_low())
            ambiguous("ABORT known and supply-good low before the same body pulse: the model takes the ABORT");
          return OpEnd::STOPPED;
        }
        if (supply_low()) return OpEnd::NO_SUPPLY;
        cells.pulse(b);
        const bool retry = count[b % kWordW] > 0;
        ++count[b % kWordW];
        r.pulse_log.push_back(PulseRec{b, step, retry});
        ++r.pulses;
        if (retry) ++r.retries;
        ++r.actions;
        r.action_log.push_back(ActionRec{true, b, step, op});
        if (stim.abort_pulse >= 0 && pulses == stim.abort_pulse) known();
        ++pulses;
      }
    }
  }

  // Program a set of bits word by word in ascending order
  OpEnd run_words(std::vector<int> bits, PgmStep step) {
    std::sort(bits.begin(), bits.end());
    size_t i = 0;
    while (i < bits.size()) {
      std::vector<int> set;
      const int word = bits[i] / kWordW;
      while (i < bits.size() && bits[i] / kWordW == word) set.push_back(bits[i++]);
      const OpEnd e = run(set, step, true);
      if (e != OpEnd::DONE) return e;
    }
    return OpEnd::DONE;
  }

  // Header: void and length bits that must be 1, then the marker
  OpEnd header(int pos, bool void_bit, int length, PgmStep step) {
    std::vector<int> first;
    if (void_bit) first.push_back(pos + kVoidPos);
    for (int i = 0; i < kLenW; ++i) {
      if (length & (1 << i)) first.push_back(pos + kLenPos + i);
    }
    OpEnd e = run_words(first, step);
    if (e != OpEnd::DONE) return e;
    std::vector<int> marker;
    for (int i = 0; i < kMarkerW; ++i) marker.push_back(pos + i);
    return run_words(marker, step);
  }

  // Void bit as a set of one bit; its failure is ignored
  bool void_bit(int s) {
    frozen = true;
    const OpEnd e = run({s + kVoidPos}, PgmStep::VOID_BIT, false);
    return e == OpEnd::DONE;
  }
};

ProgramResult FuseModel::program(FuseCells& cells, const ProgramStim& stim) {
  if (cells.size() != array_bits_) throw std::invalid_argument("program: array size");
  ProgramResult r;
  const int n = array_bits_;

  auto finish = [&](PgmResult outcome) {
    r.outcome   = outcome;
    r.append    = append_;
    r.last_len  = last_len_;
    r.closed    = closed_;
    pgm_result_ = outcome;
    raise(r.errors);
    irq_status_ |= kIrqProgramEnd;
    sessions_ += r.sessions;
    records_ += r.records;
    pulses_ += r.pulses;
    retries_ += r.retries;
    return r;
  };

  // Refusal, every cause that applies
  uint32_t refuse = 0;
  if (!stim.supply_ok) refuse |= kErrNoSupply;
  if (format_lock_) refuse |= kErrFormat;
  if (closed_) refuse |= kErrClosed;
  if (refuse) {
    r.errors = refuse;
    r.note   = "refused";
    return finish(PgmResult::REFUSED);
  }

  // Length pass
  const std::vector<Record> recs = dirty_records();
  if (recs.empty()) {
    r.note = "nothing dirty";
    return finish(PgmResult::NOTHING);
  }
  const int len = session_len(table_, recs);
  r.length  = len;
  r.session = encode_session(table_, recs);
  r.start   = append_;
  if (len > kMaxLen || append_ + len > n) {
    r.errors |= kErrNoFit;
    r.no_fit = true;
    r.note   = "session does not fit";
    return finish(PgmResult::REFUSED);
  }

  WordOp op(cells, stim, r, timing_.limit());

  // Failure at the header or session at s: void it unless the supply failed,
  // read the header back with a margin read and parse it as the load does.
  // The void bit's own result is ignored, and an ABORT has no effect here.
  auto fail_at = [&](int s, OpEnd why) {
    op.frozen = true;
    if (why == OpEnd::NO_SUPPLY) {
      r.errors |= kErrNoSupply;
    } else {
      r.errors |= kErrProgram;
      r.voided = op.void_bit(s);
    }
    const Header h = read_header(cells.margin_bits(), size_t(s));
    if (h.all_ones_marker()) {
      if (h.length >= kMinLen && s + h.length <= n) {
        append_ = s + h.length;
        ++r.sessions;
      } else {
        closed_ = true;
      }
    } else if (why == OpEnd::NO_SUPPLY) {
      // A supply loss is not a failed fuse
      append_ = s;
    } else if (failed_header_ == s) {
      closed_ = true;
    } else {
      failed_header_ = s;
      append_        = s;
    }
    if (closed_) r.errors |= kErrClosed;
    return finish(PgmResult::FAILED);
  };

  // ABORT at a safe point of the body: void the session and move past it.
  // The void bit's failure is ignored; with supply-good low before its pulse
  // it is not programmed.
  auto void_session = [&](int s) {
    op.frozen = true;
    if (op.supply_low())
      op.ambiguous("supply-good low before the void pulse of an ABORT: the model ends ABORTED without NO_SUPPLY");
    r.voided = op.void_bit(s);
    append_ = s + len;
    ++r.sessions;
    r.note = "aborted, session voided";
    return finish(PgmResult::ABORTED);
  };

  // Blank check and fillers
  int s = append_;
  for (;;) {
    r.start = s;
    const Bits now = cells.normal_bits();
    int last = -1;
    for (int b = s; b < s + len; ++b) {
      if (now[size_t(b)]) last = b;
    }
    const bool filler = last >= 0;
    int f = 0;
    if (filler) {
      f = filler_length(last - s + 1, unsigned(get_field(now, size_t(s + kLenPos), kLenW)));
      if (f > kMaxLen || s + f + len > n) {
        r.errors |= kErrNoFit;
        r.no_fit = true;
        r.note   = "filler at bit " + std::to_string(s) + " does not fit";
        return finish(PgmResult::REFUSED);
      }
    }

    // A known ABORT ends the sequence at the start of a header
    if (op.header_start(r.headers)) {
      r.note = "aborted before header " + std::to_string(r.headers);
      return finish(PgmResult::ABORTED);
    }
    r.enabled = true;
    ++r.headers;
    if (!filler) break;

    Filler fl;
    fl.pos = s;
    fl.len = f;
    const OpEnd e = op.header(s, true, f, PgmStep::FILLER_HEADER);
    if (e != OpEnd::DONE) {
      r.fillers.push_back(fl);
      r.note = "filler at bit " + std::to_string(s) + " failed";
      return fail_at(s, e);
    }
    fl.ok = true;
    r.fillers.push_back(fl);
    ++r.sessions;
    s += f;
    append_ = s;
    r.start = s;
  }

  // Session header, finished even when an ABORT is known
  OpEnd e = op.header(s, false, len, PgmStep::SESSION_HEADER);
  if (e != OpEnd::DONE) {
    r.note = "session header failed";
    return fail_at(s, e);
  }

  // Records and CRC; a known ABORT acts before the next body pulse
  std::vector<int> body;
  for (int i = kHeaderW; i < len; ++i) {
    if (r.session[size_t(i)]) body.push_back(s + i);
  }
  e = op.run_words(body, PgmStep::SESSION_BODY);
  if (e == OpEnd::STOPPED) return void_session(s);
  if (e != OpEnd::DONE) {
    r.note = "session body failed";
    return fail_at(s, e);
  }

  // Success, also when an ABORT came after the last pulse that was needed
  for (const Record& rec : recs) {
    image_[size_t(rec.mem)].dirty = false;
    r.cleared |= 1u << rec.mem;
  }
  append_   = s + len;
  last_len_ = len;
  ++r.sessions;
  r.records = int(recs.size());
  r.note    = op.pending ? "ok, no pulse needed after the ABORT" : "ok";
  return finish(PgmResult::OK);
}

}  // namespace fuse
}  // namespace cm
