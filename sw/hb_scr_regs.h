/* ============================================================================
 * hb_scr_regs.h : scrub engine register offsets, fields and codes
 * ============================================================================
 */

#ifndef HB_SCR_REGS_H
#define HB_SCR_REGS_H

/* ------------------------------------------------------------ offsets */
#define HB_SCR_ID                       0x000u
#define HB_SCR_CTRL                     0x004u
#define HB_SCR_STATUS                   0x008u
#define HB_SCR_RATE                     0x00Cu
#define HB_SCR_STEAL                    0x010u
#define HB_SCR_MEM_ENABLE               0x014u
#define HB_SCR_IRQ_STATUS               0x018u
#define HB_SCR_IRQ_ENABLE               0x01Cu
#define HB_SCR_LOG_DATA                 0x020u
#define HB_SCR_LOG_COUNT                0x024u
#define HB_SCR_REPAIR_REQ               0x028u
#define HB_SCR_REPAIR_RESULT            0x02Cu
#define HB_SCR_SOFT_COUNT               0x030u
#define HB_SCR_HARD_COUNT               0x034u
#define HB_SCR_UNCORR_COUNT             0x038u
#define HB_SCR_REPAIR_COUNT             0x03Cu
#define HB_SCR_CANCEL_COUNT             0x040u
#define HB_SCR_FIX_DROP_COUNT           0x044u
#define HB_SCR_EVENT_DROP_COUNT         0x048u
#define HB_SCR_LOG_DROP_COUNT           0x04Cu
#define HB_SCR_PASS_COUNT               0x050u
#define HB_SCR_WALK_POSITION            0x054u
#define HB_SCR_BAD_SPARES(m)            (0x080u + 4u * (unsigned)(m))

#define HB_SCR_ID_VALUE                 0x48425331u
#define HB_SCR_MEMORIES_MAX             16u
#define HB_SCR_STEAL_RESET              64u
#define HB_SCR_COUNT_MAX                0xFFFFu

/* ------------------------------------------------------------ CTRL */
#define HB_SCR_CTRL_SCRUB_EN_SHIFT      0u
#define HB_SCR_CTRL_SCRUB_EN_MASK       0x00000001u
#define HB_SCR_CTRL_REPAIR_EN_SHIFT     1u
#define HB_SCR_CTRL_REPAIR_EN_MASK      0x00000002u
#define HB_SCR_CTRL_INIT_CHAIN_SHIFT    2u
#define HB_SCR_CTRL_INIT_CHAIN_MASK     0x00000004u
#define HB_SCR_CTRL_CLEAR_SHIFT         3u
#define HB_SCR_CTRL_CLEAR_MASK          0x00000008u

/* ------------------------------------------------------------ STATUS */
#define HB_SCR_STATUS_WALK_ACTIVE_SHIFT     0u
#define HB_SCR_STATUS_WALK_ACTIVE_MASK      0x00000001u
#define HB_SCR_STATUS_REPAIR_BUSY_SHIFT     1u
#define HB_SCR_STATUS_REPAIR_BUSY_MASK      0x00000002u
#define HB_SCR_STATUS_CHAIN_REQUEST_SHIFT   2u
#define HB_SCR_STATUS_CHAIN_REQUEST_MASK    0x00000004u
#define HB_SCR_STATUS_CHAIN_GRANT_SHIFT     3u
#define HB_SCR_STATUS_CHAIN_GRANT_MASK      0x00000008u
#define HB_SCR_STATUS_INIT_BUSY_SHIFT       4u
#define HB_SCR_STATUS_INIT_BUSY_MASK        0x00000010u
#define HB_SCR_STATUS_SW_PENDING_SHIFT      5u
#define HB_SCR_STATUS_SW_PENDING_MASK       0x00000020u
#define HB_SCR_STATUS_LOG_NONEMPTY_SHIFT    6u
#define HB_SCR_STATUS_LOG_NONEMPTY_MASK     0x00000040u
#define HB_SCR_STATUS_PHASE_SHIFT           8u
#define HB_SCR_STATUS_PHASE_MASK            0x00000F00u
#define HB_SCR_STATUS_REPAIR_MEMORY_SHIFT   12u
#define HB_SCR_STATUS_REPAIR_MEMORY_MASK    0x0000F000u

/* ------------------------------------------------------------ phases */
#define HB_SCR_PHASE_IDLE               0u
#define HB_SCR_PHASE_REQUEST            1u
#define HB_SCR_PHASE_CAPTURE            2u
#define HB_SCR_PHASE_DECIDE             3u
#define HB_SCR_PHASE_TEST               4u
#define HB_SCR_PHASE_COPY               5u
#define HB_SCR_PHASE_WINDOW             6u
#define HB_SCR_PHASE_CHECK              7u
#define HB_SCR_PHASE_RESTORE            8u
#define HB_SCR_PHASE_INIT               9u

/* ------------------------------------------------------------ RATE, STEAL, MEM_ENABLE */
#define HB_SCR_RATE_RATE_SHIFT          0u
#define HB_SCR_RATE_RATE_MASK           0x0000FFFFu
#define HB_SCR_STEAL_STEAL_SHIFT        0u
#define HB_SCR_STEAL_STEAL_MASK         0x0000FFFFu
#define HB_SCR_MEM_ENABLE_ENABLE_SHIFT  0u
#define HB_SCR_MEM_ENABLE_ENABLE_MASK   0x0000FFFFu

/* ------------------------------------------------------------ IRQ_STATUS, IRQ_ENABLE */
#define HB_SCR_IRQ_UNCORR_SHIFT         0u
#define HB_SCR_IRQ_UNCORR_MASK          0x00000001u
#define HB_SCR_IRQ_HARD_SHIFT           1u
#define HB_SCR_IRQ_HARD_MASK            0x00000002u
#define HB_SCR_IRQ_REPAIRED_SHIFT       2u
#define HB_SCR_IRQ_REPAIRED_MASK        0x00000004u
#define HB_SCR_IRQ_REPAIR_FAIL_SHIFT    3u
#define HB_SCR_IRQ_REPAIR_FAIL_MASK     0x00000008u
#define HB_SCR_IRQ_DROP_SHIFT           4u
#define HB_SCR_IRQ_DROP_MASK            0x00000010u
#define HB_SCR_IRQ_PASS_SHIFT           5u
#define HB_SCR_IRQ_PASS_MASK            0x00000020u
#define HB_SCR_IRQ_INIT_DONE_SHIFT      6u
#define HB_SCR_IRQ_INIT_DONE_MASK       0x00000040u
#define HB_SCR_IRQ_SPARE_BAD_SHIFT      7u
#define HB_SCR_IRQ_SPARE_BAD_MASK       0x00000080u
#define HB_SCR_IRQ_ALL_MASK             0x000000FFu

/* ------------------------------------------------------------ LOG_COUNT */
#define HB_SCR_LOG_COUNT_COUNT_SHIFT    0u
#define HB_SCR_LOG_COUNT_COUNT_MASK     0x000000FFu

/* ------------------------------------------------------------ REPAIR_REQ */
#define HB_SCR_REPAIR_REQ_MEMORY_SHIFT  0u
#define HB_SCR_REPAIR_REQ_MEMORY_MASK   0x0000000Fu
#define HB_SCR_REPAIR_REQ_COLUMN_SHIFT  4u
#define HB_SCR_REPAIR_REQ_COLUMN_MASK   0x00000010u
#define HB_SCR_REPAIR_REQ_LINE_SHIFT    16u
#define HB_SCR_REPAIR_REQ_LINE_MASK     0x03FF0000u
#define HB_SCR_REPAIR_REQ_GO_SHIFT      31u
#define HB_SCR_REPAIR_REQ_GO_MASK       0x80000000u

/* ------------------------------------------------------------ REPAIR_RESULT */
#define HB_SCR_REPAIR_RESULT_RESULT_SHIFT      0u
#define HB_SCR_REPAIR_RESULT_RESULT_MASK       0x0000000Fu
#define HB_SCR_REPAIR_RESULT_MEMORY_SHIFT      4u
#define HB_SCR_REPAIR_RESULT_MEMORY_MASK       0x000000F0u
#define HB_SCR_REPAIR_RESULT_COLUMN_SHIFT      8u
#define HB_SCR_REPAIR_RESULT_COLUMN_MASK       0x00000100u
#define HB_SCR_REPAIR_RESULT_ENTRY_SHIFT       9u
#define HB_SCR_REPAIR_RESULT_ENTRY_MASK        0x00000E00u
#define HB_SCR_REPAIR_RESULT_LINE_SHIFT        16u
#define HB_SCR_REPAIR_RESULT_LINE_MASK         0x03FF0000u
#define HB_SCR_REPAIR_RESULT_CHECK_FAIL_SHIFT  31u
#define HB_SCR_REPAIR_RESULT_CHECK_FAIL_MASK   0x80000000u

/* ------------------------------------------------------------ repair results */
#define HB_SCR_RESULT_NONE              0u
#define HB_SCR_RESULT_REPAIRED          1u
#define HB_SCR_RESULT_NO_SPARE          2u
#define HB_SCR_RESULT_REFUSED           3u
#define HB_SCR_RESULT_ABORTED           4u

/* ------------------------------------------------------------ counters */
#define HB_SCR_COUNT_SHIFT              0u
#define HB_SCR_COUNT_MASK               0x0000FFFFu

/* ------------------------------------------------------------ WALK_POSITION */
#define HB_SCR_WALK_POSITION_MEMORY_SHIFT   0u
#define HB_SCR_WALK_POSITION_MEMORY_MASK    0x0000000Fu
#define HB_SCR_WALK_POSITION_ADDRESS_SHIFT  16u
#define HB_SCR_WALK_POSITION_ADDRESS_MASK   0xFFFF0000u

/* ------------------------------------------------------------ BAD_SPARES */
#define HB_SCR_BAD_SPARES_ROWS_SHIFT    0u
#define HB_SCR_BAD_SPARES_ROWS_MASK     0x0000001Fu
#define HB_SCR_BAD_SPARES_COLUMNS_SHIFT 8u
#define HB_SCR_BAD_SPARES_COLUMNS_MASK  0x00001F00u

/* ------------------------------------------------------------ log entry */
#define HB_SCR_LOG_TYPE_SHIFT           28u
#define HB_SCR_LOG_TYPE_MASK            0xF0000000u
#define HB_SCR_LOG_MEMORY_SHIFT         24u
#define HB_SCR_LOG_MEMORY_MASK          0x0F000000u
#define HB_SCR_LOG_ROW_SHIFT            14u
#define HB_SCR_LOG_ROW_MASK             0x00FFC000u
#define HB_SCR_LOG_COLUMN_SHIFT         4u
#define HB_SCR_LOG_COLUMN_MASK          0x00003FF0u
#define HB_SCR_LOG_DETAIL_SHIFT         0u
#define HB_SCR_LOG_DETAIL_MASK          0x0000000Fu

#define HB_SCR_LOG_FIELD(entry, field) \
    (((unsigned)(entry) & HB_SCR_LOG_##field##_MASK) >> HB_SCR_LOG_##field##_SHIFT)

/* ------------------------------------------------------------ log types */
#define HB_SCR_LOG_SOFT                 0u
#define HB_SCR_LOG_HARD                 1u
#define HB_SCR_LOG_UNCORR               2u
#define HB_SCR_LOG_REPAIR               3u
#define HB_SCR_LOG_NO_SPARE             4u
#define HB_SCR_LOG_SPARE_BAD            5u
#define HB_SCR_LOG_REFUSED              6u
#define HB_SCR_LOG_ABORT                7u
#define HB_SCR_LOG_CHECK_FAIL           8u

/* ------------------------------------------------------------ log details */
#define HB_SCR_DETAIL_EVENT             0x1u   /* SOFT, HARD, UNCORR */
#define HB_SCR_DETAIL_COPY              0x2u   /* UNCORR */
#define HB_SCR_DETAIL_COLUMN            0x8u   /* REPAIR to ABORT */
#define HB_SCR_DETAIL_CROSSING          0x4u   /* NO_SPARE */
#define HB_SCR_DETAIL_SOFTWARE          0x2u   /* NO_SPARE */
#define HB_SCR_DETAIL_ENTRY_MASK        0x7u   /* REPAIR, SPARE_BAD */
#define HB_SCR_DETAIL_REASON_MASK       0x7u   /* REFUSED, ABORT */
#define HB_SCR_DETAIL_CLASS_MASK        0x3u   /* CHECK_FAIL */

/* ------------------------------------------------------------ reasons */
#define HB_SCR_REFUSED_ENTRY_EXISTS     1u
#define HB_SCR_REFUSED_REPAIR_OFF       2u
#define HB_SCR_REFUSED_OUT_OF_RANGE     3u
#define HB_SCR_ABORT_COPY_UNCORR        1u
#define HB_SCR_ABORT_REPAIR_OFF         2u
#define HB_SCR_ABORT_GRANT_LOST         3u

/* ------------------------------------------------------------ check read classes */
#define HB_SCR_CLASS_CLEAN              0u
#define HB_SCR_CLASS_CORRECTED          1u
#define HB_SCR_CLASS_UNCORR             2u

#endif /* HB_SCR_REGS_H */
