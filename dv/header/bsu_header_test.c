/* Register header test program, carried out on bsu_top by tb_bsu_header through DPI */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bsu_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Operation kinds, as tb_bsu_header numbers them */
enum {
  OP_END,
  OP_WRITE,
  OP_READ,
  OP_BEAT,
  OP_IDLE,
  OP_WAIT_IRQ,
  OP_SINK,
  OP_BEAT_LATER,
  OP_IRQ_LEVEL,
  OP_RESET
};

/* Ingress beat and egress record layout of the interface specification */
#define BEAT_PIXEL_END 1u
#define BEAT_LINE_END 2u
#define BEAT_FRAME_START 4u
#define BEAT_VALID (1u << 30)
#define RECORD_ECHO_MASK 0x3FFFFFFFull
#define RECORD_GHOST_BIT 30
#define RECORD_CONFIDENCE_SHIFT 31
#define RECORD_HEAD_SHIFT 39
#define RECORD_COL_SHIFT 41
#define RECORD_ROW_SHIFT 51
#define RECORD_INDEX_SHIFT 61
#define RECORD_LAST_BIT 63

#define GLOBAL 4u
#define LARGEST_FRAME_ECHOES (1024u * 1024u * 4u)
#define WORDS 64u
#define HEAD_BLOCKS 15u
#define FRAME_ROWS 8u
#define FRAME_COLS 16u
#define DROP_ROWS 24u
#define RESERVE_RECORDS 256u
#define PAGE_RECORDS 8u
#define NO_LIMIT 0xFFFFFFFFu
#define NO_MARK ((size_t)-1)
#define WEIGHT_WINDOW 64u
#define WEIGHT_LIGHT_LIMIT 16u
#define PIXEL_GAP 12u
#define IRQ_LIMIT 200000u
#define DRAIN_CYCLES 2000u
#define PUBLISH_CYCLES 300u
#define RESET_CYCLES 5u

/* Race sweep: a frame start placed 0 to SWEEP_SPAN - 1 cycles after the
   sweep starts, and a read or a clear SWEEP_LEAD cycles after it */
#define SWEEP_LEAD 24u
#define SWEEP_SPAN 28u
#define SWEEP_SETTLE 60u

/* Truncations in a row, more than an 8-bit counter holds */
#define BURST_FRAMES 300u
#define BURST_GAP 40u

enum { PROBE_READ_STATUS, PROBE_CLEAR_STATUS, PROBE_READ_COUNT, PROBE_CLEAR_COUNT, PROBES };

struct op {
  int kind;
  uint32_t head;
  uint32_t addr;
  uint32_t data;
  uint32_t user;
  uint32_t expect;
  uint32_t mask;
  int err;
  int field_check;
  uint32_t field_mask;
  uint32_t field_shift;
  uint32_t field_value;
  int probe;
  uint32_t delay;
  char what[80];
};

struct field {
  char name[32];
  uint32_t offset;
  uint32_t mask;
  uint32_t shift;
  uint32_t low;
  uint32_t high;
};

struct record {
  uint64_t word;
  uint64_t mask;
};

static struct op *ops;
static size_t op_count;
static size_t op_capacity;
static size_t op_next;
static const struct op *current;

static struct field *fields;
static size_t field_count;
static size_t field_capacity;

static struct record *records[BSU_MAX_HEADS];
static size_t record_count[BSU_MAX_HEADS];
static size_t record_capacity[BSU_MAX_HEADS];
static size_t record_seen[BSU_MAX_HEADS];

static unsigned char *arrivals;
static size_t arrival_count;
static size_t arrival_capacity;
static size_t weight_mark = NO_MARK;

static uint32_t num_heads;
static uint32_t max_cols;
static uint32_t echoes;
static uint32_t radius;

/* What every register should read, global block at index GLOBAL */
static uint32_t model[BSU_MAX_HEADS + 1][WORDS];
static int failures;

static uint32_t samples[PROBES][SWEEP_SPAN];
static int sweep_head = -1;

static void fail(const char *format, ...) {
  va_list args;
  failures++;
  if (failures > 40) return;
  va_start(args, format);
  printf("MISMATCH ");
  vprintf(format, args);
  printf("\n");
  va_end(args);
}

static void *grow(void *items, size_t *capacity, size_t size) {
  void *bigger;
  *capacity = *capacity ? 2 * *capacity : 256;
  bigger = realloc(items, *capacity * size);
  if (!bigger) {
    printf("out of memory\n");
    exit(2);
  }
  return bigger;
}

/* Operation list */
static struct op *add(int kind, const char *what) {
  struct op *op;
  if (op_count == op_capacity) ops = (struct op *)grow(ops, &op_capacity, sizeof *ops);
  op = &ops[op_count++];
  memset(op, 0, sizeof *op);
  op->kind = kind;
  op->err = -1;
  op->probe = -1;
  snprintf(op->what, sizeof op->what, "%s", what);
  return op;
}

static void write_reg(uint32_t addr, uint32_t data, int err, const char *what) {
  struct op *op = add(OP_WRITE, what);
  op->addr = addr;
  op->data = data;
  op->err = err;
}

static void read_reg(uint32_t addr, uint32_t expect, uint32_t mask, int err, const char *what) {
  struct op *op = add(OP_READ, what);
  op->addr = addr;
  op->expect = expect & mask;
  op->mask = mask;
  op->err = err;
}

static void beat(uint32_t head, uint32_t tdata, uint32_t tuser) {
  struct op *op = add(OP_BEAT, "beat");
  op->head = head;
  op->data = tdata;
  op->user = tuser;
}

static void idle(uint32_t cycles) { add(OP_IDLE, "idle")->data = cycles; }

static void wait_irq(const char *what) { add(OP_WAIT_IRQ, what)->data = IRQ_LIMIT; }

static void beat_later(uint32_t head, uint32_t delay, uint32_t tdata, uint32_t tuser) {
  struct op *op = add(OP_BEAT_LATER, "beat placed ahead");
  op->head = head;
  op->addr = delay;
  op->data = tdata;
  op->user = tuser;
}

static void irq_level(uint32_t level, const char *what) {
  struct op *op = add(OP_IRQ_LEVEL, what);
  op->expect = level;
}

static void probe(uint32_t addr, int kind, uint32_t delay, const char *what) {
  struct op *op = add(OP_READ, what);
  op->addr = addr;
  op->err = 0;
  op->probe = kind;
  op->delay = delay;
}

/* Register model */
static uint32_t block_index(uint32_t addr) {
  return addr < BSU_HEAD_BASE(0) ? GLOBAL : addr / BSU_HEAD_BASE(0) - 1u;
}

static uint32_t *slot(uint32_t addr) { return &model[block_index(addr)][(addr & 0xFCu) / 4u]; }

/* A write the block takes, followed by a read of what it must now hold */
static void store(uint32_t addr, uint32_t data, uint32_t holds, const char *what) {
  write_reg(addr, data, 0, what);
  *slot(addr) = holds;
  read_reg(addr, holds, 0xFFFFFFFFu, 0, what);
}

static void check(uint32_t addr, const char *what) { read_reg(addr, *slot(addr), 0xFFFFFFFFu, 0, what); }

/* Writable fields of a head block */
static void add_field(const char *name, uint32_t offset, uint32_t mask, uint32_t shift,
                      uint32_t low, uint32_t high) {
  struct field *field;
  if (field_count == field_capacity)
    fields = (struct field *)grow(fields, &field_capacity, sizeof *fields);
  field = &fields[field_count++];
  snprintf(field->name, sizeof field->name, "%s", name);
  field->offset = offset;
  field->mask = mask;
  field->shift = shift;
  field->low = low;
  field->high = high;
}

#define FIELD(name, offset, field, low, high) \
  add_field(name, offset, field##_MASK, field##_SHIFT, low, high)
#define FULL(field) (field##_MASK >> field##_SHIFT)

static void list_fields(void) {
  char name[32];
  uint32_t entry;

  FIELD("CTRL.ENABLE", BSU_HEAD_CTRL, BSU_CTRL_ENABLE, 0u, 1u);
  FIELD("SCHED_WEIGHT", BSU_HEAD_SCHED_WEIGHT, BSU_SCHED_WEIGHT, BSU_WEIGHT_MIN, BSU_WEIGHT_MAX);
  FIELD("EGRESS_WEIGHT", BSU_HEAD_EGRESS_WEIGHT, BSU_EGRESS_WEIGHT, BSU_WEIGHT_MIN,
        BSU_WEIGHT_MAX);
  FIELD("POOL_SHARE", BSU_HEAD_POOL_SHARE, BSU_POOL_SHARE, 0u, BSU_POOL_PAGES(num_heads));
  FIELD("GEOMETRY.COLS", BSU_HEAD_GEOMETRY, BSU_GEOMETRY_COLS, BSU_COLS_MIN, max_cols);
  FIELD("GEOMETRY.ROWS", BSU_HEAD_GEOMETRY, BSU_GEOMETRY_ROWS, BSU_ROWS_MIN(radius),
        BSU_ROWS_MAX);
  FIELD("MODE", BSU_HEAD_MODE, BSU_MODE, BSU_MODE_OFF, BSU_MODE_REMOVE);
  FIELD("SATURATION.AMP_SAT", BSU_HEAD_SATURATION, BSU_SATURATION_AMP_SAT, 0u,
        FULL(BSU_SATURATION_AMP_SAT));
  FIELD("SATURATION.WIDTH_SAT", BSU_HEAD_SATURATION, BSU_SATURATION_WIDTH_SAT, 0u,
        FULL(BSU_SATURATION_WIDTH_SAT));
  FIELD("T_MIN", BSU_HEAD_T_MIN, BSU_T_MIN, 0u, FULL(BSU_T_MIN));
  FIELD("MARGIN", BSU_HEAD_MARGIN, BSU_MARGIN, 0u, FULL(BSU_MARGIN));
  FIELD("RANGE_GATE", BSU_HEAD_RANGE_GATE, BSU_RANGE_GATE, 0u, FULL(BSU_RANGE_GATE));
  FIELD("W_SHIFT", BSU_HEAD_W_SHIFT, BSU_W_SHIFT, 0u, BSU_W_SHIFT_MAX);

  for (entry = 0; entry < BSU_KERNEL_ENTRIES; entry++) {
    snprintf(name, sizeof name, "KERNEL entry %u", (unsigned)entry);
    add_field(name, BSU_HEAD_KERNEL(BSU_COEF_WORD(entry)), BSU_COEF_MASK << BSU_COEF_SHIFT(entry),
              BSU_COEF_SHIFT(entry), 0u, BSU_COEF_MASK);
  }
  for (entry = 0; entry < BSU_WTABLE_ENTRIES; entry++) {
    snprintf(name, sizeof name, "WTABLE entry %u", (unsigned)entry);
    add_field(name, BSU_HEAD_WTABLE(BSU_COEF_WORD(entry)), BSU_COEF_MASK << BSU_COEF_SHIFT(entry),
              BSU_COEF_SHIFT(entry), 0u, BSU_COEF_MASK);
  }
  for (entry = 0; entry < BSU_ITABLE_ENTRIES; entry++) {
    snprintf(name, sizeof name, "ITABLE entry %u", (unsigned)entry);
    add_field(name, BSU_HEAD_ITABLE(BSU_ITABLE_WORD(entry)),
              BSU_ITABLE_MASK << BSU_ITABLE_SHIFT(entry), BSU_ITABLE_SHIFT(entry), 0u,
              BSU_ITABLE_MASK);
  }
}

static uint32_t fields_at(uint32_t offset) {
  uint32_t mask = 0;
  size_t number;
  for (number = 0; number < field_count; number++)
    if (fields[number].offset == offset) mask |= fields[number].mask;
  return mask;
}

/* Reset values and access types from the header */
struct reg {
  uint32_t offset;
  uint32_t reset;
  int writable;
};

static void set_reg(struct reg *reg, uint32_t offset, uint32_t reset, int writable) {
  reg->offset = offset;
  reg->reset = reset;
  reg->writable = writable;
}

static int head_regs(struct reg *list) {
  static const uint32_t read_only[] = {
      BSU_HEAD_STATUS,          BSU_HEAD_FRAME_COUNT,     BSU_HEAD_ST_ECHOES_IN,
      BSU_HEAD_ST_SAT_PIXELS,   BSU_HEAD_ST_GHOSTS_FLAGGED, BSU_HEAD_ST_GHOSTS_REMOVED,
      BSU_HEAD_ST_ADMITTED,     BSU_HEAD_ST_DROP_GHOST,   BSU_HEAD_ST_DROP_PIXEL,
      BSU_HEAD_ST_DROP_ABORT};
  static const uint32_t counters[] = {BSU_HEAD_DROP_TOTAL,     BSU_HEAD_DISCARDED,
                                      BSU_HEAD_ERR_EXTRA_ECHO, BSU_HEAD_ERR_SHORT_LINE,
                                      BSU_HEAD_ERR_LONG_LINE,  BSU_HEAD_ERR_TRUNCATED,
                                      BSU_HEAD_ERR_LONG_FRAME, BSU_HEAD_ERR_OVERFLOW,
                                      BSU_HEAD_ABORT_DISABLE};
  int n = 0;
  uint32_t i;

  set_reg(&list[n++], BSU_HEAD_CTRL, BSU_CTRL_RESET, 1);
  set_reg(&list[n++], BSU_HEAD_ARM, 0u, 1);
  set_reg(&list[n++], BSU_HEAD_SCHED_WEIGHT, BSU_SCHED_WEIGHT_RESET, 1);
  set_reg(&list[n++], BSU_HEAD_EGRESS_WEIGHT, BSU_EGRESS_WEIGHT_RESET, 1);
  set_reg(&list[n++], BSU_HEAD_POOL_SHARE, BSU_POOL_SHARE_RESET(num_heads), 1);
  set_reg(&list[n++], BSU_HEAD_GEOMETRY, BSU_GEOMETRY_RESET(max_cols), 1);
  set_reg(&list[n++], BSU_HEAD_MODE, BSU_MODE_RESET, 1);
  set_reg(&list[n++], BSU_HEAD_SATURATION, BSU_SATURATION_RESET, 1);
  set_reg(&list[n++], BSU_HEAD_T_MIN, BSU_T_MIN_RESET, 1);
  set_reg(&list[n++], BSU_HEAD_MARGIN, BSU_MARGIN_RESET, 1);
  set_reg(&list[n++], BSU_HEAD_RANGE_GATE, BSU_RANGE_GATE_RESET, 1);
  set_reg(&list[n++], BSU_HEAD_W_SHIFT, BSU_W_SHIFT_RESET, 1);
  for (i = 0; i < BSU_KERNEL_WORDS; i++) set_reg(&list[n++], BSU_HEAD_KERNEL(i), 0u, 1);
  for (i = 0; i < BSU_WTABLE_WORDS; i++) set_reg(&list[n++], BSU_HEAD_WTABLE(i), 0u, 1);
  for (i = 0; i < BSU_ITABLE_WORDS; i++) set_reg(&list[n++], BSU_HEAD_ITABLE(i), 0u, 1);
  for (i = 0; i < sizeof read_only / sizeof read_only[0]; i++)
    set_reg(&list[n++], read_only[i], 0u, 0);
  for (i = 0; i < sizeof counters / sizeof counters[0]; i++)
    set_reg(&list[n++], counters[i], 0u, 1);
  return n;
}

static const struct reg *find_reg(const struct reg *list, int n, uint32_t offset) {
  int i;
  for (i = 0; i < n; i++)
    if (list[i].offset == offset) return &list[i];
  return NULL;
}

static uint32_t irq_bits(void) {
  uint32_t bits = 0;
  uint32_t head;
  for (head = 0; head < num_heads; head++) bits |= BSU_IRQ_HEAD(head);
  return bits;
}

/* Identification, reset values and the address map */
static void check_map(void) {
  struct reg list[WORDS];
  int n = head_regs(list);
  char what[80];
  uint32_t block;
  uint32_t offset;
  uint32_t params = BSU_FIELD_SET(BSU_PARAMS_NUM_HEADS, num_heads) |
                    BSU_FIELD_SET(BSU_PARAMS_ECHOES, echoes) |
                    BSU_FIELD_SET(BSU_PARAMS_KERNEL_RADIUS, radius) |
                    BSU_FIELD_SET(BSU_PARAMS_MAX_COLS, max_cols);

  read_reg(BSU_REG_ID, BSU_ID_VALUE, 0xFFFFFFFFu, 0, "ID");
  read_reg(BSU_REG_PARAMS, params, 0xFFFFFFFFu, 0, "PARAMS against the build");
  model[GLOBAL][BSU_REG_ID / 4u] = BSU_ID_VALUE;
  model[GLOBAL][BSU_REG_PARAMS / 4u] = params;

  for (offset = 0; offset < 4u * WORDS; offset += 4u) {
    int named = offset == BSU_REG_ID || offset == BSU_REG_PARAMS ||
                offset == BSU_REG_IRQ_STATUS || offset == BSU_REG_IRQ_ENABLE;
    snprintf(what, sizeof what, "global offset 0x%03X %s", (unsigned)offset,
             named ? "at reset" : "unmapped");
    read_reg(offset, model[GLOBAL][offset / 4u], 0xFFFFFFFFu, named ? 0 : 1, what);
  }

  for (block = 0; block < BSU_MAX_HEADS; block++) {
    for (offset = 0; offset < 4u * WORDS; offset += 4u) {
      const struct reg *reg = find_reg(list, n, offset);
      int present = block < num_heads && reg != NULL;
      if (present) model[block][offset / 4u] = reg->reset;
      snprintf(what, sizeof what, "head %u offset 0x%02X %s", (unsigned)block, (unsigned)offset,
               present ? "at reset" : "unmapped");
      read_reg(BSU_HEAD_REG(block, offset), present ? reg->reset : 0u, 0xFFFFFFFFu,
               present ? 0 : 1, what);
    }
  }
  for (block = BSU_MAX_HEADS; block < HEAD_BLOCKS; block++) {
    snprintf(what, sizeof what, "block 0x%03X beyond the heads", (unsigned)BSU_HEAD_BASE(block));
    read_reg(BSU_HEAD_BASE(block), 0u, 0xFFFFFFFFu, 1, what);
  }

  /* Read-only registers refuse writes and keep their value */
  write_reg(BSU_REG_ID, 0u, 1, "write to ID");
  write_reg(BSU_REG_PARAMS, ~params, 1, "write to PARAMS");
  check(BSU_REG_ID, "ID after a refused write");
  check(BSU_REG_PARAMS, "PARAMS after a refused write");
  for (block = 0; block < num_heads; block++) {
    int i;
    for (i = 0; i < n; i++) {
      if (list[i].writable) continue;
      snprintf(what, sizeof what, "head %u write to read-only offset 0x%02X", (unsigned)block,
               (unsigned)list[i].offset);
      write_reg(BSU_HEAD_REG(block, list[i].offset), 0xFFFFFFFFu, 1, what);
      check(BSU_HEAD_REG(block, list[i].offset), what);
    }
  }
}

/* Values that set and clear each bit of a field while staying in range */
static int patterns(const struct field *field, uint32_t *values) {
  uint32_t width = 0;
  uint32_t bit;
  uint32_t candidates[3 * 32 + 2];
  int count = 0;
  int n = 0;
  int i;
  int j;

  while (width < 32 && ((field->mask >> field->shift) >> width) != 0) width++;
  candidates[n++] = field->low;
  candidates[n++] = field->high;
  for (bit = 0; bit < width; bit++) {
    candidates[n++] = 1u << bit;
    candidates[n++] = field->high ^ (1u << bit);
    candidates[n++] = field->low | (1u << bit);
  }
  for (i = 0; i < n; i++) {
    int seen = 0;
    if (candidates[i] < field->low || candidates[i] > field->high) continue;
    for (j = 0; j < count; j++) seen |= values[j] == candidates[i];
    if (!seen) values[count++] = candidates[i];
  }
  return count;
}

static void check_fields(uint32_t head) {
  uint32_t values[3 * 32 + 2];
  char what[80];
  size_t number;
  int count;
  int i;

  for (number = 0; number < field_count; number++) {
    const struct field *field = &fields[number];
    uint32_t addr = BSU_HEAD_REG(head, field->offset);
    uint32_t outside = ~fields_at(field->offset);
    count = patterns(field, values);
    for (i = 0; i < count; i++) {
      uint32_t rest = *slot(addr) & ~outside & ~field->mask;
      uint32_t value = rest | ((values[i] << field->shift) & field->mask);
      struct op *read;
      snprintf(what, sizeof what, "head %u %s = 0x%X", (unsigned)head, field->name,
               (unsigned)values[i]);
      /* Every other write also sets the bits outside the fields, which the block ignores */
      store(addr, i % 2 ? value | outside : value, value, what);
      read = &ops[op_count - 1u];
      read->field_check = 1;
      read->field_mask = field->mask;
      read->field_shift = field->shift;
      read->field_value = values[i];
    }
  }

  /* W1S arm, which only a frame start clears */
  read_reg(BSU_HEAD_REG(head, BSU_HEAD_ARM), 0u, BSU_ARM_MASK, 0, "ARM idle");
  write_reg(BSU_HEAD_REG(head, BSU_HEAD_ARM), 0u, 0, "ARM write 0");
  read_reg(BSU_HEAD_REG(head, BSU_HEAD_ARM), 0u, 0xFFFFFFFFu, 0, "ARM after writing 0");
  write_reg(BSU_HEAD_REG(head, BSU_HEAD_ARM), BSU_FIELD_SET(BSU_ARM, 1u), 0, "ARM write 1");
  read_reg(BSU_HEAD_REG(head, BSU_HEAD_ARM), BSU_ARM_MASK, 0xFFFFFFFFu, 0, "ARM pending");
  write_reg(BSU_HEAD_REG(head, BSU_HEAD_ARM), 0u, 0, "ARM write 0 while pending");
  read_reg(BSU_HEAD_REG(head, BSU_HEAD_ARM), BSU_ARM_MASK, 0xFFFFFFFFu, 0, "ARM still pending");
}

/* A write outside a field's range is refused and changes nothing */
static void refuse(uint32_t head, uint32_t offset, uint32_t mask, uint32_t shift, uint32_t value,
                   const char *name) {
  char what[80];
  uint32_t addr = BSU_HEAD_REG(head, offset);
  snprintf(what, sizeof what, "head %u %s = 0x%X out of range", (unsigned)head, name,
           (unsigned)value);
  write_reg(addr, (*slot(addr) & ~mask) | ((value << shift) & mask), 1, what);
  check(addr, what);
}

#define REFUSE(head, offset, field, value) \
  refuse(head, offset, field##_MASK, field##_SHIFT, value, #field)

static void check_ranges(uint32_t head) {
  REFUSE(head, BSU_HEAD_SCHED_WEIGHT, BSU_SCHED_WEIGHT, BSU_WEIGHT_MIN - 1u);
  REFUSE(head, BSU_HEAD_EGRESS_WEIGHT, BSU_EGRESS_WEIGHT, BSU_WEIGHT_MIN - 1u);
  REFUSE(head, BSU_HEAD_POOL_SHARE, BSU_POOL_SHARE, BSU_POOL_PAGES(num_heads) + 1u);
  REFUSE(head, BSU_HEAD_GEOMETRY, BSU_GEOMETRY_COLS, BSU_COLS_MIN - 1u);
  REFUSE(head, BSU_HEAD_GEOMETRY, BSU_GEOMETRY_COLS, max_cols + 1u);
  REFUSE(head, BSU_HEAD_GEOMETRY, BSU_GEOMETRY_ROWS, BSU_ROWS_MIN(radius) - 1u);
  REFUSE(head, BSU_HEAD_GEOMETRY, BSU_GEOMETRY_ROWS, BSU_ROWS_MAX + 1u);
  REFUSE(head, BSU_HEAD_MODE, BSU_MODE, BSU_MODE_REMOVE + 1u);
  REFUSE(head, BSU_HEAD_W_SHIFT, BSU_W_SHIFT, BSU_W_SHIFT_MAX + 1u);
}

/* A different in-range value in every writable register, then all read back */
static uint32_t signature(uint32_t head, const struct field *field) {
  uint32_t span = field->high - field->low + 1u;
  uint32_t hash = (head + 1u) * 2654435761u ^ (field->offset * 40503u + field->shift * 977u);
  hash ^= hash >> 13;
  return field->low + (span ? hash % span : hash);
}

static void check_aliases(void) {
  char what[80];
  uint32_t head;
  size_t number;
  uint32_t enable = 0;

  for (head = 0; head < num_heads; head++) {
    for (number = 0; number < field_count; number++) {
      const struct field *field = &fields[number];
      uint32_t *value = slot(BSU_HEAD_REG(head, field->offset));
      *value = (*value & ~field->mask) | ((signature(head, field) << field->shift) & field->mask);
    }
    for (number = 0; number < field_count; number++) {
      uint32_t addr = BSU_HEAD_REG(head, fields[number].offset);
      snprintf(what, sizeof what, "head %u signature write 0x%02X", (unsigned)head,
               (unsigned)fields[number].offset);
      write_reg(addr, *slot(addr), 0, what);
    }
    enable |= (head % 2 ? BSU_IRQ_FRAME_DONE(head) : BSU_IRQ_EGRESS_DROP(head)) |
              (head % 3 ? BSU_IRQ_HEAD_ERROR(head) : 0u);
  }
  store(BSU_REG_IRQ_ENABLE, enable, enable, "IRQ_ENABLE signature");
  for (head = 0; head < num_heads; head++) {
    for (number = 0; number < field_count; number++) {
      snprintf(what, sizeof what, "head %u signature of %s", (unsigned)head, fields[number].name);
      check(BSU_HEAD_REG(head, fields[number].offset), what);
    }
  }
}

/* Interrupt enable: each head's bits, the rest reads as zero */
static void check_irq_enable(void) {
  char what[80];
  uint32_t head;
  store(BSU_REG_IRQ_ENABLE, 0xFFFFFFFFu, irq_bits(), "IRQ_ENABLE all ones");
  for (head = 0; head < num_heads; head++) {
    snprintf(what, sizeof what, "IRQ_ENABLE head %u frame done", (unsigned)head);
    store(BSU_REG_IRQ_ENABLE, BSU_IRQ_FRAME_DONE(head), BSU_IRQ_FRAME_DONE(head), what);
    snprintf(what, sizeof what, "IRQ_ENABLE head %u head error", (unsigned)head);
    store(BSU_REG_IRQ_ENABLE, BSU_IRQ_HEAD_ERROR(head), BSU_IRQ_HEAD_ERROR(head), what);
    snprintf(what, sizeof what, "IRQ_ENABLE head %u egress drop", (unsigned)head);
    store(BSU_REG_IRQ_ENABLE, BSU_IRQ_EGRESS_DROP(head), BSU_IRQ_EGRESS_DROP(head), what);
  }
  store(BSU_REG_IRQ_ENABLE, 0u, 0u, "IRQ_ENABLE cleared");
  write_reg(BSU_REG_IRQ_STATUS, 0xFFFFFFFFu, 0, "IRQ_STATUS clear all");
  read_reg(BSU_REG_IRQ_STATUS, 0u, 0xFFFFFFFFu, 0, "IRQ_STATUS idle");
}

/* Frames and the records they must give */
static void expect_record(uint32_t head, uint64_t word, uint64_t mask) {
  struct record *record;
  if (record_count[head] == record_capacity[head])
    records[head] = (struct record *)grow(records[head], &record_capacity[head], sizeof *record);
  record = &records[head][record_count[head]++];
  record->word = word;
  record->mask = mask;
}

static uint32_t echo(uint32_t range, uint32_t amp, uint32_t width, uint32_t pileup) {
  return range | amp << 14 | width << 24 | pileup << 29 | BEAT_VALID;
}

/* Echoes of pixel (row, col), repeating every eight rows: aggressors, victims
   left and right of them, weak far returns elsewhere, one empty pixel and one
   two-echo pixel */
static int pixel(uint32_t row, uint32_t col, uint32_t *beats, int *ghost, int *aggressor) {
  int n = 0;
  row %= 8u;
  ghost[0] = ghost[1] = 0;
  *aggressor = (row == 2 && col == 8) || (row == 5 && col == 8) || (row == 4 && col == 12);
  if (row == 2 && col == 8) {
    beats[n++] = echo(1000, 1023, 25, 1);
  } else if (row == 2 && col == 7) {
    ghost[n] = 1;
    beats[n++] = echo(1009, 500, 3, 0);
  } else if (row == 2 && col == 9) {
    beats[n++] = echo(1009, 500, 3, 0);
  } else if (row == 5 && col == 8) {
    beats[n++] = echo(3000, 1023, 25, 1);
  } else if (row == 5 && col == 7) {
    beats[n++] = echo(3001, 500, 3, 0);
  } else if (row == 4 && col == 12) {
    beats[n++] = echo(2000, 900, 25, 0);
  } else if (row == 4 && col == 11) {
    ghost[n] = 1;
    beats[n++] = echo(2009, 500, 3, 0);
  } else if (row == 0 && col == 3) {
    beats[n++] = 0u;
  } else {
    beats[n++] = echo(6000 + 16 * row + col, 40, 4, 0);
    if (row == 6 && col == 2 && echoes > 1) beats[n++] = echo(7000, 60, 4, 0);
  }
  return n;
}

struct frame {
  uint32_t head;
  uint32_t rows;
  uint32_t mode;
  uint32_t room;
  uint32_t number;
  uint32_t aborted;
  uint32_t cause;
  uint32_t valid;
  uint32_t sat_pixels;
  uint32_t flagged;
  uint32_t removed;
  uint32_t admitted;
  uint32_t drop_ghost;
  uint32_t drop_pixel;
  uint32_t drop_abort;
};

static uint32_t frames_of[BSU_MAX_HEADS];
static uint32_t written_of[BSU_MAX_HEADS];

static void start_frame(struct frame *frame, uint32_t head, uint32_t rows, uint32_t mode,
                        uint32_t room) {
  memset(frame, 0, sizeof *frame);
  frame->head = head;
  frame->rows = rows;
  frame->mode = mode;
  frame->room = room;
  frame->number = ++frames_of[head];
}

/* Beats of one pixel, and its records after removal and admission. A pixel is
   admitted whole when it fits the head's room, else without its ghosts when
   those fit, else not at all. */
static uint32_t send_pixel(struct frame *frame, uint32_t row, uint32_t col) {
  uint32_t beats[2];
  int ghost[2];
  int keep[2] = {0, 0};
  int aggressor;
  int n = pixel(row, col, beats, ghost, &aggressor);
  uint32_t sent = 0;
  uint32_t ghosts = 0;
  int last = -1;
  int i;

  for (i = 0; i < n; i++) {
    uint32_t user = i == n - 1 ? BEAT_PIXEL_END : 0u;
    int valid = (beats[i] & BEAT_VALID) != 0;
    if (i == n - 1 && col == FRAME_COLS - 1) user |= BEAT_LINE_END;
    if (i == 0 && row == 0 && col == 0) user |= BEAT_FRAME_START;
    beat(frame->head, beats[i], user);
    frame->valid += (uint32_t)valid;
    if (valid && ghost[i] && frame->mode == BSU_MODE_REMOVE) {
      frame->removed++;
    } else if (valid) {
      keep[i] = 1;
      sent++;
      ghosts += (uint32_t)ghost[i];
    }
  }
  frame->sat_pixels += (uint32_t)aggressor;
  frame->flagged += ghosts;

  if (sent <= frame->room) {
    frame->room -= sent;
  } else if (sent - ghosts <= frame->room) {
    for (i = 0; i < n; i++) keep[i] = keep[i] && !ghost[i];
    frame->room -= sent - ghosts;
    frame->drop_ghost += ghosts;
    sent -= ghosts;
  } else {
    keep[0] = keep[1] = 0;
    frame->drop_pixel += sent;
    sent = 0;
  }
  frame->admitted += sent;
  written_of[frame->head] += sent;

  for (i = 0; i < n; i++)
    if (keep[i]) last = i;
  for (i = 0; i < n; i++) {
    uint64_t word;
    if (!keep[i]) continue;
    word = (beats[i] & RECORD_ECHO_MASK) |
           (uint64_t)(ghost[i] && frame->mode == BSU_MODE_FLAG) << RECORD_GHOST_BIT |
           (uint64_t)frame->head << RECORD_HEAD_SHIFT | (uint64_t)col << RECORD_COL_SHIFT |
           (uint64_t)row << RECORD_ROW_SHIFT | (uint64_t)i << RECORD_INDEX_SHIFT |
           (uint64_t)(i == last) << RECORD_LAST_BIT;
    /* Confidence is left to the model's scenes */
    expect_record(frame->head, word, ~(0xFFull << RECORD_CONFIDENCE_SHIFT));
  }
  return (uint32_t)n;
}

static void send_frame(struct frame *frame, int status_reads) {
  uint32_t head = frame->head;
  uint32_t row;
  uint32_t col;
  char what[80];

  for (row = 0; row < frame->rows; row++) {
    for (col = 0; col < FRAME_COLS; col++) idle(PIXEL_GAP - send_pixel(frame, row, col));
    if (row == 0 && status_reads) {
      snprintf(what, sizeof what, "head %u STATUS in frame", (unsigned)head);
      read_reg(BSU_HEAD_REG(head, BSU_HEAD_STATUS), BSU_STATUS_IN_FRAME_MASK, 0xFFFFFFFFu, 0,
               what);
      snprintf(what, sizeof what, "head %u ARM cleared by the commit", (unsigned)head);
      read_reg(BSU_HEAD_REG(head, BSU_HEAD_ARM), 0u, 0xFFFFFFFFu, 0, what);
    }
  }
}

/* Two heads' frames side by side, pixel by pixel */
static void send_frames_together(struct frame *first, struct frame *second) {
  uint32_t row;
  uint32_t col;
  for (row = 0; row < first->rows; row++) {
    for (col = 0; col < FRAME_COLS; col++) {
      uint32_t beats = send_pixel(first, row, col);
      beats += send_pixel(second, row, col);
      idle(PIXEL_GAP - beats);
    }
  }
}

static void configure(uint32_t head, uint32_t mode, uint32_t rows) {
  char what[80];
  uint32_t base = BSU_HEAD_BASE(head);
  uint32_t word;
  uint32_t entry;

  snprintf(what, sizeof what, "head %u shadow set", (unsigned)head);
  word = BSU_FIELD_SET(BSU_GEOMETRY_ROWS, rows) | BSU_FIELD_SET(BSU_GEOMETRY_COLS, FRAME_COLS);
  store(base + BSU_HEAD_GEOMETRY, word, word, what);
  store(base + BSU_HEAD_MODE, BSU_FIELD_SET(BSU_MODE, mode), BSU_FIELD_SET(BSU_MODE, mode), what);
  word = BSU_FIELD_SET(BSU_SATURATION_AMP_SAT, 800u) | BSU_FIELD_SET(BSU_SATURATION_WIDTH_SAT, 20u);
  store(base + BSU_HEAD_SATURATION, word, word, what);
  store(base + BSU_HEAD_T_MIN, BSU_FIELD_SET(BSU_T_MIN, 0x1000u), BSU_FIELD_SET(BSU_T_MIN, 0x1000u),
        what);
  store(base + BSU_HEAD_MARGIN, BSU_FIELD_SET(BSU_MARGIN, 0x10u), BSU_FIELD_SET(BSU_MARGIN, 0x10u),
        what);
  store(base + BSU_HEAD_RANGE_GATE, BSU_FIELD_SET(BSU_RANGE_GATE, 100u),
        BSU_FIELD_SET(BSU_RANGE_GATE, 100u), what);
  store(base + BSU_HEAD_W_SHIFT, BSU_FIELD_SET(BSU_W_SHIFT, 2u), BSU_FIELD_SET(BSU_W_SHIFT, 2u),
        what);

  /* Kernel entry 12 is the right-hand neighbour (dy 0, dx +1). With it, weight
     entry 2 (a range step of 8 to 11 at shift 2) and intensity entry 25 as the
     only non-zero entries, a misplaced entry moves or loses the ghosts. */
  for (word = 0; word < BSU_KERNEL_WORDS; word++) store(base + BSU_HEAD_KERNEL(word), 0u, 0u, what);
  for (word = 0; word < BSU_WTABLE_WORDS; word++) store(base + BSU_HEAD_WTABLE(word), 0u, 0u, what);
  for (word = 0; word < BSU_ITABLE_WORDS; word++) store(base + BSU_HEAD_ITABLE(word), 0u, 0u, what);
  entry = 12u;
  word = BSU_COEF_MASK << BSU_COEF_SHIFT(entry);
  store(base + BSU_HEAD_KERNEL(BSU_COEF_WORD(entry)), word, word, what);
  entry = 2u;
  word = BSU_COEF_MASK << BSU_COEF_SHIFT(entry);
  store(base + BSU_HEAD_WTABLE(BSU_COEF_WORD(entry)), word, word, what);
  entry = 25u;
  word = BSU_ITABLE_MASK << BSU_ITABLE_SHIFT(entry);
  store(base + BSU_HEAD_ITABLE(BSU_ITABLE_WORD(entry)), word, word, what);

  write_reg(base + BSU_HEAD_ARM, BSU_FIELD_SET(BSU_ARM, 1u), 0, "ARM");
  read_reg(base + BSU_HEAD_ARM, BSU_ARM_MASK, 0xFFFFFFFFu, 0, "ARM pending");
  store(base + BSU_HEAD_CTRL, BSU_FIELD_SET(BSU_CTRL_ENABLE, 1u), BSU_CTRL_ENABLE_MASK,
        "CTRL enabled");
}

static void check_stats(const struct frame *frame, uint32_t irq) {
  char what[80];
  uint32_t head = frame->head;
  uint32_t base = BSU_HEAD_BASE(head);

  snprintf(what, sizeof what, "head %u frame %u published", (unsigned)head,
           (unsigned)frame->number);
  if (irq) {
    store(BSU_REG_IRQ_ENABLE, BSU_IRQ_FRAME_DONE(head), BSU_IRQ_FRAME_DONE(head), what);
    wait_irq(what);
    read_reg(BSU_REG_IRQ_STATUS, irq, 0xFFFFFFFFu, 0, what);
    write_reg(BSU_REG_IRQ_STATUS, irq, 0, what);
    read_reg(BSU_REG_IRQ_STATUS, 0u, 0xFFFFFFFFu, 0, what);
  }
  read_reg(base + BSU_HEAD_FRAME_COUNT,
           BSU_FIELD_SET(BSU_FRAME_COUNT_FRAMES, frame->number) |
               BSU_FIELD_SET(BSU_FRAME_COUNT_ABORTED, frame->aborted) |
               BSU_FIELD_SET(BSU_FRAME_COUNT_CAUSE, frame->cause),
           0xFFFFFFFFu, 0, what);
  read_reg(base + BSU_HEAD_ST_ECHOES_IN, frame->valid, BSU_STAT_MASK, 0, "ST_ECHOES_IN");
  read_reg(base + BSU_HEAD_ST_SAT_PIXELS, frame->sat_pixels, BSU_STAT_MASK, 0, "ST_SAT_PIXELS");
  read_reg(base + BSU_HEAD_ST_GHOSTS_FLAGGED, frame->flagged, BSU_STAT_MASK, 0,
           "ST_GHOSTS_FLAGGED");
  read_reg(base + BSU_HEAD_ST_GHOSTS_REMOVED, frame->removed, BSU_STAT_MASK, 0,
           "ST_GHOSTS_REMOVED");
  read_reg(base + BSU_HEAD_ST_ADMITTED, frame->admitted, BSU_STAT_MASK, 0, "ST_ADMITTED");
  read_reg(base + BSU_HEAD_ST_DROP_GHOST, frame->drop_ghost, BSU_STAT_MASK, 0, "ST_DROP_GHOST");
  read_reg(base + BSU_HEAD_ST_DROP_PIXEL, frame->drop_pixel, BSU_STAT_MASK, 0, "ST_DROP_PIXEL");
  read_reg(base + BSU_HEAD_ST_DROP_ABORT, frame->drop_abort, BSU_STAT_MASK, 0, "ST_DROP_ABORT");
}

static void check_counter(uint32_t head, uint32_t offset, uint32_t mask, uint32_t value,
                          const char *what) {
  uint32_t addr = BSU_HEAD_REG(head, offset);
  read_reg(addr, value, 0xFFFFFFFFu, 0, what);
  write_reg(addr, mask, 0, what);
  read_reg(addr, 0u, 0xFFFFFFFFu, 0, what);
}

static void sink(int ready, int mark) {
  struct op *op = add(OP_SINK, ready ? "egress ready" : "egress held off");
  op->data = (uint32_t)ready;
  op->user = (uint32_t)mark;
}

/* Commit, both modes, error counters and an aborted frame on one head */
static void run_frames(uint32_t head) {
  uint32_t base = BSU_HEAD_BASE(head);
  uint32_t i;
  struct frame frame;
  char what[80];

  store(base + BSU_HEAD_CTRL, 0u, 0u, "CTRL disabled");

  /* Beats while disabled are discarded and counted */
  for (i = 0; i < 3; i++) beat(head, echo(500 + i, 100, 4, 0), BEAT_PIXEL_END | BEAT_FRAME_START);
  idle(8);
  snprintf(what, sizeof what, "head %u DISCARDED", (unsigned)head);
  check_counter(head, BSU_HEAD_DISCARDED, 0u, 3u, what);

  /* Flag mode */
  configure(head, BSU_MODE_FLAG, FRAME_ROWS);
  start_frame(&frame, head, FRAME_ROWS, BSU_MODE_FLAG, NO_LIMIT);
  send_frame(&frame, 1);
  check_stats(&frame, BSU_IRQ_FRAME_DONE(head));
  read_reg(base + BSU_HEAD_STATUS, 0u, 0xFFFFFFFFu, 0, "STATUS after the frame");

  /* Remove mode, committed at the next frame start */
  store(base + BSU_HEAD_MODE, BSU_FIELD_SET(BSU_MODE, BSU_MODE_REMOVE),
        BSU_FIELD_SET(BSU_MODE, BSU_MODE_REMOVE), "MODE remove");
  write_reg(base + BSU_HEAD_ARM, BSU_FIELD_SET(BSU_ARM, 1u), 0, "ARM");
  idle(20);
  start_frame(&frame, head, FRAME_ROWS, BSU_MODE_REMOVE, NO_LIMIT);
  send_frame(&frame, 1);
  check_stats(&frame, BSU_IRQ_FRAME_DONE(head));

  /* A beat after the complete frame is a long-frame error */
  beat(head, 0u, BEAT_PIXEL_END);
  idle(8);
  snprintf(what, sizeof what, "head %u long frame", (unsigned)head);
  read_reg(base + BSU_HEAD_STATUS, BSU_STATUS_DISCARDING_MASK, 0xFFFFFFFFu, 0, what);
  read_reg(BSU_REG_IRQ_STATUS, BSU_IRQ_HEAD_ERROR(head), 0xFFFFFFFFu, 0, what);
  write_reg(BSU_REG_IRQ_STATUS, BSU_IRQ_HEAD_ERROR(head), 0, what);
  check_counter(head, BSU_HEAD_ERR_LONG_FRAME, BSU_ERR_COUNT_MASK, 1u, what);

  /* A short line in row 0 aborts the next frame after one pixel */
  start_frame(&frame, head, 1u, BSU_MODE_REMOVE, NO_LIMIT);
  beat(head, echo(4000, 50, 4, 0), BEAT_PIXEL_END | BEAT_FRAME_START);
  idle(PIXEL_GAP);
  beat(head, 0u, BEAT_PIXEL_END | BEAT_LINE_END);
  frame.aborted = 1;
  frame.cause = BSU_CAUSE_SHORT_LINE;
  frame.valid = 1;
  frame.drop_abort = 1;
  check_stats(&frame, BSU_IRQ_FRAME_DONE(head) | BSU_IRQ_HEAD_ERROR(head));
  snprintf(what, sizeof what, "head %u short line", (unsigned)head);
  read_reg(base + BSU_HEAD_STATUS, BSU_STATUS_DISCARDING_MASK, 0xFFFFFFFFu, 0, what);
  check_counter(head, BSU_HEAD_ERR_COUNT(BSU_CAUSE_SHORT_LINE), BSU_ERR_COUNT_MASK, 1u, what);
  for (i = BSU_CAUSE_EXTRA_ECHO; i <= BSU_CAUSE_DISABLE; i++) {
    snprintf(what, sizeof what, "head %u error counter of cause %u", (unsigned)head, (unsigned)i);
    read_reg(BSU_HEAD_REG(head, BSU_HEAD_ERR_COUNT(i)), 0u, 0xFFFFFFFFu, 0, what);
  }
  read_reg(base + BSU_HEAD_DROP_TOTAL, 0u, 0xFFFFFFFFu, 0, "DROP_TOTAL");
  read_reg(base + BSU_HEAD_DISCARDED, 0u, 0xFFFFFFFFu, 0, "DISCARDED after the frames");
}

/* With the egress held off and no pool pages, the head fills its reserve and
   the rest of the frame is dropped, ghost-only pixels as ghost drops */
static void run_drops(uint32_t head) {
  struct frame frame;
  uint32_t base = BSU_HEAD_BASE(head);
  uint32_t drop_bit = BSU_IRQ_EGRESS_DROP(head);
  uint32_t dropped;
  char what[80];

  store(base + BSU_HEAD_POOL_SHARE, BSU_FIELD_SET(BSU_POOL_SHARE, 0u), 0u, "POOL_SHARE 0");
  configure(head, BSU_MODE_FLAG, DROP_ROWS);
  store(BSU_REG_IRQ_ENABLE, 0u, 0u, "IRQ_ENABLE cleared before the drops");
  sink(0, 0);
  /* The head still holds its tail page from the earlier frames, and the
     slots already used there are not free */
  start_frame(&frame, head, DROP_ROWS, BSU_MODE_FLAG,
              RESERVE_RECORDS - written_of[head] % PAGE_RECORDS);
  send_frame(&frame, 0);

  snprintf(what, sizeof what, "head %u egress drop", (unsigned)head);
  irq_level(0u, what);
  /* Frame done may already be set, so it stays masked here */
  store(BSU_REG_IRQ_ENABLE, ~(drop_bit | BSU_IRQ_FRAME_DONE(head)),
        irq_bits() & ~(drop_bit | BSU_IRQ_FRAME_DONE(head)), what);
  irq_level(0u, what);
  store(BSU_REG_IRQ_ENABLE, drop_bit, drop_bit, what);
  irq_level(1u, what);
  store(BSU_REG_IRQ_ENABLE, 0u, 0u, what);

  check_stats(&frame, BSU_IRQ_FRAME_DONE(head) | drop_bit);
  dropped = frame.drop_ghost + frame.drop_pixel;
  if (frame.drop_ghost == 0 || frame.drop_pixel == 0) fail("the drop frame drops no ghost or no pixel");
  check_counter(head, BSU_HEAD_DROP_TOTAL, 0u, dropped, "DROP_TOTAL after the drops");
  sink(1, 0);
  idle(DRAIN_CYCLES);
}

/* One frame start, then ENABLE cleared: the frame publishes with cause 7
   and no head error */
static void disable_abort(uint32_t head) {
  uint32_t ctrl = BSU_HEAD_REG(head, BSU_HEAD_CTRL);
  store(ctrl, BSU_FIELD_SET(BSU_CTRL_ENABLE, 1u), BSU_CTRL_ENABLE_MASK, "CTRL enabled");
  beat(head, 0u, BEAT_PIXEL_END | BEAT_FRAME_START);
  idle(20);
  store(ctrl, 0u, 0u, "CTRL disabled in the frame");
  idle(PUBLISH_CYCLES);
  frames_of[head]++;
}

/* Each cause on its own bit: masked causes stay in the status, irq_o follows
   the enabled bits and a W1C of one bit leaves the others */
static void check_irq_causes(uint32_t head) {
  uint32_t base = BSU_HEAD_BASE(head);
  uint32_t done = BSU_IRQ_FRAME_DONE(head);
  uint32_t error = BSU_IRQ_HEAD_ERROR(head);
  uint32_t others = irq_bits() & ~done & ~error;
  uint32_t frame_count;
  char what[80];

  snprintf(what, sizeof what, "head %u interrupt causes", (unsigned)head);
  store(BSU_REG_IRQ_ENABLE, 0u, 0u, what);
  write_reg(BSU_REG_IRQ_STATUS, 0xFFFFFFFFu, 0, what);
  read_reg(BSU_REG_IRQ_STATUS, 0u, 0xFFFFFFFFu, 0, what);
  irq_level(0u, what);

  snprintf(what, sizeof what, "head %u frame done alone", (unsigned)head);
  disable_abort(head);
  read_reg(BSU_REG_IRQ_STATUS, done, 0xFFFFFFFFu, 0, what);
  irq_level(0u, what);
  store(BSU_REG_IRQ_ENABLE, others | error, others | error, what);
  irq_level(0u, what);
  store(BSU_REG_IRQ_ENABLE, done, done, what);
  irq_level(1u, what);
  write_reg(BSU_REG_IRQ_STATUS, done, 0, what);
  read_reg(BSU_REG_IRQ_STATUS, 0u, 0xFFFFFFFFu, 0, what);
  irq_level(0u, what);

  /* A frame start truncated by the next one, which is then disabled */
  snprintf(what, sizeof what, "head %u head error and frame done", (unsigned)head);
  store(BSU_REG_IRQ_ENABLE, 0u, 0u, what);
  store(BSU_HEAD_REG(head, BSU_HEAD_CTRL), BSU_FIELD_SET(BSU_CTRL_ENABLE, 1u),
        BSU_CTRL_ENABLE_MASK, what);
  beat(head, 0u, BEAT_PIXEL_END | BEAT_FRAME_START);
  idle(20);
  frames_of[head]++;
  disable_abort(head);
  read_reg(BSU_REG_IRQ_STATUS, done | error, 0xFFFFFFFFu, 0, what);
  irq_level(0u, what);
  store(BSU_REG_IRQ_ENABLE, error, error, what);
  irq_level(1u, what);
  write_reg(BSU_REG_IRQ_STATUS, error, 0, what);
  read_reg(BSU_REG_IRQ_STATUS, done, 0xFFFFFFFFu, 0, what);
  irq_level(0u, what);
  store(BSU_REG_IRQ_ENABLE, done | error, done | error, what);
  irq_level(1u, what);
  write_reg(BSU_REG_IRQ_STATUS, done, 0, what);
  read_reg(BSU_REG_IRQ_STATUS, 0u, 0xFFFFFFFFu, 0, what);
  irq_level(0u, what);
  store(BSU_REG_IRQ_ENABLE, 0u, 0u, what);

  frame_count = BSU_FIELD_SET(BSU_FRAME_COUNT_FRAMES, frames_of[head]) |
                BSU_FIELD_SET(BSU_FRAME_COUNT_ABORTED, 1u) |
                BSU_FIELD_SET(BSU_FRAME_COUNT_CAUSE, BSU_CAUSE_DISABLE);
  read_reg(base + BSU_HEAD_FRAME_COUNT, frame_count, 0xFFFFFFFFu, 0, what);
  check_counter(head, BSU_HEAD_ERR_TRUNCATED, 0u, 1u, what);
  check_counter(head, BSU_HEAD_ABORT_DISABLE, 0u, 2u, what);
}

/* A read, a W1C and a clearing write swept across the cycle in which a
   truncation sets the head-error bit and its counter. The event's latency
   is not specified, but for every placement exactly one of these must be
   seen: the read returning the new value, or the event surviving the clear
   of the same placement. */
static void check_races(uint32_t head) {
  uint32_t count = BSU_HEAD_REG(head, BSU_HEAD_ERR_TRUNCATED);
  uint32_t error = BSU_IRQ_HEAD_ERROR(head);
  uint32_t start = BEAT_PIXEL_END | BEAT_FRAME_START;
  uint32_t delay;
  int kind;
  char what[80];

  sweep_head = (int)head;
  store(BSU_REG_IRQ_ENABLE, 0u, 0u, "race sweep");
  store(BSU_HEAD_REG(head, BSU_HEAD_CTRL), BSU_FIELD_SET(BSU_CTRL_ENABLE, 1u),
        BSU_CTRL_ENABLE_MASK, "race sweep");
  beat(head, 0u, start);
  idle(SWEEP_SETTLE);
  for (delay = 0; delay < SWEEP_SPAN; delay++) {
    for (kind = 0; kind < PROBES; kind++) {
      snprintf(what, sizeof what, "head %u race probe %d at %u", (unsigned)head, kind,
               (unsigned)delay);
      write_reg(BSU_REG_IRQ_STATUS, 0xFFFFFFFFu, 0, what);
      write_reg(count, 0u, 0, what);
      idle(SWEEP_SETTLE);
      beat_later(head, delay, 0u, start);
      idle(SWEEP_LEAD);
      if (kind == PROBE_READ_STATUS) probe(BSU_REG_IRQ_STATUS, kind, delay, what);
      if (kind == PROBE_CLEAR_STATUS) write_reg(BSU_REG_IRQ_STATUS, error, 0, what);
      if (kind == PROBE_READ_COUNT) probe(count, kind, delay, what);
      if (kind == PROBE_CLEAR_COUNT) write_reg(count, 0u, 0, what);
      idle(SWEEP_SETTLE);
      if (kind == PROBE_CLEAR_STATUS) probe(BSU_REG_IRQ_STATUS, kind, delay, what);
      if (kind == PROBE_CLEAR_COUNT) probe(count, kind, delay, what);
      frames_of[head]++;
    }
  }

  /* Software takes the field mask as the counter's saturation value */
  write_reg(count, 0u, 0, "truncation burst");
  for (delay = 0; delay < BURST_FRAMES; delay++) {
    beat(head, 0u, start);
    idle(BURST_GAP);
  }
  frames_of[head] += BURST_FRAMES;
  read_reg(count, BURST_FRAMES < BSU_ERR_COUNT_MASK ? BURST_FRAMES : BSU_ERR_COUNT_MASK,
           0xFFFFFFFFu, 0, "ERR_TRUNCATED after the burst");

  /* The frame-start beat of disable_abort truncates the last burst frame */
  frames_of[head]++;
  disable_abort(head);
  write_reg(BSU_REG_IRQ_STATUS, 0xFFFFFFFFu, 0, "race sweep done");
  for (kind = (int)BSU_CAUSE_EXTRA_ECHO; kind <= (int)BSU_CAUSE_DISABLE; kind++)
    write_reg(BSU_HEAD_REG(head, BSU_HEAD_ERR_COUNT(kind)), 0u, 0, "race sweep done");
}

static void judge_races(void) {
  uint32_t error;
  uint32_t delay;
  int reads_old = 0;
  int reads_new = 0;

  if (sweep_head < 0) return;
  error = BSU_IRQ_HEAD_ERROR(sweep_head);
  for (delay = 0; delay < SWEEP_SPAN; delay++) {
    uint32_t status_read = (samples[PROBE_READ_STATUS][delay] & error) != 0;
    uint32_t status_kept = (samples[PROBE_CLEAR_STATUS][delay] & error) != 0;
    uint32_t count_read = samples[PROBE_READ_COUNT][delay];
    uint32_t count_kept = samples[PROBE_CLEAR_COUNT][delay];
    if (status_read + status_kept != 1)
      fail("race sweep %u: head-error bit read %u, kept after W1C %u", (unsigned)delay,
           (unsigned)status_read, (unsigned)status_kept);
    if (count_read > 1 || count_kept > 1 || count_read + count_kept != 1)
      fail("race sweep %u: ERR_TRUNCATED read %u, after a clearing write %u", (unsigned)delay,
           (unsigned)count_read, (unsigned)count_kept);
    reads_new += (int)status_read;
    reads_old += (int)!status_read;
  }
  if (reads_new == 0 || reads_old == 0)
    fail("race sweep never met the event (%d placements before it, %d after)", reads_new,
         reads_old);

  /* The beat of placement d is taken in cycle d + 1 of the sweep and its
     event cycle is two cycles later. The read acts in cycle SWEEP_LEAD + 1,
     so it sees the events of placements below SWEEP_LEAD - 2. */
  if (reads_new != (int)SWEEP_LEAD - 2)
    fail("race sweep: %d placements set the bit before the read, the event cycle gives %u",
         reads_new, (unsigned)(SWEEP_LEAD - 2u));
  printf("header test: race sweep, %d of %u placements set the bit before the read\n",
         reads_new, (unsigned)SWEEP_SPAN);
}

/* irq_o high going into a reset, then every register at its reset value */
static void check_reset(void) {
  uint32_t head;
  disable_abort(0);
  store(BSU_REG_IRQ_ENABLE, BSU_IRQ_FRAME_DONE(0), BSU_IRQ_FRAME_DONE(0), "IRQ_ENABLE before reset");
  irq_level(1u, "irq_o before reset");
  add(OP_RESET, "reset")->data = RESET_CYCLES;
  irq_level(0u, "irq_o after reset");
  memset(model, 0, sizeof model);
  for (head = 0; head < BSU_MAX_HEADS; head++) frames_of[head] = written_of[head] = 0;
  check_map();
}

/* Egress weights 15 and 1: once the held-off egress opens, head 1 may take
   only a few of the first records. Scheduler weights are set the other way,
   so swapped offsets turn the result round. */
static void run_weights(void) {
  struct frame first;
  struct frame second;
  uint32_t head;

  for (head = 0; head < 2; head++) {
    uint32_t base = BSU_HEAD_BASE(head);
    uint32_t heavy = BSU_FIELD_SET(BSU_EGRESS_WEIGHT, BSU_WEIGHT_MAX);
    uint32_t light = BSU_FIELD_SET(BSU_EGRESS_WEIGHT, BSU_WEIGHT_MIN);
    store(base + BSU_HEAD_EGRESS_WEIGHT, head ? light : heavy, head ? light : heavy,
          "EGRESS_WEIGHT");
    heavy = BSU_FIELD_SET(BSU_SCHED_WEIGHT, BSU_WEIGHT_MAX);
    light = BSU_FIELD_SET(BSU_SCHED_WEIGHT, BSU_WEIGHT_MIN);
    store(base + BSU_HEAD_SCHED_WEIGHT, head ? heavy : light, head ? heavy : light,
          "SCHED_WEIGHT");
    configure(head, BSU_MODE_FLAG, FRAME_ROWS);
  }
  sink(0, 0);
  start_frame(&first, 0, FRAME_ROWS, BSU_MODE_FLAG, NO_LIMIT);
  start_frame(&second, 1, FRAME_ROWS, BSU_MODE_FLAG, NO_LIMIT);
  send_frames_together(&first, &second);

  store(BSU_REG_IRQ_ENABLE, BSU_IRQ_FRAME_DONE(1), BSU_IRQ_FRAME_DONE(1), "IRQ_ENABLE head 1");
  wait_irq("both frames published");
  idle(200);
  read_reg(BSU_REG_IRQ_STATUS, BSU_IRQ_FRAME_DONE(0) | BSU_IRQ_FRAME_DONE(1), 0xFFFFFFFFu, 0,
           "both frames published");
  write_reg(BSU_REG_IRQ_STATUS, BSU_IRQ_FRAME_DONE(0) | BSU_IRQ_FRAME_DONE(1), 0,
            "both frames published");
  check_stats(&first, 0u);
  check_stats(&second, 0u);
  sink(1, 1);
  idle(DRAIN_CYCLES);
}

static void build_program(void) {
  uint32_t head;

  list_fields();
  check_map();
  check_irq_enable();
  for (head = 0; head < num_heads; head++) {
    check_fields(head);
    check_ranges(head);
  }
  check_aliases();
  /* The largest frame must fit the statistics, which do not saturate */
  if ((BSU_STAT_MASK & (BSU_STAT_MASK + 1u)) != 0u || BSU_STAT_MASK < LARGEST_FRAME_ECHOES)
    fail("BSU_STAT_MASK 0x%X cannot count the echoes of the largest frame",
         (unsigned)BSU_STAT_MASK);
  for (head = 0; head < num_heads; head++) {
    run_frames(head);
    check_irq_causes(head);
  }
  check_races(num_heads - 1u);
  for (head = 0; head < num_heads; head++) run_drops(head);
  if (num_heads > 1) run_weights();
  for (head = 0; head < num_heads; head++)
    store(BSU_HEAD_REG(head, BSU_HEAD_CTRL), 0u, 0u, "CTRL disabled");
  store(BSU_REG_IRQ_ENABLE, 0u, 0u, "IRQ_ENABLE cleared");
  check_reset();
  add(OP_END, "end");
}

/* Entry points for the testbench */
int hdr_test_start(int heads, int cols, int echo_count, int window_radius) {
  num_heads = (uint32_t)heads;
  max_cols = (uint32_t)cols;
  echoes = (uint32_t)echo_count;
  radius = (uint32_t)window_radius;
  if (num_heads < 1u || num_heads > BSU_MAX_HEADS) {
    printf("MISMATCH the header allows %u heads, the build has %u\n", (unsigned)BSU_MAX_HEADS,
           (unsigned)num_heads);
    failures++;
    num_heads = 1u;
  }
  build_program();
  printf("header test: %u heads, MAX_COLS %u, ECHOES %u, R %u, %u operations\n",
         (unsigned)num_heads, (unsigned)max_cols, (unsigned)echoes, (unsigned)radius,
         (unsigned)op_count);
  return (int)op_count;
}

int hdr_test_next(int *head, unsigned *addr, unsigned *data, unsigned *user) {
  current = &ops[op_next < op_count ? op_next++ : op_count - 1u];
  *head = (int)current->head;
  *addr = current->addr;
  *data = current->data;
  *user = current->user;
  return current->kind;
}

void hdr_test_result(unsigned rdata, int err) {
  if (current->kind == OP_WAIT_IRQ) {
    if (err) fail("%s: no interrupt within %u cycles", current->what, (unsigned)IRQ_LIMIT);
    return;
  }
  if (current->kind == OP_BEAT) {
    if (err) fail("head %u beat 0x%08X not taken", (unsigned)current->head, current->data);
    return;
  }
  if (current->kind == OP_SINK) {
    if (current->user) weight_mark = arrival_count;
    return;
  }
  if (current->kind == OP_IRQ_LEVEL) {
    if (rdata != current->expect)
      fail("%s: irq_o is %u, expected %u", current->what, (unsigned)rdata,
           (unsigned)current->expect);
    return;
  }
  if (current->probe >= 0) samples[current->probe][current->delay] = rdata;
  if (current->err >= 0 && err != current->err)
    fail("%s at 0x%03X: pslverr %d, expected %d", current->what, current->addr, err,
         current->err);
  if (current->kind == OP_READ && (rdata & current->mask) != current->expect)
    fail("%s at 0x%03X: read 0x%08X, expected 0x%08X", current->what, current->addr,
         rdata & current->mask, current->expect);
  if (current->field_check && ((rdata & current->field_mask) >> current->field_shift) !=
                                  current->field_value)
    fail("%s at 0x%03X: the field reads back as 0x%X", current->what, current->addr,
         (rdata & current->field_mask) >> current->field_shift);
}

void hdr_test_record(unsigned long long tdata) {
  uint32_t head = (uint32_t)(tdata >> RECORD_HEAD_SHIFT) & 3u;
  const struct record *want;
  char what[80];

  if (arrival_count == arrival_capacity)
    arrivals = (unsigned char *)grow(arrivals, &arrival_capacity, sizeof *arrivals);
  arrivals[arrival_count++] = (unsigned char)head;

  if (head >= num_heads || record_seen[head] >= record_count[head]) {
    fail("record of head %u beyond those expected: 0x%016llX", (unsigned)head, tdata);
    return;
  }
  want = &records[head][record_seen[head]];
  snprintf(what, sizeof what, "head %u record %u", (unsigned)head, (unsigned)record_seen[head]);
  record_seen[head]++;
  if ((tdata & want->mask) != want->word)
    fail("%s: 0x%016llX, expected 0x%016llX (confidence aside)", what,
         (unsigned long long)(tdata & want->mask), (unsigned long long)want->word);
}

int hdr_test_finish(void) {
  uint32_t head;
  size_t number;

  if (num_heads > 1u) {
    uint32_t light = 0;
    if (weight_mark == NO_MARK || arrival_count < weight_mark + WEIGHT_WINDOW) {
      fail("fewer than %u records arrived after the egress opened", (unsigned)WEIGHT_WINDOW);
    } else {
      for (number = weight_mark; number < weight_mark + WEIGHT_WINDOW; number++)
        light += arrivals[number] == 1u;
      printf("header test: head 1 sent %u of the first %u records at egress weights 15 and 1\n",
             (unsigned)light, (unsigned)WEIGHT_WINDOW);
      if (light > WEIGHT_LIGHT_LIMIT)
        fail("head 1 sent %u of the first %u records at egress weights 15 and 1",
             (unsigned)light, (unsigned)WEIGHT_WINDOW);
    }
  }
  for (head = 0; head < num_heads; head++)
    if (record_seen[head] != record_count[head])
      fail("head %u: %lu records arrived, expected %lu", (unsigned)head,
           (unsigned long)record_seen[head], (unsigned long)record_count[head]);
  judge_races();
  if (op_next < op_count)
    fail("program stopped at operation %lu of %lu", (unsigned long)op_next,
         (unsigned long)op_count);
  printf("header test: %u operations, %d mismatches\n", (unsigned)op_count, failures);
  return failures;
}

#ifdef __cplusplus
}
#endif
