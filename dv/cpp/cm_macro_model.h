// =============================================================================
// cm_macro_model.h : repairable SRAM macro with fault injection
// =============================================================================
//
// The model holds the physical array of one macro: rows() normal rows and two
// spare rows, each with cols() column-mux positions of W + 2 bit columns (the
// spare columns are W and W + 1). A logical address goes through the memory's
// row and column permutation, then through the row redundancy, and IO i uses
// bit column i + [io_en0 and i >= io_pos0] + [io_en1 and i >= io_pos1].
// Bit columns that no IO reaches keep their contents on a write.
//
// Fault semantics (the testbench's own, shared by harness and reference model):
//   SA0, SA1  Victim cell reads value and ignores writes and coupling.
//   TF_UP     Victim cannot rise from 0 to 1; TF_DOWN cannot fall from 1 to 0.
//   SOF       Stuck-open victim: a write does not reach it, and a read returns
//             the previous value read on the victim's bit column (sense
//             amplifier), over every row and mux position of that column.
//   AF        Address decoder fault between word locations a (victim) and b
//             (aggressor), bits ignored. af_map = false: an access to a also
//             goes to b; a write writes both, a read returns a AND b (wired
//             AND of the precharged bit lines). af_map = true: an access to a
//             goes to b only, and a itself is never reached. Word locations
//             are taken after the row redundancy, so a spare row can hold one.
//   CF_IN     A transition of the aggressor (rise when agg_rise, else fall)
//             inverts the victim.
//   CF_ID     The same transition writes value into the victim.
//   CF_ST     While the aggressor holds agg_value, the victim holds value.
//   DRF       Retention: the victim decays to value once the macro has seen
//             64 consecutive idle cycles; any access ends a run of idle
//             cycles, so a decay needs 64 idle cycles after the last write.
// A latent fault of any type is inactive until the first read or write with
// repair ports that are none of the test overrides NONE, SPARE_A and SPARE_B,
// that is through a functional repair. It becomes active before that access.
// A write first updates every written bit of the word (each through its own
// stuck-at, transition and stuck-open faults), then applies the coupling
// effects of the aggressor transitions it caused, in the order the faults
// were added, then restores every state coupling. A coupling effect on the
// victim goes through the victim's own faults too. An intra-word coupling
// therefore overrides the value just written into its victim.
//
// Initial contents, and the initial sense-amplifier values, come from the
// seed alone, so two instances built with the same seed and faults and driven
// with the same accesses stay identical.

#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "cm_mem_cfg.h"

namespace cm {

enum class FaultType { SA0, SA1, TF_UP, TF_DOWN, SOF, AF, CF_IN, CF_ID, CF_ST, DRF };

const char* fault_name(FaultType t);

struct CellRef {
  int      spare_row = -1;  // -1 normal row, else 0 or 1
  uint32_t prow      = 0;   // physical row (ignored for a spare row)
  uint32_t pcol      = 0;   // physical column-mux position
  uint32_t bit       = 0;   // physical bit column 0..W+1 (W, W+1 are the spare columns)

  bool same_word(const CellRef& o) const {
    return spare_row == o.spare_row && (spare_row >= 0 || prow == o.prow) && pcol == o.pcol;
  }
  bool operator==(const CellRef& o) const { return same_word(o) && bit == o.bit; }
};

struct Fault {
  FaultType type      = FaultType::SA0;
  CellRef   victim;
  CellRef   aggressor;
  int       value     = 0;      // SA0/SA1 implied; CF_ID, CF_ST victim value; DRF decay value
  bool      agg_rise  = true;   // CF_IN, CF_ID: aggressor transition that acts
  int       agg_value = 1;      // CF_ST: aggressor state that forces the victim
  bool      af_map    = false;  // AF: true a maps to b, false a also goes to b
  bool      latent    = false;  // inactive until an access through a functional repair

  static Fault stuck(const CellRef& v, int value);
  static Fault transition(const CellRef& v, bool up);
  static Fault stuck_open(const CellRef& v);
  static Fault decoder(const CellRef& a, const CellRef& b, bool map);
  static Fault inversion(const CellRef& agg, bool rise, const CellRef& v);
  static Fault idempotent(const CellRef& agg, bool rise, const CellRef& v, int value);
  static Fault state(const CellRef& agg, int agg_value, const CellRef& v, int value);
  static Fault retention(const CellRef& v, int value);
  static Fault through_repair(const Fault& f);      // the same fault, latent
  std::string describe() const;
};

// Physical cell of logical address laddr and IO io with no repair
CellRef cell_of(const MemCfg& c, uint32_t laddr, unsigned io);

class MacroModel {
 public:
  MacroModel(const MemCfg& cfg, uint64_t seed);

  void add_fault(const Fault& f);
  const std::vector<Fault>& faults() const { return faults_; }   // active faults
  size_t latent_faults() const { return latent_.size(); }
  void set_repair(const Repair& r);                  // state of the repair ports
  const Repair& repair() const { return repair_; }

  Word read(uint32_t laddr);                         // one access through the current repair
  void write(uint32_t laddr, const Word& data);
  void idle_cycle();                                 // one clock with no access

  // Word location an access reaches, with row redundancy, before decoder faults
  CellRef locate(uint32_t laddr) const;
  // Bit column of IO io under the current IO shift
  uint32_t io_column(unsigned io) const;

  // Direct array access, bypassing faults and repair
  bool cell(const CellRef& c) const;
  void set_cell(const CellRef& c, bool v);

  const MemCfg& cfg() const { return cfg_; }
  uint64_t reads() const { return reads_; }
  uint64_t writes() const { return writes_; }
  uint64_t idle_run() const { return idle_run_; }

  static constexpr unsigned kRetentionCycles = 64;

 private:
  unsigned bit_cols() const { return cfg_.width + 2; }
  size_t word_index(const CellRef& c) const;
  bool raw(size_t word, unsigned bit) const;
  void put(size_t word, unsigned bit, bool v);
  void write_cell(const CellRef& c, bool v);         // through the victim's own faults
  bool read_cell(const CellRef& c);
  std::vector<CellRef> targets(const CellRef& loc, bool& and_read) const;
  void write_word(const CellRef& loc, const Word& data);
  void apply_state_coupling();
  void wake_latent();

  MemCfg cfg_;
  Repair repair_;
  unsigned stride_;                                  // uint64 per physical word
  std::vector<uint64_t> array_;
  std::vector<uint8_t> sense_;                       // last value read per bit column
  std::vector<Fault> faults_;
  std::vector<Fault> latent_;
  std::multimap<size_t, size_t> victim_index_;       // word index -> fault
  std::multimap<size_t, size_t> aggressor_index_;    // word index -> coupling fault
  std::vector<size_t> state_faults_;
  std::vector<size_t> retention_faults_;
  uint64_t idle_run_ = 0;
  uint64_t reads_ = 0;
  uint64_t writes_ = 0;
};

}  // namespace cm
