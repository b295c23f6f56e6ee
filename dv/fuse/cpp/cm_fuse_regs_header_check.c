// =============================================================================
// cm_fuse_regs_header_check.c : fuse register header against the map
// =============================================================================

#include <stdint.h>
#include <stdio.h>

#include "cm_fuse_regs.h"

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
  expect("ID offset", CM_FUSE_ID_OFFSET, 0x000);
  expect("CMD offset", CM_FUSE_CMD_OFFSET, 0x004);
  expect("STATUS offset", CM_FUSE_STATUS_OFFSET, 0x008);
  expect("ERROR offset", CM_FUSE_ERROR_OFFSET, 0x00C);
  expect("IRQ_STATUS offset", CM_FUSE_IRQ_STATUS_OFFSET, 0x010);
  expect("IRQ_ENABLE offset", CM_FUSE_IRQ_ENABLE_OFFSET, 0x014);
  expect("APPEND offset", CM_FUSE_APPEND_OFFSET, 0x018);
  expect("LAST_LEN offset", CM_FUSE_LAST_LEN_OFFSET, 0x01C);
  expect("COUNT offset", CM_FUSE_COUNT_OFFSET, 0x020);
  expect("PULSES offset", CM_FUSE_PULSES_OFFSET, 0x024);
  expect("T_READ offset", CM_FUSE_T_READ_OFFSET, 0x028);
  expect("T_PULSE offset", CM_FUSE_T_PULSE_OFFSET, 0x02C);
  expect("T_PGM offset", CM_FUSE_T_PGM_OFFSET, 0x030);
  expect("T_LIMIT offset", CM_FUSE_T_LIMIT_OFFSET, 0x034);
  expect("RAW_ADDR offset", CM_FUSE_RAW_ADDR_OFFSET, 0x038);
  expect("RAW_DATA offset", CM_FUSE_RAW_DATA_OFFSET, 0x03C);
  expect("image window offset", CM_FUSE_IMAGE_OFFSET, 0x100);
  expect("memories", CM_FUSE_NUM_MEMS, 32);
  expect("IMAGE_LO(0) offset", CM_FUSE_IMAGE_LO_OFFSET(0), 0x100);
  expect("IMAGE_HI(0) offset", CM_FUSE_IMAGE_HI_OFFSET(0), 0x104);
  expect("IMAGE_LO(13) offset", CM_FUSE_IMAGE_LO_OFFSET(13), 0x168);
  expect("IMAGE_HI(31) offset", CM_FUSE_IMAGE_HI_OFFSET(31), 0x1FC);

  // Reset values, the chip's timing parameters
  expect("ID value", CM_FUSE_ID_VALUE, 0x434D4601);
  expect("STATUS reset", CM_FUSE_STATUS_RESET, 0);
  expect("ERROR reset", CM_FUSE_ERROR_RESET, 0);
  expect("IRQ_STATUS reset", CM_FUSE_IRQ_STATUS_RESET, 0);
  expect("IRQ_ENABLE reset", CM_FUSE_IRQ_ENABLE_RESET, 0);
  expect("APPEND reset", CM_FUSE_APPEND_RESET, 0);
  expect("LAST_LEN reset", CM_FUSE_LAST_LEN_RESET, 0);
  expect("COUNT reset", CM_FUSE_COUNT_RESET, 0);
  expect("PULSES reset", CM_FUSE_PULSES_RESET, 0);
  expect("RAW_ADDR reset", CM_FUSE_RAW_ADDR_RESET, 0);
  expect("RAW_DATA reset", CM_FUSE_RAW_DATA_RESET, 0);
  expect("T_READ reset", CM_FUSE_T_READ_RESET, 4);
  expect("T_PULSE reset", CM_FUSE_T_PULSE_RESET, 640);
  expect("T_PGM setup reset", CM_FUSE_T_SETUP_RESET, 64);
  expect("T_PGM hold reset", CM_FUSE_T_HOLD_RESET, 64);
  expect("T_PGM reset", CM_FUSE_T_PGM_RESET, 0x00400040);
  expect("T_LIMIT reset", CM_FUSE_T_LIMIT_RESET, 3);

  // CMD
  FIELD(CM_FUSE_CMD_LOAD, 0, 0);
  FIELD(CM_FUSE_CMD_PROGRAM, 1, 1);
  FIELD(CM_FUSE_CMD_DISTRIBUTE, 2, 2);
  FIELD(CM_FUSE_CMD_ABORT, 3, 3);
  FIELD(CM_FUSE_CMD_RAW_READ, 4, 4);

  // STATUS and its codes
  FIELD(CM_FUSE_STATUS_SEQ, 2, 0);
  FIELD(CM_FUSE_STATUS_LOAD_DONE, 3, 3);
  FIELD(CM_FUSE_STATUS_LOAD_OK, 4, 4);
  FIELD(CM_FUSE_STATUS_PENDING, 5, 5);
  FIELD(CM_FUSE_STATUS_STRAY_END, 6, 6);
  FIELD(CM_FUSE_STATUS_DISCARDED, 7, 7);
  FIELD(CM_FUSE_STATUS_CLOSED, 8, 8);
  FIELD(CM_FUSE_STATUS_PGM_RESULT, 11, 9);
  FIELD(CM_FUSE_STATUS_RAW_VALID, 12, 12);
  FIELD(CM_FUSE_STATUS_FORMAT_LOCK, 13, 13);
  const unsigned seqs[] = {CM_FUSE_SEQ_NONE, CM_FUSE_SEQ_LOAD, CM_FUSE_SEQ_PROGRAM,
                           CM_FUSE_SEQ_RAW};
  for (unsigned i = 0; i < sizeof seqs / sizeof seqs[0]; ++i) expect("SEQ code", seqs[i], i);
  const unsigned results[] = {CM_FUSE_PGM_NONE,    CM_FUSE_PGM_OK,     CM_FUSE_PGM_NOTHING,
                              CM_FUSE_PGM_REFUSED, CM_FUSE_PGM_FAILED, CM_FUSE_PGM_ABORTED};
  for (unsigned i = 0; i < sizeof results / sizeof results[0]; ++i)
    expect("PGM_RESULT code", results[i], i);

  // ERROR causes
  FIELD(CM_FUSE_ERROR_NO_SUPPLY, 0, 0);
  FIELD(CM_FUSE_ERROR_FORMAT, 1, 1);
  FIELD(CM_FUSE_ERROR_NO_FIT, 2, 2);
  FIELD(CM_FUSE_ERROR_CRC, 3, 3);
  FIELD(CM_FUSE_ERROR_PROGRAM, 4, 4);
  FIELD(CM_FUSE_ERROR_CLOSED, 5, 5);
  FIELD(CM_FUSE_ERROR_UNREPAIRABLE, 6, 6);
  FIELD(CM_FUSE_ERROR_ABSENT, 7, 7);
  FIELD(CM_FUSE_ERROR_BUSY, 8, 8);
  expect("ERROR causes", CM_FUSE_ERROR_ALL_MASK, field_mask(8, 0));

  // IRQ_STATUS and IRQ_ENABLE
  FIELD(CM_FUSE_IRQ_LOAD_END, 0, 0);
  FIELD(CM_FUSE_IRQ_PROGRAM_END, 1, 1);
  FIELD(CM_FUSE_IRQ_ERROR, 2, 2);
  FIELD(CM_FUSE_IRQ_RAW_END, 3, 3);
  expect("IRQ enables", CM_FUSE_IRQ_ALL_MASK, field_mask(3, 0));

  // Pointers, lengths and counters
  FIELD(CM_FUSE_APPEND_PTR, 11, 0);
  FIELD(CM_FUSE_LAST_LEN_LEN, 10, 0);
  FIELD(CM_FUSE_COUNT_SESSIONS, 7, 0);
  FIELD(CM_FUSE_COUNT_RECORDS, 15, 8);
  FIELD(CM_FUSE_COUNT_UNREPAIRABLE, 23, 16);
  FIELD(CM_FUSE_PULSES_PULSES, 15, 0);
  FIELD(CM_FUSE_PULSES_RETRIES, 31, 16);

  // Timing registers and raw read
  FIELD(CM_FUSE_T_READ_CYCLES, 7, 0);
  FIELD(CM_FUSE_T_PULSE_CYCLES, 15, 0);
  FIELD(CM_FUSE_T_PGM_SETUP, 15, 0);
  FIELD(CM_FUSE_T_PGM_HOLD, 31, 16);
  FIELD(CM_FUSE_T_LIMIT_PULSES, 3, 0);
  FIELD(CM_FUSE_RAW_ADDR_WORD, 7, 0);
  FIELD(CM_FUSE_RAW_ADDR_MARGIN, 8, 8);
  FIELD(CM_FUSE_RAW_DATA_WORD, 7, 0);

  // Image window
  FIELD(CM_FUSE_IMAGE_LO_VALUE, 31, 0);
  FIELD(CM_FUSE_IMAGE_HI_VALUE, 15, 0);
  FIELD(CM_FUSE_IMAGE_HI_VALID, 16, 16);
  FIELD(CM_FUSE_IMAGE_HI_DIRTY, 17, 17);
  FIELD(CM_FUSE_IMAGE_HI_PENDING, 18, 18);
  expect("image value", CM_FUSE_IMAGE_VALUE(0x89ABCDEFu, 0xFFFF1234u),
         UINT64_C(0x123489ABCDEF));

  // Repair value
  FIELD(CM_FUSE_REPAIR_ROW_EN, 1, 0);
  FIELD(CM_FUSE_REPAIR_ROW0, 15, 2);
  FIELD(CM_FUSE_REPAIR_ROW1, 29, 16);
  FIELD(CM_FUSE_REPAIR_IO_EN, 31, 30);
  FIELD(CM_FUSE_REPAIR_IO_POS0, 39, 32);
  FIELD(CM_FUSE_REPAIR_IO_POS1, 47, 40);

  // Array
  expect("array bits", CM_FUSE_ARRAY_BITS, 2048);
  expect("word bits", CM_FUSE_WORD_BITS, 8);
  expect("words", CM_FUSE_WORDS, 256);

  // Accessors on a register image
  uint32_t image[0x200 / 4] = {0};
  CM_FUSE_REG(image, CM_FUSE_STATUS_OFFSET) =
      CM_FUSE_FIELD_SET(CM_FUSE_STATUS_PGM_RESULT, CM_FUSE_PGM_ABORTED) |
      CM_FUSE_FIELD_SET(CM_FUSE_STATUS_SEQ, CM_FUSE_SEQ_PROGRAM) | CM_FUSE_STATUS_CLOSED_MASK;
  expect("STATUS image", image[0x008 / 4], 0x0B02);
  expect("PGM_RESULT get", CM_FUSE_FIELD_GET(image[0x008 / 4], CM_FUSE_STATUS_PGM_RESULT), 5);
  CM_FUSE_REG(image, CM_FUSE_IMAGE_HI_OFFSET(5)) = CM_FUSE_IMAGE_HI_DIRTY_MASK | 0xBEEFu;
  expect("IMAGE_HI(5) image", image[0x12C / 4], 0x0002BEEF);
  expect("IO_POS1 get",
         CM_FUSE_FIELD64_GET(UINT64_C(0xA5000000C003), CM_FUSE_REPAIR_IO_POS1), 0xA5);
  expect("RETRIES get", CM_FUSE_FIELD_GET(0x00070009u, CM_FUSE_PULSES_RETRIES), 7);

  printf("register header: %u checks, %u failures\n", checks, failures);
  return failures ? 1 : 0;
}
