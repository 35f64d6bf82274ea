/* Batiscan-BSU register map */
#ifndef BSU_REGS_H
#define BSU_REGS_H

#include <stdint.h>

/*
 * Byte offsets from the block base. Access types: RW read-write, RO read-only,
 * W1C write one to clear, W1S write one to set, CLR read the counter and write
 * any value to clear it. Live registers act at once, shadow registers at the
 * head's next armed frame start. Writes must set all four byte strobes.
 */

/* Field helpers */
#define BSU_FIELD_GET(field, reg) (((uint32_t)(reg) & field##_MASK) >> field##_SHIFT)
#define BSU_FIELD_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* Global block */
#define BSU_REG_ID 0x000u         /* RO */
#define BSU_REG_PARAMS 0x004u     /* RO, build parameters */
#define BSU_REG_IRQ_STATUS 0x008u /* W1C, reset 0 */
#define BSU_REG_IRQ_ENABLE 0x00Cu /* RW, reset 0 */

#define BSU_ID_VALUE 0x42535501u

#define BSU_PARAMS_NUM_HEADS_SHIFT 0u
#define BSU_PARAMS_NUM_HEADS_MASK 0x00000007u
#define BSU_PARAMS_ECHOES_SHIFT 4u
#define BSU_PARAMS_ECHOES_MASK 0x00000070u
#define BSU_PARAMS_KERNEL_RADIUS_SHIFT 8u
#define BSU_PARAMS_KERNEL_RADIUS_MASK 0x00000300u
#define BSU_PARAMS_MAX_COLS_SHIFT 16u
#define BSU_PARAMS_MAX_COLS_MASK 0x07FF0000u

/* IRQ_STATUS and IRQ_ENABLE bits of head h */
#define BSU_IRQ_FRAME_DONE_SHIFT 0u
#define BSU_IRQ_HEAD_ERROR_SHIFT 4u
#define BSU_IRQ_EGRESS_DROP_SHIFT 8u
#define BSU_IRQ_FRAME_DONE(h) (1u << (BSU_IRQ_FRAME_DONE_SHIFT + (uint32_t)(h)))
#define BSU_IRQ_HEAD_ERROR(h) (1u << (BSU_IRQ_HEAD_ERROR_SHIFT + (uint32_t)(h)))
#define BSU_IRQ_EGRESS_DROP(h) (1u << (BSU_IRQ_EGRESS_DROP_SHIFT + (uint32_t)(h)))
#define BSU_IRQ_HEAD(h) \
  (BSU_IRQ_FRAME_DONE(h) | BSU_IRQ_HEAD_ERROR(h) | BSU_IRQ_EGRESS_DROP(h))

/* Head blocks */
#define BSU_MAX_HEADS 4u
#define BSU_HEAD_BASE(h) (0x100u * ((uint32_t)(h) + 1u))
#define BSU_HEAD_REG(h, offset) (BSU_HEAD_BASE(h) + (uint32_t)(offset))

#define BSU_HEAD_CTRL 0x00u              /* RW live, reset 0 */
#define BSU_HEAD_ARM 0x04u               /* W1S, reset 0, reads 1 while a commit is pending */
#define BSU_HEAD_STATUS 0x08u            /* RO */
#define BSU_HEAD_SCHED_WEIGHT 0x0Cu      /* RW live, reset 1 */
#define BSU_HEAD_EGRESS_WEIGHT 0x10u     /* RW live, reset 1 */
#define BSU_HEAD_POOL_SHARE 0x14u        /* RW live, reset BSU_POOL_SHARE_RESET(n) */
#define BSU_HEAD_DROP_TOTAL 0x18u        /* CLR, 32 bits saturating */
#define BSU_HEAD_DISCARDED 0x1Cu         /* CLR, 32 bits saturating */
#define BSU_HEAD_GEOMETRY 0x20u          /* RW shadow, reset BSU_GEOMETRY_RESET(max_cols) */
#define BSU_HEAD_MODE 0x24u              /* RW shadow, reset 0 */
#define BSU_HEAD_SATURATION 0x28u        /* RW shadow, reset 0x001F03FF */
#define BSU_HEAD_T_MIN 0x2Cu             /* RW shadow, reset 0x000100 */
#define BSU_HEAD_MARGIN 0x30u            /* RW shadow, reset 0x10 */
#define BSU_HEAD_RANGE_GATE 0x34u        /* RW shadow, reset 64 */
#define BSU_HEAD_W_SHIFT 0x38u           /* RW shadow, reset 2 */
#define BSU_HEAD_KERNEL(i) (0x40u + 4u * (uint32_t)(i)) /* RW shadow, reset 0 */
#define BSU_HEAD_KERNEL0 0x40u
#define BSU_HEAD_KERNEL1 0x44u
#define BSU_HEAD_KERNEL2 0x48u
#define BSU_HEAD_KERNEL3 0x4Cu
#define BSU_HEAD_KERNEL4 0x50u
#define BSU_HEAD_KERNEL5 0x54u
#define BSU_HEAD_WTABLE(i) (0x58u + 4u * (uint32_t)(i)) /* RW shadow, reset 0 */
#define BSU_HEAD_WTABLE0 0x58u
#define BSU_HEAD_WTABLE1 0x5Cu
#define BSU_HEAD_WTABLE2 0x60u
#define BSU_HEAD_WTABLE3 0x64u
#define BSU_HEAD_ITABLE(i) (0x80u + 4u * (uint32_t)(i)) /* RW shadow, reset 0, i = 0 to 15 */
#define BSU_HEAD_FRAME_COUNT 0xC0u       /* RO */
#define BSU_HEAD_ST_ECHOES_IN 0xC4u      /* RO, statistics of the last published frame */
#define BSU_HEAD_ST_SAT_PIXELS 0xC8u     /* RO */
#define BSU_HEAD_ST_GHOSTS_FLAGGED 0xCCu /* RO */
#define BSU_HEAD_ST_GHOSTS_REMOVED 0xD0u /* RO */
#define BSU_HEAD_ST_ADMITTED 0xD4u       /* RO */
#define BSU_HEAD_ST_DROP_GHOST 0xD8u     /* RO */
#define BSU_HEAD_ST_DROP_PIXEL 0xDCu     /* RO */
#define BSU_HEAD_ST_DROP_ABORT 0xE0u     /* RO */
#define BSU_HEAD_ERR_EXTRA_ECHO 0xE4u    /* CLR, 16 bits saturating, as the next six */
#define BSU_HEAD_ERR_SHORT_LINE 0xE8u
#define BSU_HEAD_ERR_LONG_LINE 0xECu
#define BSU_HEAD_ERR_TRUNCATED 0xF0u
#define BSU_HEAD_ERR_LONG_FRAME 0xF4u
#define BSU_HEAD_ERR_OVERFLOW 0xF8u
#define BSU_HEAD_ABORT_DISABLE 0xFCu
#define BSU_HEAD_ERR_COUNT(cause) (0xE0u + 4u * (uint32_t)(cause)) /* cause 1 to 7 */

/* Head register fields */
#define BSU_CTRL_ENABLE_SHIFT 0u
#define BSU_CTRL_ENABLE_MASK 0x00000001u

#define BSU_ARM_SHIFT 0u
#define BSU_ARM_MASK 0x00000001u

#define BSU_STATUS_IN_FRAME_SHIFT 0u
#define BSU_STATUS_IN_FRAME_MASK 0x00000001u
#define BSU_STATUS_DISCARDING_SHIFT 1u
#define BSU_STATUS_DISCARDING_MASK 0x00000002u

#define BSU_SCHED_WEIGHT_SHIFT 0u
#define BSU_SCHED_WEIGHT_MASK 0x0000000Fu
#define BSU_EGRESS_WEIGHT_SHIFT 0u
#define BSU_EGRESS_WEIGHT_MASK 0x0000000Fu
#define BSU_POOL_SHARE_SHIFT 0u
#define BSU_POOL_SHARE_MASK 0x000001FFu

#define BSU_GEOMETRY_COLS_SHIFT 0u
#define BSU_GEOMETRY_COLS_MASK 0x000007FFu
#define BSU_GEOMETRY_ROWS_SHIFT 16u
#define BSU_GEOMETRY_ROWS_MASK 0x07FF0000u

#define BSU_MODE_SHIFT 0u
#define BSU_MODE_MASK 0x00000003u

#define BSU_SATURATION_AMP_SAT_SHIFT 0u
#define BSU_SATURATION_AMP_SAT_MASK 0x000003FFu
#define BSU_SATURATION_WIDTH_SAT_SHIFT 16u
#define BSU_SATURATION_WIDTH_SAT_MASK 0x001F0000u

#define BSU_T_MIN_SHIFT 0u
#define BSU_T_MIN_MASK 0x00FFFFFFu /* u16.8 */
#define BSU_MARGIN_SHIFT 0u
#define BSU_MARGIN_MASK 0x000000FFu /* u4.4 */
#define BSU_RANGE_GATE_SHIFT 0u
#define BSU_RANGE_GATE_MASK 0x00003FFFu
#define BSU_W_SHIFT_SHIFT 0u
#define BSU_W_SHIFT_MASK 0x0000000Fu

#define BSU_FRAME_COUNT_FRAMES_SHIFT 0u
#define BSU_FRAME_COUNT_FRAMES_MASK 0x0000FFFFu
#define BSU_FRAME_COUNT_ABORTED_SHIFT 16u
#define BSU_FRAME_COUNT_ABORTED_MASK 0x00010000u
#define BSU_FRAME_COUNT_CAUSE_SHIFT 17u
#define BSU_FRAME_COUNT_CAUSE_MASK 0x000E0000u

#define BSU_STAT_MASK 0x00FFFFFFu
#define BSU_ERR_COUNT_MASK 0x0000FFFFu

/* Table packing */
#define BSU_KERNEL_ENTRIES 24u
#define BSU_KERNEL_WORDS 6u
#define BSU_WTABLE_ENTRIES 16u
#define BSU_WTABLE_WORDS 4u
#define BSU_COEF_MASK 0xFFu /* u0.8 */
#define BSU_COEF_WORD(k) ((uint32_t)(k) / 4u)
#define BSU_COEF_SHIFT(k) (8u * ((uint32_t)(k) % 4u))

#define BSU_ITABLE_ENTRIES 32u
#define BSU_ITABLE_WORDS 16u
#define BSU_ITABLE_MASK 0xFFFu /* u12 */
#define BSU_ITABLE_WORD(e) ((uint32_t)(e) / 2u)
#define BSU_ITABLE_SHIFT(e) (16u * ((uint32_t)(e) % 2u))

/* Values */
#define BSU_MODE_OFF 0u
#define BSU_MODE_FLAG 1u
#define BSU_MODE_REMOVE 2u

#define BSU_CAUSE_NONE 0u
#define BSU_CAUSE_EXTRA_ECHO 1u
#define BSU_CAUSE_SHORT_LINE 2u
#define BSU_CAUSE_LONG_LINE 3u
#define BSU_CAUSE_TRUNCATED 4u
#define BSU_CAUSE_LONG_FRAME 5u
#define BSU_CAUSE_OVERFLOW 6u
#define BSU_CAUSE_DISABLE 7u

/* Ranges; a write outside them completes with PSLVERR and changes nothing */
#define BSU_WEIGHT_MIN 1u
#define BSU_WEIGHT_MAX 15u
#define BSU_POOL_PAGES(num_heads) (256u - 32u * (uint32_t)(num_heads))
#define BSU_COLS_MIN 16u /* up to PARAMS.MAX_COLS */
#define BSU_ROWS_MIN(radius) (2u * (uint32_t)(radius) + 1u)
#define BSU_ROWS_MAX 1024u
#define BSU_W_SHIFT_MAX 13u

/* Reset values that depend on the build */
#define BSU_POOL_SHARE_RESET(num_heads) (BSU_POOL_PAGES(num_heads) / (uint32_t)(num_heads))
#define BSU_GEOMETRY_RESET(max_cols) \
  (BSU_FIELD_SET(BSU_GEOMETRY_ROWS, 128u) | BSU_FIELD_SET(BSU_GEOMETRY_COLS, max_cols))

/* Fixed reset values */
#define BSU_CTRL_RESET 0x00000000u
#define BSU_SCHED_WEIGHT_RESET 0x00000001u
#define BSU_EGRESS_WEIGHT_RESET 0x00000001u
#define BSU_MODE_RESET 0x00000000u
#define BSU_SATURATION_RESET 0x001F03FFu
#define BSU_T_MIN_RESET 0x00000100u
#define BSU_MARGIN_RESET 0x00000010u
#define BSU_RANGE_GATE_RESET 0x00000040u
#define BSU_W_SHIFT_RESET 0x00000002u

#endif
