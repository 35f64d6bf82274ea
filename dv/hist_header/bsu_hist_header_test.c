/* Histogram engine register header test, carried out on bsu_hist_top by tb_bsu_hist_header through DPI */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bsu_hist_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Operation kinds, as tb_bsu_hist_header numbers them */
enum {
  OP_END,
  OP_WRITE,
  OP_READ,
  OP_POLL,
  OP_BEAT,
  OP_IDLE,
  OP_SINK,
  OP_IRQ_LEVEL,
  OP_RESET,
  OP_WAIT_READY
};

/* Photon beat and echo beat of the interface specification */
#define BEAT_LANE_SHIFT 14
#define BEAT_HIT (1u << 19)
#define SHOT_END 1u
#define GROUP_END 2u
#define LINE_END 4u
#define FRAME_START 8u
#define ECHO_PILEUP (1u << 29)
#define ECHO_VALID (1u << 30)
#define ECHO_PIXEL_END 1u

#define GLOBAL BSU_HIST_MAX_HEADS
#define WORDS 64u
#define HEAD_BLOCKS 15u
#define ALL_STROBES 0xFu
#define RESET_CYCLES 5u
#define READY_SLACK 8u
#define EVENT_CYCLES 8u
#define DRAIN_CYCLES 200u
#define SHOT_LIMIT 255u
#define OVERFLOW_GROUPS 100u
#define BAD_LANE 31u

/* Error counts per cause, all different so that swapped counters show */
static const uint32_t error_rounds[8] = {0u, 2u, 3u, 4u, 5u, 6u, 1u, 7u};

struct op {
  int kind;
  uint32_t head;
  uint32_t addr;
  uint32_t data;
  uint32_t user;
  uint32_t expect;
  uint32_t mask;
  int err;
  int mark;
  char what[96];
};

struct field {
  char name[40];
  uint32_t offset;
  uint32_t mask;
  uint32_t shift;
  uint32_t low;
  uint32_t high;
  uint32_t step;
};

struct reg {
  uint32_t offset;
  uint32_t reset;
  int writable;
};

/* Output beats seen per head: pixel ends, valid echoes, piled-up echoes */
struct tally {
  uint32_t pixels;
  uint32_t echoes;
  uint32_t pileup;
};

static struct op *ops;
static size_t op_count;
static size_t op_capacity;
static size_t op_next;
static const struct op *current;

static struct field *fields;
static size_t field_count;
static size_t field_capacity;

static uint32_t num_heads;
static uint32_t group;
static uint32_t bins;
static uint32_t echoes;
static uint32_t max_cols;
static uint32_t max_bin_shift;

/* What every register should read, global block at index GLOBAL */
static uint32_t model[BSU_HIST_MAX_HEADS + 1][WORDS];
static uint32_t frames[BSU_HIST_MAX_HEADS];
static int failures;

static struct tally seen[BSU_HIST_MAX_HEADS];
static struct tally start[BSU_HIST_MAX_HEADS];
static struct tally wanted[BSU_HIST_MAX_HEADS];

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
  op->mark = -1;
  snprintf(op->what, sizeof op->what, "%s", what);
  return op;
}

static void write_strobes(uint32_t addr, uint32_t data, uint32_t strobes, int err,
                          const char *what) {
  struct op *op = add(OP_WRITE, what);
  op->addr = addr;
  op->data = data;
  op->user = strobes;
  op->err = err;
}

static void write_reg(uint32_t addr, uint32_t data, int err, const char *what) {
  write_strobes(addr, data, ALL_STROBES, err, what);
}

static void read_reg(uint32_t addr, uint32_t expect, uint32_t mask, int err, const char *what) {
  struct op *op = add(OP_READ, what);
  op->addr = addr;
  op->expect = expect & mask;
  op->mask = mask;
  op->err = err;
}

static void poll(uint32_t addr, uint32_t expect, uint32_t mask, const char *what) {
  struct op *op = add(OP_POLL, what);
  op->addr = addr;
  op->data = expect & mask;
  op->user = mask;
  op->expect = expect & mask;
  op->mask = mask;
  op->err = 0;
}

static void beat(uint32_t head, uint32_t tdata, uint32_t tuser) {
  struct op *op = add(OP_BEAT, "beat");
  op->head = head;
  op->data = tdata;
  op->user = tuser;
}

static uint32_t hit(uint32_t lane, uint32_t timestamp) {
  return BEAT_HIT | lane << BEAT_LANE_SHIFT | timestamp;
}

static void idle(uint32_t cycles) { add(OP_IDLE, "idle")->data = cycles; }

static void sink(uint32_t head, uint32_t ready) {
  struct op *op = add(OP_SINK, "sink");
  op->head = head;
  op->data = ready;
}

static void irq_level(uint32_t level, const char *what) {
  struct op *op = add(OP_IRQ_LEVEL, what);
  op->expect = level;
}

/* Output beats of one head are counted from a start mark to an end mark */
static void mark(uint32_t head, int end) {
  struct op *op = add(OP_IDLE, end ? "output of the statistics frame" : "mark");
  op->head = head;
  op->mark = end;
}

/* Register model */
static uint32_t block_index(uint32_t addr) {
  return addr < BSU_HIST_HEAD_BASE(0) ? GLOBAL : addr / BSU_HIST_HEAD_BASE(0) - 1u;
}

static uint32_t *slot(uint32_t addr) { return &model[block_index(addr)][(addr & 0xFCu) / 4u]; }

/* A write the block takes, followed by a read of what it must now hold */
static void store(uint32_t addr, uint32_t data, uint32_t holds, const char *what) {
  write_reg(addr, data, 0, what);
  *slot(addr) = holds;
  read_reg(addr, holds, 0xFFFFFFFFu, 0, what);
}

static void check(uint32_t addr, const char *what) {
  read_reg(addr, *slot(addr), 0xFFFFFFFFu, 0, what);
}

static uint32_t irq_bits(void) {
  uint32_t bits = 0;
  uint32_t head;
  for (head = 0; head < num_heads; head++) bits |= BSU_HIST_IRQ_HEAD(head);
  return bits;
}

/* Writable fields of a head block */
static void add_field(const char *name, uint32_t offset, uint32_t mask, uint32_t shift,
                      uint32_t low, uint32_t high, uint32_t step) {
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
  field->step = step;
}

#define FIELD(name, offset, field, low, high) \
  add_field(name, offset, field##_MASK, field##_SHIFT, low, high, 1u)
#define FULL(field) (field##_MASK >> field##_SHIFT)

static void list_fields(void) {
  FIELD("CTRL.ENABLE", BSU_HIST_HEAD_CTRL, BSU_HIST_CTRL_ENABLE, 0u, 1u);
  add_field("GEOMETRY.COLS", BSU_HIST_HEAD_GEOMETRY, BSU_HIST_GEOMETRY_COLS_MASK,
            BSU_HIST_GEOMETRY_COLS_SHIFT, BSU_HIST_COLS_MIN(group), max_cols, group);
  FIELD("GEOMETRY.ROWS", BSU_HIST_HEAD_GEOMETRY, BSU_HIST_GEOMETRY_ROWS, BSU_HIST_ROWS_MIN,
        BSU_HIST_ROWS_MAX);
  FIELD("BINNING.BIN_SHIFT", BSU_HIST_HEAD_BINNING, BSU_HIST_BINNING_BIN_SHIFT, 0u,
        max_bin_shift);
  FIELD("BINNING.WINDOW", BSU_HIST_HEAD_BINNING, BSU_HIST_BINNING_WINDOW, BSU_HIST_WINDOW_MIN,
        BSU_HIST_WINDOW_MAX);
  FIELD("BINNING.AMBIENT_LOG2", BSU_HIST_HEAD_BINNING, BSU_HIST_BINNING_AMBIENT_LOG2,
        BSU_HIST_AMBIENT_LOG2_MIN, BSU_HIST_AMBIENT_LOG2_MAX);
  FIELD("T_MIN", BSU_HIST_HEAD_T_MIN, BSU_HIST_T_MIN, 0u, FULL(BSU_HIST_T_MIN));
  FIELD("COUNTS.COUNT_MIN", BSU_HIST_HEAD_COUNTS, BSU_HIST_COUNTS_COUNT_MIN,
        BSU_HIST_COUNT_MIN_MIN, FULL(BSU_HIST_COUNTS_COUNT_MIN));
  FIELD("COUNTS.SURVIVAL_MIN", BSU_HIST_HEAD_COUNTS, BSU_HIST_COUNTS_SURVIVAL_MIN, 0u,
        FULL(BSU_HIST_COUNTS_SURVIVAL_MIN));
  FIELD("COUNTS.MIN_RUN", BSU_HIST_HEAD_COUNTS, BSU_HIST_COUNTS_MIN_RUN, BSU_HIST_MIN_RUN_MIN,
        FULL(BSU_HIST_COUNTS_MIN_RUN));
  FIELD("LEVELS.WIDTH_LEVEL", BSU_HIST_HEAD_LEVELS, BSU_HIST_LEVELS_WIDTH_LEVEL, 0u,
        FULL(BSU_HIST_LEVELS_WIDTH_LEVEL));
  FIELD("LEVELS.PILEUP_LEVEL", BSU_HIST_HEAD_LEVELS, BSU_HIST_LEVELS_PILEUP_LEVEL, 0u,
        FULL(BSU_HIST_LEVELS_PILEUP_LEVEL));
  FIELD("OUTPUT.AMP_SHIFT", BSU_HIST_HEAD_OUTPUT, BSU_HIST_OUTPUT_AMP_SHIFT, 0u,
        FULL(BSU_HIST_OUTPUT_AMP_SHIFT));
  FIELD("OUTPUT.ECHO_LIMIT", BSU_HIST_HEAD_OUTPUT, BSU_HIST_OUTPUT_ECHO_LIMIT,
        BSU_HIST_ECHO_LIMIT_MIN, echoes);
  FIELD("OUTPUT.PIXEL_GAP", BSU_HIST_HEAD_OUTPUT, BSU_HIST_OUTPUT_PIXEL_GAP, 0u,
        FULL(BSU_HIST_OUTPUT_PIXEL_GAP));
}

static uint32_t fields_at(uint32_t offset) {
  uint32_t mask = 0;
  size_t number;
  for (number = 0; number < field_count; number++)
    if (fields[number].offset == offset) mask |= fields[number].mask;
  return mask;
}

static int in_range(const struct field *field, uint32_t value) {
  return value >= field->low && value <= field->high && value % field->step == 0u;
}

/* Reset values and access types from the header */
static int head_regs(struct reg *list) {
  static const uint32_t read_only[] = {
      BSU_HIST_HEAD_STATUS,          BSU_HIST_HEAD_FRAME_COUNT,    BSU_HIST_HEAD_ST_HITS,
      BSU_HIST_HEAD_ST_OUT_OF_RANGE, BSU_HIST_HEAD_ST_DOUBLE_HITS, BSU_HIST_HEAD_ST_BAD_LANES,
      BSU_HIST_HEAD_ST_GROUPS,       BSU_HIST_HEAD_ST_PIXELS,      BSU_HIST_HEAD_ST_ECHOES,
      BSU_HIST_HEAD_ST_EVICTED,      BSU_HIST_HEAD_ST_PILEUP};
  static const uint32_t counters[] = {
      BSU_HIST_HEAD_ERR_SHORT_LINE, BSU_HIST_HEAD_ERR_LONG_LINE, BSU_HIST_HEAD_ERR_TRUNCATED,
      BSU_HIST_HEAD_ERR_LONG_FRAME, BSU_HIST_HEAD_ERR_SHOTS,     BSU_HIST_HEAD_ERR_OVERFLOW,
      BSU_HIST_HEAD_ABORT_DISABLE};
  int n = 0;
  uint32_t i;

  list[n++] = (struct reg){BSU_HIST_HEAD_CTRL, BSU_HIST_CTRL_RESET, 1};
  list[n++] = (struct reg){BSU_HIST_HEAD_ARM, 0u, 1};
  list[n++] = (struct reg){BSU_HIST_HEAD_GEOMETRY, BSU_HIST_GEOMETRY_RESET(max_cols), 1};
  list[n++] = (struct reg){BSU_HIST_HEAD_BINNING, BSU_HIST_BINNING_RESET, 1};
  list[n++] = (struct reg){BSU_HIST_HEAD_T_MIN, BSU_HIST_T_MIN_RESET, 1};
  list[n++] = (struct reg){BSU_HIST_HEAD_COUNTS, BSU_HIST_COUNTS_RESET, 1};
  list[n++] = (struct reg){BSU_HIST_HEAD_LEVELS, BSU_HIST_LEVELS_RESET, 1};
  list[n++] = (struct reg){BSU_HIST_HEAD_OUTPUT, BSU_HIST_OUTPUT_RESET(echoes), 1};
  for (i = 0; i < sizeof read_only / sizeof read_only[0]; i++)
    list[n++] = (struct reg){read_only[i], 0u, 0};
  for (i = 0; i < sizeof counters / sizeof counters[0]; i++)
    list[n++] = (struct reg){counters[i], 0u, 1};
  return n;
}

static const struct reg *find_reg(const struct reg *list, int n, uint32_t offset) {
  int i;
  for (i = 0; i < n; i++)
    if (list[i].offset == offset) return &list[i];
  return NULL;
}

static uint32_t params_value(void) {
  return BSU_HIST_FIELD_SET(BSU_HIST_PARAMS_NUM_HEADS, num_heads) |
         BSU_HIST_FIELD_SET(BSU_HIST_PARAMS_ECHOES, echoes) |
         BSU_HIST_FIELD_SET(BSU_HIST_PARAMS_GROUP, group) |
         BSU_HIST_FIELD_SET(BSU_HIST_PARAMS_MAX_COLS, max_cols) |
         BSU_HIST_FIELD_SET(BSU_HIST_PARAMS_BINS, bins / BSU_HIST_PARAMS_BINS_UNIT);
}

/* Reset, an access in the first cycle the block takes one, then every
   register at its reset value and every hole of the map refused */
static void reset_and_map(uint32_t first_addr, uint32_t first_value, const char *first_what) {
  struct reg list[WORDS];
  int n = head_regs(list);
  char what[96];
  uint32_t block;
  uint32_t offset;
  struct op *op;
  uint32_t params = params_value();

  add(OP_RESET, "reset")->data = RESET_CYCLES;
  read_reg(first_addr, first_value, 0xFFFFFFFFu, 0, first_what);
  irq_level(0u, "irq_o after reset");
  op = add(OP_WAIT_READY, "s_axis_tready_o after reset");
  op->data = bins + READY_SLACK;
  op->err = 0;

  memset(model, 0, sizeof model);
  memset(frames, 0, sizeof frames);
  model[GLOBAL][BSU_HIST_REG_ID / 4u] = BSU_HIST_ID_VALUE;
  model[GLOBAL][BSU_HIST_REG_PARAMS / 4u] = params;
  read_reg(BSU_HIST_REG_ID, BSU_HIST_ID_VALUE, 0xFFFFFFFFu, 0, "ID");
  read_reg(BSU_HIST_REG_PARAMS, params, 0xFFFFFFFFu, 0, "PARAMS against the build");

  for (offset = 0; offset < 4u * WORDS; offset += 4u) {
    int named = offset == BSU_HIST_REG_ID || offset == BSU_HIST_REG_PARAMS ||
                offset == BSU_HIST_REG_IRQ_STATUS || offset == BSU_HIST_REG_IRQ_ENABLE;
    snprintf(what, sizeof what, "global offset 0x%03X %s", (unsigned)offset,
             named ? "at reset" : "unmapped");
    read_reg(offset, model[GLOBAL][offset / 4u], 0xFFFFFFFFu, named ? 0 : 1, what);
  }

  for (block = 0; block < BSU_HIST_MAX_HEADS; block++) {
    for (offset = 0; offset < 4u * WORDS; offset += 4u) {
      const struct reg *reg = find_reg(list, n, offset);
      int present = block < num_heads && reg != NULL;
      uint32_t value = present ? reg->reset : 0u;
      model[block][offset / 4u] = value;
      snprintf(what, sizeof what, "head %u offset 0x%02X %s", (unsigned)block, (unsigned)offset,
               present ? "at reset" : "unmapped");
      read_reg(BSU_HIST_HEAD_REG(block, offset), value, 0xFFFFFFFFu, present ? 0 : 1, what);
    }
  }
  for (block = BSU_HIST_MAX_HEADS; block < HEAD_BLOCKS; block++) {
    snprintf(what, sizeof what, "block 0x%03X beyond the heads",
             (unsigned)BSU_HIST_HEAD_BASE(block));
    read_reg(BSU_HIST_HEAD_BASE(block), 0u, 0xFFFFFFFFu, 1, what);
    write_reg(BSU_HIST_HEAD_BASE(block), 0xFFFFFFFFu, 1, what);
  }
}

/* Writes that must be refused: read-only registers, unmapped words and
   missing strobes */
static void check_refusals(void) {
  struct reg list[WORDS];
  int n = head_regs(list);
  char what[96];
  uint32_t head;
  uint32_t strobes;
  int i;

  write_reg(BSU_HIST_REG_ID, 0u, 1, "write to ID");
  write_reg(BSU_HIST_REG_PARAMS, ~params_value(), 1, "write to PARAMS");
  write_reg(BSU_HIST_REG_IRQ_ENABLE + 4u, 0xFFFFFFFFu, 1, "write past IRQ_ENABLE");
  check(BSU_HIST_REG_ID, "ID after a refused write");
  check(BSU_HIST_REG_PARAMS, "PARAMS after a refused write");
  for (strobes = 0; strobes < ALL_STROBES; strobes++) {
    snprintf(what, sizeof what, "IRQ_ENABLE with strobes 0x%X", (unsigned)strobes);
    write_strobes(BSU_HIST_REG_IRQ_ENABLE, 0xFFFFFFFFu, strobes, 1, what);
    check(BSU_HIST_REG_IRQ_ENABLE, what);
  }

  for (head = 0; head < num_heads; head++) {
    for (i = 0; i < n; i++) {
      uint32_t addr = BSU_HIST_HEAD_REG(head, list[i].offset);
      if (list[i].writable) {
        /* A missing strobe refuses even a write of the value already held */
        snprintf(what, sizeof what, "head %u offset 0x%02X without strobe 3", (unsigned)head,
                 (unsigned)list[i].offset);
        write_strobes(addr, *slot(addr), 0x7u, 1, what);
        snprintf(what, sizeof what, "head %u offset 0x%02X without strobe 0", (unsigned)head,
                 (unsigned)list[i].offset);
        write_strobes(addr, ~*slot(addr), 0xEu, 1, what);
      } else {
        snprintf(what, sizeof what, "head %u write to read-only offset 0x%02X", (unsigned)head,
                 (unsigned)list[i].offset);
        write_reg(addr, 0xFFFFFFFFu, 1, what);
      }
      check(addr, what);
    }
    snprintf(what, sizeof what, "head %u write to an unmapped offset", (unsigned)head);
    write_reg(BSU_HIST_HEAD_REG(head, BSU_HIST_HEAD_STATUS + 4u), 0xFFFFFFFFu, 1, what);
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
    int seen_before = 0;
    if (!in_range(field, candidates[i])) continue;
    for (j = 0; j < count; j++) seen_before |= values[j] == candidates[i];
    if (!seen_before) values[count++] = candidates[i];
  }
  return count;
}

static void check_fields(uint32_t head) {
  uint32_t values[3 * 32 + 2];
  char what[96];
  size_t number;
  int count;
  int i;

  for (number = 0; number < field_count; number++) {
    const struct field *field = &fields[number];
    uint32_t addr = BSU_HIST_HEAD_REG(head, field->offset);
    uint32_t outside = ~fields_at(field->offset);
    count = patterns(field, values);
    for (i = 0; i < count; i++) {
      uint32_t rest = *slot(addr) & ~outside & ~field->mask;
      uint32_t value = rest | ((values[i] << field->shift) & field->mask);
      snprintf(what, sizeof what, "head %u %s = 0x%X", (unsigned)head, field->name,
               (unsigned)values[i]);
      /* Every other write also sets the bits outside the fields, which the block ignores */
      store(addr, i % 2 ? value | outside : value, value, what);
    }
  }
  store(BSU_HIST_HEAD_REG(head, BSU_HIST_HEAD_CTRL), 0u, 0u, "CTRL disabled again");
}

/* A write with one field outside its range is refused and changes nothing */
static void refuse(uint32_t head, const char *name, uint32_t value) {
  char what[96];
  size_t number;
  for (number = 0; number < field_count; number++) {
    const struct field *field = &fields[number];
    uint32_t addr;
    if (strcmp(field->name, name) != 0) continue;
    if (value > (field->mask >> field->shift) || in_range(field, value)) {
      fail("range check of %s with 0x%X cannot be written", name, (unsigned)value);
      return;
    }
    addr = BSU_HIST_HEAD_REG(head, field->offset);
    snprintf(what, sizeof what, "head %u %s = 0x%X out of range", (unsigned)head, name,
             (unsigned)value);
    write_reg(addr, (*slot(addr) & ~field->mask) | (value << field->shift), 1, what);
    check(addr, what);
    return;
  }
  fail("no field %s", name);
}

static void check_ranges(uint32_t head) {
  refuse(head, "GEOMETRY.COLS", 0u);
  refuse(head, "GEOMETRY.COLS", group - 1u);
  refuse(head, "GEOMETRY.COLS", group + 1u);
  refuse(head, "GEOMETRY.COLS", max_cols - group / 2u);
  refuse(head, "GEOMETRY.COLS", max_cols + group);
  refuse(head, "GEOMETRY.ROWS", BSU_HIST_ROWS_MIN - 1u);
  refuse(head, "GEOMETRY.ROWS", BSU_HIST_ROWS_MAX + 1u);
  refuse(head, "GEOMETRY.ROWS", FULL(BSU_HIST_GEOMETRY_ROWS));
  if (max_bin_shift < FULL(BSU_HIST_BINNING_BIN_SHIFT))
    refuse(head, "BINNING.BIN_SHIFT", max_bin_shift + 1u);
  refuse(head, "BINNING.WINDOW", BSU_HIST_WINDOW_MIN - 1u);
  refuse(head, "BINNING.WINDOW", BSU_HIST_WINDOW_MAX + 1u);
  refuse(head, "BINNING.AMBIENT_LOG2", BSU_HIST_AMBIENT_LOG2_MIN - 1u);
  refuse(head, "BINNING.AMBIENT_LOG2", BSU_HIST_AMBIENT_LOG2_MAX + 1u);
  refuse(head, "COUNTS.COUNT_MIN", BSU_HIST_COUNT_MIN_MIN - 1u);
  refuse(head, "COUNTS.MIN_RUN", BSU_HIST_MIN_RUN_MIN - 1u);
  refuse(head, "OUTPUT.ECHO_LIMIT", BSU_HIST_ECHO_LIMIT_MIN - 1u);
  if (echoes < FULL(BSU_HIST_OUTPUT_ECHO_LIMIT)) refuse(head, "OUTPUT.ECHO_LIMIT", echoes + 1u);
}

/* A different in-range value in every writable register, then all read back */
static uint32_t signature(uint32_t head, const struct field *field) {
  uint32_t span = (field->high - field->low) / field->step + 1u;
  uint32_t hash = (head + 1u) * 2654435761u ^ (field->offset * 40503u + field->shift * 977u);
  hash ^= hash >> 13;
  return field->low + field->step * (hash % span);
}

static void check_aliases(void) {
  char what[96];
  uint32_t head;
  size_t number;

  for (head = 0; head < num_heads; head++) {
    for (number = 0; number < field_count; number++) {
      const struct field *field = &fields[number];
      uint32_t *value = slot(BSU_HIST_HEAD_REG(head, field->offset));
      if (field->offset == BSU_HIST_HEAD_CTRL) continue;
      *value = (*value & ~field->mask) | ((signature(head, field) << field->shift) & field->mask);
    }
    for (number = 0; number < field_count; number++) {
      uint32_t addr = BSU_HIST_HEAD_REG(head, fields[number].offset);
      snprintf(what, sizeof what, "head %u signature write 0x%02X", (unsigned)head,
               (unsigned)fields[number].offset);
      write_reg(addr, *slot(addr), 0, what);
    }
  }
  for (head = 0; head < num_heads; head++) {
    for (number = 0; number < field_count; number++) {
      snprintf(what, sizeof what, "head %u signature of %s", (unsigned)head, fields[number].name);
      check(BSU_HIST_HEAD_REG(head, fields[number].offset), what);
    }
  }
}

/* Interrupt enable: each head's bits, the rest reads as zero; ARM sets only */
static void check_irq_enable_and_arm(void) {
  char what[96];
  uint32_t head;
  store(BSU_HIST_REG_IRQ_ENABLE, 0xFFFFFFFFu, irq_bits(), "IRQ_ENABLE all ones");
  irq_level(0u, "irq_o with every enable and no status");
  for (head = 0; head < num_heads; head++) {
    snprintf(what, sizeof what, "IRQ_ENABLE head %u frame done", (unsigned)head);
    store(BSU_HIST_REG_IRQ_ENABLE, BSU_HIST_IRQ_FRAME_DONE(head), BSU_HIST_IRQ_FRAME_DONE(head),
          what);
    snprintf(what, sizeof what, "IRQ_ENABLE head %u head error", (unsigned)head);
    store(BSU_HIST_REG_IRQ_ENABLE, BSU_HIST_IRQ_HEAD_ERROR(head), BSU_HIST_IRQ_HEAD_ERROR(head),
          what);
  }
  store(BSU_HIST_REG_IRQ_ENABLE, 0u, 0u, "IRQ_ENABLE cleared");
  write_reg(BSU_HIST_REG_IRQ_STATUS, 0xFFFFFFFFu, 0, "IRQ_STATUS clear all");
  read_reg(BSU_HIST_REG_IRQ_STATUS, 0u, 0xFFFFFFFFu, 0, "IRQ_STATUS idle");

  for (head = 0; head < num_heads; head++) {
    uint32_t arm = BSU_HIST_HEAD_REG(head, BSU_HIST_HEAD_ARM);
    write_reg(arm, 0u, 0, "ARM write 0");
    read_reg(arm, 0u, 0xFFFFFFFFu, 0, "ARM after writing 0");
    write_reg(arm, ~BSU_HIST_ARM_MASK, 0, "ARM write of other bits");
    read_reg(arm, 0u, 0xFFFFFFFFu, 0, "ARM after writing other bits");
    write_reg(arm, BSU_HIST_FIELD_SET(BSU_HIST_ARM, 1u), 0, "ARM write 1");
    read_reg(arm, BSU_HIST_ARM_MASK, 0xFFFFFFFFu, 0, "ARM pending");
    write_reg(arm, 0u, 0, "ARM write 0 while pending");
    read_reg(arm, BSU_HIST_ARM_MASK, 0xFFFFFFFFu, 0, "ARM still pending");
    *slot(arm) = BSU_HIST_ARM_MASK;
  }
}

/* Frames */
static uint32_t head_reg(uint32_t head, uint32_t offset) { return BSU_HIST_HEAD_REG(head, offset); }

static uint32_t status(uint32_t in_frame, uint32_t discarding, uint32_t cause) {
  return BSU_HIST_FIELD_SET(BSU_HIST_STATUS_IN_FRAME, in_frame) |
         BSU_HIST_FIELD_SET(BSU_HIST_STATUS_DISCARDING, discarding) |
         BSU_HIST_FIELD_SET(BSU_HIST_STATUS_CAUSE, cause);
}

static uint32_t frame_count(uint32_t head, uint32_t cause) {
  return BSU_HIST_FIELD_SET(BSU_HIST_FRAME_COUNT_FRAMES, frames[head]) |
         BSU_HIST_FIELD_SET(BSU_HIST_FRAME_COUNT_ABORTED, cause != BSU_HIST_CAUSE_NONE) |
         BSU_HIST_FIELD_SET(BSU_HIST_FRAME_COUNT_CAUSE, cause);
}

/* One more frame published, waited for through FRAME_COUNT, then checked whole */
static void published(uint32_t head, uint32_t cause, const char *what) {
  frames[head]++;
  poll(head_reg(head, BSU_HIST_HEAD_FRAME_COUNT), frames[head], BSU_HIST_FRAME_COUNT_FRAMES_MASK,
       what);
  read_reg(head_reg(head, BSU_HIST_HEAD_FRAME_COUNT), frame_count(head, cause), 0xFFFFFFFFu, 0,
           what);
}

static void expect_irq_status(uint32_t bits, const char *what) {
  read_reg(BSU_HIST_REG_IRQ_STATUS, bits, 0xFFFFFFFFu, 0, what);
  write_reg(BSU_HIST_REG_IRQ_STATUS, bits, 0, what);
  read_reg(BSU_HIST_REG_IRQ_STATUS, 0u, 0xFFFFFFFFu, 0, what);
}

/* Shadow set of the frames: two groups a row, two rows, one echo a pixel */
static void configure(uint32_t head, uint32_t rows) {
  char what[96];
  uint32_t geometry = BSU_HIST_FIELD_SET(BSU_HIST_GEOMETRY_COLS, 2u * group) |
                      BSU_HIST_FIELD_SET(BSU_HIST_GEOMETRY_ROWS, rows);
  uint32_t output = BSU_HIST_FIELD_SET(BSU_HIST_OUTPUT_AMP_SHIFT, 4u) |
                    BSU_HIST_FIELD_SET(BSU_HIST_OUTPUT_ECHO_LIMIT, 1u);
  snprintf(what, sizeof what, "head %u shadow set", (unsigned)head);
  store(head_reg(head, BSU_HIST_HEAD_GEOMETRY), geometry, geometry, what);
  store(head_reg(head, BSU_HIST_HEAD_BINNING), BSU_HIST_BINNING_RESET, BSU_HIST_BINNING_RESET,
        what);
  store(head_reg(head, BSU_HIST_HEAD_T_MIN), BSU_HIST_T_MIN_RESET, BSU_HIST_T_MIN_RESET, what);
  store(head_reg(head, BSU_HIST_HEAD_COUNTS), BSU_HIST_COUNTS_RESET, BSU_HIST_COUNTS_RESET, what);
  store(head_reg(head, BSU_HIST_HEAD_LEVELS), BSU_HIST_LEVELS_RESET, BSU_HIST_LEVELS_RESET, what);
  store(head_reg(head, BSU_HIST_HEAD_OUTPUT), output, output, what);
  write_reg(head_reg(head, BSU_HIST_HEAD_ARM), BSU_HIST_ARM_MASK, 0, what);
  read_reg(head_reg(head, BSU_HIST_HEAD_ARM), BSU_HIST_ARM_MASK, 0xFFFFFFFFu, 0, what);
}

static void enable(uint32_t head, uint32_t on) {
  store(head_reg(head, BSU_HIST_HEAD_CTRL), BSU_HIST_FIELD_SET(BSU_HIST_CTRL_ENABLE, on),
        BSU_HIST_FIELD_SET(BSU_HIST_CTRL_ENABLE, on), on ? "CTRL enabled" : "CTRL disabled");
}

/* The rest of a frame after its frame-start beat, every group empty */
static void plain_groups(uint32_t head) {
  beat(head, 0u, GROUP_END);
  beat(head, 0u, GROUP_END | LINE_END);
  beat(head, 0u, GROUP_END);
  beat(head, 0u, GROUP_END | LINE_END);
}

static void plain_frame(uint32_t head) {
  beat(head, 0u, FRAME_START | SHOT_END);
  plain_groups(head);
}

/* A frame whose statistics are all different. Eight shots in group 0 at the
   default detection settings with ECHO_LIMIT 1 and no ambient:
   lane 0, a hit in bin 100 in every shot, and lane 3 the same in bin 150,
   each give one piled-up echo (the survivors run out behind the bin);
   lane 1, hits in bins 100, 101, 200 and 201 in two shots each, gives two
   candidates (windows 98 to 100 and 198 to 200), the stronger second one
   replaces the first, so one is evicted;
   lane 2 sends an out-of-range hit in shots 1 to 7 and a second hit in
   shots 1 to 5, and lane 31 a hit in shots 1 to 6, a bad lane below 32 lanes.
   The other three groups are empty. */
static void stats_frame(uint32_t head) {
  static const uint32_t lane1_bins[8] = {100u, 100u, 101u, 101u, 200u, 200u, 201u, 201u};
  char what[96];
  uint32_t shot;

  snprintf(what, sizeof what, "head %u statistics frame", (unsigned)head);
  for (shot = 1; shot <= 8u; shot++) {
    beat(head, hit(0u, 100u), shot == 1u ? FRAME_START : 0u);
    beat(head, hit(1u, lane1_bins[shot - 1u]), 0u);
    beat(head, hit(3u, 150u), 0u);
    if (shot <= 7u) beat(head, hit(2u, bins + 3u), 0u);
    if (shot <= 5u) beat(head, hit(2u, 40u), 0u);
    if (group < 32u && shot <= 6u) beat(head, hit(BAD_LANE, 60u), 0u);
    beat(head, 0u, shot == 8u ? GROUP_END : SHOT_END);
    if (shot == 1u) {
      idle(EVENT_CYCLES);
      read_reg(head_reg(head, BSU_HIST_HEAD_STATUS), status(1u, 0u, BSU_HIST_CAUSE_NONE),
               0xFFFFFFFFu, 0, "STATUS in frame");
      read_reg(head_reg(head, BSU_HIST_HEAD_ARM), 0u, 0xFFFFFFFFu, 0, "ARM cleared by the commit");
    }
  }
  beat(head, 0u, GROUP_END | LINE_END);
  beat(head, 0u, GROUP_END);
  beat(head, 0u, GROUP_END | LINE_END);
  published(head, BSU_HIST_CAUSE_NONE, what);

  read_reg(head_reg(head, BSU_HIST_HEAD_ST_HITS), 24u, 0xFFFFFFFFu, 0, "ST_HITS");
  read_reg(head_reg(head, BSU_HIST_HEAD_ST_OUT_OF_RANGE), 7u, 0xFFFFFFFFu, 0, "ST_OUT_OF_RANGE");
  read_reg(head_reg(head, BSU_HIST_HEAD_ST_DOUBLE_HITS), 5u, 0xFFFFFFFFu, 0, "ST_DOUBLE_HITS");
  read_reg(head_reg(head, BSU_HIST_HEAD_ST_BAD_LANES), group < 32u ? 6u : 0u, 0xFFFFFFFFu, 0,
           "ST_BAD_LANES");
  read_reg(head_reg(head, BSU_HIST_HEAD_ST_GROUPS), 4u, 0xFFFFFFFFu, 0, "ST_GROUPS");
  read_reg(head_reg(head, BSU_HIST_HEAD_ST_PIXELS), 4u * group, 0xFFFFFFFFu, 0, "ST_PIXELS");
  read_reg(head_reg(head, BSU_HIST_HEAD_ST_ECHOES), 3u, 0xFFFFFFFFu, 0, "ST_ECHOES");
  read_reg(head_reg(head, BSU_HIST_HEAD_ST_EVICTED), 1u, 0xFFFFFFFFu, 0, "ST_EVICTED");
  read_reg(head_reg(head, BSU_HIST_HEAD_ST_PILEUP), 2u, 0xFFFFFFFFu, 0, "ST_PILEUP");
  read_reg(head_reg(head, BSU_HIST_HEAD_STATUS), status(0u, 0u, BSU_HIST_CAUSE_NONE), 0xFFFFFFFFu,
           0, "STATUS after a complete frame");
  wanted[head].pixels = 4u * group;
  wanted[head].echoes = 3u;
  wanted[head].pileup = 2u;
}

/* The error of one cause, then its STATUS and interrupt bits */
static void after_error(uint32_t head, uint32_t cause, int aborts, const char *what) {
  uint32_t bits = 0;
  if (aborts) {
    published(head, cause, what);
    bits |= BSU_HIST_IRQ_FRAME_DONE(head);
  } else {
    idle(EVENT_CYCLES);
  }
  if (cause != BSU_HIST_CAUSE_DISABLE) bits |= BSU_HIST_IRQ_HEAD_ERROR(head);
  read_reg(head_reg(head, BSU_HIST_HEAD_STATUS), status(0u, 1u, cause), 0xFFFFFFFFu, 0, what);
  expect_irq_status(bits, what);
}

static void run_errors(uint32_t head) {
  char what[96];
  uint32_t round;
  uint32_t shot;

  /* Long frame, each after a complete frame */
  for (round = 0; round < error_rounds[BSU_HIST_CAUSE_LONG_FRAME]; round++) {
    snprintf(what, sizeof what, "head %u long frame %u", (unsigned)head, (unsigned)round);
    if (round > 0) {
      plain_frame(head);
      published(head, BSU_HIST_CAUSE_NONE, what);
      expect_irq_status(BSU_HIST_IRQ_FRAME_DONE(head), what);
    }
    beat(head, hit(0u, 10u), SHOT_END);
    after_error(head, BSU_HIST_CAUSE_LONG_FRAME, 0, what);
  }

  for (round = 0; round < error_rounds[BSU_HIST_CAUSE_SHORT_LINE]; round++) {
    snprintf(what, sizeof what, "head %u short line %u", (unsigned)head, (unsigned)round);
    beat(head, 0u, FRAME_START | SHOT_END);
    idle(EVENT_CYCLES);
    read_reg(head_reg(head, BSU_HIST_HEAD_STATUS),
             status(1u, 0u, round ? BSU_HIST_CAUSE_SHORT_LINE : BSU_HIST_CAUSE_LONG_FRAME),
             0xFFFFFFFFu, 0, "STATUS keeps the cause in a new frame");
    beat(head, 0u, GROUP_END | LINE_END);
    after_error(head, BSU_HIST_CAUSE_SHORT_LINE, 1, what);
  }

  for (round = 0; round < error_rounds[BSU_HIST_CAUSE_LONG_LINE]; round++) {
    snprintf(what, sizeof what, "head %u long line %u", (unsigned)head, (unsigned)round);
    beat(head, 0u, FRAME_START | SHOT_END);
    beat(head, 0u, GROUP_END);
    beat(head, 0u, GROUP_END);
    after_error(head, BSU_HIST_CAUSE_LONG_LINE, 1, what);
  }

  /* Truncations in a row, the last frame then completed */
  beat(head, 0u, FRAME_START | SHOT_END);
  for (round = 0; round < error_rounds[BSU_HIST_CAUSE_TRUNCATED]; round++) {
    snprintf(what, sizeof what, "head %u truncated frame %u", (unsigned)head, (unsigned)round);
    beat(head, 0u, FRAME_START | SHOT_END);
    published(head, BSU_HIST_CAUSE_TRUNCATED, what);
    read_reg(head_reg(head, BSU_HIST_HEAD_STATUS), status(1u, 0u, BSU_HIST_CAUSE_TRUNCATED),
             0xFFFFFFFFu, 0, what);
    expect_irq_status(BSU_HIST_IRQ_FRAME_DONE(head) | BSU_HIST_IRQ_HEAD_ERROR(head), what);
  }
  plain_groups(head);
  published(head, BSU_HIST_CAUSE_NONE, "frame after the truncations");
  expect_irq_status(BSU_HIST_IRQ_FRAME_DONE(head), "frame after the truncations");

  for (round = 0; round < error_rounds[BSU_HIST_CAUSE_SHOTS]; round++) {
    snprintf(what, sizeof what, "head %u too many shots %u", (unsigned)head, (unsigned)round);
    beat(head, 0u, FRAME_START | SHOT_END);
    for (shot = 1; shot <= SHOT_LIMIT; shot++) beat(head, 0u, SHOT_END);
    after_error(head, BSU_HIST_CAUSE_SHOTS, 1, what);
  }

  for (round = 0; round < error_rounds[BSU_HIST_CAUSE_DISABLE]; round++) {
    snprintf(what, sizeof what, "head %u disable %u", (unsigned)head, (unsigned)round);
    enable(head, 1u);
    beat(head, 0u, FRAME_START | SHOT_END);
    idle(EVENT_CYCLES);
    enable(head, 0u);
    after_error(head, BSU_HIST_CAUSE_DISABLE, 1, what);
  }
  enable(head, 1u);

  /* Overflow: group ends while the output is held, far more than the
     pipeline can take, then the aborted frame drains */
  snprintf(what, sizeof what, "head %u overflow", (unsigned)head);
  configure(head, BSU_HIST_ROWS_MAX);
  sink(head, 0u);
  beat(head, 0u, FRAME_START | SHOT_END);
  for (round = 0; round < OVERFLOW_GROUPS; round++)
    beat(head, hit(round % group, round), round % 2u ? GROUP_END | LINE_END : GROUP_END);
  idle(EVENT_CYCLES);
  read_reg(head_reg(head, BSU_HIST_HEAD_STATUS), status(0u, 1u, BSU_HIST_CAUSE_OVERFLOW),
           0xFFFFFFFFu, 0, what);
  sink(head, 1u);
  after_error(head, BSU_HIST_CAUSE_OVERFLOW, 1, what);
}

/* Counters of every cause, read through both names, then cleared */
static void check_counters(uint32_t head) {
  static const uint32_t named[8] = {
      0u,
      BSU_HIST_HEAD_ERR_SHORT_LINE,
      BSU_HIST_HEAD_ERR_LONG_LINE,
      BSU_HIST_HEAD_ERR_TRUNCATED,
      BSU_HIST_HEAD_ERR_LONG_FRAME,
      BSU_HIST_HEAD_ERR_SHOTS,
      BSU_HIST_HEAD_ERR_OVERFLOW,
      BSU_HIST_HEAD_ABORT_DISABLE};
  char what[96];
  uint32_t cause;

  for (cause = BSU_HIST_CAUSE_SHORT_LINE; cause <= BSU_HIST_CAUSE_DISABLE; cause++) {
    uint32_t addr = head_reg(head, named[cause]);
    snprintf(what, sizeof what, "head %u counter of cause %u", (unsigned)head, (unsigned)cause);
    read_reg(addr, error_rounds[cause], 0xFFFFFFFFu, 0, what);
    read_reg(head_reg(head, BSU_HIST_HEAD_ERR_COUNT(cause)), error_rounds[cause], 0xFFFFFFFFu, 0,
             what);
    write_strobes(addr, 0u, 0xBu, 1, what);
    read_reg(addr, error_rounds[cause], BSU_HIST_ERR_COUNT_MASK, 0, what);
  }
  for (cause = BSU_HIST_CAUSE_SHORT_LINE; cause <= BSU_HIST_CAUSE_DISABLE; cause++) {
    uint32_t addr = head_reg(head, named[cause]);
    snprintf(what, sizeof what, "head %u clear of cause %u", (unsigned)head, (unsigned)cause);
    write_reg(addr, cause % 2u ? 0xFFFFFFFFu : 0u, 0, what);
    read_reg(addr, 0u, 0xFFFFFFFFu, 0, what);
  }
}

/* Exact event cycle: a truncation counts at the end of the second cycle after
   the transfer of its frame-start beat. The access that follows a beat acts
   in that cycle, so a read there sees the old count and a clear there is
   outrun by the event; one idle cycle later both see the new count. */
static void check_event_timing(uint32_t head) {
  uint32_t count = head_reg(head, BSU_HIST_HEAD_ERR_TRUNCATED);
  uint32_t error = BSU_HIST_IRQ_HEAD_ERROR(head);
  const char *what = "truncation in the event cycle";

  configure(head, 2u);
  beat(head, 0u, FRAME_START | SHOT_END);
  idle(EVENT_CYCLES);
  write_reg(BSU_HIST_REG_IRQ_STATUS, 0xFFFFFFFFu, 0, what);

  beat(head, 0u, FRAME_START | SHOT_END);
  read_reg(count, 0u, 0xFFFFFFFFu, 0, "counter read in the event cycle");
  read_reg(count, 1u, 0xFFFFFFFFu, 0, "counter read after the event cycle");
  published(head, BSU_HIST_CAUSE_TRUNCATED, what);

  beat(head, 0u, FRAME_START | SHOT_END);
  idle(1u);
  read_reg(count, 2u, 0xFFFFFFFFu, 0, "counter read one cycle after the event cycle");
  published(head, BSU_HIST_CAUSE_TRUNCATED, what);

  beat(head, 0u, FRAME_START | SHOT_END);
  write_reg(count, 0u, 0, what);
  read_reg(count, 1u, 0xFFFFFFFFu, 0, "counter cleared in the event cycle");
  published(head, BSU_HIST_CAUSE_TRUNCATED, what);

  beat(head, 0u, FRAME_START | SHOT_END);
  idle(1u);
  write_reg(count, 0u, 0, what);
  read_reg(count, 0u, 0xFFFFFFFFu, 0, "counter cleared after the event cycle");
  published(head, BSU_HIST_CAUSE_TRUNCATED, what);

  write_reg(BSU_HIST_REG_IRQ_STATUS, 0xFFFFFFFFu, 0, what);
  beat(head, 0u, FRAME_START | SHOT_END);
  write_reg(BSU_HIST_REG_IRQ_STATUS, error, 0, what);
  read_reg(BSU_HIST_REG_IRQ_STATUS, error, error, 0, "head error cleared in the event cycle");
  published(head, BSU_HIST_CAUSE_TRUNCATED, what);

  write_reg(BSU_HIST_REG_IRQ_STATUS, 0xFFFFFFFFu, 0, what);
  beat(head, 0u, FRAME_START | SHOT_END);
  idle(1u);
  write_reg(BSU_HIST_REG_IRQ_STATUS, error, 0, what);
  read_reg(BSU_HIST_REG_IRQ_STATUS, 0u, error, 0, "head error cleared after the event cycle");
  published(head, BSU_HIST_CAUSE_TRUNCATED, what);

  plain_groups(head);
  published(head, BSU_HIST_CAUSE_NONE, what);
  read_reg(count, 2u, 0xFFFFFFFFu, 0, what);
  write_reg(count, 0u, 0, what);
  write_reg(BSU_HIST_REG_IRQ_STATUS, 0xFFFFFFFFu, 0, what);
}

/* irq_o follows exactly the enabled status bits */
static void check_irq(uint32_t head) {
  uint32_t done = BSU_HIST_IRQ_FRAME_DONE(head);
  uint32_t error = BSU_HIST_IRQ_HEAD_ERROR(head);
  uint32_t others = irq_bits() & ~done & ~error;
  char what[96];

  snprintf(what, sizeof what, "head %u interrupt", (unsigned)head);
  store(BSU_HIST_REG_IRQ_ENABLE, 0u, 0u, what);
  plain_frame(head);
  beat(head, 0u, SHOT_END);
  published(head, BSU_HIST_CAUSE_NONE, what);
  idle(EVENT_CYCLES);
  read_reg(BSU_HIST_REG_IRQ_STATUS, done | error, 0xFFFFFFFFu, 0, what);
  irq_level(0u, "irq_o with no enable");
  if (others != 0u) {
    store(BSU_HIST_REG_IRQ_ENABLE, others, others, what);
    irq_level(0u, "irq_o with the other heads enabled");
  }
  store(BSU_HIST_REG_IRQ_ENABLE, done, done, what);
  irq_level(1u, "irq_o on frame done");
  write_reg(BSU_HIST_REG_IRQ_STATUS, 0u, 0, what);
  read_reg(BSU_HIST_REG_IRQ_STATUS, done | error, 0xFFFFFFFFu, 0, "IRQ_STATUS after writing 0");
  write_reg(BSU_HIST_REG_IRQ_STATUS, done | others, 0, what);
  irq_level(0u, "irq_o after frame done is cleared");
  read_reg(BSU_HIST_REG_IRQ_STATUS, error, 0xFFFFFFFFu, 0, what);
  store(BSU_HIST_REG_IRQ_ENABLE, done | error | others, done | error | others, what);
  irq_level(1u, "irq_o on head error");
  write_reg(BSU_HIST_REG_IRQ_STATUS, error, 0, what);
  irq_level(0u, "irq_o after head error is cleared");
  read_reg(BSU_HIST_REG_IRQ_STATUS, 0u, 0xFFFFFFFFu, 0, what);
  store(BSU_HIST_REG_IRQ_ENABLE, 0u, 0u, what);
}

static void run_head(uint32_t head) {
  configure(head, 2u);
  enable(head, 1u);
  mark(head, 0);
  stats_frame(head);
  idle(DRAIN_CYCLES);
  mark(head, 1);
  expect_irq_status(BSU_HIST_IRQ_FRAME_DONE(head), "frame done of the statistics frame");
  run_errors(head);
  check_counters(head);
  check_event_timing(head);
  check_irq(head);
  enable(head, 0u);
}

/* Reset in the middle of a frame, with irq_o high and counters counting */
static void reset_midway(void) {
  const char *what = "before the reset";
  uint32_t head;
  for (head = 0; head < num_heads; head++) {
    configure(head, 2u);
    enable(head, 1u);
    beat(head, hit(0u, 100u), FRAME_START);
    beat(head, 0u, FRAME_START | SHOT_END);
    beat(head, hit(1u, 20u), 0u);
  }
  idle(EVENT_CYCLES);
  write_reg(head_reg(0u, BSU_HIST_HEAD_ARM), BSU_HIST_ARM_MASK, 0, what);
  store(BSU_HIST_REG_IRQ_ENABLE, irq_bits(), irq_bits(), what);
  irq_level(1u, what);
  read_reg(head_reg(0u, BSU_HIST_HEAD_ERR_TRUNCATED), 1u, 0xFFFFFFFFu, 0, what);
  read_reg(head_reg(0u, BSU_HIST_HEAD_STATUS), status(1u, 0u, BSU_HIST_CAUSE_TRUNCATED),
           0xFFFFFFFFu, 0, what);
  beat(0u, hit(2u, 30u), SHOT_END);
  reset_and_map(head_reg(0u, BSU_HIST_HEAD_CTRL), BSU_HIST_CTRL_RESET,
                "CTRL in the first access after a reset in a frame");
}

static void build_program(void) {
  uint32_t head;

  max_bin_shift = 0;
  while ((bins << (max_bin_shift + 1u)) <= BSU_HIST_FINE_BINS) max_bin_shift++;
  list_fields();
  reset_and_map(BSU_HIST_REG_ID, BSU_HIST_ID_VALUE, "ID in the first access after reset");
  check_irq_enable_and_arm();
  check_refusals();
  for (head = 0; head < num_heads; head++) {
    check_fields(head);
    check_ranges(head);
  }
  check_aliases();
  for (head = 0; head < num_heads; head++) run_head(head);
  reset_midway();
  add(OP_END, "end");
}

/* Entry points for the testbench */
int hist_test_start(int heads, int group_size, int bin_count, int echo_count, int cols) {
  num_heads = (uint32_t)heads;
  group = (uint32_t)group_size;
  bins = (uint32_t)bin_count;
  echoes = (uint32_t)echo_count;
  max_cols = (uint32_t)cols;
  if (num_heads < 1u || num_heads > BSU_HIST_MAX_HEADS) {
    printf("MISMATCH the header allows %u heads, the build has %u\n",
           (unsigned)BSU_HIST_MAX_HEADS, (unsigned)num_heads);
    failures++;
    num_heads = 1u;
  }
  build_program();
  printf("header test: %u heads, GROUP %u, BINS %u, ECHOES %u, MAX_COLS %u, %u operations\n",
         (unsigned)num_heads, (unsigned)group, (unsigned)bins, (unsigned)echoes,
         (unsigned)max_cols, (unsigned)op_count);
  return (int)op_count;
}

int hist_test_next(int *head, unsigned *addr, unsigned *data, unsigned *user) {
  current = &ops[op_next < op_count ? op_next++ : op_count - 1u];
  *head = (int)current->head;
  *addr = current->addr;
  *data = current->data;
  *user = current->user;
  return current->kind;
}

void hist_test_result(unsigned rdata, int err) {
  if (current->mark == 0) {
    start[current->head] = seen[current->head];
    return;
  }
  if (current->mark == 1) {
    const struct tally *from = &start[current->head];
    const struct tally *to = &seen[current->head];
    const struct tally *want = &wanted[current->head];
    if (to->pixels - from->pixels != want->pixels || to->echoes - from->echoes != want->echoes ||
        to->pileup - from->pileup != want->pileup)
      fail("head %u %s: %u pixels, %u echoes, %u piled up, expected %u, %u, %u",
           (unsigned)current->head, current->what, (unsigned)(to->pixels - from->pixels),
           (unsigned)(to->echoes - from->echoes), (unsigned)(to->pileup - from->pileup),
           (unsigned)want->pixels, (unsigned)want->echoes, (unsigned)want->pileup);
    return;
  }
  switch (current->kind) {
    case OP_BEAT:
      if (err) fail("head %u beat 0x%08X not taken", (unsigned)current->head, current->data);
      return;
    case OP_IRQ_LEVEL:
      if (rdata != current->expect)
        fail("%s: irq_o is %u, expected %u", current->what, (unsigned)rdata,
             (unsigned)current->expect);
      return;
    case OP_WAIT_READY:
      if (err) fail("%s: not high within %u cycles", current->what, (unsigned)current->data);
      return;
    case OP_READ:
    case OP_POLL:
    case OP_WRITE:
      break;
    default:
      return;
  }
  if (current->err >= 0 && err != current->err)
    fail("%s at 0x%03X: pslverr %d, expected %d", current->what, current->addr, err,
         current->err);
  if (current->kind != OP_WRITE && (rdata & current->mask) != current->expect)
    fail("%s at 0x%03X: read 0x%08X, expected 0x%08X", current->what, current->addr,
         rdata & current->mask, current->expect);
}

void hist_test_beat(int head, unsigned tdata, unsigned tuser) {
  if (head < 0 || (uint32_t)head >= num_heads) return;
  seen[head].pixels += (tuser & ECHO_PIXEL_END) != 0u;
  seen[head].echoes += (tdata & ECHO_VALID) != 0u;
  seen[head].pileup += (tdata & ECHO_VALID) != 0u && (tdata & ECHO_PILEUP) != 0u;
}

int hist_test_finish(void) {
  if (op_next < op_count)
    fail("program stopped at operation %lu of %lu", (unsigned long)op_next,
         (unsigned long)op_count);
  printf("header test: %u operations, %d mismatches\n", (unsigned)op_count, failures);
  return failures;
}

#ifdef __cplusplus
}
#endif
