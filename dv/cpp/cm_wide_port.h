// =============================================================================
// cm_wide_port.h : fields and 256-bit words of Verilated wide ports
// =============================================================================

#ifndef CM_WIDE_PORT_H
#define CM_WIDE_PORT_H

#include <cstdint>

#include "cm_mem_cfg.h"
#include "svdpi.h"

namespace cm {

template <class Wide>
uint64_t get_field(const Wide& w, unsigned lsb, unsigned width) {
  uint64_t v = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned b = lsb + i;
    v |= uint64_t((w[b / 32] >> (b % 32)) & 1u) << i;
  }
  return v;
}

template <class Wide>
void set_field(Wide& w, unsigned lsb, unsigned width, uint64_t v) {
  for (unsigned i = 0; i < width; ++i) {
    const unsigned b = lsb + i;
    const uint32_t m = 1u << (b % 32);
    if ((v >> i) & 1u)
      w[b / 32] |= m;
    else
      w[b / 32] &= ~m;
  }
}

template <class Wide>
Word get_word(const Wide& w, unsigned lsb) {
  Word out = zero_word();
  for (unsigned k = 0; k < 8; ++k) {
    const uint64_t part = (lsb % 32 == 0) ? uint64_t(w[lsb / 32 + k])
                                          : get_field(w, lsb + k * 32, 32);
    out[k / 2] |= part << (32 * (k % 2));
  }
  return out;
}

template <class Wide>
void set_word(Wide& w, unsigned lsb, const Word& v) {
  for (unsigned k = 0; k < 8; ++k) {
    const uint32_t part = uint32_t(v[k / 2] >> (32 * (k % 2)));
    if (lsb % 32 == 0)
      w[lsb / 32 + k] = part;
    else
      set_field(w, lsb + k * 32, 32, part);
  }
}

inline Word from_sv(const svBitVecVal* v) {
  Word w = zero_word();
  for (unsigned k = 0; k < 8; ++k) w[k / 2] |= uint64_t(v[k]) << (32 * (k % 2));
  return w;
}

inline void to_sv(const Word& w, svBitVecVal* v) {
  for (unsigned k = 0; k < 8; ++k) v[k] = uint32_t(w[k / 2] >> (32 * (k % 2)));
}

}  // namespace cm

#endif
