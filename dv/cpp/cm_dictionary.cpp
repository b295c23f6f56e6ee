// =============================================================================
// cm_dictionary.cpp : March fault dictionary and fault-map analyzer
// =============================================================================

#include "cm_dictionary.h"

#include <algorithm>
#include <cstdio>
#include <set>
#include <tuple>

namespace cm {
namespace diag {

namespace {

// =============================================================================
// Small memory of the dictionary runs
// =============================================================================
constexpr unsigned kDictAddrBits = 4;
constexpr unsigned kDictWords    = 1u << kDictAddrBits;
constexpr uint32_t kVictimAddr   = 8;
constexpr unsigned kVictimBit    = 1;
constexpr unsigned kAggressorBit = 2;
constexpr unsigned kDictWidth    = 8;

CellRef dict_cell(uint32_t addr, unsigned bit) {
  CellRef r;
  r.prow = addr;
  r.pcol = 0;
  r.bit  = bit;
  return r;
}

bool single_cell_stuck(DictType t) { return t == DictType::SA0 || t == DictType::SA1; }

}  // namespace

Fault make_fault(DictType t, const CellRef& v, const CellRef& a) {
  switch (t) {
    case DictType::SA0:         return Fault::stuck(v, 0);
    case DictType::SA1:         return Fault::stuck(v, 1);
    case DictType::TF_UP:       return Fault::transition(v, true);
    case DictType::TF_DOWN:     return Fault::transition(v, false);
    case DictType::SOF:         return Fault::stuck_open(v);
    case DictType::DRF0:        return Fault::retention(v, 0);
    case DictType::DRF1:        return Fault::retention(v, 1);
    case DictType::CFIN_RISE:   return Fault::inversion(a, true, v);
    case DictType::CFIN_FALL:   return Fault::inversion(a, false, v);
    case DictType::CFID_RISE_0: return Fault::idempotent(a, true, v, 0);
    case DictType::CFID_RISE_1: return Fault::idempotent(a, true, v, 1);
    case DictType::CFID_FALL_0: return Fault::idempotent(a, false, v, 0);
    case DictType::CFID_FALL_1: return Fault::idempotent(a, false, v, 1);
    case DictType::CFST_00:     return Fault::state(a, 0, v, 0);
    case DictType::CFST_01:     return Fault::state(a, 0, v, 1);
    case DictType::CFST_10:     return Fault::state(a, 1, v, 0);
    case DictType::CFST_11:     return Fault::state(a, 1, v, 1);
    case DictType::COUNT:       break;
  }
  return Fault::stuck(v, 0);
}

// =============================================================================
// Names
// =============================================================================
const char* dict_type_name(DictType t) {
  static const char* names[] = {"SA0",      "SA1",      "TF_UP",    "TF_DOWN",  "SOF",
                                "DRF0",     "DRF1",     "CFIN_R",   "CFIN_F",   "CFID_R0",
                                "CFID_R1",  "CFID_F0",  "CFID_F1",  "CFST_00",  "CFST_01",
                                "CFST_10",  "CFST_11"};
  const unsigned i = unsigned(t);
  return i < kDictTypes ? names[i] : "?";
}

const char* relation_name(Relation r) {
  switch (r) {
    case Relation::NONE:      return "cell";
    case Relation::LOWER:     return "lower";
    case Relation::HIGHER:    return "higher";
    case Relation::SAME_WORD: return "same word";
    case Relation::COUNT:     break;
  }
  return "?";
}

bool is_coupling(DictType t) { return unsigned(t) >= unsigned(DictType::CFIN_RISE); }

std::string type_set_text(uint32_t types) {
  std::string s = "{";
  for (unsigned t = 0; t < kDictTypes; ++t) {
    if (!((types >> t) & 1u)) continue;
    if (s.size() > 1) s += ",";
    s += dict_type_name(DictType(t));
  }
  return s + "}";
}

std::string pattern_text(const PassPattern& p) {
  std::string s;
  for (unsigned b = 0; b < p.size(); ++b) {
    if (!p[b]) continue;
    char buf[16];
    std::snprintf(buf, sizeof buf, "%se%ur%u", s.empty() ? "" : " ", b / 8, b % 8);
    s += buf;
  }
  return s.empty() ? "-" : s;
}

bool classify_fault(const MemCfg& c, const Fault& f, DictType& type, Relation& rel) {
  rel = Relation::NONE;
  switch (f.type) {
    case FaultType::SA0:     type = DictType::SA0; break;
    case FaultType::SA1:     type = DictType::SA1; break;
    case FaultType::TF_UP:   type = DictType::TF_UP; break;
    case FaultType::TF_DOWN: type = DictType::TF_DOWN; break;
    case FaultType::SOF:     type = DictType::SOF; break;
    case FaultType::DRF:     type = f.value ? DictType::DRF1 : DictType::DRF0; break;
    case FaultType::CF_IN:
      type = f.agg_rise ? DictType::CFIN_RISE : DictType::CFIN_FALL;
      break;
    case FaultType::CF_ID:
      type = f.agg_rise ? (f.value ? DictType::CFID_RISE_1 : DictType::CFID_RISE_0)
                        : (f.value ? DictType::CFID_FALL_1 : DictType::CFID_FALL_0);
      break;
    case FaultType::CF_ST:
      type = f.agg_value ? (f.value ? DictType::CFST_11 : DictType::CFST_10)
                         : (f.value ? DictType::CFST_01 : DictType::CFST_00);
      break;
    case FaultType::AF:
      return false;
  }
  if (f.victim.spare_row >= 0 || f.victim.bit >= c.width) return false;
  if (!is_coupling(type)) return true;
  if (f.aggressor.spare_row >= 0 || f.aggressor.bit >= c.width) return false;
  if (f.aggressor.same_word(f.victim)) {
    if (f.aggressor.bit == f.victim.bit) return false;
    rel = Relation::SAME_WORD;
    return true;
  }
  const uint32_t va = c.laddr_of_phys(f.victim.prow, f.victim.pcol);
  const uint32_t aa = c.laddr_of_phys(f.aggressor.prow, f.aggressor.pcol);
  rel = aa < va ? Relation::LOWER : Relation::HIGHER;
  return true;
}

// =============================================================================
// Dictionary
// =============================================================================
Dictionary::Dictionary(const ref::Algorithm& alg, uint32_t pause_len)
    : alg_(alg), pause_len_(pause_len) {
  for (const ref::Element& e : alg_.elements)
    if (!e.pause && e.fast_row) error_ = "fast-row element: the dictionary covers fast-column stepping only";
  if (alg_.elements.size() > 64) error_ = "more than 64 elements";
  build();
}

size_t Dictionary::index(DictType t, Relation r, bool bv, bool ba, bool sv, bool sa) {
  return ((((size_t(t) * unsigned(Relation::COUNT) + unsigned(r)) * 2 + bv) * 2 + ba) * 2 + sv) *
             2 + sa;
}

const Dictionary::Entry& Dictionary::entry(DictType t, Relation r, bool bv, bool ba, bool sv,
                                           bool sa) const {
  return table_[index(t, r, bv, ba, sv, sa)];
}

void Dictionary::build() {
  table_.assign(kDictTypes * unsigned(Relation::COUNT) * 16, Entry{});
  for (unsigned t = 0; t < kDictTypes; ++t)
    for (unsigned r = 0; r < unsigned(Relation::COUNT); ++r) {
      const bool coupling = is_coupling(DictType(t));
      if (coupling == (Relation(r) == Relation::NONE)) continue;
      for (unsigned ctx = 0; ctx < 16; ++ctx) {
        const bool bv = (ctx >> 3) & 1u, ba = (ctx >> 2) & 1u;
        const bool sv = (ctx >> 1) & 1u, sa = ctx & 1u;
        table_[index(DictType(t), Relation(r), bv, ba, sv, sa)] =
            simulate(DictType(t), Relation(r), bv, ba, sv, sa);
      }
    }
}

Dictionary::Entry Dictionary::simulate(DictType t, Relation r, bool bv, bool ba, bool sv,
                                       bool sa) const {
  const MemCfg c = mem_entry(kDictAddrBits, 0, kDictWidth, 1, 0, false, 0, 0, "dictionary");
  MacroModel m(c, 0x0d1c7ull);
  Word data = zero_word();
  set_bit(data, kVictimBit, bv);
  set_bit(data, kAggressorBit, ba);
  for (uint32_t a = 0; a < kDictWords; ++a) m.write(a, data);

  const CellRef v = dict_cell(kVictimAddr, kVictimBit);
  CellRef agg     = dict_cell(kVictimAddr, kAggressorBit);
  if (r == Relation::LOWER) agg = dict_cell(kVictimAddr - 1, kAggressorBit);
  if (r == Relation::HIGHER) agg = dict_cell(kVictimAddr + 1, kAggressorBit);
  m.set_cell(v, sv);
  if (r != Relation::NONE) m.set_cell(agg, sa);
  m.add_fault(make_fault(t, v, agg));

  Entry e;
  for (size_t el = 0; el < alg_.elements.size(); ++el) {
    const ref::Element& elem = alg_.elements[el];
    if (elem.pause) {
      for (uint32_t k = 0; k < pause_len_; ++k) m.idle_cycle();
      continue;
    }
    for (uint32_t k = 0; k < kDictWords; ++k) {
      const uint32_t addr = elem.down ? kDictWords - 1 - k : k;
      unsigned reads = 0;
      for (const ref::MarchOp& op : elem.ops) {
        const Word d = op.pol ? invert_word(data, kDictWidth) : data;
        if (op.write) {
          m.write(addr, d);
          continue;
        }
        const Word got = m.read(addr);
        if (addr == kVictimAddr && get_bit(got, kVictimBit) != get_bit(d, kVictimBit))
          e.fails.set(el * 8 + reads);
        ++reads;
      }
    }
  }
  e.end_v = m.cell(v);
  e.end_a = r == Relation::NONE ? sa : m.cell(agg);
  return e;
}

std::vector<PassPattern> Dictionary::predict(DictType t, Relation r, unsigned width, unsigned vi,
                                             unsigned ai, bool sv, bool sa) const {
  std::vector<PassPattern> out;
  const unsigned passes = ref::num_backgrounds(width);
  for (unsigned k = 0; k < passes; ++k) {
    const bool bv = background_bit(k, vi);
    const bool ba = r == Relation::NONE ? false : background_bit(k, ai);
    const Entry& e = entry(t, r, bv, ba, sv, r == Relation::NONE ? false : sa);
    out.push_back(e.fails);
    sv = e.end_v;
    sa = e.end_a;
  }
  return out;
}

bool Dictionary::walk(DictType t, Relation r, unsigned width, unsigned vi, unsigned pass,
                      unsigned passes, bool sv, bool sa, unsigned ai,
                      const std::vector<PassPattern>& observed) const {
  if (pass == passes) return r != Relation::SAME_WORD || ai != vi;
  const bool bv = background_bit(pass, vi);
  for (unsigned ba = 0; ba < 2; ++ba) {
    unsigned next_ai = ai;
    if (ba) {
      if (r == Relation::NONE || pass == 0) continue;
      next_ai |= 1u << (pass - 1);
      if (next_ai >= width) continue;
    }
    const Entry& e = entry(t, r, bv, ba != 0, sv, r == Relation::NONE ? false : sa);
    if (e.fails != observed[pass]) continue;
    if (walk(t, r, width, vi, pass + 1, passes, e.end_v, e.end_a, next_ai, observed)) return true;
  }
  return false;
}

uint32_t Dictionary::match(unsigned width, unsigned vi,
                           const std::vector<PassPattern>& observed) const {
  uint32_t types = 0;
  const unsigned passes = unsigned(observed.size());
  for (unsigned t = 0; t < kDictTypes; ++t) {
    const DictType dt = DictType(t);
    bool hit = false;
    if (!is_coupling(dt)) {
      for (unsigned sv = 0; sv < 2 && !hit; ++sv) {
        if (single_cell_stuck(dt) && sv != (dt == DictType::SA1 ? 1u : 0u)) continue;
        hit = walk(dt, Relation::NONE, width, vi, 0, passes, sv != 0, false, 0, observed);
      }
    } else {
      for (unsigned r = unsigned(Relation::LOWER); r <= unsigned(Relation::SAME_WORD) && !hit; ++r)
        for (unsigned s = 0; s < 4 && !hit; ++s)
          hit = walk(dt, Relation(r), width, vi, 0, passes, (s >> 1) & 1u, s & 1u, 0, observed);
    }
    if (hit) types |= 1u << t;
  }
  return types;
}

std::string Dictionary::describe(unsigned width, unsigned vi, unsigned ai) const {
  std::string s;
  char buf[256];
  std::snprintf(buf, sizeof buf, "Dictionary of %s, width %u, victim IO %u, aggressor IO %u\n",
                alg_.describe().c_str(), width, vi, ai);
  s += buf;
  for (unsigned t = 0; t < kDictTypes; ++t)
    for (unsigned r = 0; r < unsigned(Relation::COUNT); ++r) {
      if (is_coupling(DictType(t)) == (Relation(r) == Relation::NONE)) continue;
      if (Relation(r) == Relation::SAME_WORD && ai == vi) continue;
      const std::vector<PassPattern> p =
          predict(DictType(t), Relation(r), width, vi, ai, false, false);
      std::snprintf(buf, sizeof buf, "  %-8s %-9s", dict_type_name(DictType(t)),
                    relation_name(Relation(r)));
      s += buf;
      for (size_t k = 0; k < p.size(); ++k) {
        std::snprintf(buf, sizeof buf, " | p%zu %s", k, pattern_text(p[k]).c_str());
        s += buf;
      }
      s += "\n";
    }
  return s;
}

// =============================================================================
// Fault map
// =============================================================================
std::vector<MapCell> fault_map(const MemTable& table, const Dictionary& dict,
                               const std::vector<Group>& groups) {
  using Key = std::tuple<unsigned, uint32_t, uint32_t, uint32_t>;
  std::map<Key, std::vector<PassPattern>> cells;
  for (const Group& g : groups) {
    if (g.mem >= table.size() || !table[g.mem].present) continue;
    const MemCfg& c = table[g.mem];
    const unsigned passes = ref::num_backgrounds(c.width);
    if (g.pass >= passes || g.elem >= 64) continue;
    for (const Record& r : g.records)
      for (unsigned io = 0; io < c.width; ++io) {
        if (!get_bit(r.syndrome, io)) continue;
        std::vector<PassPattern>& obs = cells[Key{g.mem, r.prow, r.pcol, io}];
        obs.resize(passes);
        for (unsigned p = 0; p < kMaxReads; ++p)
          if ((r.mask >> p) & 1u) obs[g.pass].set(g.elem * 8 + p);
      }
  }

  std::vector<MapCell> out;
  for (const auto& kv : cells) {
    MapCell m;
    m.mem      = std::get<0>(kv.first);
    m.prow     = std::get<1>(kv.first);
    m.pcol     = std::get<2>(kv.first);
    m.io       = std::get<3>(kv.first);
    m.observed = kv.second;
    m.types    = dict.match(table[m.mem].width, m.io, m.observed);
    out.push_back(m);
  }
  return out;
}

std::string Resolution::summary() const {
  char buf[256];
  std::snprintf(buf, sizeof buf,
                "%u faults in the dictionary, %u detected, %u located, %u classified (%u to one "
                "type, mean %.2f types), %u unexplained and %u extra map cells",
                injected, detected, located, classified, singletons, mean_types, unknown, extra);
  return buf;
}

Resolution compare_map(const MemTable& table, const std::vector<MapCell>& map,
                       const std::vector<Injected>& faults,
                       const std::vector<ref::FailRead>& fails) {
  using Key = std::tuple<unsigned, uint32_t, uint32_t, uint32_t>;
  std::map<Key, const MapCell*> by_cell;
  for (const MapCell& m : map) by_cell[Key{m.mem, m.prow, m.pcol, m.io}] = &m;

  std::set<Key> failed;
  for (const ref::FailRead& f : fails) {
    if (f.run != ref::RunKind::MAIN) continue;
    const MemCfg& c = table[f.mem];
    for (unsigned io = 0; io < c.width; ++io)
      if (get_bit(f.syndrome, io))
        failed.insert(Key{f.mem, c.phys_row(c.lrow_of(f.laddr)), c.phys_col(c.lcol_of(f.laddr)), io});
  }

  Resolution res;
  std::set<Key> victims;
  double type_sum = 0;
  for (const Injected& inj : faults) {
    const MemCfg& c = table.at(inj.mem);
    DictType t;
    Relation rel;
    if (!classify_fault(c, inj.fault, t, rel)) continue;
    ++res.injected;
    const Key k{inj.mem, inj.fault.victim.prow, inj.fault.victim.pcol, inj.fault.victim.bit};
    victims.insert(k);
    if (!failed.count(k)) continue;
    ++res.detected;
    auto it = by_cell.find(k);
    if (it == by_cell.end()) {
      res.misses.push_back("memory " + std::to_string(inj.mem) + " " + inj.fault.describe() +
                           ": not in the map");
      continue;
    }
    ++res.located;
    const uint32_t types = it->second->types;
    res.classes[std::string(dict_type_name(t)) + " -> " + type_set_text(types)]++;
    if (!((types >> unsigned(t)) & 1u)) {
      res.misses.push_back("memory " + std::to_string(inj.mem) + " " + inj.fault.describe() + " (" +
                           relation_name(rel) + "): map gives " + type_set_text(types));
      continue;
    }
    ++res.classified;
    type_sum += __builtin_popcount(types);
    if (__builtin_popcount(types) == 1) ++res.singletons;
  }
  res.mean_types = res.classified ? type_sum / res.classified : 0.0;
  for (const MapCell& m : map) {
    if (m.types == 0) ++res.unknown;
    if (!victims.count(Key{m.mem, m.prow, m.pcol, m.io})) ++res.extra;
  }
  return res;
}

}  // namespace diag
}  // namespace cm
