// =============================================================================
// tests_sys.cpp : repairs from the MBIST run to the fuses and back
// =============================================================================

#include <array>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "cm_sys_harness.h"

namespace cm {
namespace sys {
namespace {

using Faults   = std::vector<std::pair<unsigned, Fault>>;
using Collars  = std::array<uint64_t, kNumMems>;
using FusedSet = std::vector<std::pair<unsigned, Repair>>;

// Pulse written over APB before each PROGRAM, in place of the chip's 640
constexpr unsigned kShortPulse = 8;

// =============================================================================
// Cells, configurations and repairs
// =============================================================================
CellRef at(const MemCfg& c, uint32_t lrow, uint32_t lcol, unsigned io) {
  return cell_of(c, c.laddr_of(lrow, lcol), io);
}

ref::RunCfg production(uint32_t mask) {
  ref::RunCfg c;
  c.analysis_mode = false;
  c.use_store     = false;
  c.repair_en     = true;
  c.spare_en      = false;
  c.mem_en        = mask;
  c.pause_len     = 0x400;
  return c;
}

uint32_t ctrl_bits(const ref::RunCfg& c) {
  return (c.analysis_mode ? 1u : 0u) | (c.use_store ? 2u : 0u) |
         (c.repair_en ? mreg::CTRL_REPAIR_EN : 0u) | (c.spare_en ? 8u : 0u);
}

uint32_t fault_mask(const Faults& f) {
  uint32_t m = 0;
  for (const auto& x : f) m |= 1u << x.first;
  return m;
}

Faults join(Faults a, const Faults& b) {
  a.insert(a.end(), b.begin(), b.end());
  return a;
}

uint64_t canon(const Harness& h, unsigned mem, const Repair& r) {
  return h.fuse_table().canonical(int(mem), r.pack());
}

std::string repair_text(uint64_t v) { return Repair::unpack(v).describe(); }

uint64_t macro_seed(const Harness& h, unsigned id, uint64_t tag) {
  return h.seed() * 0x9e3779b1ull + id * 7919ull + tag * 104729ull;
}

// =============================================================================
// MBIST predictions
// =============================================================================
// Fresh contents on every present memory, the faults on the bench's macros
// and on the model's, and the model's outcome from the collars' repairs
ref::RunOutcome predict(Harness& h, const ref::RunCfg& cfg, const Faults& faults, uint64_t tag) {
  std::vector<std::unique_ptr<MacroModel>> own(kNumMems);
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  for (unsigned id : h.present()) {
    const uint64_t s = macro_seed(h, id, tag);
    h.reseed_macro(id, s);
    own[id] = std::make_unique<MacroModel>(h.mem(id), s);
    if ((cfg.mem_en >> id) & 1u) macros[id] = own[id].get();
  }
  for (const auto& f : faults) {
    h.macro(f.first).add_fault(f.second);
    own[f.first]->add_fault(f.second);
  }
  std::array<Repair, kNumMems> func{};
  for (unsigned id : h.present()) func[id] = h.collar_repair(id);
  return ref::RefModel(h.table()).run(cfg, macros, &func);
}

// The model alone, for the repairs that an earlier insertion left in the fuses
ref::RunOutcome predict_alone(Harness& h, const ref::RunCfg& cfg, const Faults& faults,
                              uint64_t tag) {
  std::vector<std::unique_ptr<MacroModel>> own(kNumMems);
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  for (unsigned id : h.present()) {
    if (!((cfg.mem_en >> id) & 1u)) continue;
    own[id]    = std::make_unique<MacroModel>(h.mem(id), macro_seed(h, id, tag));
    macros[id] = own[id].get();
  }
  for (const auto& f : faults)
    if (own[f.first]) own[f.first]->add_fault(f.second);
  std::array<Repair, kNumMems> func{};
  return ref::RefModel(h.table()).run(cfg, macros, &func);
}

// Every memory with a fault must come out of the model repaired, or the test
// does not exercise what it claims
void expect_repaired(Harness& h, const ref::RunOutcome& o, const Faults& f, const char* what) {
  for (unsigned m = 0; m < kNumMems; ++m)
    if ((fault_mask(f) >> m) & 1u)
      h.check(o.mems[m].result == ref::Result::REPAIRED,
              "%s: test setup: the MBIST model leaves memory %u %s (%s)", what, m,
              ref::result_name(o.mems[m].result), o.mems[m].analysis.reason.c_str());
}

// Fuses programmed by an earlier insertion, encoded by the fuse model
void preload_session(Harness& h, const FusedSet& set) {
  std::vector<fuse::Record> recs;
  for (const auto& r : set) recs.push_back(fuse::Record{int(r.first), canon(h, r.first, r.second)});
  h.fuse_macro().cells().preload_bits(fuse::encode_session(h.fuse_table(), recs), 0);
}

// =============================================================================
// MBIST run
// =============================================================================
struct Run {
  ref::RunCfg     cfg;
  ref::RunOutcome exp;
  size_t          sig0  = 0;
  size_t          cmd0  = 0;
  size_t          rep0  = 0;
  unsigned        exp0  = 0;
  uint64_t        start = 0;
  uint64_t        end   = 0;
};

// The model lets every macro idle for the retention time before its test
Run prepare_run(Harness& h, const ref::RunCfg& cfg, const Faults& faults, uint64_t tag) {
  Run r;
  r.cfg = cfg;
  r.exp = predict(h, cfg, faults, tag);
  h.cycle(unsigned(ref::RunHooks().pre_idle) + 8);
  return r;
}

// By the production pin with the reset configuration, or by APB
void start_run(Harness& h, Run& r, bool pin) {
  if (pin) {
    h.expect_eq(h.rd(Port::MBIST, mreg::CTRL), ctrl_bits(r.cfg), "CTRL before a pin start");
    h.expect_eq(h.rd(Port::MBIST, mreg::MEM_EN), r.cfg.mem_en, "MEM_EN before a pin start");
  } else {
    h.wr(Port::MBIST, mreg::CTRL, ctrl_bits(r.cfg));
    h.wr(Port::MBIST, mreg::MEM_EN, r.cfg.mem_en);
  }
  r.sig0  = h.sig_log().size();
  r.cmd0  = h.repair_log().size();
  r.rep0  = h.rep_log().size();
  r.exp0  = h.exp_transfers();
  r.start = h.now();
  if (pin) {
    h.set_start_pin(true);
    h.cycle(4);
    h.set_start_pin(false);
  } else {
    h.wr(Port::MBIST, mreg::CMD, mreg::CMD_START);
  }
}

uint64_t run_bound(const Harness& h, const ref::RunCfg& cfg) {
  uint64_t n = 4096;
  for (unsigned id : h.present())
    if ((cfg.mem_en >> id) & 1u) {
      const MemCfg& c = h.mem(id);
      n += 4ull * c.backgrounds() * (10ull * c.words() + 64) + 1024;
    }
  return n;
}

// Results, go, signatures and repair loads of the run against the model
void finish_run(Harness& h, Run& r, const char* what) {
  h.check(h.wait_until([&] { return !h.done_pin(); }, 32), "%s: done did not fall at the start",
          what);
  if (!h.check(h.wait_until([&] { return h.done_pin(); }, run_bound(h, r.cfg)),
               "%s: run did not end", what))
    return;
  r.end = h.now();
  h.note("%s: run from %llu to %llu, %zu signatures", what, (unsigned long long)r.start,
         (unsigned long long)r.end, h.sig_log().size() - r.sig0);

  h.expect_eq(h.rd(Port::MBIST, mreg::RESULT0), r.exp.result_reg(0), "RESULT0");
  h.expect_eq(h.rd(Port::MBIST, mreg::RESULT1), r.exp.result_reg(1), "RESULT1");
  h.check(h.go_pin() == r.exp.go, "%s: go %d, model %d", what, int(h.go_pin()), int(r.exp.go));
  const uint32_t st = h.rd(Port::MBIST, mreg::STATUS);
  h.check((st & (mreg::ST_BUSY | mreg::ST_DONE | mreg::ST_GO)) ==
              (mreg::ST_DONE | (r.exp.go ? mreg::ST_GO : 0u)),
          "%s: MBIST STATUS 0x%08x", what, st);

  // Signatures, in memory order
  std::vector<SigEvent> seen;
  for (size_t i = r.sig0; i < h.sig_log().size(); ++i)
    if (h.sig_log()[i].cycle < r.end) seen.push_back(h.sig_log()[i]);
  std::vector<unsigned> want;
  for (unsigned m = 0; m < kNumMems; ++m)
    if (r.exp.mems[m].sig_offered) want.push_back(m);
  h.check(seen.size() == want.size(), "%s: %zu signatures taken, model offers %zu", what,
          seen.size(), want.size());
  for (size_t i = 0; i < seen.size() && i < want.size(); ++i) {
    const ref::MemRun& e = r.exp.mems[want[i]];
    h.check(seen[i].mem == want[i] && seen[i].status == unsigned(e.sig_status) &&
                seen[i].repair == e.sig_repair,
            "%s: signature %zu: memory %u status %u %s, model memory %u status %u %s", what, i,
            seen[i].mem, seen[i].status, seen[i].repair.describe().c_str(), want[i],
            unsigned(e.sig_status), e.sig_repair.describe().c_str());
  }

  // Repair loads into the collars during the run
  for (unsigned m : h.present()) {
    const RepairCmd* last = nullptr;
    for (size_t i = r.cmd0; i < h.repair_log().size(); ++i)
      if (h.repair_log()[i].mem == m && h.repair_log()[i].cycle < r.end) last = &h.repair_log()[i];
    const ref::MemRun& e = r.exp.mems[m];
    if (e.repair_loaded)
      h.check(last && last->repair == e.repair, "%s: memory %u loaded %s, model %s", what, m,
              last ? last->repair.describe().c_str() : "nothing", e.repair.describe().c_str());
    else
      h.check(!last, "%s: memory %u loaded %s, model loads nothing", what, m,
              last ? last->repair.describe().c_str() : "");
  }

  h.check(h.exp_transfers() == r.exp0, "%s: %u export transfers in a production run", what,
          h.exp_transfers() - r.exp0);
}

// =============================================================================
// Fuse controller checks
// =============================================================================
// Waits until nothing is pending and no transfer is held, then for the last
// REPAIR to reach its collar; the fuse model must agree that the
// distribution is over
void settle(Harness& h, const char* what) {
  bool idle = false;
  for (unsigned i = 0; i < 2000 && !idle; ++i) {
    const uint32_t st = h.rd(Port::FUSE, freg::STATUS);
    idle = !(st & freg::ST_PENDING) && freg::st_seq(st) == 0;
    if (!idle) h.cycle(16);
  }
  h.check(idle, "%s: the distribution did not end", what);
  h.cycle(8);
  h.note("%s: distribution over, %zu repair values sent so far", what, h.rep_log().size());
  std::string why;
  const bool idle_model = h.fuse_model().dist().settle_idle(&why);
  h.check(idle_model, "%s: fuse model: %s", what, why.c_str());
  const bool current = h.fuse_model().dist().receiver_current(&why);
  h.check(current, "%s: fuse model: %s", what, why.c_str());
}

// Registers and pins against the fuse model, with the distribution settled
void check_fuse_status(Harness& h, const char* what) {
  const fuse::FuseModel& f = h.fuse_model();
  const uint32_t want = freg::ST_LOAD_DONE | (f.load_ok() ? freg::ST_LOAD_OK : 0u) |
                        (f.stray_end() ? freg::ST_STRAY_END : 0u) |
                        (f.discarded() ? freg::ST_DISCARDED : 0u) |
                        (f.closed() ? freg::ST_CLOSED : 0u) | (unsigned(f.pgm_result()) << 9) |
                        (f.format_lock() ? freg::ST_FORMAT_LOCK : 0u);
  const uint32_t st = h.rd(Port::FUSE, freg::STATUS);
  h.check(st == want, "%s: fuse STATUS 0x%08x, model 0x%08x", what, st, want);
  h.check(h.rd(Port::FUSE, freg::ERROR) == f.errors(), "%s: fuse ERROR differs from %s", what,
          fuse::error_names(f.errors()).c_str());
  h.expect_eq(h.rd(Port::FUSE, freg::APPEND), uint32_t(f.append()), "APPEND");
  h.expect_eq(h.rd(Port::FUSE, freg::LAST_LEN), uint32_t(f.last_len()), "LAST_LEN");
  h.expect_eq(h.rd(Port::FUSE, freg::COUNT), f.count_reg(), "COUNT");
  h.expect_eq(h.rd(Port::FUSE, freg::PULSES), f.pulses_reg(), "PULSES");
  h.check(h.load_done_pin() && h.load_ok_pin() == f.load_ok(), "%s: load_done %d load_ok %d",
          what, int(h.load_done_pin()), int(h.load_ok_pin()));
  h.check_fuse_macro();
}

// Image window against the fuse model; with the distribution settled no
// entry may be pending
void check_image(Harness& h, bool settled, const char* what) {
  for (unsigned m = 0; m < kNumMems; ++m) {
    const uint32_t lo = h.rd(Port::FUSE, freg::IMAGE + 8 * m);
    const uint32_t hi = h.rd(Port::FUSE, freg::IMAGE + 8 * m + 4);
    const uint32_t want_lo = h.fuse_model().image_lo(int(m));
    const uint32_t want_hi = h.fuse_model().image_hi(int(m));
    h.check(lo == want_lo && (hi & ~freg::HI_PENDING) == (want_hi & ~freg::HI_PENDING),
            "%s: image entry %u reads 0x%04x_%08x, model 0x%04x_%08x", what, m, hi, lo, want_hi,
            want_lo);
    if (settled) h.check(!(hi & freg::HI_PENDING), "%s: image entry %u still pending", what, m);
  }
}

// Functional repair registers of the collars, by the collar model and by the
// macro's repair ports
void check_collars(Harness& h, const Collars& want, const char* what) {
  for (unsigned m : h.present()) {
    if (want[m]) h.note("%s: collar %u expects %s", what, m, repair_text(want[m]).c_str());
    h.check(h.collar_repair(m).pack() == want[m], "%s: collar %u holds %s, expected %s", what, m,
            h.collar_repair(m).describe().c_str(), repair_text(want[m]).c_str());
    h.check(h.collar_port_seen(m) && h.collar_port_repair(m).pack() == want[m],
            "%s: collar %u drives %s on its macro, expected %s", what, m,
            h.collar_port_repair(m).describe().c_str(), repair_text(want[m]).c_str());
  }
}

// The image's value for every valid entry, other values elsewhere
Collars image_or(Harness& h, Collars other) {
  for (unsigned m = 0; m < kNumMems; ++m)
    if (h.fuse_model().entry(int(m)).valid) other[m] = h.fuse_model().entry(int(m)).value;
  return other;
}

// An entry captured from the MBIST's signature: valid, dirty as given, and
// the canonical form of the model's repair
void check_entry(Harness& h, unsigned m, const Repair& r, bool dirty, const char* what) {
  const fuse::Entry& e = h.fuse_model().entry(int(m));
  h.check(e.valid && e.dirty == dirty && e.value == canon(h, m, r),
          "%s: fuse model entry %u valid %d dirty %d %s, expected dirty %d %s", what, m,
          int(e.valid), int(e.dirty), repair_text(e.value).c_str(), int(dirty),
          repair_text(canon(h, m, r)).c_str());
}

// =============================================================================
// Flows
// =============================================================================
// Every reset low, then released together; the load must end within its
// budget and give every valid entry to its collar
void power_up(Harness& h, const char* what) {
  h.set_mbist_rst(false);
  h.set_fuse_rst(false);
  for (unsigned id = 0; id < kNumMems; ++id) h.set_collar_rst(id, false);
  h.cycle(4);
  h.set_mbist_rst(true);
  h.set_fuse_rst(true);
  for (unsigned id = 0; id < kNumMems; ++id) h.set_collar_rst(id, true);
  h.cycle(1);
  const uint64_t internal = h.load_release_cycle() + 2;
  if (!h.check(h.wait_until([&] { return h.load_done_pin(); }, 2 * fuse::kLoadBudget),
               "%s: load_done did not rise", what))
    return;
  h.check(h.now() - internal <= fuse::kLoadBudget, "%s: load took %llu cycles", what,
          (unsigned long long)(h.now() - internal));
  settle(h, what);
  check_fuse_status(h, what);
  check_image(h, true, what);
  check_collars(h, image_or(h, Collars{}), what);
}

// PROGRAM with a short pulse: the fuses bit for bit, pulse counts included,
// and the registers against the fuse model
fuse::ProgramResult program(Harness& h, const char* what) {
  fuse::Timing t = h.fuse_model().timing();
  t.t_pulse      = kShortPulse;
  h.wr(Port::FUSE, freg::T_PULSE, kShortPulse);
  h.set_fuse_timing(t);
  h.expect_eq(h.rd(Port::FUSE, freg::T_PULSE), kShortPulse, "T_PULSE read back");

  fuse::FuseCells want = h.fuse_macro().cells();
  const fuse::ProgramResult pr = h.fuse_model().program(want);
  h.wr(Port::FUSE, freg::CMD, freg::CMD_PROGRAM);
  bool running = false;
  bool ended   = false;
  for (unsigned i = 0; i < 50'000 && !ended; ++i) {
    const unsigned seq = freg::st_seq(h.rd(Port::FUSE, freg::STATUS));
    running |= seq == 2;
    ended = seq == 0;
    if (!ended) h.cycle(8);
  }
  h.check(running && ended, "%s: program sequence seen %d, ended %d", what, int(running),
          int(ended));
  h.note("%s: PROGRAM %s, session at bit %d, %d bits, %d pulses", what,
         fuse::pgm_result_name(pr.outcome), pr.start, pr.length, pr.pulses);
  std::string why;
  const bool same = h.fuse_macro().cells().same_state(want, &why);
  h.check(same, "%s: fuses differ from the model: %s", what, why.c_str());
  check_fuse_status(h, what);
  check_image(h, true, what);
  return pr;
}

// Writes and reads at every stuck-at victim with the victim's bit against its
// stuck value. Through the repair the word reads back as written; without it
// the stuck bit shows.
void check_cells(Harness& h, const Faults& faults, bool repaired, const char* what) {
  for (const auto& f : faults) {
    const Fault& x = f.second;
    if (x.type != FaultType::SA0 && x.type != FaultType::SA1) continue;
    const MemCfg& c      = h.mem(f.first);
    const uint32_t laddr = c.laddr_of_phys(x.victim.prow, x.victim.pcol);
    const bool stuck     = x.type == FaultType::SA1;
    for (int k = 0; k < 2; ++k) {
      Word d = h.rng().word(c.width);
      set_bit(d, x.victim.bit, !stuck);
      h.func_write(f.first, laddr, d);
      h.cycle(1);
      const Word back = h.func_read(f.first, laddr);
      if (repaired)
        h.check(back == d, "%s: memory %u address 0x%x read %s, wrote %s", what, f.first, laddr,
                to_hex(back, c.width).c_str(), to_hex(d, c.width).c_str());
      else
        h.check(get_bit(back, x.victim.bit) == stuck,
                "%s: memory %u address 0x%x bit %u reads %d without its repair", what, f.first,
                laddr, x.victim.bit, int(get_bit(back, x.victim.bit)));
    }
  }
}

// =============================================================================
// Insertions
// =============================================================================
Faults first_faults(const Harness& h) {
  const MemCfg& c2  = h.mem(2);
  const MemCfg& c6  = h.mem(6);
  const MemCfg& c11 = h.mem(11);
  return {
      {2, Fault::stuck(at(c2, 37, 1, 5), 1)},
      // A row with three failing IOs, and an IO failing in three rows
      {6, Fault::stuck(at(c6, 100, 2, 3), 0)},
      {6, Fault::stuck(at(c6, 100, 2, 17), 1)},
      {6, Fault::stuck(at(c6, 100, 2, 40), 0)},
      {6, Fault::stuck(at(c6, 10, 0, 9), 1)},
      {6, Fault::stuck(at(c6, 20, 1, 9), 1)},
      {6, Fault::stuck(at(c6, 30, 3, 9), 0)},
      {11, Fault::stuck(at(c11, 5, 3, 100), 0)},
      {11, Fault::stuck(at(c11, 17, 6, 7), 1)},
  };
}

// New faults of a later insertion: a memory repaired for the first time and
// one whose repair changes
Faults second_faults(const Harness& h) {
  return {
      {0, Fault::stuck(at(h.mem(0), 200, 0, 6), 0)},
      {11, Fault::stuck(at(h.mem(11), 9, 0, 64), 1)},
  };
}

struct Insertion {
  Faults              faults;
  Run                 run;
  fuse::ProgramResult program;
  uint32_t            programmed = 0;   // memories in the session
};

// Faults, a production run, capture, PROGRAM, then a power-up of every block
// that must bring back the MBIST's repair into each collar
Insertion insertion(Harness& h, const Faults& faults, uint64_t tag, bool pin, const char* what) {
  Insertion ins;
  ins.faults = faults;
  ins.run    = prepare_run(h, production(h.present_mask()), faults, tag);
  expect_repaired(h, ins.run.exp, faults, what);
  const Collars before = image_or(h, Collars{});
  start_run(h, ins.run, pin);
  finish_run(h, ins.run, what);
  settle(h, what);

  // Each repair captured from the signature port; only a changed one is dirty
  for (unsigned m = 0; m < kNumMems; ++m) {
    const ref::MemRun& e = ins.run.exp.mems[m];
    if (e.result != ref::Result::REPAIRED) continue;
    const bool changed = canon(h, m, e.repair) != before[m];
    check_entry(h, m, e.repair, changed, what);
    if (changed) ins.programmed |= 1u << m;
  }
  check_image(h, true, what);
  check_collars(h, image_or(h, Collars{}), what);

  ins.program = program(h, what);
  h.check(ins.program.outcome == fuse::PgmResult::OK && ins.program.cleared == ins.programmed,
          "%s: fuse model PROGRAM %s, records of 0x%08x, expected 0x%08x", what,
          fuse::pgm_result_name(ins.program.outcome), ins.program.cleared, ins.programmed);
  return ins;
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================
// One insertion from blank fuses to the restore at the next power-up
CM_SYS_TEST(sys_insertion_restore, 4'000'000) {
  power_up(h, "blank power-up");
  h.check(h.last_load().end == fuse::LoadEnd::BLANK && h.last_load().append == 0,
          "blank power-up: fuse model load did not end at a blank bit 0");

  const Insertion ins = insertion(h, first_faults(h), 1, true, "first insertion");
  h.check(ins.program.start == 0, "first insertion: session at bit %d", ins.program.start);

  power_up(h, "power-up after the first insertion");
  h.check(h.last_load().sessions == 1 &&
              h.last_load().records == __builtin_popcount(ins.programmed),
          "power-up: fuse model read %d sessions and %d records", h.last_load().sessions,
          h.last_load().records);
  Collars want{};
  for (unsigned m = 0; m < kNumMems; ++m)
    if (ins.run.exp.mems[m].result == ref::Result::REPAIRED)
      want[m] = canon(h, m, ins.run.exp.mems[m].repair);
  check_collars(h, want, "restored MBIST repairs");
  check_cells(h, ins.faults, true, "through the restored spares");
}

// A second insertion appends a session; both come back at power-up, the later
// record of a memory replacing the earlier one
CM_SYS_TEST(sys_second_insertion, 8'000'000) {
  power_up(h, "blank power-up");
  const Insertion first = insertion(h, first_faults(h), 1, true, "first insertion");
  power_up(h, "power-up after the first insertion");

  const Faults all = join(first.faults, second_faults(h));
  const Insertion second = insertion(h, all, 2, false, "second insertion");
  h.check(second.programmed == fault_mask(second_faults(h)),
          "second insertion: session holds 0x%08x, expected the memories with new faults 0x%08x",
          second.programmed, fault_mask(second_faults(h)));
  h.check(second.program.start == first.program.start + first.program.length &&
              second.program.fillers.empty(),
          "second insertion: session at bit %d, first ended at %d", second.program.start,
          first.program.start + first.program.length);

  power_up(h, "power-up after the second insertion");
  h.check(h.last_load().sessions == 2 &&
              h.last_load().records == __builtin_popcount(first.programmed) +
                                           __builtin_popcount(second.programmed),
          "power-up: fuse model read %d sessions and %d records", h.last_load().sessions,
          h.last_load().records);

  // Session one, overwritten by session two where it has a record
  Collars want{};
  for (unsigned m = 0; m < kNumMems; ++m) {
    if ((first.programmed >> m) & 1u) want[m] = canon(h, m, first.run.exp.mems[m].repair);
    if ((second.programmed >> m) & 1u) want[m] = canon(h, m, second.run.exp.mems[m].repair);
  }
  check_collars(h, want, "both insertions restored");
  for (unsigned m = 0; m < kNumMems; ++m)
    if (second.run.exp.mems[m].result == ref::Result::REPAIRED)
      h.check(want[m] == canon(h, m, second.run.exp.mems[m].repair),
              "both insertions: memory %u restored %s, the last run repaired %s", m,
              repair_text(want[m]).c_str(),
              repair_text(canon(h, m, second.run.exp.mems[m].repair)).c_str());
  check_cells(h, all, true, "through both insertions' spares");
}

// An MBIST run started during the power-up load: the distribution waits for
// the fuse port, captures go on meanwhile, and each collar ends at the newest
// repair of its memory
CM_SYS_TEST(sys_run_meets_waiting_distribution, 2'000'000) {
  const MemCfg& c0  = h.mem(0);
  const MemCfg& c6  = h.mem(6);
  const MemCfg& c11 = h.mem(11);
  const Faults earlier = {{0, Fault::stuck(at(c0, 12, 0, 2), 1)},
                          {6, Fault::stuck(at(c6, 50, 1, 30), 0)}};
  const uint32_t fused_mask = fault_mask(earlier);
  const ref::RunOutcome fused = predict_alone(h, production(fused_mask), earlier, 10);
  expect_repaired(h, fused, earlier, "earlier insertion");
  preload_session(h, {{0, fused.mems[0].repair}, {6, fused.mems[6].repair}});

  const Faults faults = join(earlier, {{0, Fault::stuck(at(c0, 99, 0, 5), 0)},
                                       {11, Fault::stuck(at(c11, 9, 4, 77), 1)}});
  const uint32_t mask = fault_mask(faults);

  // Contents and model while every reset is still low from power-on
  Run run = prepare_run(h, production(mask), faults, 11);
  expect_repaired(h, run.exp, faults, "this insertion");
  h.check(canon(h, 0, run.exp.mems[0].repair) != canon(h, 0, fused.mems[0].repair),
          "test setup: memory 0 keeps its fused repair");

  h.set_mbist_rst(true);
  h.set_fuse_rst(true);
  for (unsigned id = 0; id < kNumMems; ++id) h.set_collar_rst(id, true);
  h.cycle(3);
  start_run(h, run, false);
  h.check(!h.load_done_pin(), "test setup: the load ended before the run started");
  finish_run(h, run, "run during the load");

  // The fused values waited for the run, and signatures were taken meanwhile
  const uint64_t wait = h.first_rep_wait_cycle();
  h.check(wait > run.start && wait < run.end,
          "no repair value waited for the fuse port during the run (first wait %llu, run %llu "
          "to %llu)",
          (unsigned long long)wait, (unsigned long long)run.start, (unsigned long long)run.end);
  bool captured_while_waiting = false;
  for (size_t i = run.sig0; i < h.sig_log().size(); ++i)
    captured_while_waiting |= h.sig_log()[i].cycle > wait && h.sig_log()[i].cycle < run.end;
  h.check(captured_while_waiting, "no signature was taken while a repair value waited");
  for (size_t i = run.rep0; i < h.rep_log().size(); ++i)
    h.check(h.rep_log()[i].cycle >= run.end - 1, "repair value of memory %u sent during the run",
            h.rep_log()[i].mem);

  settle(h, "after the run");
  check_fuse_status(h, "after the run");
  check_image(h, true, "after the run");
  Collars want{};
  for (unsigned m = 0; m < kNumMems; ++m)
    if ((mask >> m) & 1u) {
      want[m] = canon(h, m, run.exp.mems[m].repair);
      const bool kept = ((fused_mask >> m) & 1u) && canon(h, m, fused.mems[m].repair) == want[m];
      check_entry(h, m, run.exp.mems[m].repair, !kept, "after the run");
    }
  check_collars(h, want, "newest repairs");
  check_collars(h, image_or(h, Collars{}), "collars against the image");
  check_cells(h, faults, true, "after the run");
}

// A collar reset after power-up loses its repair until the distribute request
CM_SYS_TEST(sys_collar_reset_distribute, 600'000) {
  const MemCfg& c2 = h.mem(2);
  const MemCfg& c6 = h.mem(6);
  const Faults faults = {{6, Fault::stuck(at(c6, 100, 2, 3), 0)},
                         {6, Fault::stuck(at(c6, 100, 2, 17), 1)},
                         {6, Fault::stuck(at(c6, 100, 2, 40), 0)},
                         {2, Fault::stuck(at(c2, 37, 1, 5), 1)}};
  const ref::RunOutcome fused = predict_alone(h, production(fault_mask(faults)), faults, 20);
  expect_repaired(h, fused, faults, "earlier insertion");
  const Repair r6     = fused.mems[6].repair;
  const uint32_t prow = c6.phys_row(100);
  h.check((r6.row_en[0] && r6.row[0] == prow) || (r6.row_en[1] && r6.row[1] == prow),
          "test setup: memory 6 repair %s has no spare row on row %u", r6.describe().c_str(),
          prow);
  preload_session(h, {{2, fused.mems[2].repair}, {6, r6}});
  for (const auto& f : faults) h.macro(f.first).add_fault(f.second);

  power_up(h, "power-up");
  Collars want{};
  want[2] = canon(h, 2, fused.mems[2].repair);
  want[6] = canon(h, 6, r6);
  check_collars(h, want, "power-up");
  check_cells(h, faults, true, "after power-up");

  // Collar 6 alone through reset
  const size_t rep0 = h.rep_log().size();
  h.set_collar_rst(6, false);
  h.cycle(4);
  h.check(h.collar_repair(6).pack() == 0, "collar 6 holds %s in reset",
          h.collar_repair(6).describe().c_str());
  h.set_collar_rst(6, true);
  h.cycle(4);
  Collars lost = want;
  lost[6]      = 0;
  check_collars(h, lost, "after the collar reset");
  Faults row_faults;
  for (const auto& f : faults)
    if (f.first == 6) row_faults.push_back(f);
  check_cells(h, row_faults, false, "collar reset");
  h.check(h.rep_log().size() == rep0, "a repair value was sent before the distribute request");

  // Distribute request, two cycles at least each way
  h.set_dist_req(true);
  h.cycle(3);
  h.set_dist_req(false);
  h.cycle(3);
  settle(h, "distribute request");
  uint32_t sent = 0;
  for (size_t i = rep0; i < h.rep_log().size(); ++i) sent |= 1u << h.rep_log()[i].mem;
  h.check(sent == h.fuse_model().valid_mask(), "distribute request sent 0x%08x, valid 0x%08x",
          sent, h.fuse_model().valid_mask());
  check_collars(h, want, "after the distribute request");
  check_cells(h, faults, true, "repaired row after the distribute request");
  check_fuse_status(h, "after the distribute request");
  check_image(h, true, "after the distribute request");
}

// A fuse controller reset after a captured, unprogrammed repair sends the
// older fused value; the MBIST run that follows brings the newer one back
CM_SYS_TEST(sys_fuse_reset_rerun, 2'000'000) {
  const MemCfg& c11 = h.mem(11);
  const uint32_t mask = 1u << 11;
  const Faults earlier = {{11, Fault::stuck(at(c11, 5, 3, 100), 0)}};
  const ref::RunOutcome fused = predict_alone(h, production(mask), earlier, 30);
  expect_repaired(h, fused, earlier, "earlier insertion");
  const uint64_t r1 = canon(h, 11, fused.mems[11].repair);
  preload_session(h, {{11, fused.mems[11].repair}});
  for (const auto& f : earlier) h.macro(f.first).add_fault(f.second);

  power_up(h, "power-up");
  Collars want{};
  want[11] = r1;
  check_collars(h, want, "power-up");

  // A run with a new fault: captured, not programmed
  const Faults faults = join(earlier, {{11, Fault::stuck(at(c11, 20, 2, 50), 1)}});
  Run first = prepare_run(h, production(mask), faults, 31);
  expect_repaired(h, first.exp, faults, "first run");
  const uint64_t r2 = canon(h, 11, first.exp.mems[11].repair);
  h.check(r2 != r1, "test setup: the new fault leaves the repair at %s", repair_text(r1).c_str());
  start_run(h, first, false);
  finish_run(h, first, "first run");
  settle(h, "first run");
  check_entry(h, 11, first.exp.mems[11].repair, true, "first run");
  want[11] = r2;
  check_collars(h, want, "first run");

  // Fuse controller reset alone: the load sends the fused, older value
  h.set_fuse_rst(false);
  h.cycle(4);
  h.set_fuse_rst(true);
  h.cycle(1);
  h.check(h.wait_until([&] { return h.load_done_pin(); }, 2 * fuse::kLoadBudget),
          "load_done did not rise after the fuse reset");
  settle(h, "fuse reset");
  const fuse::Entry& e = h.fuse_model().entry(11);
  h.check(e.valid && !e.dirty && e.value == r1, "fuse reset: model entry 11 %s dirty %d",
          repair_text(e.value).c_str(), int(e.dirty));
  check_fuse_status(h, "fuse reset");
  check_image(h, true, "fuse reset");
  want[11] = r1;
  check_collars(h, want, "fuse reset");

  // The chip's rule: the MBIST runs again after a reset of the fuse controller alone
  Run second = prepare_run(h, production(mask), faults, 32);
  h.check(canon(h, 11, second.exp.mems[11].repair) == r2,
          "test setup: the second run repairs %s, the first %s",
          repair_text(canon(h, 11, second.exp.mems[11].repair)).c_str(), repair_text(r2).c_str());
  start_run(h, second, false);
  finish_run(h, second, "second run");
  settle(h, "second run");
  check_entry(h, 11, second.exp.mems[11].repair, true, "second run");
  check_fuse_status(h, "second run");
  check_image(h, true, "second run");
  want[11] = r2;
  check_collars(h, want, "second run");
  check_cells(h, faults, true, "second run");
}

// =============================================================================
// Resets between clock edges
// =============================================================================
// MBIST reset alone while it offers a signature that the fuse controller is
// ready to take. rst_ni falls between edges in the cycle of the offer. No
// handshake output of either block changes before the edge, the transfer at
// that edge completes on both sides, and the fuse image holds exactly the
// offered value, which the distribution then brings to the collar.
CM_SYS_TEST(sys_mbist_reset_meets_signature, 2'000'000) {
  power_up(h, "blank power-up");
  const MemCfg& c2     = h.mem(2);
  const Faults faults  = {{2, Fault::stuck(at(c2, 37, 1, 5), 1)}};
  const uint32_t mask  = fault_mask(faults);
  Run run = prepare_run(h, production(mask), faults, 40);
  expect_repaired(h, run.exp, faults, "signature run");
  const ref::MemRun& e = run.exp.mems[2];
  const uint64_t want  = 2u | (uint64_t(unsigned(e.sig_status)) << 5) | (e.sig_repair.pack() << 7);

  h.rst_low_when(Port::MBIST, [](Harness& x) { return x.sig_valid() && x.sig_ready(); });
  bool next_seen    = false;
  bool next_valid   = false;
  uint64_t next_sig = 0;
  h.on_sample = [&](Harness& x) {
    const PinFall& f = x.pin_fall(Port::MBIST);
    if (f.fired && !next_seen && x.now() == f.cycle + 1) {
      next_seen  = true;
      next_valid = x.sig_valid();
      next_sig   = x.sig_value();
    }
  };
  start_run(h, run, false);
  const PinFall& f = h.pin_fall(Port::MBIST);
  if (!h.check(h.wait_until([&] { return f.fired; }, run_bound(h, run.cfg)),
               "no signature offered to a ready fuse controller"))
    return;
  h.cycle(3);
  h.on_sample = nullptr;
  h.set_mbist_rst(true);
  h.cycle(4);

  // Outputs around the fall
  const std::string changed = f.before.handshake_changes(f.after);
  h.check(changed.empty(), "handshake outputs changed when the MBIST's rst_ni fell between edges: %s",
          changed.c_str());
  h.check(f.before.sig_valid && f.before.sig_ready && f.before.sig == want,
          "offer at the fall: valid %d ready %d signature 0x%014llx, model 0x%014llx",
          int(f.before.sig_valid), int(f.before.sig_ready), (unsigned long long)f.before.sig,
          (unsigned long long)want);

  // The transfer at the edge ending the fall's cycle, seen by both sides
  const SigEvent* taken = nullptr;
  for (size_t i = run.sig0; i < h.sig_log().size(); ++i)
    if (h.sig_log()[i].cycle == f.cycle) taken = &h.sig_log()[i];
  h.check(taken && taken->mem == 2 && taken->status == unsigned(e.sig_status) &&
              taken->repair == e.sig_repair,
          "no signature of memory 2 taken at the edge ending cycle %llu, in which rst_ni fell",
          (unsigned long long)f.cycle);
  h.check(next_seen && !(next_valid && next_sig == f.before.sig),
          "the MBIST still offers the signature taken at the edge (valid %d, 0x%014llx)",
          int(next_valid), (unsigned long long)next_sig);

  // The image holds the value, and the distribution brings it to the collar
  settle(h, "MBIST reset at the signature");
  check_entry(h, 2, e.sig_repair, true, "MBIST reset at the signature");
  const uint32_t hi = h.rd(Port::FUSE, freg::IMAGE + 8 * 2 + 4);
  const uint32_t lo = h.rd(Port::FUSE, freg::IMAGE + 8 * 2);
  const uint64_t image = (uint64_t(hi & 0xffffu) << 32) | lo;
  h.check((hi & freg::HI_VALID) && image == canon(h, 2, e.sig_repair),
          "image entry 2 reads %s (valid %d), offered %s", repair_text(image).c_str(),
          int((hi & freg::HI_VALID) != 0), e.sig_repair.describe().c_str());
  check_fuse_status(h, "MBIST reset at the signature");
  check_image(h, true, "MBIST reset at the signature");
  check_collars(h, image_or(h, Collars{}), "MBIST reset at the signature");
}

// Fuse controller reset alone during a distribution, with the repair output
// held to the MBIST's ready fuse port. rst_ni falls between edges in the
// cycle of the offer. No handshake output of either block changes before the
// edge, and the value transferred at that edge is loaded whole into the
// collar, whose repair a collar reset had cleared.
CM_SYS_TEST(sys_fuse_reset_meets_distribution, 1'000'000) {
  FusedSet fused;
  for (unsigned m : {0u, 2u, 6u, 11u, 19u, 31u}) {
    const MemCfg& c = h.mem(m);
    Repair r;
    for (unsigned k = 0; k < 2; ++k) {
      r.row_en[k] = true;
      r.row[k]    = 1 + h.rng().below(c.rows() - 1);
      r.io_en[k]  = true;
      r.io_pos[k] = 1 + h.rng().below(c.width - 1);
    }
    fused.push_back({m, r});
  }
  preload_session(h, fused);
  power_up(h, "power-up with fused repairs");

  for (unsigned id : h.present()) h.set_collar_rst(id, false);
  h.cycle(4);
  for (unsigned id : h.present()) h.set_collar_rst(id, true);
  h.cycle(4);
  check_collars(h, Collars{}, "collar resets");

  const size_t rep0 = h.rep_log().size();
  const size_t cmd0 = h.repair_log().size();
  h.rst_low_when(Port::FUSE, [](Harness& x) { return x.rep_valid() && x.rep_ready(); });
  h.set_dist_req(true);
  const PinFall& f = h.pin_fall(Port::FUSE);
  if (!h.check(h.wait_until([&] { return f.fired; }, 200), "no repair value offered to a ready fuse port"))
    return;
  h.cycle(6);
  h.set_dist_req(false);

  // Outputs around the fall; the macro is idle
  const std::string changed = f.before.handshake_changes(f.after);
  h.check(changed.empty(),
          "handshake outputs changed when the fuse controller's rst_ni fell between edges: %s",
          changed.c_str());
  h.check(!f.after.read && !f.after.pulse && !f.after.pgm_en,
          "fuse strobe, pulse or enable high after rst_ni fell");

  // The transfer at that edge, and its load into the collar
  const RepEvent* sent = nullptr;
  for (size_t i = rep0; i < h.rep_log().size(); ++i)
    if (h.rep_log()[i].cycle == f.cycle) sent = &h.rep_log()[i];
  if (!h.check(sent && sent->mem == f.before.rep_mem && sent->repair.pack() == f.before.rep,
               "no repair value transferred at the edge ending cycle %llu, in which rst_ni fell",
               (unsigned long long)f.cycle))
    return;
  h.check(h.rep_log().size() == rep0 + 1, "%zu repair values transferred while rst_ni was low, expected "
          "the one at the fall", h.rep_log().size() - rep0);
  const unsigned m = sent->mem;
  uint64_t want = 0;
  for (const auto& x : fused)
    if (x.first == m) want = canon(h, m, x.second);
  h.check(sent->repair.pack() == want, "memory %u sent %s, fused %s", m, sent->repair.describe().c_str(),
          repair_text(want).c_str());
  const RepairCmd* load = nullptr;
  for (size_t i = cmd0; i < h.repair_log().size(); ++i)
    if (h.repair_log()[i].mem == m && h.repair_log()[i].cycle > f.cycle) load = &h.repair_log()[i];
  h.check(load && load->cycle <= f.cycle + 5 && load->repair == sent->repair,
          "memory %u: REPAIR of the value taken in cycle %llu not seen within 5 cycles", m,
          (unsigned long long)f.cycle);
  h.check(h.collar_repair(m) == sent->repair, "collar %u holds %s, the fuse port took %s", m,
          h.collar_repair(m).describe().c_str(), sent->repair.describe().c_str());

  // Release: the load sends every entry again
  h.set_fuse_rst(true);
  h.cycle(1);
  h.check(h.wait_until([&] { return h.load_done_pin(); }, 2 * fuse::kLoadBudget),
          "load_done did not rise after the fuse reset");
  settle(h, "fuse reset in the distribution");
  check_fuse_status(h, "fuse reset in the distribution");
  check_image(h, true, "fuse reset in the distribution");
  check_collars(h, image_or(h, Collars{}), "fuse reset in the distribution");
}

}  // namespace sys
}  // namespace cm
