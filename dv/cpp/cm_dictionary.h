// =============================================================================
// cm_dictionary.h : March fault dictionary and fault-map analyzer
// =============================================================================

// Entries come from the behavioural macro: each type is injected alone into a
// small memory and one background pass is run from every data bit and start
// state of its victim and aggressor, so a test's pattern follows from the
// backgrounds of the two IOs. Decoder faults, fast-row elements, and stuck-open
// or retention victims at the ends of an element sweep are not covered.

#pragma once

#include <bitset>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "cm_macro_model.h"
#include "cm_mem_cfg.h"
#include "cm_ref_model.h"
#include "cm_stream.h"

namespace cm {
namespace diag {

// =============================================================================
// Fault types
// =============================================================================
enum class DictType : unsigned {
  SA0,
  SA1,
  TF_UP,
  TF_DOWN,
  SOF,
  DRF0,
  DRF1,
  CFIN_RISE,
  CFIN_FALL,
  CFID_RISE_0,
  CFID_RISE_1,
  CFID_FALL_0,
  CFID_FALL_1,
  CFST_00,    // aggressor 0 forces victim 0
  CFST_01,
  CFST_10,
  CFST_11,
  COUNT
};

constexpr unsigned kDictTypes = unsigned(DictType::COUNT);

enum class Relation : unsigned {
  NONE,        // single-cell fault
  LOWER,       // aggressor word visited first in up order
  HIGHER,      // aggressor word visited after the victim in up order
  SAME_WORD,   // aggressor is another bit of the victim's word
  COUNT
};

const char* dict_type_name(DictType t);
const char* relation_name(Relation r);
bool is_coupling(DictType t);

// The macro-model fault of a dictionary type, victim v and aggressor a
Fault make_fault(DictType t, const CellRef& v, const CellRef& a);
std::string type_set_text(uint32_t types);

// Dictionary type and relation of an injected fault on memory c; false for a
// fault outside the dictionary
bool classify_fault(const MemCfg& c, const Fault& f, DictType& type, Relation& rel);

// Failing reads of one pass at one cell, bit element x 8 + read position
using PassPattern = std::bitset<512>;

std::string pattern_text(const PassPattern& p);

// =============================================================================
// Dictionary
// =============================================================================
class Dictionary {
 public:
  struct Entry {
    PassPattern fails;
    bool        end_v = false;
    bool        end_a = false;
  };

  Dictionary(const ref::Algorithm& alg, uint32_t pause_len);

  const Entry& entry(DictType t, Relation r, bool bv, bool ba, bool sv, bool sa) const;

  // Failing pattern of every pass of a test on a memory of the given width
  std::vector<PassPattern> predict(DictType t, Relation r, unsigned width, unsigned vi,
                                   unsigned ai, bool sv, bool sa) const;

  // Types that explain the observed pattern of a cell at IO vi (bit set per
  // DictType)
  uint32_t match(unsigned width, unsigned vi, const std::vector<PassPattern>& observed) const;

  // Readable dictionary: per type and relation, the failing (pass, element,
  // read position) of a victim at IO vi with an aggressor at IO ai
  std::string describe(unsigned width, unsigned vi, unsigned ai) const;

  const ref::Algorithm& algorithm() const { return alg_; }
  bool ok() const { return error_.empty(); }
  const std::string& error() const { return error_; }

 private:
  void build();
  Entry simulate(DictType t, Relation r, bool bv, bool ba, bool sv, bool sa) const;
  bool walk(DictType t, Relation r, unsigned width, unsigned vi, unsigned pass, unsigned passes,
            bool sv, bool sa, unsigned ai, const std::vector<PassPattern>& observed) const;
  static size_t index(DictType t, Relation r, bool bv, bool ba, bool sv, bool sa);

  ref::Algorithm alg_;
  uint32_t pause_len_;
  std::vector<Entry> table_;
  std::string error_;
};

// Data bit of IO io under background k (specification section 4)
inline bool background_bit(unsigned k, unsigned io) {
  return k == 0 ? false : ((io >> (k - 1)) & 1u) != 0;
}

// =============================================================================
// Fault map
// =============================================================================
struct MapCell {
  unsigned                 mem  = 0;
  uint32_t                 prow = 0;
  uint32_t                 pcol = 0;
  uint32_t                 io   = 0;
  uint32_t                 types = 0;     // matching dictionary types
  std::vector<PassPattern> observed;
};

// Cells and fault classes from decoded groups (every memory they name)
std::vector<MapCell> fault_map(const MemTable& table, const Dictionary& dict,
                               const std::vector<Group>& groups);

struct Injected {
  unsigned mem;
  Fault    fault;
};

struct Resolution {
  unsigned injected   = 0;   // faults in the dictionary
  unsigned detected   = 0;   // victim bit failed in the model's main passes
  unsigned located    = 0;   // victim cell found in the map
  unsigned classified = 0;   // injected type among the cell's matching types
  unsigned singletons = 0;   // classified to exactly one type
  unsigned unknown    = 0;   // map cells that no type explains
  unsigned extra      = 0;   // map cells that are no victim
  double   mean_types = 0;   // mean size of the matching set of classified cells
  std::map<std::string, unsigned> classes;   // "injected -> matching set" counts
  std::vector<std::string> misses;           // detected faults not classified

  std::string summary() const;
};

// Compare a fault map with the injected faults; fails holds the model's
// failing reads of the run (main passes give detection)
Resolution compare_map(const MemTable& table, const std::vector<MapCell>& map,
                       const std::vector<Injected>& faults,
                       const std::vector<ref::FailRead>& fails);

}  // namespace diag
}  // namespace cm
