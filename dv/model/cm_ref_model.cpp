// =============================================================================
// cm_ref_model.cpp : transaction-level reference model of the controller
// =============================================================================

#include "cm_ref_model.h"

#include <algorithm>
#include <cctype>
#include <cstdio>
#include <fstream>
#include <sstream>

namespace cm {
namespace ref {

// =============================================================================
// Names
// =============================================================================
const char* run_name(RunKind r) {
  switch (r) {
    case RunKind::MAIN: return "main";
    case RunKind::SPARE_A: return "spare_a";
    case RunKind::SPARE_B: return "spare_b";
    case RunKind::VERIFY: return "verify";
  }
  return "?";
}

const char* phase_name(Phase p) {
  static const char* names[] = {"idle",    "check",   "select", "main",   "spare_a",
                                "spare_b", "analyze", "repair", "verify", "release"};
  const unsigned i = unsigned(p);
  return i < 10 ? names[i] : "?";
}

const char* result_name(Result r) {
  switch (r) {
    case Result::UNTESTED: return "untested";
    case Result::PASS: return "pass";
    case Result::REPAIRED: return "repaired";
    case Result::FAIL: return "fail";
  }
  return "?";
}

const char* error_name(uint32_t bits) {
  switch (bits) {
    case 0: return "OK";
    case kErrNoEnd: return "NO_END";
    case kErrEmptyElem: return "EMPTY_ELEM";
    case kErrLongElem: return "LONG_ELEM";
    case kErrPauseInElem: return "PAUSE_IN_ELEM";
    case kErrNoMemory: return "NO_MEMORY";
  }
  return "MULTIPLE";
}

uint32_t error_from_name(const std::string& name) {
  if (name == "OK") return 0;
  if (name == "NO_END") return kErrNoEnd;
  if (name == "EMPTY_ELEM") return kErrEmptyElem;
  if (name == "LONG_ELEM") return kErrLongElem;
  if (name == "PAUSE_IN_ELEM") return kErrPauseInElem;
  if (name == "NO_MEMORY") return kErrNoMemory;
  return ~0u;
}

// =============================================================================
// Microcode words
// =============================================================================
uint8_t uc_end() { return 0; }

uint8_t uc_elem(bool down, bool fast_row, bool pause) {
  return uint8_t(unsigned(UcCode::ELEM) | (down ? 4u : 0u) | (fast_row ? 8u : 0u) |
                 (pause ? 16u : 0u));
}

uint8_t uc_read(int pol) { return uint8_t(unsigned(UcCode::READ) | (pol ? 4u : 0u)); }
uint8_t uc_write(int pol) { return uint8_t(unsigned(UcCode::WRITE) | (pol ? 4u : 0u)); }

std::string uc_describe(uint8_t word) {
  const unsigned code = word & 3u;
  const unsigned arg  = (word >> 2) & 7u;
  std::ostringstream s;
  switch (UcCode(code)) {
    case UcCode::END: s << "END"; break;
    case UcCode::ELEM:
      s << "ELEM " << ((arg & 1) ? "down" : "up") << ' ' << ((arg & 2) ? "row" : "col");
      if (arg & 4) s << " pause";
      break;
    case UcCode::READ: s << "READ " << (arg & 1); break;
    case UcCode::WRITE: s << "WRITE " << (arg & 1); break;
  }
  return s.str();
}

unsigned Element::reads() const {
  unsigned n = 0;
  for (const MarchOp& o : ops) n += o.write ? 0u : 1u;
  return n;
}

unsigned Algorithm::ops_per_address() const {
  unsigned n = 0;
  for (const Element& e : elements) n += unsigned(e.ops.size());
  return n;
}

unsigned Algorithm::reads_per_address() const {
  unsigned n = 0;
  for (const Element& e : elements) n += e.reads();
  return n;
}

unsigned Algorithm::pause_elements() const {
  unsigned n = 0;
  for (const Element& e : elements) n += e.pause ? 1u : 0u;
  return n;
}

std::string Algorithm::describe() const {
  std::ostringstream s;
  s << '{';
  for (size_t i = 0; i < elements.size(); ++i) {
    const Element& e = elements[i];
    if (i) s << "; ";
    if (e.pause) {
      s << "pause";
      continue;
    }
    s << (e.down ? "down" : "up") << (e.fast_row ? "/row" : "") << '(';
    for (size_t j = 0; j < e.ops.size(); ++j) {
      if (j) s << ',';
      s << (e.ops[j].write ? 'w' : 'r') << e.ops[j].pol;
    }
    s << ')';
  }
  s << '}';
  return s.str();
}

// =============================================================================
// Program check
// =============================================================================
ProgramCheck check_program(const Program& words) {
  ProgramCheck result;
  Algorithm alg;
  bool in_elem = false;
  Element cur;

  auto fault = [&](uint32_t err, int word) {
    result.error = err;
    result.word  = word;
    result.algorithm = Algorithm();
    return result;
  };

  for (unsigned i = 0; i < kUcodeDepth; ++i) {
    const uint8_t w     = words[i] & 0x1fu;
    const UcCode  code  = UcCode(w & 3u);
    const bool    arg0  = (w >> 2) & 1u;
    const bool    arg1  = (w >> 3) & 1u;
    const bool    arg2  = (w >> 4) & 1u;
    const bool    empty = in_elem && !cur.pause && cur.ops.empty();

    switch (code) {
      case UcCode::END:
        if (empty) return fault(kErrEmptyElem, int(i));
        if (in_elem) alg.elements.push_back(cur);
        result.algorithm = alg;
        result.word      = int(i);
        return result;

      case UcCode::ELEM:
        if (empty) return fault(kErrEmptyElem, int(i));
        if (in_elem) alg.elements.push_back(cur);
        cur          = Element();
        cur.down     = arg0;
        cur.fast_row = arg1;
        cur.pause    = arg2;
        in_elem      = true;
        break;

      case UcCode::READ:
      case UcCode::WRITE:
        if (!in_elem) return fault(kErrEmptyElem, int(i));
        if (cur.pause) return fault(kErrPauseInElem, int(i));
        if (cur.ops.size() >= kMaxElemOps) return fault(kErrLongElem, int(i));
        cur.ops.push_back(MarchOp{code == UcCode::WRITE, arg0 ? 1 : 0});
        break;
    }
  }
  return fault(kErrNoEnd, int(kUcodeDepth));
}

static Element elem(bool down, std::initializer_list<MarchOp> ops) {
  Element e;
  e.down = down;
  e.ops  = ops;
  return e;
}

static Element pause_elem() {
  Element e;
  e.pause = true;
  return e;
}

static constexpr MarchOp r0{false, 0};
static constexpr MarchOp r1{false, 1};
static constexpr MarchOp w0{true, 0};
static constexpr MarchOp w1{true, 1};

// Elements of either order run up, with fast-column stepping
Algorithm march_c_minus() {
  Algorithm a;
  a.elements = {elem(false, {w0}),     elem(false, {r0, w1}), elem(false, {r1, w0}),
                elem(true, {r0, w1}),  elem(true, {r1, w0}),  elem(false, {r0})};
  return a;
}

Algorithm fault_analysis_algorithm() {
  Algorithm a;
  a.elements = {elem(false, {w0}),
                elem(false, {r0, w1, r1}),
                elem(false, {r1, w0, r0}),
                elem(true, {r0, w1, r1}),
                elem(true, {r1, w0, r0}),
                pause_elem(),
                elem(false, {r0, w1}),
                pause_elem(),
                elem(false, {r1})};
  return a;
}

Program encode_program(const Algorithm& alg) {
  Program p{};
  unsigned i = 0;
  auto put = [&](uint8_t w) {
    if (i < kUcodeDepth) p[i] = w;
    ++i;
  };
  for (const Element& e : alg.elements) {
    put(uc_elem(e.down, e.fast_row, e.pause));
    for (const MarchOp& o : e.ops) put(o.write ? uc_write(o.pol) : uc_read(o.pol));
  }
  put(uc_end());
  return p;
}

// =============================================================================
// Program files
// =============================================================================
static std::string upper(std::string s) {
  for (char& ch : s) ch = char(std::toupper(static_cast<unsigned char>(ch)));
  return s;
}

static bool parse_word(const std::vector<std::string>& tok, size_t at, uint8_t& w,
                       std::string& error) {
  const std::string op = upper(tok[at]);
  auto pol_arg = [&](int& pol) {
    if (at + 1 >= tok.size() || (tok[at + 1] != "0" && tok[at + 1] != "1")) {
      error = op + " needs polarity 0 or 1";
      return false;
    }
    pol = tok[at + 1] == "1";
    return true;
  };
  if (op == "END") {
    w = uc_end();
    return true;
  }
  if (op == "READ" || op == "WRITE") {
    int pol = 0;
    if (!pol_arg(pol)) return false;
    w = op == "READ" ? uc_read(pol) : uc_write(pol);
    return true;
  }
  if (op == "ELEM") {
    bool down = false, fast_row = false, pause = false;
    for (size_t k = at + 1; k < tok.size(); ++k) {
      const std::string a = upper(tok[k]);
      if (a == "UP") down = false;
      else if (a == "DOWN") down = true;
      else if (a == "COL") fast_row = false;
      else if (a == "ROW") fast_row = true;
      else if (a == "PAUSE") pause = true;
      else {
        error = "unknown ELEM argument " + tok[k];
        return false;
      }
    }
    w = uc_elem(down, fast_row, pause);
    return true;
  }
  if (op == "WORD") {
    if (at + 1 >= tok.size()) {
      error = "WORD needs a value";
      return false;
    }
    const unsigned long v = std::stoul(tok[at + 1], nullptr, 0);
    if (v > 0x1f) {
      error = "WORD value above 5 bits";
      return false;
    }
    w = uint8_t(v);
    return true;
  }
  error = "unknown word " + tok[at];
  return false;
}

bool load_program_file(const std::string& path, ProgramFile& out, std::string& error) {
  std::ifstream in(path);
  if (!in) {
    error = "cannot open " + path;
    return false;
  }
  out = ProgramFile();
  out.path = path;
  std::string line;
  unsigned lineno = 0;
  bool filled = false;
  while (std::getline(in, line)) {
    ++lineno;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream ls(line);
    std::vector<std::string> tok;
    for (std::string t; ls >> t;) tok.push_back(t);
    if (tok.empty()) continue;

    const std::string key = upper(tok[0]);
    std::string why;
    if (key == "EXPECT") {
      if (tok.size() < 2 || error_from_name(upper(tok[1])) == ~0u) {
        error = path + ":" + std::to_string(lineno) + ": bad EXPECT";
        return false;
      }
      out.expect = upper(tok[1]);
      continue;
    }
    if (filled) {
      error = path + ":" + std::to_string(lineno) + ": word after FILL";
      return false;
    }
    uint8_t w = 0;
    const bool fill = key == "FILL";
    if (fill && tok.size() < 2) {
      error = path + ":" + std::to_string(lineno) + ": FILL needs a word";
      return false;
    }
    if (!parse_word(tok, fill ? 1 : 0, w, why)) {
      error = path + ":" + std::to_string(lineno) + ": " + why;
      return false;
    }
    if (fill) {
      for (unsigned i = out.length; i < kUcodeDepth; ++i) out.words[i] = w;
      out.length = kUcodeDepth;
      filled = true;
      continue;
    }
    if (out.length >= kUcodeDepth) {
      error = path + ":" + std::to_string(lineno) + ": more than 64 words";
      return false;
    }
    out.words[out.length++] = w;
  }
  return true;
}

// =============================================================================
// Addressing and data
// =============================================================================
unsigned num_backgrounds(unsigned width) {
  unsigned bits = 0;
  while ((1u << bits) < width) ++bits;
  return bits + 1;
}

Word background_word(unsigned k, unsigned width) {
  Word w{0, 0, 0, 0};
  if (k == 0) return w;
  for (unsigned i = 0; i < width; ++i)
    if ((i >> (k - 1)) & 1u) w[i / 64] |= uint64_t{1} << (i % 64);
  return w;
}

Word op_data(unsigned bkg, int pol, unsigned width) {
  const Word b = background_word(bkg, width);
  return pol ? invert_word(b, width) : b;
}

uint32_t model_phys_row(const MemCfg& c, uint32_t lrow) {
  const unsigned rbits = c.addr_bits - c.col_bits;
  const uint32_t mask  = (1u << rbits) - 1u;
  uint32_t r = lrow & mask;
  if (c.row_swap) r = (r & ~3u) | ((r & 1u) << 1) | ((r >> 1) & 1u);
  return (r ^ c.row_xor) & mask;
}

uint32_t model_phys_col(const MemCfg& c, uint32_t lcol) {
  const uint32_t mask = (1u << c.col_bits) - 1u;
  return (lcol ^ c.col_xor) & mask;
}

uint32_t march_count(const MemCfg& c, RunKind run) {
  if (run == RunKind::SPARE_B) return 4u << c.col_bits;
  return 1u << c.addr_bits;
}

uint32_t march_address(const MemCfg& c, RunKind run, bool fast_row, uint32_t idx) {
  const unsigned cb    = c.col_bits;
  const unsigned rbits = c.addr_bits - cb;
  const uint32_t cmask = (1u << cb) - 1u;
  uint32_t row = 0, col = 0;
  if (run == RunKind::SPARE_B) {
    if (fast_row) {
      row = idx & 3u;
      col = (idx >> 2) & cmask;
    } else {
      col = idx & cmask;
      row = (idx >> cb) & 3u;
    }
  } else if (fast_row) {
    row = idx & ((1u << rbits) - 1u);
    col = (idx >> rbits) & cmask;
  } else {
    return idx & ((1u << c.addr_bits) - 1u);
  }
  return (row << cb) | col;
}

Repair override_repair(const MemCfg& c, Ovr ovr, const Repair& func) {
  Repair r;
  switch (ovr) {
    case Ovr::NONE: break;
    case Ovr::SPARE_A:
      r.row_en[0] = r.row_en[1] = true;
      r.row[0]    = model_phys_row(c, 0);
      r.row[1]    = model_phys_row(c, 1);
      r.io_en[0]  = r.io_en[1] = true;
      r.io_pos[0] = r.io_pos[1] = c.width - 2;
      break;
    case Ovr::SPARE_B:
      r.row_en[0] = r.row_en[1] = true;
      r.row[0]    = model_phys_row(c, 2);
      r.row[1]    = model_phys_row(c, 3);
      r.io_en[0]  = r.io_en[1] = true;
      r.io_pos[0] = r.io_pos[1] = 0;
      break;
    case Ovr::FUNC: r = func; break;
  }
  return r;
}

// =============================================================================
// Operation stream
// =============================================================================
// Pause elements add their programmed length, and every element boundary
// crossed may add up to 2 turnaround cycles: k pause elements between two
// operations allow k pauses plus 2k turnaround cycles.
static void set_gap(SeqOp& s, uint64_t pause, unsigned pauses) {
  s.pause_before  = pause;
  s.pauses_before = pauses;
  s.gap_min      = pause;
  s.gap_max      = pause + 2u * std::max(1u, pauses);
}

std::vector<SeqOp> pass_ops(const MemCfg& c, const Algorithm& alg, RunKind run, unsigned bkg,
                            uint32_t pause_len, uint64_t* pause_tail) {
  std::vector<SeqOp> out;
  const uint32_t n = march_count(c, run);

  int last_op_elem = -1;
  for (size_t e = 0; e < alg.elements.size(); ++e)
    if (!alg.elements[e].pause && !alg.elements[e].ops.empty()) last_op_elem = int(e);

  uint64_t pause  = 0;
  unsigned pauses = 0;
  for (size_t e = 0; e < alg.elements.size(); ++e) {
    const Element& el = alg.elements[e];
    if (el.pause) {
      pause += pause_len;
      ++pauses;
      continue;
    }
    const unsigned nops = unsigned(el.ops.size());
    for (uint32_t k = 0; k < n; ++k) {
      const uint32_t idx   = el.down ? n - 1 - k : k;
      const uint32_t laddr = march_address(c, run, el.fast_row, idx);
      unsigned reads = 0;
      for (unsigned j = 0; j < nops; ++j) {
        SeqOp s;
        s.write     = el.ops[j].write;
        s.pol       = el.ops[j].pol;
        s.bkg       = bkg;
        s.run       = run;
        s.elem      = unsigned(e);
        s.rpos      = s.write ? 0 : reads;
        s.down      = el.down;
        s.fast_row  = el.fast_row;
        s.first     = k == 0 && j == 0;
        s.adv       = j + 1 == nops;
        s.last_elem = int(e) == last_op_elem;
        s.elem_end  = s.adv && k + 1 == n;
        s.pass_end  = s.elem_end && s.last_elem;
        s.index     = idx;
        s.laddr     = laddr;
        if (!s.write) ++reads;
        if (s.first) {
          set_gap(s, pause, pauses);
          pause  = 0;
          pauses = 0;
        }
        out.push_back(s);
      }
    }
  }
  if (pause_tail) *pause_tail = pause;
  return out;
}

uint64_t trailing_pause(const Algorithm& alg, uint32_t pause_len) {
  uint64_t t = 0;
  for (size_t e = alg.elements.size(); e-- > 0;) {
    if (!alg.elements[e].pause) break;
    t += pause_len;
  }
  return t;
}

std::vector<SeqOp> phase_ops(const MemCfg& c, const Algorithm& alg, RunKind run,
                             uint32_t pause_len) {
  std::vector<SeqOp> out;
  const unsigned nb = num_backgrounds(c.width);
  unsigned tail_pauses = 0;
  for (size_t e = alg.elements.size(); e-- > 0;) {
    if (!alg.elements[e].pause) break;
    ++tail_pauses;
  }

  uint64_t carry_pause  = 0;
  unsigned carry_pauses = 0;
  for (unsigned b = 0; b < nb; ++b) {
    uint64_t tail = 0;
    std::vector<SeqOp> p = pass_ops(c, alg, run, b, pause_len, &tail);
    if (p.empty()) {
      carry_pause += tail;
      carry_pauses += alg.pause_elements();
      continue;
    }
    SeqOp& f = p.front();
    set_gap(f, carry_pause + f.pause_before, carry_pauses + f.pauses_before);
    if (out.empty()) f.phase_first = true;
    out.insert(out.end(), p.begin(), p.end());
    carry_pause  = tail;
    carry_pauses = tail_pauses;
  }
  return out;
}

uint64_t march_pass_bound(const MemCfg& c) { return 10ull * c.words() + 24ull; }

uint64_t march_memory_bound(const MemCfg& c) {
  return uint64_t(num_backgrounds(c.width)) * march_pass_bound(c);
}

uint64_t march_repair_bound(const MemCfg& c) {
  const uint64_t b = num_backgrounds(c.width);
  return 3 * b * march_pass_bound(c) + b * (40ull * c.cols() + 24) + 512;
}

// =============================================================================
// Fail summaries
// =============================================================================
bool make_summary(const MemCfg& c, const FailRead& f, FailSummary& out) {
  const unsigned w    = c.width;
  const uint32_t lrow = (f.laddr >> c.col_bits) & ((1u << (c.addr_bits - c.col_bits)) - 1u);
  std::vector<uint32_t> ios;
  for (unsigned i = 0; i < w; ++i)
    if (get_bit(f.syndrome, i)) ios.push_back(i);

  out           = FailSummary();
  out.run       = f.run;
  out.prow      = f.prow;
  switch (f.run) {
    case RunKind::MAIN: out.positions = ios; break;

    case RunKind::SPARE_A:
      if (lrow < 2) {
        out.spare_row = true;
        out.spare_idx = lrow;
        for (uint32_t io : ios) out.positions.push_back(io >= w - 2 ? io + 2 : io);
      } else {
        for (uint32_t io : ios)
          if (io >= w - 2) out.positions.push_back(io + 2);
      }
      break;

    case RunKind::SPARE_B:
      if (lrow == 2 || lrow == 3) {
        out.spare_row = true;
        out.spare_idx = lrow - 2;
        for (uint32_t io : ios) out.positions.push_back(io + 2);
      } else {
        for (uint32_t io : ios)
          if (io >= w - 2) out.positions.push_back(io + 2);
      }
      break;

    case RunKind::VERIFY: return false;
  }
  std::sort(out.positions.begin(), out.positions.end());
  return !out.positions.empty();
}

// =============================================================================
// Analysis
// =============================================================================
namespace {

constexpr size_t kStoreSlots = 8;

bool has(const std::vector<uint32_t>& v, uint32_t x) {
  return std::find(v.begin(), v.end(), x) != v.end();
}

struct Analyzer {
  const MemCfg&                     cfg;
  std::vector<uint32_t>             mr_rows;
  std::vector<uint32_t>             mr_cols;
  std::array<bool, kStoreSlots>     used{};
  std::array<Cell, kStoreSlots>     slot{};
  SpareRecord                       srow[2];
  SpareRecord                       scol[2];
  bool                              dead = false;
  std::string                       reason;

  explicit Analyzer(const MemCfg& c) : cfg(c) {}

  bool on_mr(const Cell& x) const { return has(mr_rows, x.row) || has(mr_cols, x.io); }

  bool stored(const Cell& x) const {
    for (size_t k = 0; k < kStoreSlots; ++k)
      if (used[k] && slot[k] == x) return true;
    return false;
  }

  std::vector<Cell> store() const {
    std::vector<Cell> v;
    for (size_t k = 0; k < kStoreSlots; ++k)
      if (used[k]) v.push_back(slot[k]);
    return v;
  }

  void kill(const std::string& why) {
    if (!dead) reason = why;
    dead = true;
  }

  // Must-repair rule over the stored cells and the new ones, until stable.
  // Marking a line lowers the opposite limit and the opposite counts by at
  // most one each, so lines over their limit may be marked in any order.
  void must_repair(const std::vector<Cell>& fresh, unsigned spare_rows, unsigned spare_cols) {
    std::vector<Cell> cells = store();
    cells.insert(cells.end(), fresh.begin(), fresh.end());
    for (;;) {
      if (mr_rows.size() > spare_rows || mr_cols.size() > spare_cols) return;
      const unsigned row_limit = spare_cols - unsigned(mr_cols.size());
      const unsigned col_limit = spare_rows - unsigned(mr_rows.size());
      std::vector<std::pair<uint32_t, unsigned>> rc, cc;
      auto bump = [](std::vector<std::pair<uint32_t, unsigned>>& v, uint32_t k) {
        for (auto& p : v)
          if (p.first == k) {
            ++p.second;
            return;
          }
        v.push_back({k, 1});
      };
      for (const Cell& x : cells) {
        if (on_mr(x)) continue;
        bump(rc, x.row);
        bump(cc, x.io);
      }
      bool marked = false;
      for (const auto& p : rc)
        if (p.second > row_limit) {
          mr_rows.push_back(p.first);
          marked = true;
        }
      for (const auto& p : cc)
        if (p.second > col_limit) {
          mr_cols.push_back(p.first);
          marked = true;
        }
      if (!marked) return;
    }
  }

  void free_mr_slots() {
    for (size_t k = 0; k < kStoreSlots; ++k)
      if (used[k] && on_mr(slot[k])) used[k] = false;
  }

  void check_limits(unsigned spare_rows, unsigned spare_cols) {
    if (mr_rows.size() > spare_rows) kill("more must-repair rows than spare rows");
    if (mr_cols.size() > spare_cols) kill("more must-repair columns than spare columns");
  }

  // Main-pass summary: every failing IO, count saturated at 3
  void main_summary(const FailSummary& s) {
    if (dead) return;
    if (s.count() >= 3) {
      if (!has(mr_rows, s.prow)) {
        mr_rows.push_back(s.prow);
        must_repair({}, 2, 2);
      }
      check_limits(2, 2);
      free_mr_slots();
      return;
    }

    // Positions ascend, so the lower IO comes first
    std::vector<Cell> fresh;
    for (uint32_t io : s.positions) {
      const Cell x{s.prow, io};
      if (on_mr(x) || stored(x)) continue;
      fresh.push_back(x);
    }
    if (fresh.empty()) return;

    must_repair(fresh, 2, 2);
    check_limits(2, 2);
    if (dead) return;
    free_mr_slots();
    for (const Cell& x : fresh) {
      if (on_mr(x)) continue;
      size_t k = 0;
      while (k < kStoreSlots && used[k]) ++k;
      if (k == kStoreSlots) {
        kill("fail store full");
        return;
      }
      used[k] = true;
      slot[k] = x;
    }
  }

  static void record(SpareRecord& r, uint32_t pos) {
    if (has(r.positions, pos)) return;
    if (r.positions.size() < 2) r.positions.push_back(pos);
    else r.overflow = true;
  }

  // Count saturated at 3, two lowest positions. A crossing of a spare row and
  // a spare column comes with the spare-row flag and is recorded there only.
  void spare_summary(const FailSummary& s) {
    const unsigned w = cfg.width;
    const size_t known = std::min<size_t>(2, s.positions.size());
    if (s.spare_row) {
      SpareRecord& r = srow[s.spare_idx & 1u];
      if (s.count() >= 3) r.overflow = true;
      else
        for (size_t k = 0; k < known; ++k) record(r, s.positions[k]);
    } else {
      for (size_t k = 0; k < known; ++k) {
        const uint32_t pos = s.positions[k];
        if (pos >= w) record(scol[(pos - w) & 1u], s.prow);
      }
    }
  }
};

uint32_t io_column(const Repair& r, uint32_t io) {
  return io + ((r.io_en[0] && io >= r.io_pos[0]) ? 1u : 0u) +
         ((r.io_en[1] && io >= r.io_pos[1]) ? 1u : 0u);
}

bool column_used(const MemCfg& c, const Repair& r, uint32_t col) {
  for (uint32_t io = 0; io < c.width; ++io)
    if (io_column(r, io) == col) return true;
  return false;
}

bool row_replaced(const Repair& r, uint32_t row) {
  return (r.row_en[0] && r.row[0] == row) || (r.row_en[1] && r.row[1] == row);
}

// IO shift encoding of specification section 8.4
Repair build_repair(const MemCfg& c, const AnalysisResult& a) {
  Repair r;
  for (unsigned k = 0; k < 2; ++k) {
    r.row_en[k] = a.row_used[k];
    r.row[k]    = a.row_used[k] ? a.row[k] : 0;
  }
  if (a.io_used[0] && a.io_used[1]) {
    r.io_en[0]  = r.io_en[1] = true;
    r.io_pos[0] = std::min(a.io[0], a.io[1]);
    r.io_pos[1] = std::max(a.io[0], a.io[1]) - 1;
  } else if (a.io_used[0]) {
    r.io_en[0]  = true;
    r.io_pos[0] = a.io[0];
  } else if (a.io_used[1]) {
    r.io_en[0]  = r.io_en[1] = true;
    r.io_pos[0] = a.io[1];
    r.io_pos[1] = c.width - 1;
  }
  return r;
}

// Orders of the good spares of one kind (specification 8.3, loops 2 and 3)
std::vector<std::vector<unsigned>> spare_orders(const SpareRecord rec[2], size_t must_repair) {
  std::vector<unsigned> good;
  for (unsigned k = 0; k < 2; ++k)
    if (!rec[k].overflow) good.push_back(k);
  if (good.size() == 2 && must_repair <= 1) return {{0, 1}, {1, 0}};
  return {good};
}

// Spares of one candidate
struct Spares {
  bool     row_used[2] = {false, false};
  uint32_t row[2]      = {0, 0};
  bool     col_used[2] = {false, false};
  uint32_t io[2]       = {0, 0};

  bool row_on(uint32_t r) const {
    return (row_used[0] && row[0] == r) || (row_used[1] && row[1] == r);
  }
  bool col_on(uint32_t i) const { return (col_used[0] && io[0] == i) || (col_used[1] && io[1] == i); }
};

// Must-repair lines on the spares: two take spares 0 and 1 (lower line on
// spare 0), one takes the first spare of the order
void place_lines(std::vector<uint32_t> lines, const std::vector<unsigned>& order, bool used[2],
                 uint32_t at[2]) {
  std::sort(lines.begin(), lines.end());
  if (lines.size() == 2) {
    used[0] = used[1] = true;
    at[0] = lines[0];
    at[1] = lines[1];
  } else if (lines.size() == 1) {
    used[order[0]] = true;
    at[order[0]]   = lines[0];
  }
}

// One candidate: kind sequence (0 row, 1 column), row order, column order
bool try_candidate(const MemCfg& c, const Analyzer& a, const std::vector<int>& kinds,
                   const std::vector<unsigned>& rows, const std::vector<unsigned>& cols,
                   Spares& s) {
  const unsigned w = c.width;
  s = Spares();
  place_lines(a.mr_rows, rows, s.row_used, s.row);
  place_lines(a.mr_cols, cols, s.col_used, s.io);

  // Walk: store slots, then the positions of the used spares
  enum class Item { NONE, CELL, ROW_POS, COL_POS };
  size_t next = 0;
  for (;;) {
    Item     item = Item::NONE;
    uint32_t row = 0, io = 0;
    for (size_t k = 0; k < kStoreSlots && item == Item::NONE; ++k) {
      if (!a.used[k]) continue;
      const Cell& x = a.slot[k];
      if (s.row_on(x.row) || s.col_on(x.io)) continue;
      item = Item::CELL;
      row  = x.row;
      io   = x.io;
    }
    for (unsigned k = 0; k < 2 && item == Item::NONE; ++k) {
      if (!s.row_used[k]) continue;
      for (uint32_t pos : a.srow[k].positions) {
        if (pos >= w || s.col_on(pos)) continue;
        item = Item::ROW_POS;
        io   = pos;
        break;
      }
    }
    for (unsigned k = 0; k < 2 && item == Item::NONE; ++k) {
      if (!s.col_used[k]) continue;
      for (uint32_t r : a.scol[k].positions) {
        if (s.row_on(r)) continue;
        item = Item::COL_POS;
        row  = r;
        break;
      }
    }
    if (item == Item::NONE) break;

    if (next >= kinds.size()) return false;
    const bool take_row = kinds[next++] == 0;
    if (take_row && item == Item::ROW_POS) return false;
    if (!take_row && item == Item::COL_POS) return false;
    const std::vector<unsigned>& order = take_row ? rows : cols;
    bool* used = take_row ? s.row_used : s.col_used;
    size_t k = 0;
    while (k < order.size() && used[order[k]]) ++k;
    if (k == order.size()) return false;
    used[order[k]] = true;
    if (take_row) s.row[order[k]] = row;
    else s.io[order[k]] = io;
  }

  // Crossings: position W or W+1 of a used spare row
  for (unsigned k = 0; k < 2; ++k) {
    if (!s.row_used[k]) continue;
    for (uint32_t pos : a.srow[k].positions) {
      if (pos == w && s.col_used[0]) return false;
      if (pos == w + 1 && s.col_used[1]) return false;
    }
  }
  return true;
}

bool validate(const MemCfg& c, const Repair& r, const std::vector<Cell>& cells,
              const std::vector<uint32_t>& mr_rows, const std::vector<uint32_t>& mr_cols) {
  for (const Cell& x : cells)
    if (!row_replaced(r, x.row) && column_used(c, r, x.io)) return false;
  for (uint32_t row : mr_rows)
    if (!row_replaced(r, row)) return false;
  for (uint32_t io : mr_cols)
    if (column_used(c, r, io)) return false;
  return true;
}

}  // namespace

AnalysisResult analyze_memory(const MemCfg& c, const std::vector<FailRead>& fails) {
  AnalysisResult res;
  Analyzer a(c);
  bool any_main = false;

  for (const FailRead& f : fails) {
    FailSummary s;
    if (!make_summary(c, f, s)) continue;
    if (s.run == RunKind::MAIN) {
      any_main = true;
      a.main_summary(s);
    } else {
      a.spare_summary(s);
    }
  }

  res.needs_repair = any_main;
  unsigned good_rows = 0, good_cols = 0;
  for (unsigned k = 0; k < 2; ++k) {
    res.spare_rows[k] = a.srow[k];
    res.spare_cols[k] = a.scol[k];
    if (a.srow[k].overflow) res.bad_spares |= 1u << k;
    else ++good_rows;
    if (a.scol[k].overflow) res.bad_spares |= 1u << (2 + k);
    else ++good_cols;
  }

  // Must-repair rule again with the good spares
  if (!a.dead) {
    a.check_limits(good_rows, good_cols);
    if (!a.dead) {
      a.must_repair({}, good_rows, good_cols);
      a.check_limits(good_rows, good_cols);
      a.free_mr_slots();
    }
  }

  res.mr_rows = a.mr_rows;
  res.mr_cols = a.mr_cols;
  std::sort(res.mr_rows.begin(), res.mr_rows.end());
  std::sort(res.mr_cols.begin(), res.mr_cols.end());
  res.store = a.store();

  if (a.dead) {
    res.reason = a.reason;
    return res;
  }
  if (!any_main) {
    res.repairable = true;
    res.reason     = "no failing main read";
    return res;
  }

  // Kind sequences in the order RRCC, RCRC, RCCR, CRRC, CRCR, CCRR
  std::vector<int> kinds(good_rows - a.mr_rows.size(), 0);
  kinds.insert(kinds.end(), good_cols - a.mr_cols.size(), 1);
  std::vector<std::vector<int>> sequences;
  do sequences.push_back(kinds);
  while (std::next_permutation(kinds.begin(), kinds.end()));

  const auto row_orders = spare_orders(a.srow, a.mr_rows.size());
  const auto col_orders = spare_orders(a.scol, a.mr_cols.size());
  for (const std::vector<int>& seq : sequences)
    for (const std::vector<unsigned>& ro : row_orders)
      for (const std::vector<unsigned>& co : col_orders) {
        Spares s;
        if (!try_candidate(c, a, seq, ro, co, s)) continue;
        res.repairable = true;
        for (unsigned k = 0; k < 2; ++k) {
          res.row_used[k] = s.row_used[k];
          res.row[k]      = s.row_used[k] ? s.row[k] : 0;
          res.io_used[k]  = s.col_used[k];
          res.io[k]       = s.col_used[k] ? s.io[k] : 0;
          if (s.row_used[k]) res.rows_used.push_back(s.row[k]);
        }
        for (unsigned k = 0; k < 2; ++k)
          if (s.col_used[k]) res.ios_used.push_back(s.io[k]);
        res.repair = build_repair(c, res);
        res.reason = "repairable";
        return res;
      }
  res.reason = "no candidate covers every cell and meets every condition";
  return res;
}

bool repair_covers(const MemCfg& c, const Repair& r, const std::vector<Cell>& cells,
                   const std::vector<uint32_t>& mr_rows, const std::vector<uint32_t>& mr_cols) {
  return validate(c, r, cells, mr_rows, mr_cols);
}

// =============================================================================
// Run
// =============================================================================
uint32_t RunOutcome::result_reg(unsigned half) const {
  uint32_t v = 0;
  for (unsigned i = 0; i < 16; ++i) v |= (unsigned(mems[half * 16 + i].result) & 3u) << (2 * i);
  return v;
}

std::string RunOutcome::timing_error() const {
  for (unsigned m = 0; m < kNumMems; ++m)
    if (!mems[m].timing_error.empty())
      return "memory " + std::to_string(m) + ": " + mems[m].timing_error;
  return "";
}

static uint32_t sat_add(uint32_t a, uint64_t b) {
  const uint64_t s = uint64_t(a) + b;
  return s > 0xffffffffull ? 0xffffffffu : uint32_t(s);
}

// =============================================================================
// Observed timing
// =============================================================================
// Position of one memory in the observed timing, and the idle cycles since
// its last operation by the model's own schedule
struct RefModel::Cursor {
  const std::vector<TimedOp>* seen     = nullptr;
  uint64_t                    own_idle = 0;
};

static std::string op_text(size_t k, const SeqOp& s) {
  char buf[128];
  std::snprintf(buf, sizeof buf, "operation %zu (%s pass %u element %u, %s of 0x%x)", k,
                run_name(s.run), s.bkg, s.elem, s.write ? "write" : "read", s.laddr);
  return buf;
}

// Idle cycles before operation s: the observed gap while the bus agrees with
// the model, else own, the model's schedule. The first operation of a memory
// follows the model, which lets the macro idle before its test.
static uint64_t observed_idle(const SeqOp& s, uint64_t own, const std::vector<TimedOp>& seen,
                              MemRun& out) {
  if (!out.timing_error.empty()) return own;
  const size_t k = out.timed_ops;
  char buf[160];
  if (k >= seen.size()) {
    out.timing_error = op_text(k, s) + " never reached the macro";
    return own;
  }
  const TimedOp& t = seen[k];
  if (t.write != s.write || t.addr != s.laddr) {
    std::snprintf(buf, sizeof buf, ": a %s of 0x%x reached the macro in cycle %llu",
                  t.write ? "write" : "read", t.addr, (unsigned long long)t.cycle);
    out.timing_error = op_text(k, s) + buf;
    return own;
  }
  if (k > 0 && t.cycle <= seen[k - 1].cycle) {
    std::snprintf(buf, sizeof buf, ": cycle %llu does not follow cycle %llu",
                  (unsigned long long)t.cycle, (unsigned long long)seen[k - 1].cycle);
    out.timing_error = op_text(k, s) + buf;
    return own;
  }
  ++out.timed_ops;
  if (k == 0) return own;

  const uint64_t gap = t.cycle - seen[k - 1].cycle - 1;
  if (!s.phase_first && gap < s.pause_before) {
    std::snprintf(buf, sizeof buf, ": %llu idle cycles before it, pauses of %llu programmed",
                  (unsigned long long)gap, (unsigned long long)s.pause_before);
    out.timing_error = op_text(k, s) + buf;
  }
  if (gap >= MacroModel::kRetentionCycles) {
    ++out.retention_gaps;
    if (own < MacroModel::kRetentionCycles) ++out.stall_gaps;
  }
  return gap;
}

// Operations observed on memories that the model does not test
static void check_untested(RunOutcome& o, const RunHooks& hooks) {
  if (!hooks.timing) return;
  for (unsigned m = 0; m < kNumMems; ++m) {
    const size_t n = (*hooks.timing)[m].size();
    if (o.mems[m].tested || n == 0) continue;
    o.mems[m].timed        = true;
    o.mems[m].timing_error =
        std::to_string(n) + " operations reached the macro of an untested memory";
  }
}

void RefModel::run_phase(const MemCfg& c, unsigned mem, const Algorithm& alg, RunKind run,
                         Ovr ovr, const Repair& func, uint32_t pause_len, MacroModel* macro,
                         const RunHooks& hooks, Cursor& cursor, MemRun& out) const {
  out.selections.push_back(ovr);
  if (macro) macro->set_repair(override_repair(c, ovr, func));

  const unsigned w = c.width;
  const std::vector<SeqOp> ops = phase_ops(c, alg, run, pause_len);
  for (const SeqOp& s : ops) {
    // Idle cycles past the retention time change nothing, so an observed
    // stall is cut to that length
    if (cursor.seen) {
      const uint64_t idle =
          observed_idle(s, cursor.own_idle + s.pause_before, *cursor.seen, out);
      if (macro)
        for (uint64_t k = 0; k < std::min<uint64_t>(idle, MacroModel::kRetentionCycles); ++k)
          macro->idle_cycle();
    } else if (macro) {
      for (uint64_t k = 0; k < s.pause_before; ++k) macro->idle_cycle();
    }
    cursor.own_idle = 0;

    BusOp b;
    b.kind = s.write ? BusKind::WRITE : BusKind::READ;
    b.mem  = mem;
    b.ovr  = ovr;
    b.addr = s.laddr;
    b.data = op_data(s.bkg, s.pol, w);
    b.op   = s;

    if (s.write) {
      if (macro) macro->write(s.laddr, b.data);
    } else {
      b.rdata    = macro ? masked(macro->read(s.laddr), w) : b.data;
      b.syndrome = masked(xor_word(b.data, b.rdata), w);
      if (hooks.force_fail && hooks.force_fail(mem, s) && is_zero(b.syndrome))
        b.syndrome[0] |= 1u;
      b.fail = !is_zero(b.syndrome);
    }
    out.ops.push_back(b);

    if (b.fail) {
      FailRead f;
      f.mem      = mem;
      f.run      = run;
      f.pass     = s.bkg;
      f.elem     = s.elem;
      f.rpos     = s.rpos;
      f.laddr    = s.laddr;
      f.prow     = model_phys_row(c, (s.laddr >> c.col_bits));
      f.pcol     = model_phys_col(c, s.laddr & ((1u << c.col_bits) - 1u));
      f.syndrome = b.syndrome;
      f.op_index = out.ops.size() - 1;
      out.fails.push_back(f);
      switch (run) {
        case RunKind::MAIN: ++out.main_fails; break;
        case RunKind::SPARE_A:
        case RunKind::SPARE_B: ++out.spare_fails; break;
        case RunKind::VERIFY: ++out.verify_fails; break;
      }
    }
  }

  // Pause elements after the last operation of the phase; with a timing the
  // gap to the next operation holds them
  const uint64_t tail = ops.empty()
                            ? uint64_t(num_backgrounds(w)) * alg.pause_elements() * pause_len
                            : trailing_pause(alg, pause_len);
  cursor.own_idle += tail;
  if (macro && !cursor.seen)
    for (uint64_t k = 0; k < tail; ++k) macro->idle_cycle();
}

RunOutcome RefModel::run(const RunCfg& cfg, const std::vector<MacroModel*>& macros,
                         std::array<Repair, kNumMems>* func_repair,
                         const RunHooks& hooks) const {
  RunOutcome o;
  o.done = true;
  if (func_repair) o.func_repair = *func_repair;

  if (cfg.use_store) {
    const ProgramCheck pc = check_program(cfg.ucode);
    if (pc.error) {
      o.error = pc.error;
      check_untested(o, hooks);
      return o;
    }
    o.algorithm = pc.algorithm;
  } else {
    o.algorithm = march_c_minus();
  }

  uint32_t present = 0;
  for (unsigned i = 0; i < kNumMems && i < table_.size(); ++i)
    if (table_[i].present) present |= 1u << i;
  const uint32_t mask = cfg.mem_en & present;
  if (mask == 0) {
    o.error = kErrNoMemory;
    check_untested(o, hooks);
    return o;
  }

  bool all_good = true;
  for (unsigned mem = 0; mem < kNumMems; ++mem) {
    if (!((mask >> mem) & 1u)) continue;
    const MemCfg& c = table_[mem];
    MacroModel* macro = mem < macros.size() ? macros[mem] : nullptr;
    MemRun& m = o.mems[mem];
    m.tested = true;

    if (macro)
      for (uint64_t k = 0; k < hooks.pre_idle; ++k) macro->idle_cycle();
    Cursor cursor;
    if (hooks.timing) {
      cursor.seen = &(*hooks.timing)[mem];
      m.timed     = true;
    }

    m.phases.push_back(Phase::SELECT);
    m.phases.push_back(Phase::MAIN);
    run_phase(c, mem, o.algorithm, RunKind::MAIN, Ovr::NONE, o.func_repair[mem], cfg.pause_len,
              macro, hooks, cursor, m);
    const bool main_fail = m.main_fails > 0;

    if (main_fail && (cfg.repair_en || cfg.spare_en)) {
      m.spare_run = true;
      m.phases.push_back(Phase::SPARE_A);
      run_phase(c, mem, o.algorithm, RunKind::SPARE_A, Ovr::SPARE_A, o.func_repair[mem],
                cfg.pause_len, macro, hooks, cursor, m);
      m.phases.push_back(Phase::SPARE_B);
      run_phase(c, mem, o.algorithm, RunKind::SPARE_B, Ovr::SPARE_B, o.func_repair[mem],
                cfg.pause_len, macro, hooks, cursor, m);
    }

    // SPARE follows the last memory that ran spare passes
    if (m.spare_run) o.spare_bits = analyze_memory(c, m.fails).bad_spares;

    if (main_fail && cfg.repair_en) {
      m.phases.push_back(Phase::ANALYZE);
      m.analyzed = true;
      m.analysis = hooks.analysis ? hooks.analysis(mem, m) : analyze_memory(c, m.fails);
      if (m.analysis.repairable) {
        m.phases.push_back(Phase::REPAIR);
        BusOp b;
        b.kind = BusKind::REPAIR;
        b.mem  = mem;
        b.ovr  = Ovr::FUNC;
        const uint64_t bits = m.analysis.repair.pack();
        b.data = Word{bits, 0, 0, 0};
        m.ops.push_back(b);
        m.repair_loaded      = true;
        m.repair             = m.analysis.repair;
        o.func_repair[mem]   = m.analysis.repair;

        m.phases.push_back(Phase::VERIFY);
        run_phase(c, mem, o.algorithm, RunKind::VERIFY, Ovr::FUNC, o.func_repair[mem],
                  cfg.pause_len, macro, hooks, cursor, m);
        m.result = m.verify_fails ? Result::FAIL : Result::REPAIRED;
      } else {
        m.result = Result::FAIL;
      }
      // The signature waits in the repair phase
      m.phases.push_back(Phase::REPAIR);
      m.sig_offered = true;
      m.sig_status  = m.result;
      m.sig_repair  = m.repair_loaded ? m.repair : Repair();
    } else {
      m.result = main_fail ? Result::FAIL : Result::PASS;
    }
    m.phases.push_back(Phase::RELEASE);

    if (cursor.seen && m.timing_error.empty() && m.timed_ops < cursor.seen->size())
      m.timing_error = std::to_string(cursor.seen->size() - m.timed_ops) +
                       " operations reached the macro after the last one of the model";

    if (macro) macro->set_repair(o.func_repair[mem]);
    o.fail_cnt = sat_add(o.fail_cnt, m.fails.size());
    if (m.result != Result::PASS && m.result != Result::REPAIRED) all_good = false;
  }

  o.go = all_good;
  check_untested(o, hooks);
  if (func_repair) *func_repair = o.func_repair;
  return o;
}

}  // namespace ref
}  // namespace cm
