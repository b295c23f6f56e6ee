// =============================================================================
// cm_ref_model_test.cpp : self-checks of the reference model
// =============================================================================

#include <cstdio>
#include <dirent.h>
#include <cstdlib>
#include <set>
#include <string>

#include "cm_macro_model.h"
#include "cm_ref_model.h"

using namespace cm;
using namespace cm::ref;

namespace {

int g_checks = 0;
int g_fails  = 0;

void check(bool ok, const std::string& what) {
  ++g_checks;
  if (!ok) {
    ++g_fails;
    std::printf("  FAIL %s\n", what.c_str());
  }
}

// =============================================================================
// Operation stream
// =============================================================================
void test_march_counts() {
  const Algorithm mc = march_c_minus();
  check(mc.elements.size() == 6, "March C- has 6 elements");
  check(mc.ops_per_address() == 10, "March C- has 10 operations per address");
  check(mc.reads_per_address() == 5, "March C- has 5 reads per address");

  for (unsigned w : {8u, 16u, 22u, 32u, 64u, 128u, 256u}) {
    const MemCfg c = mem_entry(8, 1, w);
    unsigned expect_b = 1;
    while ((1u << (expect_b - 1)) < w) ++expect_b;
    check(num_backgrounds(w) == expect_b && c.backgrounds() == expect_b,
          "backgrounds at W=" + std::to_string(w));
    for (unsigned k = 0; k < num_backgrounds(w); ++k) {
      const Word b = background_word(k, w);
      check(b == background(k, w), "background " + std::to_string(k) + " agrees with harness");
      for (unsigned i = 0; i < 256; ++i) {
        const bool want = i < w && k > 0 && ((i >> (k - 1)) & 1u);
        if (get_bit(b, i) != want) {
          check(false, "background bit");
          break;
        }
      }
    }
  }
  check(num_backgrounds(8) == 4 && num_backgrounds(256) == 9, "B is 4 at W=8 and 9 at W=256");

  for (unsigned a : {8u, 10u, 14u}) {
    const MemCfg c = mem_entry(a, 2, 32);
    const std::vector<SeqOp> ops = phase_ops(c, mc, RunKind::MAIN, 0);
    check(ops.size() == size_t(10) * c.words() * num_backgrounds(32),
          "March C- phase op count 10N*B at A=" + std::to_string(a));
    size_t reads = 0, firsts = 0, pass_ends = 0, elem_ends = 0;
    for (const SeqOp& s : ops) {
      reads += !s.write;
      firsts += s.first;
      pass_ends += s.pass_end;
      elem_ends += s.elem_end;
    }
    check(reads == size_t(5) * c.words() * num_backgrounds(32), "read count");
    check(firsts == 6u * num_backgrounds(32), "one first per element and pass");
    check(elem_ends == 6u * num_backgrounds(32), "one element end per element and pass");
    check(pass_ends == num_backgrounds(32), "one pass end per pass");
  }

  const MemCfg c = mem_entry(8, 1, 8);
  const std::vector<SeqOp> p = pass_ops(c, mc, RunKind::MAIN, 2, 0);
  const uint32_t n = c.words();
  check(p.size() == 10u * n, "one pass 10N");
  check(p[0].write && p[0].pol == 0 && p[0].laddr == 0 && p[0].first && p[0].adv,
        "element 0 starts with w0 at 0");
  check(p[n - 1].laddr == n - 1 && p[n - 1].elem_end, "element 0 ends at N-1");
  const SeqOp& d0 = p[n + 2 * n + 2 * n];  // element 3 first op
  check(d0.elem == 3 && d0.down && d0.laddr == n - 1 && !d0.write && d0.pol == 0 && d0.first,
        "element 3 runs down from N-1 with r0");
  check(p[n + 1].write && p[n + 1].pol == 1 && p[n + 1].adv && !p[n].adv && p[n].rpos == 0,
        "element 1 (r0,w1) flags");
  check(p.back().elem == 5 && p.back().last_elem && p.back().pass_end && p.back().laddr == n - 1,
        "last element up(r0) ends the pass");
  for (const SeqOp& s : p) {
    if (s.bkg != 2 || s.run != RunKind::MAIN) {
      check(false, "pass fields");
      break;
    }
  }
  unsigned bounded = 0;
  for (size_t i = 1; i < p.size(); ++i) {
    if (p[i].first) bounded += p[i].gap_max == 2 && p[i].gap_min == 0;
    else if (p[i].gap_max != 0) check(false, "no idle inside an element");
  }
  check(bounded == 5, "turnaround bound of 2 at each element boundary");
}

void test_addressing() {
  const Algorithm mc = march_c_minus();
  for (unsigned cb = 0; cb <= 3; ++cb) {
    const MemCfg c = mem_entry(9, cb, 16, 1, 0, true, 0x15, cb ? 1 : 0);

    // Fast row: low A-C index bits are the row
    std::set<uint32_t> seen;
    for (uint32_t i = 0; i < c.words(); ++i) {
      const uint32_t a = march_address(c, RunKind::MAIN, true, i);
      seen.insert(a);
      if (c.lrow_of(a) != (i & (c.rows() - 1)) || c.lcol_of(a) != (i >> c.row_bits()))
        check(false, "fast-row index split");
    }
    check(seen.size() == c.words(), "fast row covers every address at C=" + std::to_string(cb));
    for (uint32_t i = 0; i < c.words(); ++i)
      if (march_address(c, RunKind::MAIN, false, i) != i) check(false, "fast column identity");

    // Spare pass B: logical rows 0 to 3, every column, once
    for (bool fr : {false, true}) {
      std::set<uint32_t> sb;
      const uint32_t n = march_count(c, RunKind::SPARE_B);
      check(n == (4u << cb), "spare B covers 4 x 2^C addresses");
      for (uint32_t i = 0; i < n; ++i) {
        const uint32_t a = march_address(c, RunKind::SPARE_B, fr, i);
        sb.insert(a);
        const uint32_t row = c.lrow_of(a), col = c.lcol_of(a);
        if (row > 3) check(false, "spare B row above 3");
        if (fr && (row != (i & 3u) || col != (i >> 2))) check(false, "spare B fast-row split");
        if (!fr && (col != (i & ((1u << cb) - 1)) || row != (i >> cb)))
          check(false, "spare B fast-column split");
      }
      check(sb.size() == n, "spare B address set complete");
      const std::vector<SeqOp> ops = phase_ops(c, mc, RunKind::SPARE_B, 0);
      check(ops.size() == size_t(10) * n * num_backgrounds(16), "spare B op count");
    }

    for (uint32_t r = 0; r < c.rows(); ++r)
      if (model_phys_row(c, r) != c.phys_row(r)) {
        check(false, "row permutation agrees with harness");
        break;
      }
    for (uint32_t k = 0; k < c.cols(); ++k)
      if (model_phys_col(c, k) != c.phys_col(k)) check(false, "column permutation");
  }

  for (const MemCfg& c : chip_table()) {
    if (!c.present) continue;
    for (uint32_t r = 0; r < c.rows(); ++r)
      if (model_phys_row(c, r) != c.phys_row(r)) {
        check(false, "chip row permutation " + c.name);
        break;
      }
    const Repair a = override_repair(c, Ovr::SPARE_A, Repair());
    const Repair b = override_repair(c, Ovr::SPARE_B, Repair());
    check(a.pack() == override_spare_a(c).pack(), "spare A placement agrees " + c.name);
    check(b.pack() == override_spare_b(c).pack(), "spare B placement agrees " + c.name);
  }
}

// =============================================================================
// Program check
// =============================================================================
void test_program_check() {
  auto prog = [](std::initializer_list<uint8_t> w) {
    Program p{};
    unsigned i = 0;
    for (uint8_t x : w) p[i++] = x;
    return p;
  };
  const uint8_t E = uc_elem(false, false, false), P = uc_elem(false, false, true);
  const uint8_t R = uc_read(0), W = uc_write(0), X = uc_end();

  const ProgramCheck mc = check_program(encode_program(march_c_minus()));
  check(mc.error == 0 && mc.algorithm.describe() == march_c_minus().describe(),
        "March C- round trip");
  const ProgramCheck fa = check_program(encode_program(fault_analysis_algorithm()));
  check(fa.error == 0 && fa.algorithm.ops_per_address() == 16 &&
            fa.algorithm.pause_elements() == 2,
        "fault-analysis algorithm 16N plus two pauses");

  check(check_program(prog({X})).error == 0, "only END is legal");
  check(check_program(prog({X})).algorithm.elements.empty(), "only END has no element");
  check(check_program(prog({R, X})).error == kErrEmptyElem, "READ first");
  check(check_program(prog({E, X})).error == kErrEmptyElem, "ELEM then END");
  check(check_program(prog({E, E, W, X})).error == kErrEmptyElem, "ELEM then ELEM");
  check(check_program(prog({P, X})).error == 0, "pause then END is legal");
  check(check_program(prog({P, R, X})).error == kErrPauseInElem, "pause then READ");
  check(check_program(prog({E, W, W, W, W, W, W, W, W, X})).error == 0, "8 operations");
  check(check_program(prog({E, W, W, W, W, W, W, W, W, W, X})).error == kErrLongElem,
        "9 operations");
  Program all_e{};
  all_e.fill(W);
  all_e[0] = E;
  check(check_program(all_e).error == kErrLongElem, "LONG_ELEM found before NO_END");
  Program no_end{};
  for (unsigned i = 0; i < kUcodeDepth; ++i) no_end[i] = (i % 2) ? W : E;
  check(check_program(no_end).error == kErrNoEnd, "NO_END");
  Program end63{};
  for (unsigned i = 0; i < 63; ++i) end63[i] = (i % 9) ? W : E;
  end63[63] = X;
  const ProgramCheck e63 = check_program(end63);
  check(e63.error == 0 && e63.algorithm.elements.size() == 7 &&
            e63.algorithm.ops_per_address() == 56,
        "64-word program with END at word 63");
  // First fault wins: EMPTY_ELEM at word 1 before LONG_ELEM later
  check(check_program(prog({E, E, W, W, W, W, W, W, W, W, W, X})).error == kErrEmptyElem,
        "first fault reported");
  // Unused argument bits are ignored
  check(check_program(prog({E, uint8_t(W | 0x18), uint8_t(R | 0x10), uint8_t(X | 0x1c)})).error == 0,
        "unused argument bits ignored");
  // ELEM at word 63 gives NO_END
  Program elem63{};
  for (unsigned i = 0; i < 63; ++i) elem63[i] = (i % 2) ? W : E;
  elem63[62] = W;
  elem63[63] = E;
  check(check_program(elem63).error == kErrNoEnd, "ELEM at word 63 gives NO_END");
  // Words after END are not checked
  check(check_program(prog({E, W, X, R, R})).error == 0, "words after END ignored");
}

// =============================================================================
// Runs
// =============================================================================
MemTable small_table() {
  MemTable t(kNumMems);
  t[0] = mem_entry(8, 0, 8, 1, 0, false, 0x05, 0);
  t[3] = mem_entry(8, 2, 16, 2, 1, true, 0x11, 2);
  t[5] = mem_entry(9, 1, 32, 3, 0, false, 0x3a, 1);
  return t;
}

void test_fault_free_run() {
  const MemTable t = small_table();
  RefModel m(t);
  RunCfg cfg;
  cfg.repair_en = false;
  std::vector<MacroModel*> none(kNumMems, nullptr);
  RunOutcome o = m.run(cfg, none);
  check(o.error == 0 && o.go && o.fail_cnt == 0, "ideal memories pass");
  check(o.mems[0].result == Result::PASS && o.mems[1].result == Result::UNTESTED,
        "results of present and absent memories");
  check(o.result_reg(0) == ((1u << 0) | (1u << 6) | (1u << 10)), "RESULT0 packing");

  std::vector<MacroModel> store;
  store.reserve(kNumMems);
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  for (unsigned i = 0; i < kNumMems; ++i)
    if (t[i].present) {
      store.emplace_back(t[i], 100 + i);
      macros[i] = &store.back();
    }
  o = m.run(cfg, macros);
  check(o.go && o.fail_cnt == 0, "fault-free macros pass");

  cfg.mem_en = 0x2;
  o = m.run(cfg, none);
  check(o.error == kErrNoMemory && !o.go, "absent-only mask gives NO_MEMORY");
  cfg.mem_en    = 0;
  cfg.use_store = true;
  cfg.ucode     = Program{};
  cfg.ucode[0]  = uc_read(0);
  o = m.run(cfg, none);
  check(o.error == kErrEmptyElem, "program check before the memory mask");
}

void test_stuck_at_run() {
  const MemTable t = small_table();
  RefModel m(t);
  const MemCfg& c = t[3];
  for (int v : {0, 1}) {
    MacroModel mac(c, 7);
    const uint32_t la = c.laddr_of(5, 1);
    mac.add_fault(Fault::stuck(cell_of(c, la, 3), v));
    std::vector<MacroModel*> macros(kNumMems, nullptr);
    macros[3] = &mac;
    RunCfg cfg;
    cfg.repair_en = false;
    cfg.mem_en    = 1u << 3;
    const RunOutcome o = m.run(cfg, macros);
    const MemRun& r = o.mems[3];
    check(r.result == Result::FAIL && !o.go, "stuck-at fails the memory");
    check(!r.spare_run, "no spare pass without enables");
    // Per background the cell holds bit 3 of the pattern p = background bit;
    // a stuck-at v fails the reads expecting !v: two per pass (r0 or r1 of
    // elements 1..5 minus those expecting v) gives 3 reads expecting the
    // background and 2 expecting its inverse.
    const unsigned nb = num_backgrounds(c.width);
    uint64_t want = 0;
    for (unsigned b = 0; b < nb; ++b) {
      const bool pat = get_bit(background_word(b, c.width), 3);
      // r0 expects pat (3 reads), r1 expects !pat (2 reads)
      want += (pat == bool(v)) ? 2 : 3;
    }
    check(r.main_fails == want, "stuck-at " + std::to_string(v) + " fail count " +
                                    std::to_string(r.main_fails) + " want " +
                                    std::to_string(want));
    bool where = true;
    for (const FailRead& f : r.fails)
      where = where && f.laddr == la && f.prow == c.phys_row(5) && f.pcol == c.phys_col(1) &&
              popcount(f.syndrome) == 1 && get_bit(f.syndrome, 3);
    check(where, "stuck-at fails at its address and IO");

    cfg.spare_en = true;
    MacroModel mac2(c, 7);
    mac2.add_fault(Fault::stuck(cell_of(c, la, 3), v));
    macros[3] = &mac2;
    const RunOutcome o2 = m.run(cfg, macros);
    check(o2.mems[3].spare_run && o2.mems[3].spare_fails > 0 &&
              o2.mems[3].result == Result::FAIL,
          "spare passes run with SPARE_EN and see the normal-cell fault");
    check(o2.fail_cnt == o2.mems[3].fails.size(), "FAIL_CNT counts every failing read");
  }
}

void test_repair_run() {
  const MemTable t = small_table();
  RefModel m(t);
  const MemCfg& c = t[5];
  MacroModel mac(c, 9);
  mac.add_fault(Fault::stuck(cell_of(c, c.laddr_of(40, 0), 7), 1));
  mac.add_fault(Fault::stuck(cell_of(c, c.laddr_of(99, 1), 20), 0));
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  macros[5] = &mac;
  RunCfg cfg;
  cfg.mem_en = 1u << 5;
  std::array<Repair, kNumMems> func{};
  const RunOutcome o = m.run(cfg, macros, &func);
  const MemRun& r = o.mems[5];
  check(r.analyzed && r.analysis.repairable && r.repair_loaded, "two cells repairable");
  check(r.result == Result::REPAIRED && o.go, "verify passes through the repair");
  check(r.verify_fails == 0 && func[5].pack() == r.repair.pack(), "functional repair updated");
  check(r.sig_offered && r.sig_status == Result::REPAIRED, "signature offered");
  check(r.phases.size() == 9 && r.phases[7] == Phase::REPAIR,
        "select, main, spare A, spare B, analyze, repair, verify, repair (signature), release");
  check(r.sig_repair.pack() == r.repair.pack(), "signature carries the loaded repair");
}

// =============================================================================
// Observed timing
// =============================================================================
// The model's own schedule as bus cycles: pauses plus a turnaround of 2 at
// each element and 5 at each phase, which keeps every other gap short
BusTiming own_timing(const RunOutcome& o, const Algorithm& alg, uint32_t pause_len) {
  BusTiming t;
  for (unsigned m = 0; m < kNumMems; ++m) {
    uint64_t cycle = 1000;
    for (const BusOp& b : o.mems[m].ops) {
      if (b.kind == BusKind::REPAIR) continue;
      const SeqOp& s = b.op;
      cycle += 1 + s.pause_before + (s.first ? 2 : 0);
      if (s.phase_first) cycle += 5 + trailing_pause(alg, pause_len);
      t[m].push_back(TimedOp{s.write, s.laddr, cycle});
    }
  }
  return t;
}

bool same_reads(const MemRun& a, const MemRun& b) {
  if (a.ops.size() != b.ops.size() || a.fails.size() != b.fails.size()) return false;
  for (size_t i = 0; i < a.ops.size(); ++i)
    if (a.ops[i].rdata != b.ops[i].rdata || a.ops[i].fail != b.ops[i].fail) return false;
  return a.result == b.result;
}

void test_timed_replay() {
  const MemTable t = small_table();
  RefModel m(t);
  const MemCfg& c = t[3];
  const uint32_t victim0 = c.laddr_of(9, 2);
  const uint32_t victim1 = c.laddr_of(40, 1);
  auto fresh = [&](MacroModel& mac) {
    mac.add_fault(Fault::retention(cell_of(c, victim0, 5), 0));
    mac.add_fault(Fault::retention(cell_of(c, victim1, 11), 1));
    mac.add_fault(Fault::stuck(cell_of(c, c.laddr_of(20, 0), 2), 1));
  };
  RunCfg cfg;
  cfg.repair_en = true;
  cfg.mem_en    = 1u << 3;
  cfg.use_store = true;
  cfg.ucode     = encode_program(fault_analysis_algorithm());
  cfg.pause_len = 100;

  // The own schedule gives the untimed outcome
  MacroModel plain_mac(c, 21);
  fresh(plain_mac);
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  macros[3] = &plain_mac;
  std::array<Repair, kNumMems> func{};
  const RunOutcome plain = m.run(cfg, macros, &func);
  const BusTiming own = own_timing(plain, plain.algorithm, cfg.pause_len);

  auto timed_run = [&](const BusTiming& timing, const RunCfg& rc) {
    MacroModel mac(c, 21);
    fresh(mac);
    std::vector<MacroModel*> v(kNumMems, nullptr);
    v[3] = &mac;
    std::array<Repair, kNumMems> f{};
    RunHooks hooks;
    hooks.timing = &timing;
    return m.run(rc, v, &f, hooks);
  };
  const RunOutcome same = timed_run(own, cfg);
  const MemRun& r = same.mems[3];
  check(r.timed && r.timing_error.empty() && r.timed_ops == own[3].size(),
        "own schedule replays without disagreement: " + r.timing_error);
  check(same_reads(r, plain.mems[3]), "own schedule gives the untimed reads and result");
  check(r.retention_gaps > 0 && r.stall_gaps == 0, "pause gaps reach the retention time");
  check(plain.mems[3].repair_loaded && plain.mems[3].phases.size() == 9,
        "replay covers main, spare and verify passes");

  // A stall before element 2 of pass 0 of March C-: every cell holds 1, and
  // only the victim decaying to 0 fails r1
  RunCfg rom = cfg;
  rom.use_store = false;
  rom.repair_en = false;
  MacroModel rom_mac(c, 21);
  rom_mac.add_fault(Fault::retention(cell_of(c, victim0, 5), 0));
  macros[3] = &rom_mac;
  const RunOutcome rom_plain = m.run(rom, macros);
  check(rom_plain.fail_cnt == 0, "March C- without a stall misses the retention fault");
  BusTiming stall = own_timing(rom_plain, rom_plain.algorithm, 0);
  size_t at = 0;
  for (const BusOp& b : rom_plain.mems[3].ops) {
    if (b.op.bkg == 0 && b.op.elem == 2 && b.op.first) break;
    ++at;
  }
  for (size_t k = at; k < stall[3].size(); ++k) stall[3][k].cycle += 5000;
  MacroModel stall_mac(c, 21);
  stall_mac.add_fault(Fault::retention(cell_of(c, victim0, 5), 0));
  macros[3] = &stall_mac;
  RunHooks hooks;
  hooks.timing = &stall;
  const RunOutcome stalled = m.run(rom, macros, nullptr, hooks);
  const MemRun& sr = stalled.mems[3];
  check(sr.timing_error.empty() && sr.retention_gaps == 1 && sr.stall_gaps == 1,
        "one stall gap: " + sr.timing_error);
  check(sr.fails.size() == 1 && sr.fails[0].pass == 0 && sr.fails[0].elem == 2 &&
            sr.fails[0].rpos == 0 && sr.fails[0].laddr == victim0 &&
            popcount(sr.fails[0].syndrome) == 1 && get_bit(sr.fails[0].syndrome, 5),
        "the stall decays the victim before its r1 in pass 0");

  // Disagreements with the bus
  auto error_of = [&](const BusTiming& timing, const RunCfg& rc) {
    return timed_run(timing, rc).timing_error();
  };
  auto has = [](const std::string& s, const char* what) {
    return s.find(what) != std::string::npos;
  };
  BusTiming bad = own;
  bad[3][10].addr ^= 1u;
  check(has(error_of(bad, cfg), "operation 10 "), "a wrong address is reported");
  bad = own;
  bad[3][20].write = !bad[3][20].write;
  check(has(error_of(bad, cfg), "operation 20 "), "a wrong kind is reported");
  bad = own;
  bad[3].pop_back();
  check(has(error_of(bad, cfg), "never reached"), "a missing operation is reported");
  bad = own;
  bad[3].push_back(TimedOp{false, 0, bad[3].back().cycle + 1});
  check(has(error_of(bad, cfg), "after the last one"), "an extra operation is reported");
  bad = own;
  bad[3][30].cycle = bad[3][29].cycle;
  check(has(error_of(bad, cfg), "does not follow"), "a repeated cycle is reported");
  bad = own;
  size_t paused = 0;
  for (const BusOp& b : plain.mems[3].ops) {
    if (b.kind != BusKind::REPAIR && b.op.pause_before > 0 && !b.op.phase_first) break;
    if (b.kind != BusKind::REPAIR) ++paused;
  }
  for (size_t k = paused; k < bad[3].size(); ++k) bad[3][k].cycle -= 10;
  check(paused < bad[3].size() && has(error_of(bad, cfg), "programmed"),
        "a shortened pause is reported");
  bad = own;
  bad[0].push_back(TimedOp{true, 3, 50});
  check(has(error_of(bad, cfg), "untested"), "an operation on an untested memory is reported");
}

// =============================================================================
// Analysis
// =============================================================================
FailRead main_fail(const MemCfg& c, uint32_t lrow, std::initializer_list<unsigned> ios) {
  FailRead f;
  f.run   = RunKind::MAIN;
  f.laddr = c.laddr_of(lrow, 0);
  f.prow  = model_phys_row(c, lrow);
  f.pcol  = model_phys_col(c, 0);
  for (unsigned i : ios) set_bit(f.syndrome, i, true);
  return f;
}

FailRead spare_fail(const MemCfg& c, RunKind run, uint32_t lrow, std::initializer_list<unsigned> ios) {
  FailRead f = main_fail(c, lrow, ios);
  f.run = run;
  return f;
}

void test_analysis() {
  const MemCfg c = mem_entry(9, 1, 16);

  {
    const AnalysisResult a = analyze_memory(c, {main_fail(c, 10, {3})});
    check(a.repairable && a.store.size() == 1 && a.rows_used.size() + a.ios_used.size() == 1,
          "one cell takes one spare");
  }
  {
    std::vector<FailRead> f;
    for (unsigned k = 0; k < 4; ++k) f.push_back(main_fail(c, 20 + k, {1u + 3 * k}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.repairable && a.rows_used.size() == 2 && a.ios_used.size() == 2,
          "four isolated cells take four spares");
    f.push_back(main_fail(c, 60, {14}));
    check(!analyze_memory(c, f).repairable, "five isolated cells are unrepairable");
  }
  {
    const AnalysisResult a = analyze_memory(c, {main_fail(c, 7, {0, 5, 9})});
    check(a.repairable && a.mr_rows.size() == 1 && a.rows_used.size() == 1,
          "three IOs in one read make the row must-repair");
  }
  {
    std::vector<FailRead> f;
    for (unsigned r : {3u, 50u, 90u}) f.push_back(main_fail(c, r, {6}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.repairable && a.mr_cols.size() == 1 && a.ios_used.size() == 1 && a.store.empty(),
          "a column failing in three rows is must-repair");
  }
  {
    // Bad wordline on row 7 plus bad bitline on IO 12, with the spare row
    // cells of IO 12 and spare column cells of row 7 failing in the spare passes
    std::vector<FailRead> f;
    for (unsigned k = 0; k < 4; ++k) f.push_back(main_fail(c, 7, {0, 4, 8, 12}));
    for (unsigned r = 20; r < 24; ++r) f.push_back(main_fail(c, r, {12}));
    f.push_back(spare_fail(c, RunKind::SPARE_A, 0, {12}));
    f.push_back(spare_fail(c, RunKind::SPARE_A, 7, {14, 15}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.repairable, "bad wordline and bad bitline repaired: " + a.reason);
  }
  {
    // Two bad wordlines and one bad cell
    std::vector<FailRead> f;
    f.push_back(main_fail(c, 30, {1, 2, 3, 4}));
    f.push_back(main_fail(c, 31, {1, 2, 3, 4}));
    f.push_back(main_fail(c, 100, {9}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.repairable && a.mr_rows.size() == 2 && a.ios_used.size() == 1,
          "two bad wordlines and one bad cell");
  }
  {
    // A column with more faults than the spares can cover, plus two more columns
    std::vector<FailRead> f;
    for (unsigned r = 0; r < 5; ++r) f.push_back(main_fail(c, 40 + r, {2}));
    for (unsigned r = 0; r < 5; ++r) f.push_back(main_fail(c, 80 + r, {5}));
    for (unsigned r = 0; r < 5; ++r) f.push_back(main_fail(c, 120 + r, {11}));
    check(!analyze_memory(c, f).repairable, "three bad columns are unrepairable");
  }
  {
    // Faulty spare row 0 (seen in spare pass A on logical row 0): repair of a
    // single cell by a row must use spare row 1 or a column
    std::vector<FailRead> f;
    f.push_back(main_fail(c, 10, {3}));
    f.push_back(spare_fail(c, RunKind::SPARE_A, 0, {1, 2, 4}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.repairable && (a.bad_spares & 1u) && !a.repair.row_en[0],
          "bad spare row 0 is not used");
  }
  {
    // Spare column 0 bad (three rows fail on IO W-2 in spare pass A): a
    // column repair must skip physical column W
    std::vector<FailRead> f;
    f.push_back(main_fail(c, 10, {3}));
    f.push_back(main_fail(c, 11, {3}));
    f.push_back(main_fail(c, 12, {3}));
    for (unsigned r : {5u, 6u, 9u}) f.push_back(spare_fail(c, RunKind::SPARE_A, r, {c.width - 2}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.repairable && (a.bad_spares & 4u), "bad spare column 0 detected: " + a.reason);
    std::set<uint32_t> used;
    for (uint32_t io = 0; io < c.width; ++io)
      used.insert(io + ((a.repair.io_en[0] && io >= a.repair.io_pos[0]) ? 1 : 0) +
                  ((a.repair.io_en[1] && io >= a.repair.io_pos[1]) ? 1 : 0));
    check(!used.count(c.width) && !used.count(3), "repair skips column 3 and spare column W");
    check(a.repair.io_en[0] && a.repair.io_en[1] && a.repair.io_pos[0] == 3 &&
              a.repair.io_pos[1] == c.width - 1,
          "spare column 1 alone is encoded 11, a, W-1");
  }
  {
    // Both column spares: encoding 11, a, b-1
    std::vector<FailRead> f;
    for (unsigned r : {1u, 2u, 3u}) f.push_back(main_fail(c, 10 + r, {4}));
    for (unsigned r : {1u, 2u, 3u}) f.push_back(main_fail(c, 50 + r, {9}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.repairable && a.repair.io_pos[0] == 4 && a.repair.io_pos[1] == 8 &&
              a.repair.io_en[0] && a.repair.io_en[1] && !a.repair.row_en[0] && !a.repair.row_en[1],
          "two column spares encoded 11, a, b-1");
  }
  {
    // Crossing of spare row 0 and spare column 0 is recorded on the spare row only
    std::vector<FailRead> f;
    f.push_back(main_fail(c, 10, {3}));
    f.push_back(spare_fail(c, RunKind::SPARE_A, 0, {c.width - 2}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.spare_rows[0].positions.size() == 1 && a.spare_rows[0].positions[0] == c.width &&
              a.spare_cols[0].positions.empty(),
          "crossing recorded on the spare row as position W");
    // Candidate order: row permutation (0,1) with kind order RRCC first takes spare row 0,
    // whose position W needs spare column 0 unused: met
    check(a.repairable && a.repair.row_en[0] && a.repair.row[0] == model_phys_row(c, 10),
          "first candidate uses spare row 0");
  }
  {
    // Spare row 0 fails at bit column 5: with RRCC and row order (0, 1) the
    // cell takes spare row 0, whose position 5 then needs a row; row order
    // (1, 0) of the same kind sequence succeeds before any sequence with a
    // column first
    std::vector<FailRead> f;
    f.push_back(main_fail(c, 10, {3}));
    f.push_back(spare_fail(c, RunKind::SPARE_B, 2, {3}));  // IO 3 reads bit column 5
    const AnalysisResult a = analyze_memory(c, f);
    check(a.spare_rows[0].positions.size() == 1 && a.spare_rows[0].positions[0] == 5,
          "spare pass B converts IO 3 to bit column 5");
    check(a.repairable && !a.row_used[0] && a.row_used[1] && a.row[1] == 10 && !a.io_used[0] &&
              !a.io_used[1] && !a.repair.row_en[0] && a.repair.row_en[1] && a.repair.row[1] == 10 &&
              !a.repair.io_en[0] && !a.repair.io_en[1],
          "row order (1, 0) inside RRCC: spare row 1 on row 10");
  }
  {
    // Slot order: the slot freed by a cell on a new must-repair column is
    // taken by the next new cell, ahead of an older cell in a higher slot
    std::vector<FailRead> f;
    f.push_back(main_fail(c, 10, {1}));   // slot 0
    f.push_back(main_fail(c, 20, {5}));   // slot 1
    f.push_back(main_fail(c, 30, {2}));   // slot 2
    f.push_back(main_fail(c, 21, {5}));
    f.push_back(main_fail(c, 22, {5}));   // IO 5 must-repair, slot 1 freed
    f.push_back(main_fail(c, 40, {3}));   // slot 1
    const AnalysisResult a = analyze_memory(c, f);
    check(a.mr_cols == std::vector<uint32_t>{5} && a.store.size() == 3 && a.store[0].row == 10 &&
              a.store[1].row == 40 && a.store[2].row == 30,
          "store in slot order: rows 10, 40, 30");
    check(a.repairable && a.row_used[0] && a.row[0] == 10 && a.row_used[1] && a.row[1] == 40 &&
              a.io_used[0] && a.io[0] == 5 && a.io_used[1] && a.io[1] == 2,
          "walk in slot order: rows 10 and 40, IO 5 on spare column 0, IO 2 on spare column 1");
  }
  {
    // Summaries are unmasked: a read failing on a must-repair column and two
    // other IOs counts 3 and marks its row
    std::vector<FailRead> f;
    for (unsigned r : {3u, 50u, 90u}) f.push_back(main_fail(c, r, {6}));
    f.push_back(main_fail(c, 120, {1, 6, 11}));
    FailSummary s;
    check(make_summary(c, f.back(), s) && s.count() == 3 && s.positions.size() == 3 &&
              s.positions[0] == 1 && s.positions[1] == 6,
          "main summary keeps the must-repair IO");
    const AnalysisResult a = analyze_memory(c, f);
    check(a.mr_cols == std::vector<uint32_t>{6} && a.mr_rows == std::vector<uint32_t>{120} &&
              a.store.empty(),
          "count 3 with a must-repair IO marks the row");
  }
  {
    // Count 2 with a must-repair IO: that position is dropped before the
    // counters, so the row holds one cell against one spare column left
    std::vector<FailRead> f;
    for (unsigned r : {3u, 50u, 90u}) f.push_back(main_fail(c, r, {6}));
    f.push_back(main_fail(c, 120, {6, 11}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.mr_cols == std::vector<uint32_t>{6} && a.mr_rows.empty() && a.store.size() == 1 &&
              a.store[0] == Cell{120, 11},
          "must-repair position dropped, one cell stored");
    check(a.repairable && a.row_used[0] && a.row[0] == 120 && a.io_used[0] && a.io[0] == 6,
          "RC: cell on spare row 0, IO 6 on spare column 0");
  }
  {
    // Two must-repair rows take spare rows 0 and 1, the lower row on spare
    // row 0, whatever the order in which they were marked
    std::vector<FailRead> f;
    f.push_back(main_fail(c, 31, {1, 2, 3}));
    f.push_back(main_fail(c, 30, {4, 5, 6}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.repairable && a.row_used[0] && a.row[0] == 30 && a.row_used[1] && a.row[1] == 31 &&
              !a.io_used[0] && !a.io_used[1],
          "lower must-repair row on spare row 0");
  }
  {
    // One must-repair row takes the first spare row of the order; spare row
    // 0 fails at bit column 5, so order (0, 1) leaves a position that a row
    // cannot cover, and order (1, 0) follows within the same kind sequence
    std::vector<FailRead> f;
    f.push_back(main_fail(c, 30, {1, 2, 3}));
    f.push_back(spare_fail(c, RunKind::SPARE_B, 2, {3}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.repairable && !a.row_used[0] && a.row_used[1] && a.row[1] == 30 && !a.io_used[0] &&
              !a.io_used[1],
          "must-repair row on spare row 1 under row order (1, 0)");
  }
  {
    // Both spare rows on must-repair rows, spare row 0 fails at bit column 14:
    // the walk reaches that position and gives it spare column 0 on IO 14
    std::vector<FailRead> f;
    f.push_back(main_fail(c, 16, {0, 1, 2, 3}));
    f.push_back(main_fail(c, 61, {4, 5, 6}));
    f.push_back(spare_fail(c, RunKind::SPARE_A, 0, {12}));  // IO 12 reads bit column 12
    f.push_back(spare_fail(c, RunKind::SPARE_B, 2, {12}));  // IO 12 reads bit column 14
    const AnalysisResult a = analyze_memory(c, f);
    check(a.spare_rows[0].positions == std::vector<uint32_t>{12, 14},
          "spare row 0 records columns 12 and 14 in recording order");
    check(a.repairable && a.row_used[0] && a.row[0] == 16 && a.row_used[1] && a.row[1] == 61 &&
              a.io_used[0] && a.io[0] == 12 && a.io_used[1] && a.io[1] == 14,
          "spare-row positions 12 and 14 take spare columns 0 and 1: " + a.reason);
  }
  {
    // Both spare columns on must-repair IOs 3 and 7, spare column 1 fails on
    // row 40: the position takes a spare row, which also covers cell (40, 15)
    std::vector<FailRead> f;
    for (unsigned r : {5u, 6u, 7u}) f.push_back(main_fail(c, r, {3, 7}));
    f.push_back(main_fail(c, 40, {15}));
    f.push_back(spare_fail(c, RunKind::SPARE_A, 40, {c.width - 1}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.spare_cols[1].positions == std::vector<uint32_t>{40} && a.spare_cols[0].positions.empty(),
          "spare column 1 records row 40");
    check(a.repairable && a.io_used[0] && a.io[0] == 3 && a.io_used[1] && a.io[1] == 7 &&
              a.row_used[0] && a.row[0] == 40 && !a.row_used[1],
          "lower must-repair IO on spare column 0, row 40 on spare row 0: " + a.reason);
  }
  {
    // Crossing: spare row 0 fails at W+1 and both spare columns are used, so
    // spare row 0 cannot be used; spare row 1 takes row 40 under order (1, 0)
    std::vector<FailRead> f;
    for (unsigned r : {5u, 6u, 7u}) f.push_back(main_fail(c, r, {3, 7}));
    f.push_back(main_fail(c, 40, {15}));
    f.push_back(spare_fail(c, RunKind::SPARE_A, 0, {c.width - 1}));   // bit column W+1
    f.push_back(spare_fail(c, RunKind::SPARE_A, 40, {c.width - 1}));  // spare column 1, row 40
    const AnalysisResult a = analyze_memory(c, f);
    check(a.spare_rows[0].positions == std::vector<uint32_t>{c.width + 1} &&
              a.spare_cols[1].positions == std::vector<uint32_t>{40},
          "crossing W+1 on the spare row, row 40 on spare column 1");
    check(a.repairable && !a.row_used[0] && a.row_used[1] && a.row[1] == 40 && a.bad_spares == 0,
          "spare row 1 on row 40: " + a.reason);
  }
  {
    // A spare-row position with no spare column left, and a spare-column
    // position with no spare row left, fail every candidate
    std::vector<FailRead> f;
    f.push_back(main_fail(c, 16, {0, 1, 2}));
    f.push_back(main_fail(c, 61, {4, 5, 6}));
    for (unsigned r : {80u, 81u, 82u}) f.push_back(main_fail(c, r, {9, 10}));
    f.push_back(spare_fail(c, RunKind::SPARE_A, 0, {12}));
    const AnalysisResult a = analyze_memory(c, f);
    check(a.mr_rows.size() == 2 && a.mr_cols.size() == 2 && !a.repairable,
          "spare row position with every spare taken is unrepairable");
  }
  {
    // Eight cells fill the store; a ninth that no rule removes finds it full
    std::vector<FailRead> f;
    const unsigned rows[8] = {1, 1, 2, 2, 3, 3, 4, 4};
    const unsigned ios[8]  = {1, 2, 3, 4, 5, 6, 7, 8};
    for (unsigned k = 0; k < 8; ++k) f.push_back(main_fail(c, 200 + rows[k], {ios[k]}));
    const AnalysisResult a8 = analyze_memory(c, f);
    check(a8.store.size() == 8 && a8.mr_rows.empty() && a8.mr_cols.empty() && !a8.repairable,
          "eight cells stored, more than four spares can cover");
    f.push_back(main_fail(c, 205, {9}));
    const AnalysisResult a9 = analyze_memory(c, f);
    check(!a9.repairable && a9.reason == "fail store full", "ninth cell finds the store full");
  }
  {
    // Store of 8 then a ninth cell whose row becomes must-repair
    std::vector<FailRead> f;
    const unsigned rows[8] = {1, 1, 2, 2, 3, 3, 4, 4};
    const unsigned ios[8]  = {1, 2, 3, 4, 1, 2, 3, 4};
    for (unsigned k = 0; k < 8; ++k) f.push_back(main_fail(c, 100 + rows[k], {ios[k]}));
    const AnalysisResult a8 = analyze_memory(c, f);
    check(a8.store.size() + a8.mr_rows.size() + a8.mr_cols.size() > 0, "eight cells analysed");
    f.push_back(main_fail(c, 101, {9}));
    const AnalysisResult a9 = analyze_memory(c, f);
    check(std::find(a9.mr_rows.begin(), a9.mr_rows.end(), model_phys_row(c, 101)) !=
              a9.mr_rows.end(),
          "ninth cell makes its row must-repair before storing");
  }
}

// =============================================================================
// Program files
// =============================================================================
void test_program_files(const std::string& dir) {
  DIR* d = opendir(dir.c_str());
  check(d != nullptr, "cases folder " + dir);
  if (!d) return;
  std::vector<std::string> names;
  while (dirent* e = readdir(d)) {
    const std::string n = e->d_name;
    if (n.size() > 3 && n.substr(n.size() - 3) == ".uc") names.push_back(n);
  }
  closedir(d);
  std::sort(names.begin(), names.end());
  check(names.size() >= 20, "program files present");

  for (const std::string& n : names) {
    ProgramFile f;
    std::string err;
    const bool ok = load_program_file(dir + "/" + n, f, err);
    check(ok, n + ": " + err);
    if (!ok) continue;
    check(!f.expect.empty(), n + " states its expected cause");
    const ProgramCheck pc = check_program(f.words);
    check(error_name(pc.error) == f.expect,
          n + ": model " + error_name(pc.error) + ", file expects " + f.expect);
  }

  auto alg_of = [&](const std::string& n) {
    ProgramFile f;
    std::string err;
    load_program_file(dir + "/" + n, f, err);
    return std::make_pair(f, check_program(f.words));
  };
  const auto mc = alg_of("march_c_minus.uc");
  check(mc.second.algorithm.describe() == march_c_minus().describe(), "march_c_minus.uc");
  const auto fa = alg_of("fault_analysis.uc");
  check(fa.second.algorithm.describe() == fault_analysis_algorithm().describe(),
        "fault_analysis.uc is the section 9 algorithm");
  const auto lg = alg_of("largest_program.uc");
  check(lg.first.length == 64 && lg.second.word == 63 && lg.second.algorithm.ops_per_address() == 56,
        "largest_program.uc has 64 words and END at 63");
  const auto ne = alg_of("bad_no_end_full_elem.uc");
  check(ne.first.length == 64 && ne.first.words[55] == uc_elem(false, false, false) &&
            ne.first.words[63] == uc_write(0),
        "bad_no_end_full_elem.uc ends with an element of 8 operations");
  const auto me = alg_of("many_elements.uc");
  check(me.second.algorithm.elements.size() == 33, "many_elements.uc has 33 elements");
}

}  // namespace

int main(int argc, char** argv) {
  test_march_counts();
  test_addressing();
  test_program_check();
  test_fault_free_run();
  test_stuck_at_run();
  test_repair_run();
  test_timed_replay();
  test_analysis();
  test_program_files(argc > 1 ? argv[1] : "dv/tests/cases");
  std::printf("%d checks, %d failed\n", g_checks, g_fails);
  return g_fails ? 1 : 0;
}
