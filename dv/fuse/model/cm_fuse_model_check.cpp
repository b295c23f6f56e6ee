// =============================================================================
// cm_fuse_model_check.cpp : self-check of the fuse model and macro
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <random>
#include <regex>
#include <sstream>
#include <string>
#include <vector>

#include "cm_fuse_macro.h"
#include "cm_fuse_model.h"

using namespace cm::fuse;

namespace {

// =============================================================================
// Check bookkeeping
// =============================================================================
int g_passed = 0;
int g_failed = 0;

struct Group {
  std::string name;
  int         checks = 0;
  std::string first_failure;
  int         failures = 0;

  explicit Group(const std::string& n) : name(n) {}

  void expect(bool ok, const std::string& what) {
    ++checks;
    if (!ok) {
      if (failures == 0) first_failure = what;
      ++failures;
    }
  }

  template <typename A, typename B>
  void equal(const A& seen, const B& expected, const std::string& what) {
    const bool ok = seen == static_cast<A>(expected);
    std::ostringstream s;
    if (!ok) s << what << ": seen " << seen << ", expected " << expected;
    expect(ok, s.str());
  }

  ~Group() {
    if (checks == 0) {
      std::printf("FAIL %s: no check ran\n", name.c_str());
      ++g_failed;
    } else if (failures) {
      std::printf("FAIL %s: %d of %d checks, first: %s\n", name.c_str(), failures, checks,
                  first_failure.c_str());
      ++g_failed;
    } else {
      std::printf("PASS %s (%d checks)\n", name.c_str(), checks);
      ++g_passed;
    }
  }
};

// =============================================================================
// Independent helpers
// =============================================================================
// Chip widths typed from the fuse table comments, by memory ID
const int kChipRow[kNumMems] = {8, 8, 8, 8, 8, 10, 10, 9, 11, 11, 14, 11, 10, 10, 9, 9,
                                9, 8, 9, 8, 9, 9,  7,  8, 7,  10, 10, 7,  8,  8,  8, 10};
const int kChipIo[kNumMems]  = {3, 3, 4, 5, 6, 6, 6, 6, 5, 5, 4, 6, 7, 7, 8, 8,
                                8, 8, 6, 5, 7, 7, 6, 3, 7, 5, 5, 5, 7, 5, 5, 6};

// CRC as the remainder of (init * x^n + M(x) * x^16) mod G(x), by long
// division over the whole bit string; zero over a session with its CRC field
// means the check passes
uint16_t poly_remainder(const std::vector<int>& msg) {
  const size_t n = msg.size();
  std::vector<int> a(n + 16, 0);  // a[k] is the coefficient of x^(n + 15 - k)
  for (int i = 0; i < 16; ++i) a[size_t(i)] ^= (0xFFFF >> (15 - i)) & 1;
  for (size_t i = 0; i < n; ++i) a[i] ^= msg[i];
  const int g[17] = {1, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1};  // x^16 + x^12 + x^5 + 1
  for (size_t k = 0; k < n; ++k) {
    if (!a[k]) continue;
    for (int j = 0; j < 17; ++j) a[k + size_t(j)] ^= g[j];
  }
  uint16_t r = 0;
  for (int j = 0; j < 16; ++j) r = uint16_t((r << 1) | a[n + size_t(j)]);
  return r;
}

// Session bits without the void bit
std::vector<int> crc_message(const Bits& bits, size_t pos, int len) {
  std::vector<int> m;
  for (int i = 0; i < len; ++i) {
    if (i != 4) m.push_back(bits[pos + size_t(i)]);
  }
  return m;
}

// Encoder written from the record table, one character per fuse
std::string indep_session(const std::vector<std::pair<int, uint64_t>>& recs, const int* rows,
                          const int* ios) {
  auto field = [](uint64_t v, int w) {
    std::string s;
    for (int i = 0; i < w; ++i) s += ((v >> i) & 1) ? '1' : '0';
    return s;
  };
  std::string body;
  for (const auto& r : recs) {
    const uint64_t v = r.second;
    const unsigned row_en = unsigned(v & 3), io_en = unsigned((v >> 30) & 3);
    body += field(unsigned(r.first), 5);
    body += field(row_en | (io_en << 2), 4);
    if (row_en & 1) body += field((v >> 2) & 0x3FFF, rows[r.first]);
    if (row_en & 2) body += field((v >> 16) & 0x3FFF, rows[r.first]);
    if (io_en & 1) body += field((v >> 32) & 0xFF, ios[r.first]);
    if (io_en & 2) body += field((v >> 40) & 0xFF, ios[r.first]);
  }
  const int len = int(body.size()) + 32;
  std::string s = "1111" + std::string("0") + field(unsigned(len), 11) + body;
  // CRC by the register rule, over everything but the void bit
  unsigned c = 0xFFFF;
  for (size_t i = 0; i < s.size(); ++i) {
    if (i == 4) continue;
    const unsigned d = unsigned(s[i] - '0');
    const unsigned top = (c >> 15) & 1;
    c = (c << 1) & 0xFFFF;
    if (d ^ top) c ^= 0x1021;
  }
  for (int i = 15; i >= 0; --i) s += ((c >> i) & 1) ? '1' : '0';
  return s;
}

Bits to_bits(const std::string& s) {
  Bits b;
  for (char ch : s) b.push_back(ch == '1' ? 1 : 0);
  return b;
}

void place(Bits& array, size_t pos, const Bits& bits) {
  for (size_t i = 0; i < bits.size(); ++i) array[pos + i] = bits[i];
}

Bits session_bits(const std::vector<std::pair<int, uint64_t>>& recs) {
  return to_bits(indep_session(recs, kChipRow, kChipIo));
}

// Random canonical repair of a chip memory, with each spare used at random
uint64_t random_repair(std::mt19937& rng, int mem, bool all_spares = false) {
  const unsigned re = all_spares ? 3u : unsigned(rng() & 3);
  const unsigned ie = all_spares ? 3u : unsigned(rng() & 3);
  const unsigned rm = (1u << kChipRow[mem]) - 1, im = (1u << kChipIo[mem]) - 1;
  return make_repair(re, (re & 1) ? rng() & rm : 0, (re & 2) ? rng() & rm : 0, ie, (ie & 1) ? rng() & im : 0,
                     (ie & 2) ? rng() & im : 0);
}

int popcount(const Bits& b, size_t from = 0, size_t to = ~size_t(0)) {
  int n = 0;
  for (size_t i = from; i < b.size() && i < to; ++i) n += b[i];
  return n;
}

bool bits_equal(const Bits& a, size_t apos, const Bits& b) {
  for (size_t i = 0; i < b.size(); ++i) {
    if (a[apos + i] != b[i]) return false;
  }
  return true;
}

// Filler length by the candidate rule: keep the lower bound when it already
// holds the stray length bits, otherwise take the lowest bit i at which the
// bound has a 0 and above which it holds every stray bit, set it, keep the
// bound's bits above it and put the stray bits below it
int indep_filler(int reach, unsigned ones) {
  const unsigned lo = unsigned(std::max(16, reach));
  if ((lo & ones) == ones) return int(lo);
  for (int i = 0; i < 11; ++i) {
    if (lo & (1u << i)) continue;
    if ((ones >> (i + 1)) & ~(lo >> (i + 1))) continue;
    return int(((lo >> (i + 1)) << (i + 1)) | (1u << i) | (ones & ((1u << i) - 1)));
  }
  return 2048;
}

// Filler length for the header at s of an array as read: the last 1 of
// [s, s + len) and the length-field bits that read 1
int filler_for(const Bits& now, int s, int len) {
  int last = -1;
  for (int b = s; b < s + len; ++b) {
    if (now[size_t(b)]) last = b;
  }
  unsigned ones = 0;
  for (int i = 0; i < 11; ++i) {
    if (now[size_t(s + 5 + i)]) ones |= 1u << i;
  }
  return indep_filler(last - s + 1, ones);
}

// =============================================================================
// Table
// =============================================================================
void check_table(const std::string& pkg_path) {
  Group g("chip fuse table against cm_fuse_chip_pkg");
  std::ifstream in(pkg_path);
  g.expect(bool(in), "cannot open " + pkg_path);
  if (!in) return;
  const std::regex line_re(R"(fuse_entry\(\s*(\d+)\s*,\s*(\d+)\s*\)\s*,?\s*//\s*(\d+))");
  std::string line;
  int found = 0;
  const Table t = Table::chip();
  while (std::getline(in, line)) {
    std::smatch m;
    if (!std::regex_search(line, m, line_re)) continue;
    const int r = std::stoi(m[1]), i = std::stoi(m[2]), id = std::stoi(m[3]);
    ++found;
    g.equal(t[id].row_bits, r, "row bits of memory " + std::to_string(id));
    g.equal(t[id].io_bits, i, "IO bits of memory " + std::to_string(id));
    g.equal(kChipRow[id], r, "check table row bits of memory " + std::to_string(id));
    g.equal(kChipIo[id], i, "check table IO bits of memory " + std::to_string(id));
    g.expect(t[id].present, "memory present");
  }
  g.equal(found, kNumMems, "entries in the package");
}

void check_canonical() {
  Group g("canonical values");
  const Table t = Table::chip();
  // Memory 0: R = 8, I = 3
  const uint64_t raw = make_repair(1, 0x3FFF, 0x1234, 2, 0xFF, 0xFF);
  const uint64_t c   = t.canonical(0, raw);
  g.equal(repair_row_en(c), 1u, "row_en kept");
  g.equal(repair_row(c, 0), 0xFFu, "row 0 cut to 8 bits");
  g.equal(repair_row(c, 1), 0u, "row 1 disabled cleared");
  g.equal(repair_io_en(c), 2u, "io_en kept");
  g.equal(repair_io(c, 0), 0u, "io 0 disabled cleared");
  g.equal(repair_io(c, 1), 7u, "io 1 cut to 3 bits");
  // Bit positions of cm_repair_t
  g.equal(make_repair(0, 1, 0, 0, 0, 0), uint64_t(1) << 2, "row[0] at bit 2");
  g.equal(make_repair(0, 0, 1, 0, 0, 0), uint64_t(1) << 16, "row[1] at bit 16");
  g.equal(make_repair(0, 0, 0, 1, 0, 0), uint64_t(1) << 30, "io_en[0] at bit 30");
  g.equal(make_repair(0, 0, 0, 0, 1, 0), uint64_t(1) << 32, "io_pos[0] at bit 32");
  g.equal(make_repair(0, 0, 0, 0, 0, 1), uint64_t(1) << 40, "io_pos[1] at bit 40");
  g.equal(repair_mask(make_repair(2, 0, 0, 1, 0, 0)), 0x6u, "mask = row_en | io_en << 2");
}

// =============================================================================
// CRC
// =============================================================================
void check_crc() {
  {
    Group g("CRC of a blank body fails for every length 16 to 2047");
    for (int len = kMinLen; len <= kMaxLen; ++len) {
      Bits s(size_t(len), 0);
      Header h;
      h.marker = 0xF;
      h.length = len;
      put_header(s, 0, h);
      // Register after the marker and the length
      uint16_t c = kCrcInit;
      for (int i = 0; i < kHeaderW; ++i) {
        if (i != kVoidPos) c = crc_step(c, s[size_t(i)]);
      }
      g.expect(c != 0, "register zero after the header of length " + std::to_string(len));
      const uint16_t model = session_check(s, 0, len);
      const uint16_t indep = poly_remainder(crc_message(s, 0, len));
      g.expect(model != 0, "blank session of length " + std::to_string(len) + " passes");
      g.expect(model == indep, "model and long division differ at length " + std::to_string(len));
    }
  }
  {
    Group g("CRC field stored from bit 15, session check leaves zero");
    std::mt19937 rng(11);
    for (int trial = 0; trial < 200; ++trial) {
      const int len = 32 + int(rng() % 400);
      Bits s(size_t(len), 0);
      for (auto& b : s) b = uint8_t(rng() & 1);
      Header h;
      h.marker   = 0xF;
      h.void_bit = trial & 1;
      h.length   = len;
      put_header(s, 0, h);
      const uint16_t c = session_crc(s, 0, len);
      for (int i = 0; i < 16; ++i) s[size_t(len - 16 + i)] = uint8_t((c >> (15 - i)) & 1);
      g.equal(session_check(s, 0, len), 0, "model check over a session with its CRC");
      g.equal(poly_remainder(crc_message(s, 0, len)), 0, "long division over a session with its CRC");
      // The void bit is not covered
      s[4] ^= 1;
      g.equal(session_check(s, 0, len), 0, "voiding changes the check");
      // Any single flipped bit other than the void bit fails
      const int flip = int(rng() % unsigned(len));
      if (flip != 4) {
        s[size_t(flip)] ^= 1;
        g.expect(session_check(s, 0, len) != 0, "single bit error passes");
        g.expect(poly_remainder(crc_message(s, 0, len)) != 0, "single bit error passes (division)");
      }
    }
  }
}

// =============================================================================
// Encoding
// =============================================================================
void check_encoding() {
  Group g("encode and decode round trip on random dirty sets");
  const Table t = Table::chip();
  std::mt19937 rng(5);
  for (int trial = 0; trial < 500; ++trial) {
    std::vector<Record> recs;
    std::vector<std::pair<int, uint64_t>> pairs;
    const uint32_t set = trial == 0 ? 0xFFFFFFFFu : uint32_t(rng()) & uint32_t(rng());
    for (int m = 0; m < kNumMems; ++m) {
      if (!(set & (1u << m))) continue;
      const uint64_t v = random_repair(rng, m, trial == 0);
      recs.push_back(Record{m, v});
      pairs.push_back({m, v});
    }
    if (recs.empty()) continue;
    const Bits s    = encode_session(t, recs);
    const Bits want = session_bits(pairs);
    g.equal(int(s.size()), int(want.size()), "session length");
    g.expect(s == want, "session bits differ from the independent encoder");
    g.equal(session_len(t, recs), int(want.size()), "session_len");
    g.equal(session_check(s, 0, int(s.size())), 0, "CRC check");
    const Decoded d = decode_session(t, s, 0, int(s.size()));
    g.expect(!d.format_error, "format error: " + d.why);
    g.equal(d.records.size(), recs.size(), "records decoded");
    for (size_t i = 0; i < d.records.size() && i < recs.size(); ++i) {
      g.equal(d.records[i].mem, recs[i].mem, "decoded memory");
      g.equal(d.records[i].value, recs[i].value, "decoded value");
    }

    // Through capture, program and load
    FuseModel m;
    FuseCells cells;
    m.load(cells);
    for (const auto& r : recs) {
      // A non-canonical value with stray field bits must come out canonical
      uint64_t noisy = r.value;
      if (!(repair_row_en(r.value) & 1)) noisy |= uint64_t(rng() & 0x3FFF) << 2;
      if (!(repair_io_en(r.value) & 2)) noisy |= uint64_t(rng() & 0xFF) << 40;
      m.capture(r.mem, SigStatus::REPAIRED, noisy);
    }
    g.equal(m.dirty_session_len(), int(want.size()), "dirty session length");
    ProgramResult pr = m.program(cells);
    g.equal(int(pr.outcome), int(PgmResult::OK), "program outcome");
    g.expect(bits_equal(cells.normal_bits(), 0, want), "fuses differ from the independent encoder");
    g.equal(popcount(cells.normal_bits()), popcount(want), "no other fuse programmed");
    FuseModel m2;
    LoadResult lr = m2.load(cells);
    g.expect(lr.load_ok, "load not ok");
    for (const auto& r : recs) {
      g.expect(m2.entry(r.mem).valid && !m2.entry(r.mem).dirty && m2.entry(r.mem).pending,
               "entry flags after load");
      g.equal(m2.entry(r.mem).value, r.value, "loaded value");
    }
    g.equal(m2.valid_mask(), set, "valid entries after load");
  }
}

// =============================================================================
// Load cases
// =============================================================================
const uint64_t kA = make_repair(3, 17, 200, 1, 4, 0);  // memory 5: R 10, I 6
const uint64_t kB = make_repair(1, 99, 0, 3, 2, 5);    // memory 7: R 9, I 6
const uint64_t kC = make_repair(2, 0, 511, 2, 0, 63);  // memory 5
const uint64_t kD = make_repair(0, 0, 0, 0, 0, 0);     // empty mask

void expect_restored_bits(Group& g, const Bits& bits, const FuseModel& m, const std::string& what) {
  FuseModel l;
  l.load(bits);
  for (int mem = 0; mem < kNumMems; ++mem) {
    if (!m.entry(mem).valid) continue;
    g.expect(l.entry(mem).valid && l.entry(mem).value == m.entry(mem).value,
             what + ": memory " + std::to_string(mem) + " not restored");
  }
}

void check_load_cases() {
  const int n = kChipArray;
  {
    Group g("load: later record replaces an earlier one, empty mask clears");
    Bits a(size_t(n), 0);
    const Bits s1 = session_bits({{5, kA}, {7, kB}});
    const Bits s2 = session_bits({{5, kC}, {7, kD}});
    place(a, 0, s1);
    place(a, s1.size(), s2);
    FuseModel m;
    LoadResult r = m.load(a);
    g.equal(r.append, int(s1.size() + s2.size()), "append");
    g.equal(r.sessions, 2, "sessions");
    g.equal(r.records, 4, "records");
    g.expect(r.load_ok && !r.stray_end && !r.format_lock, "status");
    g.equal(m.entry(5).value, kC, "memory 5 takes the later value");
    g.expect(m.entry(7).valid, "memory 7 valid");
    g.equal(m.entry(7).value, uint64_t(0), "memory 7 cleared");
    g.equal(m.pending_mask(), (1u << 5) | (1u << 7), "pending after load");
    g.equal(m.dirty_mask(), 0u, "dirty after load");
    g.equal(m.count_reg(), 2u | (4u << 8), "COUNT");
    g.equal(int(r.end), int(LoadEnd::BLANK), "ends at a blank header");
  }
  {
    Group g("load: void session skipped");
    Bits a(size_t(n), 0);
    Bits s1 = session_bits({{5, kA}});
    s1[4] = 1;
    const Bits s2 = session_bits({{7, kB}});
    place(a, 0, s1);
    place(a, s1.size(), s2);
    FuseModel m;
    LoadResult r = m.load(a);
    g.expect(!m.entry(5).valid, "void session loaded");
    g.expect(m.entry(7).valid && m.entry(7).value == kB, "session after the void one");
    g.equal(r.sessions, 2, "sessions");
    g.equal(r.records, 1, "records");
    g.expect(r.load_ok, "load_ok");
    g.equal(r.append, int(s1.size() + s2.size()), "append");
  }
  {
    Group g("load: CRC error skipped, later sessions loaded");
    Bits a(size_t(n), 0);
    Bits s1 = session_bits({{5, kA}});
    s1[20] ^= 1;
    const Bits s2 = session_bits({{7, kB}});
    place(a, 0, s1);
    place(a, s1.size(), s2);
    // Data session shorter than 32 bits
    Bits s3(20, 0);
    Header h;
    h.marker = 0xF;
    h.length = 20;
    put_header(s3, 0, h);
    place(a, s1.size() + s2.size(), s3);
    FuseModel m;
    LoadResult r = m.load(a);
    g.expect(!m.entry(5).valid, "failed session loaded");
    g.expect(m.entry(7).valid && m.entry(7).value == kB, "later session");
    g.equal(r.errors, kErrCrc, "errors");
    g.expect(!r.load_ok, "load_ok with a CRC error");
    g.equal(r.sessions, 3, "sessions");
    g.equal(r.append, int(s1.size() + s2.size() + 20), "append");
    g.expect(!r.format_lock, "format lock");
    g.equal(m.errors(), kErrCrc, "ERROR");

    // Sessions of 30 and 31 bits whose check leaves zero still fail
    for (int slen : {30, 31}) {
      int hits = 0;
      for (unsigned v = 0; v < (1u << (slen - 16)); ++v) {
        Bits s(size_t(slen), 0);
        Header sh;
        sh.marker = 0xF;
        sh.length = slen;
        put_header(s, 0, sh);
        for (int i = 16; i < slen; ++i) s[size_t(i)] = uint8_t((v >> (i - 16)) & 1);
        if (poly_remainder(crc_message(s, 0, slen)) != 0) continue;
        ++hits;
        Bits b(size_t(n), 0);
        place(b, 0, s);
        FuseModel ms;
        LoadResult rs = ms.load(b);
        g.expect(!rs.load_ok && rs.errors == kErrCrc && rs.append == slen && rs.sessions == 1,
                 "short session with a zero check, length " + std::to_string(slen));
      }
      g.expect(hits > 0, "no short session with a zero check of length " + std::to_string(slen));
    }
  }
  {
    Group g("load: format errors");
    struct Case {
      const char* name;
      int         length;
      bool        marker_ok;
    };
    const Bits s1 = session_bits({{5, kA}});
    const int p = int(s1.size());
    const Case cases[] = {{"length below 16", 15, true},
                          {"length past the array", n - p + 1, true},
                          {"void length 0", 0, true}};
    for (const Case& c : cases) {
      Bits a(size_t(n), 0);
      place(a, 0, s1);
      Header h;
      h.marker = c.marker_ok ? 0xF : 0x7;
      h.void_bit = std::string(c.name) == "void length 0";
      h.length = c.length;
      if (std::string(c.name) == "void length 0") h.length = 0;
      put_header(a, size_t(p), h);
      const Bits s3 = session_bits({{7, kB}});
      if (c.length > 16 && p + 60 + int(s3.size()) <= n) place(a, size_t(p + 60), s3);
      FuseModel m;
      m.capture(9, SigStatus::REPAIRED, make_repair(1, 3, 0, 0, 0, 0));
      LoadResult r = m.load(a, true);
      const std::string nm = c.name;
      g.equal(r.append, p, nm + ": append at the bad header");
      g.expect(r.format_lock && m.format_lock(), nm + ": format lock");
      g.expect(!r.load_ok, nm + ": load_ok");
      g.equal(r.errors & kErrFormat, kErrFormat, nm + ": FORMAT");
      g.expect(m.entry(5).valid && !m.entry(7).valid, nm + ": only the session before loaded");
      g.expect(r.discarded && m.discarded(), nm + ": DISCARDED");
      g.equal(r.sessions, 1, nm + ": SESSIONS counts the valid header only");
      g.equal(int(r.end), int(LoadEnd::FORMAT), nm + ": end");
      g.expect(!r.stray_end, nm + ": STRAY_END");
      // PROGRAM refused until the next load
      m.capture(9, SigStatus::REPAIRED, make_repair(1, 3, 0, 0, 0, 0));
      FuseCells cells;
      cells.preload_bits(a);
      ProgramResult pr = m.program(cells);
      g.equal(int(pr.outcome), int(PgmResult::REFUSED), nm + ": program refused");
      g.equal(pr.errors, kErrFormat, nm + ": refusal cause");
      g.equal(cells.total_pulses(), 0L, nm + ": pulses after refusal");
    }
  }
  {
    Group g("load: format errors in the record pass");
    Table t = Table::chip();
    // Record of an absent memory
    Bits a(size_t(n), 0);
    const Bits s1 = session_bits({{5, kA}, {7, kB}});
    place(a, 0, s1);
    t.clear(7);
    FuseModel m(t);
    LoadResult r = m.load(a);
    g.expect(r.format_lock, "absent memory: format lock");
    g.equal(r.append, 0, "absent memory: append at the header");
    g.expect(m.entry(5).valid, "absent memory: record before it written");
    g.equal(r.records, 1, "absent memory: records");

    // Record into the CRC field: declare a shorter session and fix its CRC
    for (int cut : {1, 8, 20}) {
      Bits b(size_t(n), 0);
      Bits s = session_bits({{5, kA}});
      const int len = int(s.size()) - cut;
      Bits s2(s.begin(), s.begin() + (len - 16));
      s2.resize(size_t(len), 0);
      Header h;
      h.marker = 0xF;
      h.length = len;
      put_header(s2, 0, h);
      const uint16_t c = session_crc(s2, 0, len);
      for (int i = 0; i < 16; ++i) s2[size_t(len - 16 + i)] = uint8_t((c >> (15 - i)) & 1);
      place(b, 0, s2);
      FuseModel m2;
      LoadResult r2 = m2.load(b);
      g.expect(r2.format_lock && (r2.errors & kErrFormat), "record into the CRC field, cut " + std::to_string(cut));
      g.expect(!m2.entry(5).valid, "cut record written");
    }
    // 0 to 8 bits left after a whole record: 0 is the normal end, 1 to 8
    // are format errors and the record before them stays
    for (int spare = 0; spare <= 8; ++spare) {
      Bits b(size_t(n), 0);
      const Bits first = session_bits({{3, make_repair(1, 7, 0, 0, 0, 0)}});
      place(b, 0, first);
      const int p = int(first.size());
      Bits s = session_bits({{5, kA}});
      const int len = int(s.size()) + spare;
      Bits s2(s.begin(), s.end() - 16);
      s2.resize(size_t(len), 0);
      for (int i = 0; i < spare; ++i) s2[size_t(len - 16 - spare + i)] = uint8_t(i & 1);
      Header h;
      h.marker = 0xF;
      h.length = len;
      put_header(s2, 0, h);
      const uint16_t c = session_crc(s2, 0, len);
      for (int i = 0; i < 16; ++i) s2[size_t(len - 16 + i)] = uint8_t((c >> (15 - i)) & 1);
      place(b, size_t(p), s2);
      FuseModel m2;
      LoadResult r2 = m2.load(b);
      const std::string at = std::to_string(spare) + " bits left";
      g.equal(poly_remainder(crc_message(b, size_t(p), len)), 0, at + ": test premise, CRC passes");
      g.expect(r2.format_lock == (spare > 0), at + ": format lock");
      g.equal(r2.errors, spare > 0 ? kErrFormat : 0u, at + ": errors");
      g.equal(r2.append, spare > 0 ? p : p + len, at + ": append");
      g.expect(m2.entry(3).valid && m2.entry(5).valid && m2.entry(5).value == kA, at + ": records before stay");
      g.equal(r2.records, 2, at + ": RECORDS");
      g.equal(r2.sessions, 2, at + ": SESSIONS");
    }
  }
  {
    Group g("load: stray end");
    Bits a(size_t(n), 0);
    const Bits s1 = session_bits({{5, kA}});
    place(a, 0, s1);
    const int p = int(s1.size());
    a[size_t(p + 2)] = 1;
    a[size_t(p + 9)] = 1;
    FuseModel m;
    LoadResult r = m.load(a);
    g.expect(r.stray_end && m.stray_end(), "STRAY_END");
    g.expect(r.load_ok && !r.format_lock, "load_ok");
    g.equal(r.append, p, "append at the stray header");
    g.equal(r.errors, 0u, "errors");
    g.equal(r.sessions, 1, "sessions");
    // Stray bits at bit 0 of a blank array
    Bits b(size_t(n), 0);
    b[0] = 1;
    FuseModel m2;
    LoadResult r2 = m2.load(b);
    g.expect(r2.stray_end && r2.append == 0 && r2.load_ok, "stray bit 0");
    // A stray bit after a blank header is not looked at
    Bits c(size_t(n), 0);
    place(c, 0, s1);
    c[size_t(p + 40)] = 1;
    FuseModel m3;
    LoadResult r3 = m3.load(c);
    g.expect(!r3.stray_end && r3.append == p && r3.load_ok, "stray bit after a blank header");

    // Marker not all ones ends the data whatever follows: a valid session,
    // a cut header with a length, or stray bits to the end of the array
    for (unsigned marker : {0x7u, 0x0u, 0xEu}) {
      Bits d(size_t(n), 0);
      place(d, 0, s1);
      Header h;
      h.marker   = marker;
      h.void_bit = marker == 0;
      h.length   = 48;
      put_header(d, size_t(p), h);
      place(d, size_t(p + 48), session_bits({{7, kB}}));
      for (int b = n - 20; b < n; ++b) d[size_t(b)] = 1;
      FuseModel m4;
      m4.capture(9, SigStatus::REPAIRED, make_repair(1, 3, 0, 0, 0, 0));
      LoadResult r4 = m4.load(d, true);
      const std::string at = "marker " + std::to_string(marker) + " with data after it";
      g.equal(int(r4.end), int(LoadEnd::STRAY), at + ": end");
      g.expect(r4.stray_end && m4.stray_end(), at + ": STRAY_END");
      g.equal(r4.errors, 0u, at + ": errors");
      g.expect(r4.load_ok && !r4.format_lock && !m4.format_lock(), at + ": load_ok, no format lock");
      g.equal(r4.append, p, at + ": append");
      g.equal(r4.sessions, 1, at + ": SESSIONS");
      g.expect(m4.entry(5).valid && !m4.entry(7).valid, at + ": session after it not loaded");
      // PROGRAM is not refused
      FuseCells cells;
      cells.preload_bits(d);
      m4.capture(9, SigStatus::REPAIRED, make_repair(1, 3, 0, 0, 0, 0));
      ProgramResult pr = m4.program(cells);
      g.equal(int(pr.outcome), int(PgmResult::OK), at + ": PROGRAM covers it");
      expect_restored_bits(g, cells.normal_bits(), m4, at);
    }
  }
  {
    Group g("load: full array and blank array");
    // Void sessions to the end, the last one ending exactly at ARRAY_BITS
    Bits a(size_t(n), 0);
    const Bits s1 = session_bits({{5, kA}});
    place(a, 0, s1);
    int p = int(s1.size());
    int voids = 0;
    while (p < n) {
      const int len = std::min(kMaxLen, n - p);
      Header h;
      h.marker = 0xF;
      h.void_bit = true;
      h.length = len;
      put_header(a, size_t(p), h);
      p += len;
      ++voids;
    }
    FuseModel m;
    LoadResult r = m.load(a);
    g.equal(r.append, n, "append at the array end");
    g.equal(int(r.end), int(LoadEnd::ARRAY_END), "ends at the array end");
    g.equal(r.sessions, 1 + voids, "sessions");
    g.expect(r.load_ok && m.entry(5).value == kA, "contents");
    // The next PROGRAM does not fit
    FuseCells cells;
    cells.preload_bits(a);
    m.capture(3, SigStatus::REPAIRED, make_repair(1, 1, 0, 0, 0, 0));
    ProgramResult pr = m.program(cells);
    g.expect(pr.no_fit && (pr.errors & kErrNoFit), "NO_FIT on a full array");
    g.equal(int(pr.outcome), int(PgmResult::REFUSED), "outcome of NO_FIT");
    g.equal(cells.total_pulses(), 0L, "pulses");

    // A session ending 8 bits before the end: P + 16 exceeds the array
    Bits b(size_t(n), 0);
    place(b, 0, s1);
    Header h;
    h.marker = 0xF;
    h.void_bit = true;
    h.length = n - 8 - int(s1.size());
    put_header(b, s1.size(), h);
    FuseModel m2;
    LoadResult r2 = m2.load(b);
    g.equal(r2.append, n - 8, "append 8 bits before the end");
    g.equal(int(r2.end), int(LoadEnd::ARRAY_END), "P + 16 past the array");

    FuseModel m3;
    LoadResult r3 = m3.load(Bits(size_t(n), 0));
    g.expect(r3.append == 0 && r3.load_ok && r3.sessions == 0 && r3.pending == 0, "blank array");
  }
  {
    Group g("load time at the chip's timing");
    // 32 repairs in one session, then void sessions to the end of the array
    std::mt19937 rng(3);
    std::vector<std::pair<int, uint64_t>> all;
    for (int mem = 0; mem < kNumMems; ++mem) all.push_back({mem, random_repair(rng, mem, true)});
    Bits a(size_t(kChipArray), 0);
    const Bits s = session_bits(all);
    place(a, 0, s);
    // Fill the rest with a second data session of repeated records
    std::vector<std::pair<int, uint64_t>> more;
    int len = 32;
    for (int mem = 0; len + 45 < kChipArray - int(s.size()) && mem < kNumMems; ++mem) {
      more.push_back({mem, all[size_t(mem)].second});
      len += 9 + 2 * kChipRow[mem] + 2 * kChipIo[mem];
    }
    const Bits s2 = session_bits(more);
    place(a, s.size(), s2);
    FuseModel m;
    LoadResult r = m.load(a);
    const long est = load_cycle_estimate(r, m.timing());
    std::printf("INFO load of %d bits in %zu sessions, %d records: about %ld cycles (budget %d)\n",
                r.append, r.list.size(), r.records, est, kLoadBudget);
    g.expect(r.load_ok && r.records == int(all.size() + more.size()), "load of the timing array");
    // Read time by hand: two passes over the sessions at max(5 cycles a word, 1 a bit)
    g.expect(est >= 2 * r.append && est < kLoadBudget - 3 * 32, "estimate within the budget");

    // One 1,266-bit session and void sessions to the end, and the worst
    // layout, 49 data sessions of 41 bits
    Bits v(size_t(kChipArray), 0);
    std::vector<std::pair<int, uint64_t>> full;
    for (int mem = 0; mem < kNumMems; ++mem) full.push_back({mem, all[size_t(mem)].second});
    const Bits sf = session_bits(full);
    place(v, 0, sf);
    for (int q = int(sf.size()); q < kChipArray;) {
      Header h;
      h.marker   = 0xF;
      h.void_bit = true;
      h.length   = std::min(kMaxLen, kChipArray - q);
      put_header(v, size_t(q), h);
      q += h.length;
    }
    FuseModel mv;
    LoadResult rv = mv.load(v);
    const long est_v = load_cycle_estimate(rv, mv.timing());
    Bits w(size_t(kChipArray), 0);
    int q = 0;
    for (int k = 0; k < 49; ++k) {
      const Bits s41 = session_bits({{k % kNumMems, make_repair(0, 0, 0, 0, 0, 0)}});
      place(w, size_t(q), s41);
      q += int(s41.size());
    }
    FuseModel mw;
    LoadResult rw = mw.load(w);
    const long est_w = load_cycle_estimate(rw, mw.timing());
    std::printf("INFO load of one 1266-bit session and void sessions: about %ld cycles\n", est_v);
    std::printf("INFO load of 49 data sessions of 41 bits: about %ld cycles\n", est_w);
    g.expect(rv.load_ok && rv.records == kNumMems && rv.append == kChipArray, "full session layout");
    g.expect(rw.load_ok && rw.records == 49 && rw.sessions == 49 && rw.append == 49 * 41, "worst layout");
    g.expect(est_v < kLoadBudget - 3 * 32 && est_w < kLoadBudget - 3 * 32, "spec layouts within the budget");
  }
}

// =============================================================================
// Program cases
// =============================================================================
struct Setup {
  FuseModel model;
  FuseCells cells;
  Setup() : cells(kChipArray) {}
};

// Captures three repairs after a power-up load of the given cells
void capture_three(FuseModel& m) {
  m.capture(2, SigStatus::REPAIRED, make_repair(3, 12, 250, 1, 9, 0));
  m.capture(10, SigStatus::REPAIRED, make_repair(1, 0x2ABC, 0, 3, 5, 11));
  m.capture(30, SigStatus::REPAIRED, make_repair(2, 0, 77, 2, 0, 19));
}

std::vector<std::pair<int, uint64_t>> three_pairs(const FuseModel& m) {
  return {{2, m.entry(2).value}, {10, m.entry(10).value}, {30, m.entry(30).value}};
}

void expect_restored(Group& g, const FuseCells& cells, const FuseModel& m, const std::string& what) {
  FuseModel l;
  l.load(cells);
  for (int mem = 0; mem < kNumMems; ++mem) {
    if (!m.entry(mem).valid) continue;
    g.expect(l.entry(mem).valid && l.entry(mem).value == m.entry(mem).value,
             what + ": memory " + std::to_string(mem) + " not restored");
  }
}

bool pulses_inside(const ProgramResult& r, const std::vector<std::pair<int, int>>& ranges) {
  for (const PulseRec& p : r.pulse_log) {
    bool ok = false;
    for (const auto& rg : ranges) {
      if (p.bit >= rg.first && p.bit < rg.second) ok = true;
    }
    if (!ok) return false;
  }
  return true;
}

int ones(int v) {
  int n = 0;
  for (; v; v >>= 1) n += v & 1;
  return n;
}

void check_program_clean() {
  Group g("program: clean array, then a second session");
  Setup s;
  s.model.load(s.cells);
  capture_three(s.model);
  const Bits want = session_bits(three_pairs(s.model));
  const int len = int(want.size());
  ProgramResult r = s.model.program(s.cells);
  g.equal(int(r.outcome), int(PgmResult::OK), "outcome");
  g.equal(r.append, len, "append");
  g.equal(r.last_len, len, "LAST_LEN");
  g.equal(r.sessions, 1, "sessions");
  g.equal(r.records, 3, "records");
  g.equal(r.pulses, popcount(want), "pulses, one per 1 bit");
  g.equal(r.retries, 0, "retries");
  g.equal(s.model.dirty_mask(), 0u, "dirty cleared");
  g.expect(bits_equal(s.cells.normal_bits(), 0, want), "fuses");
  g.equal(popcount(s.cells.normal_bits()), popcount(want), "only the session programmed");
  g.equal(s.model.pulses_reg(), uint32_t(popcount(want)), "PULSES register");
  g.expect(r.enabled && r.headers == 1 && !r.ambiguous, "program enable raised for one header");
  // Length bits first, then the marker, then the body in ascending order
  bool order_ok = r.pulse_log.size() >= 4;
  int marker_at = -1;
  for (size_t i = 0; i < r.pulse_log.size(); ++i) {
    if (r.pulse_log[i].bit < 4 && marker_at < 0) marker_at = int(i);
    if (i > 0 && r.pulse_log[i].step == PgmStep::SESSION_BODY && r.pulse_log[i].bit <= r.pulse_log[i - 1].bit &&
        r.pulse_log[i - 1].step == PgmStep::SESSION_BODY) {
      order_ok = false;
    }
  }
  g.equal(marker_at, ones(len), "marker pulsed after the length bits");
  g.expect(order_ok, "body pulses ascending");
  expect_restored(g, s.cells, s.model, "first session");

  // A second PROGRAM with nothing dirty
  ProgramResult r0 = s.model.program(s.cells);
  g.equal(int(r0.outcome), int(PgmResult::NOTHING), "nothing dirty");
  g.equal(r0.pulses, 0, "no pulse when nothing is dirty");
  g.expect(!r0.enabled, "program enable raised with nothing dirty");

  // Another capture and a second session after the first
  s.model.capture(2, SigStatus::REPAIRED, make_repair(1, 13, 0, 0, 0, 0));
  s.model.capture(2, SigStatus::REPAIRED, make_repair(1, 13, 0, 0, 0, 0));
  const Bits want2 = session_bits({{2, s.model.entry(2).value}});
  ProgramResult r2 = s.model.program(s.cells);
  g.equal(int(r2.outcome), int(PgmResult::OK), "second outcome");
  g.equal(r2.start, len, "second session start");
  g.equal(r2.append, len + int(want2.size()), "second append");
  g.expect(bits_equal(s.cells.normal_bits(), size_t(len), want2), "second session fuses");
  expect_restored(g, s.cells, s.model, "second session");
  FuseModel l;
  LoadResult lr = l.load(s.cells);
  g.equal(lr.sessions, 2, "sessions at the next load");
  g.equal(lr.records, 4, "records at the next load");
}

void check_program_weak() {
  Group g("program: weak fuses need 2 and 3 pulses");
  Setup s;
  s.model.load(s.cells);
  capture_three(s.model);
  const Bits want = session_bits(three_pairs(s.model));
  // Two 1 bits of the body, one needing 2 pulses and one 3
  std::vector<int> body_ones;
  for (int i = 16; i < int(want.size()); ++i) {
    if (want[size_t(i)]) body_ones.push_back(i);
  }
  const int w2 = body_ones[1], w3 = body_ones[body_ones.size() / 2];
  s.cells.set_weak(w2, 2);
  s.cells.set_weak(w3, 3);
  // A weak length bit as well
  int len_bit = -1;
  for (int i = 0; i < 11; ++i) {
    if (int(want.size()) & (1 << i)) len_bit = 5 + i;
  }
  s.cells.set_weak(len_bit, 2);
  ProgramResult r = s.model.program(s.cells);
  g.equal(int(r.outcome), int(PgmResult::OK), "outcome");
  g.equal(r.pulses, popcount(want) + 1 + 2 + 1, "pulses");
  g.equal(r.retries, 4, "retries");
  g.equal(s.cells.pulses(w3), 3, "pulses of the 3-pulse fuse");
  g.expect(s.cells.margin_bits() == s.cells.normal_bits(), "every fuse strong after programming");
  g.expect(bits_equal(s.cells.margin_bits(), 0, want), "fuses");
  expect_restored(g, s.cells, s.model, "weak");

  // A fuse that needs more pulses than the limit fails, reads 1 at a normal read
  Setup t;
  t.model.load(t.cells);
  capture_three(t.model);
  t.cells.set_weak(w2, 4);
  ProgramResult f = t.model.program(t.cells);
  g.equal(int(f.outcome), int(PgmResult::FAILED), "over the limit: outcome");
  g.equal(f.failed_bit, w2, "over the limit: failed bit");
  g.equal(t.cells.pulses(w2), 3, "over the limit: pulses of the fuse");
  g.equal(f.errors, kErrProgram, "over the limit: errors");
  g.expect(f.voided && t.cells.read(4, true), "over the limit: voided");
  g.equal(f.append, int(want.size()), "over the limit: append past the voided session");
  g.equal(f.sessions, 1, "over the limit: P moved past the session");
  g.equal(t.model.dirty_mask(), (1u << 2) | (1u << 10) | (1u << 30), "over the limit: dirty kept");
  // Limit of 4 lets the same fuse program
  Setup u;
  u.model.load(u.cells);
  capture_three(u.model);
  u.cells.set_weak(w2, 4);
  u.model.timing().pulse_limit = 4;
  ProgramResult ok4 = u.model.program(u.cells);
  g.equal(int(ok4.outcome), int(PgmResult::OK), "limit 4: outcome");
  g.equal(ok4.retries, 3, "limit 4: retries");
  // Limit 0 acts as 1
  Setup v;
  v.model.load(v.cells);
  capture_three(v.model);
  v.cells.set_weak(w2, 2);
  v.model.timing().pulse_limit = 0;
  ProgramResult l0 = v.model.program(v.cells);
  g.equal(int(l0.outcome), int(PgmResult::FAILED), "limit 0: outcome");
  g.equal(v.cells.pulses(w2), 1, "limit 0: one pulse");
}

void check_program_dead() {
  // Dead fuse in the header's length: the marker is never started
  {
    Group g("program: dead fuse in the header length");
    Setup s;
    s.model.load(s.cells);
    capture_three(s.model);
    const int len = s.model.dirty_session_len();
    int dead = -1;
    for (int i = 0; i < 11; ++i) {
      if ((len & (1 << i)) && i != 4) dead = 5 + i;  // keep bit 4 (length 16) usable
    }
    s.cells.set_dead(dead);
    ProgramResult r = s.model.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::FAILED), "outcome");
    g.equal(r.failed_bit, dead, "failed bit");
    g.equal(r.errors, kErrProgram, "errors");
    g.equal(r.append, 0, "append stays at the header");
    g.expect(!s.model.closed(), "not closed");
    g.expect(s.cells.read(4, false), "void bit programmed");
    for (int i = 0; i < 4; ++i) g.expect(!s.cells.read(i, false), "marker bit programmed");
    g.expect(pulses_inside(r, {{0, 16}}), "pulse outside the header");
    g.equal(r.sessions, 0, "sessions: P did not move");
    g.equal(s.model.failed_header(), 0, "failed header noted");
    g.expect(r.enabled, "program enable raised");

    // The next load ends at the stray header, the next PROGRAM covers it
    FuseModel m2;
    LoadResult lr = m2.load(s.cells);
    g.expect(lr.stray_end && lr.append == 0 && lr.load_ok, "next load: stray end");
    capture_three(m2);
    const Bits now = s.cells.normal_bits();
    const int filler_len = filler_for(now, 0, len);
    ProgramResult r2 = m2.program(s.cells);
    g.equal(int(r2.outcome), int(PgmResult::OK), "second outcome");
    g.equal(int(r2.fillers.size()), 1, "one filler");
    if (!r2.fillers.empty()) g.equal(r2.fillers[0].len, filler_len, "filler length");
    g.equal(r2.start, filler_len, "session after the filler");
    g.equal(r2.sessions, 2, "filler and session counted");
    const Header fh = read_header(s.cells.normal_bits(), 0);
    g.expect(fh.marker == 0xF && fh.void_bit && fh.length == filler_len, "filler header");
    g.expect(pulses_inside(r2, {{0, 16}, {filler_len, filler_len + len}}), "pulse outside filler and session");
    g.equal(popcount(s.cells.normal_bits(), 16, size_t(filler_len)), 0, "filler body untouched");
    expect_restored(g, s.cells, m2, "after filler");
    FuseModel m3;
    LoadResult lr3 = m3.load(s.cells);
    g.expect(lr3.sessions == 2 && lr3.load_ok && !lr3.stray_end, "final load");
  }
  // Dead fuse in the marker
  {
    Group g("program: dead fuse in the marker");
    Setup s;
    s.model.load(s.cells);
    capture_three(s.model);
    const int len = s.model.dirty_session_len();
    s.cells.set_dead(2);
    ProgramResult r = s.model.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::FAILED), "outcome");
    g.equal(r.failed_bit, 2, "failed bit");
    g.equal(r.append, 0, "append");
    const Header h = read_header(s.cells.normal_bits(), 0);
    g.expect(h.length == len && h.void_bit && h.marker == 0xB, "header as left");
    g.equal(s.cells.pulses(2), 3, "pulses of the dead fuse");
    // The marker of any header at 0 stays incomplete, so every PROGRAM fails
    FuseModel m2;
    LoadResult lr = m2.load(s.cells);
    g.expect(lr.stray_end && lr.append == 0, "next load: stray end");
    capture_three(m2);
    ProgramResult r2 = m2.program(s.cells);
    g.equal(int(r2.outcome), int(PgmResult::FAILED), "second program fails on the filler");
    g.equal(int(r2.fillers.size()), 1, "filler tried");
    g.equal(r2.append, 0, "append");
    g.expect(pulses_inside(r2, {{0, 16}}), "pulse outside the filler header");
    g.equal(r2.sessions, 0, "failed filler not counted");
    g.expect(!r2.closed && !m2.closed(), "first failure at 0 since the load: not closed");
    g.equal(r2.errors, kErrProgram, "errors");
    if (!r2.fillers.empty()) g.equal(r2.fillers[0].len, filler_for(s.cells.normal_bits(), 0, len), "filler length");
    // A second header failure at 0 before a load closes the array
    ProgramResult r3 = m2.program(s.cells);
    g.equal(int(r3.outcome), int(PgmResult::FAILED), "second failure: outcome");
    g.expect(r3.closed && m2.closed(), "second failure at 0 closes");
    g.equal(r3.errors, kErrProgram | kErrClosed, "second failure: errors");
    g.equal(r3.append, 0, "second failure: append");
    ProgramResult r4 = m2.program(s.cells);
    g.equal(int(r4.outcome), int(PgmResult::REFUSED), "closed: refused");
    g.equal(r4.errors, kErrClosed, "closed: CLOSED");
    g.expect(!r4.enabled && r4.pulses == 0, "closed: nothing blown");
    // A load opens it again and forgets the failure
    LoadResult l2 = m2.load(s.cells);
    g.expect(!m2.closed() && m2.failed_header() < 0 && l2.stray_end, "load reopens");
    capture_three(m2);
    ProgramResult r5 = m2.program(s.cells);
    g.equal(int(r5.outcome), int(PgmResult::FAILED), "after the load: outcome");
    g.expect(!r5.closed, "after the load: first failure again");
  }
  // Dead fuse in the body
  {
    Group g("program: dead fuse in the body");
    Setup s;
    s.model.load(s.cells);
    s.model.capture(4, SigStatus::REPAIRED, make_repair(1, 5, 0, 0, 0, 0));
    const Bits first = session_bits({{4, s.model.entry(4).value}});
    s.model.program(s.cells);
    const int p = int(first.size());
    capture_three(s.model);
    const Bits want = session_bits(three_pairs(s.model));
    int dead = -1;
    for (int i = 40; i < int(want.size()); ++i) {
      if (want[size_t(i)]) { dead = p + i; break; }
    }
    s.cells.set_dead(dead);
    ProgramResult r = s.model.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::FAILED), "outcome");
    g.equal(r.failed_bit, dead, "failed bit");
    g.equal(r.errors, kErrProgram, "errors");
    g.equal(r.append, p + int(want.size()), "append past the voided session");
    g.expect(r.voided && s.cells.read(p + 4, true), "voided");
    g.equal(s.model.dirty_mask(), (1u << 2) | (1u << 10) | (1u << 30), "dirty kept");
    g.equal(r.last_len, p, "LAST_LEN unchanged");
    g.equal(r.sessions, 1, "P moved past the session");
    g.equal(r.records, 0, "no records");
    g.expect(pulses_inside(r, {{p, p + int(want.size())}}), "pulse outside the session");
    g.expect(r.pulse_log.back().bit == p + 4 && r.pulse_log.back().step == PgmStep::VOID_BIT, "void pulse last");
    int after = 0;
    for (const PulseRec& pr : r.pulse_log) {
      if (pr.bit > (dead | 7) && pr.step != PgmStep::VOID_BIT) ++after;
    }
    g.equal(after, 0, "pulses after the failed word");
    FuseModel m2;
    LoadResult lr = m2.load(s.cells);
    g.expect(lr.load_ok && lr.sessions == 2 && lr.append == r.append, "next load skips the void session");
    g.expect(m2.entry(4).valid && !m2.entry(2).valid, "next load contents");
    // Programmed again after the voided session
    ProgramResult r2 = s.model.program(s.cells);
    g.equal(int(r2.outcome), int(PgmResult::OK), "retry outcome");
    g.equal(r2.start, r.append, "retry start");
    expect_restored(g, s.cells, s.model, "retry");
  }
}

void check_program_stray() {
  {
    Group g("program: stray bit at bit 0");
    Setup s;
    s.cells.set_stray(0);
    LoadResult lr = s.model.load(s.cells);
    g.expect(lr.stray_end && lr.append == 0, "load");
    capture_three(s.model);
    const int len = s.model.dirty_session_len();
    ProgramResult r = s.model.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::OK), "outcome");
    g.equal(int(r.fillers.size()), 1, "one filler");
    g.equal(r.start, 16, "session after a 16-bit filler");
    g.equal(r.append, 16 + len, "append");
    g.equal(r.sessions, 2, "sessions");
    g.equal(r.pulses, 3 + 1 + 1 + popcount(session_bits(three_pairs(s.model))), "pulses");
    const Header h = read_header(s.cells.normal_bits(), 0);
    g.expect(h.marker == 0xF && h.void_bit && h.length == 16, "filler header");
    g.equal(s.cells.pulses(0), 0, "stray bit not pulsed");
    expect_restored(g, s.cells, s.model, "stray at 0");
  }
  {
    Group g("program: stray bit inside the next session's range");
    Setup s;
    s.model.capture(4, SigStatus::REPAIRED, make_repair(1, 5, 0, 0, 0, 0));
    s.model.program(s.cells);
    const int p = s.model.append();
    // Past the blank header at p, so the load does not see it
    s.cells.set_stray(p + 30);
    FuseModel m;
    LoadResult lr = m.load(s.cells);
    g.expect(!lr.stray_end && lr.load_ok && lr.append == p, "load ends at the blank header");
    capture_three(m);
    const int len = m.dirty_session_len();
    ProgramResult r = m.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::OK), "outcome");
    g.equal(int(r.fillers.size()), 1, "one filler");
    if (!r.fillers.empty()) g.equal(r.fillers[0].len, 31, "filler length reaches past the stray bit");
    g.equal(r.start, p + 31, "session start");
    g.equal(r.append, p + 31 + len, "append");
    g.expect(pulses_inside(r, {{p, p + 16}, {p + 31, p + 31 + len}}), "pulse outside filler and session");
    g.equal(s.cells.pulses(p + 30), 0, "stray bit pulsed");
    expect_restored(g, s.cells, m, "after filler");
    FuseModel l;
    LoadResult l2 = l.load(s.cells);
    g.expect(l2.sessions == 3 && l2.load_ok && l2.append == p + 31 + len, "final load");
  }
  {
    Group g("program: stray bit in the filler's length field");
    Setup s;
    s.model.capture(4, SigStatus::REPAIRED, make_repair(1, 5, 0, 0, 0, 0));
    s.model.program(s.cells);
    const int p = s.model.append();
    // Length bit 5 (32) of the header at p
    s.cells.set_stray(p + 5 + 5);
    FuseModel m;
    LoadResult lr = m.load(s.cells);
    g.expect(lr.stray_end && lr.load_ok && lr.append == p, "load ends at the stray header");
    capture_three(m);
    const int len = m.dirty_session_len();
    ProgramResult r = m.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::OK), "outcome");
    g.equal(int(r.fillers.size()), 1, "one filler");
    if (!r.fillers.empty()) g.equal(r.fillers[0].len, 32, "filler length: smallest at least 16 holding 32");
    g.equal(indep_filler(11, 32), 32, "independent filler length");
    g.equal(r.start, p + 32, "session start");
    g.equal(r.append, p + 32 + len, "append");
    g.equal(r.pulses, 1 + 4 + popcount(session_bits(three_pairs(m))), "pulses: void and marker");
    const Header h = read_header(s.cells.normal_bits(), size_t(p));
    g.expect(h.marker == 0xF && h.void_bit && h.length == 32, "filler header");
    expect_restored(g, s.cells, m, "after filler");
  }
  {
    Group g("program: stray bit past a blank header, two fillers");
    Setup s;
    s.model.load(s.cells);
    capture_three(s.model);
    const int len = s.model.dirty_session_len();
    // The first range [0, len) holds bit 20, the range after the first filler
    // [21, 21 + len) holds bit len + 5
    s.cells.set_stray(20);
    s.cells.set_stray(len + 5);
    ProgramResult r = s.model.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::OK), "outcome");
    g.equal(int(r.fillers.size()), 2, "two fillers");
    if (r.fillers.size() == 2) {
      g.equal(r.fillers[0].pos, 0, "first filler at 0");
      g.equal(r.fillers[0].len, 21, "first filler length");
      g.equal(r.fillers[1].pos, 21, "second filler at 21");
      g.equal(r.fillers[1].len, len - 15, "second filler length");
    }
    g.equal(r.start, len + 6, "session start");
    g.equal(r.sessions, 3, "sessions");
    expect_restored(g, s.cells, s.model, "two fillers");
  }
  {
    Group g("program: no fit");
    // Session too long for the space left
    Setup s;
    Bits a(size_t(kChipArray), 0);
    Header h;
    h.marker = 0xF;
    h.void_bit = true;
    h.length = 2000;
    put_header(a, 0, h);
    s.cells.preload_bits(a);
    s.model.load(s.cells);
    capture_three(s.model);
    const int len = s.model.dirty_session_len();
    g.expect(2000 + len > kChipArray, "test premise");
    ProgramResult r = s.model.program(s.cells);
    g.expect(r.no_fit && r.errors == kErrNoFit && r.pulses == 0 && r.append == 2000, "session does not fit");
    g.equal(int(r.outcome), int(PgmResult::REFUSED), "session does not fit: outcome");
    g.expect(!r.enabled, "session does not fit: program enable");
    // The session fits, but not with its filler
    Setup t;
    Bits b(size_t(kChipArray), 0);
    h.length = 2048 - 2 * len + 10;
    put_header(b, 0, h);
    t.cells.preload_bits(b);
    t.cells.set_stray(h.length + len - 1);
    t.model.load(t.cells);
    capture_three(t.model);
    ProgramResult r2 = t.model.program(t.cells);
    g.expect(r2.no_fit && r2.errors == kErrNoFit, "filler does not fit");
    g.equal(r2.pulses, 0, "no pulse");
    g.equal(r2.append, h.length, "append unchanged");
    g.equal(int(r2.outcome), int(PgmResult::REFUSED), "outcome");
    g.expect(!r2.enabled, "program enable with no header");
    // The longest session of any table is 32 * 53 + 32 bits, so only the
    // array size can make it not fit; a 1,024-bit array does
    Setup u;
    u.model = FuseModel(Table::uniform(14, 8), 1024);
    u.cells = FuseCells(1024);
    u.model.load(u.cells);
    for (int mem = 0; mem < kNumMems; ++mem) {
      u.model.capture(mem, SigStatus::REPAIRED, make_repair(3, 1, 2, 3, 3, 4));
    }
    g.equal(u.model.dirty_session_len(), 32 * 53 + 32, "longest session of a uniform table");
    ProgramResult r3 = u.model.program(u.cells);
    g.expect(r3.no_fit && r3.pulses == 0 && r3.append == 0, "longest session in a 1,024-bit array");
    g.equal(int(r3.outcome), int(PgmResult::REFUSED), "longest session: outcome");
  }
}

void check_program_refused() {
  Group g("program: refusals");
  Setup s;
  s.model.load(s.cells);
  capture_three(s.model);
  ProgramStim st;
  st.supply_ok = false;
  ProgramResult r = s.model.program(s.cells, st);
  g.equal(int(r.outcome), int(PgmResult::REFUSED), "no supply");
  g.equal(r.errors, kErrNoSupply, "NO_SUPPLY");
  g.equal(s.cells.total_pulses(), 0L, "no pulse");
  g.equal(s.model.dirty_mask(), (1u << 2) | (1u << 10) | (1u << 30), "dirty kept");
  g.expect(!r.enabled, "program enable");

  // Supply low and a format lock: both bits
  Bits a(size_t(kChipArray), 0);
  Header h;
  h.marker = 0xF;
  h.length = 3;
  put_header(a, 0, h);
  FuseCells bad;
  bad.preload_bits(a);
  FuseModel f;
  f.load(bad);
  capture_three(f);
  ProgramResult rf = f.program(bad, st);
  g.equal(int(rf.outcome), int(PgmResult::REFUSED), "supply and format: outcome");
  g.equal(rf.errors, kErrNoSupply | kErrFormat, "supply and format: both causes");
  f.clear_errors(kErrMask);
  ProgramResult rf2 = f.program(bad);
  g.equal(rf2.errors, kErrFormat, "format only");
  g.equal(f.errors(), kErrFormat, "ERROR after a refusal");

  // Supply low and a closed array: both bits
  Setup c;
  c.model.load(c.cells);
  capture_three(c.model);
  c.cells.set_dead(1);
  c.model.program(c.cells);
  ProgramResult second = c.model.program(c.cells);
  g.expect(second.closed, "test premise: closed");
  ProgramResult rc = c.model.program(c.cells, st);
  g.equal(int(rc.outcome), int(PgmResult::REFUSED), "supply and closed: outcome");
  g.equal(rc.errors, kErrNoSupply | kErrClosed, "supply and closed: both causes");
  g.equal(int(c.model.pgm_result()), int(PgmResult::REFUSED), "PGM_RESULT");
}

void check_program_abort_supply() {
  Setup base;
  base.model.load(base.cells);
  capture_three(base.model);
  const int len      = base.model.dirty_session_len();
  const Bits want    = session_bits(three_pairs(base.model));
  const int hdr      = ones(len) + 4;
  {
    Group g("abort before the first pulse");
    Setup s = base;
    ProgramStim st;
    st.abort_pulse = -1;
    ProgramResult r = s.model.program(s.cells, st);
    g.equal(int(r.outcome), int(PgmResult::ABORTED), "outcome");
    g.equal(r.pulses, 0, "pulses");
    g.equal(r.append, 0, "append");
    g.equal(r.sessions, 0, "sessions");
    g.equal(s.model.dirty_mask(), base.model.dirty_mask(), "dirty kept");
    g.expect(!r.enabled && r.headers == 0, "program enable left low");
    g.equal(s.cells.total_pulses(), 0L, "fuses");
    Setup t = base;
    ProgramStim h0;
    h0.abort_before_header = 0;
    ProgramResult r0 = t.model.program(t.cells, h0);
    g.expect(r0.outcome == PgmResult::ABORTED && r0.pulses == 0 && !r0.enabled, "before header 0");
  }
  {
    Group g("abort during the session header");
    for (int k : {0, hdr - 1}) {
      Setup s = base;
      ProgramStim st;
      st.abort_pulse = k;
      ProgramResult r = s.model.program(s.cells, st);
      const std::string at = " (pulse " + std::to_string(k) + ")";
      g.equal(int(r.outcome), int(PgmResult::ABORTED), "outcome" + at);
      g.equal(r.pulses, hdr + 1, "header finished and void bit" + at);
      g.equal(r.append, len, "append past the session" + at);
      g.expect(r.voided, "voided" + at);
      g.equal(r.sessions, 1, "sessions" + at);
      g.expect(!r.ambiguous, "ambiguous" + at);
      g.equal(r.errors, 0u, "errors" + at);
      const Header h = read_header(s.cells.normal_bits(), 0);
      g.expect(h.marker == 0xF && h.void_bit && h.length == len, "header" + at);
      FuseModel l;
      LoadResult lr = l.load(s.cells);
      g.expect(lr.load_ok && lr.append == len && lr.pending == 0, "next load skips it" + at);
    }
  }
  {
    Group g("abort during the body");
    const int body_ones = popcount(want) - hdr;
    for (int k : {hdr, hdr + 7, hdr + body_ones - 1}) {
      Setup s = base;
      ProgramStim st;
      st.abort_pulse = k;
      ProgramResult r = s.model.program(s.cells, st);
      const std::string at = " (pulse " + std::to_string(k) + ")";
      g.equal(r.append, len, "append" + at);
      g.equal(r.sessions, 1, "sessions" + at);
      g.expect(!r.ambiguous, "ambiguous" + at);
      FuseModel l;
      LoadResult lr = l.load(s.cells);
      if (k == hdr + body_ones - 1) {
        // No further pulse is needed after the last one: the session ends OK
        g.equal(int(r.outcome), int(PgmResult::OK), "outcome" + at);
        g.equal(r.pulses, k + 1, "no void pulse" + at);
        g.expect(!s.cells.read(4, true), "void bit left blank" + at);
        g.equal(s.model.last_len(), len, "LAST_LEN" + at);
        g.equal(r.records, 3, "records" + at);
        g.equal(s.model.dirty_mask(), 0u, "dirty cleared" + at);
        g.expect(lr.load_ok && lr.records == 3 && lr.append == len, "next load" + at);
        continue;
      }
      g.equal(int(r.outcome), int(PgmResult::ABORTED), "outcome" + at);
      g.equal(r.pulses, k + 2, "pulse in progress finished, then the void bit" + at);
      g.expect(s.cells.read(4, true), "void bit" + at);
      g.equal(s.model.last_len(), 0, "LAST_LEN" + at);
      g.equal(r.records, 0, "records" + at);
      g.equal(s.model.dirty_mask(), base.model.dirty_mask(), "dirty kept" + at);
      g.expect(lr.load_ok && lr.records == 0 && lr.append == len, "next load" + at);
    }
  }
  {
    Group g("abort during a filler");
    Setup s = base;
    s.cells.set_stray(0);
    ProgramStim st;
    st.abort_pulse = 1;
    ProgramResult r = s.model.program(s.cells, st);
    g.equal(int(r.outcome), int(PgmResult::ABORTED), "outcome");
    g.equal(r.pulses, 5, "filler finished: void, length bit 4, three marker bits");
    g.equal(r.append, 16, "append includes the filler");
    g.equal(r.sessions, 1, "filler counted");
    g.equal(s.model.dirty_mask(), base.model.dirty_mask(), "dirty kept");
    g.expect(r.enabled && r.headers == 1, "one header");
    FuseModel l;
    LoadResult lr = l.load(s.cells);
    g.expect(lr.load_ok && lr.append == 16 && !lr.stray_end, "next load");
  }
  {
    Group g("supply lost before a pulse");
    // In the body: no void bit, the partial session fails its CRC
    Setup s = base;
    ProgramStim st;
    st.supply_fail_pulse = hdr + 3;
    ProgramResult r = s.model.program(s.cells, st);
    g.equal(int(r.outcome), int(PgmResult::FAILED), "body: outcome");
    g.equal(r.errors, kErrNoSupply, "body: errors");
    g.equal(r.pulses, hdr + 3, "body: pulses");
    g.expect(!r.voided && !s.cells.read(4, false), "body: not voided");
    g.equal(r.append, len, "body: append past the session");
    g.equal(r.sessions, 1, "body: P moved past the session");
    FuseModel l;
    LoadResult lr = l.load(s.cells);
    g.expect(!lr.load_ok && (lr.errors & kErrCrc) && lr.append == len, "body: next load fails the CRC");
    // Before the first header pulse: nothing blown, P stays
    Setup t = base;
    st.supply_fail_pulse = 0;
    ProgramResult r2 = t.model.program(t.cells, st);
    g.equal(int(r2.outcome), int(PgmResult::FAILED), "start: outcome");
    g.equal(r2.pulses, 0, "start: pulses");
    g.equal(r2.append, 0, "start: append");
    g.equal(r2.errors, kErrNoSupply, "start: errors");
    g.expect(r2.enabled, "start: program enable raised for the header");
    g.equal(t.model.failed_header(), -1, "start: a supply loss is not a failed fuse");
    // A second supply loss at the same S leaves the array open
    ProgramResult r2b = t.model.program(t.cells, st);
    g.equal(int(r2b.outcome), int(PgmResult::FAILED), "start again: outcome");
    g.expect(!r2b.closed, "start again: not closed");
    g.equal(r2b.errors, kErrNoSupply, "start again: errors");
    // In the header's length: stray header, next load ends there
    Setup u = base;
    st.supply_fail_pulse = 1;
    ProgramResult r3 = u.model.program(u.cells, st);
    g.equal(r3.append, 0, "length: append");
    g.expect(!u.model.closed(), "length: not closed");
    FuseModel l3;
    LoadResult lr3 = l3.load(u.cells);
    g.expect(lr3.stray_end && lr3.append == 0, "length: next load stray end");
  }
  {
    Group g("failed header leaves P at S whatever follows, a second failure closes");
    Setup s = base;
    s.cells.set_dead(1);
    s.cells.set_stray(1500);
    ProgramResult r = s.model.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::FAILED), "outcome");
    g.expect(!r.closed && !s.model.closed(), "not closed by bits after it");
    g.equal(r.errors, kErrProgram, "errors");
    g.equal(r.append, 0, "append stays");
    ProgramResult r2 = s.model.program(s.cells);
    g.equal(int(r2.outcome), int(PgmResult::FAILED), "second: outcome");
    g.equal(int(r2.fillers.size()), 1, "second: a filler at the failed header");
    g.expect(r2.closed && s.model.closed(), "second: closed");
    g.equal(r2.errors, kErrProgram | kErrClosed, "second: errors");
    ProgramResult r3 = s.model.program(s.cells);
    g.equal(int(r3.outcome), int(PgmResult::REFUSED), "refused when closed");
    g.equal(r3.errors, kErrClosed, "CLOSED");
  }
}

// =============================================================================
// Rules changed by the design review
// =============================================================================
void check_filler_rule() {
  {
    Group g("filler length: smallest value holding the stray length bits");
    const int reaches[] = {1, 16, 17, 31, 40, 100, 513, 1023, 1024, 1025, 2000, 2047};
    int mismatches = 0;
    for (unsigned ones = 0; ones < 2048; ++ones) {
      for (int reach : reaches) {
        if (filler_length(reach, ones) != indep_filler(reach, ones)) ++mismatches;
      }
    }
    g.equal(mismatches, 0, "mismatches over every length-field pattern");
    std::mt19937 rng(17);
    for (int trial = 0; trial < 100000; ++trial) {
      const int reach      = 1 + int(rng() % 2047);
      const unsigned ones  = unsigned(rng() & rng() & 0x7FF);
      const int f          = filler_length(reach, ones);
      if (f != indep_filler(reach, ones)) ++mismatches;
      if (f < std::max(16, reach) || f > kMaxLen || (unsigned(f) & ones) != ones) ++mismatches;
    }
    g.equal(mismatches, 0, "mismatches over random bounds");
    g.equal(filler_length(40, 16), 48, "bound 40 with length bit 16: 48, not the OR 56");
    g.equal(filler_length(16, 32), 32, "bound 16 with length bit 32");
    g.equal(filler_length(16, 1024), 1024, "length bit 1024 makes the filler 1024 long");
    g.equal(filler_length(1100, 1024), 1100, "bound above 1024 already holds it");
    g.equal(filler_length(17, 0), 17, "no stray length bit");
    g.equal(filler_length(3, 0), 16, "at least 16");
    g.equal(filler_length(2047, 5), 2047, "largest length");
  }
  {
    Group g("program: filler is the smallest superset, not an OR");
    Setup s;
    s.model.capture(4, SigStatus::REPAIRED, make_repair(1, 5, 0, 0, 0, 0));
    s.model.program(s.cells);
    const int p = s.model.append();
    // Length weight 16 at p + 9 and a bit at p + 39: at least 40 holding 16
    s.cells.set_stray(p + 9);
    s.cells.set_stray(p + 39);
    FuseModel m;
    LoadResult lr = m.load(s.cells);
    g.expect(lr.stray_end && lr.append == p, "load ends at the stray header");
    capture_three(m);
    const int len = m.dirty_session_len();
    g.expect(len > 40, "test premise: session reaches past p + 39");
    const int want_f = filler_for(s.cells.normal_bits(), p, len);
    g.equal(want_f, 48, "independent filler length");
    ProgramResult r = m.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::OK), "outcome");
    g.equal(int(r.fillers.size()), 1, "one filler");
    if (!r.fillers.empty()) g.equal(r.fillers[0].len, want_f, "filler length");
    g.equal(r.start, p + want_f, "session start");
    g.equal(r.pulses, 1 + 1 + 4 + popcount(session_bits(three_pairs(m))), "pulses: void, length 32, marker");
    const Header h = read_header(s.cells.normal_bits(), size_t(p));
    g.expect(h.marker == 0xF && h.void_bit && h.length == want_f, "filler header");
    expect_restored(g, s.cells, m, "after the filler");
  }
  {
    Group g("program: stray bit at bit 15 of a header position");
    Setup s;
    s.model.capture(4, SigStatus::REPAIRED, make_repair(1, 5, 0, 0, 0, 0));
    s.model.program(s.cells);
    const int p = s.model.append();
    s.cells.set_stray(p + 15);
    FuseModel m;
    LoadResult lr = m.load(s.cells);
    g.expect(lr.stray_end && lr.append == p, "load ends at the stray header");
    capture_three(m);
    const int len = m.dirty_session_len();
    const int want_f = filler_for(s.cells.normal_bits(), p, len);
    g.equal(want_f, 1024, "independent filler length");
    ProgramResult r = m.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::OK), "outcome");
    if (!r.fillers.empty()) g.equal(r.fillers[0].len, 1024, "filler length");
    g.equal(r.start, p + 1024, "session start");
    expect_restored(g, s.cells, m, "after the long filler");

    // Where 1,024 bits and the session do not fit: REFUSED with NO_FIT
    Setup t;
    Bits a(size_t(kChipArray), 0);
    Header v;
    v.marker   = 0xF;
    v.void_bit = true;
    v.length   = 1100;
    put_header(a, 0, v);
    t.cells.preload_bits(a);
    t.cells.set_stray(1100 + 15);
    t.model.load(t.cells);
    capture_three(t.model);
    ProgramResult r2 = t.model.program(t.cells);
    g.equal(int(r2.outcome), int(PgmResult::REFUSED), "no room: outcome");
    g.equal(r2.errors, kErrNoFit, "no room: NO_FIT");
    g.expect(r2.pulses == 0 && !r2.enabled && r2.fillers.empty() && r2.append == 1100, "no room: nothing blown");
  }
  {
    Group g("program: NO_FIT after a filler keeps the filler");
    FuseModel probe;
    probe.load(FuseCells());
    capture_three(probe);
    const int len = probe.dirty_session_len();
    const int lv  = kChipArray - 21 - len - 10;
    Setup s;
    Bits a(size_t(kChipArray), 0);
    Header v;
    v.marker   = 0xF;
    v.void_bit = true;
    v.length   = lv;
    put_header(a, 0, v);
    s.cells.preload_bits(a);
    s.cells.set_stray(lv + 20);
    s.cells.set_stray(lv + 21 + len - 1);
    s.model.load(s.cells);
    capture_three(s.model);
    const uint32_t dirty = s.model.dirty_mask();
    ProgramResult r = s.model.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::REFUSED), "outcome");
    g.equal(r.errors, kErrNoFit, "errors");
    g.expect(r.no_fit, "no_fit");
    g.equal(int(r.fillers.size()), 1, "one filler placed");
    if (!r.fillers.empty()) {
      g.expect(r.fillers[0].ok && r.fillers[0].pos == lv && r.fillers[0].len == 21, "filler at the old P");
    }
    g.equal(r.append, lv + 21, "P includes the filler");
    g.equal(r.sessions, 1, "filler counted");
    g.equal(r.pulses, 1 + ones(21) + 4, "filler pulses");
    g.expect(r.enabled, "program enable raised");
    g.equal(s.model.dirty_mask(), dirty, "dirty kept");
    FuseModel l;
    LoadResult lr = l.load(s.cells);
    g.expect(lr.load_ok && lr.append == lv + 21 && lr.sessions == 2, "next load skips the filler");
  }
}

void check_failure_rules() {
  Setup base;
  base.model.load(base.cells);
  capture_three(base.model);
  const int len   = base.model.dirty_session_len();
  const Bits want = session_bits(three_pairs(base.model));
  const int hdr   = ones(len) + 4;
  int first_body_one = -1;
  for (int i = kHeaderW; i < len; ++i) {
    if (want[size_t(i)]) { first_body_one = i; break; }
  }
  {
    Group g("failure read-back is a margin read");
    Setup s = base;
    s.cells.set_weak(3, 7);
    ProgramResult r = s.model.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::FAILED), "outcome");
    g.equal(r.failed_bit, 3, "failed bit");
    g.equal(r.errors, kErrProgram, "errors");
    const Header normal = read_header(s.cells.normal_bits(), 0);
    g.expect(normal.marker == 0xF && normal.length == len, "test premise: a normal read sees a whole header");
    g.equal(r.append, 0, "P stays at S");
    g.equal(r.sessions, 0, "sessions");
    g.equal(s.model.failed_header(), 0, "failed header noted");
    // The load reads normally, sees the void header and skips it
    FuseModel l;
    LoadResult lr = l.load(s.cells);
    g.expect(lr.load_ok && lr.append == len && lr.sessions == 1 && !lr.stray_end, "next load");
  }
  {
    Group g("failure read-back: all-ones marker with an invalid length closes");
    // Stray marker bits at 0 of a fresh controller, and a dead length bit of
    // the 16-bit filler (length weight 16 at bit 9)
    FuseModel m;
    FuseCells c;
    for (int b = 0; b < 4; ++b) c.set_stray(b);
    c.set_dead(9);
    capture_three(m);
    ProgramResult r = m.program(c);
    g.equal(int(r.outcome), int(PgmResult::FAILED), "outcome");
    g.equal(int(r.fillers.size()), 1, "filler tried");
    if (!r.fillers.empty()) g.equal(r.fillers[0].len, indep_filler(4, 0), "filler length");
    g.equal(r.failed_bit, 9, "failed bit");
    g.expect(r.closed && m.closed(), "closed");
    g.equal(r.errors, kErrProgram | kErrClosed, "errors");
    g.equal(r.append, 0, "append");
    g.equal(r.sessions, 0, "sessions");
  }
  {
    Group g("void-bit failure is ignored");
    // Failure path: the body fails and the void bit is dead
    Setup s = base;
    s.cells.set_dead(kVoidPos);
    s.cells.set_dead(first_body_one);
    ProgramResult r = s.model.program(s.cells);
    g.equal(int(r.outcome), int(PgmResult::FAILED), "failure path: outcome");
    g.equal(r.errors, kErrProgram, "failure path: errors");
    g.expect(!r.voided, "failure path: voided");
    g.equal(r.append, len, "failure path: P past the session");
    g.equal(r.sessions, 1, "failure path: sessions");
    FuseModel l;
    LoadResult lr = l.load(s.cells);
    g.expect(!lr.load_ok && lr.errors == kErrCrc && lr.append == len, "failure path: next load fails the CRC");

    // Abort path
    Setup t = base;
    t.cells.set_dead(kVoidPos);
    ProgramStim st;
    st.abort_pulse = hdr;
    ProgramResult ra = t.model.program(t.cells, st);
    g.equal(int(ra.outcome), int(PgmResult::ABORTED), "abort path: outcome");
    g.equal(ra.errors, 0u, "abort path: errors");
    g.expect(!ra.voided, "abort path: voided");
    g.equal(ra.append, len, "abort path: P past the session");
    g.equal(ra.sessions, 1, "abort path: sessions");
    g.equal(t.cells.pulses(kVoidPos), 3, "abort path: void bit tried to the limit");
    FuseModel l2;
    LoadResult lr2 = l2.load(t.cells);
    g.expect(!lr2.load_ok && lr2.errors == kErrCrc && lr2.append == len, "abort path: next load fails the CRC");

    // Abort path with supply-good low before the void pulse
    Setup u = base;
    st.supply_fail_pulse = hdr + 1;
    ProgramResult rs = u.model.program(u.cells, st);
    g.equal(int(rs.outcome), int(PgmResult::ABORTED), "abort and supply: outcome");
    g.equal(rs.errors, 0u, "abort and supply: errors");
    g.expect(!rs.voided && rs.pulses == hdr + 1, "abort and supply: no void pulse");
  }
}

void check_abort_rules() {
  Setup base;
  base.model.load(base.cells);
  capture_three(base.model);
  const int len = base.model.dirty_session_len();
  const Bits want = session_bits(three_pairs(base.model));
  const int hdr   = ones(len) + 4;
  {
    Group g("abort: cases without effect");
    Setup clean = base;
    ProgramResult rc = clean.model.program(clean.cells);

    // After the last word is verified
    Setup s = base;
    ProgramStim st;
    st.abort_after_last_word = true;
    ProgramResult r = s.model.program(s.cells, st);
    g.equal(int(r.outcome), int(PgmResult::OK), "after the last word: outcome");
    g.equal(r.pulses, rc.pulses, "after the last word: pulses");
    g.equal(r.append, len, "after the last word: append");
    g.expect(!r.ambiguous, "after the last word: ambiguous");
    g.equal(s.model.dirty_mask(), 0u, "after the last word: dirty cleared");

    // During the failure handling: on the void pulse of a failed body
    int dead = -1;
    for (int i = 40; i < len; ++i) {
      if (want[size_t(i)]) { dead = i; break; }
    }
    Setup f1 = base;
    f1.cells.set_dead(dead);
    ProgramResult rf = f1.model.program(f1.cells);
    int void_pulse = -1;
    for (size_t i = 0; i < rf.pulse_log.size(); ++i) {
      if (rf.pulse_log[i].step == PgmStep::VOID_BIT) void_pulse = int(i);
    }
    g.expect(void_pulse > 0, "test premise: a void pulse");
    Setup f2 = base;
    f2.cells.set_dead(dead);
    ProgramStim sf;
    sf.abort_pulse = void_pulse;
    ProgramResult rf2 = f2.model.program(f2.cells, sf);
    g.equal(int(rf2.outcome), int(PgmResult::FAILED), "during failure handling: outcome");
    g.equal(rf2.errors, rf.errors, "during failure handling: errors");
    g.equal(rf2.append, rf.append, "during failure handling: append");
    g.equal(rf2.pulses, rf.pulses, "during failure handling: pulses");

    // Nothing dirty, and a refusal
    FuseModel idle;
    idle.load(FuseCells());
    FuseCells blank;
    ProgramStim sa;
    sa.abort_pulse = -1;
    g.equal(int(idle.program(blank, sa).outcome), int(PgmResult::NOTHING), "nothing dirty");
    Setup n = base;
    sa.supply_ok = false;
    ProgramResult rn = n.model.program(n.cells, sa);
    g.equal(int(rn.outcome), int(PgmResult::REFUSED), "refused");
    g.equal(rn.errors, kErrNoSupply, "refused: errors");

    // Before a header that is never reached
    Setup h1 = base;
    ProgramStim sh;
    sh.abort_before_header = 1;
    ProgramResult rh = h1.model.program(h1.cells, sh);
    g.equal(int(rh.outcome), int(PgmResult::OK), "before a second header that does not exist");
  }
  {
    Group g("abort: before a header after a filler");
    Setup s = base;
    s.cells.set_stray(0);
    ProgramStim st;
    st.abort_before_header = 1;
    ProgramResult r = s.model.program(s.cells, st);
    g.equal(int(r.outcome), int(PgmResult::ABORTED), "outcome");
    g.equal(r.append, 16, "P past the filler");
    g.equal(r.sessions, 1, "filler counted");
    g.equal(r.pulses, 5, "filler pulses only");
    g.expect(r.enabled && r.headers == 1, "program enable raised for the filler");
    g.equal(r.errors, 0u, "errors");

    // Two fillers: an ABORT before the second
    Setup t = base;
    t.cells.set_stray(20);
    t.cells.set_stray(len + 5);
    ProgramResult r2 = t.model.program(t.cells, st);
    g.equal(int(r2.outcome), int(PgmResult::ABORTED), "second filler: outcome");
    g.equal(r2.append, 21, "second filler: P past the first");
    g.equal(int(r2.fillers.size()), 1, "second filler: not started");
  }
  {
    Group g("abort: a header that fails while it is finished");
    Setup s = base;
    s.cells.set_dead(2);
    ProgramStim st;
    st.abort_pulse = 0;
    ProgramResult r = s.model.program(s.cells, st);
    g.equal(int(r.outcome), int(PgmResult::FAILED), "session header: outcome");
    g.equal(r.errors, kErrProgram, "session header: errors");
    g.equal(r.append, 0, "session header: P stays");

    Setup t = base;
    t.cells.set_stray(0);
    t.cells.set_dead(2);
    ProgramResult r2 = t.model.program(t.cells, st);
    g.equal(int(r2.outcome), int(PgmResult::FAILED), "filler: outcome");
    g.equal(int(r2.fillers.size()), 1, "filler: tried");
    g.equal(r2.append, 0, "filler: P stays");

    Setup u = base;
    ProgramStim ss;
    ss.abort_pulse       = 0;
    ss.supply_fail_pulse = 2;
    ProgramResult r3 = u.model.program(u.cells, ss);
    g.equal(int(r3.outcome), int(PgmResult::FAILED), "supply loss: outcome");
    g.equal(r3.errors, kErrNoSupply, "supply loss: errors");
  }
  {
    Group g("abort: final rules of the safe points");
    Setup clean = base;
    ProgramResult rc = clean.model.program(clean.cells);
    int mid = -1;
    for (size_t i = size_t(hdr); i + 1 < rc.pulse_log.size(); ++i) {
      if (rc.pulse_log[i].bit / 8 == rc.pulse_log[i + 1].bit / 8) { mid = int(i); break; }
    }
    g.expect(mid >= hdr, "test premise: two body pulses in one word");
    Setup s = base;
    ProgramStim st;
    st.abort_pulse = mid;
    ProgramResult r = s.model.program(s.cells, st);
    g.expect(r.outcome == PgmResult::ABORTED && !r.ambiguous && r.pulses == mid + 2,
             "mid-round pulse: ABORTED before the next pulse");
    Setup t = base;
    st.abort_pulse = int(rc.pulse_log.size()) - 1;
    ProgramResult rl = t.model.program(t.cells, st);
    g.expect(rl.outcome == PgmResult::OK && !rl.ambiguous && rl.pulses == rc.pulses,
             "last pulse: no further pulse needed, OK");
    g.equal(t.model.dirty_mask(), 0u, "last pulse: dirty cleared");

    // During the header's first margin read, before its first pulse
    Setup u = base;
    ProgramStim sa;
    sa.abort_before_action = 1;
    ProgramResult ra = u.model.program(u.cells, sa);
    g.expect(ra.outcome == PgmResult::ABORTED && ra.pulses == hdr + 1 && ra.voided && ra.append == len,
             "header margin read: header finished and voided");
    Setup u0 = base;
    ProgramStim sp;
    sp.abort_before_pulse = 0;
    ProgramResult rp = u0.model.program(u0.cells, sp);
    g.expect(rp.outcome == PgmResult::ABORTED && rp.pulses == hdr + 1 && rp.voided, "before pulse 0: same");
    Setup u1 = base;
    sa.abort_before_action = 0;
    ProgramResult r0 = u1.model.program(u1.cells, sa);
    g.expect(r0.outcome == PgmResult::ABORTED && r0.pulses == 0 && !r0.enabled && r0.append == 0,
             "before action 0: ends at the start of the header");

    // Before the first margin read of the second body word operation
    int body_op = -1, body_pulses_before = 0;
    for (const ActionRec& a : rc.action_log) {
      if (a.step != PgmStep::SESSION_BODY) {
        if (a.pulse) ++body_pulses_before;
        continue;
      }
      if (body_op < 0) {
        body_op = a.op;
      } else if (a.op != body_op) {
        body_op = a.op;
        break;
      }
      if (a.pulse) ++body_pulses_before;
    }
    Setup w = base;
    ProgramStim so;
    so.abort_before_op = body_op;
    ProgramResult ro = w.model.program(w.cells, so);
    g.expect(ro.outcome == PgmResult::ABORTED && ro.pulses == body_pulses_before + 1 && ro.voided,
             "before a body word operation: voided before its first pulse");

    // ABORT and supply-good low at the same body pulse: flagged
    Setup x = base;
    ProgramStim sx;
    sx.abort_pulse       = hdr + 1;
    sx.supply_fail_pulse = hdr + 2;
    ProgramResult rx = x.model.program(x.cells, sx);
    g.expect(rx.outcome == PgmResult::ABORTED && rx.ambiguous, "ABORT and supply low: ABORTED and flagged");

    // A body word that then fails: FAILED
    int last_first = -1;
    for (int i = len - 1; i >= kHeaderW; --i) {
      if (want[size_t(i)]) { last_first = i; break; }
    }
    Setup yy = base;
    yy.cells.set_weak(last_first, 9);
    ProgramStim sy;
    sy.abort_pulse = rc.pulses + 1;  // the third pulse of the weak fuse, the last the limit allows
    ProgramResult ry = yy.model.program(yy.cells, sy);
    g.expect(ry.outcome == PgmResult::FAILED && (ry.errors & kErrProgram), "word failing after the ABORT: FAILED");
    Setup yz = base;
    yz.cells.set_weak(last_first, 9);
    sy.abort_pulse = rc.pulses - 1;  // the weak fuse's first pulse, before its retries
    ProgramResult rz = yz.model.program(yz.cells, sy);
    g.expect(rz.outcome == PgmResult::ABORTED && rz.pulses == rc.pulses + 1, "retry pulse is a safe point");
  }
  {
    Group g("abort: filler, blank check and refusals");
    // Filler finished, then the blank check, then the session header's start
    Setup s = base;
    s.cells.set_stray(20);
    ProgramStim st;
    st.abort_before_action = 1;
    ProgramResult r = s.model.program(s.cells, st);
    g.equal(int(r.outcome), int(PgmResult::ABORTED), "filler: outcome");
    g.equal(r.append, 21, "filler: P past it");
    g.equal(r.sessions, 1, "filler: counted");
    // The blank check after the filler needs a filler that does not fit
    const int room = kChipArray - len - 60;
    FuseCells c;
    Bits v(size_t(kHeaderW), 0);
    Header x;
    x.marker   = 0xF;
    x.void_bit = true;
    x.length   = room;
    put_header(v, 0, x);
    c.preload_bits(v);
    FuseModel m;
    m.load(c);
    capture_three(m);
    c.set_stray(room + 20);
    c.set_stray(room + 21 + len - 3);
    ProgramResult rn = m.program(c, st);
    g.equal(int(rn.outcome), int(PgmResult::REFUSED), "no fit after the filler: outcome");
    g.expect(rn.no_fit && rn.fillers.size() == 1 && rn.fillers[0].ok && rn.append == room + 21,
             "no fit after the filler: NO_FIT, the filler stays");
    // ABORT in the blank check when no filler fits: REFUSED stands
    FuseCells c2;
    x.length = kChipArray - len - 20;
    put_header(v, 0, x);
    c2.preload_bits(v);
    FuseModel m2;
    m2.load(c2);
    capture_three(m2);
    c2.set_stray(x.length + 30);
    ProgramStim s0;
    s0.abort_before_action = 0;
    ProgramResult r2 = m2.program(c2, s0);
    g.expect(r2.outcome == PgmResult::REFUSED && r2.no_fit && r2.pulses == 0, "blank check: REFUSED stands");
  }
  {
    Group g("abort: every action of a filler and a session against the rules");
    // The abort rules read again over the actions of the run without an
    // ABORT. At the start of a header the sequence ends. Inside a header the
    // header is finished, and a filler then ends at the next header while a
    // session is voided. In the body the session is voided before the next
    // pulse, and without a further pulse it ends OK.
    for (int layout = 0; layout < 2; ++layout) {
      Setup plan = base;
      if (layout) plan.cells.set_stray(20);
      const FuseCells cells0 = plan.cells;
      ProgramResult rc = plan.model.program(plan.cells);
      const auto& log  = rc.action_log;
      const int n      = int(log.size());
      int mismatches   = 0;
      std::string first;
      for (int k = 0; k <= n; ++k) {
        PgmResult want = PgmResult::OK;
        int want_pulses = rc.pulses;
        auto pulses_before = [&](int i) {
          int p = 0;
          for (int j = 0; j < i; ++j) p += log[size_t(j)].pulse;
          return p;
        };
        if (k < n) {
          const ActionRec& a = log[size_t(k)];
          const bool header  = a.step == PgmStep::FILLER_HEADER || a.step == PgmStep::SESSION_HEADER;
          const bool start   = header && (k == 0 || log[size_t(k - 1)].step != a.step);
          if (start) {
            want        = PgmResult::ABORTED;
            want_pulses = pulses_before(k);
          } else if (a.step == PgmStep::FILLER_HEADER) {
            int end = k;
            while (end < n && log[size_t(end)].step == PgmStep::FILLER_HEADER) ++end;
            want        = PgmResult::ABORTED;
            want_pulses = pulses_before(end);
          } else {
            int p = k;
            while (p < n && !(log[size_t(p)].pulse && log[size_t(p)].step == PgmStep::SESSION_BODY)) ++p;
            if (p < n) {
              want        = PgmResult::ABORTED;
              want_pulses = pulses_before(p) + 1;
            }
          }
        }
        Setup s = base;
        s.cells = cells0;
        ProgramStim st;
        st.abort_before_action = k;
        const ProgramResult r = s.model.program(s.cells, st);
        if (r.outcome != want || r.pulses != want_pulses) {
          if (!mismatches)
            first = "layout " + std::to_string(layout) + " action " + std::to_string(k) + ": " +
                    pgm_result_name(r.outcome) + " with " + std::to_string(r.pulses) + " pulses, rules " +
                    pgm_result_name(want) + " with " + std::to_string(want_pulses);
          ++mismatches;
        }
        g.expect(r.outcome == want && r.pulses == want_pulses, first);
      }
    }
  }
}

void check_counters() {
  Group g("counters: SESSIONS and RECORDS add to the load's counts");
  const int n = kChipArray;
  Bits a(size_t(n), 0);
  const Bits s1 = session_bits({{3, make_repair(1, 7, 0, 0, 0, 0)}});
  const Bits s2 = session_bits({{5, kA}, {7, kB}});
  place(a, 0, s1);
  place(a, s1.size(), s2);
  const int p = int(s1.size() + s2.size());
  FuseCells c;
  c.preload_bits(a);
  c.set_stray(p + 30);
  FuseModel m;
  m.load(c);
  g.equal(m.count_reg(), 2u | (3u << 8), "after the load");

  capture_three(m);
  ProgramResult r = m.program(c);
  g.expect(r.outcome == PgmResult::OK && r.fillers.size() == 1, "test premise: filler and session");
  g.equal(m.count_reg(), 4u | (6u << 8), "filler and session added");

  m.capture(2, SigStatus::REPAIRED, make_repair(1, 99, 0, 0, 0, 0));
  const int len2 = m.dirty_session_len();
  ProgramStim st;
  st.abort_pulse = ones(len2) + 4;
  ProgramResult ra = m.program(c, st);
  g.expect(ra.outcome == PgmResult::ABORTED, "test premise: aborted in the body");
  g.equal(m.count_reg(), 5u | (6u << 8), "voided session added, no records");

  c.set_dead(m.append() + 1);
  ProgramResult rf = m.program(c);
  g.expect(rf.outcome == PgmResult::FAILED && rf.append == ra.append, "test premise: header failed in place");
  g.equal(m.count_reg(), 5u | (6u << 8), "failed header not counted");

  ProgramResult rn = m.program(c, ProgramStim());
  g.expect(rn.closed, "test premise: second failure closes");
  g.equal(m.count_reg(), 5u | (6u << 8), "closing not counted");

  LoadResult lr = m.load(c);
  g.equal(lr.sessions, 5, "next load: sessions");
  g.equal(lr.records, 6, "next load: records");
  g.equal(m.count_reg(), 5u | (6u << 8), "next load: COUNT");
}

void check_load_done_window() {
  Group g("load_done sticky, image window of invalid entries");
  std::mt19937 rng(21);
  const uint64_t v3 = random_repair(rng, 3, true), v7 = random_repair(rng, 7, true);
  FuseModel blank;
  blank.load(Bits(size_t(kChipArray), 0));
  g.expect(blank.passes_done() && blank.load_done(), "blank array: done at once");

  FuseCells c;
  c.preload_bits(session_bits({{3, v3}, {7, v7}}));
  FuseModel m;
  g.expect(!m.load_done() && !m.passes_done(), "before the load");
  std::string why;
  g.expect(!m.observe_load_done(&why), "rise before the read passes accepted");
  m.load(c);
  g.expect(!m.load_done() && !m.load_done_may_rise(), "entries pending");
  g.expect(!m.observe_load_done(&why), "rise with entries pending accepted");
  g.expect(m.transfer(3, v3, &why), "transfer 3: " + why);
  g.expect(!m.load_done(), "one entry still pending");
  g.expect(m.transfer(7, v7, &why), "transfer 7: " + why);
  g.expect(m.load_done(), "done after the last transfer");
  m.capture(3, SigStatus::REPAIRED, v3 ^ (uint64_t(1) << 2));
  g.expect(m.load_done(), "capture keeps it");
  m.distribute();
  g.expect(m.load_done() && m.pending_mask() != 0, "DISTRIBUTE keeps it");
  m.load(c, true);
  g.expect(!m.load_done(), "a load clears it");

  // Rise seen while the predictor allows idle
  FuseModel o;
  o.load(c);
  o.transfer(3, v3);
  o.dist().elapse();
  g.expect(!o.load_done_may_rise(), "memory 7 still to go");
  o.transfer(7, v7);
  g.expect(o.observe_load_done(&why), "observed rise: " + why);
  g.equal(o.pending_mask(), 0u, "nothing pending after the rise");
  o.reset();
  g.expect(!o.load_done() && !o.passes_done(), "reset clears it");

  // The image window gates the value bits with valid
  FuseModel w;
  w.load(c);
  w.capture(9, SigStatus::REPAIRED, make_repair(3, 77, 78, 3, 5, 6));
  g.expect(w.image_lo(9) != 0 && (w.image_hi(9) & 0xFFFF) != 0, "test premise: value bits set");
  w.load(c, true);
  g.expect(!w.entry(9).valid && w.entry(9).value != 0, "test premise: latch keeps the old value");
  g.equal(w.image_lo(9), 0u, "IMAGE_LO of an invalid entry");
  g.equal(w.image_hi(9), 0u, "IMAGE_HI of an invalid entry");
  g.equal(w.image_lo(3), uint32_t(v3 & 0xFFFFFFFFu), "IMAGE_LO of a valid entry");
  // An empty-mask record: valid with a zero value
  FuseCells e;
  e.preload_bits(session_bits({{4, 0}}));
  FuseModel z;
  z.load(e);
  g.equal(z.image_lo(4), 0u, "empty mask: IMAGE_LO");
  g.equal(z.image_hi(4), (1u << 16) | (1u << 18), "empty mask: VALID and PENDING");
}

// =============================================================================
// Session lengths of the chip
// =============================================================================
void check_lengths() {
  Group g("session lengths of the chip table");
  const Table t = Table::chip();
  const int uncompressed = kNumMems * 48;
  const int sizes[] = {1, 4, 32};
  // By hand: memory 0 is 9 + 16 + 6 = 31, memories 0 to 3 are 31 + 31 + 33 + 35
  const int by_hand[] = {32 + 31, 32 + 130, 1266};
  for (int k = 0; k < 3; ++k) {
    std::vector<Record> recs;
    int sum = 32;
    for (int mem = 0; mem < sizes[k]; ++mem) {
      recs.push_back(Record{mem, make_repair(3, 1, 2, 3, 1, 2)});
      sum += 9 + 2 * kChipRow[mem] + 2 * kChipIo[mem];
    }
    const int len = session_len(t, recs);
    std::printf("INFO %2d repaired memories, all spares: session %4d bits, uncompressed image %d bits\n",
                sizes[k], len, uncompressed);
    g.equal(len, sum, "model against the table sum");
    g.equal(len, by_hand[k], "model against the hand count");
  }
  int lo = 1000, hi = 0;
  for (int mem = 0; mem < kNumMems; ++mem) {
    lo = std::min(lo, t.max_record_len(mem));
    hi = std::max(hi, t.max_record_len(mem));
  }
  std::printf("INFO full records of the chip table are %d to %d bits long\n", lo, hi);
  g.equal(hi, 45, "longest full record");
  g.equal(lo, 31, "shortest full record");
}

// =============================================================================
// Capture
// =============================================================================
void check_capture() {
  Group g("capture");
  FuseModel m;
  m.load(FuseCells());
  g.expect(!m.capture(3, SigStatus::PASS, make_repair(1, 1, 0, 0, 0, 0)), "pass has no effect");
  g.expect(!m.capture(3, SigStatus::UNTESTED, make_repair(1, 1, 0, 0, 0, 0)), "untested has no effect");
  g.expect(!m.capture(3, SigStatus::UNREPAIRABLE, 0), "unrepairable has no effect on the image");
  g.equal(m.unrepairable(), 1u, "unrepairable counter");
  g.equal(m.errors(), kErrUnrepairable, "UNREPAIRABLE");
  g.expect(m.capture(3, SigStatus::REPAIRED, make_repair(1, 0x1FF, 0, 0, 0, 0)), "repaired changes");
  g.expect(!m.capture(3, SigStatus::REPAIRED, make_repair(1, 0xFF, 0, 0, 0, 0)), "same canonical value");
  g.equal(m.entry(3).value, make_repair(1, 0xFF, 0, 0, 0, 0), "canonical value stored");
  g.expect(m.entry(3).valid && m.entry(3).dirty && m.entry(3).pending, "flags");
  g.equal(m.image_hi(3), (1u << 16) | (1u << 17) | (1u << 18), "IMAGE_HI");
  g.equal(m.image_lo(3), uint32_t(make_repair(1, 0xFF, 0, 0, 0, 0)), "IMAGE_LO");
  Table t = Table::chip();
  t.clear(6);
  FuseModel a(t);
  a.load(FuseCells());
  g.expect(!a.capture(6, SigStatus::REPAIRED, make_repair(1, 1, 0, 0, 0, 0)), "absent memory");
  g.equal(a.errors(), kErrAbsent, "ABSENT");
  g.expect(!a.image_write(6, make_repair(1, 1, 0, 0, 0, 0)), "image write of an absent memory");
  g.equal(a.image_hi(6), 0u, "absent entry reads zero");
  for (int i = 0; i < 300; ++i) m.capture(1, SigStatus::UNREPAIRABLE, 0);
  g.equal(m.unrepairable(), 255u, "counter saturates");
  // LOAD discards dirty entries
  LoadResult lr = m.load(FuseCells(), true);
  g.expect(lr.discarded && m.discarded(), "DISCARDED");
  g.equal(m.valid_mask() | m.dirty_mask() | m.pending_mask(), 0u, "load clears the flags");
  LoadResult lr2 = m.load(FuseCells(), true);
  g.expect(!lr2.discarded, "DISCARDED of a clean load");
}

// =============================================================================
// Distribution predictor
// =============================================================================
void check_distribution() {
  Group g("distribution order");
  const Table t = Table::chip();
  std::mt19937 rng(9);
  const uint64_t v3 = random_repair(rng, 3, true), v7 = random_repair(rng, 7, true);
  const uint64_t v3b = random_repair(rng, 3, true) ^ uint64_t(1) << 2;
  {
    FuseModel m;
    FuseCells c;
    c.preload_bits(session_bits({{3, v3}, {7, v7}}));
    m.load(c);
    std::string why;
    g.expect(!m.transfer(7, v7, &why), "higher ID first accepted");
    g.expect(m.transfer(3, v3, &why), "lowest ID first: " + why);
    g.expect(!m.dist().may_be_idle(), "idle with memory 7 pending");
    g.expect(m.transfer(7, v7, &why), "then memory 7: " + why);
    g.expect(m.dist().must_be_idle(), "idle at the end");
    g.expect(m.dist().receiver_current(&why), "receiver current: " + why);
    g.expect(!m.transfer(7, v7, &why), "extra transfer accepted");
    g.equal(m.pending_mask(), 0u, "pending after the transfers");
  }
  {
    // Capture while the older value may be held
    FuseModel m;
    FuseCells c;
    c.preload_bits(session_bits({{3, v3}}));
    m.load(c);
    m.capture(3, SigStatus::REPAIRED, v3b);
    const uint64_t nv = m.entry(3).value;
    auto next = m.dist().may_come_next();
    g.equal(int(next.size()), 2, "older or newer value may come");
    std::string why;
    g.expect(m.transfer(3, v3, &why), "older value: " + why);
    g.expect(!m.dist().may_be_idle(), "newer value must follow");
    g.expect(!m.transfer(3, v3, &why), "older value twice");
    g.expect(m.transfer(3, nv, &why), "newer value: " + why);
    g.expect(m.dist().must_be_idle() && m.dist().receiver_current(), "current at the end");

    FuseModel n;
    n.load(c);
    n.capture(3, SigStatus::REPAIRED, v3b);
    g.expect(n.transfer(3, nv, &why), "newer value at once: " + why);
    g.expect(n.dist().may_be_idle(), "nothing follows the newer value");
    g.expect(n.dist().settle_idle(&why), "settle: " + why);
    g.expect(!n.transfer(3, nv, &why), "duplicate after settling");
  }
  {
    // A lower ID captured while a higher one is held
    FuseModel m;
    FuseCells c;
    c.preload_bits(session_bits({{7, v7}}));
    m.load(c);
    m.dist().elapse();
    m.capture(2, SigStatus::REPAIRED, make_repair(1, 3, 0, 0, 0, 0));
    std::string why;
    auto next = m.dist().may_come_next();
    g.equal(int(next.size()), 1, "only the held entry may come");
    g.expect(m.transfer(7, v7, &why), "held entry first: " + why);
    g.expect(m.transfer(2, m.entry(2).value, &why), "then the captured one: " + why);
    g.expect(m.dist().must_be_idle(), "idle");
    // DISTRIBUTE sends every valid entry again, lowest first
    m.distribute();
    g.expect(!m.transfer(7, v7, &why), "DISTRIBUTE order");
    g.expect(m.transfer(2, m.entry(2).value, &why) && m.transfer(7, v7, &why), "DISTRIBUTE: " + why);
  }
  (void)t;
}

// =============================================================================
// Fuse macro
// =============================================================================
struct MacroDriver {
  FuseMacro&      mac;
  FuseMacro::Pins pins;
  uint8_t         last = 0;
  explicit MacroDriver(FuseMacro& m) : mac(m) {}
  void cycles(int n) {
    for (int i = 0; i < n; ++i) last = mac.step(pins);
  }
  uint8_t read(int word, bool margin, int width) {
    pins.addr   = unsigned(word * 8);
    pins.margin = margin;
    pins.read   = true;
    cycles(width);
    pins.read = false;
    cycles(1);
    return last;
  }
  void pulse(int bit, int width) {
    pins.addr  = unsigned(bit);
    pins.pulse = true;
    cycles(width);
    pins.pulse = false;
    cycles(1);
  }
};

void check_macro() {
  Timing t;
  t.t_read  = 4;
  t.t_pulse = 10;
  t.t_setup = 3;
  t.t_hold  = 2;
  {
    Group g("fuse macro: clean reads and programming");
    FuseMacro mac(64, 7);
    mac.set_timing(t);
    mac.cells().preload(9);
    mac.cells().set_weak(12, 2);
    MacroDriver d(mac);
    d.pins.rst_n = false;
    d.cycles(3);
    d.pins.rst_n = true;
    d.cycles(3);
    g.equal(int(d.read(1, false, 4)), 0x02, "preloaded bit 9");
    d.cycles(5);
    g.equal(int(mac.rdata()), 0x02, "data held until the next strobe");
    d.pins.pgm_en = true;
    d.cycles(3);
    d.pulse(12, 10);
    g.equal(int(d.read(1, false, 4)), 0x12, "weak fuse reads 1 at a normal read");
    d.cycles(1);
    g.equal(int(d.read(1, true, 4)), 0x02, "weak fuse reads 0 at a margin read");
    d.cycles(1);
    d.pulse(12, 10);
    d.cycles(1);
    g.equal(int(d.read(1, true, 4)), 0x12, "second pulse makes it strong");
    d.cycles(2);
    d.pins.pgm_en = false;
    d.cycles(2);
    g.expect(mac.violations().empty(), "violations: " + mac.violation_text());
    g.equal(mac.pulses(12), 2, "pulse count");
    g.equal(int(mac.pulse_log().size()), 2, "pulse log");
    g.expect(mac.pulses_within({{12, 12}}), "pulses within");
    g.equal(int(mac.enable_log().size()), 1, "one enable window");
    if (!mac.enable_log().empty()) {
      g.equal(mac.enable_log()[0].pulses, 2, "pulses in the window");
      g.expect(mac.enable_log()[0].fall > mac.enable_log()[0].rise, "window closed");
    }
    g.expect(!mac.pulses_within({{0, 11}}), "pulses outside detected");
  }
  struct Bad {
    const char* name;
    std::function<void(MacroDriver&)> run;
  };
  const Bad bad[] = {
      {"short strobe", [](MacroDriver& d) { d.read(0, false, 3); }},
      {"long strobe", [](MacroDriver& d) { d.read(0, false, 5); }},
      {"unaligned read address", [](MacroDriver& d) {
         d.pins.addr = 3;
         d.pins.read = true;
         d.cycles(4);
         d.pins.read = false;
         d.cycles(1);
       }},
      {"margin changes in a strobe", [](MacroDriver& d) {
         d.pins.addr = 8;
         d.pins.read = true;
         d.cycles(2);
         d.pins.margin = true;
         d.cycles(2);
         d.pins.read = false;
         d.cycles(1);
       }},
      {"pulse without program enable", [](MacroDriver& d) { d.pulse(5, 10); }},
      {"pulse before setup", [](MacroDriver& d) {
         d.pins.pgm_en = true;
         d.cycles(2);
         d.pulse(5, 10);
         d.cycles(3);
         d.pins.pgm_en = false;
         d.cycles(1);
       }},
      {"short pulse", [](MacroDriver& d) {
         d.pins.pgm_en = true;
         d.cycles(3);
         d.pulse(5, 9);
         d.cycles(3);
         d.pins.pgm_en = false;
         d.cycles(1);
       }},
      {"enable without a pulse dropped before setup and hold", [](MacroDriver& d) {
         d.pins.pgm_en = true;
         d.cycles(4);
         d.pins.pgm_en = false;
         d.cycles(1);
       }},
      {"hold too short", [](MacroDriver& d) {
         d.pins.pgm_en = true;
         d.cycles(3);
         d.pulse(5, 10);
         d.pins.pgm_en = false;
         d.cycles(1);
       }},
      {"strobe right after a pulse", [](MacroDriver& d) {
         d.pins.pgm_en = true;
         d.cycles(3);
         d.pins.addr  = 5;
         d.pins.pulse = true;
         d.cycles(10);
         d.pins.pulse = false;
         d.read(0, true, 4);
         d.cycles(3);
         d.pins.pgm_en = false;
         d.cycles(1);
       }},
      {"strobe and pulse together", [](MacroDriver& d) {
         d.pins.pgm_en = true;
         d.cycles(3);
         d.pins.addr  = 8;
         d.pins.pulse = true;
         d.pins.read  = true;
         d.cycles(4);
         d.pins.read = false;
         d.pins.pulse = false;
         d.cycles(4);
         d.pins.pgm_en = false;
       }},
      {"pulse without supply", [](MacroDriver& d) {
         d.mac.set_supply_ok(false);
         d.pins.pgm_en = true;
         d.cycles(3);
         d.pulse(5, 10);
         d.cycles(3);
         d.pins.pgm_en = false;
         d.cycles(1);
       }},
      {"strobe with rst_ni low", [](MacroDriver& d) {
         d.pins.rst_n = false;
         d.read(0, false, 4);
       }},
      {"strobe during the internal reset", [](MacroDriver& d) {
         d.pins.rst_n = false;
         d.cycles(1);
         d.pins.rst_n = true;
         d.cycles(1);
         d.read(0, false, 4);
       }},
  };
  {
    Group g("fuse macro: each rule violation is caught");
    for (const Bad& b : bad) {
      FuseMacro mac(64, 3);
      mac.set_timing(t);
      MacroDriver d(mac);
      d.pins.rst_n = true;
      d.cycles(4);
      b.run(d);
      g.expect(!mac.violations().empty(), std::string(b.name) + " not caught");
    }
    // A pulse without supply does not program
    FuseMacro mac(64, 3);
    mac.set_timing(t);
    mac.set_supply_ok(false);
    MacroDriver d(mac);
    d.cycles(4);
    d.pins.pgm_en = true;
    d.cycles(3);
    d.pulse(5, 10);
    g.expect(!mac.cells().read(5, false), "pulse without supply programmed");
  }
  {
    Group g("fuse macro: program enable without a pulse");
    // Setup 3 and hold 2: high through rise + 2 + 2, low from rise + 5
    FuseMacro mac(64, 3);
    mac.set_timing(t);
    MacroDriver d(mac);
    d.cycles(4);
    const uint64_t rise = mac.cycle();
    d.pins.pgm_en = true;
    d.cycles(5);
    d.pins.pgm_en = false;
    d.cycles(2);
    g.expect(mac.violations().empty(), "violations: " + mac.violation_text());
    g.equal(int(mac.enable_log().size()), 1, "one window");
    if (!mac.enable_log().empty()) {
      g.equal(mac.enable_log()[0].rise, rise, "rise cycle");
      g.equal(mac.enable_log()[0].fall, rise + 5, "fall cycle");
      g.equal(mac.enable_log()[0].pulses, 0, "no pulse");
    }
    // Setup 0 acts as 1: high through rise + 0 + 2
    Timing z = t;
    z.t_setup = 0;
    FuseMacro mz(64, 3);
    mz.set_timing(z);
    MacroDriver dz(mz);
    dz.cycles(4);
    dz.pins.pgm_en = true;
    dz.cycles(3);
    dz.pins.pgm_en = false;
    dz.cycles(1);
    g.expect(mz.violations().empty(), "setup 0: violations: " + mz.violation_text());
    FuseMacro my(64, 3);
    my.set_timing(z);
    MacroDriver dy(my);
    dy.cycles(4);
    dy.pins.pgm_en = true;
    dy.cycles(2);
    dy.pins.pgm_en = false;
    dy.cycles(1);
    g.expect(!my.violations().empty(), "setup 0: early drop not caught");
    // Setup 4 and hold 51: high through rise + 3 + 51, a fall one cycle
    // earlier is caught
    Timing w = t;
    w.t_setup = 4;
    w.t_hold  = 51;
    for (int early = 0; early < 2; ++early) {
      FuseMacro mw(64, 3);
      mw.set_timing(w);
      MacroDriver dw(mw);
      dw.cycles(4);
      dw.pins.pgm_en = true;
      dw.cycles(4 + 51 - early);
      dw.pins.pgm_en = false;
      dw.cycles(1);
      if (early)
        g.expect(!mw.violations().empty(), "setup 4, hold 51: fall a cycle early not caught");
      else
        g.expect(mw.violations().empty(), "setup 4, hold 51: violations: " + mw.violation_text());
    }
  }
  {
    Group g("fuse macro: a cut pulse may leave a weak fuse");
    FuseMacro mac(64, 3);
    mac.set_timing(t);
    mac.set_cut_pulse(FuseMacro::CutPulse::WEAK);
    MacroDriver d(mac);
    d.cycles(4);
    d.pins.pgm_en = true;
    d.cycles(3);
    d.pins.addr  = 6;
    d.pins.pulse = true;
    d.cycles(4);
    d.pins = FuseMacro::Pins();
    d.pins.rst_n = false;
    d.cycles(2);
    g.expect(mac.cells().read(6, false) && !mac.cells().read(6, true), "weak after the cut pulse");
    d.pins.rst_n = true;
    d.cycles(4);
    d.pins.pgm_en = true;
    d.cycles(3);
    d.pulse(6, 10);
    d.cycles(2);
    d.pins.pgm_en = false;
    d.cycles(1);
    g.expect(mac.cells().read(6, true), "strong after one more pulse");
    g.expect(mac.violations().empty(), "violations: " + mac.violation_text());
    g.expect(mac.enable_log().size() == 2 && mac.enable_log()[0].cut, "first window cut by the reset");
  }
  {
    Group g("fuse macro: reset cuts a pulse");
    FuseMacro mac(64, 3);
    mac.set_timing(t);
    MacroDriver d(mac);
    d.cycles(4);
    d.pins.pgm_en = true;
    d.cycles(3);
    d.pins.addr  = 6;
    d.pins.pulse = true;
    d.cycles(4);
    d.pins = FuseMacro::Pins();
    d.pins.rst_n = false;
    d.cycles(2);
    g.expect(mac.violations().empty(), "violations: " + mac.violation_text());
    g.expect(!mac.cells().read(6, false), "cut pulse programmed");
    g.expect(mac.pulse_log().size() == 1 && mac.pulse_log()[0].cut, "cut pulse logged");
  }
  {
    Group g("fuse macro: data random during the strobe");
    FuseMacro mac(64, 3);
    mac.set_timing(t);
    mac.cells().preload(0);
    MacroDriver d(mac);
    d.cycles(4);
    d.read(0, false, 4);
    g.equal(int(mac.rdata()), 1, "word 0");
    int differs = 0;
    for (int i = 0; i < 8; ++i) {
      d.pins.addr = 0;
      d.pins.read = true;
      d.cycles(1);
      if (mac.rdata() != 1) ++differs;
      d.cycles(3);
      d.pins.read = false;
      d.cycles(1);
    }
    g.expect(differs > 0, "data during the strobe never differs from the word");
  }
}

// =============================================================================
// Interrupt status, BUSY and raw read
// =============================================================================
void check_irq() {
  Group g("IRQ_STATUS and BUSY in the model");
  FuseCells c;
  c.preload_bits(session_bits({{3, make_repair(1, 5, 0, 0, 0, 0)}}));
  FuseModel m;
  g.equal(m.irq_status(), 0u, "reset value");
  m.load(c);
  g.equal(m.irq_status(), kIrqLoadEnd, "load end");
  m.clear_irq(kIrqLoadEnd);
  m.capture(4, SigStatus::UNREPAIRABLE, 0);
  g.equal(m.irq_status(), kIrqError, "unrepairable sets ERROR");
  m.clear_irq(kIrqError);
  m.capture(4, SigStatus::UNREPAIRABLE, 0);
  g.equal(m.irq_status(), kIrqError, "a cause already set in ERROR sets IRQ_STATUS.ERROR again");
  m.clear_irq(kIrqMask);
  m.busy();
  g.expect((m.errors() & kErrBusy) && m.irq_status() == kIrqError, "BUSY");
  m.clear_irq(kIrqMask);
  const uint8_t d = m.raw_read(c, 0);
  g.expect(m.raw_valid() && d == c.read_word(0, false) && m.irq_status() == kIrqRawEnd, "raw read");
  m.clear_irq(kIrqMask);
  FuseCells blank;
  ProgramResult r = m.program(blank);
  g.expect(r.outcome == PgmResult::NOTHING && m.irq_status() == kIrqProgramEnd, "PROGRAM end without error");
  m.clear_irq(kIrqMask);
  m.capture(9, SigStatus::REPAIRED, make_repair(1, 7, 0, 0, 0, 0));
  ProgramStim st;
  st.supply_ok = false;
  m.program(blank, st);
  g.equal(m.irq_status(), kIrqProgramEnd | kIrqError, "refused PROGRAM");
  Table t = Table::chip();
  t.clear(6);
  FuseModel a(t);
  g.expect(!a.image_write(6, 1), "absent image write refused");
  g.equal(a.irq_status(), 0u, "refused image write sets nothing");
  a.capture(6, SigStatus::REPAIRED, 1);
  g.equal(a.irq_status(), kIrqError, "absent signature sets ERROR");
  m.reset();
  g.expect(m.irq_status() == 0 && !m.raw_valid() && m.errors() == 0, "reset clears them");
}

// =============================================================================
// Timed distribution predictor
// =============================================================================
void check_timed_predictor() {
  Group g("timed predictor: capture bound, load and reset");
  std::mt19937 rng(5);
  const uint64_t v3 = random_repair(rng, 3, true), v3b = random_repair(rng, 3, true) ^ 4u;
  const uint64_t v7 = random_repair(rng, 7, true);
  std::string why;
  auto fresh = [&](const Bits& fused) {
    FuseModel m;
    m.set_edge(10);
    FuseCells c;
    c.preload_bits(fused);
    m.load(c);
    m.dist().advance(10);
    return m;
  };
  {
    // A capture at edge 20 may land up to edge 24
    FuseModel m = fresh(Bits());
    m.set_edge(20);
    m.capture(3, SigStatus::REPAIRED, v3);
    m.dist().advance(23);
    g.expect(m.dist().may_be_idle(), "capture not landed by edge 23 allowed");
    m.dist().advance(24);
    g.expect(!m.dist().may_be_idle(), "capture landed by edge 24");
    m.set_edge(25);
    m.transfer(3, m.entry(3).value);
    g.expect(m.dist().advance(25, &why), "transfer after landing: " + why);
    g.expect(m.dist().receiver_current(&why), "receiver current: " + why);
  }
  {
    // A transfer of a capture at its own edge is not possible
    FuseModel m = fresh(Bits());
    m.set_edge(20);
    m.capture(3, SigStatus::REPAIRED, v3);
    m.transfer(3, m.entry(3).value);
    g.expect(!m.dist().advance(20, &why), "transfer at the capture's edge accepted");
  }
  {
    // Capture of a held memory: older value, then the newer one
    FuseModel m = fresh(session_bits({{3, v3}}));
    m.dist().advance(12);
    m.set_edge(13);
    m.capture(3, SigStatus::REPAIRED, v3b);
    const uint64_t nv = m.entry(3).value;
    m.set_edge(14);
    m.transfer(3, v3);
    g.expect(m.dist().advance(14, &why), "older value: " + why);
    m.dist().advance(30);
    g.expect(!m.dist().may_be_idle(), "newer value must follow");
    m.set_edge(31);
    m.transfer(3, nv);
    g.expect(m.dist().advance(31, &why) && m.dist().receiver_current(), "newer value: " + why);
  }
  {
    // A capture in progress when LOAD is accepted is discarded, one landed
    // before may be held and sent
    for (int before = 0; before < 2; ++before) {
      FuseModel m = fresh(session_bits({{7, v7}}));
      m.set_edge(12);
      m.transfer(7, v7);
      g.expect(m.dist().advance(18, &why), "load transfer: " + why);
      m.set_edge(20 - uint64_t(before));
      m.capture(3, SigStatus::REPAIRED, v3);
      FuseCells c;
      c.preload_bits(session_bits({{7, v7}}));
      m.set_edge(20);
      m.load(c, true);
      g.expect(m.discarded(), "DISCARDED");
      m.dist().advance(20);
      m.set_edge(21);
      m.transfer(3, v3 & ~uint64_t(0));
      const bool sent = m.dist().advance(21, &why);
      g.expect(sent == (before == 1), before ? "capture landed before the LOAD may be sent"
                                             : "capture in progress at the LOAD sent");
    }
  }
  {
    // Same-edge take and capture: older or newer value
    FuseModel m = fresh(session_bits({{3, v3}}));
    m.set_edge(11);
    m.capture(3, SigStatus::REPAIRED, v3b);
    const uint64_t nv = m.entry(3).value;
    m.dist().advance(11);
    bool older = false, newer = false;
    for (const auto& n : m.dist().may_come_next()) {
      if (n.first == 3 && n.second == v3) older = true;
      if (n.first == 3 && n.second == nv) newer = true;
    }
    g.expect(older && newer, "older or newer value held");
  }
  {
    // A reset forgets what the receiver got before it
    FuseModel m = fresh(session_bits({{7, v7}}));
    m.set_edge(12);
    m.transfer(7, v7);
    g.expect(m.dist().advance(12, &why) && m.dist().receiver_current(), "sent before the reset: " + why);
    m.reset();
    FuseCells c;
    c.preload_bits(session_bits({{7, v7}}));
    m.set_edge(20);
    m.load(c);
    m.dist().advance(20);
    g.expect(!m.dist().receiver_current(), "value received before a reset counts after it");
    m.set_edge(22);
    m.transfer(7, v7);
    g.expect(m.dist().advance(22, &why) && m.dist().receiver_current(), "sent again: " + why);
  }
  {
    // DISTRIBUTE lands within its window and marks every valid entry
    FuseModel m = fresh(session_bits({{3, v3}, {7, v7}}));
    m.set_edge(12);
    m.transfer(3, v3);
    m.set_edge(14);
    m.transfer(7, v7);
    why.clear();
    g.expect(m.dist().advance(14, &why), "load transfers: " + why);
    m.dist().advance(19);
    m.set_edge(20);
    m.distribute();
    m.dist().advance(24);
    g.expect(!m.dist().may_be_idle(), "DISTRIBUTE landed by its last edge");
    m.set_edge(30);
    m.transfer(7, v7);
    g.expect(!m.dist().advance(30, &why), "DISTRIBUTE order: higher ID first accepted");
  }
}

// =============================================================================
// Supply-good of the macro
// =============================================================================
void check_macro_supply() {
  Group g("fuse macro: supply-good in the cycle before the pulse");
  Timing t;
  t.t_read  = 4;
  t.t_pulse = 10;
  t.t_setup = 3;
  t.t_hold  = 2;
  // Supply drops so that the synchronized input is high in the cycle before
  // the rise and low in the rising cycle: legal, and the fuse programs
  for (int late = 0; late < 2; ++late) {
    FuseMacro mac(64, 3);
    mac.set_timing(t);
    mac.set_supply_ok(true);
    FuseMacro::Pins p;
    p.rst_n = true;
    for (int i = 0; i < 4; ++i) mac.step(p);
    p.pgm_en = true;
    for (int i = 0; i < 4; ++i) mac.step(p);
    // Input low from cycle x: synchronized low from x + 2. The pulse rises in
    // cycle x + 2 (late) or x + 3.
    mac.set_supply_ok(false);
    mac.step(p);
    mac.step(p);
    if (!late) mac.step(p);
    p.addr  = 5;
    p.pulse = true;
    for (int i = 0; i < 10; ++i) mac.step(p);
    p.pulse = false;
    for (int i = 0; i < 3; ++i) mac.step(p);
    p.pgm_en = false;
    mac.step(p);
    if (late) {
      g.expect(mac.violations().empty(), "high in the cycle before: " + mac.violation_text());
      g.expect(mac.cells().read(5, false), "pulse with supply good in the cycle before programs");
    } else {
      g.expect(!mac.violations().empty(), "low in the cycle before not caught");
      g.expect(!mac.cells().read(5, false), "pulse without supply good programmed");
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::string pkg = "rtl/cm_fuse_chip_pkg.sv";
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    if (a == "--chip-pkg" && i + 1 < argc) pkg = argv[++i];
  }
  check_table(pkg);
  check_canonical();
  check_crc();
  check_encoding();
  check_load_cases();
  check_capture();
  check_program_clean();
  check_program_weak();
  check_program_dead();
  check_program_stray();
  check_program_refused();
  check_program_abort_supply();
  check_filler_rule();
  check_failure_rules();
  check_abort_rules();
  check_counters();
  check_load_done_window();
  check_lengths();
  check_distribution();
  check_irq();
  check_timed_predictor();
  check_macro();
  check_macro_supply();
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}
