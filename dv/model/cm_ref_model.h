// =============================================================================
// cm_ref_model.h : transaction-level reference model of the controller
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "cm_macro_model.h"
#include "cm_mem_cfg.h"

namespace cm {
namespace ref {

// =============================================================================
// Codes
// =============================================================================
enum class RunKind : unsigned { MAIN = 0, SPARE_A = 1, SPARE_B = 2, VERIFY = 3 };
enum class Ovr : unsigned { NONE = 0, SPARE_A = 1, SPARE_B = 2, FUNC = 3 };
enum class Result : unsigned { UNTESTED = 0, PASS = 1, REPAIRED = 2, FAIL = 3 };
enum class Phase : unsigned {
  IDLE    = 0,
  CHECK   = 1,
  SELECT  = 2,
  MAIN    = 3,
  SPARE_A = 4,
  SPARE_B = 5,
  ANALYZE = 6,
  REPAIR  = 7,
  VERIFY  = 8,
  RELEASE = 9
};

const char* run_name(RunKind r);
const char* phase_name(Phase p);
const char* result_name(Result r);

// ERROR register bits
constexpr uint32_t kErrNoEnd       = 1u << 0;
constexpr uint32_t kErrEmptyElem   = 1u << 1;
constexpr uint32_t kErrLongElem    = 1u << 2;
constexpr uint32_t kErrPauseInElem = 1u << 3;
constexpr uint32_t kErrNoMemory    = 1u << 4;

const char* error_name(uint32_t bits);
uint32_t error_from_name(const std::string& name);  // "OK" gives 0, unknown gives ~0

// =============================================================================
// Microcode and algorithms
// =============================================================================
constexpr unsigned kMaxElemOps = 8;
constexpr unsigned kElemBits   = 5;

using Program = std::array<uint8_t, kUcodeDepth>;

enum class UcCode : unsigned { END = 0, ELEM = 1, READ = 2, WRITE = 3 };

uint8_t uc_end();
uint8_t uc_elem(bool down, bool fast_row, bool pause);
uint8_t uc_read(int pol);
uint8_t uc_write(int pol);
std::string uc_describe(uint8_t word);

struct MarchOp {
  bool write = false;
  int  pol   = 0;
};

struct Element {
  bool                 down     = false;
  bool                 fast_row = false;
  bool                 pause    = false;
  std::vector<MarchOp> ops;

  unsigned reads() const;
};

struct Algorithm {
  std::vector<Element> elements;

  unsigned ops_per_address() const;
  unsigned reads_per_address() const;
  unsigned pause_elements() const;
  std::string describe() const;
};

struct ProgramCheck {
  uint32_t  error = 0;   // one ERROR bit, or 0
  int       word  = -1;  // word at which the fault was found
  Algorithm algorithm;   // valid when error is 0
};

ProgramCheck check_program(const Program& words);
Algorithm march_c_minus();
Algorithm fault_analysis_algorithm();
Program encode_program(const Algorithm& alg);  // elements then END, rest END

// Program text file: one word per line, '#' starts a comment.
//   ELEM up|down col|row [pause]   READ 0|1   WRITE 0|1   END   WORD 0xNN
//   FILL <word>     fill every remaining word up to 63
//   EXPECT <cause>  cause expected by the author (OK, NO_END, EMPTY_ELEM,
//                   LONG_ELEM, PAUSE_IN_ELEM); unlisted words are END
struct ProgramFile {
  Program     words{};
  unsigned    length = 0;
  std::string expect;
  std::string path;
};

bool load_program_file(const std::string& path, ProgramFile& out, std::string& error);

// =============================================================================
// Addressing and data
// =============================================================================
unsigned num_backgrounds(unsigned width);
Word background_word(unsigned k, unsigned width);
Word op_data(unsigned bkg, int pol, unsigned width);

uint32_t model_phys_row(const MemCfg& c, uint32_t lrow);
uint32_t model_phys_col(const MemCfg& c, uint32_t lcol);

// Addresses covered by one element of a run (N)
uint32_t march_count(const MemCfg& c, RunKind run);
// Logical address of March index idx
uint32_t march_address(const MemCfg& c, RunKind run, bool fast_row, uint32_t idx);

// Repair ports under an override
Repair override_repair(const MemCfg& c, Ovr ovr, const Repair& func);

// =============================================================================
// Operation stream
// =============================================================================
// One sequencer operation. gap_min and gap_max bound the idle cycles between
// the previous operation of the same phase and this one when the read credit
// stays high; the first operation of a phase has no bound.
struct SeqOp {
  bool     write     = false;
  int      pol       = 0;
  unsigned bkg       = 0;
  RunKind  run       = RunKind::MAIN;
  unsigned elem      = 0;
  unsigned rpos      = 0;
  bool     down      = false;
  bool     fast_row  = false;
  bool     first     = false;
  bool     adv       = false;
  bool     last_elem = false;
  bool     elem_end  = false;
  bool     pass_end  = false;
  uint32_t index     = 0;
  uint32_t laddr     = 0;
  bool     phase_first = false;
  uint64_t gap_min   = 0;
  uint64_t gap_max   = 0;
  uint64_t pause_before = 0;   // programmed pause cycles since the previous operation
  unsigned pauses_before = 0;  // pause elements since the previous operation
};

// Operations of one background pass, and of a whole phase (B backgrounds).
// pause_tail returns the pause cycles after the last operation.
std::vector<SeqOp> pass_ops(const MemCfg& c, const Algorithm& alg, RunKind run, unsigned bkg,
                            uint32_t pause_len, uint64_t* pause_tail = nullptr);
std::vector<SeqOp> phase_ops(const MemCfg& c, const Algorithm& alg, RunKind run, uint32_t pause_len);

// Pause cycles after the last operation element of a pass
uint64_t trailing_pause(const Algorithm& alg, uint32_t pause_len);

// Cycle bounds of specification section 3.2 for March C-
uint64_t march_pass_bound(const MemCfg& c);
uint64_t march_memory_bound(const MemCfg& c);
// Passes and analysis of a memory that fails with repair enabled, without the
// signature wait
uint64_t march_repair_bound(const MemCfg& c);

// =============================================================================
// Failing reads, summaries and analysis
// =============================================================================
struct FailRead {
  unsigned mem     = 0;
  RunKind  run     = RunKind::MAIN;
  unsigned pass    = 0;
  unsigned elem    = 0;
  unsigned rpos    = 0;
  uint32_t laddr   = 0;
  uint32_t prow    = 0;
  uint32_t pcol    = 0;
  Word     syndrome{};
  size_t   op_index = 0;  // index into the memory's bus operations
};

// Fail summary of specification section 6 before saturation: positions are
// IOs in the main passes and physical bit columns in the spare passes.
struct FailSummary {
  RunKind               run       = RunKind::MAIN;
  bool                  spare_row = false;
  unsigned              spare_idx = 0;
  uint32_t              prow      = 0;
  std::vector<uint32_t> positions;

  unsigned count() const { return positions.size() > 3 ? 3u : unsigned(positions.size()); }
};

bool make_summary(const MemCfg& c, const FailRead& f, FailSummary& out);

struct Cell {
  uint32_t row = 0;
  uint32_t io  = 0;
  bool operator==(const Cell& o) const { return row == o.row && io == o.io; }
};

struct SpareRecord {
  std::vector<uint32_t> positions;  // bit columns for a spare row, rows for a spare column
  bool                  overflow = false;
};

struct AnalysisResult {
  bool                  repairable   = false;
  bool                  needs_repair = false;
  uint32_t              bad_spares   = 0;   // SPARE register bits
  Repair                repair;
  bool                  row_used[2]  = {false, false};  // analyzer result, per spare
  uint32_t              row[2]       = {0, 0};
  bool                  io_used[2]   = {false, false};
  uint32_t              io[2]        = {0, 0};
  std::vector<uint32_t> mr_rows;    // ascending
  std::vector<uint32_t> mr_cols;
  std::vector<Cell>     store;      // occupied slots in slot order
  SpareRecord           spare_rows[2];
  SpareRecord           spare_cols[2];
  std::vector<uint32_t> rows_used;  // rows given a spare row, spare 0 first
  std::vector<uint32_t> ios_used;   // IOs given a spare column, spare 0 first
  std::string           reason;
};

// Analyzer of specification section 8 on the failing reads of one memory in
// comparator order (main passes, then spare passes). Main-pass summaries hold
// every failing IO; positions on must-repair columns are dropped only inside
// the analyzer. A row marked by a count of 3 also reruns the must-repair rule.
// The store keeps 8 slots, and a new cell takes the lowest free one.
AnalysisResult analyze_memory(const MemCfg& c, const std::vector<FailRead>& fails);

// Does repair r on memory c keep every known bad cell out of use?
bool repair_covers(const MemCfg& c, const Repair& r, const std::vector<Cell>& cells,
                   const std::vector<uint32_t>& mr_rows, const std::vector<uint32_t>& mr_cols);

// =============================================================================
// Run
// =============================================================================
struct RunCfg {
  bool     analysis_mode = false;
  bool     use_store     = false;
  bool     repair_en     = true;
  bool     spare_en      = false;
  uint32_t mem_en        = 0xffffffffu;
  uint32_t pause_len     = 0x400;
  Program  ucode{};
};

enum class BusKind : unsigned { READ = 1, WRITE = 2, REPAIR = 3 };

struct BusOp {
  BusKind  kind  = BusKind::READ;
  unsigned mem   = 0;
  Ovr      ovr   = Ovr::NONE;
  uint32_t addr  = 0;
  Word     data{};         // write data, expected read data, or repair value
  SeqOp    op;             // origin of a read or write
  Word     rdata{};        // read data returned by the macro
  bool     fail  = false;
  Word     syndrome{};
};

struct MemRun {
  bool                  tested    = false;
  Result                result    = Result::UNTESTED;
  std::vector<Phase>    phases;
  std::vector<Ovr>      selections;   // overrides in order of use
  std::vector<BusOp>    ops;
  std::vector<FailRead> fails;
  uint64_t              main_fails   = 0;
  uint64_t              spare_fails  = 0;
  uint64_t              verify_fails = 0;
  bool                  spare_run    = false;
  bool                  analyzed     = false;
  AnalysisResult        analysis;
  bool                  repair_loaded = false;
  Repair                repair;
  bool                  sig_offered  = false;
  Result                sig_status   = Result::UNTESTED;
  Repair                sig_repair;

  // Replay of an observed timing
  bool                  timed          = false;
  size_t                timed_ops      = 0;   // operations matched on the bus
  uint64_t              retention_gaps = 0;   // observed gaps of the retention time or more
  uint64_t              stall_gaps     = 0;   // of those, gaps the own schedule keeps shorter
  std::string           timing_error;
};

struct RunOutcome {
  uint32_t                  error   = 0;
  bool                      go      = false;
  bool                      done    = false;
  uint32_t                  fail_cnt = 0;
  uint32_t                  spare_bits = 0;  // SPARE register after the run
  Algorithm                 algorithm;
  std::array<MemRun, kNumMems> mems;
  std::array<Repair, kNumMems> func_repair{};

  uint32_t result_reg(unsigned half) const;  // RESULT0 (0) or RESULT1 (1)
  std::string timing_error() const;           // first memory that disagrees with the bus
};

// =============================================================================
// Observed bus timing
// =============================================================================
// One read or write as it reached a macro, with the cycle seen on the bus
struct TimedOp {
  bool     write = false;
  uint32_t addr  = 0;
  uint64_t cycle = 0;
};

// Every read and write of a run per memory, in the order they reached the macro
using BusTiming = std::array<std::vector<TimedOp>, kNumMems>;

// Hooks for a testbench that drives the sequencer alone: a forced failing
// read and an analysis result chosen by the test.
struct RunHooks {
  std::function<bool(unsigned mem, const SeqOp&)>         force_fail;
  std::function<AnalysisResult(unsigned mem, const MemRun&)> analysis;
  uint64_t pre_idle = MacroModel::kRetentionCycles;  // idle cycles a macro sees before its test

  // With a timing, the idle cycles between two operations of a memory, and
  // so every retention decay, come from the observed cycles instead of the
  // model's own schedule. Kind and address of each observed operation must
  // match the model's. The first disagreement is kept in MemRun::timing_error,
  // and the model's own schedule is used from there on.
  const BusTiming* timing = nullptr;
};

class RefModel {
 public:
  explicit RefModel(const MemTable& table) : table_(table) {}

  // macros[i] may be null: an ideal memory that returns the expected data.
  // func_repair holds the collars' functional repair registers and is updated.
  RunOutcome run(const RunCfg& cfg, const std::vector<MacroModel*>& macros,
                 std::array<Repair, kNumMems>* func_repair = nullptr,
                 const RunHooks& hooks = RunHooks()) const;

  const MemTable& table() const { return table_; }

 private:
  struct Cursor;

  void run_phase(const MemCfg& c, unsigned mem, const Algorithm& alg, RunKind run, Ovr ovr,
                 const Repair& func, uint32_t pause_len, MacroModel* macro, const RunHooks& hooks,
                 Cursor& cursor, MemRun& out) const;

  MemTable table_;
};

}  // namespace ref
}  // namespace cm
