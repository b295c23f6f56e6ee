// =============================================================================
// cm_mem_cfg.h : memory tables and word helpers of the testbench
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace cm {

// =============================================================================
// Sizes
// =============================================================================
constexpr unsigned kNumMems    = 32;
constexpr unsigned kMaxWidth   = 256;
constexpr unsigned kAddrW      = 14;
constexpr unsigned kRowW       = 14;
constexpr unsigned kRepairW    = 48;
constexpr unsigned kPauseW     = 24;
constexpr unsigned kUcodeDepth = 64;

// =============================================================================
// Data word
// =============================================================================
// 256 bits, bit i in element i / 64
using Word = std::array<uint64_t, 4>;

inline Word zero_word() { return Word{0, 0, 0, 0}; }
inline bool get_bit(const Word& w, unsigned i) { return (w[i / 64] >> (i % 64)) & 1u; }
inline void set_bit(Word& w, unsigned i, bool v) {
  const uint64_t m = uint64_t{1} << (i % 64);
  if (v) w[i / 64] |= m; else w[i / 64] &= ~m;
}
inline Word mask_word(unsigned width) {
  Word w = zero_word();
  for (unsigned i = 0; i < width; ++i) set_bit(w, i, true);
  return w;
}
inline Word masked(const Word& w, unsigned width) {
  const Word m = mask_word(width);
  return Word{w[0] & m[0], w[1] & m[1], w[2] & m[2], w[3] & m[3]};
}
inline Word xor_word(const Word& a, const Word& b) {
  return Word{a[0] ^ b[0], a[1] ^ b[1], a[2] ^ b[2], a[3] ^ b[3]};
}
inline Word or_word(const Word& a, const Word& b) {
  return Word{a[0] | b[0], a[1] | b[1], a[2] | b[2], a[3] | b[3]};
}
inline Word invert_word(const Word& w, unsigned width) {
  return masked(Word{~w[0], ~w[1], ~w[2], ~w[3]}, width);
}
inline bool is_zero(const Word& w) { return (w[0] | w[1] | w[2] | w[3]) == 0; }
inline unsigned popcount(const Word& w) {
  return unsigned(__builtin_popcountll(w[0]) + __builtin_popcountll(w[1]) +
                  __builtin_popcountll(w[2]) + __builtin_popcountll(w[3]));
}
std::string to_hex(const Word& w, unsigned width = kMaxWidth);

// Background k of a W-bit word: 0 solid, k >= 1 bit i = bit k-1 of i
Word background(unsigned k, unsigned width);

// =============================================================================
// Memory table entry
// =============================================================================
struct MemCfg {
  bool     present   = false;
  unsigned addr_bits = 0;
  unsigned col_bits  = 0;
  unsigned width     = 0;
  unsigned latency   = 0;
  unsigned stages    = 0;
  bool     row_swap  = false;
  uint32_t row_xor   = 0;
  uint32_t col_xor   = 0;
  std::string name;

  unsigned row_bits() const { return addr_bits - col_bits; }
  unsigned rows() const { return 1u << row_bits(); }
  unsigned cols() const { return 1u << col_bits; }
  unsigned words() const { return 1u << addr_bits; }

  // Logical address {row, col}
  uint32_t lrow_of(uint32_t laddr) const { return (laddr >> col_bits) & (rows() - 1); }
  uint32_t lcol_of(uint32_t laddr) const { return laddr & (cols() - 1); }
  uint32_t laddr_of(uint32_t lrow, uint32_t lcol) const {
    return ((lrow & (rows() - 1)) << col_bits) | (lcol & (cols() - 1));
  }

  // Permutation and its inverse
  uint32_t phys_row(uint32_t lrow) const;
  uint32_t phys_col(uint32_t lcol) const { return (lcol ^ col_xor) & (cols() - 1); }
  uint32_t logical_row(uint32_t prow) const;
  uint32_t logical_col(uint32_t pcol) const { return (pcol ^ col_xor) & (cols() - 1); }
  uint32_t laddr_of_phys(uint32_t prow, uint32_t pcol) const {
    return laddr_of(logical_row(prow), logical_col(pcol));
  }

  unsigned backgrounds() const;                         // ceil(log2(W)) + 1
  unsigned round_trip() const { return latency + 2 + stages; }
  unsigned max_inflight() const { return round_trip() + 3; }

  bool operator==(const MemCfg& o) const {
    if (present != o.present) return false;
    if (!present) return true;
    return addr_bits == o.addr_bits && col_bits == o.col_bits && width == o.width &&
           latency == o.latency && stages == o.stages && row_swap == o.row_swap &&
           row_xor == o.row_xor && col_xor == o.col_xor;
  }
  std::string describe() const;
};

// A present entry
MemCfg mem_entry(unsigned addr_bits, unsigned col_bits, unsigned width, unsigned latency = 1,
                 unsigned stages = 0, bool row_swap = false, uint32_t row_xor = 0,
                 uint32_t col_xor = 0, const char* name = "");

using MemTable = std::vector<MemCfg>;

// Test table (small, mixed shapes) and the chip table, 32 entries each
const MemTable& test_table();
const MemTable& chip_table();

// Bus stage after collar position i (toward higher IDs): 0 none, 1 return
// register, 2 return and request registers
enum class StageKind : int { NONE = 0, RET = 1, REQ_RET = 2 };
const std::vector<StageKind>& test_stage_after();
const std::vector<StageKind>& chip_stage_after();

// Stages field implied by a stage placement, per memory
std::vector<unsigned> stages_from_placement(const std::vector<StageKind>& after);

// Return-register stages between collar i and the controller (request
// registers excluded)
unsigned return_stages(const std::vector<StageKind>& after, unsigned mem);
// Request-register stages between the controller and collar i
unsigned request_stages(const std::vector<StageKind>& after, unsigned mem);

// Present-memory mask of a table
uint32_t present_mask(const MemTable& t);

// =============================================================================
// Repair value (cm_repair_t, 48 bits)
// =============================================================================
struct Repair {
  bool     row_en[2] = {false, false};
  uint32_t row[2]    = {0, 0};
  bool     io_en[2]  = {false, false};
  uint32_t io_pos[2] = {0, 0};

  uint64_t pack() const;
  static Repair unpack(uint64_t bits);
  // Equal as seen by a macro: disabled fields are ignored
  bool same_effect(const Repair& o) const;
  bool operator==(const Repair& o) const { return pack() == o.pack(); }
  std::string describe() const;
};

// Override placements of specification section 5.3
Repair override_spare_a(const MemCfg& c);
Repair override_spare_b(const MemCfg& c);

// =============================================================================
// Random numbers
// =============================================================================
// splitmix64: the same seed gives the same sequence in every instance
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : state_(seed) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }
  uint32_t below(uint32_t n) { return n ? uint32_t(next() % n) : 0; }
  bool chance(unsigned percent) { return below(100) < percent; }
  Word word(unsigned width) { return masked(Word{next(), next(), next(), next()}, width); }

 private:
  uint64_t state_;
};

}  // namespace cm
