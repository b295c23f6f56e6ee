// =============================================================================
// cm_bira_model.cpp : fault maps, exhaustive allocator and March reads
// =============================================================================

#include "cm_bira_model.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <sstream>
#include <tuple>

namespace bira {

// =============================================================================
// Shape
// =============================================================================
unsigned Shape::backgrounds() const {
  unsigned bits = 0;
  while ((1u << bits) < width) bits++;
  return bits + 1;
}

static uint32_t swap_low_bits(uint32_t row) {
  uint32_t b0 = row & 1u;
  uint32_t b1 = (row >> 1) & 1u;
  return (row & ~3u) | (b0 << 1) | b1;
}

uint32_t Shape::phys_row(uint32_t lrow) const {
  uint32_t row = row_swap ? swap_low_bits(lrow) : lrow;
  return (row ^ row_xor) & (rows() - 1);
}

uint32_t Shape::log_row(uint32_t prow) const {
  uint32_t row = (prow ^ row_xor) & (rows() - 1);
  return row_swap ? swap_low_bits(row) : row;
}

// =============================================================================
// Fault map
// =============================================================================
static const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::SA0: return "sa0";
    case Kind::SA1: return "sa1";
    case Kind::TF_UP: return "tf_up";
    case Kind::TF_DOWN: return "tf_down";
    case Kind::LATE: return "late";
  }
  return "?";
}

void FaultMap::add(const Cell& cell) {
  Cell c = cell;
  if (c.spare >= 0) c.row = 0;
  for (const Cell& old : cells) {
    if (old.spare == c.spare && old.row == c.row && old.mux == c.mux && old.col == c.col) return;
  }
  cells.push_back(c);
}

std::string FaultMap::describe(size_t max_cells) const {
  std::ostringstream out;
  out << "  shape " << shape.name << " (A=" << shape.addr_bits << " C=" << shape.col_bits
      << " W=" << shape.width << " L=" << shape.latency << " S=" << shape.stages
      << " swap=" << shape.row_swap << " row_xor=0x" << std::hex << shape.row_xor << " col_xor=0x"
      << shape.col_xor << std::dec << "), seed " << seed << ", " << cells.size() << " cells\n";
  for (const std::string& d : defects) out << "    defect: " << d << "\n";
  FailSet fs(*this);
  std::set<std::pair<uint32_t, uint32_t>> array;
  for (const Cell& c : cells) {
    if (c.spare < 0) array.insert({c.row, c.col});
  }
  out << "    failing (row,col) collapsed over the mux:";
  size_t n = 0;
  for (auto& rc : array) {
    if (n++ == max_cells) {
      out << " ... (" << array.size() << " in all)";
      break;
    }
    out << " (" << rc.first << "," << rc.second << ")";
  }
  out << "\n";
  for (int k = 0; k < 2; k++) {
    out << "    spare row " << k << " failing columns:";
    for (unsigned c = 0; c < shape.width + 2; c++) {
      if (fs.spare_cols[k][c]) out << " " << c;
    }
    out << "\n";
  }
  return out.str();
}

FailSet::FailSet(const FaultMap& map) {
  width         = map.shape.width;
  rows          = map.shape.rows();
  unsigned nwrd = (rows + 63) / 64;
  col_rows.assign(width + 2, std::vector<uint64_t>(nwrd, 0));
  spare_cols[0].assign(width + 2, false);
  spare_cols[1].assign(width + 2, false);
  for (const Cell& c : map.cells) {
    if (c.spare < 0) {
      col_rows[c.col][c.row >> 6] |= 1ull << (c.row & 63);
    } else {
      spare_cols[c.spare][c.col] = true;
    }
  }
}

// =============================================================================
// Repair value
// =============================================================================
bool Repair::operator==(const Repair& other) const {
  return encode_repair(*this) == encode_repair(other);
}

Repair decode_repair(uint64_t bits) {
  Repair r;
  r.row_en[0] = (bits >> 0) & 1u;
  r.row_en[1] = (bits >> 1) & 1u;
  r.row[0]    = (bits >> 2) & 0x3FFFu;
  r.row[1]    = (bits >> 16) & 0x3FFFu;
  r.io_en[0]  = (bits >> 30) & 1u;
  r.io_en[1]  = (bits >> 31) & 1u;
  r.io_pos[0] = (bits >> 32) & 0xFFu;
  r.io_pos[1] = (bits >> 40) & 0xFFu;
  return r;
}

uint64_t encode_repair(const Repair& r) {
  uint64_t bits = 0;
  bits |= uint64_t(r.row_en[0]) << 0;
  bits |= uint64_t(r.row_en[1]) << 1;
  bits |= uint64_t(r.row[0] & 0x3FFFu) << 2;
  bits |= uint64_t(r.row[1] & 0x3FFFu) << 16;
  bits |= uint64_t(r.io_en[0]) << 30;
  bits |= uint64_t(r.io_en[1]) << 31;
  bits |= uint64_t(r.io_pos[0] & 0xFFu) << 32;
  bits |= uint64_t(r.io_pos[1] & 0xFFu) << 40;
  return bits;
}

unsigned io_column(const Repair& r, unsigned io) {
  return io + ((r.io_en[0] && io >= r.io_pos[0]) ? 1u : 0u) +
         ((r.io_en[1] && io >= r.io_pos[1]) ? 1u : 0u);
}

std::string to_string(const Repair& r) {
  std::ostringstream out;
  out << "row_en=" << r.row_en[1] << r.row_en[0] << " row0=" << r.row[0] << " row1=" << r.row[1]
      << " io_en=" << r.io_en[1] << r.io_en[0] << " io_pos0=" << r.io_pos[0]
      << " io_pos1=" << r.io_pos[1];
  return out.str();
}

std::vector<std::string> uncovered(const FaultMap& map, const Repair& r, size_t limit) {
  std::vector<std::string> out;
  const unsigned W    = map.shape.width;
  const unsigned rows = map.shape.rows();
  std::vector<bool> used(W + 2, false);
  for (unsigned io = 0; io < W; io++) used[io_column(r, io)] = true;

  bool active[2];
  active[0] = r.row_en[0] && r.row[0] < rows;
  active[1] = r.row_en[1] && r.row[1] < rows && !(active[0] && r.row[0] == r.row[1]);
  for (int k = 0; k < 2; k++) {
    if (r.row_en[k] && r.row[k] >= rows) {
      out.push_back("spare row " + std::to_string(k) + " on row " + std::to_string(r.row[k]) +
                    ", outside the memory");
    }
  }

  for (const Cell& c : map.cells) {
    if (out.size() >= limit) break;
    if (c.spare < 0) {
      bool replaced = (active[0] && r.row[0] == c.row) || (active[1] && r.row[1] == c.row);
      if (!replaced && used[c.col]) {
        out.push_back("array cell row " + std::to_string(c.row) + " mux " +
                      std::to_string(c.mux) + " column " + std::to_string(c.col) + " (" +
                      kind_name(c.kind) + ") still accessed");
      }
    } else if (active[c.spare] && used[c.col]) {
      out.push_back("spare row " + std::to_string(c.spare) + " cell mux " +
                    std::to_string(c.mux) + " column " + std::to_string(c.col) +
                    " accessed on row " + std::to_string(r.row[c.spare]));
    }
  }
  return out;
}

// =============================================================================
// Exhaustive allocator
// =============================================================================
static Repair skip_repair(unsigned W, unsigned x, unsigned y) {
  Repair r;
  if (x == W && y == W + 1) return r;
  if (y == W + 1) {
    r.io_en[0]  = true;
    r.io_pos[0] = x;
    return r;
  }
  r.io_en[0]  = true;
  r.io_en[1]  = true;
  r.io_pos[0] = x;
  r.io_pos[1] = y - 1;
  return r;
}

Solution exhaustive(const FaultMap& map) {
  Solution sol;
  FailSet fs(map);
  const unsigned W    = fs.width;
  const unsigned ncol = W + 2;
  const unsigned nwrd = (fs.rows + 63) / 64;

  std::vector<std::vector<uint64_t>> suffix(ncol + 1, std::vector<uint64_t>(nwrd, 0));
  for (int c = int(ncol) - 1; c >= 0; c--) {
    for (unsigned w = 0; w < nwrd; w++) suffix[c][w] = suffix[c + 1][w] | fs.col_rows[c][w];
  }
  std::vector<unsigned> spare_fail[2];
  for (int k = 0; k < 2; k++) {
    for (unsigned c = 0; c < ncol; c++) {
      if (fs.spare_cols[k][c]) spare_fail[k].push_back(c);
    }
  }

  // The cheapest setting is kept, for readable reports
  unsigned              best = 0;
  std::vector<uint64_t> prefix(nwrd, 0);
  std::vector<uint64_t> mid(nwrd, 0);
  for (unsigned x = 0; x + 1 < ncol; x++) {
    std::fill(mid.begin(), mid.end(), 0);
    for (unsigned y = x + 1; y < ncol; y++) {
      // Rows that still hold an accessed failing cell
      std::vector<uint32_t> need;
      bool too_many = false;
      for (unsigned w = 0; w < nwrd && !too_many; w++) {
        uint64_t bits = prefix[w] | mid[w] | suffix[y + 1][w];
        while (bits) {
          unsigned b = __builtin_ctzll(bits);
          bits &= bits - 1;
          need.push_back(w * 64 + b);
          if (need.size() > 2) {
            too_many = true;
            break;
          }
        }
      }
      for (unsigned w = 0; w < nwrd; w++) mid[w] |= fs.col_rows[y][w];
      if (too_many) continue;

      bool good[2];
      for (int k = 0; k < 2; k++) {
        good[k] = true;
        for (unsigned c : spare_fail[k]) {
          if (c != x && c != y) good[k] = false;
        }
      }
      Repair r = skip_repair(W, x, y);
      bool ok  = false;
      if (need.empty()) {
        ok = true;
      } else if (need.size() == 1) {
        int k = good[0] ? 0 : (good[1] ? 1 : -1);
        if (k >= 0) {
          ok          = true;
          r.row_en[k] = true;
          r.row[k]    = need[0];
        }
      } else if (good[0] && good[1]) {
        ok          = true;
        r.row_en[0] = true;
        r.row_en[1] = true;
        r.row[0]    = need[0];
        r.row[1]    = need[1];
      }
      if (!ok) continue;
      unsigned cost = unsigned(need.size()) + (x < W ? 1u : 0u) + (y < W ? 1u : 0u);
      if (!sol.repairable || cost < best) {
        sol.repair = r;
        best       = cost;
      }
      sol.repairable = true;
      sol.settings++;
    }
    for (unsigned w = 0; w < nwrd; w++) prefix[w] |= fs.col_rows[x][w];
  }
  return sol;
}

Solution exhaustive_naive(const FaultMap& map) {
  Solution sol;
  const unsigned W    = map.shape.width;
  const unsigned rows = map.shape.rows();
  for (unsigned r0 = 0; r0 <= rows; r0++) {
    for (unsigned r1 = 0; r1 <= rows; r1++) {
      for (unsigned p0 = 0; p0 <= W + 1; p0++) {
        for (unsigned p1 = 0; p1 <= W + 1; p1++) {
          Repair r;
          r.row_en[0] = r0 < rows;
          r.row[0]    = r0 < rows ? r0 : 0;
          r.row_en[1] = r1 < rows;
          r.row[1]    = r1 < rows ? r1 : 0;
          r.io_en[0]  = p0 <= W;
          r.io_pos[0] = p0 <= W ? p0 : 0;
          r.io_en[1]  = p1 <= W;
          r.io_pos[1] = p1 <= W ? p1 : 0;
          if (uncovered(map, r, 1).empty()) {
            if (!sol.repairable) sol.repair = r;
            sol.repairable = true;
            sol.settings++;
          }
        }
      }
    }
  }
  return sol;
}

unsigned bad_spares(const FaultMap& map) {
  FailSet fs(map);
  unsigned bad = 0;
  for (int k = 0; k < 2; k++) {
    unsigned n = 0;
    for (unsigned c = 0; c < fs.width + 2; c++) n += fs.spare_cols[k][c] ? 1 : 0;
    if (n > 2) bad |= 1u << k;
  }
  for (int j = 0; j < 2; j++) {
    unsigned n = 0;
    for (uint64_t w : fs.col_rows[fs.width + j]) n += __builtin_popcountll(w);
    if (n > 2) bad |= 4u << j;
  }
  return bad;
}

// =============================================================================
// March C- reads
// =============================================================================
struct MarchOp {
  bool     read;
  unsigned pol;
};

struct MarchElem {
  bool                 down;
  std::vector<MarchOp> ops;
};

static const std::vector<MarchElem>& march_c_minus() {
  static const std::vector<MarchElem> elems = {
      {false, {{false, 0}}},
      {false, {{true, 0}, {false, 1}}},
      {false, {{true, 1}, {false, 0}}},
      {true, {{true, 0}, {false, 1}}},
      {true, {{true, 1}, {false, 0}}},
      {false, {{true, 0}}},
  };
  return elems;
}

static unsigned bkg_bit(unsigned bkg, unsigned io) { return bkg == 0 ? 0u : (io >> (bkg - 1)) & 1u; }

static unsigned run_column(Run run, unsigned W, unsigned io) {
  switch (run) {
    case Run::MAIN: return io;
    case Run::SPARE_A: return io + (io >= W - 2 ? 2u : 0u);
    case Run::SPARE_B: return io + 2;
  }
  return io;
}

static int run_io(Run run, unsigned W, unsigned col) {
  switch (run) {
    case Run::MAIN: return col < W ? int(col) : -1;
    case Run::SPARE_A:
      if (col < W - 2) return int(col);
      if (col == W) return int(W - 2);
      if (col == W + 1) return int(W - 1);
      return -1;
    case Run::SPARE_B: return col >= 2 ? int(col - 2) : -1;
  }
  return -1;
}

static int run_spare_at(Run run, uint32_t lrow) {
  if (run == Run::SPARE_A && lrow < 2) return int(lrow);
  if (run == Run::SPARE_B && lrow >= 2 && lrow < 4) return int(lrow - 2);
  return -1;
}

std::vector<FailRead> march_reads(const FaultMap& map, Run run, std::vector<uint8_t>& state,
                                  std::vector<bool>& detected) {
  const Shape&   sh = map.shape;
  const unsigned W  = sh.width;
  const unsigned C  = sh.col_bits;
  const unsigned N  = run == Run::SPARE_B ? 4u * sh.muxes() : sh.words();

  // Faulty cells by logical address
  std::map<uint32_t, std::vector<std::pair<unsigned, unsigned>>> at;
  for (unsigned ci = 0; ci < map.cells.size(); ci++) {
    const Cell& c = map.cells[ci];
    uint32_t lrow;
    if (c.spare < 0) {
      lrow = sh.log_row(c.row);
      if (run == Run::SPARE_B && lrow >= 4) continue;
      if (run_spare_at(run, lrow) >= 0) continue;
    } else {
      if (run == Run::MAIN) continue;
      lrow = (run == Run::SPARE_A ? 0u : 2u) + unsigned(c.spare);
    }
    int io = run_io(run, W, c.col);
    if (io < 0) continue;
    uint32_t laddr = (lrow << C) | ((c.mux ^ sh.col_xor) & (sh.muxes() - 1));
    at[laddr].push_back({unsigned(io), ci});
  }
  for (auto& kv : at) std::sort(kv.second.begin(), kv.second.end());

  std::vector<FailRead> reads;
  uint64_t base = 0;
  int64_t  last = -1;
  for (unsigned b = 0; b < sh.backgrounds(); b++) {
    const auto& elems = march_c_minus();
    for (unsigned e = 0; e < elems.size(); e++) {
      const MarchElem& el = elems[e];
      unsigned nreads = 0;
      for (const MarchOp& op : el.ops) nreads += op.read ? 1 : 0;

      auto visit = [&](uint32_t laddr, const std::vector<std::pair<unsigned, unsigned>>& cells) {
        uint64_t q    = el.down ? (N - 1 - laddr) : laddr;
        unsigned rpos = 0;
        for (const MarchOp& op : el.ops) {
          if (!op.read) {
            for (auto& ioc : cells) {
              const Cell& c = map.cells[ioc.second];
              unsigned d    = bkg_bit(b, ioc.first) ^ op.pol;
              uint8_t& s    = state[ioc.second];
              if (c.kind == Kind::TF_UP) {
                if (!(s == 0 && d == 1)) s = uint8_t(d);
              } else if (c.kind == Kind::TF_DOWN) {
                if (!(s == 1 && d == 0)) s = uint8_t(d);
              } else {
                s = uint8_t(d);
              }
            }
            continue;
          }
          std::vector<unsigned> fails;
          for (auto& ioc : cells) {
            const Cell& c   = map.cells[ioc.second];
            unsigned expect = bkg_bit(b, ioc.first) ^ op.pol;
            unsigned value  = expect;
            switch (c.kind) {
              case Kind::SA0: value = 0; break;
              case Kind::SA1: value = 1; break;
              case Kind::TF_UP:
              case Kind::TF_DOWN: value = state[ioc.second]; break;
              case Kind::LATE:
                if (run == Run::MAIN && c.bkg == b && c.elem == e) value = expect ^ 1u;
                break;
            }
            if (value != expect) {
              fails.push_back(ioc.first);
              detected[ioc.second] = true;
            }
          }
          uint64_t idx = base + q * nreads + rpos;
          rpos++;
          if (fails.empty()) continue;
          FailRead fr;
          fr.run       = run;
          fr.bkg       = b;
          fr.elem      = e;
          fr.laddr     = laddr;
          uint32_t lrw = laddr >> C;
          fr.prow      = sh.phys_row(lrw);
          int k        = run_spare_at(run, lrw);
          fr.spare_row = k >= 0;
          fr.spare_idx = k >= 0 ? unsigned(k) : 0u;
          fr.ios       = fails;
          fr.gap       = uint64_t(int64_t(idx) - last - 1);
          last         = int64_t(idx);
          reads.push_back(fr);
        }
      };

      if (el.down) {
        for (auto it = at.rbegin(); it != at.rend(); ++it) visit(it->first, it->second);
      } else {
        for (auto it = at.begin(); it != at.end(); ++it) visit(it->first, it->second);
      }
      base += uint64_t(N) * nreads;
    }
  }
  return reads;
}

std::vector<FailRead> all_reads(const FaultMap& map, uint64_t seed, std::vector<bool>* detected) {
  std::mt19937_64 rng(seed ^ 0x5EEDu);
  std::vector<uint8_t> state(map.cells.size());
  for (auto& s : state) s = uint8_t(rng() & 1u);
  std::vector<bool> seen(map.cells.size(), false);
  std::vector<FailRead> out;
  for (Run run : {Run::MAIN, Run::SPARE_A, Run::SPARE_B}) {
    std::vector<FailRead> part = march_reads(map, run, state, seen);
    out.insert(out.end(), part.begin(), part.end());
  }
  if (detected) *detected = seen;
  return out;
}

Summary make_summary(const FailRead& read, const Shape& shape) {
  const unsigned W = shape.width;
  Summary s;
  s.valid     = true;
  s.run       = unsigned(read.run);
  s.spare_row = read.spare_row;
  s.spare_idx = read.spare_idx;
  s.prow      = read.prow;
  std::vector<unsigned> pos;
  for (unsigned io : read.ios) {
    unsigned col = run_column(read.run, W, io);
    if (read.run == Run::MAIN || read.spare_row || col >= W) pos.push_back(col);
  }
  std::sort(pos.begin(), pos.end());
  s.count = unsigned(std::min<size_t>(3, pos.size()));
  s.pos0  = pos.size() > 0 ? pos[0] : 0;
  s.pos1  = pos.size() > 1 ? pos[1] : 0;
  return s;
}

// =============================================================================
// Random maps
// =============================================================================
Shape make_shape(const char* name, unsigned a, unsigned c, unsigned w, unsigned l, unsigned s,
                 bool swap, uint32_t row_xor, uint32_t col_xor) {
  Shape sh;
  sh.name      = name;
  sh.addr_bits = a;
  sh.col_bits  = c;
  sh.width     = w;
  sh.latency   = l;
  sh.stages    = s;
  sh.row_swap  = swap;
  sh.row_xor   = row_xor;
  sh.col_xor   = col_xor;
  return sh;
}

const std::vector<Shape>& random_shapes() {
  static const std::vector<Shape> shapes = {
      make_shape("64x4x32", 8, 2, 32, 1, 0, true, 0x15, 1),
      make_shape("256x2x64", 9, 1, 64, 2, 1, false, 0x03, 0),
      make_shape("256x4x8", 10, 2, 8, 3, 0, true, 0x80, 2),
      make_shape("128x2x256", 8, 1, 256, 3, 3, false, 0x41, 1),
      make_shape("256x1x20", 8, 0, 20, 1, 2, true, 0x00, 0),
  };
  return shapes;
}

namespace {

class Gen {
 public:
  Gen(const Shape& shape, uint64_t seed) : sh_(shape), rng_(seed) {
    map_.shape = shape;
    map_.seed  = seed;
  }

  unsigned pick(unsigned n) { return unsigned(rng_() % n); }
  bool chance(unsigned percent) { return pick(100) < percent; }

  Kind kind(bool late_ok) {
    unsigned p = pick(100);
    if (p < 35) return Kind::SA0;
    if (p < 70) return Kind::SA1;
    if (p < 80) return Kind::TF_UP;
    if (p < 90) return Kind::TF_DOWN;
    return late_ok ? Kind::LATE : Kind::SA1;
  }

  void cell(int spare, uint32_t row, uint32_t mux, uint32_t col) {
    Cell c;
    c.spare = spare;
    c.row   = row;
    c.mux   = mux;
    c.col   = col;
    c.kind  = kind(spare < 0 && col < sh_.width);
    if (c.kind == Kind::LATE) {
      c.bkg  = pick(sh_.backgrounds());
      c.elem = 1 + pick(5);
    }
    map_.add(c);
  }

  void scatter() {
    unsigned n = 1 + pick(3);
    std::ostringstream d;
    d << "scatter";
    for (unsigned i = 0; i < n; i++) {
      uint32_t row = pick(sh_.rows());
      uint32_t mux = pick(sh_.muxes());
      uint32_t col = chance(8) ? sh_.width + pick(2) : pick(sh_.width);
      cell(-1, row, mux, col);
      d << " (" << row << "," << mux << "," << col << ")";
    }
    map_.defects.push_back(d.str());
  }

  void cluster() {
    uint32_t row = pick(sh_.rows());
    uint32_t col = pick(sh_.width);
    uint32_t mux = pick(sh_.muxes());
    unsigned h   = 1 + pick(3);
    unsigned w   = 1 + pick(3);
    unsigned n   = 0;
    for (unsigned i = 0; i < h; i++) {
      for (unsigned j = 0; j < w; j++) {
        uint32_t r = row + i;
        uint32_t c = col + j;
        if (r >= sh_.rows() || c >= sh_.width) continue;
        if (chance(65) || (n == 0 && i + 1 == h && j + 1 == w)) {
          cell(-1, r, mux, c);
          n++;
        }
      }
    }
    if (n == 0) cell(-1, row, mux, col);
    std::ostringstream d;
    d << "cluster at row " << row << " mux " << mux << " col " << col << ", " << h << "x" << w;
    map_.defects.push_back(d.str());
  }

  void full_row() {
    uint32_t row   = pick(sh_.rows());
    bool     spare = chance(50);
    for (uint32_t m = 0; m < sh_.muxes(); m++) {
      for (uint32_t c = 0; c < sh_.width + (spare ? 2 : 0); c++) cell(-1, row, m, c);
    }
    map_.defects.push_back("full row " + std::to_string(row) +
                           (spare ? " with its spare column cells" : ""));
  }

  void partial_row() {
    uint32_t row  = pick(sh_.rows());
    unsigned len  = 2 + pick(std::max(1u, sh_.width / 2 - 1));
    uint32_t from = pick(sh_.width - std::min(len, sh_.width - 1));
    bool     all  = chance(40);
    uint32_t mux  = pick(sh_.muxes());
    for (uint32_t m = 0; m < sh_.muxes(); m++) {
      if (!all && m != mux) continue;
      for (uint32_t c = from; c < std::min(from + len, sh_.width); c++) cell(-1, row, m, c);
    }
    std::ostringstream d;
    d << "partial row " << row << " columns " << from << ".." << std::min(from + len, sh_.width) - 1
      << (all ? " all muxes" : " mux " + std::to_string(mux));
    map_.defects.push_back(d.str());
  }

  void full_col() {
    uint32_t col   = pick(sh_.width);
    bool     all   = chance(40);
    uint32_t mux   = pick(sh_.muxes());
    bool     spare = chance(40);
    for (uint32_t m = 0; m < sh_.muxes(); m++) {
      if (!all && m != mux) continue;
      for (uint32_t r = 0; r < sh_.rows(); r++) cell(-1, r, m, col);
      if (spare) {
        cell(0, 0, m, col);
        cell(1, 0, m, col);
      }
    }
    std::ostringstream d;
    d << "full column " << col << (all ? " all muxes" : " mux " + std::to_string(mux))
      << (spare ? " through both spare rows" : "");
    map_.defects.push_back(d.str());
  }

  void partial_col() {
    uint32_t col = pick(sh_.width);
    uint32_t mux = pick(sh_.muxes());
    unsigned n   = 2 + pick(5);
    std::ostringstream d;
    d << "partial column " << col << " mux " << mux << " rows";
    if (chance(50)) {
      uint32_t from = pick(sh_.rows() - n);
      for (uint32_t r = from; r < from + n; r++) cell(-1, r, mux, col);
      d << " " << from << ".." << from + n - 1;
    } else {
      for (unsigned i = 0; i < n; i++) {
        uint32_t r = pick(sh_.rows());
        cell(-1, r, mux, col);
        d << " " << r;
      }
    }
    map_.defects.push_back(d.str());
  }

  unsigned spare_count(unsigned limit) {
    unsigned p = pick(100);
    if (p < 40) return 1;
    if (p < 70) return 2;
    if (p < 90) return 3 + pick(6);
    return limit;
  }

  void spare_row() {
    int      k = int(pick(2));
    unsigned n = spare_count(sh_.width + 2);
    std::ostringstream d;
    d << "spare row " << k << " columns";
    if (n >= sh_.width + 2) {
      for (uint32_t c = 0; c < sh_.width + 2; c++) cell(k, 0, pick(sh_.muxes()), c);
      d << " all";
    } else {
      for (unsigned i = 0; i < n; i++) {
        uint32_t c = chance(20) ? sh_.width + pick(2) : pick(sh_.width + 2);
        cell(k, 0, pick(sh_.muxes()), c);
        d << " " << c;
      }
    }
    map_.defects.push_back(d.str());
  }

  void spare_col() {
    unsigned j = pick(2);
    unsigned n = spare_count(sh_.rows());
    std::ostringstream d;
    d << "spare column " << j << " rows";
    if (n >= sh_.rows()) {
      for (uint32_t r = 0; r < sh_.rows(); r++) cell(-1, r, pick(sh_.muxes()), sh_.width + j);
      d << " all";
    } else {
      for (unsigned i = 0; i < n; i++) {
        uint32_t r = pick(sh_.rows());
        cell(-1, r, pick(sh_.muxes()), sh_.width + j);
        d << " " << r;
      }
    }
    map_.defects.push_back(d.str());
  }

  FaultMap build() {
    unsigned p = pick(100);
    unsigned n = p < 20 ? 1 : p < 55 ? 2 : p < 80 ? 3 : 4;
    for (unsigned i = 0; i < n; i++) {
      unsigned t = pick(100);
      if (t < 25) scatter();
      else if (t < 38) cluster();
      else if (t < 50) full_row();
      else if (t < 62) partial_row();
      else if (t < 74) full_col();
      else if (t < 86) partial_col();
      else if (t < 93) spare_row();
      else spare_col();
    }
    bool main_fail = false;
    for (const Cell& c : map_.cells) main_fail |= c.spare < 0 && c.col < sh_.width;
    if (!main_fail) scatter();
    bool again = true;
    while (again) {
      again = false;
      for (const Cell& c : map_.cells) main_fail |= c.spare < 0 && c.col < sh_.width;
      if (!main_fail) {
        cell(-1, pick(sh_.rows()), pick(sh_.muxes()), pick(sh_.width));
        again = true;
      }
    }
    return map_;
  }

 private:
  Shape           sh_;
  std::mt19937_64 rng_;
  FaultMap        map_;
};

}  // namespace

FaultMap random_map_on(const Shape& shape, uint64_t seed) { return Gen(shape, seed).build(); }

FaultMap random_map(uint64_t seed) {
  std::mt19937_64 rng(seed * 0x9E3779B97F4A7C15ull + 1);
  unsigned p = unsigned(rng() % 100);
  const auto& shapes = random_shapes();
  const Shape& sh    = p < 30 ? shapes[0] : p < 60 ? shapes[1] : p < 80 ? shapes[2]
                     : p < 90 ? shapes[3] : shapes[4];
  return random_map_on(sh, rng());
}

// =============================================================================
// Allocator self-check
// =============================================================================
namespace {

struct Hand {
  std::string name;
  FaultMap    map;
  bool        expect;
};

class HandMap {
 public:
  explicit HandMap(unsigned rows_log2, unsigned width) {
    map_.shape.name      = "hand";
    map_.shape.addr_bits = rows_log2;
    map_.shape.col_bits  = 0;
    map_.shape.width     = width;
  }
  HandMap& at(uint32_t row, uint32_t col) {
    Cell c;
    c.row = row;
    c.col = col;
    map_.add(c);
    return *this;
  }
  HandMap& spare(int k, uint32_t col) {
    Cell c;
    c.spare = k;
    c.col   = col;
    map_.add(c);
    return *this;
  }
  HandMap& row(uint32_t r, bool spare_cols) {
    for (uint32_t c = 0; c < map_.shape.width + (spare_cols ? 2 : 0); c++) at(r, c);
    return *this;
  }
  HandMap& col(uint32_t c, bool spare_rows) {
    for (uint32_t r = 0; r < map_.shape.rows(); r++) at(r, c);
    if (spare_rows) spare(0, c).spare(1, c);
    return *this;
  }
  FaultMap map() const { return map_; }

 private:
  FaultMap map_;
};

}  // namespace

int alloc_selfcheck(std::string& report) {
  std::ostringstream out;
  int failures = 0;
  const unsigned W = 8;
  std::vector<Hand> hands = {
      {"empty", HandMap(4, W).map(), true},
      {"three isolated cells", HandMap(4, W).at(1, 1).at(5, 3).at(9, 6).map(), true},
      {"four isolated cells", HandMap(4, W).at(1, 1).at(5, 3).at(9, 6).at(12, 0).map(), true},
      {"five isolated cells", HandMap(4, W).at(1, 1).at(5, 3).at(9, 6).at(12, 0).at(14, 7).map(),
       false},
      {"wordline and bitline", HandMap(4, W).row(7, false).col(2, false).map(), true},
      {"wordline and bitline through the spares", HandMap(4, W).row(7, true).col(2, true).map(),
       true},
      {"three wordlines", HandMap(4, W).row(1, false).row(4, false).row(9, false).map(), false},
      {"three bitlines", HandMap(4, W).col(1, false).col(4, false).col(6, false).map(), false},
      {"two wordlines and a cell", HandMap(4, W).row(3, true).row(8, true).at(11, 5).map(), true},
      {"bitline, spare column 0 dead",
       HandMap(4, W).col(2, false).at(0, W).at(5, W).at(9, W).map(), true},
      {"bitline, both spare columns dead",
       HandMap(4, W).col(2, false).at(0, W).at(5, W).at(9, W).at(1, W + 1).at(2, W + 1)
           .at(3, W + 1).map(),
       false},
      {"wordline, spare rows fail at 5 and 6",
       HandMap(4, W).row(3, false).spare(0, 5).spare(1, 6).map(), true},
      {"wordline and bitlines 1 and 4, spare rows fail at 5 and 6",
       HandMap(4, W).row(3, false).col(1, false).col(4, false).spare(0, 5).spare(1, 6).map(),
       false},
      {"wordline and bitlines 1 and 5, spare row 0 fails at 5",
       HandMap(4, W).row(3, false).col(1, false).col(5, false).spare(0, 5).spare(1, 6).map(),
       true},
      {"wordline, both spare rows dead",
       HandMap(4, W).row(3, false).spare(0, 0).spare(0, 1).spare(0, 2).spare(1, 3).spare(1, 4)
           .spare(1, 5).map(),
       false},
      {"cluster and two cells", HandMap(4, W).at(2, 4).at(2, 5).at(3, 4).at(3, 5).at(10, 0)
           .at(12, 7).map(),
       true},
      {"two bitlines, spare column 0 fails on row 9", HandMap(4, W).col(3, false).col(5, false)
           .at(9, W).map(),
       true},
      {"two bitlines, spare column 0 fails on row 9, spare rows dead",
       HandMap(4, W).col(3, false).col(5, false).at(9, W).spare(0, 0).spare(0, 1).spare(0, 2)
           .spare(1, 0).spare(1, 1).spare(1, 2).map(),
       false},
      {"spare row crossing at W+1 only, wordline", HandMap(4, W).row(6, false).spare(0, W + 1)
           .spare(1, W + 1).map(),
       true},
      {"bitline at W-1 with spare row crossings", HandMap(4, W).col(W - 1, false).row(2, false)
           .row(6, false).spare(0, W).spare(1, W).map(),
       true},
      {"bitline at W-1, wordlines, spare row crossings at W and W+1",
       HandMap(4, W).col(W - 1, false).row(2, false).row(6, false).spare(0, W).spare(1, W + 1)
           .map(),
       false},
  };

  for (const Hand& h : hands) {
    Solution fast  = exhaustive(h.map);
    Solution naive = exhaustive_naive(h.map);
    bool ok = fast.repairable == h.expect && naive.repairable == h.expect;
    if (ok && fast.repairable && !uncovered(h.map, fast.repair).empty()) ok = false;
    if (!ok) {
      failures++;
      out << "  hand map \"" << h.name << "\": expected " << h.expect << ", exhaustive "
          << fast.repairable << ", naive " << naive.repairable << "\n";
    }
  }

  // Random small maps against the plain search
  std::mt19937_64 rng(2024);
  unsigned agree_yes = 0;
  for (unsigned i = 0; i < 3000; i++) {
    FaultMap map;
    map.shape.name      = "tiny";
    map.shape.addr_bits = 2 + unsigned(rng() % 2);
    map.shape.width     = 3 + unsigned(rng() % 3);
    unsigned n          = unsigned(rng() % 15);
    for (unsigned j = 0; j < n; j++) {
      Cell c;
      unsigned p = unsigned(rng() % 10);
      c.spare    = p < 2 ? int(p) : -1;
      c.row      = unsigned(rng() % map.shape.rows());
      c.col      = unsigned(rng() % (map.shape.width + 2));
      map.add(c);
    }
    Solution fast  = exhaustive(map);
    Solution naive = exhaustive_naive(map);
    if (fast.repairable != naive.repairable ||
        (fast.repairable && !uncovered(map, fast.repair).empty())) {
      failures++;
      out << "  random tiny map " << i << ": exhaustive " << fast.repairable << ", naive "
          << naive.repairable << "\n" << map.describe();
    }
    agree_yes += fast.repairable ? 1 : 0;
  }

  // Random generator maps: every solution covers, and every injected cell is detected
  for (unsigned i = 0; i < 300; i++) {
    FaultMap map = random_map(1000000 + i);
    Solution sol = exhaustive(map);
    if (sol.repairable && !uncovered(map, sol.repair).empty()) {
      failures++;
      out << "  generator map " << i << ": solution leaves a failing cell\n";
    }
    std::vector<bool> detected;
    all_reads(map, map.seed, &detected);
    for (size_t c = 0; c < detected.size(); c++) {
      if (!detected[c]) {
        failures++;
        out << "  generator map " << i << ": cell " << c << " never fails a read\n";
        break;
      }
    }
  }

  out << "  " << hands.size() << " hand maps, 3000 tiny maps (" << agree_yes
      << " repairable) against the plain search, 300 generator maps\n";
  report = out.str();
  return failures;
}

}  // namespace bira
