// =============================================================================
// cm_harness.h : clock, reset, bus models and monitors around the testbench
// =============================================================================

#pragma once

#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "cm_macro_model.h"
#include "cm_mem_cfg.h"
#include "cm_runner.h"

class VerilatedContext;
class Vcm_tb_top;

namespace cm {

// =============================================================================
// Register map
// =============================================================================
namespace reg {
constexpr uint32_t CTRL       = 0x000;
constexpr uint32_t CMD        = 0x004;
constexpr uint32_t MEM_EN     = 0x008;
constexpr uint32_t PAUSE_LEN  = 0x00C;
constexpr uint32_t STATUS     = 0x010;
constexpr uint32_t ERROR      = 0x014;
constexpr uint32_t IRQ_EN     = 0x018;
constexpr uint32_t IRQ_STATUS = 0x01C;
constexpr uint32_t RESULT0    = 0x020;
constexpr uint32_t RESULT1    = 0x024;
constexpr uint32_t SIG0       = 0x028;
constexpr uint32_t SIG1       = 0x02C;
constexpr uint32_t SPARE      = 0x030;
constexpr uint32_t FAIL_CNT   = 0x034;
constexpr uint32_t REC_CNT    = 0x038;
constexpr uint32_t PART_CNT   = 0x03C;
constexpr uint32_t GRP_CNT    = 0x040;
constexpr uint32_t ID         = 0x044;
constexpr uint32_t UCODE      = 0x100;

// CTRL
constexpr uint32_t CTRL_MODE      = 1u << 0;
constexpr uint32_t CTRL_ALG       = 1u << 1;
constexpr uint32_t CTRL_REPAIR_EN = 1u << 2;
constexpr uint32_t CTRL_SPARE_EN  = 1u << 3;
// CMD
constexpr uint32_t CMD_START = 1u << 0;
constexpr uint32_t CMD_ABORT = 1u << 1;
// STATUS
constexpr uint32_t ST_BUSY    = 1u << 0;
constexpr uint32_t ST_DONE    = 1u << 1;
constexpr uint32_t ST_GO      = 1u << 2;
constexpr uint32_t ST_ABORTED = 1u << 3;
inline unsigned st_cur_mem(uint32_t s) { return (s >> 4) & 0x1f; }
inline unsigned st_phase(uint32_t s) { return (s >> 12) & 0xf; }
// ERROR
constexpr uint32_t ERR_NO_END        = 1u << 0;
constexpr uint32_t ERR_EMPTY_ELEM    = 1u << 1;
constexpr uint32_t ERR_LONG_ELEM     = 1u << 2;
constexpr uint32_t ERR_PAUSE_IN_ELEM = 1u << 3;
constexpr uint32_t ERR_NO_MEMORY     = 1u << 4;
// IRQ_EN, IRQ_STATUS
constexpr uint32_t IRQ_DONE  = 1u << 0;
constexpr uint32_t IRQ_ERROR = 1u << 1;

constexpr uint32_t CTRL_RESET      = 0x0000'0004;
constexpr uint32_t PAUSE_LEN_RESET = 0x0000'0400;
constexpr uint32_t ID_VALUE        = 0x434D'0100;
}  // namespace reg

enum class Phase : unsigned {
  IDLE = 0, CHECK = 1, SELECT = 2, MAIN = 3, SPARE_A = 4, SPARE_B = 5,
  ANALYZE = 6, REPAIR = 7, VERIFY = 8, RELEASE = 9
};

enum class Result : unsigned { UNTESTED = 0, PASS = 1, REPAIRED = 2, FAIL = 3 };

// Microcode words
inline uint32_t uc_end() { return 0; }
inline uint32_t uc_elem(bool down, bool fast_row, bool pause = false) {
  return 1u | (unsigned(down) << 2) | (unsigned(fast_row) << 3) | (unsigned(pause) << 4);
}
inline uint32_t uc_read(bool pol) { return 2u | (unsigned(pol) << 2); }
inline uint32_t uc_write(bool pol) { return 3u | (unsigned(pol) << 2); }
// March C- as a microcode program
std::vector<uint32_t> march_c_program();

// =============================================================================
// Records
// =============================================================================
enum class Cmd : unsigned { IDLE = 0, READ = 1, WRITE = 2, REPAIR = 3 };

struct Sel {
  bool     test_en = false;
  unsigned mem_id  = 0;
  unsigned ovr     = 0;
  static Sel from_bits(unsigned b) { return Sel{(b >> 7) & 1u ? true : false, (b >> 2) & 31u, b & 3u}; }
  unsigned bits() const { return (unsigned(test_en) << 7) | (mem_id << 2) | ovr; }
};

// A non-idle request, as seen at the controller's bus output or at a collar
struct BusOp {
  uint64_t cycle = 0;
  int      where = -1;    // -1 controller output, else collar position
  Sel      sel;
  Cmd      cmd  = Cmd::IDLE;
  uint32_t addr = 0;
  Word     data{};
};

// One macro access as the model performed it
struct MacroAccess {
  uint64_t cycle = 0;
  unsigned mem   = 0;
  bool     write = false;
  bool     test  = false;   // collar in test mode by the port check's collar model
  uint32_t addr  = 0;
  Word     data{};          // write data, or the read data returned
  Repair   repair;
};

struct ApbResult {
  bool     done          = false;
  bool     write         = false;
  uint32_t addr          = 0;
  uint32_t wdata         = 0;
  unsigned strb          = 0xf;
  uint32_t rdata         = 0;
  bool     err           = false;
  unsigned access_cycles = 0;
  uint64_t setup_cycle   = 0;
  uint64_t end_cycle     = 0;   // cycle that ends with the completing edge
  bool     dropped       = false;
  uint64_t drop_cycle    = 0;   // cycle in which the master left it
};

struct ExpBeat {
  uint64_t cycle = 0;
  unsigned data  = 0;
  bool     first = false;
  bool     last  = false;
};

struct SigTransfer {
  uint64_t cycle = 0;
  uint64_t value = 0;   // cm_signature_t, 55 bits
};

// Handshake outputs in one evaluation, with done, go and irq
struct PortSnapshot {
  bool pready     = false;
  bool fuse_ready = false;
  bool sig_valid  = false;
  bool exp_valid  = false;
  bool done       = false;
  bool go         = false;
  bool irq        = false;

  // Names of the handshake outputs that differ from another snapshot
  std::string handshake_changes(const PortSnapshot& other) const;
};

using PinFall = cm::PinFallOf<PortSnapshot>;

struct FuseTxn {
  unsigned mem = 0;
  Repair   repair;
  bool     done = false;
  uint64_t accept_cycle = 0;
};

// =============================================================================
// Harness
// =============================================================================
class Harness : public HarnessBase {
 public:
  Harness(unsigned table_sel, const std::string& test, uint64_t seed, uint64_t cycle_limit,
          int argc, char** argv);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  // Tables and macros
  unsigned table_sel() const { return table_sel_; }
  const MemTable& table() const;
  const std::vector<StageKind>& stage_after() const;
  const MemCfg& mem(unsigned id) const { return table()[id]; }
  std::vector<unsigned> present() const;
  MacroModel& macro(unsigned id);
  // New array contents and no faults; call while the memory is not in use
  void reseed_macro(unsigned id, uint64_t seed);
  uint64_t macro_seed(unsigned id) const { return macro_seed_.at(id); }
  Rng& rng() { return rng_; }
  uint64_t seed() const { return seed_; }

  // Clock
  void cycle(unsigned n = 1);
  bool wait_until(const std::function<bool()>& cond, uint64_t max_cycles);
  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }

  // Resets; a change takes effect between edges, in the low phase of the
  // next cycle, or in its high phase after the rising edge when high_phase
  void set_rst(bool rst_n, bool high_phase = false);
  void set_collar_rst(unsigned id, bool rst_n, bool high_phase = false);
  void reset(unsigned low_cycles = 4);              // controller and every collar
  bool rst_in() const { return rst_in_; }
  // Controller, by the synchronizer model: from the 2nd rising edge after the
  // input falls to the 2nd after it rises; the handshake outputs are low only here
  bool internal_reset() const { return !rst_s2_; }
  // Drops the reset input in the low phase of the first cycle in which cond
  // holds, after the other inputs of that cycle are applied; it stays low
  // until set high again. pin_fall() keeps the outputs around the fall.
  void rst_low_when(std::function<bool(Harness&)> cond);
  const PinFall& pin_fall() const { return pin_fall_; }
  PortSnapshot snapshot() const;

  // APB
  unsigned apb_post(bool write, uint32_t addr, uint32_t data = 0, unsigned strb = 0xf);
  const ApbResult& apb_result(unsigned id) const { return apb_txn_.at(id); }
  bool apb_idle() const;
  bool apb_in_setup() const { return apb_state_ == ApbState::SETUP; }
  bool apb_in_access() const { return apb_state_ == ApbState::ACCESS; }
  int apb_current() const { return apb_cur_; }
  void apb_cancel();                                // drop the transfer in progress
  ApbResult apb_read(uint32_t addr);
  ApbResult apb_write(uint32_t addr, uint32_t data, unsigned strb = 0xf);
  uint32_t rd(uint32_t addr);                       // read, check no PSLVERR
  void wr(uint32_t addr, uint32_t data);            // write, check no PSLVERR
  void apb_gap(unsigned lo, unsigned hi) { gap_lo_ = lo; gap_hi_ = hi; }
  unsigned apb_bad_waits() const { return apb_bad_waits_; }
  // Master reset with the controller: a fall of rst_ni drops the transfer in
  // progress and the queue before the next edge, and nothing starts while the
  // input is low
  void apb_reset_with_controller(bool on) { apb_with_rst_ = on; }

  // Pins
  void set_start_pin(bool v) { start_pin_ = v; }
  bool done_pin() const;
  bool go_pin() const;
  bool irq() const;

  // Fuse port
  unsigned fuse_post(unsigned mem, const Repair& r);
  const FuseTxn& fuse_txn(unsigned id) const { return fuse_txn_.at(id); }
  bool fuse_idle() const;
  bool fuse_ready() const;
  void fuse_cancel();

  // Functional ports; drive for the next cycle only
  void func_drive(unsigned id, bool we, uint32_t addr, const Word& data);
  Word func_read(unsigned id, uint32_t addr);       // blocking, checks the returned data
  void func_write(unsigned id, uint32_t addr, const Word& data);
  Word func_rdata(unsigned id) const;
  // Random functional reads and writes on the memories of mask, percent of cycles
  void func_traffic(unsigned percent, uint32_t mask) { traffic_pct_ = percent; traffic_mask_ = mask; }
  // Expected functional repair register of a collar, by the collar model
  const Repair& collar_func_repair(unsigned id) const { return collar_.at(id).func; }

  // Signature and export stream sinks
  void sink_ready(unsigned sig_percent, unsigned exp_percent);
  unsigned sig_valid_cycles() const { return sig_valid_cycles_; }
  unsigned exp_valid_cycles() const { return exp_valid_cycles_; }
  unsigned sig_transfers() const { return sig_transfers_; }
  unsigned exp_transfers() const { return exp_transfers_; }
  const std::vector<ExpBeat>& exp_beats() const { return exp_beats_; }
  const std::vector<SigTransfer>& sig_log() const { return sig_log_; }
  // Valid falling without a transfer, and payload changing while valid waits,
  // outside the controller reset
  unsigned sig_withdrawals() const { return sig_withdrawals_; }
  unsigned exp_withdrawals() const { return exp_withdrawals_; }
  unsigned sig_payload_changes() const { return sig_changes_; }
  unsigned exp_payload_changes() const { return exp_changes_; }

  // Bus and macro monitors
  const std::vector<BusOp>& bus_log() const { return bus_log_; }
  const std::vector<BusOp>& collar_log() const { return collar_log_; }
  const std::vector<MacroAccess>& macro_log() const { return macro_log_; }
  void clear_logs();
  Sel bus_sel() const;
  uint64_t sel_checks() const { return sel_checks_; }
  uint64_t port_checks() const { return port_checks_; }
  uint64_t return_checks() const { return return_checks_; }
  uint64_t field_checks() const { return field_checks_; }   // request fields, idle selection
  unsigned done_rises() const { return done_rises_; }
  unsigned test_selects() const { return test_selects_; }   // controller test_en rising edges
  // Called in every cycle before the rising edge, with the outputs of that cycle
  std::function<void(Harness&)> on_sample;

  // Run helpers
  void configure(uint32_t ctrl, uint32_t mem_en, uint32_t pause = reg::PAUSE_LEN_RESET);
  void load_ucode(const std::vector<uint32_t>& words);   // the rest of the store is END
  void start_apb();
  bool wait_done(uint64_t max_cycles);                   // polls the done pin
  uint32_t status() { return rd(reg::STATUS); }
  Result result(unsigned id);
  uint64_t run_cycles_bound() const;                     // generous bound of a fault-free run
  uint64_t run_cycles_bound(uint32_t mem_en) const;
  // START by APB; returns the cycle in which the write completed
  uint64_t start_measured();
  // Waits for done to fall (if high) and rise again; returns the first cycle
  // with done high, or 0 when the bound ran out
  uint64_t wait_run_end(uint64_t max_cycles);
  // Posts a transfer whose completing edge ends cycle end_cycle (one wait
  // state, so its setup cycle is end_cycle - 2); runs up to that setup cycle
  unsigned apb_post_ending_at(uint64_t end_cycle, bool write, uint32_t addr, uint32_t data = 0,
                              unsigned strb = 0xf);
  void wait_apb(unsigned id);
  // Backdoor load of a diagnosis counter (0 FAIL_CNT, 1 REC_CNT, 2 PART_CNT,
  // 3 GRP_CNT) before the next rising edge; returns after that edge
  void deposit_counter(unsigned index, uint32_t value);

  // DPI entries
  void dpi_table_entry(unsigned table_sel, unsigned index, const MemCfg& e, unsigned stage);
  void dpi_macro_init(unsigned id, const MemCfg& e);
  void dpi_macro_cycle(unsigned id, bool ce, bool we, uint32_t addr, const Word& wdata,
                       uint64_t repair, unsigned mon_sel, unsigned mon_cmd, uint32_t mon_addr,
                       const Word& mon_data, bool mon_rst_n, bool mon_func_ce,
                       bool mon_func_we, uint32_t mon_func_addr, const Word& mon_func_wdata,
                       Word& rdata);

  Vcm_tb_top* top() { return top_.get(); }

 private:
  struct CollarModel {
    bool     s1 = false;
    bool     s2 = false;
    Repair   func;
    unsigned pending_sel = 0;
  };
  struct PendingRet {
    uint64_t cycle;
    Word     data;
  };
  struct FuncDrive {
    bool     active = false;
    bool     we = false;
    uint32_t addr = 0;
    Word     data{};
  };

  void low_phase();
  void sample_phase();
  void rising_edge();
  void high_phase();
  void falling_edge();
  void eval();
  void check_sel_stable(const char* where);
  void capture_sel();
  void apb_drive();
  void apb_sample();
  void apb_master_reset();
  void check_sim_errors();
  void drop_pending_returns();
  void fall_between_edges();
  void on_pin_fall();

  unsigned table_sel_;
  std::string test_;
  uint64_t seed_;
  uint64_t cycle_limit_;
  Rng rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vcm_tb_top> top_;
  std::vector<std::unique_ptr<MacroModel>> macros_;
  std::vector<uint64_t> macro_seed_;
  std::vector<CollarModel> collar_;
  bool checks_on_ = false;

  // Reset
  bool rst_in_ = false;
  bool rst_s1_ = false;
  bool rst_s2_ = false;
  int pending_rst_ = -1;
  bool pending_rst_high_ = false;
  uint32_t collar_rst_ = 0;
  std::vector<int> pending_collar_rst_;
  std::vector<bool> pending_collar_rst_high_;
  std::function<bool(Harness&)> fall_cond_;
  PinFall pin_fall_;

  // Table check
  unsigned table_entries_seen_ = 0;
  unsigned macro_inits_seen_ = 0;

  // APB
  enum class ApbState { IDLE, SETUP, ACCESS };
  ApbState apb_state_ = ApbState::IDLE;
  std::deque<unsigned> apb_queue_;
  std::vector<ApbResult> apb_txn_;
  int apb_cur_ = -1;
  unsigned apb_gap_left_ = 0;
  unsigned gap_lo_ = 0;
  unsigned gap_hi_ = 3;
  bool apb_reset_seen_ = false;
  unsigned apb_prot_ = 0;
  uint32_t apb_noise_ = 0;
  unsigned apb_bad_waits_ = 0;
  bool apb_with_rst_ = false;

  // Pins, fuse, functional ports, sinks
  bool start_pin_ = false;
  std::deque<unsigned> fuse_queue_;
  std::vector<FuseTxn> fuse_txn_;
  std::vector<FuncDrive> func_;
  unsigned sig_ready_pct_ = 100;
  unsigned exp_ready_pct_ = 100;
  unsigned sig_valid_cycles_ = 0;
  unsigned exp_valid_cycles_ = 0;
  unsigned sig_transfers_ = 0;
  unsigned exp_transfers_ = 0;
  std::vector<ExpBeat> exp_beats_;
  std::vector<SigTransfer> sig_log_;
  bool sig_waiting_ = false;
  bool exp_waiting_ = false;
  uint64_t sig_waiting_value_ = 0;
  unsigned exp_waiting_value_ = 0;
  unsigned sig_withdrawals_ = 0;
  unsigned exp_withdrawals_ = 0;
  unsigned sig_changes_ = 0;
  unsigned exp_changes_ = 0;

  // Monitors
  std::vector<BusOp> bus_log_;
  std::vector<BusOp> collar_log_;
  std::vector<MacroAccess> macro_log_;
  std::vector<PendingRet> pending_ret_;
  uint64_t ret_dontcare_until_ = 0;
  unsigned sel_seen_ = 0;
  std::vector<uint8_t> seg_sel_seen_;
  std::vector<uint8_t> seg_cmd_seen_;
  uint64_t sel_checks_ = 0;
  uint64_t port_checks_ = 0;
  uint64_t return_checks_ = 0;
  unsigned port_errors_ = 0;
  unsigned done_rises_ = 0;
  unsigned done_sel_errors_ = 0;
  unsigned test_selects_ = 0;
  bool done_seen_ = false;
  bool test_en_seen_ = false;
  unsigned traffic_pct_ = 0;
  uint32_t traffic_mask_ = 0;

  // Bus fields and the selection outside a run
  unsigned prev_sel_ = 0;
  uint64_t fuse_sel_at_ = ~uint64_t{0};
  unsigned fuse_sel_mem_ = 0;
  unsigned field_errors_ = 0;
  uint64_t field_checks_ = 0;
  std::vector<std::vector<Word>> expected_words_;
  void check_bus_fields();
};

// The harness of the test in progress; the DPI entries go to it
Harness* current_harness();

// =============================================================================
// Test registry
// =============================================================================
struct TestInfo {
  std::string name;
  unsigned table_mask;          // bit 0 test table, bit 1 chip table
  uint64_t cycle_limit;
  std::function<void(Harness&)> body;
};

std::vector<TestInfo>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, unsigned table_mask, uint64_t cycle_limit,
                std::function<void(Harness&)> body) {
    test_registry().push_back(TestInfo{name, table_mask, cycle_limit, std::move(body)});
  }
};

constexpr unsigned kTestTable = 1;
constexpr unsigned kChipTable = 2;
constexpr unsigned kBothTables = 3;

#define CM_TEST_CAT2(a, b) a##b
#define CM_TEST_CAT(a, b) CM_TEST_CAT2(a, b)
// CM_TEST(name, tables, cycle limit) { body using h }
#define CM_TEST(name, tables, limit)                                                  \
  static void CM_TEST_CAT(test_body_, name)(::cm::Harness & h);                       \
  static ::cm::TestRegistrar CM_TEST_CAT(test_reg_, name)(#name, tables, limit,       \
                                                          CM_TEST_CAT(test_body_, name)); \
  static void CM_TEST_CAT(test_body_, name)(::cm::Harness & h)

}  // namespace cm
