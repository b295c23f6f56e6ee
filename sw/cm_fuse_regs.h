// =============================================================================
// cm_fuse_regs.h : register map of the repair-fuse controller
// =============================================================================

#ifndef CM_FUSE_REGS_H
#define CM_FUSE_REGS_H

#include <stdint.h>

// =============================================================================
// Access
// =============================================================================
#define CM_FUSE_REG(base, offset) \
  (*(volatile uint32_t *)((uintptr_t)(base) + (uintptr_t)(offset)))

#define CM_FUSE_FIELD_GET(value, field) \
  (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define CM_FUSE_FIELD_SET(field, value) \
  (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

// =============================================================================
// Offsets
// =============================================================================
#define CM_FUSE_ID_OFFSET         0x000u
#define CM_FUSE_CMD_OFFSET        0x004u
#define CM_FUSE_STATUS_OFFSET     0x008u
#define CM_FUSE_ERROR_OFFSET      0x00Cu
#define CM_FUSE_IRQ_STATUS_OFFSET 0x010u
#define CM_FUSE_IRQ_ENABLE_OFFSET 0x014u
#define CM_FUSE_APPEND_OFFSET     0x018u
#define CM_FUSE_LAST_LEN_OFFSET   0x01Cu
#define CM_FUSE_COUNT_OFFSET      0x020u
#define CM_FUSE_PULSES_OFFSET     0x024u
#define CM_FUSE_T_READ_OFFSET     0x028u
#define CM_FUSE_T_PULSE_OFFSET    0x02Cu
#define CM_FUSE_T_PGM_OFFSET      0x030u
#define CM_FUSE_T_LIMIT_OFFSET    0x034u
#define CM_FUSE_RAW_ADDR_OFFSET   0x038u
#define CM_FUSE_RAW_DATA_OFFSET   0x03Cu
#define CM_FUSE_IMAGE_OFFSET      0x100u

// Image window, two registers per memory
#define CM_FUSE_NUM_MEMS          32u
#define CM_FUSE_IMAGE_STRIDE      8u
#define CM_FUSE_IMAGE_LO_OFFSET(mem) \
  (CM_FUSE_IMAGE_OFFSET + CM_FUSE_IMAGE_STRIDE * (uint32_t)(mem))
#define CM_FUSE_IMAGE_HI_OFFSET(mem) \
  (CM_FUSE_IMAGE_OFFSET + CM_FUSE_IMAGE_STRIDE * (uint32_t)(mem) + 4u)

// =============================================================================
// Reset values
// =============================================================================
// The timing registers reset to parameters of the block; the values below
// are the chip's.
#define CM_FUSE_ID_VALUE          0x434D4601u
#define CM_FUSE_STATUS_RESET      0x00000000u
#define CM_FUSE_ERROR_RESET       0x00000000u
#define CM_FUSE_IRQ_STATUS_RESET  0x00000000u
#define CM_FUSE_IRQ_ENABLE_RESET  0x00000000u
#define CM_FUSE_APPEND_RESET      0x00000000u
#define CM_FUSE_LAST_LEN_RESET    0x00000000u
#define CM_FUSE_COUNT_RESET       0x00000000u
#define CM_FUSE_PULSES_RESET      0x00000000u
#define CM_FUSE_RAW_ADDR_RESET    0x00000000u
#define CM_FUSE_RAW_DATA_RESET    0x00000000u
#define CM_FUSE_T_READ_RESET      4u
#define CM_FUSE_T_PULSE_RESET     640u
#define CM_FUSE_T_SETUP_RESET     64u
#define CM_FUSE_T_HOLD_RESET      64u
#define CM_FUSE_T_LIMIT_RESET     3u
#define CM_FUSE_T_PGM_RESET \
  ((CM_FUSE_T_HOLD_RESET << 16) | CM_FUSE_T_SETUP_RESET)

// =============================================================================
// CMD
// =============================================================================
// At most one of LOAD, PROGRAM and RAW_READ per write.
#define CM_FUSE_CMD_LOAD_SHIFT       0u
#define CM_FUSE_CMD_LOAD_MASK        0x00000001u
#define CM_FUSE_CMD_PROGRAM_SHIFT    1u
#define CM_FUSE_CMD_PROGRAM_MASK     0x00000002u
#define CM_FUSE_CMD_DISTRIBUTE_SHIFT 2u
#define CM_FUSE_CMD_DISTRIBUTE_MASK  0x00000004u
#define CM_FUSE_CMD_ABORT_SHIFT      3u
#define CM_FUSE_CMD_ABORT_MASK       0x00000008u
#define CM_FUSE_CMD_RAW_READ_SHIFT   4u
#define CM_FUSE_CMD_RAW_READ_MASK    0x00000010u

// =============================================================================
// STATUS
// =============================================================================
#define CM_FUSE_STATUS_SEQ_SHIFT         0u
#define CM_FUSE_STATUS_SEQ_MASK          0x00000007u
#define CM_FUSE_STATUS_LOAD_DONE_SHIFT   3u
#define CM_FUSE_STATUS_LOAD_DONE_MASK    0x00000008u
#define CM_FUSE_STATUS_LOAD_OK_SHIFT     4u
#define CM_FUSE_STATUS_LOAD_OK_MASK      0x00000010u
#define CM_FUSE_STATUS_PENDING_SHIFT     5u
#define CM_FUSE_STATUS_PENDING_MASK      0x00000020u
#define CM_FUSE_STATUS_STRAY_END_SHIFT   6u
#define CM_FUSE_STATUS_STRAY_END_MASK    0x00000040u
#define CM_FUSE_STATUS_DISCARDED_SHIFT   7u
#define CM_FUSE_STATUS_DISCARDED_MASK    0x00000080u
#define CM_FUSE_STATUS_CLOSED_SHIFT      8u
#define CM_FUSE_STATUS_CLOSED_MASK       0x00000100u
#define CM_FUSE_STATUS_PGM_RESULT_SHIFT  9u
#define CM_FUSE_STATUS_PGM_RESULT_MASK   0x00000E00u
#define CM_FUSE_STATUS_RAW_VALID_SHIFT   12u
#define CM_FUSE_STATUS_RAW_VALID_MASK    0x00001000u
#define CM_FUSE_STATUS_FORMAT_LOCK_SHIFT 13u
#define CM_FUSE_STATUS_FORMAT_LOCK_MASK  0x00002000u

// Running sequence
#define CM_FUSE_SEQ_NONE    0u
#define CM_FUSE_SEQ_LOAD    1u
#define CM_FUSE_SEQ_PROGRAM 2u
#define CM_FUSE_SEQ_RAW     3u

// Outcome of the last PROGRAM
#define CM_FUSE_PGM_NONE    0u
#define CM_FUSE_PGM_OK      1u
#define CM_FUSE_PGM_NOTHING 2u
#define CM_FUSE_PGM_REFUSED 3u
#define CM_FUSE_PGM_FAILED  4u
#define CM_FUSE_PGM_ABORTED 5u

// =============================================================================
// ERROR
// =============================================================================
// Bits are cleared by writing one. A cause set in the cycle of the clear
// stays set.
#define CM_FUSE_ERROR_NO_SUPPLY_SHIFT    0u
#define CM_FUSE_ERROR_NO_SUPPLY_MASK     0x00000001u
#define CM_FUSE_ERROR_FORMAT_SHIFT       1u
#define CM_FUSE_ERROR_FORMAT_MASK        0x00000002u
#define CM_FUSE_ERROR_NO_FIT_SHIFT       2u
#define CM_FUSE_ERROR_NO_FIT_MASK        0x00000004u
#define CM_FUSE_ERROR_CRC_SHIFT          3u
#define CM_FUSE_ERROR_CRC_MASK           0x00000008u
#define CM_FUSE_ERROR_PROGRAM_SHIFT      4u
#define CM_FUSE_ERROR_PROGRAM_MASK       0x00000010u
#define CM_FUSE_ERROR_CLOSED_SHIFT       5u
#define CM_FUSE_ERROR_CLOSED_MASK        0x00000020u
#define CM_FUSE_ERROR_UNREPAIRABLE_SHIFT 6u
#define CM_FUSE_ERROR_UNREPAIRABLE_MASK  0x00000040u
#define CM_FUSE_ERROR_ABSENT_SHIFT       7u
#define CM_FUSE_ERROR_ABSENT_MASK        0x00000080u
#define CM_FUSE_ERROR_BUSY_SHIFT         8u
#define CM_FUSE_ERROR_BUSY_MASK          0x00000100u
#define CM_FUSE_ERROR_ALL_MASK           0x000001FFu

// =============================================================================
// IRQ_STATUS and IRQ_ENABLE
// =============================================================================
// IRQ_STATUS bits are cleared by writing one; irq_o is high while a bit and
// its enable are both set.
#define CM_FUSE_IRQ_LOAD_END_SHIFT    0u
#define CM_FUSE_IRQ_LOAD_END_MASK     0x00000001u
#define CM_FUSE_IRQ_PROGRAM_END_SHIFT 1u
#define CM_FUSE_IRQ_PROGRAM_END_MASK  0x00000002u
#define CM_FUSE_IRQ_ERROR_SHIFT       2u
#define CM_FUSE_IRQ_ERROR_MASK        0x00000004u
#define CM_FUSE_IRQ_RAW_END_SHIFT     3u
#define CM_FUSE_IRQ_RAW_END_MASK      0x00000008u
#define CM_FUSE_IRQ_ALL_MASK          0x0000000Fu

// =============================================================================
// APPEND and LAST_LEN
// =============================================================================
#define CM_FUSE_APPEND_PTR_SHIFT   0u
#define CM_FUSE_APPEND_PTR_MASK    0x00000FFFu
#define CM_FUSE_LAST_LEN_LEN_SHIFT 0u
#define CM_FUSE_LAST_LEN_LEN_MASK  0x000007FFu

// =============================================================================
// Counters
// =============================================================================
// Every count saturates at the all-ones value of its field.
#define CM_FUSE_COUNT_SESSIONS_SHIFT     0u
#define CM_FUSE_COUNT_SESSIONS_MASK      0x000000FFu
#define CM_FUSE_COUNT_RECORDS_SHIFT      8u
#define CM_FUSE_COUNT_RECORDS_MASK       0x0000FF00u
#define CM_FUSE_COUNT_UNREPAIRABLE_SHIFT 16u
#define CM_FUSE_COUNT_UNREPAIRABLE_MASK  0x00FF0000u

#define CM_FUSE_PULSES_PULSES_SHIFT  0u
#define CM_FUSE_PULSES_PULSES_MASK   0x0000FFFFu
#define CM_FUSE_PULSES_RETRIES_SHIFT 16u
#define CM_FUSE_PULSES_RETRIES_MASK  0xFFFF0000u

// =============================================================================
// Timing registers
// =============================================================================
// A zero in T_READ, T_PULSE or T_LIMIT acts as 1. Writes are refused while a
// sequence runs and take effect for the next sequence.
#define CM_FUSE_T_READ_CYCLES_SHIFT  0u
#define CM_FUSE_T_READ_CYCLES_MASK   0x000000FFu
#define CM_FUSE_T_PULSE_CYCLES_SHIFT 0u
#define CM_FUSE_T_PULSE_CYCLES_MASK  0x0000FFFFu
#define CM_FUSE_T_PGM_SETUP_SHIFT    0u
#define CM_FUSE_T_PGM_SETUP_MASK     0x0000FFFFu
#define CM_FUSE_T_PGM_HOLD_SHIFT     16u
#define CM_FUSE_T_PGM_HOLD_MASK      0xFFFF0000u
#define CM_FUSE_T_LIMIT_PULSES_SHIFT 0u
#define CM_FUSE_T_LIMIT_PULSES_MASK  0x0000000Fu

// =============================================================================
// Raw read
// =============================================================================
#define CM_FUSE_RAW_ADDR_WORD_SHIFT   0u
#define CM_FUSE_RAW_ADDR_WORD_MASK    0x000000FFu
#define CM_FUSE_RAW_ADDR_MARGIN_SHIFT 8u
#define CM_FUSE_RAW_ADDR_MARGIN_MASK  0x00000100u
#define CM_FUSE_RAW_DATA_WORD_SHIFT   0u
#define CM_FUSE_RAW_DATA_WORD_MASK    0x000000FFu

// =============================================================================
// Image window
// =============================================================================
// A write to IMAGE_LO(m) loads a staging register shared by every m. A write
// to IMAGE_HI(m) captures bits 15:0 above the staging register for memory m,
// as a repaired signature would; it ignores the write strobes.
#define CM_FUSE_IMAGE_LO_VALUE_SHIFT  0u
#define CM_FUSE_IMAGE_LO_VALUE_MASK   0xFFFFFFFFu
#define CM_FUSE_IMAGE_HI_VALUE_SHIFT  0u
#define CM_FUSE_IMAGE_HI_VALUE_MASK   0x0000FFFFu
#define CM_FUSE_IMAGE_HI_VALID_SHIFT   16u
#define CM_FUSE_IMAGE_HI_VALID_MASK    0x00010000u
#define CM_FUSE_IMAGE_HI_DIRTY_SHIFT   17u
#define CM_FUSE_IMAGE_HI_DIRTY_MASK    0x00020000u
#define CM_FUSE_IMAGE_HI_PENDING_SHIFT 18u
#define CM_FUSE_IMAGE_HI_PENDING_MASK  0x00040000u

// 48-bit entry value from an IMAGE_LO and IMAGE_HI pair
#define CM_FUSE_IMAGE_VALUE(lo, hi)                                       \
  (((uint64_t)((uint32_t)(hi) & CM_FUSE_IMAGE_HI_VALUE_MASK) << 32) |     \
   (uint64_t)(uint32_t)(lo))

// =============================================================================
// Repair value
// =============================================================================
// Positions in the 48-bit value, the MBIST's repair value
#define CM_FUSE_REPAIR_ROW_EN_SHIFT  0u
#define CM_FUSE_REPAIR_ROW_EN_MASK   UINT64_C(0x000000000003)
#define CM_FUSE_REPAIR_ROW0_SHIFT    2u
#define CM_FUSE_REPAIR_ROW0_MASK     UINT64_C(0x00000000FFFC)
#define CM_FUSE_REPAIR_ROW1_SHIFT    16u
#define CM_FUSE_REPAIR_ROW1_MASK     UINT64_C(0x00003FFF0000)
#define CM_FUSE_REPAIR_IO_EN_SHIFT   30u
#define CM_FUSE_REPAIR_IO_EN_MASK    UINT64_C(0x0000C0000000)
#define CM_FUSE_REPAIR_IO_POS0_SHIFT 32u
#define CM_FUSE_REPAIR_IO_POS0_MASK  UINT64_C(0x00FF00000000)
#define CM_FUSE_REPAIR_IO_POS1_SHIFT 40u
#define CM_FUSE_REPAIR_IO_POS1_MASK  UINT64_C(0xFF0000000000)

#define CM_FUSE_FIELD64_GET(value, field) \
  (((uint64_t)(value) & field##_MASK) >> field##_SHIFT)

// =============================================================================
// Fuse array
// =============================================================================
// Bit b of the array is bit b % 8 of word b / 8.
#define CM_FUSE_ARRAY_BITS 2048u
#define CM_FUSE_WORD_BITS  8u
#define CM_FUSE_WORDS      (CM_FUSE_ARRAY_BITS / CM_FUSE_WORD_BITS)

#endif  // CM_FUSE_REGS_H
