// =============================================================================
// cm_bira_model.h : fault maps, exhaustive allocator and March reads
// =============================================================================

#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

namespace bira {

// =============================================================================
// Memory shape
// =============================================================================
struct Shape {
  std::string name;
  unsigned    addr_bits = 8;
  unsigned    col_bits  = 0;
  unsigned    width     = 8;
  unsigned    latency   = 1;
  unsigned    stages    = 0;
  bool        row_swap  = false;
  uint32_t    row_xor   = 0;
  uint32_t    col_xor   = 0;

  unsigned rows() const { return 1u << (addr_bits - col_bits); }
  unsigned muxes() const { return 1u << col_bits; }
  unsigned words() const { return 1u << addr_bits; }
  unsigned backgrounds() const;
  unsigned inflight() const { return latency + 2 + stages + 3; }
  uint32_t phys_row(uint32_t lrow) const;
  uint32_t log_row(uint32_t prow) const;
  uint32_t phys_mux(uint32_t lcol) const { return (lcol ^ col_xor) & (muxes() - 1); }
};

Shape make_shape(const char* name, unsigned a, unsigned c, unsigned w, unsigned l, unsigned s,
                 bool swap, uint32_t row_xor, uint32_t col_xor);

// =============================================================================
// Fault map
// =============================================================================
// A faulty cell sits in the array (spare < 0; columns W and W+1 are the spare
// column cells of that row) or in spare row 0 or 1. SA0 and SA1 read a fixed
// value, TF_UP and TF_DOWN cannot make the rise or the fall, and LATE (array
// columns below W only) fails exactly one main-pass read, the one of element
// elem under background bkg, and behaves as a good cell otherwise.
enum class Kind { SA0, SA1, TF_UP, TF_DOWN, LATE };

struct Cell {
  int      spare = -1;
  uint32_t row   = 0;
  uint32_t mux   = 0;
  uint32_t col   = 0;
  Kind     kind  = Kind::SA1;
  unsigned bkg   = 0;
  unsigned elem  = 0;
};

struct FaultMap {
  Shape                    shape;
  std::vector<Cell>        cells;
  std::vector<std::string> defects;
  uint64_t                 seed = 0;

  void add(const Cell& cell);  // drops a second fault on one cell
  std::string describe(size_t max_cells = 48) const;
};

// Failing cells collapsed over the column mux: rows per physical column
// (0..W+1) and failing columns per spare row.
struct FailSet {
  unsigned                           width = 0;
  unsigned                           rows  = 0;
  std::vector<std::vector<uint64_t>> col_rows;
  std::vector<bool>                  spare_cols[2];

  explicit FailSet(const FaultMap& map);
  bool array_fails(uint32_t row, uint32_t col) const {
    return (col_rows[col][row >> 6] >> (row & 63)) & 1u;
  }
};

// =============================================================================
// Repair value (interface document, section 5)
// =============================================================================
struct Repair {
  bool     row_en[2] = {false, false};
  uint32_t row[2]    = {0, 0};
  bool     io_en[2]  = {false, false};
  uint32_t io_pos[2] = {0, 0};

  bool operator==(const Repair& other) const;
  bool operator!=(const Repair& other) const { return !(*this == other); }
};

Repair      decode_repair(uint64_t bits);
uint64_t    encode_repair(const Repair& repair);
unsigned    io_column(const Repair& repair, unsigned io);
std::string to_string(const Repair& repair);

// Failing cells that a repair leaves accessed, empty when it covers the map
std::vector<std::string> uncovered(const FaultMap& map, const Repair& repair, size_t limit = 8);

// =============================================================================
// Exhaustive allocator
// =============================================================================
// Tries every pair of skipped physical columns (every IO shift setting) and
// replaces exactly the rows that still hold an accessed failing cell, with
// every spare row that is good on the columns in use.
struct Solution {
  bool     repairable = false;
  Repair   repair;
  unsigned settings   = 0;
};

Solution exhaustive(const FaultMap& map);

// Plain search over every repair value, for small shapes only
Solution exhaustive_naive(const FaultMap& map);

// Spares with more than two failing positions (bit 0 spare row 0, bit 1 spare
// row 1, bit 2 spare column 0, bit 3 spare column 1)
unsigned bad_spares(const FaultMap& map);

// =============================================================================
// March C- reads and fail summaries
// =============================================================================
enum class Run : unsigned { MAIN = 0, SPARE_A = 1, SPARE_B = 2 };

struct FailRead {
  Run                   run       = Run::MAIN;
  unsigned              bkg       = 0;
  unsigned              elem      = 0;
  uint32_t              laddr     = 0;
  uint32_t              prow      = 0;
  bool                  spare_row = false;
  unsigned              spare_idx = 0;
  std::vector<unsigned> ios;
  uint64_t              gap       = 0;
};

// Failing reads of one run in issue order; state carries the cell contents
// from run to run
std::vector<FailRead> march_reads(const FaultMap& map, Run run, std::vector<uint8_t>& state,
                                  std::vector<bool>& detected);

// Failing reads of the main passes and both spare passes; detected flags the
// cells that failed at least one read
std::vector<FailRead> all_reads(const FaultMap& map, uint64_t seed, std::vector<bool>* detected);

struct Summary {
  bool     valid     = false;
  unsigned run       = 0;
  bool     spare_row = false;
  unsigned spare_idx = 0;
  uint32_t prow      = 0;
  unsigned count     = 0;
  unsigned pos0      = 0;
  unsigned pos1      = 0;
};

// Fail summary of specification section 6: every failing IO of a main-pass
// read, count saturated at 3 and the two lowest positions
Summary make_summary(const FailRead& read, const Shape& shape);

// Result of the project's reference analyzer (specification section 8) on the
// same reads, per spare as the analyzer reports it
struct RefResult {
  bool        repairable = false;
  unsigned    bad_spares = 0;
  unsigned    row_used   = 0;  // bit k: spare row k used
  uint32_t    row[2]     = {0, 0};
  unsigned    io_used    = 0;  // bit k: spare column k used
  uint32_t    io[2]      = {0, 0};
  std::string reason;
};

RefResult reference_analysis(const FaultMap& map, const std::vector<FailRead>& reads);

// =============================================================================
// Random maps
// =============================================================================
const std::vector<Shape>& random_shapes();
FaultMap random_map(uint64_t seed);
FaultMap random_map_on(const Shape& shape, uint64_t seed);

// Allocator self-check on hand-made and random small maps, returns failures
int alloc_selfcheck(std::string& report);

}  // namespace bira
