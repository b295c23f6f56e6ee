// =============================================================================
// cm_macro_check.cpp : self-check of the behavioural macro model
// =============================================================================

#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "cm_macro_model.h"

using namespace cm;

namespace {

unsigned g_checks = 0;
unsigned g_errors = 0;

bool expect(bool cond, const std::string& what) {
  ++g_checks;
  if (!cond) {
    ++g_errors;
    std::printf("  mismatch: %s\n", what.c_str());
  }
  return cond;
}

MemCfg shape(unsigned a, unsigned c, unsigned w, bool swap, uint32_t rx, uint32_t cx) {
  return mem_entry(a, c, w, 1, 0, swap, rx, cx);
}

Word ones(unsigned w) { return mask_word(w); }

// Bit columns of IO i under a repair, written out case by case
unsigned column_of(const Repair& r, unsigned io) {
  unsigned c = io;
  if (r.io_en[0] && io >= r.io_pos[0]) ++c;
  if (r.io_en[1] && io >= r.io_pos[1]) ++c;
  return c;
}

// =============================================================================
// Checks
// =============================================================================
void check_permutation() {
  const MemCfg m = shape(9, 2, 36, true, 0x2d, 0x3);
  expect(m.rows() == 128 && m.cols() == 4 && m.words() == 512, "sizes");
  expect(m.phys_row(0) == 0x2d && m.phys_row(1) == (2 ^ 0x2d) && m.phys_row(2) == (1 ^ 0x2d) &&
             m.phys_row(3) == (3 ^ 0x2d),
         "row swap then xor");
  expect(m.phys_col(1) == 2, "column xor");
  bool inverse = true;
  for (uint32_t r = 0; r < m.rows(); ++r) inverse &= m.logical_row(m.phys_row(r)) == r;
  expect(inverse, "row permutation inverse");
  expect(m.backgrounds() == 7, "backgrounds of 36 bits");
  expect(shape(8, 0, 8, false, 0, 0).backgrounds() == 4, "backgrounds of 8 bits");
  expect(shape(8, 0, 256, false, 0, 0).backgrounds() == 9, "backgrounds of 256 bits");
  expect(to_hex(background(1, 8), 8) == "aa" && to_hex(background(2, 8), 8) == "cc" &&
             to_hex(background(3, 8), 8) == "f0",
         "backgrounds 1 to 3");

  // A word lands on its physical row and column
  MacroModel mm(m, 3);
  Rng rng(11);
  const Word d = rng.word(m.width);
  mm.write(0x1a7, d);
  const uint32_t prow = m.phys_row(0x1a7 >> 2);
  const uint32_t pcol = m.phys_col(0x1a7 & 3);
  bool landed = true;
  for (unsigned i = 0; i < m.width; ++i)
    landed &= mm.cell(CellRef{-1, prow, pcol, i}) == get_bit(d, i);
  expect(landed, "write lands at the physical row and column");
  expect(mm.read(0x1a7) == d, "read back");
}

void check_repair() {
  const MemCfg m = shape(8, 1, 16, false, 0x15, 0x1);
  MacroModel mm(m, 5);
  Rng rng(2);
  const uint32_t a = 0x4b;
  const uint32_t prow = m.phys_row(m.lrow_of(a));
  const uint32_t pcol = m.phys_col(m.lcol_of(a));

  // Row redundancy: spare row 1 only
  Repair r;
  r.row_en[1] = true;
  r.row[1]    = prow;
  mm.set_repair(r);
  std::vector<bool> before;
  for (unsigned b = 0; b < m.width + 2; ++b) before.push_back(mm.cell(CellRef{-1, prow, pcol, b}));
  const Word d = rng.word(m.width);
  mm.write(a, d);
  bool spare = true;
  bool kept  = true;
  for (unsigned b = 0; b < m.width; ++b) {
    spare &= mm.cell(CellRef{1, 0, pcol, b}) == get_bit(d, b);
    kept &= mm.cell(CellRef{-1, prow, pcol, b}) == before[b];
  }
  expect(spare, "spare row 1 takes the write");
  expect(kept, "replaced row keeps its contents");
  expect(mm.read(a) == d, "read through spare row");
  expect(mm.locate(a).spare_row == 1, "locate gives spare row 1");
  r.row_en[0] = true;
  r.row[0]    = prow;
  mm.set_repair(r);
  expect(mm.locate(a).spare_row == 0, "spare row 0 has priority");

  // IO shift: one shift at 5, IOs 5..15 move one column up
  Repair s;
  s.io_en[0]  = true;
  s.io_pos[0] = 5;
  mm.set_repair(s);
  const uint32_t b2 = 0x10;
  const uint32_t pr2 = m.phys_row(m.lrow_of(b2));
  const uint32_t pc2 = m.phys_col(m.lcol_of(b2));
  const bool col5_before = mm.cell(CellRef{-1, pr2, pc2, 5});
  const Word d2 = rng.word(m.width);
  mm.write(b2, d2);
  bool shifted = true;
  for (unsigned i = 0; i < m.width; ++i)
    shifted &= mm.cell(CellRef{-1, pr2, pc2, column_of(s, i)}) == get_bit(d2, i);
  expect(shifted, "IO shift at 5");
  expect(mm.cell(CellRef{-1, pr2, pc2, 5}) == col5_before, "skipped column 5 keeps its value");
  expect(mm.io_column(4) == 4 && mm.io_column(5) == 6 && mm.io_column(15) == 16, "io_column");
  expect(mm.read(b2) == d2, "read through IO shift");

  // Spare A placement: IOs W-2 and W-1 on the spare columns
  const Repair ra = override_spare_a(m);
  mm.set_repair(ra);
  expect(mm.io_column(m.width - 3) == m.width - 3 && mm.io_column(m.width - 2) == m.width &&
             mm.io_column(m.width - 1) == m.width + 1,
         "spare A columns");
  expect(mm.locate(m.laddr_of(0, 1)).spare_row == 0 && mm.locate(m.laddr_of(1, 0)).spare_row == 1 &&
             mm.locate(m.laddr_of(2, 0)).spare_row == -1,
         "spare A rows");
  // Spare B placement: IO i on column i + 2
  const Repair rb = override_spare_b(m);
  mm.set_repair(rb);
  expect(mm.io_column(0) == 2 && mm.io_column(m.width - 1) == m.width + 1, "spare B columns");
  expect(mm.locate(m.laddr_of(2, 1)).spare_row == 0 && mm.locate(m.laddr_of(3, 0)).spare_row == 1,
         "spare B rows");

  // Packing of the repair value
  Repair p;
  p.row_en[0] = true;
  p.row[0]    = 0x2a5;
  p.row[1]    = 0x3fff;
  p.io_en[1]  = true;
  p.io_pos[1] = 0xfe;
  p.io_pos[0] = 0x11;
  expect(p.pack() == ((uint64_t(0xfe) << 40) | (uint64_t(0x11) << 32) | (uint64_t(2) << 30) |
                      (uint64_t(0x3fff) << 16) | (uint64_t(0x2a5) << 2) | 1u),
         "repair packing");
  expect(Repair::unpack(p.pack()) == p, "repair unpacking");
}

void check_faults() {
  const MemCfg m = shape(8, 2, 8, true, 0x0f, 0x2);
  const uint32_t a = 0x35;
  const uint32_t b = 0x92;
  const Word zero = zero_word();
  const Word all  = ones(m.width);

  {
    MacroModel mm(m, 1);
    mm.add_fault(Fault::stuck(cell_of(m, a, 3), 1));
    mm.add_fault(Fault::stuck(cell_of(m, a, 6), 0));
    mm.write(a, zero);
    expect(to_hex(mm.read(a), 8) == "08", "stuck-at 1 on IO 3");
    mm.write(a, all);
    expect(to_hex(mm.read(a), 8) == "bf", "stuck-at 0 on IO 6");
  }
  {
    MacroModel mm(m, 1);
    mm.add_fault(Fault::transition(cell_of(m, a, 2), true));
    mm.write(a, zero);
    mm.write(a, all);
    expect(to_hex(mm.read(a), 8) == "fb", "transition up fails");
    mm.set_cell(cell_of(m, a, 2), true);
    mm.write(a, zero);
    expect(to_hex(mm.read(a), 8) == "00", "transition down works with TF_UP");
  }
  {
    MacroModel mm(m, 1);
    mm.add_fault(Fault::transition(cell_of(m, a, 7), false));
    mm.write(a, all);
    mm.write(a, zero);
    expect(to_hex(mm.read(a), 8) == "80", "transition down fails");
  }
  {
    MacroModel mm(m, 1);
    mm.add_fault(Fault::stuck_open(cell_of(m, a, 1)));
    mm.write(b, all);
    mm.write(a, zero);
    mm.read(b);
    expect(to_hex(mm.read(a), 8) == "02", "stuck-open returns the previous read on its column");
    mm.write(b, zero);
    mm.read(b);
    expect(to_hex(mm.read(a), 8) == "00", "stuck-open follows the previous read");
  }
  {
    MacroModel mm(m, 1);
    mm.add_fault(Fault::decoder(cell_of(m, a, 0), cell_of(m, b, 0), false));
    mm.write(b, zero);
    mm.write(a, all);
    expect(mm.read(b) == all, "decoder fault: a write to a also writes b");
    mm.write(b, Word{0x0f, 0, 0, 0});
    expect(to_hex(mm.read(a), 8) == "0f", "decoder fault: a read of a returns a AND b");
  }
  {
    MacroModel mm(m, 1);
    mm.add_fault(Fault::decoder(cell_of(m, a, 0), cell_of(m, b, 0), true));
    const Word before = mm.read(b);
    (void)before;
    mm.write(a, Word{0x5a, 0, 0, 0});
    expect(to_hex(mm.read(b), 8) == "5a", "decoder fault: a maps to b");
    mm.write(b, Word{0x33, 0, 0, 0});
    expect(to_hex(mm.read(a), 8) == "33", "decoder fault: a read of a returns b");
  }
  {
    MacroModel mm(m, 1);
    mm.add_fault(Fault::inversion(cell_of(m, a, 4), true, cell_of(m, b, 5)));
    mm.write(a, zero);
    mm.write(b, zero);
    mm.write(a, all);
    expect(to_hex(mm.read(b), 8) == "20", "inversion coupling on a rise");
    mm.write(a, zero);
    expect(to_hex(mm.read(b), 8) == "20", "no effect on a fall");
    mm.write(a, all);
    expect(to_hex(mm.read(b), 8) == "00", "second rise inverts back");
  }
  {
    MacroModel mm(m, 1);
    mm.add_fault(Fault::idempotent(cell_of(m, a, 4), false, cell_of(m, a, 0), 1));
    mm.write(a, Word{0x10, 0, 0, 0});
    mm.write(a, zero);
    expect(to_hex(mm.read(a), 8) == "01", "intra-word idempotent coupling on a fall");
  }
  {
    MacroModel mm(m, 1);
    mm.add_fault(Fault::state(cell_of(m, a, 1), 0, cell_of(m, b, 6), 1));
    mm.write(a, all);
    mm.write(b, zero);
    expect(to_hex(mm.read(b), 8) == "00", "state coupling inactive");
    mm.write(a, zero);
    expect(to_hex(mm.read(b), 8) == "40", "state coupling forces the victim");
    mm.write(b, zero);
    expect(to_hex(mm.read(b), 8) == "40", "victim held while the aggressor is 0");
  }
  {
    MacroModel mm(m, 1);
    mm.add_fault(Fault::retention(cell_of(m, a, 2), 0));
    mm.write(a, all);
    for (unsigned i = 0; i < 63; ++i) mm.idle_cycle();
    expect(mm.read(a) == all, "no decay after 63 idle cycles");
    for (unsigned i = 0; i < 63; ++i) mm.idle_cycle();
    mm.write(b, zero);
    mm.idle_cycle();
    expect(mm.read(a) == all, "an access ends the idle run");
    for (unsigned i = 0; i < 64; ++i) mm.idle_cycle();
    expect(to_hex(mm.read(a), 8) == "fb", "decay after 64 idle cycles");
  }
  {
    // Faults in spare row and spare column cells
    MacroModel mm(m, 1);
    mm.add_fault(Fault::stuck(CellRef{1, 0, m.phys_col(1), 3}, 1));
    mm.add_fault(Fault::stuck(CellRef{-1, m.phys_row(7), m.phys_col(0), m.width + 1}, 0));
    mm.set_repair(override_spare_a(m));
    mm.write(m.laddr_of(1, 1), zero);
    expect(to_hex(mm.read(m.laddr_of(1, 1)), 8) == "08", "spare row cell fault under spare A");
    mm.write(m.laddr_of(7, 0), all);
    expect(to_hex(mm.read(m.laddr_of(7, 0)), 8) == "7f", "spare column cell fault under spare A");
    mm.set_repair(Repair{});
    mm.write(m.laddr_of(7, 0), all);
    expect(mm.read(m.laddr_of(7, 0)) == all, "spare column unused without repair");
  }
}

void check_determinism() {
  const MemCfg m = shape(10, 3, 64, false, 0x55, 0x5);
  MacroModel x(m, 77);
  MacroModel y(m, 77);
  MacroModel z(m, 78);
  bool same = true;
  bool differ = false;
  for (uint32_t a = 0; a < m.words(); ++a) {
    same &= x.read(a) == y.read(a);
    differ |= x.read(a) != z.read(a);
  }
  expect(same, "same seed, same contents");
  expect(differ, "other seed, other contents");
}

}  // namespace

int main() {
  const std::vector<std::pair<const char*, std::function<void()>>> checks = {
      {"permutation", check_permutation},
      {"repair", check_repair},
      {"faults", check_faults},
      {"determinism", check_determinism},
  };
  unsigned passed = 0;
  unsigned failed = 0;
  for (const auto& c : checks) {
    const unsigned before = g_errors;
    try {
      c.second();
    } catch (const std::exception& e) {
      ++g_errors;
      std::printf("  exception: %s\n", e.what());
    }
    if (g_errors == before) {
      ++passed;
      std::printf("PASS macro_%s\n", c.first);
    } else {
      ++failed;
      std::printf("FAIL macro_%s\n", c.first);
    }
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
