/* ============================================================================
 * hb_tan_regs.h : access network host map and root registers
 * ============================================================================
 */

#ifndef HB_TAN_REGS_H
#define HB_TAN_REGS_H

/* ------------------------------------------------------------ host map */
#define HB_TAN_ID_SHIFT                 12u
#define HB_TAN_ID_BROADCAST             254u
#define HB_TAN_ID_ROOT                  255u
#define HB_TAN_ADDR(id, offset)         ((((unsigned)(id) & 0xFFu) << HB_TAN_ID_SHIFT) | \
                                         ((unsigned)(offset) & 0xFFFu))

/* ------------------------------------------------------------ root offsets */
#define HB_TAN_LEAVES                   0x000u
#define HB_TAN_FUSE_BITS                0x004u
#define HB_TAN_FUSE_TIMING              0x008u
#define HB_TAN_FUSE_READS               0x00Cu
#define HB_TAN_FUSE_PULSES              0x010u
#define HB_TAN_REFUSED                  0x014u
#define HB_TAN_REFUSED_ID               0x018u
#define HB_TAN_IRQ_STATUS               0x01Cu
#define HB_TAN_IRQ_ENABLE               0x020u
#define HB_TAN_READY                    0x024u

/* ------------------------------------------------------------ LEAVES */
#define HB_TAN_LEAVES_COUNT_SHIFT       0u
#define HB_TAN_LEAVES_COUNT_MASK        0x000000FFu

/* ------------------------------------------------------------ FUSE_TIMING */
#define HB_TAN_FUSE_TIMING_READ_CYCLES_SHIFT  0u
#define HB_TAN_FUSE_TIMING_READ_CYCLES_MASK   0x0000001Fu
#define HB_TAN_FUSE_TIMING_PULSE_CYCLES_SHIFT 16u
#define HB_TAN_FUSE_TIMING_PULSE_CYCLES_MASK  0xFFFF0000u

/* ------------------------------------------------------------ REFUSED_ID */
#define HB_TAN_REFUSED_ID_ID_SHIFT      0u
#define HB_TAN_REFUSED_ID_ID_MASK       0x000000FFu

/* ------------------------------------------------------------ IRQ_STATUS, IRQ_ENABLE */
#define HB_TAN_IRQ_REFUSED_SHIFT        0u
#define HB_TAN_IRQ_REFUSED_MASK         0x00000001u
#define HB_TAN_IRQ_LEAF_SHIFT           1u
#define HB_TAN_IRQ_LEAF_MASK            0x00000002u

/* ------------------------------------------------------------ READY */
#define HB_TAN_READY_ALL_SHIFT          0u
#define HB_TAN_READY_ALL_MASK           0x00000001u

#endif /* HB_TAN_REGS_H */
