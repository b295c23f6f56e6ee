// =============================================================================
// cm_mbist_regs.h : register map of the MBIST controller
// =============================================================================

#ifndef CM_MBIST_REGS_H
#define CM_MBIST_REGS_H

#include <stdint.h>

// =============================================================================
// Access
// =============================================================================
#define CM_MBIST_REG(base, offset) \
  (*(volatile uint32_t *)((uintptr_t)(base) + (uintptr_t)(offset)))

#define CM_MBIST_FIELD_GET(value, field) \
  (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define CM_MBIST_FIELD_SET(field, value) \
  (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

// =============================================================================
// Offsets
// =============================================================================
#define CM_MBIST_CTRL_OFFSET       0x000u
#define CM_MBIST_CMD_OFFSET        0x004u
#define CM_MBIST_MEM_EN_OFFSET     0x008u
#define CM_MBIST_PAUSE_LEN_OFFSET  0x00Cu
#define CM_MBIST_STATUS_OFFSET     0x010u
#define CM_MBIST_ERROR_OFFSET      0x014u
#define CM_MBIST_IRQ_EN_OFFSET     0x018u
#define CM_MBIST_IRQ_STATUS_OFFSET 0x01Cu
#define CM_MBIST_RESULT0_OFFSET    0x020u
#define CM_MBIST_RESULT1_OFFSET    0x024u
#define CM_MBIST_SIG0_OFFSET       0x028u
#define CM_MBIST_SIG1_OFFSET       0x02Cu
#define CM_MBIST_SPARE_OFFSET      0x030u
#define CM_MBIST_FAIL_CNT_OFFSET   0x034u
#define CM_MBIST_REC_CNT_OFFSET    0x038u
#define CM_MBIST_PART_CNT_OFFSET   0x03Cu
#define CM_MBIST_GRP_CNT_OFFSET    0x040u
#define CM_MBIST_ID_OFFSET         0x044u
#define CM_MBIST_UCODE_OFFSET      0x100u

#define CM_MBIST_UCODE_DEPTH       64u
#define CM_MBIST_UCODE_WORD_OFFSET(index) \
  (CM_MBIST_UCODE_OFFSET + 4u * (uint32_t)(index))

// =============================================================================
// Reset values
// =============================================================================
#define CM_MBIST_CTRL_RESET        0x00000004u
#define CM_MBIST_PAUSE_LEN_RESET   0x00000400u
#define CM_MBIST_STATUS_RESET      0x00000000u
#define CM_MBIST_ERROR_RESET       0x00000000u
#define CM_MBIST_IRQ_EN_RESET      0x00000000u
#define CM_MBIST_IRQ_STATUS_RESET  0x00000000u
#define CM_MBIST_ID_VALUE          0x434D0100u

// MEM_EN resets to the present memories of the table; the radar chip has
// all 32.
#define CM_MBIST_MEM_EN_RESET      0xFFFFFFFFu

// =============================================================================
// CTRL
// =============================================================================
#define CM_MBIST_CTRL_MODE_SHIFT      0u
#define CM_MBIST_CTRL_MODE_MASK       0x00000001u
#define CM_MBIST_CTRL_ALG_SHIFT       1u
#define CM_MBIST_CTRL_ALG_MASK        0x00000002u
#define CM_MBIST_CTRL_REPAIR_EN_SHIFT 2u
#define CM_MBIST_CTRL_REPAIR_EN_MASK  0x00000004u
#define CM_MBIST_CTRL_SPARE_EN_SHIFT  3u
#define CM_MBIST_CTRL_SPARE_EN_MASK   0x00000008u

#define CM_MBIST_MODE_PRODUCTION 0u
#define CM_MBIST_MODE_ANALYSIS   1u
#define CM_MBIST_ALG_ROM         0u
#define CM_MBIST_ALG_STORE       1u

// =============================================================================
// CMD
// =============================================================================
#define CM_MBIST_CMD_START_SHIFT 0u
#define CM_MBIST_CMD_START_MASK  0x00000001u
#define CM_MBIST_CMD_ABORT_SHIFT 1u
#define CM_MBIST_CMD_ABORT_MASK  0x00000002u

// =============================================================================
// MEM_EN and PAUSE_LEN
// =============================================================================
#define CM_MBIST_NUM_MEMS             32u
#define CM_MBIST_MEM_EN_BIT(mem)      (1u << (uint32_t)(mem))

#define CM_MBIST_PAUSE_LEN_SHIFT      0u
#define CM_MBIST_PAUSE_LEN_MASK       0x00FFFFFFu

// =============================================================================
// STATUS
// =============================================================================
#define CM_MBIST_STATUS_BUSY_SHIFT    0u
#define CM_MBIST_STATUS_BUSY_MASK     0x00000001u
#define CM_MBIST_STATUS_DONE_SHIFT    1u
#define CM_MBIST_STATUS_DONE_MASK     0x00000002u
#define CM_MBIST_STATUS_GO_SHIFT      2u
#define CM_MBIST_STATUS_GO_MASK       0x00000004u
#define CM_MBIST_STATUS_ABORTED_SHIFT 3u
#define CM_MBIST_STATUS_ABORTED_MASK  0x00000008u
#define CM_MBIST_STATUS_CUR_MEM_SHIFT 4u
#define CM_MBIST_STATUS_CUR_MEM_MASK  0x000001F0u
#define CM_MBIST_STATUS_PHASE_SHIFT   12u
#define CM_MBIST_STATUS_PHASE_MASK    0x0000F000u

// Phase codes
#define CM_MBIST_PHASE_IDLE    0u
#define CM_MBIST_PHASE_CHECK   1u
#define CM_MBIST_PHASE_SELECT  2u
#define CM_MBIST_PHASE_MAIN    3u
#define CM_MBIST_PHASE_SPARE_A 4u
#define CM_MBIST_PHASE_SPARE_B 5u
#define CM_MBIST_PHASE_ANALYZE 6u
#define CM_MBIST_PHASE_REPAIR  7u
#define CM_MBIST_PHASE_VERIFY  8u
#define CM_MBIST_PHASE_RELEASE 9u

// =============================================================================
// ERROR
// =============================================================================
#define CM_MBIST_ERROR_NO_END_SHIFT        0u
#define CM_MBIST_ERROR_NO_END_MASK         0x00000001u
#define CM_MBIST_ERROR_EMPTY_ELEM_SHIFT    1u
#define CM_MBIST_ERROR_EMPTY_ELEM_MASK     0x00000002u
#define CM_MBIST_ERROR_LONG_ELEM_SHIFT     2u
#define CM_MBIST_ERROR_LONG_ELEM_MASK      0x00000004u
#define CM_MBIST_ERROR_PAUSE_IN_ELEM_SHIFT 3u
#define CM_MBIST_ERROR_PAUSE_IN_ELEM_MASK  0x00000008u
#define CM_MBIST_ERROR_NO_MEMORY_SHIFT     4u
#define CM_MBIST_ERROR_NO_MEMORY_MASK      0x00000010u

// =============================================================================
// IRQ_EN and IRQ_STATUS
// =============================================================================
// IRQ_STATUS bits are cleared by writing one. A bit set by an event in the
// cycle of the clear stays set.
#define CM_MBIST_IRQ_DONE_SHIFT  0u
#define CM_MBIST_IRQ_DONE_MASK   0x00000001u
#define CM_MBIST_IRQ_ERROR_SHIFT 1u
#define CM_MBIST_IRQ_ERROR_MASK  0x00000002u

// =============================================================================
// RESULT0 and RESULT1
// =============================================================================
#define CM_MBIST_RESULT_W           2u
#define CM_MBIST_RESULT_MASK        0x3u
#define CM_MBIST_RESULT_PER_REG     16u

#define CM_MBIST_RESULT_UNTESTED    0u
#define CM_MBIST_RESULT_PASS        1u
#define CM_MBIST_RESULT_REPAIRED    2u
#define CM_MBIST_RESULT_FAIL        3u

// Result register and code of one memory
#define CM_MBIST_RESULT_OFFSET_OF(mem) \
  (CM_MBIST_RESULT0_OFFSET + 4u * ((uint32_t)(mem) / CM_MBIST_RESULT_PER_REG))
#define CM_MBIST_RESULT_GET(value, mem)                               \
  (((uint32_t)(value) >>                                              \
    (CM_MBIST_RESULT_W * ((uint32_t)(mem) % CM_MBIST_RESULT_PER_REG))) & \
   CM_MBIST_RESULT_MASK)

// =============================================================================
// SIG0 and SIG1
// =============================================================================
// The 55-bit signature is SIG1 bits 22:0 above SIG0. The fields below are
// positions in that 64-bit value.
#define CM_MBIST_SIG_VALUE(sig0, sig1) \
  (((uint64_t)((uint32_t)(sig1) & 0x007FFFFFu) << 32) | (uint64_t)(uint32_t)(sig0))

#define CM_MBIST_SIG_MEM_ID_SHIFT  0u
#define CM_MBIST_SIG_MEM_ID_MASK   UINT64_C(0x000000000000001F)
#define CM_MBIST_SIG_STATUS_SHIFT  5u
#define CM_MBIST_SIG_STATUS_MASK   UINT64_C(0x0000000000000060)
#define CM_MBIST_SIG_REPAIR_SHIFT  7u
#define CM_MBIST_SIG_REPAIR_MASK   UINT64_C(0x007FFFFFFFFFFF80)

// Repair value, positions in the 48-bit repair field
#define CM_MBIST_REPAIR_ROW_EN_SHIFT  0u
#define CM_MBIST_REPAIR_ROW_EN_MASK   UINT64_C(0x000000000003)
#define CM_MBIST_REPAIR_ROW0_SHIFT    2u
#define CM_MBIST_REPAIR_ROW0_MASK     UINT64_C(0x00000000FFFC)
#define CM_MBIST_REPAIR_ROW1_SHIFT    16u
#define CM_MBIST_REPAIR_ROW1_MASK     UINT64_C(0x00003FFF0000)
#define CM_MBIST_REPAIR_IO_EN_SHIFT   30u
#define CM_MBIST_REPAIR_IO_EN_MASK    UINT64_C(0x0000C0000000)
#define CM_MBIST_REPAIR_IO_POS0_SHIFT 32u
#define CM_MBIST_REPAIR_IO_POS0_MASK  UINT64_C(0x00FF00000000)
#define CM_MBIST_REPAIR_IO_POS1_SHIFT 40u
#define CM_MBIST_REPAIR_IO_POS1_MASK  UINT64_C(0xFF0000000000)

#define CM_MBIST_FIELD64_GET(value, field) \
  (((uint64_t)(value) & field##_MASK) >> field##_SHIFT)

// =============================================================================
// SPARE
// =============================================================================
#define CM_MBIST_SPARE_ROW0_SHIFT 0u
#define CM_MBIST_SPARE_ROW0_MASK  0x00000001u
#define CM_MBIST_SPARE_ROW1_SHIFT 1u
#define CM_MBIST_SPARE_ROW1_MASK  0x00000002u
#define CM_MBIST_SPARE_COL0_SHIFT 2u
#define CM_MBIST_SPARE_COL0_MASK  0x00000004u
#define CM_MBIST_SPARE_COL1_SHIFT 3u
#define CM_MBIST_SPARE_COL1_MASK  0x00000008u

// =============================================================================
// Counters
// =============================================================================
// FAIL_CNT, REC_CNT, PART_CNT and GRP_CNT saturate at this value.
#define CM_MBIST_CNT_MAX 0xFFFFFFFFu

// =============================================================================
// UCODE
// =============================================================================
#define CM_MBIST_UC_CODE_SHIFT 0u
#define CM_MBIST_UC_CODE_MASK  0x00000003u
#define CM_MBIST_UC_ARG0_SHIFT 2u
#define CM_MBIST_UC_ARG0_MASK  0x00000004u
#define CM_MBIST_UC_ARG1_SHIFT 3u
#define CM_MBIST_UC_ARG1_MASK  0x00000008u
#define CM_MBIST_UC_ARG2_SHIFT 4u
#define CM_MBIST_UC_ARG2_MASK  0x00000010u

#define CM_MBIST_UC_END   0u
#define CM_MBIST_UC_ELEM  1u
#define CM_MBIST_UC_READ  2u
#define CM_MBIST_UC_WRITE 3u

// Word builders: down, fast_row, pause and polarity are 0 or 1
#define CM_MBIST_UC_WORD_END() (CM_MBIST_UC_END)
#define CM_MBIST_UC_WORD_ELEM(down, fast_row, pause)    \
  (CM_MBIST_UC_ELEM | CM_MBIST_FIELD_SET(CM_MBIST_UC_ARG0, down) | \
   CM_MBIST_FIELD_SET(CM_MBIST_UC_ARG1, fast_row) |                \
   CM_MBIST_FIELD_SET(CM_MBIST_UC_ARG2, pause))
#define CM_MBIST_UC_WORD_READ(polarity) \
  (CM_MBIST_UC_READ | CM_MBIST_FIELD_SET(CM_MBIST_UC_ARG0, polarity))
#define CM_MBIST_UC_WORD_WRITE(polarity) \
  (CM_MBIST_UC_WRITE | CM_MBIST_FIELD_SET(CM_MBIST_UC_ARG0, polarity))

#endif  // CM_MBIST_REGS_H
