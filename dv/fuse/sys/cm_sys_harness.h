// =============================================================================
// cm_sys_harness.h : clock, resets, ports and monitors of the system bench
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

#include "cm_fuse_macro.h"
#include "cm_fuse_model.h"
#include "cm_macro_model.h"
#include "cm_mem_cfg.h"
#include "cm_ref_model.h"
#include "cm_runner.h"

class VerilatedContext;
class Vcm_sys_tb_top;

namespace cm {
namespace sys {

// =============================================================================
// Register maps
// =============================================================================
namespace mreg {
constexpr uint32_t CTRL       = 0x000;
constexpr uint32_t CMD        = 0x004;
constexpr uint32_t MEM_EN     = 0x008;
constexpr uint32_t PAUSE_LEN  = 0x00C;
constexpr uint32_t STATUS     = 0x010;
constexpr uint32_t ERROR      = 0x014;
constexpr uint32_t RESULT0    = 0x020;
constexpr uint32_t RESULT1    = 0x024;
constexpr uint32_t SIG0       = 0x028;
constexpr uint32_t SIG1       = 0x02C;

constexpr uint32_t CTRL_REPAIR_EN = 1u << 2;
constexpr uint32_t CMD_START      = 1u << 0;
constexpr uint32_t ST_BUSY        = 1u << 0;
constexpr uint32_t ST_DONE        = 1u << 1;
constexpr uint32_t ST_GO          = 1u << 2;
constexpr uint32_t CTRL_RESET     = 0x0000'0004;
}  // namespace mreg

namespace freg {
constexpr uint32_t ID         = 0x000;
constexpr uint32_t CMD        = 0x004;
constexpr uint32_t STATUS     = 0x008;
constexpr uint32_t ERROR      = 0x00C;
constexpr uint32_t IRQ_STATUS = 0x010;
constexpr uint32_t IRQ_ENABLE = 0x014;
constexpr uint32_t APPEND     = 0x018;
constexpr uint32_t LAST_LEN   = 0x01C;
constexpr uint32_t COUNT      = 0x020;
constexpr uint32_t PULSES     = 0x024;
constexpr uint32_t T_READ     = 0x028;
constexpr uint32_t T_PULSE    = 0x02C;
constexpr uint32_t T_PGM      = 0x030;
constexpr uint32_t T_LIMIT    = 0x034;
constexpr uint32_t IMAGE      = 0x100;   // IMAGE_LO(m) at 0x100 + 8m, IMAGE_HI(m) 4 above

constexpr uint32_t CMD_LOAD       = 1u << 0;
constexpr uint32_t CMD_PROGRAM    = 1u << 1;
constexpr uint32_t CMD_DISTRIBUTE = 1u << 2;

inline unsigned st_seq(uint32_t s) { return s & 7u; }
constexpr uint32_t ST_LOAD_DONE   = 1u << 3;
constexpr uint32_t ST_LOAD_OK     = 1u << 4;
constexpr uint32_t ST_PENDING     = 1u << 5;
constexpr uint32_t ST_STRAY_END   = 1u << 6;
constexpr uint32_t ST_DISCARDED   = 1u << 7;
constexpr uint32_t ST_CLOSED      = 1u << 8;
inline unsigned st_pgm_result(uint32_t s) { return (s >> 9) & 7u; }
constexpr uint32_t ST_RAW_VALID   = 1u << 12;
constexpr uint32_t ST_FORMAT_LOCK = 1u << 13;

constexpr uint32_t HI_VALID   = 1u << 16;
constexpr uint32_t HI_DIRTY   = 1u << 17;
constexpr uint32_t HI_PENDING = 1u << 18;

constexpr uint32_t ID_VALUE = 0x434D'4601;
}  // namespace freg

// =============================================================================
// Records
// =============================================================================
enum class Port : unsigned { MBIST = 0, FUSE = 1 };

struct ApbResult {
  bool     done          = false;
  bool     write         = false;
  uint32_t addr          = 0;
  uint32_t wdata         = 0;
  unsigned strb          = 0xf;
  uint32_t rdata         = 0;
  bool     err           = false;
  unsigned access_cycles = 0;
  uint64_t end_cycle     = 0;
};

// Transfers on the two joined streams, in the cycle that ends with the edge
struct SigEvent {
  uint64_t cycle  = 0;
  unsigned mem    = 0;
  unsigned status = 0;
  Repair   repair;
};

struct RepEvent {
  uint64_t cycle = 0;
  unsigned mem   = 0;
  Repair   repair;
};

// A REPAIR command taken by a collar, and a functional access at a macro
struct RepairCmd {
  uint64_t cycle = 0;
  unsigned mem   = 0;
  Repair   repair;
};

struct FuncAccess {
  uint64_t cycle = 0;
  unsigned mem   = 0;
  bool     write = false;
  uint32_t addr  = 0;
  Word     data{};
};

// Handshake outputs of both blocks and the fuse macro's strobe, pulse and
// enable in one evaluation
struct PortSnapshot {
  bool mbist_pready = false;
  bool fuse_ready   = false;   // MBIST fuse port ready
  bool sig_valid    = false;
  bool exp_valid    = false;
  bool fuse_pready  = false;
  bool fuse_irq     = false;
  bool sig_ready    = false;
  bool rep_valid    = false;
  bool load_done    = false;
  bool load_ok      = false;
  bool read         = false;
  bool pulse        = false;
  bool pgm_en       = false;
  uint64_t sig      = 0;       // signature offered, 55 bits
  unsigned rep_mem  = 0;
  uint64_t rep      = 0;       // repair value offered, 48 bits

  // Handshake outputs that differ from another snapshot, by name
  std::string handshake_changes(const PortSnapshot& other) const;
};

using PinFall = cm::PinFallOf<PortSnapshot>;

using cm::Watchdog;

// Fuse table derived from an MBIST table, as the fuse specification states
fuse::Table derived_fuse_table(const MemTable& table);

// =============================================================================
// Harness
// =============================================================================
class Harness : public HarnessBase {
 public:
  Harness(const std::string& test, uint64_t seed, uint64_t cycle_limit, int argc, char** argv);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  // Tables and SRAM macros
  const MemTable& table() const { return test_table(); }
  const MemCfg& mem(unsigned id) const { return table()[id]; }
  std::vector<unsigned> present() const;
  uint32_t present_mask() const;
  const fuse::Table& fuse_table() const { return fuse_table_; }
  MacroModel& macro(unsigned id);
  // New array contents and no faults; the macro must not be in use
  void reseed_macro(unsigned id, uint64_t seed);
  Rng& rng() { return rng_; }
  uint64_t seed() const { return seed_; }

  // Clock
  void cycle(unsigned n = 1);
  bool wait_until(const std::function<bool()>& cond, uint64_t max_cycles);

  // Resets, applied in the next cycle
  void set_mbist_rst(bool rst_n) { mbist_rst_next_ = rst_n; }
  void set_fuse_rst(bool rst_n) { fuse_rst_next_ = rst_n; }
  void set_collar_rst(unsigned id, bool rst_n);
  // From the cycle with rst_ni low until the internal reset releases
  bool mbist_in_reset() const { return !mbist_rst_in_ || !mbist_s2_; }
  bool fuse_in_reset() const { return !fuse_rst_in_ || !fuse_s2_; }
  // From the 2nd rising edge after rst_ni falls to the 2nd after it rises;
  // the handshake outputs are low only here
  bool mbist_internal_reset() const { return !mbist_s2_; }
  bool fuse_internal_reset() const { return !fuse_s2_; }
  // Drops the block's rst_ni in the first cycle in which cond holds, after
  // the other inputs of that cycle are applied and before its rising edge;
  // it stays low until set high again
  void rst_low_when(Port block, std::function<bool(Harness&)> cond);
  const PinFall& pin_fall(Port block) const { return fall_[unsigned(block)]; }
  PortSnapshot snapshot() const;
  bool sig_valid() const;
  bool sig_ready() const;
  bool rep_valid() const;
  bool rep_ready() const;
  uint64_t sig_value() const;
  // Called in every cycle before the rising edge, with the outputs of that cycle
  std::function<void(Harness&)> on_sample;

  // APB masters, one transfer in flight on each
  ApbResult apb(Port port, bool write, uint32_t addr, uint32_t data = 0, unsigned strb = 0xf);
  uint32_t rd(Port port, uint32_t addr);
  void wr(Port port, uint32_t addr, uint32_t data);

  // Pins
  void set_start_pin(bool v) { start_pin_ = v; }
  void set_dist_req(bool v) { dist_req_ = v; }
  void set_supply_ok(bool v);
  bool done_pin() const;
  bool go_pin() const;
  bool load_done_pin() const;
  bool load_ok_pin() const;

  // Functional ports
  void func_drive(unsigned id, bool we, uint32_t addr, const Word& data);
  Word func_read(unsigned id, uint32_t addr);   // blocking, the port against the macro
  void func_write(unsigned id, uint32_t addr, const Word& data);

  // Monitors
  const std::vector<SigEvent>& sig_log() const { return sig_log_; }
  const std::vector<RepEvent>& rep_log() const { return rep_log_; }
  const std::vector<RepairCmd>& repair_log() const { return repair_log_; }
  unsigned exp_transfers() const { return exp_transfers_; }
  // First cycle in which a repair value waited for the MBIST fuse port
  uint64_t first_rep_wait_cycle() const { return first_rep_wait_; }
  // Functional repair register of a collar: the collar model, which the
  // macro's repair ports are held to in every functional cycle, and the
  // ports themselves as last seen in a functional cycle
  const Repair& collar_repair(unsigned id) const { return collar_.at(id).func; }
  const Repair& collar_port_repair(unsigned id) const { return collar_.at(id).port; }
  bool collar_port_seen(unsigned id) const { return collar_.at(id).port_seen; }

  // Fuse macro and fuse reference model. The model takes every observed
  // capture and transfer, a reset and load at each fuse reset, and a
  // distribute at each rise of dist_req_i.
  fuse::FuseMacro& fuse_macro() { return *fuse_macro_; }
  fuse::FuseModel& fuse_model() { return *fuse_model_; }
  const fuse::LoadResult& last_load() const { return last_load_; }
  uint64_t load_release_cycle() const { return load_release_; }
  // Timing registers as written; the macro is held to them
  void set_fuse_timing(const fuse::Timing& t);

  // Fuse macro rule violations so far become errors
  void check_fuse_macro();

  // DPI entries
  void dpi_table_entry(unsigned index, const MemCfg& e, unsigned stage);
  void dpi_macro_init(unsigned id, const MemCfg& e);
  void dpi_macro_cycle(unsigned id, bool ce, bool we, uint32_t addr, const Word& wdata,
                       uint64_t repair, unsigned mon_sel, unsigned mon_cmd, uint32_t mon_addr,
                       const Word& mon_data, bool mon_rst_n, bool mon_func_ce, bool mon_func_we,
                       uint32_t mon_func_addr, const Word& mon_func_wdata, Word& rdata);

 private:
  struct CollarModel {
    bool   s1 = false;
    bool   s2 = false;
    Repair func;
    Repair port;
    bool   port_seen = false;
  };
  struct FuncDrive {
    bool     active = false;
    bool     we     = false;
    uint32_t addr   = 0;
    Word     data{};
  };
  enum class ApbState { IDLE, SETUP, ACCESS };
  struct ApbMaster {
    ApbState  state = ApbState::IDLE;
    ApbResult txn;
    bool      busy = false;
    bool      reset_seen = false;
    unsigned  prot = 0;
    uint32_t  noise = 0;
  };

  void drive_phase();
  void sample_phase();
  void rising_edge();
  void eval();
  void apb_drive(Port port);
  void apb_sample(Port port);
  void check_sim_errors();
  void check_reset_outputs();
  void monitor_streams();
  void fuse_reset_events(bool old_pin, bool new_pin);
  void fall_between_edges(Port block);

  std::string test_;
  uint64_t seed_;
  uint64_t cycle_limit_;
  Rng rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vcm_sys_tb_top> top_;
  fuse::Table fuse_table_;
  std::vector<std::unique_ptr<MacroModel>> macros_;
  std::vector<CollarModel> collar_;
  std::vector<FuncDrive> func_;
  std::unique_ptr<fuse::FuseMacro> fuse_macro_;
  std::unique_ptr<fuse::FuseModel> fuse_model_;
  fuse::LoadResult last_load_;
  uint64_t load_release_ = 0;
  bool checks_on_ = false;

  // Resets and pins
  bool mbist_rst_in_ = false;
  bool mbist_rst_next_ = false;
  bool mbist_s1_ = false;
  bool mbist_s2_ = false;
  bool fuse_rst_in_ = false;
  bool fuse_rst_next_ = false;
  bool fuse_s1_ = false;
  bool fuse_s2_ = false;
  uint32_t collar_rst_ = 0;
  uint32_t collar_rst_next_ = 0;
  bool start_pin_ = false;
  bool dist_req_ = false;
  bool dist_req_q_ = false;
  bool supply_ok_ = true;
  std::function<bool(Harness&)> fall_cond_[2];
  PinFall fall_[2];

  // APB
  ApbMaster apb_[2];
  unsigned apb_errors_ = 0;

  // Stream monitors
  std::vector<SigEvent> sig_log_;
  std::vector<RepEvent> rep_log_;
  std::vector<RepairCmd> repair_log_;
  std::vector<FuncAccess> func_log_;
  unsigned exp_transfers_ = 0;
  bool sig_wait_ = false;
  uint64_t sig_wait_value_ = 0;
  bool rep_wait_ = false;
  uint64_t rep_wait_value_ = 0;
  uint64_t first_rep_wait_ = 0;
  unsigned stream_errors_ = 0;
  unsigned reset_errors_ = 0;
  unsigned port_errors_ = 0;

  // Table check
  unsigned table_entries_seen_ = 0;
  unsigned macro_inits_seen_ = 0;
};

Harness* current_harness();

// =============================================================================
// Test registry
// =============================================================================
struct TestInfo {
  std::string name;
  uint64_t cycle_limit;
  std::function<void(Harness&)> body;
};

std::vector<TestInfo>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, uint64_t cycle_limit, std::function<void(Harness&)> body) {
    test_registry().push_back(TestInfo{name, cycle_limit, std::move(body)});
  }
};

#define CM_SYS_CAT2(a, b) a##b
#define CM_SYS_CAT(a, b) CM_SYS_CAT2(a, b)
// CM_SYS_TEST(name, cycle limit) { body using h }
#define CM_SYS_TEST(name, limit)                                                     \
  static void CM_SYS_CAT(sys_body_, name)(::cm::sys::Harness & h);                   \
  static ::cm::sys::TestRegistrar CM_SYS_CAT(sys_reg_, name)(#name, limit,           \
                                                             CM_SYS_CAT(sys_body_, name)); \
  static void CM_SYS_CAT(sys_body_, name)(::cm::sys::Harness & h)

}  // namespace sys
}  // namespace cm
