// =============================================================================
// cm_fuse_model.h : transaction-level model of the repair-fuse controller
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <set>
#include <string>
#include <utility>
#include <vector>

namespace cm {
namespace fuse {

// =============================================================================
// Sizes and codes
// =============================================================================
constexpr int kNumMems      = 32;
constexpr int kMemIdW       = 5;
constexpr int kMaskW        = 4;
constexpr int kRecHeadW     = kMemIdW + kMaskW;
constexpr int kMarkerW      = 4;
constexpr int kVoidPos      = 4;
constexpr int kLenPos       = 5;
constexpr int kLenW         = 11;
constexpr int kHeaderW      = 16;
constexpr int kCrcW         = 16;
constexpr int kMinLen       = kHeaderW;
constexpr int kMinDataLen   = kHeaderW + kCrcW;
constexpr int kMaxLen       = (1 << kLenW) - 1;
constexpr int kChipArray    = 2048;
constexpr int kMinArray     = 64;
constexpr int kMaxArray     = 2048;
constexpr int kWordW        = 8;
constexpr int kLoadBudget   = 6400;  // cycles, reset release to load_done_o
constexpr uint16_t kCrcPoly = 0x1021;
constexpr uint16_t kCrcInit = 0xFFFF;

// Signature status, the MBIST's result codes
enum class SigStatus : unsigned { UNTESTED = 0, PASS = 1, REPAIRED = 2, UNREPAIRABLE = 3 };

// STATUS.PGM_RESULT codes
enum class PgmResult : unsigned { NONE = 0, OK = 1, NOTHING = 2, REFUSED = 3, FAILED = 4, ABORTED = 5 };

// STATUS.SEQ codes
enum class Seq : unsigned { IDLE = 0, LOAD = 1, PROGRAM = 2, RAW = 3 };

// ERROR register bits
constexpr uint32_t kErrNoSupply    = 1u << 0;
constexpr uint32_t kErrFormat      = 1u << 1;
constexpr uint32_t kErrNoFit       = 1u << 2;
constexpr uint32_t kErrCrc         = 1u << 3;
constexpr uint32_t kErrProgram     = 1u << 4;
constexpr uint32_t kErrClosed      = 1u << 5;
constexpr uint32_t kErrUnrepairable = 1u << 6;
constexpr uint32_t kErrAbsent      = 1u << 7;
constexpr uint32_t kErrBusy        = 1u << 8;
constexpr uint32_t kErrMask        = 0x1FF;

// IRQ_STATUS bits
constexpr uint32_t kIrqLoadEnd    = 1u << 0;
constexpr uint32_t kIrqProgramEnd = 1u << 1;
constexpr uint32_t kIrqError      = 1u << 2;
constexpr uint32_t kIrqRawEnd     = 1u << 3;
constexpr uint32_t kIrqMask       = 0xF;

// Capture bound: a capture's pending bit lands at most this many cycles
// after the edge of its transfer
constexpr unsigned kCaptureCycles = 4;

const char* pgm_result_name(PgmResult r);
std::string error_names(uint32_t bits);  // "NO_SUPPLY|CRC", "none" for 0

// =============================================================================
// Repair value (cm_repair_t, 48 bits in a uint64_t)
// =============================================================================
// row_en 1:0, row[0] 15:2, row[1] 29:16, io_en 31:30, io_pos[0] 39:32,
// io_pos[1] 47:40
constexpr uint64_t kRepairMask = (uint64_t(1) << 48) - 1;

unsigned repair_row_en(uint64_t v);           // 2 bits
unsigned repair_io_en(uint64_t v);            // 2 bits
unsigned repair_row(uint64_t v, int i);       // 14 bits
unsigned repair_io(uint64_t v, int i);        // 8 bits
unsigned repair_mask(uint64_t v);             // record mask: row_en | io_en << 2
uint64_t make_repair(unsigned row_en, unsigned row0, unsigned row1, unsigned io_en, unsigned io0,
                     unsigned io1);
std::string repair_str(uint64_t v);

// =============================================================================
// Fuse table
// =============================================================================
struct MemCfg {
  bool present  = false;
  int  row_bits = 0;  // 1 to 14
  int  io_bits  = 0;  // 1 to 8
};

class Table {
 public:
  Table();                                      // every entry absent
  static Table chip();                          // cm_fuse_chip_pkg::CHIP_FUSE_TABLE
  static Table uniform(int row_bits, int io_bits);  // every entry present with these widths

  void set(int mem, int row_bits, int io_bits);  // present
  void clear(int mem);                           // absent
  const MemCfg& operator[](int mem) const { return cfg_[mem]; }
  bool present(int mem) const { return mem >= 0 && mem < kNumMems && cfg_[mem].present; }

  // Canonical form: enables kept, disabled fields and bits at or above R, I cleared
  uint64_t canonical(int mem, uint64_t value) const;
  // Record length in bits of a value (canonical or not, only the enables count)
  int record_len(int mem, uint64_t value) const;
  // Length of the longest record of the memory (all four spares)
  int max_record_len(int mem) const;

 private:
  std::array<MemCfg, kNumMems> cfg_;
};

// =============================================================================
// Bits, CRC and session encoding
// =============================================================================
// A fuse array or a session as one byte per fuse (0 or 1), bit 0 first
using Bits = std::vector<uint8_t>;

uint16_t crc_step(uint16_t crc, unsigned bit);
// CRC of the session at bits[pos..pos+len-1]: marker, length and records (void
// bit skipped), without the CRC field
uint16_t session_crc(const Bits& bits, size_t pos, int len);
// Same computation carried on over the CRC field; zero means the check passes
uint16_t session_check(const Bits& bits, size_t pos, int len);

struct Header {
  unsigned marker = 0;
  bool     void_bit = false;
  int      length = 0;
  bool all_ones_marker() const { return marker == 0xF; }
};
Header read_header(const Bits& bits, size_t pos);
void put_header(Bits& bits, size_t pos, const Header& h);
void put_field(Bits& bits, size_t pos, uint64_t value, int width);  // LSB first
uint64_t get_field(const Bits& bits, size_t pos, int width);

struct Record {
  int      mem   = 0;
  uint64_t value = 0;  // canonical
};

// One record, bit for bit
Bits encode_record(const Table& table, const Record& rec);
// Session length of a set of records (header, records, CRC)
int session_len(const Table& table, const std::vector<Record>& recs);
// Whole data session (void clear), records sorted by memory ID
Bits encode_session(const Table& table, std::vector<Record> recs);

// Filler length of a filler at S (section 7.3): the smallest value at least
// max(16, reach), where reach is B - S + 1, whose ones include every bit of
// length_ones (the length-field bits at S + 5 to S + 15 that read 1). Found by
// counting up; above kMaxLen when no 11-bit value qualifies.
int filler_length(int reach, unsigned length_ones);

// Record pass over a session at bits[pos..pos+len-1] that passed its CRC
struct Decoded {
  bool                format_error = false;
  std::string         why;
  std::vector<Record> records;  // in bit order, up to the bad record
};
Decoded decode_session(const Table& table, const Bits& bits, size_t pos, int len);

// =============================================================================
// Fuse cells with faults (shared by the macro model and the PROGRAM model)
// =============================================================================
// Each fuse has a pulse need N: 1 normal, 2 or more weak (reads 1 at a normal
// read after its first pulse, 0 at a margin read until N pulses), 0 never
// programs. A stray fuse reads 1 from the start in both modes. A preloaded 1
// is a strongly programmed fuse.
class FuseCells {
 public:
  // ARRAY_BITS: a power of two, 64 to 2048
  explicit FuseCells(int array_bits = kChipArray);

  int size() const { return static_cast<int>(need_.size()); }
  int words() const { return size() / kWordW; }

  // Contents and faults
  void preload(int bit, bool value = true);
  void preload_bits(const Bits& bits, size_t at = 0);  // each 1 preloads a fuse
  void set_need(int bit, int pulses);                   // 0 never programs
  void set_dead(int bit) { set_need(bit, 0); }
  void set_weak(int bit, int pulses) { set_need(bit, pulses); }
  void set_stray(int bit, bool stray = true);
  // A pulse cut short by a reset that leaves the fuse weakly programmed: it
  // reads 1 at a normal read and 0 at a margin read until at least one more
  // pulse. Dead, stray and preloaded fuses are unchanged.
  void make_weak_programmed(int bit);
  int  need(int bit) const { return need_[bit]; }
  bool stray(int bit) const { return stray_[bit]; }

  // Reads and pulses
  bool    read(int bit, bool margin) const;
  uint8_t read_word(int word, bool margin) const;
  void    pulse(int bit);
  int     pulses(int bit) const { return pulses_[bit]; }
  long    total_pulses() const;

  // Whole array as read
  Bits normal_bits() const;
  Bits margin_bits() const;

  // Same reads in both modes, same pulse counts
  bool same_state(const FuseCells& other, std::string* why = nullptr) const;

 private:
  std::vector<uint8_t> need_;
  std::vector<uint8_t> stray_;
  std::vector<uint8_t> preset_;
  std::vector<int>     pulses_;
};

// =============================================================================
// Image
// =============================================================================
struct Entry {
  uint64_t value   = 0;
  bool     valid   = false;
  bool     dirty   = false;
  bool     pending = false;
};

using Image = std::array<Entry, kNumMems>;

// =============================================================================
// Distribution predictor
// =============================================================================
// Tracks every state the distributor may be in: pending bits and the held
// transfer. The moment at which the distributor takes the lowest pending entry
// is not visible, so each event is applied both before and after a possible
// take. A transfer must match the held transfer of at least one state.
//
// Timed use: each event carries the clock edge at which it happens, and
// advance() applies the edges in order. A capture or a distribute request may
// land at any edge of its window, a take at an edge is decided from the state
// before that edge, and a transfer is checked when its edge is applied.
class DistPredictor {
 public:
  struct Held {
    bool     valid = false;
    int      mem   = 0;
    uint64_t value = 0;
    bool operator<(const Held& o) const;
    bool operator==(const Held& o) const;
  };
  struct State {
    uint32_t pending = 0;
    Held     held;
    int      landed  = 0;  // timed events of the flight queue already landed
    bool operator<(const State& o) const;
    bool operator==(const State& o) const;
  };

  DistPredictor();

  void reset();                                  // nothing pending, held, in flight or received
  void set_value(int mem, uint64_t value);       // image entry changed, no pending change
  void capture(int mem, uint64_t value);         // entry changed and pending set
  void mark_pending(uint32_t mems);              // DISTRIBUTE, dist_req_i, load end
  void clear_pending(uint32_t mems);             // load start: pending cleared, held kept

  // Observed transfer; false with a message when no state allows it
  bool transfer(int mem, uint64_t value, std::string* why = nullptr);

  // Timed events
  // Capture that changed the entry at the transfer edge; its value and
  // pending bit land at an edge from edge to edge + window
  void timed_capture(int mem, uint64_t value, uint64_t edge, unsigned window = kCaptureCycles);
  // DISTRIBUTE or a request edge; every entry valid when it lands is marked
  void timed_request(uint64_t edge, unsigned window = kCaptureCycles);
  // Observed transfer at an edge, checked by advance()
  void timed_transfer(int mem, uint64_t value, uint64_t edge);
  // Load start at an edge: events in flight land, pending bits are cleared,
  // the held transfer stays, and the loaded image is pending
  void timed_load(uint64_t edge, const std::array<uint64_t, kNumMems>& values, uint32_t valid,
                  uint32_t pending);
  // Applies every edge up to this one; false with a message when an observed
  // transfer matched no state (the transfer is then ignored)
  bool advance(uint64_t edge, std::string* why = nullptr);
  uint64_t edge() const { return edge_; }
  size_t   in_flight() const { return flight_.size(); }
  bool     timed_idle() const { return flight_.empty() && sched_.empty(); }

  // Transfers that may come next
  std::vector<std::pair<int, uint64_t>> may_come_next() const;
  // Some state has nothing pending and nothing held
  bool may_be_idle() const;
  // Every state has nothing pending and nothing held
  bool must_be_idle() const;
  // More than the take latency has passed since the last event: the
  // distributor has taken the lowest pending entry when its register was empty
  void elapse();
  // The harness saw load_done_o or STATUS.PENDING low: keep only idle states
  bool settle_idle(std::string* why = nullptr);

  bool     pending_possible(int mem) const;
  uint32_t image_valid() const { return valid_; }
  uint64_t image_value(int mem) const { return value_[mem]; }

  // Last value received per memory since the last reset, and which memories
  // received anything
  uint64_t received(int mem) const { return received_[mem]; }
  uint32_t received_mask() const { return received_mask_; }
  // Receiver ends at the image's value for every valid entry
  bool receiver_current(std::string* why = nullptr) const;

  size_t states() const { return states_.size(); }

 private:
  struct Flight {
    bool     capture = false;
    int      mem     = 0;
    uint64_t value   = 0;
    uint64_t first   = 0;
    uint64_t last    = 0;
  };
  struct Sched {
    uint64_t edge     = 0;
    bool     load     = false;
    int      mem      = 0;
    uint64_t value    = 0;
    std::array<uint64_t, kNumMems> values{};
    uint32_t valid    = 0;
    uint32_t pending  = 0;
  };

  void close_takes();
  uint64_t value_of(const State& s, int mem) const;
  uint32_t valid_of(const State& s, int upto) const;
  State    land(State s, int upto) const;
  void     expand(const State& s, uint64_t edge, std::set<State>& out) const;
  bool     step(uint64_t edge, std::string* why);
  void     drop_landed();
  void     received_now(int mem, uint64_t value);

  std::set<State>                    states_;
  std::array<uint64_t, kNumMems>     value_{};
  uint32_t                           valid_ = 0;
  std::array<uint64_t, kNumMems>     received_{};
  uint32_t                           received_mask_ = 0;
  std::deque<Flight>                 flight_;
  std::deque<Sched>                  sched_;
  uint64_t                           edge_ = 0;
  bool                               takes_closed_ = false;
};

// =============================================================================
// Timing registers
// =============================================================================
struct Timing {
  unsigned t_read      = 4;    // T_READ, 8 bits
  unsigned t_pulse     = 640;  // T_PULSE, 16 bits
  unsigned t_setup     = 64;   // T_PGM 15:0
  unsigned t_hold      = 64;   // T_PGM 31:16
  unsigned pulse_limit = 3;    // T_LIMIT, 4 bits

  // Zero acts as 1
  unsigned read_cycles() const { return t_read ? t_read : 1; }
  unsigned pulse_cycles() const { return t_pulse ? t_pulse : 1; }
  unsigned limit() const { return pulse_limit ? pulse_limit : 1; }
};

// =============================================================================
// Load
// =============================================================================
// BLANK: a header of 16 zeros; ARRAY_END: P + 16 past the array; STRAY: a
// header whose marker is not all ones; FORMAT: a bad header or record
enum class LoadEnd : unsigned { BLANK = 0, ARRAY_END = 1, STRAY = 2, FORMAT = 3 };

struct LoadSession {
  int  pos = 0;
  int  len = 0;
  bool void_bit  = false;
  bool crc_ok    = false;
  int  records   = 0;
};

struct LoadResult {
  LoadEnd     end        = LoadEnd::BLANK;
  int         append     = 0;      // APPEND after the load
  bool        stray_end  = false;  // STATUS.STRAY_END
  bool        load_ok    = false;  // load_ok_o
  bool        format_lock = false; // STATUS.FORMAT_LOCK
  bool        discarded  = false;  // STATUS.DISCARDED (LOAD command only)
  uint32_t    errors     = 0;      // causes set by this load
  int         sessions   = 0;      // SESSIONS (unsaturated)
  int         records    = 0;      // RECORDS (unsaturated)
  uint32_t    pending    = 0;      // entries pending at the end of the read passes
  std::string why;                 // format error description
  std::vector<LoadSession> list;   // headers read as sessions
  long        words_read = 0;      // word reads in every pass, for the load time
  int         array_bits = kChipArray;
};

// Estimated cycles of the read passes: a header read costs its words at
// T_READ + 1 cycles each, and a pass over a data session about one cycle a bit
// plus one word read, or its words when reads are slower than the decoder
long load_cycle_estimate(const LoadResult& result, const Timing& timing);

// =============================================================================
// Program
// =============================================================================
// Where the sequence meets an abort or a supply loss. An action is a margin
// read strobe or a pulse of this sequence, counted from 0 in the order the
// macro sees them. The normal reads of the blank check are not actions. Each
// abort field gives the first point at which the ABORT is known, and the
// earliest of them counts.
struct ProgramStim {
  static constexpr int kNever = -2;
  // ABORT seen while pulse k is high (or in the gap after it, before any
  // later action); -1 is the same as abort_before_header = 0, kNever no abort
  int  abort_pulse = kNever;
  // ABORT seen before the first word operation of header h of this sequence
  // (0 the first header, filler or session), after the blank check that
  // placed it; kNever none. It has no effect when the sequence has already
  // ended (refused, nothing dirty, no fit) before reaching that header.
  int  abort_before_header = kNever;
  // ABORT seen after the session's last word is verified: no effect
  bool abort_after_last_word = false;
  // ABORT seen before action k starts, after action k - 1 started
  int  abort_before_action = kNever;
  // ABORT seen before word operation k (filler and session headers, then the
  // body, counted from 0) starts its first margin read
  int  abort_before_op = kNever;
  // ABORT seen just before pulse k would rise
  int  abort_before_pulse = kNever;
  // Supply-good low when checked before pulse k, and low from then on;
  // kNever keeps it high
  int  supply_fail_pulse = kNever;
  // Supply-good at the start of PROGRAM
  bool supply_ok = true;
};

enum class PgmStep : unsigned { NONE, FILLER_HEADER, SESSION_HEADER, SESSION_BODY, VOID_BIT };

struct PulseRec {
  int     bit   = 0;
  PgmStep step  = PgmStep::NONE;
  bool    retry = false;
};

// One macro action of a sequence: a margin read of a word or a pulse of a bit
struct ActionRec {
  bool    pulse = false;
  int     addr  = 0;     // bit address, of the word's first bit for a read
  PgmStep step  = PgmStep::NONE;
  int     op    = -1;    // header or body word operation, -1 for the void bit
};

struct Filler {
  int pos = 0;
  int len = 0;
  bool ok = false;
};

struct ProgramResult {
  PgmResult outcome   = PgmResult::NONE;  // STATUS.PGM_RESULT
  uint32_t  errors    = 0;                // causes set by this sequence
  bool      no_fit    = false;            // ended with NO_FIT
  bool      closed    = false;            // array closed by this sequence
  int       append    = 0;                // APPEND after the sequence
  int       start     = 0;                // S of the session (after fillers)
  int       length    = 0;                // L of the session (0 when nothing)
  int       last_len  = 0;                // LAST_LEN after the sequence
  int       sessions  = 0;                // SESSIONS increment
  int       records   = 0;                // RECORDS increment
  int       pulses    = 0;                // PULSES increment
  int       retries   = 0;                // RETRIES increment
  int       failed_bit = -1;              // fuse that did not program
  bool      voided    = false;            // void bit of the session or filler programmed
  bool      enabled   = false;            // program enable raised (a header was started)
  int       headers   = 0;                // headers started, fillers and session
  int       actions   = 0;                // margin reads and pulses
  int       abort_action = -1;            // action before which the ABORT took hold, -1 none
  uint32_t  cleared   = 0;                // dirty bits cleared
  // The stimulus meets a window in which the specification allows more than
  // one outcome; outcome holds the model's reading and ambiguity the other
  bool        ambiguous = false;
  std::string ambiguity;
  std::vector<Filler>   fillers;
  std::vector<PulseRec> pulse_log;        // every pulse in order
  std::vector<ActionRec> action_log;      // every margin read and pulse in order
  Bits      session;                      // encoded session (void clear)
  std::string note;
};

// =============================================================================
// Controller model
// =============================================================================
class FuseModel {
 public:
  explicit FuseModel(const Table& table = Table::chip(), int array_bits = kChipArray);

  // Reset: image, status, errors, counters and timing back to reset values.
  // The power-up load is then run by the caller with load().
  void reset();

  const Table& table() const { return table_; }
  int array_bits() const { return array_bits_; }

  // Capture (section 4.2); returns true when the entry changed
  bool capture(int mem, SigStatus status, uint64_t value);
  // IMAGE_HI write; false when it must end with PSLVERR (absent memory)
  bool image_write(int mem, uint64_t value);

  // Load of section 5.1 over the array as read with normal reads
  LoadResult load(const Bits& array, bool command = false);
  LoadResult load(const FuseCells& cells, bool command = false);

  // PROGRAM of section 7 over the cells (which it changes)
  ProgramResult program(FuseCells& cells, const ProgramStim& stim = ProgramStim());

  // DISTRIBUTE or a dist_req_i edge
  void distribute();

  // LOAD, PROGRAM or RAW_READ refused because a sequence ran: BUSY
  void busy();
  // RAW_READ of the word at RAW_ADDR (bits 7:0 word, bit 8 margin)
  uint8_t raw_read(const FuseCells& cells, uint32_t raw_addr);
  bool    raw_valid() const { return raw_valid_; }
  uint8_t raw_data() const { return raw_data_; }

  // Timed mode: the events that follow (captures, DISTRIBUTE, loads and
  // transfers) are given to the predictor as happening at this clock edge
  void set_edge(uint64_t edge) { timed_ = true; edge_ = edge; }
  bool timed() const { return timed_; }

  // load_done_o: set once after the read passes, when nothing is pending and
  // no transfer is held, then kept until the next load or reset. True when it
  // is high, or rises within the distributor's take latency.
  bool load_done() const { return load_done_; }
  // Not yet set, and the distributor may be idle, so it may rise now
  bool load_done_may_rise() const;
  // The harness saw load_done_o rise: the distributor must be able to be
  // idle; the predictor and the pending bits settle to idle
  bool observe_load_done(std::string* why = nullptr);
  // STATUS.PENDING seen low: the predictor settles to idle and no entry is
  // pending
  bool settle_idle(std::string* why = nullptr);
  // The read passes of the last load have ended (false after reset)
  bool passes_done() const { return passes_done_; }

  // Register view
  const Image& image() const { return image_; }
  const Entry& entry(int mem) const { return image_[mem]; }
  // Image window: the value bits of an entry that is not valid read as zero,
  // and every bit of an absent memory's entry
  uint32_t image_lo(int mem) const;  // value 31:0
  uint32_t image_hi(int mem) const;  // value 47:32 and VALID, DIRTY, PENDING
  uint32_t dirty_mask() const;
  uint32_t valid_mask() const;
  uint32_t pending_mask() const;

  uint32_t errors() const { return errors_; }
  void     clear_errors(uint32_t bits) { errors_ &= ~bits; }
  // A cause seen set against the order of the harness's own writes
  void     set_error_bits(uint32_t bits) { errors_ |= bits & kErrMask; }
  // IRQ_STATUS: set by the ends of sequences and by every error cause
  uint32_t irq_status() const { return irq_status_; }
  void     clear_irq(uint32_t bits) { irq_status_ &= ~bits; }
  void     set_irq_bits(uint32_t bits) { irq_status_ |= bits & kIrqMask; }
  int      append() const { return append_; }
  int      last_len() const { return last_len_; }
  bool     load_ok() const { return load_ok_; }
  bool     stray_end() const { return stray_end_; }
  bool     discarded() const { return discarded_; }
  bool     closed() const { return closed_; }
  bool     format_lock() const { return format_lock_; }
  // S of a header that failed since the last load and left P there, -1 none
  int      failed_header() const { return failed_header_; }
  PgmResult pgm_result() const { return pgm_result_; }

  // Counters, saturated as the registers
  unsigned sessions() const;      // COUNT 7:0
  unsigned records() const;       // COUNT 15:8
  unsigned unrepairable() const;  // COUNT 23:16
  unsigned pulses() const;        // PULSES 15:0
  unsigned retries() const;       // PULSES 31:16
  uint32_t count_reg() const;
  uint32_t pulses_reg() const;

  // Timing registers; reset() restores the reset values (the parameters)
  Timing&       timing() { return timing_; }
  const Timing& timing() const { return timing_; }
  void          set_reset_timing(const Timing& t) { reset_timing_ = t; timing_ = t; }

  // Distribution predictor, fed by captures, loads and DISTRIBUTE
  DistPredictor&       dist() { return dist_; }
  const DistPredictor& dist() const { return dist_; }
  // Observed transfer: checked by the predictor, pending cleared when the
  // current value went out
  bool transfer(int mem, uint64_t value, std::string* why = nullptr);

  // Session of the dirty entries as PROGRAM would build it
  std::vector<Record> dirty_records() const;
  int                 dirty_session_len() const;

 private:
  struct WordOp;
  void     raise(uint32_t errors);
  Table    table_;
  int      array_bits_;
  Image    image_{};
  Timing   timing_;
  Timing   reset_timing_;
  uint32_t errors_   = 0;
  int      append_   = 0;
  int      last_len_ = 0;
  bool     load_ok_  = false;
  bool     stray_end_ = false;
  bool     discarded_ = false;
  bool     closed_    = false;
  bool     format_lock_ = false;
  PgmResult pgm_result_ = PgmResult::NONE;
  int      failed_header_ = -1;
  bool     passes_done_ = false;
  bool     load_done_   = false;
  long     sessions_ = 0;
  long     records_  = 0;
  long     unrepairable_ = 0;
  long     pulses_   = 0;
  long     retries_  = 0;
  uint32_t irq_status_ = 0;
  bool     raw_valid_  = false;
  uint8_t  raw_data_   = 0;
  bool     timed_      = false;
  uint64_t edge_       = 0;
  DistPredictor dist_;
};

}  // namespace fuse
}  // namespace cm
