/* ============================================================================
 * hb_bisr_regs.h : Hamlet-BISR register offsets and fields
 * ============================================================================
 */

#ifndef HB_BISR_REGS_H
#define HB_BISR_REGS_H

/* ------------------------------------------------------------ offsets */
#define HB_CTRL                    0x000u
#define HB_MEM_MASK                0x004u
#define HB_OPTIONS                 0x008u
#define HB_STATUS                  0x00Cu
#define HB_IRQ_STATUS              0x010u
#define HB_IRQ_ENABLE              0x014u
#define HB_FUSE_TIMING             0x018u
#define HB_FUSE_STATUS             0x01Cu
#define HB_LATENCY                 0x020u
#define HB_STALLS                  0x024u
#define HB_FAILS                   0x028u
#define HB_RESULT(m)               (0x040u + 4u * (unsigned)(m))
#define HB_MCODE(e)                (0x100u + 4u * (unsigned)(e))

#define HB_MEMORIES_MAX            16u
#define HB_MCODE_WORDS             16u

/* ------------------------------------------------------------ CTRL */
#define HB_CTRL_START_SHIFT        0u
#define HB_CTRL_START_MASK         0x00000001u
#define HB_CTRL_ABORT_SHIFT        1u
#define HB_CTRL_ABORT_MASK         0x00000002u
#define HB_CTRL_TEST_ONLY_SHIFT    2u
#define HB_CTRL_TEST_ONLY_MASK     0x00000004u
#define HB_CTRL_FUSE_PROG_SHIFT    3u
#define HB_CTRL_FUSE_PROG_MASK     0x00000008u

/* ------------------------------------------------------------ MEM_MASK */
#define HB_MEM_MASK_MASK_SHIFT     0u
#define HB_MEM_MASK_MASK_MASK      0x0000FFFFu

/* ------------------------------------------------------------ OPTIONS */
#define HB_OPTIONS_ORDER_SHIFT      0u
#define HB_OPTIONS_ORDER_MASK       0x00000001u
#define HB_OPTIONS_BACKGROUND_SHIFT 1u
#define HB_OPTIONS_BACKGROUND_MASK  0x00000006u

#define HB_ORDER_ROW_FAST          0u
#define HB_ORDER_COLUMN_FAST       1u
#define HB_BACKGROUND_SOLID        0u
#define HB_BACKGROUND_CHECKER      1u
#define HB_BACKGROUND_ROW          2u
#define HB_BACKGROUND_COLUMN       3u

/* ------------------------------------------------------------ STATUS */
#define HB_STATUS_BUSY_SHIFT       0u
#define HB_STATUS_BUSY_MASK        0x00000001u
#define HB_STATUS_DONE_SHIFT       1u
#define HB_STATUS_DONE_MASK        0x00000002u
#define HB_STATUS_ERROR_SHIFT      2u
#define HB_STATUS_ERROR_MASK       0x00000004u
#define HB_STATUS_READY_SHIFT      3u
#define HB_STATUS_READY_MASK       0x00000008u
#define HB_STATUS_PHASE_SHIFT      4u
#define HB_STATUS_PHASE_MASK       0x00000070u
#define HB_STATUS_MEMORY_SHIFT     8u
#define HB_STATUS_MEMORY_MASK      0x00000F00u

#define HB_PHASE_IDLE              0u
#define HB_PHASE_CAPTURE           1u
#define HB_PHASE_SPARE             2u
#define HB_PHASE_SEED              3u
#define HB_PHASE_ARRAY             4u
#define HB_PHASE_ANALYSIS          5u
#define HB_PHASE_WRITE             6u
#define HB_PHASE_FUSE              7u

/* ------------------------------------------------ IRQ_STATUS and IRQ_ENABLE */
#define HB_IRQ_DONE_SHIFT          0u
#define HB_IRQ_DONE_MASK           0x00000001u
#define HB_IRQ_ERROR_SHIFT         1u
#define HB_IRQ_ERROR_MASK          0x00000002u
#define HB_IRQ_REFUSED_SHIFT       2u
#define HB_IRQ_REFUSED_MASK        0x00000004u
#define HB_IRQ_READY_SHIFT         3u
#define HB_IRQ_READY_MASK          0x00000008u
#define HB_IRQ_ALL_MASK            0x0000000Fu

/* ------------------------------------------------------------ FUSE_TIMING */
#define HB_FUSE_TIMING_READ_CYCLES_SHIFT  0u
#define HB_FUSE_TIMING_READ_CYCLES_MASK   0x0000001Fu
#define HB_FUSE_TIMING_PULSE_CYCLES_SHIFT 16u
#define HB_FUSE_TIMING_PULSE_CYCLES_MASK  0xFFFF0000u

/* ------------------------------------------------------------ FUSE_STATUS */
#define HB_FUSE_STATUS_PROG_SHIFT      0u
#define HB_FUSE_STATUS_PROG_MASK       0x00000007u
#define HB_FUSE_STATUS_HEADERS_SHIFT   4u
#define HB_FUSE_STATUS_HEADERS_MASK    0x000000F0u
#define HB_FUSE_STATUS_BITS_USED_SHIFT 8u
#define HB_FUSE_STATUS_BITS_USED_MASK  0x001FFF00u

#define HB_FUSE_PROG_NONE          0u
#define HB_FUSE_PROG_COMMITTED     1u
#define HB_FUSE_PROG_NOTHING       2u
#define HB_FUSE_PROG_VERIFY        3u
#define HB_FUSE_PROG_FULL          4u
#define HB_FUSE_PROG_ABORTED       5u

/* ------------------------------------------------------------ LATENCY, STALLS */
#define HB_LATENCY_CYCLES_SHIFT    0u
#define HB_LATENCY_CYCLES_MASK     0x0000FFFFu
#define HB_STALLS_CYCLES_SHIFT     0u
#define HB_STALLS_CYCLES_MASK      0xFFFFFFFFu

/* ------------------------------------------------------------ RESULT[m] */
#define HB_RESULT_STATE_SHIFT      0u
#define HB_RESULT_STATE_MASK       0x00000007u
#define HB_RESULT_REASON_SHIFT     4u
#define HB_RESULT_REASON_MASK      0x00000070u
#define HB_RESULT_ROWS_SHIFT       8u
#define HB_RESULT_ROWS_MASK        0x00000700u
#define HB_RESULT_COLS_SHIFT       12u
#define HB_RESULT_COLS_MASK        0x00007000u
#define HB_RESULT_UNFUSED_SHIFT    16u
#define HB_RESULT_UNFUSED_MASK     0x000F0000u

#define HB_STATE_NOT_RUN           0u
#define HB_STATE_PASS              1u
#define HB_STATE_REPAIRED          2u
#define HB_STATE_UNREPAIRABLE      3u
#define HB_STATE_ABORTED           4u
#define HB_STATE_FAILED            5u

#define HB_REASON_NONE             0u
#define HB_REASON_OVERFLOW         1u
#define HB_REASON_EXHAUSTED        2u
#define HB_REASON_IN_USE           3u
#define HB_REASON_BAD_IN_USE       4u
#define HB_REASON_NO_SOLUTION      5u

/* ------------------------------------------------------------ FAILS */
#define HB_FAILS_WORDS_SHIFT       0u
#define HB_FAILS_WORDS_MASK        0x00FFFFFFu

/* ------------------------------------------------------------ MCODE[e] */
#define HB_MCODE_DOWN_SHIFT        0u
#define HB_MCODE_DOWN_MASK         0x00000001u
#define HB_MCODE_COUNT_SHIFT       1u
#define HB_MCODE_COUNT_MASK        0x0000000Eu
#define HB_MCODE_WRITE_SHIFT(k)    (4u + 2u * (unsigned)(k))
#define HB_MCODE_WRITE_MASK(k)     (1u << HB_MCODE_WRITE_SHIFT(k))
#define HB_MCODE_INVERT_SHIFT(k)   (5u + 2u * (unsigned)(k))
#define HB_MCODE_INVERT_MASK(k)    (1u << HB_MCODE_INVERT_SHIFT(k))
#define HB_MCODE_OPS_MAX           6u

/* ------------------------------------------------------------ reset values */
#define HB_MEM_MASK_RESET          0x0000FFFFu /* low MEMORIES bits only */
#define HB_FUSE_TIMING_RESET       0x00400010u
#define HB_MCODE_RESET_0           0x0012u
#define HB_MCODE_RESET_1           0x00C4u
#define HB_MCODE_RESET_2           0x0064u
#define HB_MCODE_RESET_3           0x00C5u
#define HB_MCODE_RESET_4           0x0065u
#define HB_MCODE_RESET_5           0x0002u

#endif /* HB_BISR_REGS_H */
