/* Software header values for the register file test */
#include <stdio.h>
#include <string.h>

#include "bsu_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { ACCESS_RO, ACCESS_RW, ACCESS_W1C, ACCESS_W1S, ACCESS_CLR };

struct entry {
  char name[32];
  uint32_t offset;
  uint32_t reset;
  int access;
};

#define TABLE_SIZE 64

static struct entry table[TABLE_SIZE];

static int add(int count, const char *name, uint32_t offset, uint32_t reset, int access) {
  if (count < TABLE_SIZE) {
    snprintf(table[count].name, sizeof table[count].name, "%s", name);
    table[count].offset = offset;
    table[count].reset = reset;
    table[count].access = access;
  }
  return count + 1;
}

static int build(uint32_t num_heads, uint32_t max_cols) {
  char name[32];
  uint32_t i;
  int n = 0;

  n = add(n, "REG_ID", BSU_REG_ID, BSU_ID_VALUE, ACCESS_RO);
  n = add(n, "REG_PARAMS", BSU_REG_PARAMS, 0, ACCESS_RO);
  n = add(n, "REG_IRQ_STATUS", BSU_REG_IRQ_STATUS, 0, ACCESS_W1C);
  n = add(n, "REG_IRQ_ENABLE", BSU_REG_IRQ_ENABLE, 0, ACCESS_RW);

  n = add(n, "HEAD_CTRL", BSU_HEAD_CTRL, BSU_CTRL_RESET, ACCESS_RW);
  n = add(n, "HEAD_ARM", BSU_HEAD_ARM, 0, ACCESS_W1S);
  n = add(n, "HEAD_STATUS", BSU_HEAD_STATUS, 0, ACCESS_RO);
  n = add(n, "HEAD_SCHED_WEIGHT", BSU_HEAD_SCHED_WEIGHT, BSU_SCHED_WEIGHT_RESET, ACCESS_RW);
  n = add(n, "HEAD_EGRESS_WEIGHT", BSU_HEAD_EGRESS_WEIGHT, BSU_EGRESS_WEIGHT_RESET, ACCESS_RW);
  n = add(n, "HEAD_POOL_SHARE", BSU_HEAD_POOL_SHARE, BSU_POOL_SHARE_RESET(num_heads), ACCESS_RW);
  n = add(n, "HEAD_DROP_TOTAL", BSU_HEAD_DROP_TOTAL, 0, ACCESS_CLR);
  n = add(n, "HEAD_DISCARDED", BSU_HEAD_DISCARDED, 0, ACCESS_CLR);
  n = add(n, "HEAD_GEOMETRY", BSU_HEAD_GEOMETRY, BSU_GEOMETRY_RESET(max_cols), ACCESS_RW);
  n = add(n, "HEAD_MODE", BSU_HEAD_MODE, BSU_MODE_RESET, ACCESS_RW);
  n = add(n, "HEAD_SATURATION", BSU_HEAD_SATURATION, BSU_SATURATION_RESET, ACCESS_RW);
  n = add(n, "HEAD_T_MIN", BSU_HEAD_T_MIN, BSU_T_MIN_RESET, ACCESS_RW);
  n = add(n, "HEAD_MARGIN", BSU_HEAD_MARGIN, BSU_MARGIN_RESET, ACCESS_RW);
  n = add(n, "HEAD_RANGE_GATE", BSU_HEAD_RANGE_GATE, BSU_RANGE_GATE_RESET, ACCESS_RW);
  n = add(n, "HEAD_W_SHIFT", BSU_HEAD_W_SHIFT, BSU_W_SHIFT_RESET, ACCESS_RW);

  for (i = 0; i < BSU_KERNEL_WORDS; i++) {
    snprintf(name, sizeof name, "HEAD_KERNEL%u", (unsigned)i);
    n = add(n, name, BSU_HEAD_KERNEL(i), 0, ACCESS_RW);
  }
  for (i = 0; i < BSU_WTABLE_WORDS; i++) {
    snprintf(name, sizeof name, "HEAD_WTABLE%u", (unsigned)i);
    n = add(n, name, BSU_HEAD_WTABLE(i), 0, ACCESS_RW);
  }
  for (i = 0; i < BSU_ITABLE_WORDS; i++) {
    snprintf(name, sizeof name, "HEAD_ITABLE%u", (unsigned)i);
    n = add(n, name, BSU_HEAD_ITABLE(i), 0, ACCESS_RW);
  }

  n = add(n, "HEAD_FRAME_COUNT", BSU_HEAD_FRAME_COUNT, 0, ACCESS_RO);
  n = add(n, "HEAD_ST_ECHOES_IN", BSU_HEAD_ST_ECHOES_IN, 0, ACCESS_RO);
  n = add(n, "HEAD_ST_SAT_PIXELS", BSU_HEAD_ST_SAT_PIXELS, 0, ACCESS_RO);
  n = add(n, "HEAD_ST_GHOSTS_FLAGGED", BSU_HEAD_ST_GHOSTS_FLAGGED, 0, ACCESS_RO);
  n = add(n, "HEAD_ST_GHOSTS_REMOVED", BSU_HEAD_ST_GHOSTS_REMOVED, 0, ACCESS_RO);
  n = add(n, "HEAD_ST_ADMITTED", BSU_HEAD_ST_ADMITTED, 0, ACCESS_RO);
  n = add(n, "HEAD_ST_DROP_GHOST", BSU_HEAD_ST_DROP_GHOST, 0, ACCESS_RO);
  n = add(n, "HEAD_ST_DROP_PIXEL", BSU_HEAD_ST_DROP_PIXEL, 0, ACCESS_RO);
  n = add(n, "HEAD_ST_DROP_ABORT", BSU_HEAD_ST_DROP_ABORT, 0, ACCESS_RO);
  n = add(n, "HEAD_ERR_EXTRA_ECHO", BSU_HEAD_ERR_EXTRA_ECHO, 0, ACCESS_CLR);
  n = add(n, "HEAD_ERR_SHORT_LINE", BSU_HEAD_ERR_SHORT_LINE, 0, ACCESS_CLR);
  n = add(n, "HEAD_ERR_LONG_LINE", BSU_HEAD_ERR_LONG_LINE, 0, ACCESS_CLR);
  n = add(n, "HEAD_ERR_TRUNCATED", BSU_HEAD_ERR_TRUNCATED, 0, ACCESS_CLR);
  n = add(n, "HEAD_ERR_LONG_FRAME", BSU_HEAD_ERR_LONG_FRAME, 0, ACCESS_CLR);
  n = add(n, "HEAD_ERR_OVERFLOW", BSU_HEAD_ERR_OVERFLOW, 0, ACCESS_CLR);
  n = add(n, "HEAD_ABORT_DISABLE", BSU_HEAD_ABORT_DISABLE, 0, ACCESS_CLR);
  return n;
}

int hdr_register_count(int num_heads, int max_cols) {
  return build((uint32_t)num_heads, (uint32_t)max_cols);
}

int hdr_lookup(const char *name, int num_heads, int max_cols, int *offset, int *reset,
               int *access) {
  int n = build((uint32_t)num_heads, (uint32_t)max_cols);
  int i;

  for (i = 0; i < n && i < TABLE_SIZE; i++) {
    if (strcmp(table[i].name, name) == 0) {
      *offset = (int)table[i].offset;
      *reset = (int)table[i].reset;
      *access = table[i].access;
      return 1;
    }
  }
  return 0;
}

/* Field and address macros, composed as software would */
unsigned hdr_params(unsigned num_heads, unsigned echoes, unsigned radius, unsigned max_cols) {
  return BSU_FIELD_SET(BSU_PARAMS_NUM_HEADS, num_heads) | BSU_FIELD_SET(BSU_PARAMS_ECHOES, echoes) |
         BSU_FIELD_SET(BSU_PARAMS_KERNEL_RADIUS, radius) |
         BSU_FIELD_SET(BSU_PARAMS_MAX_COLS, max_cols);
}

unsigned hdr_geometry(unsigned rows, unsigned cols) {
  return BSU_FIELD_SET(BSU_GEOMETRY_ROWS, rows) | BSU_FIELD_SET(BSU_GEOMETRY_COLS, cols);
}

unsigned hdr_saturation(unsigned amp_sat, unsigned width_sat) {
  return BSU_FIELD_SET(BSU_SATURATION_AMP_SAT, amp_sat) |
         BSU_FIELD_SET(BSU_SATURATION_WIDTH_SAT, width_sat);
}

unsigned hdr_frame_count(unsigned frames, unsigned aborted, unsigned cause) {
  return BSU_FIELD_SET(BSU_FRAME_COUNT_FRAMES, frames) |
         BSU_FIELD_SET(BSU_FRAME_COUNT_ABORTED, aborted) |
         BSU_FIELD_SET(BSU_FRAME_COUNT_CAUSE, cause);
}

unsigned hdr_irq_head(unsigned head) { return BSU_IRQ_HEAD(head); }

unsigned hdr_irq_bit(unsigned group, unsigned head) {
  switch (group) {
    case 0:
      return BSU_IRQ_FRAME_DONE(head);
    case 1:
      return BSU_IRQ_HEAD_ERROR(head);
    default:
      return BSU_IRQ_EGRESS_DROP(head);
  }
}

unsigned hdr_head_reg(unsigned head, unsigned offset) { return BSU_HEAD_REG(head, offset); }

unsigned hdr_err_count(unsigned cause) { return BSU_HEAD_ERR_COUNT(cause); }

unsigned hdr_coef_address(unsigned table_base, unsigned entry, unsigned *shift) {
  *shift = BSU_COEF_SHIFT(entry);
  return table_base + 4u * BSU_COEF_WORD(entry);
}

unsigned hdr_itable_address(unsigned entry, unsigned *shift) {
  *shift = BSU_ITABLE_SHIFT(entry);
  return BSU_HEAD_ITABLE(BSU_ITABLE_WORD(entry));
}

unsigned hdr_limit(const char *name, unsigned num_heads, unsigned radius) {
  if (strcmp(name, "WEIGHT_MIN") == 0) return BSU_WEIGHT_MIN;
  if (strcmp(name, "WEIGHT_MAX") == 0) return BSU_WEIGHT_MAX;
  if (strcmp(name, "POOL_PAGES") == 0) return BSU_POOL_PAGES(num_heads);
  if (strcmp(name, "COLS_MIN") == 0) return BSU_COLS_MIN;
  if (strcmp(name, "ROWS_MIN") == 0) return BSU_ROWS_MIN(radius);
  if (strcmp(name, "ROWS_MAX") == 0) return BSU_ROWS_MAX;
  if (strcmp(name, "W_SHIFT_MAX") == 0) return BSU_W_SHIFT_MAX;
  if (strcmp(name, "MODE_REMOVE") == 0) return BSU_MODE_REMOVE;
  return 0xFFFFFFFFu;
}

#ifdef __cplusplus
}
#endif
