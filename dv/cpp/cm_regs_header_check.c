// =============================================================================
// cm_regs_header_check.c : register header against the interface register map
// =============================================================================

#include <stdint.h>
#include <stdio.h>

#include "cm_mbist_regs.h"

static unsigned failures;
static unsigned checks;

static void expect(const char *what, uint64_t seen, uint64_t want) {
  ++checks;
  if (seen == want) return;
  ++failures;
  printf("  FAIL %s: header 0x%llx, register map 0x%llx\n", what, (unsigned long long)seen,
         (unsigned long long)want);
}

// Mask of the map field from bit high down to bit low
static uint64_t field_mask(unsigned high, unsigned low) {
  const unsigned width = high - low + 1;
  const uint64_t ones  = width >= 64 ? ~UINT64_C(0) : (UINT64_C(1) << width) - 1;
  return ones << low;
}

#define FIELD(name, high, low)                                  \
  do {                                                          \
    expect(#name "_SHIFT", name##_SHIFT, low);                  \
    expect(#name "_MASK", name##_MASK, field_mask(high, low));  \
  } while (0)

int main(void) {
  // Offsets
  expect("CTRL offset", CM_MBIST_CTRL_OFFSET, 0x000);
  expect("CMD offset", CM_MBIST_CMD_OFFSET, 0x004);
  expect("MEM_EN offset", CM_MBIST_MEM_EN_OFFSET, 0x008);
  expect("PAUSE_LEN offset", CM_MBIST_PAUSE_LEN_OFFSET, 0x00C);
  expect("STATUS offset", CM_MBIST_STATUS_OFFSET, 0x010);
  expect("ERROR offset", CM_MBIST_ERROR_OFFSET, 0x014);
  expect("IRQ_EN offset", CM_MBIST_IRQ_EN_OFFSET, 0x018);
  expect("IRQ_STATUS offset", CM_MBIST_IRQ_STATUS_OFFSET, 0x01C);
  expect("RESULT0 offset", CM_MBIST_RESULT0_OFFSET, 0x020);
  expect("RESULT1 offset", CM_MBIST_RESULT1_OFFSET, 0x024);
  expect("SIG0 offset", CM_MBIST_SIG0_OFFSET, 0x028);
  expect("SIG1 offset", CM_MBIST_SIG1_OFFSET, 0x02C);
  expect("SPARE offset", CM_MBIST_SPARE_OFFSET, 0x030);
  expect("FAIL_CNT offset", CM_MBIST_FAIL_CNT_OFFSET, 0x034);
  expect("REC_CNT offset", CM_MBIST_REC_CNT_OFFSET, 0x038);
  expect("PART_CNT offset", CM_MBIST_PART_CNT_OFFSET, 0x03C);
  expect("GRP_CNT offset", CM_MBIST_GRP_CNT_OFFSET, 0x040);
  expect("ID offset", CM_MBIST_ID_OFFSET, 0x044);
  expect("UCODE offset", CM_MBIST_UCODE_OFFSET, 0x100);
  expect("UCODE depth", CM_MBIST_UCODE_DEPTH, 64);
  expect("UCODE[0] offset", CM_MBIST_UCODE_WORD_OFFSET(0), 0x100);
  expect("UCODE[63] offset", CM_MBIST_UCODE_WORD_OFFSET(63), 0x1FC);

  // Reset values
  expect("CTRL reset", CM_MBIST_CTRL_RESET, 0x00000004);
  expect("PAUSE_LEN reset", CM_MBIST_PAUSE_LEN_RESET, 0x00000400);
  expect("STATUS reset", CM_MBIST_STATUS_RESET, 0);
  expect("ERROR reset", CM_MBIST_ERROR_RESET, 0);
  expect("IRQ_EN reset", CM_MBIST_IRQ_EN_RESET, 0);
  expect("IRQ_STATUS reset", CM_MBIST_IRQ_STATUS_RESET, 0);
  expect("ID value", CM_MBIST_ID_VALUE, 0x434D0100);

  // CTRL and CMD
  FIELD(CM_MBIST_CTRL_MODE, 0, 0);
  FIELD(CM_MBIST_CTRL_ALG, 1, 1);
  FIELD(CM_MBIST_CTRL_REPAIR_EN, 2, 2);
  FIELD(CM_MBIST_CTRL_SPARE_EN, 3, 3);
  expect("MODE analysis", CM_MBIST_MODE_ANALYSIS, 1);
  expect("ALG store", CM_MBIST_ALG_STORE, 1);
  FIELD(CM_MBIST_CMD_START, 0, 0);
  FIELD(CM_MBIST_CMD_ABORT, 1, 1);

  // MEM_EN and PAUSE_LEN
  expect("memories", CM_MBIST_NUM_MEMS, 32);
  expect("MEM_EN bit 31", CM_MBIST_MEM_EN_BIT(31), 0x80000000u);
  FIELD(CM_MBIST_PAUSE_LEN, 23, 0);

  // STATUS and its phase codes
  FIELD(CM_MBIST_STATUS_BUSY, 0, 0);
  FIELD(CM_MBIST_STATUS_DONE, 1, 1);
  FIELD(CM_MBIST_STATUS_GO, 2, 2);
  FIELD(CM_MBIST_STATUS_ABORTED, 3, 3);
  FIELD(CM_MBIST_STATUS_CUR_MEM, 8, 4);
  FIELD(CM_MBIST_STATUS_PHASE, 15, 12);
  const unsigned phases[] = {CM_MBIST_PHASE_IDLE,    CM_MBIST_PHASE_CHECK,   CM_MBIST_PHASE_SELECT,
                             CM_MBIST_PHASE_MAIN,    CM_MBIST_PHASE_SPARE_A, CM_MBIST_PHASE_SPARE_B,
                             CM_MBIST_PHASE_ANALYZE, CM_MBIST_PHASE_REPAIR,  CM_MBIST_PHASE_VERIFY,
                             CM_MBIST_PHASE_RELEASE};
  for (unsigned i = 0; i < sizeof phases / sizeof phases[0]; ++i) expect("phase code", phases[i], i);

  // ERROR, IRQ_EN and IRQ_STATUS
  FIELD(CM_MBIST_ERROR_NO_END, 0, 0);
  FIELD(CM_MBIST_ERROR_EMPTY_ELEM, 1, 1);
  FIELD(CM_MBIST_ERROR_LONG_ELEM, 2, 2);
  FIELD(CM_MBIST_ERROR_PAUSE_IN_ELEM, 3, 3);
  FIELD(CM_MBIST_ERROR_NO_MEMORY, 4, 4);
  FIELD(CM_MBIST_IRQ_DONE, 0, 0);
  FIELD(CM_MBIST_IRQ_ERROR, 1, 1);

  // RESULT0 and RESULT1, 2 bits per memory
  expect("RESULT of memory 15", CM_MBIST_RESULT_OFFSET_OF(15), 0x020);
  expect("RESULT of memory 16", CM_MBIST_RESULT_OFFSET_OF(16), 0x024);
  expect("RESULT of memory 17", CM_MBIST_RESULT_GET(0x0000000Cu, 17), 3);
  expect("RESULT of memory 31", CM_MBIST_RESULT_GET(0x80000000u, 31), 2);
  expect("result untested", CM_MBIST_RESULT_UNTESTED, 0);
  expect("result pass", CM_MBIST_RESULT_PASS, 1);
  expect("result repaired", CM_MBIST_RESULT_REPAIRED, 2);
  expect("result fail", CM_MBIST_RESULT_FAIL, 3);

  // Signature in SIG1 bits 22:0 above SIG0, and the repair value
  expect("SIG value", CM_MBIST_SIG_VALUE(0x89ABCDEFu, 0xFFFFFFFFu), UINT64_C(0x007FFFFF89ABCDEF));
  FIELD(CM_MBIST_SIG_MEM_ID, 4, 0);
  FIELD(CM_MBIST_SIG_STATUS, 6, 5);
  FIELD(CM_MBIST_SIG_REPAIR, 54, 7);
  FIELD(CM_MBIST_REPAIR_ROW_EN, 1, 0);
  FIELD(CM_MBIST_REPAIR_ROW0, 15, 2);
  FIELD(CM_MBIST_REPAIR_ROW1, 29, 16);
  FIELD(CM_MBIST_REPAIR_IO_EN, 31, 30);
  FIELD(CM_MBIST_REPAIR_IO_POS0, 39, 32);
  FIELD(CM_MBIST_REPAIR_IO_POS1, 47, 40);

  // SPARE and the counters
  FIELD(CM_MBIST_SPARE_ROW0, 0, 0);
  FIELD(CM_MBIST_SPARE_ROW1, 1, 1);
  FIELD(CM_MBIST_SPARE_COL0, 2, 2);
  FIELD(CM_MBIST_SPARE_COL1, 3, 3);
  expect("counter saturation", CM_MBIST_CNT_MAX, 0xFFFFFFFFu);

  // Microcode word
  FIELD(CM_MBIST_UC_CODE, 1, 0);
  FIELD(CM_MBIST_UC_ARG0, 2, 2);
  FIELD(CM_MBIST_UC_ARG1, 3, 3);
  FIELD(CM_MBIST_UC_ARG2, 4, 4);
  expect("END code", CM_MBIST_UC_END, 0);
  expect("ELEM code", CM_MBIST_UC_ELEM, 1);
  expect("READ code", CM_MBIST_UC_READ, 2);
  expect("WRITE code", CM_MBIST_UC_WRITE, 3);
  expect("END word", CM_MBIST_UC_WORD_END(), 0x00);
  expect("ELEM down fast-row pause", CM_MBIST_UC_WORD_ELEM(1, 1, 1), 0x1D);
  expect("ELEM up fast-column", CM_MBIST_UC_WORD_ELEM(0, 0, 0), 0x01);
  expect("READ 1", CM_MBIST_UC_WORD_READ(1), 0x06);
  expect("WRITE 0", CM_MBIST_UC_WORD_WRITE(0), 0x03);

  // Accessors on a register image
  uint32_t image[0x200 / 4] = {0};
  CM_MBIST_REG(image, CM_MBIST_STATUS_OFFSET) =
      CM_MBIST_FIELD_SET(CM_MBIST_STATUS_PHASE, CM_MBIST_PHASE_VERIFY) |
      CM_MBIST_FIELD_SET(CM_MBIST_STATUS_CUR_MEM, 19) | CM_MBIST_STATUS_BUSY_MASK;
  expect("STATUS image", image[0x010 / 4], 0x8131);
  expect("PHASE get", CM_MBIST_FIELD_GET(image[0x010 / 4], CM_MBIST_STATUS_PHASE), 8);
  expect("SIG repair get",
         CM_MBIST_FIELD64_GET(UINT64_C(0x123456789ABC) << 7 | 0x5F, CM_MBIST_SIG_REPAIR),
         UINT64_C(0x123456789ABC));

  printf("register header: %u checks, %u failures\n", checks, failures);
  return failures ? 1 : 0;
}
