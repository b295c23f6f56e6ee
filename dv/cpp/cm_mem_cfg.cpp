// =============================================================================
// cm_mem_cfg.cpp : memory tables and word helpers of the testbench
// =============================================================================

#include "cm_mem_cfg.h"

#include <cstdio>

namespace cm {

// =============================================================================
// Words
// =============================================================================
std::string to_hex(const Word& w, unsigned width) {
  std::string s;
  const unsigned digits = (width + 3) / 4;
  for (int d = int(digits) - 1; d >= 0; --d) {
    unsigned v = 0;
    for (unsigned b = 0; b < 4; ++b) {
      const unsigned i = unsigned(d) * 4 + b;
      if (i < width && get_bit(w, i)) v |= 1u << b;
    }
    s += "0123456789abcdef"[v];
  }
  return s;
}

Word background(unsigned k, unsigned width) {
  Word w = zero_word();
  if (k == 0) return w;
  for (unsigned i = 0; i < width; ++i) set_bit(w, i, (i >> (k - 1)) & 1u);
  return w;
}

// =============================================================================
// Table entry
// =============================================================================
static uint32_t swap_low_bits(uint32_t r) {
  return (r & ~3u) | ((r & 1u) << 1) | ((r >> 1) & 1u);
}

uint32_t MemCfg::phys_row(uint32_t lrow) const {
  uint32_t r = row_swap ? swap_low_bits(lrow) : lrow;
  return (r ^ row_xor) & (rows() - 1);
}

uint32_t MemCfg::logical_row(uint32_t prow) const {
  const uint32_t r = (prow ^ row_xor) & (rows() - 1);
  return row_swap ? swap_low_bits(r) : r;
}

unsigned MemCfg::backgrounds() const {
  unsigned bits = 0;
  while ((1u << bits) < width) ++bits;
  return bits + 1;
}

std::string MemCfg::describe() const {
  if (!present) return "absent";
  char buf[160];
  std::snprintf(buf, sizeof buf, "%ux%u A=%u C=%u L=%u S=%u swap=%d rx=0x%x cx=0x%x%s%s", words(),
                width, addr_bits, col_bits, latency, stages, int(row_swap), row_xor, col_xor,
                name.empty() ? "" : " ", name.c_str());
  return buf;
}

MemCfg mem_entry(unsigned a, unsigned c, unsigned w, unsigned l, unsigned s, bool swap,
                 uint32_t rx, uint32_t cx, const char* name) {
  MemCfg e;
  e.present   = true;
  e.addr_bits = a;
  e.col_bits  = c;
  e.width     = w;
  e.latency   = l;
  e.stages    = s;
  e.row_swap  = swap;
  e.row_xor   = rx;
  e.col_xor   = cx;
  e.name      = name;
  return e;
}

// =============================================================================
// Tables
// =============================================================================
// Must equal cm_tb_cfg_pkg::TEST_MEM_TABLE; the testbench compares them at
// time zero.
const MemTable& test_table() {
  static const MemTable t = [] {
    MemTable v(kNumMems);
    v[0]  = mem_entry( 8, 0,   8, 1, 0, true,  0x05a, 0x0, "t_256x8");
    v[2]  = mem_entry( 9, 1,  36, 2, 0, false, 0x0c3, 0x1, "t_512x36");
    v[6]  = mem_entry(10, 2,  64, 3, 1, true,  0x0a5, 0x2, "t_1024x64");
    v[11] = mem_entry( 8, 3, 128, 1, 1, false, 0x013, 0x5, "t_256x128");
    v[19] = mem_entry( 9, 2, 256, 2, 3, true,  0x06c, 0x3, "t_512x256");
    v[31] = mem_entry(12, 3,  16, 3, 3, false, 0x1b5, 0x6, "t_4096x16");
    return v;
  }();
  return t;
}

// Copy of cm_mbist_chip_pkg::CHIP_MEM_TABLE
const MemTable& chip_table() {
  static const MemTable t = [] {
    MemTable v(kNumMems);
    v[31] = mem_entry(12, 2,  64, 3, 3, true,  0x01e1, 0x3, "trace_buf");
    v[30] = mem_entry(11, 3,  32, 3, 3, false, 0x006c, 0x2, "eth_tx");
    v[29] = mem_entry(11, 3,  32, 3, 3, true,  0x00f3, 0x5, "eth_rx");
    v[28] = mem_entry(10, 2, 128, 2, 3, false, 0x00a6, 0x2, "cpu_cache_dat");
    v[27] = mem_entry( 8, 1,  22, 1, 3, true,  0x0059, 0x1, "cpu_cache_tag");
    v[26] = mem_entry(13, 3,  32, 2, 3, false, 0x01d2, 0x4, "cpu_dtcm");
    v[25] = mem_entry(13, 3,  32, 2, 3, true,  0x02e5, 0x7, "cpu_itcm");
    v[24] = mem_entry( 9, 2,  96, 1, 3, false, 0x002d, 0x3, "dma_desc");
    v[23] = mem_entry( 8, 0,   8, 1, 2, true,  0x00e1, 0x0, "spi_fifo");
    v[22] = mem_entry( 8, 1,  40, 1, 2, false, 0x003c, 0x1, "cal_table");
    v[21] = mem_entry(11, 2,  72, 2, 2, true,  0x00d6, 0x2, "track_buf");
    v[20] = mem_entry(10, 1,  72, 2, 2, false, 0x01b1, 0x1, "det_list");
    v[19] = mem_entry(10, 2,  24, 1, 2, true,  0x00e3, 0x3, "cfar_thresh");
    v[18] = mem_entry(12, 3,  48, 1, 2, false, 0x01c7, 0x4, "cfar_map");
    v[17] = mem_entry( 9, 1, 256, 2, 2, true,  0x005a, 0x1, "angle_buf_1");
    v[16] = mem_entry( 9, 0, 256, 2, 2, false, 0x01a5, 0x0, "angle_buf_0");
    v[15] = mem_entry(10, 1, 256, 3, 1, true,  0x010f, 0x0, "doppler_3");
    v[14] = mem_entry(10, 1, 256, 3, 1, false, 0x00f0, 0x1, "doppler_2");
    v[13] = mem_entry(11, 1, 128, 2, 1, true,  0x02aa, 0x0, "doppler_1");
    v[12] = mem_entry(11, 1, 128, 2, 1, false, 0x0155, 0x1, "doppler_0");
    v[11] = mem_entry(13, 2,  64, 3, 1, true,  0x03c3, 0x1, "cube_3");
    v[10] = mem_entry(14, 0,  16, 3, 1, false, 0x1f0f, 0x0, "cube_2");
    v[9]  = mem_entry(14, 3,  32, 3, 1, true,  0x02b2, 0x6, "cube_1");
    v[8]  = mem_entry(14, 3,  32, 3, 1, false, 0x04d1, 0x3, "cube_0");
    v[7]  = mem_entry(12, 3,  64, 3, 0, true,  0x00c3, 0x5, "fft_buf_2");
    v[6]  = mem_entry(12, 2,  64, 2, 0, false, 0x015a, 0x2, "fft_buf_1");
    v[5]  = mem_entry(12, 2,  64, 2, 0, true,  0x02a5, 0x1, "fft_buf_0");
    v[4]  = mem_entry(10, 2,  36, 2, 0, false, 0x0031, 0x3, "fft_twiddle");
    v[3]  = mem_entry(10, 2,  18, 2, 0, true,  0x0024, 0x2, "window_coef");
    v[2]  = mem_entry( 9, 1,  16, 1, 0, false, 0x0011, 0x1, "chirp_lut");
    v[1]  = mem_entry( 8, 0,   8, 1, 0, true,  0x000a, 0x0, "adc_fifo_1");
    v[0]  = mem_entry( 8, 0,   8, 1, 0, false, 0x0005, 0x0, "adc_fifo_0");
    return v;
  }();
  return t;
}

// Must equal cm_tb_cfg_pkg::TEST_STAGE_AFTER and CHIP_STAGE_AFTER
const std::vector<StageKind>& test_stage_after() {
  static const std::vector<StageKind> v = [] {
    std::vector<StageKind> s(kNumMems, StageKind::NONE);
    s[3]  = StageKind::RET;
    s[15] = StageKind::REQ_RET;
    return s;
  }();
  return v;
}

const std::vector<StageKind>& chip_stage_after() {
  static const std::vector<StageKind> v = [] {
    std::vector<StageKind> s(kNumMems, StageKind::NONE);
    s[7]  = StageKind::RET;
    s[15] = StageKind::RET;
    s[23] = StageKind::RET;
    return s;
  }();
  return v;
}

unsigned return_stages(const std::vector<StageKind>& after, unsigned mem) {
  unsigned n = 0;
  for (unsigned j = 0; j < mem && j < after.size(); ++j) n += after[j] != StageKind::NONE;
  return n;
}

unsigned request_stages(const std::vector<StageKind>& after, unsigned mem) {
  unsigned n = 0;
  for (unsigned j = 0; j < mem && j < after.size(); ++j) n += after[j] == StageKind::REQ_RET;
  return n;
}

std::vector<unsigned> stages_from_placement(const std::vector<StageKind>& after) {
  std::vector<unsigned> s(kNumMems);
  for (unsigned i = 0; i < kNumMems; ++i) s[i] = return_stages(after, i) + request_stages(after, i);
  return s;
}

uint32_t present_mask(const MemTable& t) {
  uint32_t m = 0;
  for (unsigned i = 0; i < t.size(); ++i)
    if (t[i].present) m |= 1u << i;
  return m;
}

// =============================================================================
// Repair value
// =============================================================================
uint64_t Repair::pack() const {
  uint64_t v = 0;
  v |= uint64_t(row_en[0]) << 0;
  v |= uint64_t(row_en[1]) << 1;
  v |= uint64_t(row[0] & 0x3fff) << 2;
  v |= uint64_t(row[1] & 0x3fff) << 16;
  v |= uint64_t(io_en[0]) << 30;
  v |= uint64_t(io_en[1]) << 31;
  v |= uint64_t(io_pos[0] & 0xff) << 32;
  v |= uint64_t(io_pos[1] & 0xff) << 40;
  return v;
}

Repair Repair::unpack(uint64_t v) {
  Repair r;
  r.row_en[0] = (v >> 0) & 1;
  r.row_en[1] = (v >> 1) & 1;
  r.row[0]    = uint32_t(v >> 2) & 0x3fff;
  r.row[1]    = uint32_t(v >> 16) & 0x3fff;
  r.io_en[0]  = (v >> 30) & 1;
  r.io_en[1]  = (v >> 31) & 1;
  r.io_pos[0] = uint32_t(v >> 32) & 0xff;
  r.io_pos[1] = uint32_t(v >> 40) & 0xff;
  return r;
}

bool Repair::same_effect(const Repair& o) const {
  for (int k = 0; k < 2; ++k) {
    if (row_en[k] != o.row_en[k] || io_en[k] != o.io_en[k]) return false;
    if (row_en[k] && row[k] != o.row[k]) return false;
    if (io_en[k] && io_pos[k] != o.io_pos[k]) return false;
  }
  return true;
}

std::string Repair::describe() const {
  char buf[128];
  std::snprintf(buf, sizeof buf, "row0=%s%u row1=%s%u io0=%s%u io1=%s%u", row_en[0] ? "" : "-",
                row[0], row_en[1] ? "" : "-", row[1], io_en[0] ? "" : "-", io_pos[0],
                io_en[1] ? "" : "-", io_pos[1]);
  return buf;
}

Repair override_spare_a(const MemCfg& c) {
  Repair r;
  r.row_en[0] = r.row_en[1] = true;
  r.row[0]    = c.phys_row(0);
  r.row[1]    = c.phys_row(1);
  r.io_en[0]  = r.io_en[1] = true;
  r.io_pos[0] = r.io_pos[1] = c.width - 2;
  return r;
}

Repair override_spare_b(const MemCfg& c) {
  Repair r;
  r.row_en[0] = r.row_en[1] = true;
  r.row[0]    = c.phys_row(2);
  r.row[1]    = c.phys_row(3);
  r.io_en[0]  = r.io_en[1] = true;
  r.io_pos[0] = r.io_pos[1] = 0;
  return r;
}

}  // namespace cm
