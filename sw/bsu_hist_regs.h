/* Batiscan-BSU histogram engine register map */
#ifndef BSU_HIST_REGS_H
#define BSU_HIST_REGS_H

#include <stdint.h>

/*
 * Byte offsets from the block base. Access types: RW read-write, RO read-only,
 * W1C write one to clear, W1S write one to set, CLR read the counter and write
 * any value to clear it. Live registers act at once, shadow registers at the
 * head's next armed frame start. Writes must set all four byte strobes, and a
 * write outside a field's range completes with PSLVERR and changes nothing.
 */

/* Field helpers */
#define BSU_HIST_FIELD_GET(field, reg) (((uint32_t)(reg) & field##_MASK) >> field##_SHIFT)
#define BSU_HIST_FIELD_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* Global block */
#define BSU_HIST_REG_ID 0x000u         /* RO */
#define BSU_HIST_REG_PARAMS 0x004u     /* RO, build parameters */
#define BSU_HIST_REG_IRQ_STATUS 0x008u /* W1C, reset 0 */
#define BSU_HIST_REG_IRQ_ENABLE 0x00Cu /* RW, reset 0 */

#define BSU_HIST_ID_VALUE 0x42534801u

#define BSU_HIST_PARAMS_NUM_HEADS_SHIFT 0u
#define BSU_HIST_PARAMS_NUM_HEADS_MASK 0x00000007u
#define BSU_HIST_PARAMS_ECHOES_SHIFT 4u
#define BSU_HIST_PARAMS_ECHOES_MASK 0x00000070u
#define BSU_HIST_PARAMS_GROUP_SHIFT 8u
#define BSU_HIST_PARAMS_GROUP_MASK 0x00003F00u
#define BSU_HIST_PARAMS_MAX_COLS_SHIFT 16u
#define BSU_HIST_PARAMS_MAX_COLS_MASK 0x07FF0000u
#define BSU_HIST_PARAMS_BINS_SHIFT 28u
#define BSU_HIST_PARAMS_BINS_MASK 0x70000000u
#define BSU_HIST_PARAMS_BINS_UNIT 256u /* PARAMS.BINS counts bins in these units */

/* IRQ_STATUS and IRQ_ENABLE bits of head h */
#define BSU_HIST_IRQ_FRAME_DONE_SHIFT 0u
#define BSU_HIST_IRQ_HEAD_ERROR_SHIFT 4u
#define BSU_HIST_IRQ_FRAME_DONE(h) (1u << (BSU_HIST_IRQ_FRAME_DONE_SHIFT + (uint32_t)(h)))
#define BSU_HIST_IRQ_HEAD_ERROR(h) (1u << (BSU_HIST_IRQ_HEAD_ERROR_SHIFT + (uint32_t)(h)))
#define BSU_HIST_IRQ_HEAD(h) (BSU_HIST_IRQ_FRAME_DONE(h) | BSU_HIST_IRQ_HEAD_ERROR(h))

/* Head blocks */
#define BSU_HIST_MAX_HEADS 4u
#define BSU_HIST_HEAD_BASE(h) (0x100u * ((uint32_t)(h) + 1u))
#define BSU_HIST_HEAD_REG(h, offset) (BSU_HIST_HEAD_BASE(h) + (uint32_t)(offset))

#define BSU_HIST_HEAD_CTRL 0x00u            /* RW live, reset 0 */
#define BSU_HIST_HEAD_ARM 0x04u             /* W1S, reset 0, reads 1 while a commit is pending */
#define BSU_HIST_HEAD_STATUS 0x08u          /* RO */
#define BSU_HIST_HEAD_GEOMETRY 0x10u        /* RW shadow, reset BSU_HIST_GEOMETRY_RESET(max_cols) */
#define BSU_HIST_HEAD_BINNING 0x14u         /* RW shadow */
#define BSU_HIST_HEAD_T_MIN 0x18u           /* RW shadow */
#define BSU_HIST_HEAD_COUNTS 0x1Cu          /* RW shadow */
#define BSU_HIST_HEAD_LEVELS 0x20u          /* RW shadow */
#define BSU_HIST_HEAD_OUTPUT 0x24u          /* RW shadow, reset BSU_HIST_OUTPUT_RESET(echoes) */
#define BSU_HIST_HEAD_FRAME_COUNT 0x40u     /* RO */
#define BSU_HIST_HEAD_ST_HITS 0x44u         /* RO, statistics of the last published frame */
#define BSU_HIST_HEAD_ST_OUT_OF_RANGE 0x48u /* RO */
#define BSU_HIST_HEAD_ST_DOUBLE_HITS 0x4Cu  /* RO */
#define BSU_HIST_HEAD_ST_BAD_LANES 0x50u    /* RO */
#define BSU_HIST_HEAD_ST_GROUPS 0x54u       /* RO */
#define BSU_HIST_HEAD_ST_PIXELS 0x58u       /* RO */
#define BSU_HIST_HEAD_ST_ECHOES 0x5Cu       /* RO */
#define BSU_HIST_HEAD_ST_EVICTED 0x60u      /* RO */
#define BSU_HIST_HEAD_ST_PILEUP 0x64u       /* RO */
#define BSU_HIST_HEAD_ERR_SHORT_LINE 0x80u  /* CLR, 16 bits saturating, as the next six */
#define BSU_HIST_HEAD_ERR_LONG_LINE 0x84u
#define BSU_HIST_HEAD_ERR_TRUNCATED 0x88u
#define BSU_HIST_HEAD_ERR_LONG_FRAME 0x8Cu
#define BSU_HIST_HEAD_ERR_SHOTS 0x90u
#define BSU_HIST_HEAD_ERR_OVERFLOW 0x94u
#define BSU_HIST_HEAD_ABORT_DISABLE 0x98u
#define BSU_HIST_HEAD_ERR_COUNT(cause) (0x7Cu + 4u * (uint32_t)(cause)) /* cause 1 to 7 */

/* Head register fields */
#define BSU_HIST_CTRL_ENABLE_SHIFT 0u
#define BSU_HIST_CTRL_ENABLE_MASK 0x00000001u

#define BSU_HIST_ARM_SHIFT 0u
#define BSU_HIST_ARM_MASK 0x00000001u

#define BSU_HIST_STATUS_IN_FRAME_SHIFT 0u
#define BSU_HIST_STATUS_IN_FRAME_MASK 0x00000001u
#define BSU_HIST_STATUS_DISCARDING_SHIFT 1u
#define BSU_HIST_STATUS_DISCARDING_MASK 0x00000002u
#define BSU_HIST_STATUS_CAUSE_SHIFT 4u
#define BSU_HIST_STATUS_CAUSE_MASK 0x00000070u

#define BSU_HIST_GEOMETRY_COLS_SHIFT 0u
#define BSU_HIST_GEOMETRY_COLS_MASK 0x000007FFu
#define BSU_HIST_GEOMETRY_ROWS_SHIFT 16u
#define BSU_HIST_GEOMETRY_ROWS_MASK 0x07FF0000u

#define BSU_HIST_BINNING_BIN_SHIFT_SHIFT 0u
#define BSU_HIST_BINNING_BIN_SHIFT_MASK 0x00000007u
#define BSU_HIST_BINNING_WINDOW_SHIFT 8u
#define BSU_HIST_BINNING_WINDOW_MASK 0x00000F00u
#define BSU_HIST_BINNING_AMBIENT_LOG2_SHIFT 16u
#define BSU_HIST_BINNING_AMBIENT_LOG2_MASK 0x00070000u

#define BSU_HIST_T_MIN_SHIFT 0u
#define BSU_HIST_T_MIN_MASK 0x00007FFFu

#define BSU_HIST_COUNTS_COUNT_MIN_SHIFT 0u
#define BSU_HIST_COUNTS_COUNT_MIN_MASK 0x000000FFu
#define BSU_HIST_COUNTS_SURVIVAL_MIN_SHIFT 8u
#define BSU_HIST_COUNTS_SURVIVAL_MIN_MASK 0x0000FF00u
#define BSU_HIST_COUNTS_MIN_RUN_SHIFT 16u
#define BSU_HIST_COUNTS_MIN_RUN_MASK 0x000F0000u

#define BSU_HIST_LEVELS_WIDTH_LEVEL_SHIFT 0u
#define BSU_HIST_LEVELS_WIDTH_LEVEL_MASK 0x00007FFFu
#define BSU_HIST_LEVELS_PILEUP_LEVEL_SHIFT 16u
#define BSU_HIST_LEVELS_PILEUP_LEVEL_MASK 0x7FFF0000u

#define BSU_HIST_OUTPUT_AMP_SHIFT_SHIFT 0u
#define BSU_HIST_OUTPUT_AMP_SHIFT_MASK 0x0000000Fu
#define BSU_HIST_OUTPUT_ECHO_LIMIT_SHIFT 4u
#define BSU_HIST_OUTPUT_ECHO_LIMIT_MASK 0x00000070u
#define BSU_HIST_OUTPUT_PIXEL_GAP_SHIFT 8u
#define BSU_HIST_OUTPUT_PIXEL_GAP_MASK 0x0000FF00u

#define BSU_HIST_FRAME_COUNT_FRAMES_SHIFT 0u
#define BSU_HIST_FRAME_COUNT_FRAMES_MASK 0x0000FFFFu
#define BSU_HIST_FRAME_COUNT_ABORTED_SHIFT 16u
#define BSU_HIST_FRAME_COUNT_ABORTED_MASK 0x00010000u
#define BSU_HIST_FRAME_COUNT_CAUSE_SHIFT 17u
#define BSU_HIST_FRAME_COUNT_CAUSE_MASK 0x000E0000u

#define BSU_HIST_STAT_MASK 0x0FFFFFFFu      /* statistics never wrap within a frame */
#define BSU_HIST_ERR_COUNT_MASK 0x0000FFFFu /* error counters saturate here */

/* Causes, as in STATUS.CAUSE and FRAME_COUNT.CAUSE */
#define BSU_HIST_CAUSE_NONE 0u
#define BSU_HIST_CAUSE_SHORT_LINE 1u
#define BSU_HIST_CAUSE_LONG_LINE 2u
#define BSU_HIST_CAUSE_TRUNCATED 3u
#define BSU_HIST_CAUSE_LONG_FRAME 4u
#define BSU_HIST_CAUSE_SHOTS 5u
#define BSU_HIST_CAUSE_OVERFLOW 6u
#define BSU_HIST_CAUSE_DISABLE 7u

/* Ranges. GEOMETRY.COLS must also be a multiple of PARAMS.GROUP, and
   BINS << BINNING.BIN_SHIFT must not exceed BSU_HIST_FINE_BINS. */
#define BSU_HIST_COLS_MIN(group) ((uint32_t)(group))
#define BSU_HIST_ROWS_MIN 1u
#define BSU_HIST_ROWS_MAX 1024u
#define BSU_HIST_FINE_BINS 16384u
#define BSU_HIST_WINDOW_MIN 1u
#define BSU_HIST_WINDOW_MAX 8u
#define BSU_HIST_AMBIENT_LOG2_MIN 3u
#define BSU_HIST_AMBIENT_LOG2_MAX 6u
#define BSU_HIST_COUNT_MIN_MIN 1u
#define BSU_HIST_MIN_RUN_MIN 1u
#define BSU_HIST_ECHO_LIMIT_MIN 1u /* up to PARAMS.ECHOES */

/* Reset values that depend on the build */
#define BSU_HIST_GEOMETRY_RESET(max_cols)                 \
  (BSU_HIST_FIELD_SET(BSU_HIST_GEOMETRY_ROWS, 128u) | \
   BSU_HIST_FIELD_SET(BSU_HIST_GEOMETRY_COLS, max_cols))
#define BSU_HIST_OUTPUT_RESET(echoes)                      \
  (BSU_HIST_FIELD_SET(BSU_HIST_OUTPUT_AMP_SHIFT, 4u) | \
   BSU_HIST_FIELD_SET(BSU_HIST_OUTPUT_ECHO_LIMIT, echoes))

/* Fixed reset values */
#define BSU_HIST_CTRL_RESET 0x00000000u
#define BSU_HIST_BINNING_RESET 0x00050400u /* BIN_SHIFT 0, WINDOW 4, AMBIENT_LOG2 5 */
#define BSU_HIST_T_MIN_RESET 0x00000400u   /* 1024 */
#define BSU_HIST_COUNTS_RESET 0x00020404u  /* COUNT_MIN 4, SURVIVAL_MIN 4, MIN_RUN 2 */
#define BSU_HIST_LEVELS_RESET 0x10000200u  /* WIDTH_LEVEL 512, PILEUP_LEVEL 4096 */

#endif
