// =============================================================================
// tests_fuse_gaps.cpp : array size, test enable, counters, staging and meetings
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <map>

#include "cm_fuse_harness.h"

using namespace cm::fuse;

namespace {

void fresh(Harness& h) { h.cells() = FuseCells(h.model().array_bits()); }

// Captures by signature or by image window, alternately
void capture_records(Harness& h, const std::vector<Record>& recs) {
  bool apb = false;
  for (const Record& r : recs) {
    if (apb) {
      h.wr(reg::image_lo(unsigned(r.mem)), uint32_t(r.value));
      h.wr(reg::image_hi(unsigned(r.mem)), uint32_t(r.value >> 32));
    } else {
      h.capture(unsigned(r.mem), SigStatus::REPAIRED, r.value);
    }
    apb = !apb;
  }
  h.wait_quiet(50'000);
}

ProgramCheck program_checked(Harness& h, const char* where) {
  const ProgramCheck p = h.program();
  h.wait_quiet(100'000);
  h.check_state(where);
  return p;
}

// The sequence PROGRAM would run now without an ABORT
ProgramResult plan(Harness& h) {
  FuseModel m = h.model();
  FuseCells c = h.cells();
  return m.program(c);
}

Bits void_header(int len) {
  Bits v(kHeaderW, 0);
  Header x;
  x.marker   = 0xF;
  x.void_bit = true;
  x.length   = len;
  put_header(v, 0, x);
  return v;
}

// Memories of the table that share their row and IO widths, the largest set
std::vector<unsigned> same_width_mems(const Table& t) {
  std::map<std::pair<int, int>, std::vector<unsigned>> groups;
  for (unsigned m : present_mems(t)) groups[{t[int(m)].row_bits, t[int(m)].io_bits}].push_back(m);
  std::vector<unsigned> best;
  for (const auto& g : groups)
    if (g.second.size() > best.size()) best = g.second;
  return best;
}

}  // namespace

// =============================================================================
// Array of 256 fuses
// =============================================================================
CM_TEST(small_load_fit, kSmall, 200'000) {
  const int n = h.model().array_bits();
  h.check(n == kSmallArray, "small build: model array of %d fuses", n);

  // Sessions that end at the last fuse
  int at = preload(h, session_of(h.table(), random_records(h, 2, true)), 0);
  auto rest = records_for_length(h, n - at);
  if (!h.check(!rest.empty(), "no records of %d bits found", n - at)) return;
  preload(h, session_of(h.table(), rest), at);
  h.reload("last session ends at the last fuse");
  h.check(h.model().append() == n && h.model().load_ok(), "model: array full and ok");

  // The same last session claiming one bit more: past the array
  fresh(h);
  at = preload(h, session_of(h.table(), random_records(h, 2, true)), 0);
  rest = records_for_length(h, n - at);
  if (!h.check(!rest.empty(), "no records of %d bits found", n - at)) return;
  Bits longer = session_of(h.table(), rest);
  put_field(longer, kLenPos, uint64_t(longer.size() + 1), kLenW);
  preload(h, longer, at);
  h.reload("last session one bit past the array");
  h.check(h.model().format_lock(), "model: format error");

  // Fewer than 16 bits left: the data ends there and no session fits
  for (int left = 15; left >= 1; left -= 7) {
    fresh(h);
    rest = records_for_length(h, n - left);
    if (!h.check(!rest.empty(), "no records of %d bits found", n - left)) return;
    preload(h, session_of(h.table(), rest), 0);
    h.reload("data ends with no room for a header");
    h.check(h.model().append() == n - left && h.model().load_ok(), "model: append %d", n - left);
    capture_records(h, random_records(h, 1));
    const ProgramCheck p = program_checked(h, "PROGRAM with no room left");
    h.check(p.predicted.no_fit, "model: NO_FIT");
  }
}

CM_TEST(small_program_fit, kSmall, 200'000) {
  const int n = h.model().array_bits();
  // A void session leaves room for exactly the session, then one bit less
  for (int extra = 0; extra < 2; ++extra) {
    fresh(h);
    const auto recs = random_records(h, 3, true);
    const int len   = session_len(h.table(), recs);
    preload(h, void_header(n - len + extra), 0);
    h.reload("void session before the end");
    capture_records(h, recs);
    const ProgramCheck p = program_checked(h, extra ? "session one bit too long" : "session exactly fits");
    h.check(extra ? p.predicted.no_fit : p.predicted.outcome == PgmResult::OK, "model: %s",
            extra ? "NO_FIT" : "OK");
    h.reload(extra ? "load after NO_FIT" : "load of the session at the last fuse");
    if (!extra) h.check(h.model().append() == n, "model: array full");
  }

  // Sessions appended until one no longer fits, a stray fuse on the way
  fresh(h);
  h.reload("blank small array");
  bool stray = false;
  for (int round = 0; round < 12; ++round) {
    capture_records(h, random_records(h, 1 + unsigned(h.rand(3))));
    if (!stray && h.model().append() > 60) {
      h.cells().set_stray(h.model().append() + 18);
      stray = true;
    }
    const ProgramCheck p = program_checked(h, "session in the small array");
    h.reload("load of the small array");
    if (p.predicted.no_fit) break;
  }
  h.check(h.model().errors() & kErrNoFit || h.model().append() > n / 2, "small array not filled");
}

// =============================================================================
// Test enable
// =============================================================================
namespace {

// Captures into memories of one width, test enable high for a few cycles,
// then the image window read back: value words of every entry
std::vector<uint32_t> test_enable_scenario(Harness& h, bool pulse_test_en) {
  h.power_up();
  h.wait_quiet(20'000);
  const std::vector<unsigned> mems = same_width_mems(h.table());
  std::vector<Record> recs;
  for (size_t i = 0; i < mems.size() && i < 6; ++i)
    recs.push_back(Record{int(mems[i]), h.table().canonical(int(mems[i]), full_repair(h.rng()))});
  capture_records(h, recs);
  h.check_state("captures before test enable");
  h.check(recs.size() >= 2, "fewer than two memories of one width");

  if (pulse_test_en) {
    h.set_test_en(true);
    h.cycle(6);
    h.set_test_en(false);
    h.cycle(2);
  }
  std::vector<uint32_t> v;
  for (int m = 0; m < kNumMems; ++m) {
    v.push_back(h.rd(reg::image_lo(unsigned(m))));
    v.push_back(h.rd(reg::image_hi(unsigned(m))));
  }
  return v;
}

}  // namespace

CM_TEST(test_enable_latches, kFast | kSmall, 200'000) {
  const std::vector<uint32_t> a = test_enable_scenario(h, true);
  const uint32_t flags = CM_FUSE_IMAGE_HI_VALID_MASK | CM_FUSE_IMAGE_HI_DIRTY_MASK | CM_FUSE_IMAGE_HI_PENDING_MASK;

  // The flags are flops, outside the register file
  for (int m = 0; m < kNumMems; ++m)
    h.check((a[size_t(2 * m + 1)] & flags) == (h.model().image_hi(m) & flags),
            "entry %d flags 0x%x after test enable, model 0x%x", m, a[size_t(2 * m + 1)] & flags,
            h.model().image_hi(m) & flags);

  // Every latch followed the one write data register, so every valid entry
  // of these memories of one width reads the same value
  int first = -1;
  for (int m = 0; m < kNumMems; ++m) {
    if (!h.model().entry(m).valid) continue;
    if (first < 0) {
      first = m;
      continue;
    }
    h.check(a[size_t(2 * m)] == a[size_t(2 * first)] &&
                (a[size_t(2 * m + 1)] & 0xffffu) == (a[size_t(2 * first + 1)] & 0xffffu),
            "entries %d and %d differ after test enable: %04x%08x and %04x%08x", first, m,
            a[size_t(2 * first + 1)] & 0xffffu, a[size_t(2 * first)], a[size_t(2 * m + 1)] & 0xffffu,
            a[size_t(2 * m)]);
  }
  h.check(first >= 0, "no valid entry after the captures");

  // The same stimulus from another random initial state reads the same image
  std::unique_ptr<Harness> g = h.twin(1);
  const std::vector<uint32_t> b = test_enable_scenario(*g, true);
  h.check(g->errors() == 0, "second run: %s", g->errors() ? g->messages().front().c_str() : "");
  for (size_t i = 0; i < a.size() && i < b.size(); ++i)
    if (!h.check(a[i] == b[i], "image word %zu after test enable differs with another initial state: "
                 "0x%08x / 0x%08x", i, a[i], b[i]))
      break;

  // Back in functional operation: LOAD rebuilds the image, captures and
  // PROGRAM work
  h.wr(reg::CMD, reg::CMD_LOAD);
  h.wait_quiet(50'000);
  h.check_state("LOAD after test enable");
  capture_records(h, random_records(h, 4, true));
  program_checked(h, "PROGRAM after test enable");
  h.reload("load after test enable");
}

// =============================================================================
// Counters
// =============================================================================
// Dead marker fuses at bit 0: each PROGRAM gives them the pulse limit of
// pulses and fails, and the LOAD between two PROGRAMs keeps the array open
CM_TEST(counters_saturate, kFast, 4'000'000) {
  for (int b = 0; b < kMarkerW; ++b) h.cells().set_dead(b);
  h.power_up();
  h.wait_quiet(20'000);
  const std::vector<unsigned> mems = present_mems(h.table());
  bool pulses_full  = false;
  bool retries_full = false;
  unsigned iter     = 0;
  h.wr(reg::T_PULSE, 0);
  h.wr(reg::T_LIMIT, 15);
  for (; iter < 2000 && !(pulses_full && retries_full); ++iter) {
    h.capture(mems[iter % mems.size()], SigStatus::REPAIRED, full_repair(h.rng()));
    h.wait_quiet(20'000);
    const ProgramCheck p = h.program();
    if (!h.check(p.predicted.outcome == PgmResult::FAILED && !h.model().closed(),
                 "iteration %u: model %s, closed %d", iter, pgm_result_name(p.predicted.outcome),
                 int(h.model().closed())))
      break;
    h.wait_quiet(20'000);
    const uint32_t pu = h.rd(reg::PULSES);
    if (!h.expect_eq(pu, h.model().pulses_reg(), "PULSES register")) break;
    pulses_full  = h.model().pulses() == 0xffffu;
    retries_full = h.model().retries() == 0xffffu;
    if (iter % 100 == 0 || (pulses_full && retries_full)) h.check_state("dead marker, pulses counted");
    h.wr(reg::CMD, reg::CMD_LOAD);
    h.wait_quiet(20'000);
  }
  h.check(pulses_full && retries_full, "PULSES %u and RETRIES %u not saturated after %u PROGRAMs",
          h.model().pulses(), h.model().retries(), iter);
  h.measure("%u PROGRAMs to saturate PULSES and RETRIES", iter);

  // One more failing PROGRAM leaves both at their maximum
  h.capture(mems[0], SigStatus::REPAIRED, full_repair(h.rng()));
  h.wait_quiet(20'000);
  program_checked(h, "PROGRAM after saturation");
  h.expect_eq(h.rd(reg::PULSES), 0xffffffffu, "PULSES after saturation");
}

// =============================================================================
// Image window staging register
// =============================================================================
CM_TEST(image_staging_shared, kShort | kSmall, 200'000) {
  h.power_up();
  h.wait_quiet(20'000);
  std::vector<unsigned> mems = present_mems(h.table());
  std::shuffle(mems.begin(), mems.end(), h.rng());
  auto word = [&] { return uint32_t(h.rng()()); };
  std::map<int, uint64_t> want;
  auto expect = [&](unsigned m, uint32_t hi, uint32_t lo) {
    want[int(m)] = h.table().canonical(int(m), (uint64_t(hi & 0xffffu) << 32) | lo);
  };
  h.apb_gap(0, 0);

  // IMAGE_LO of two other memories, then IMAGE_HI: the last low word counts
  const uint32_t x1 = word(), x2 = word(), h1 = word() | 0xc0000000u;
  h.wr(reg::image_lo(mems[0]), x1);
  h.wr(reg::image_lo(mems[1]), x2 | 0x3u);
  h.wr(reg::image_hi(mems[2]), h1);
  expect(mems[2], h1, x2 | 0x3u);

  // Two memories back to back, each with its own low word
  const uint32_t x3 = word() | 0x3u, h2 = word(), x4 = word() | 0x1u, h3 = word();
  h.wr(reg::image_lo(mems[3]), x3);
  h.wr(reg::image_hi(mems[3]), h2);
  h.wr(reg::image_lo(mems[4]), x4);
  h.wr(reg::image_hi(mems[4]), h3);
  expect(mems[3], h2, x3);
  expect(mems[4], h3, x4);

  // Interleaved: both high words take the second low word
  const uint32_t x5 = word() | 0x2u, x6 = word() | 0x3u, h4 = word() | 0x40000000u, h5 = word();
  h.wr(reg::image_lo(mems[5]), x5);
  h.wr(reg::image_lo(mems[6]), x6);
  h.wr(reg::image_hi(mems[5]), h4);
  h.wr(reg::image_hi(mems[6]), h5);
  expect(mems[5], h4, x6);
  expect(mems[6], h5, x6);

  // A high word with no new low word keeps the staged one; byte strobes
  // merge into it
  const uint32_t h6 = word();
  h.wr(reg::image_hi(mems[7]), h6);
  expect(mems[7], h6, x6);
  const uint32_t x7 = word(), h7 = word() | 0x80000000u;
  h.wr(reg::image_lo(mems[8]), x7, 0x5);
  h.wr(reg::image_hi(mems[8]), h7);
  expect(mems[8], h7, (x6 & 0xff00ff00u) | (x7 & 0x00ff00ffu));

  // A low word written at an absent memory's address is staged too
  for (int m = 0; m < kNumMems; ++m) {
    if (h.table().present(m)) continue;
    const uint32_t x8 = word() | 0x3u, h8 = word();
    h.wr(reg::image_lo(unsigned(m)), x8);
    h.wr(reg::image_hi(mems[9]), h8);
    expect(mems[9], h8, x8);
    break;
  }
  h.apb_gap(0, 2);
  h.wait_quiet(50'000);
  for (const auto& w : want)
    h.check(h.model().entry(w.first).valid && h.model().entry(w.first).value == w.second,
            "model entry %d: %s, staged value %s", w.first, repair_str(h.model().entry(w.first).value).c_str(),
            repair_str(w.second).c_str());
  h.check_state("image writes through the shared staging register");
  const ProgramCheck p = program_checked(h, "PROGRAM of the staged values");
  h.check(p.predicted.outcome == PgmResult::OK || p.predicted.no_fit, "model: %s",
          pgm_result_name(p.predicted.outcome));
  h.reload("load of the staged values");
}

// =============================================================================
// ABORT swept over a PROGRAM, cycle by cycle
// =============================================================================
CM_TEST(program_abort_sweep, kFast, 3'000'000) {
  const int n = h.model().array_bits();
  auto start = [&] {
    fresh(h);
    h.reload("blank array for the sweep");
    h.wr(reg::T_PULSE, 2);
  };
  start();
  capture_records(h, random_records(h, 1, true));
  const ProgramCheck first = program_checked(h, "PROGRAM without ABORT");
  const uint64_t span = first.end - first.accept;
  h.check(first.predicted.outcome == PgmResult::OK && span > 20, "model: OK over %llu cycles",
          (unsigned long long)span);
  unsigned body_aborts = 0, between_words = 0, ok = 0, mismatches = 0;
  for (uint64_t k = 0; k + 8 < span; ++k) {
    if (h.model().dirty_mask() == 0) capture_records(h, random_records(h, 1, true));
    if (h.model().append() + h.model().dirty_session_len() + 8 > n) {
      start();
      capture_records(h, random_records(h, 1, true));
    }
    // Cycles of the enable's rise and of the first margin read, for the
    // message of a failure
    uint64_t en_at = 0, read_at = 0;
    std::vector<std::pair<uint64_t, char>> rises;
    bool pulse_q = false, read_q = false;
    h.on_sample = [&](Harness& x) {
      if (!en_at && x.pgm_en()) en_at = x.now();
      if (!read_at && x.read_pin() && x.margin_pin()) read_at = x.now();
      if (x.pulse_pin() && !pulse_q) rises.push_back({x.now(), 'p'});
      if (x.read_pin() && !read_q) rises.push_back({x.now(), x.margin_pin() ? 'm' : 'r'});
      pulse_q = x.pulse_pin();
      read_q  = x.read_pin();
    };
    h.apb_gap(0, 0);
    const unsigned errors = h.errors();
    h.wr(reg::CMD, reg::CMD_PROGRAM);
    h.cycle(unsigned(k));
    const unsigned id = h.apb_post_now(true, reg::CMD, reg::CMD_ABORT);
    const ProgramCheck p = h.wait_program(h.program_bound());
    h.on_sample = nullptr;
    h.apb_gap(0, 2);
    const uint64_t seen_from = h.apb_result(id).end_cycle;
    if (h.errors() != errors) {
      std::string near;
      for (const auto& x : rises)
        if (x.first + 12 >= seen_from && x.first <= seen_from + 12)
          near += " " + std::string(1, x.second) + std::to_string(x.first);
      h.error("offset %llu: PROGRAM accepted at the edge ending cycle %llu, ABORT at the edge ending "
              "cycle %llu, program enable rose in cycle %llu, first margin read in cycle %llu, strobes "
              "(r, m) and pulses (p) rising near the ABORT:%s",
              (unsigned long long)k, (unsigned long long)p.accept, (unsigned long long)(seen_from - 1),
              (unsigned long long)en_at, (unsigned long long)read_at, near.c_str());
    }
    h.wait_quiet(100'000);
    h.check_state("ABORT swept over the PROGRAM");
    if (h.errors() != errors) {
      // The model no longer knows the fuses; the sweep goes on from a blank array
      ++mismatches;
      start();
      continue;
    }
    const PgmResult r = p.predicted.outcome;
    h.check(r == PgmResult::ABORTED || r == PgmResult::OK, "offset %llu: model %s",
            (unsigned long long)k, pgm_result_name(r));
    if (r == PgmResult::OK) ++ok;
    const auto& log = p.predicted.action_log;
    const int a = p.predicted.abort_action;
    if (r == PgmResult::ABORTED && a >= 0 && size_t(a) < log.size() && log[size_t(a)].step == PgmStep::SESSION_BODY) {
      ++body_aborts;
      if (a > 0 && !log[size_t(a)].pulse && log[size_t(a - 1)].step == PgmStep::SESSION_BODY &&
          log[size_t(a)].op != log[size_t(a - 1)].op)
        ++between_words;
    }
  }
  h.measure("%u aborts in the body, %u between two body words, %u too late to matter, %u offsets "
            "against the model", body_aborts, between_words, ok, mismatches);
  h.check(between_words > 0, "no ABORT fell between two body words");
}

// =============================================================================
// PROGRAM of all 32 memories while a stalled distribution resumes
// =============================================================================
CM_TEST(program_meets_distribution, kFast, 3'000'000) {
  const unsigned offsets[] = {0, 1, 2, 3, 5, 8, 13, 21, 40, 80, 200};
  for (unsigned offset : offsets) {
    fresh(h);
    h.rep_pattern(100);
    h.reload("blank array");
    std::vector<Record> all = random_records(h, kNumMems, true);
    capture_records(h, all);
    h.check(h.model().dirty_records().size() == size_t(kNumMems), "model: %zu dirty entries",
            h.model().dirty_records().size());

    // Every entry pending behind a stalled receiver, then PROGRAM, and the
    // receiver resumes during the length pass or the bit pass
    h.rep_force(0);
    h.wr(reg::CMD, reg::CMD_DISTRIBUTE);
    h.cycle(12);
    h.wr(reg::CMD, reg::CMD_PROGRAM);
    h.cycle(offset);
    h.rep_pattern(60, 5, 1, 6);
    unsigned polls = 0;
    for (;;) {
      const uint32_t s = h.rd(reg::STATUS);
      if (reg::st_seq(s) != unsigned(Seq::PROGRAM)) break;
      if (++polls % 40 == 0) h.wr(reg::CMD, reg::CMD_DISTRIBUTE);
      h.cycle(8);
      if (polls > 20'000) break;
    }
    const ProgramCheck p = h.wait_program(h.program_bound());
    h.rep_pattern(100);
    h.wait_quiet(100'000);
    h.check_state("PROGRAM of 32 memories meeting the distribution");
    h.check(p.predicted.outcome == PgmResult::OK && p.predicted.records == kNumMems,
            "offset %u: model %s with %d records", offset, pgm_result_name(p.predicted.outcome),
            p.predicted.records);
    h.reload("load of the 32 repairs");
  }
}

// =============================================================================
// Word reads back to back
// =============================================================================
CM_TEST(load_slow_reads, kShort | kSmall, 1'000'000) {
  const int n = h.model().array_bits();
  int at = 0;
  for (int s = 0; s < 6; ++s) {
    const Bits b = session_of(h.table(), random_records(h, 1 + unsigned(h.rand(8))));
    if (at + int(b.size()) > n) break;
    at = preload(h, b, at);
  }
  // A strobe that rises in the cycle after the one in which the last fell
  long back_to_back = 0;
  bool q1 = false, q2 = false;
  std::map<uint64_t, long> gaps;
  uint64_t fell = 0;
  h.on_sample = [&](Harness& x) {
    const bool r = x.read_pin();
    if (r && !q1 && q2) ++back_to_back;
    if (!r && q1) fell = x.now();
    if (r && !q1 && fell) ++gaps[x.now() - fell];
    q2 = q1;
    q1 = r;
  };
  h.reload("sessions loaded");
  for (unsigned t = 4; t <= 14; ++t) {
    h.wr(reg::T_READ, t);
    h.wr(reg::CMD, reg::CMD_LOAD);
    h.wait_quiet(200'000);
    h.check_state("LOAD with a slow read strobe");
    h.wr(reg::RAW_ADDR, unsigned(h.rand(unsigned(n / kWordW))));
    h.wr(reg::CMD, reg::CMD_RAW_READ);
    h.cycle(4 * (t + 2));
    h.wait_quiet(20'000);
    h.check_state("RAW_READ after the load");
  }

  // Blank checks of PROGRAMs with a slow strobe
  for (unsigned t = 9; t <= 14; t += 5) {
    h.wr(reg::T_READ, t);
    capture_records(h, random_records(h, 2));
    const ProgramCheck p = program_checked(h, "PROGRAM with a slow read strobe");
    h.check(p.predicted.outcome == PgmResult::OK || p.predicted.no_fit, "model: %s",
            pgm_result_name(p.predicted.outcome));
  }
  h.on_sample = nullptr;
  h.measure("%ld read strobes rose one cycle after the previous one fell", back_to_back);
  std::string g;
  for (const auto& x : gaps) g += " " + std::to_string(x.first) + ":" + std::to_string(x.second);
  h.measure("idle cycles between strobes, with their counts:%s", g.c_str());
}

// =============================================================================
// Next pending entry offered within 3 cycles of a transfer
// =============================================================================
namespace {

struct OfferWatch {
  long     expected = 0;
  long     seen     = 0;
  uint64_t last     = 0;
  size_t   log_base = 0;
  unsigned late     = 0;
};

void watch_offers(Harness& h, OfferWatch& w) {
  h.on_sample = [&w](Harness& x) {
    const auto& log = x.rep_log();
    if (log.size() > w.log_base && log.back().cycle == x.now()) {
      w.seen += long(log.size() - w.log_base);
      w.log_base = log.size();
      w.last     = x.now();
      return;
    }
    if (w.seen > 0 && w.seen < w.expected && x.now() - w.last == 3 && !x.rep_valid() && w.late < 4) {
      ++w.late;
      x.error("no repair offered 3 cycles after the transfer of cycle %llu, %ld of %ld sent",
              (unsigned long long)w.last, w.seen, w.expected);
    }
  };
}

}  // namespace

CM_TEST(dist_next_offer, kShort | kSmall, 400'000) {
  h.power_up();
  h.wait_quiet(20'000);
  const bool small = h.model().array_bits() < kChipArray;
  const std::vector<Record> recs = random_records(h, small ? 4 : 12, !small);

  // Captures behind a stalled receiver, then released at full and at a low rate
  for (int pass = 0; pass < 2; ++pass) {
    h.rep_force(0);
    if (pass == 0) {
      for (const Record& r : recs) h.sig_push(unsigned(r.mem), SigStatus::REPAIRED, r.value);
      h.wait_until([&] { return h.sig_idle() && !h.sig_valid(); }, 20'000);
    } else {
      h.wr(reg::CMD, reg::CMD_DISTRIBUTE);
    }
    h.cycle(20);
    OfferWatch w;
    w.expected = long(recs.size());
    w.log_base = h.rep_log().size();
    watch_offers(h, w);
    if (pass == 0)
      h.rep_pattern(100);
    else
      h.rep_pattern(30, 10, 2, 9);
    h.wait_until([&] { return w.seen >= w.expected; }, 50'000);
    h.on_sample = nullptr;
    h.check(w.seen == w.expected, "pass %d: %ld transfers, expected %ld", pass, w.seen, w.expected);
    h.rep_pattern(100);
    h.wait_quiet(50'000);
    h.check_state("transfers offered within 3 cycles");
  }

  // The same entries sent while their PROGRAM runs
  {
    h.rep_force(0);
    h.wr(reg::CMD, reg::CMD_DISTRIBUTE);
    h.cycle(20);
    OfferWatch w;
    w.expected = long(recs.size());
    w.log_base = h.rep_log().size();
    watch_offers(h, w);
    h.wr(reg::CMD, reg::CMD_PROGRAM);
    h.rep_pattern(100);
    h.wait_until([&] { return w.seen >= w.expected; }, 50'000);
    h.on_sample = nullptr;
    const ProgramCheck p = h.wait_program(h.program_bound());
    h.check(w.seen == w.expected, "PROGRAM: %ld transfers, expected %ld", w.seen, w.expected);
    h.wait_quiet(50'000);
    h.check_state("transfers offered within 3 cycles during a PROGRAM");
    h.check(p.predicted.outcome == PgmResult::OK, "model: OK");
  }

  // The transfers of a load
  OfferWatch w;
  w.expected = long(recs.size());
  w.log_base = h.rep_log().size();
  h.rep_pattern(50, 5, 1, 5);
  watch_offers(h, w);
  h.power_up();
  h.wait_quiet(100'000);
  h.on_sample = nullptr;
  h.check(w.seen == w.expected, "load: %ld transfers, expected %ld", w.seen, w.expected);
  h.check_state("transfers of the load offered within 3 cycles");
}

// =============================================================================
// Supply loss in a header, CLOSED and FORMAT_LOCK lifted by a load
// =============================================================================
CM_TEST(program_supply_header_closed, kShort, 400'000) {
  h.power_up();
  h.wait_quiet(20'000);
  const std::vector<Record> fused = random_records(h, 3, true);
  capture_records(h, fused);
  ProgramCheck p = program_checked(h, "first session");
  h.check(p.predicted.outcome == PgmResult::OK, "model: OK");
  h.reload("first session loaded");

  // Supply lost at a pulse of the next session's header
  capture_records(h, random_records(h, 3, true));
  const int at = h.model().append();
  const ProgramResult r = plan(h);
  // A pulse of the void bit or the length, so that no marker fuse is blown
  long length_pulses = 0;
  for (const PulseRec& x : r.pulse_log)
    length_pulses += x.step == PgmStep::SESSION_HEADER && x.bit >= at + kMarkerW;
  if (!h.check(length_pulses >= 1, "planned header with %ld length pulses", length_pulses)) return;
  const long k = 1 + long(h.rand(uint64_t(length_pulses)));
  h.wr(reg::CMD, reg::CMD_PROGRAM);
  h.check(h.wait_until([&] { return h.pulses_since_program() >= k && h.pulse_pin(); }, 200'000),
          "header pulse %ld not reached", k);
  h.cycle(1);
  h.set_supply(false);
  p = h.wait_program(h.program_bound());
  h.set_supply(true);
  h.cycle(6);
  h.wait_quiet(50'000);
  h.check_state("supply lost in the header");
  h.check(p.predicted.outcome == PgmResult::FAILED && (p.predicted.errors & kErrNoSupply) &&
              h.model().append() == at,
          "model: FAILED with NO_SUPPLY, P kept at %d", at);

  // A fuse that fails at the same place is the first failed fuse there
  for (int b = 0; b < kMarkerW; ++b) h.cells().set_dead(at + b);
  p = program_checked(h, "filler with a dead marker after the supply loss");
  h.check(p.predicted.outcome == PgmResult::FAILED && (p.predicted.errors & kErrProgram) && !h.model().closed(),
          "model: FAILED with PROGRAM, array open");

  // The second one closes the array
  p = program_checked(h, "second failure at the same place");
  h.check(h.model().closed(), "model: array closed");
  p = program_checked(h, "PROGRAM on a closed array");
  h.check(p.predicted.outcome == PgmResult::REFUSED && (p.predicted.errors & kErrClosed),
          "model: REFUSED with CLOSED");

  // LOAD opens it again and loads the sessions before the dead header
  h.wr(reg::CMD, reg::CMD_LOAD);
  h.wait_quiet(100'000);
  h.check_state("LOAD of the closed array");
  h.check(!h.model().closed() && h.model().stray_end(), "model: open, data ended at the dead header");
  for (const Record& f : fused)
    h.check(h.model().entry(f.mem).valid && h.model().entry(f.mem).value == f.value,
            "model: fused repair of memory %d loaded", f.mem);
  capture_records(h, random_records(h, 2));
  p = program_checked(h, "PROGRAM after the LOAD");
  h.check(p.predicted.outcome == PgmResult::FAILED && !h.model().closed(), "model: FAILED, array open");
}

CM_TEST(load_lifts_format_lock, kShort | kSmall, 200'000) {
  Bits bad(kHeaderW, 0);
  Header x;
  x.marker = 0xF;
  x.length = 7;
  put_header(bad, 0, x);
  const Bits good = session_of(h.table(), random_records(h, 2, true));
  preload(h, good, 0);
  preload(h, bad, int(good.size()));
  h.reload("format error after a session");
  h.check(h.model().format_lock(), "model: FORMAT_LOCK");
  capture_records(h, random_records(h, 2));
  ProgramCheck p = program_checked(h, "PROGRAM under FORMAT_LOCK");
  h.check(p.predicted.outcome == PgmResult::REFUSED && (p.predicted.errors & kErrFormat),
          "model: REFUSED with FORMAT");

  // The macro's contents replaced without a reset: LOAD lifts the lock
  fresh(h);
  preload(h, good, 0);
  h.wr(reg::CMD, reg::CMD_LOAD);
  h.wait_quiet(100'000);
  h.check_state("LOAD without the bad header");
  h.check(!h.model().format_lock(), "model: FORMAT_LOCK cleared");
  capture_records(h, random_records(h, 2));
  p = program_checked(h, "PROGRAM after the lock was lifted");
  h.check(p.predicted.outcome == PgmResult::OK, "model: OK");
  h.reload("load after the lock was lifted");
}

// =============================================================================
// STATUS.SEQ during a load, timing registers after a reset
// =============================================================================
CM_TEST(load_seq_status, kShort, 400'000) {
  int at = 0;
  for (int s = 0; s < 8; ++s) at = preload(h, session_of(h.table(), random_records(h, 4, true)), at);
  h.power_up();
  uint32_t s = h.rd(reg::STATUS);
  h.check(reg::st_seq(s) == unsigned(Seq::LOAD) && !(s & CM_FUSE_STATUS_LOAD_DONE_MASK),
          "STATUS 0x%04x right after the release, expected SEQ 1 and LOAD_DONE 0", s);
  h.wait_quiet(100'000);
  h.check_state("power-up load");
  h.wr(reg::T_READ, 30);
  h.apb_gap(0, 0);
  h.wr(reg::CMD, reg::CMD_LOAD);
  s = h.rd(reg::STATUS);
  h.apb_gap(0, 2);
  h.check(reg::st_seq(s) == unsigned(Seq::LOAD) && !(s & CM_FUSE_STATUS_LOAD_DONE_MASK),
          "STATUS 0x%04x right after LOAD, expected SEQ 1 and LOAD_DONE 0", s);
  h.wait_quiet(400'000);
  h.check_state("LOAD with a slow strobe");
}

CM_TEST(regs_timing_reset, kShort | kSmall, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);
  const Timing t0 = h.reset_timing();
  auto check_reset_values = [&](const char* where) {
    h.expect_eq(h.rd(reg::T_READ), t0.t_read, where);
    h.expect_eq(h.rd(reg::T_PULSE), t0.t_pulse, where);
    h.expect_eq(h.rd(reg::T_PGM), (uint64_t(t0.t_hold) << 16) | t0.t_setup, where);
    h.expect_eq(h.rd(reg::T_LIMIT), t0.pulse_limit, where);
  };
  check_reset_values("timing registers after the power-up");

  // Written values, then a reset right after the last write
  h.wr(reg::T_READ, 9);
  h.wr(reg::T_PULSE, 1234);
  h.wr(reg::T_LIMIT, 7);
  h.expect_eq(h.rd(reg::T_PGM), (uint64_t(t0.t_hold) << 16) | t0.t_setup, "T_PGM before the write");
  h.wr(reg::T_PGM, (77u << 16) | 55u);
  h.expect_eq(h.rd(reg::T_PGM), (77u << 16) | 55u, "T_PGM as written");
  h.apb_gap(0, 0);
  h.wr(reg::T_PGM, (91u << 16) | 13u);
  h.pin_low(2);
  h.apb_gap(0, 2);
  h.wait_until([&] { return !h.in_reset(); }, 100);
  h.wait_quiet(50'000);
  check_reset_values("timing registers after a reset that met a write");

  // A write cut by the internal reset in its access phase, rst_ni falling in
  // its setup cycle
  const unsigned id = h.apb_post(true, reg::T_PGM, (5u << 16) | 6u);
  h.pin_low_when([id](Harness& x) { return x.apb_current() == int(id) && !x.apb_in_access(); }, 2);
  h.wait_until([&] { return h.apb_result(id).done; }, 100);
  h.check(h.apb_result(id).reset_seen, "write not cut by the reset");
  h.wait_until([&] { return !h.in_reset(); }, 100);
  h.wait_quiet(50'000);
  check_reset_values("timing registers after a write cut by a reset");
  h.check_state("after the resets");
}

// A pass over a long session with reads slower than the decoder reads word
// after word, each word in T_READ + 1 cycles
CM_TEST(load_read_rate, kShort, 200'000) {
  const Bits long_session = session_of(h.table(), random_records(h, 20, true));
  h.check(long_session.size() > 600, "session of %zu bits", long_session.size());
  preload(h, long_session, 0);
  h.reload("long session");
  for (unsigned t = 9; t <= 13; t += 2) {
    uint64_t last = 0, shortest = ~uint64_t(0);
    bool q = false;
    h.on_sample = [&](Harness& x) {
      const bool r = x.read_pin();
      if (r && !q) {
        if (last) shortest = std::min(shortest, x.now() - last);
        last = x.now();
      }
      q = r;
    };
    h.wr(reg::T_READ, t);
    h.wr(reg::CMD, reg::CMD_LOAD);
    h.wait_quiet(200'000);
    h.on_sample = nullptr;
    h.check_state("LOAD of a long session");
    h.check(shortest == t + 1, "T_READ %u: shortest strobe period %llu cycles, a word read takes %u", t,
            (unsigned long long)shortest, t + 1);
  }
}

// =============================================================================
// Refusals during a PROGRAM and a raw read
// =============================================================================
CM_TEST(regs_busy_sequences, kShort | kSmall, 200'000) {
  h.power_up();
  h.wait_quiet(20'000);
  capture_records(h, random_records(h, 3, true));
  auto refuse_all = [&](const char* during, unsigned seq) {
    h.wr_err(reg::CMD, reg::CMD_LOAD, during);
    h.wr_err(reg::CMD, reg::CMD_PROGRAM, during);
    h.wr_err(reg::CMD, reg::CMD_RAW_READ | reg::CMD_ABORT, during);
    h.wr_err(reg::T_READ, 7, during);
    h.wr_err(reg::T_PULSE, 3, during);
    h.wr_err(reg::T_PGM, (9u << 16) | 9u, during);
    h.wr_err(reg::T_LIMIT, 5, during);
    const uint32_t s = h.rd(reg::STATUS);
    h.check(reg::st_seq(s) == seq, "%s: SEQ %u after the refused writes, expected %u", during,
            reg::st_seq(s), seq);
  };

  // PROGRAM
  h.wr(reg::CMD, reg::CMD_PROGRAM);
  refuse_all("during PROGRAM", unsigned(Seq::PROGRAM));
  const ProgramCheck p = h.wait_program(h.program_bound());
  h.wait_quiet(50'000);
  h.check_state("writes refused during PROGRAM");
  h.check(p.predicted.outcome == PgmResult::OK || p.predicted.no_fit, "model: %s",
          pgm_result_name(p.predicted.outcome));
  h.check(h.model().errors() & kErrBusy, "model: BUSY");
  h.wr(reg::ERROR, kErrMask);
  h.clear_error_expectation(kErrMask);

  // RAW_READ with a long strobe
  h.wr(reg::T_READ, 200);
  h.wr(reg::RAW_ADDR, 1);
  h.wr(reg::CMD, reg::CMD_RAW_READ);
  refuse_all("during RAW_READ", unsigned(Seq::RAW));
  h.cycle(4 * 202);
  h.wait_quiet(50'000);
  h.check_state("writes refused during RAW_READ");
  h.check(h.model().errors() & kErrBusy, "model: BUSY");
  h.reload("load after the refusals");
}

CM_TEST(image_hi_absent_refused, kTable, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);
  unsigned absent = 0;
  for (int m = 0; m < kNumMems; ++m) {
    if (h.table().present(m)) continue;
    ++absent;
    h.wr(reg::image_lo(unsigned(m)), uint32_t(h.rng()()) | 0x3u);
    h.wr_err(reg::image_hi(unsigned(m)), uint32_t(h.rng()()), "IMAGE_HI of an absent memory");
    h.check_state("IMAGE_HI of an absent memory refused");
    h.check(!(h.model().errors() & kErrAbsent), "model: ABSENT set");
  }
  h.check(absent > 0, "no absent memory in the table");
  // A signature for an absent memory does set it
  for (int m = 0; m < kNumMems; ++m) {
    if (h.table().present(m)) continue;
    h.capture(unsigned(m), SigStatus::REPAIRED, full_repair(h.rng()));
    break;
  }
  h.wait_quiet(20'000);
  h.check_state("signature of an absent memory");
  h.check(h.model().errors() & kErrAbsent, "model: ABSENT");
}

// =============================================================================
// Failure paths: a void bit that fails, a read-back that closes the array
// =============================================================================
CM_TEST(program_failure_paths, kShort, 200'000) {
  // A body fuse and the void bit dead: the session stays unvoided, P moves
  // past it and the next load skips it by its CRC
  h.power_up();
  h.wait_quiet(20'000);
  capture_records(h, random_records(h, 3, true));
  const int at  = h.model().append();
  const Bits s  = session_of(h.table(), h.model().dirty_records());
  std::vector<int> body;
  for (size_t i = kHeaderW; i < s.size(); ++i)
    if (s[i]) body.push_back(at + int(i));
  if (!h.check(!body.empty(), "session without a body one")) return;
  h.cells().set_dead(body[h.rand(body.size())]);
  h.cells().set_dead(at + kVoidPos);
  ProgramCheck p = program_checked(h, "body fuse and void bit dead");
  h.check(p.predicted.outcome == PgmResult::FAILED && (p.predicted.errors & kErrProgram) &&
              h.model().append() == at + int(s.size()),
          "model: FAILED, P moved past the session");
  p = program_checked(h, "PROGRAM after the failed session");
  h.check(p.predicted.outcome == PgmResult::OK, "model: OK");
  h.reload("load skips the unvoided failed session");
  h.check(!h.model().load_ok() && (h.model().errors() & kErrCrc), "model: CRC error");

  // Stray marker fuses and a dead length fuse in the filler over them: the
  // read-back finds all ones with a length of 0 and closes the array
  fresh(h);
  h.reload("blank array");
  capture_records(h, random_records(h, 2, true));
  for (int b = 0; b < kMarkerW; ++b) h.cells().set_stray(b);
  h.cells().set_dead(kLenPos + 4);
  p = program_checked(h, "filler whose length fuse is dead under a stray marker");
  h.check(p.predicted.outcome == PgmResult::FAILED && h.model().closed(), "model: FAILED, array closed");
  p = program_checked(h, "PROGRAM on the closed array");
  h.check(p.predicted.outcome == PgmResult::REFUSED && (p.predicted.errors & kErrClosed),
          "model: REFUSED with CLOSED");
  h.reload("load of the closed array");
  h.check(h.model().format_lock(), "model: format error at the header");
}

// A filler whose header fuses are all stray ones needs no pulse; an ABORT in
// it ends the sequence after it, so program enable rose and no pulse followed
CM_TEST(program_filler_no_pulse, kShort, 200'000) {
  h.power_up();
  h.wait_quiet(20'000);
  capture_records(h, random_records(h, 2, true));
  for (int b = 0; b <= kVoidPos; ++b) h.cells().set_stray(b);
  h.cells().set_stray(kLenPos + 4);
  h.wr(reg::T_PGM, (40u << 16) | 10u);
  const ProgramResult r = plan(h);
  h.check(r.fillers.size() == 1 && r.fillers[0].len == kHeaderW && r.pulse_log.size() > 0 &&
              r.pulse_log[0].step == PgmStep::SESSION_HEADER,
          "plan: a filler of 16 bits with no pulse, then the session");
  const long en_before    = h.pgm_en_rises();
  const long pulse_before = h.pulse_rises();
  h.wr(reg::CMD, reg::CMD_PROGRAM);
  h.check(h.wait_until([&] { return h.program_actions() >= 1; }, 100'000), "filler margin read not reached");
  h.apb_post_now(true, reg::CMD, reg::CMD_ABORT);
  const ProgramCheck p = h.wait_program(h.program_bound());
  h.cycle(80);
  h.wait_quiet(50'000);
  h.check_state("ABORT in a filler that needs no pulse");
  h.check(p.predicted.outcome == PgmResult::ABORTED && p.predicted.pulses == 0 && p.predicted.enabled,
          "model: ABORTED after the filler, enable raised, no pulse");
  h.check(h.pgm_en_rises() == en_before + 1 && h.pulse_rises() == pulse_before,
          "program enable rose %ld times and %ld pulses were given", h.pgm_en_rises() - en_before,
          h.pulse_rises() - pulse_before);
  const ProgramCheck q = program_checked(h, "PROGRAM after the filler");
  h.check(q.predicted.outcome == PgmResult::OK, "model: OK");
  h.reload("load after the filler");
}

// =============================================================================
// A reset that cuts a pulse and leaves its fuse weakly programmed
// =============================================================================
CM_TEST(program_reset_weak, kShort, 400'000) {
  for (int body = 0; body < 2; ++body) {
    const char* where = body ? "body pulse cut, fuse weak" : "header pulse cut, fuse weak";
    fresh(h);
    h.reload(where);
    const auto recs = random_records(h, 4, true);
    capture_records(h, recs);
    h.macro().set_cut_pulse(FuseMacro::CutPulse::WEAK);
    const Bits s = session_of(h.table(), h.model().dirty_records());
    long header_pulses = 0, total = 0;
    for (int i = 0; i < kHeaderW; ++i) header_pulses += s[size_t(i)] && i != kVoidPos;
    for (uint8_t b : s) total += b;
    // A length pulse of the header, so that the marker stays incomplete
    const long n = body ? header_pulses + 1 + long(h.rand(uint64_t(total - header_pulses)))
                        : 1 + long(h.rand(uint64_t(header_pulses - kMarkerW)));
    h.wr(reg::CMD, reg::CMD_PROGRAM);
    h.check(h.wait_until([&] { return h.pulses_since_program() >= n && h.pulse_pin(); }, 400'000),
            "%s: pulse %ld not reached", where, n);
    h.pin_low(3);
    h.cycle(1);
    h.check(!h.pulse_pin() && !h.pgm_en(), "%s: pulse or enable high in the cycle rst_ni fell", where);
    h.wait_until([&] { return !h.in_reset(); }, 100);
    h.wait_quiet(100'000);
    h.check_state(where);
    h.macro().set_cut_pulse(FuseMacro::CutPulse::BLANK);
    h.check(body ? !h.model().load_ok() : h.model().stray_end(), "%s: model %s", where,
            body ? "CRC error" : "STRAY_END");

    // The captures were lost with the reset; a new PROGRAM covers the cut
    // header with a filler, or appends after the cut session
    capture_records(h, recs);
    const ProgramCheck p = program_checked(h, "PROGRAM after the cut pulse");
    h.check(p.predicted.outcome == PgmResult::OK, "%s: model %s", where, pgm_result_name(p.predicted.outcome));
    if (!body) h.check(!p.predicted.fillers.empty(), "%s: model without a filler", where);
    h.reload("load after the cut pulse");
  }
}
