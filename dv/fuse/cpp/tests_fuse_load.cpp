// =============================================================================
// tests_fuse_load.cpp : power-up load over empty, written and damaged arrays
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "cm_fuse_harness.h"

using namespace cm::fuse;

namespace {

void fresh(Harness& h) { h.cells() = FuseCells(kChipArray); }

// Data sessions of random records from a bit on; later sessions repeat some
// memories with new values
int preload_sessions(Harness& h, unsigned sessions, unsigned max_records, int at = 0) {
  for (unsigned s = 0; s < sessions; ++s) {
    const auto recs = random_records(h, 1 + unsigned(h.rand(max_records)));
    const Bits b    = session_of(h.table(), recs);
    if (at + int(b.size()) > kChipArray) break;
    at = preload(h, b, at);
  }
  return at;
}

// With an always-ready receiver and nothing else going on, every valid entry
// goes out once after the load, in ascending memory ID
void check_sent_once(Harness& h, uint64_t from, const char* where) {
  std::vector<std::pair<unsigned, uint64_t>> seen;
  for (const RepTransfer& t : h.rep_log())
    if (t.cycle >= from) seen.push_back({t.mem, t.value});
  std::vector<std::pair<unsigned, uint64_t>> want;
  for (int m = 0; m < kNumMems; ++m)
    if (h.model().entry(m).valid) want.push_back({unsigned(m), h.model().entry(m).value});
  h.check(seen == want, "%s: %zu transfers, expected one per valid entry (%zu) in ID order", where,
          seen.size(), want.size());
}

// Every valid entry went out at least once after a cycle, its last transfer
// carrying the image value
void check_sent_after(Harness& h, uint64_t from, const char* where) {
  for (int m = 0; m < kNumMems; ++m) {
    if (!h.model().entry(m).valid) continue;
    const RepTransfer* last = nullptr;
    for (const RepTransfer& t : h.rep_log())
      if (t.cycle >= from && int(t.mem) == m) last = &t;
    h.check(last && last->value == h.model().entry(m).value,
            "%s: memory %d not sent with its image value after cycle %llu", where, m,
            (unsigned long long)from);
  }
}

// Data sessions that fill the array from a bit up to another exactly; false
// when no record set of a needed length was found
bool fill_sessions(Harness& h, int& at, int end) {
  while (end - at > 1000) {
    const auto recs = records_for_length(h, 500);
    if (recs.empty()) return false;
    at = preload(h, session_of(h.table(), recs), at);
  }
  const auto recs = records_for_length(h, end - at);
  if (recs.empty()) return false;
  at = preload(h, session_of(h.table(), recs), at);
  return true;
}

// Session bits with the CRC recomputed over whatever the body holds
Bits with_crc(Bits b) {
  const int len = int(b.size());
  const uint16_t c = session_crc(b, 0, len);
  for (int i = 0; i < kCrcW; ++i) b[size_t(len - kCrcW + i)] = uint8_t((c >> (15 - i)) & 1);
  return b;
}

Bits data_header(int len) {
  Bits b(size_t(len), 0);
  Header hd;
  hd.marker = 0xF;
  hd.length = len & kMaxLen;
  put_header(b, 0, hd);
  return b;
}

}  // namespace

// =============================================================================
// Empty and written arrays
// =============================================================================
CM_TEST(load_empty, kAll, 100'000) {
  h.power_up();
  h.wait_quiet(20'000);
  h.check_state("blank array");
  h.check(h.rep_log().empty(), "%zu repair transfers after a blank load", h.rep_log().size());
  h.check(h.pulse_rises() == 0 && !h.macro().pgm_en_seen(), "program activity during a load");
  h.check(h.last_load().end == LoadEnd::BLANK && h.last_load().append == 0,
          "model: blank array ends at bit 0");
}

CM_TEST(load_sessions, kAll, 100'000) {
  for (unsigned round = 0; round < 5; ++round) {
    fresh(h);
    const int end = preload_sessions(h, 1 + unsigned(h.rand(5)), 14);
    if (round == 0)
      h.rep_pattern(100);
    else
      h.rep_pattern(40 + unsigned(h.rand(60)), 4, 2, 60);
    h.power_up(2 + unsigned(h.rand(5)));
    h.wait_quiet(200'000);
    h.check_state("sessions loaded");
    h.check(h.model().append() == end, "model: append %d, sessions end at %d", h.model().append(), end);
    if (round == 0) check_sent_once(h, h.release_cycle(), "first load");
  }
}

CM_TEST(load_void_session, kShort, 100'000) {
  int at = 0;
  at = preload(h, session_of(h.table(), random_records(h, 5)), at);
  at = preload(h, session_of(h.table(), random_records(h, 7), true), at);
  at = preload(h, session_of(h.table(), random_records(h, 4)), at);
  Bits filler(kMinLen, 0);
  Header fh;
  fh.marker   = 0xF;
  fh.void_bit = true;
  fh.length   = kMinLen;
  put_header(filler, 0, fh);
  at = preload(h, filler, at);
  // A void session whose body holds garbage and whose CRC is wrong
  Bits junk = session_of(h.table(), random_records(h, 3), true);
  for (size_t i = kHeaderW; i < junk.size(); ++i) junk[i] = uint8_t(h.rand(2));
  at = preload(h, junk, at);
  preload(h, session_of(h.table(), random_records(h, 6)), at);
  h.reload("void sessions skipped");
  h.check(h.last_load().sessions == 6 && h.model().load_ok(), "model: six sessions, load ok");
}

// =============================================================================
// Damaged sessions
// =============================================================================
CM_TEST(load_crc_error, kShort, 100'000) {
  // Early session with a record bit flipped, then good sessions
  {
    Bits a = session_of(h.table(), random_records(h, 6));
    a[kHeaderW + 3] ^= 1;
    int at = preload(h, a, 0);
    at = preload(h, session_of(h.table(), random_records(h, 5)), at);
    preload(h, session_of(h.table(), random_records(h, 5)), at);
    h.reload("first session with a CRC error");
    h.check(!h.load_ok() && (h.model().errors() & kErrCrc), "CRC error expected by the model");

    // PROGRAM still works after a CRC error, and the next load keeps it
    const auto recs = random_records(h, 3);
    for (const Record& r : recs) h.capture(unsigned(r.mem), SigStatus::REPAIRED, r.value);
    h.wait_quiet(50'000);
    h.program();
    h.wait_quiet(50'000);
    h.check_state("program after a CRC error");
    h.reload("load after the program");
  }

  // A data session shorter than 32 bits, skipped by its length
  {
    fresh(h);
    int at = preload(h, session_of(h.table(), random_records(h, 2)), 0);
    at = preload(h, data_header(20), at);
    preload(h, session_of(h.table(), random_records(h, 4)), at);
    h.reload("short data session");
  }

  // The CRC field itself damaged in a middle session
  {
    fresh(h);
    int at = preload(h, session_of(h.table(), random_records(h, 2)), 0);
    Bits b = session_of(h.table(), random_records(h, 4));
    b[b.size() - 1] ^= 1;
    at = preload(h, b, at);
    preload(h, session_of(h.table(), random_records(h, 4)), at);
    h.reload("damaged CRC field");
  }
}

CM_TEST(load_format_error, kShort, 100'000) {
  struct Case {
    const char* name;
    std::function<void()> build;
  };
  const std::vector<Case> cases = {
      {"length below 16",
       [&] {
         int at = preload(h, session_of(h.table(), random_records(h, 3)), 0);
         Bits hd(kHeaderW, 0);
         Header x;
         x.marker = 0xF;
         x.length = 15;
         put_header(hd, 0, x);
         preload(h, hd, at);
       }},
      {"length past the array",
       [&] {
         int at = preload(h, session_of(h.table(), random_records(h, 3)), 0);
         Bits hd(kHeaderW, 0);
         Header x;
         x.marker = 0xF;
         x.length = kChipArray - at + 1;
         put_header(hd, 0, x);
         preload(h, hd, at);
       }},
      {"record running into the CRC field",
       [&] {
         int at = preload(h, session_of(h.table(), random_records(h, 2)), 0);
         const Record r = random_records(h, 1, true)[0];
         const Bits rec = encode_record(h.table(), r);
         const int len  = kHeaderW + int(rec.size()) - 3 + kCrcW;
         Bits b = data_header(len);
         std::copy(rec.begin(), rec.end() - 3, b.begin() + kHeaderW);
         preload(h, with_crc(b), at);
       }},
      {"fewer than 9 bits before the CRC field",
       [&] {
         int at = preload(h, session_of(h.table(), random_records(h, 2)), 0);
         const Record r = random_records(h, 1)[0];
         const Bits rec = encode_record(h.table(), r);
         const int len  = kHeaderW + int(rec.size()) + 5 + kCrcW;
         Bits b = data_header(len);
         std::copy(rec.begin(), rec.end(), b.begin() + kHeaderW);
         b[kHeaderW + rec.size() + 2] = 1;
         preload(h, with_crc(b), at);
       }},
  };
  std::vector<Case> all = cases;
  if (!h.table().present(3))
    all.push_back({"record of an absent memory", [&] {
                     Table fake = h.table();
                     fake.set(3, 5, 4);
                     const std::vector<Record> recs = {Record{1, fake.canonical(1, full_repair(h.rng()))},
                                                       Record{3, fake.canonical(3, full_repair(h.rng()))}};
                     preload(h, encode_session(fake, recs), 0);
                   }});
  h.check(all.size() == cases.size() + (h.build() == Build::TABLE ? 1 : 0),
          "absent-memory case runs on the test table only");

  for (const Case& c : all) {
    fresh(h);
    c.build();
    h.reload(c.name);
    h.check(h.model().format_lock() && (h.model().errors() & kErrFormat), "%s: model expects FORMAT",
            c.name);

    // PROGRAM refused until the next load; LOAD reads the same array again
    const Record r = random_records(h, 1, true)[0];
    h.capture(unsigned(r.mem), SigStatus::REPAIRED, r.value);
    h.wait_quiet(50'000);
    const ProgramCheck p = h.program();
    h.check(p.predicted.outcome == PgmResult::REFUSED, "%s: model refuses PROGRAM", c.name);
    h.wait_quiet(50'000);
    h.check_state(c.name);
    h.wr(reg::CMD, reg::CMD_LOAD);
    h.wait_quiet(200'000);
    h.check_state("LOAD after a format error");
  }
}

CM_TEST(load_stray_end, kShort, 100'000) {
  // Stray bits in the header after the last session, blank beyond
  int at = preload(h, session_of(h.table(), random_records(h, 4)), 0);
  at = preload(h, session_of(h.table(), random_records(h, 4)), at);
  h.cells().preload(at + 1);
  h.cells().preload(at + 2);
  h.cells().preload(at + 9);
  h.reload("stray header bits");
  h.check(h.model().stray_end() && h.model().append() == at, "model: STRAY_END at bit %d", at);

  // Programmed bits after a header without marker end the data there too
  h.cells().preload(at + 700);
  h.cells().preload(kChipArray - 1);
  h.reload("stray header bits with programmed bits after them");
  h.check(h.model().stray_end() && h.model().append() == at, "model: STRAY_END at bit %d", at);

  // The next PROGRAM covers them with a filler, and the load finds the session
  const auto recs = random_records(h, 3);
  for (const Record& r : recs) h.capture(unsigned(r.mem), SigStatus::REPAIRED, r.value);
  h.wait_quiet(50'000);
  const ProgramCheck p = h.program();
  h.check(p.predicted.outcome == PgmResult::OK && !p.predicted.fillers.empty(),
          "model: filler then session");
  h.wait_quiet(50'000);
  h.check_state("program over stray bits");
  h.reload("load after the filler");

  // Sessions up to 2040 and a stray bit in the last 8: too short for a header
  fresh(h);
  at = preload(h, session_of(h.table(), random_records(h, 5)), 0);
  if (!h.check(fill_sessions(h, at, 2040), "no record set found to fill up to bit 2040")) return;
  h.cells().preload(2045);
  h.reload("data ends with no room for a header");
  h.check(h.model().append() == 2040 && !h.model().stray_end(), "model: append 2040");
  h.capture(present_mems(h.table()).back(), SigStatus::REPAIRED, full_repair(h.rng()));
  h.wait_quiet(50'000);
  const ProgramCheck q = h.program();
  h.check(q.predicted.no_fit, "model: NO_FIT");
  h.wait_quiet(50'000);
  h.check_state("program into a full array");
}

CM_TEST(load_exact_fit, kShort, 100'000) {
  int at = preload(h, session_of(h.table(), random_records(h, 12, true)), 0);
  at = preload(h, session_of(h.table(), random_records(h, 12)), at);
  if (!h.check(fill_sessions(h, at, kChipArray), "no record set found to fill the array")) return;
  h.reload("last session ends at the last fuse");
  h.check(h.model().append() == kChipArray && h.model().load_ok(), "model: array full and ok");

  // The same session claiming one bit more
  fresh(h);
  at = preload(h, session_of(h.table(), random_records(h, 12, true)), 0);
  at = preload(h, session_of(h.table(), random_records(h, 12)), at);
  while (kChipArray - at > 1000) at = preload(h, session_of(h.table(), records_for_length(h, 500)), at);
  const auto again = records_for_length(h, kChipArray - at);
  if (!h.check(!again.empty(), "no records of %d bits found", kChipArray - at)) return;
  Bits longer = session_of(h.table(), again);
  put_field(longer, kLenPos, uint64_t(longer.size() + 1), kLenW);
  preload(h, longer, at);
  h.reload("last session one bit too long");
  h.check(h.model().format_lock(), "model: format error");
}

// =============================================================================
// Resets during the load and the distribution
// =============================================================================
CM_TEST(load_reset_during, kAll, 200'000) {
  int at = preload(h, session_of(h.table(), random_records(h, 10, true)), 0);
  at = preload(h, session_of(h.table(), random_records(h, 8)), at);
  preload(h, session_of(h.table(), random_records(h, 8)), at);

  // First load to learn its length
  h.rep_pattern(100);
  const uint64_t start = h.power_up();
  h.wait_quiet(200'000);
  const uint64_t span = h.load_done_cycle() - start;
  h.check_state("undisturbed load");

  // Resets at random points of the read passes and of a stalled distribution;
  // the first two hold rst_ni low for the shortest pulse of 2 cycles
  h.rep_pattern(50, 5, 5, 80);
  for (unsigned i = 0; i < 12; ++i) {
    h.power_up(i < 2 ? 2 : 2 + unsigned(h.rand(3)));
    const uint64_t wait = h.rand(i < 6 ? span : span * 4);
    h.cycle(unsigned(wait));
  }
  h.pin_low(2);
  h.cycle(1);
  const uint64_t last = h.power_up();
  h.wait_quiet(400'000);
  h.check_state("load after the resets");
  check_sent_after(h, last, "every valid entry sent again");
}

// =============================================================================
// Load time of a full array at the chip's timing
// =============================================================================
CM_TEST(gl_load_time, kChip, 100'000) {
  int at = preload(h, session_of(h.table(), random_records(h, kNumMems, true)), 0);
  h.check(at == 1266, "model: 32 repairs with every spare are %d bits, expected 1266", at);
  const auto rest = records_for_length(h, kChipArray - at);
  if (!h.check(!rest.empty(), "no records of %d bits found", kChipArray - at)) return;
  preload(h, session_of(h.table(), rest), at);

  h.rep_pattern(100);
  const uint64_t release = h.power_up();
  h.wait_quiet(50'000);
  const uint64_t cycles = h.load_done_cycle() - release;
  h.measure("power-up load of a full array with 32 repairs: %llu cycles (budget %d, model estimate "
            "of the read passes %ld)",
            (unsigned long long)cycles, kLoadBudget, load_cycle_estimate(h.last_load(), h.reset_timing()));
  h.check(h.load_done_cycle() > release && cycles <= uint64_t(kLoadBudget),
          "full-array load took %llu cycles, budget %d", (unsigned long long)cycles, kLoadBudget);
  h.check_state("full array");
  check_sent_once(h, release, "full array");
}

// The format's worst layout: 49 data sessions of one 9-bit record each
CM_TEST(gl_load_time_worst, kChip, 100'000) {
  int at = 0;
  for (int s = 0; s < 49; ++s) {
    const Bits b = session_of(h.table(), {Record{s % kNumMems, 0}});
    h.check(b.size() == 41, "model: one empty record makes a 41-bit session");
    at = preload(h, b, at);
  }
  h.rep_pattern(100);
  const uint64_t release = h.power_up();
  h.wait_quiet(50'000);
  const uint64_t cycles = h.load_done_cycle() - release;
  h.measure("power-up load of 49 data sessions of 41 bits: %llu cycles (budget %d)",
            (unsigned long long)cycles, kLoadBudget);
  h.check(h.load_done_cycle() > release && cycles <= uint64_t(kLoadBudget),
          "worst-layout load took %llu cycles, budget %d", (unsigned long long)cycles, kLoadBudget);
  h.check_state("worst layout");
  check_sent_once(h, release, "worst layout");
}
