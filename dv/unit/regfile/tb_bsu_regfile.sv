// Register file unit test: directed cases and a random mix against a cycle model

module tb_bsu_regfile
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS       = 2,
    parameter int unsigned MAX_COLS        = 512,
    parameter int unsigned ECHOES          = 3,
    parameter int unsigned KERNEL_RADIUS   = 2,
    parameter int unsigned RANDOM_ACCESSES = 4000
);

  // Values from the register specification
  localparam int unsigned WORDS = 64;
  localparam int unsigned POOL_PAGES = 256 - 32 * NUM_HEADS;
  localparam int unsigned MIN_ROWS = 2 * KERNEL_RADIUS + 1;
  localparam int unsigned ROWS_LIMIT = 1024;
  localparam int unsigned COLS_LIMIT = 16;
  localparam int unsigned SHIFT_LIMIT = 13;
  localparam int unsigned STAT_REGS = 8;
  localparam int unsigned CAUSES = 7;
  localparam logic [31:0] ID_VALUE = 32'h4253_5501;
  localparam logic [31:0] PARAMS_VALUE =
      32'(NUM_HEADS) | (32'(ECHOES) << 4) | (32'(KERNEL_RADIUS) << 8) | (32'(MAX_COLS) << 16);

  localparam int unsigned OFF_IRQ_STATUS = 'h08;
  localparam int unsigned OFF_IRQ_ENABLE = 'h0C;
  localparam int unsigned OFF_CTRL = 'h00;
  localparam int unsigned OFF_ARM = 'h04;
  localparam int unsigned OFF_STATUS = 'h08;
  localparam int unsigned OFF_SCHED_WEIGHT = 'h0C;
  localparam int unsigned OFF_EGRESS_WEIGHT = 'h10;
  localparam int unsigned OFF_POOL_SHARE = 'h14;
  localparam int unsigned OFF_DROP_TOTAL = 'h18;
  localparam int unsigned OFF_DISCARDED = 'h1C;
  localparam int unsigned OFF_GEOMETRY = 'h20;
  localparam int unsigned OFF_MODE = 'h24;
  localparam int unsigned OFF_SATURATION = 'h28;
  localparam int unsigned OFF_T_MIN = 'h2C;
  localparam int unsigned OFF_MARGIN = 'h30;
  localparam int unsigned OFF_RANGE_GATE = 'h34;
  localparam int unsigned OFF_W_SHIFT = 'h38;
  localparam int unsigned OFF_KERNEL0 = 'h40;
  localparam int unsigned OFF_WTABLE0 = 'h58;
  localparam int unsigned OFF_ITABLE0 = 'h80;
  localparam int unsigned OFF_FRAME_COUNT = 'hC0;
  localparam int unsigned OFF_ST_ECHOES_IN = 'hC4;
  localparam int unsigned OFF_ERR_BASE = 'hE0;

  typedef enum int {
    ACCESS_RO  = 0,
    ACCESS_RW  = 1,
    ACCESS_W1C = 2,
    ACCESS_W1S = 3,
    ACCESS_CLR = 4
  } access_e;

  typedef enum int {
    KIND_ID,
    KIND_PARAMS,
    KIND_IRQ_STATUS,
    KIND_IRQ_ENABLE,
    KIND_ARM,
    KIND_STATUS,
    KIND_VALUE,
    KIND_DROP_TOTAL,
    KIND_DISCARDED,
    KIND_FRAME_COUNT,
    KIND_STAT,
    KIND_ERROR
  } kind_e;

  typedef struct {
    string           name;
    int unsigned     offset;
    bit              head;
    access_e access;
    kind_e           kind;
    int unsigned     index;
    logic [31:0]     reset_value;
    logic [31:0]     mask;
  } reg_info_t;

  typedef logic [31:0] words_t[WORDS];

  typedef struct packed {
    logic [NUM_HEADS-1:0]                 commit;
    logic [NUM_HEADS-1:0]                 start_load;
    logic [NUM_HEADS-1:0]                 bank_load;
    logic [NUM_HEADS-1:0]                 bank_load_parity;
    logic [NUM_HEADS-1:0]                 err_valid;
    cause_e [NUM_HEADS-1:0]               err_cause;
    logic [NUM_HEADS-1:0][ECHO_CNT_W-1:0] discard_count;
    logic                                 pub_valid;
    eof_t                                 pub_eof;
    logic [NUM_HEADS-1:0]                 drop_valid;
    logic [NUM_HEADS-1:0][ECHO_CNT_W-1:0] drop_records;
  } events_t;

  // Header values through DPI
  import "DPI-C" function int hdr_register_count(
    input int num_heads,
    input int max_cols
  );
  import "DPI-C" function int hdr_lookup(
    input string name,
    input int num_heads,
    input int max_cols,
    output int offset,
    output int reset_value,
    output int access
  );
  import "DPI-C" function int unsigned hdr_params(
    input int unsigned num_heads,
    input int unsigned echoes,
    input int unsigned radius,
    input int unsigned max_cols
  );
  import "DPI-C" function int unsigned hdr_geometry(
    input int unsigned rows,
    input int unsigned cols
  );
  import "DPI-C" function int unsigned hdr_saturation(
    input int unsigned amp_sat,
    input int unsigned width_sat
  );
  import "DPI-C" function int unsigned hdr_frame_count(
    input int unsigned frames,
    input int unsigned aborted,
    input int unsigned cause
  );
  import "DPI-C" function int unsigned hdr_irq_head(input int unsigned head);
  import "DPI-C" function int unsigned hdr_irq_bit(
    input int unsigned group,
    input int unsigned head
  );
  import "DPI-C" function int unsigned hdr_head_reg(
    input int unsigned head,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned hdr_err_count(input int unsigned cause);
  import "DPI-C" function int unsigned hdr_coef_address(
    input  int unsigned table_base,
    input  int unsigned entry,
    output int unsigned shift
  );
  import "DPI-C" function int unsigned hdr_itable_address(
    input  int unsigned entry,
    output int unsigned shift
  );
  import "DPI-C" function int unsigned hdr_limit(
    input string name,
    input int unsigned num_heads,
    input int unsigned radius
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  events_t ev = '0;
  events_t meet = '0;
  events_t in_ev;
  logic [NUM_HEADS-1:0][1:0] ingress_status = '0;

  head_ctrl_t [NUM_HEADS-1:0] ctrl;
  geom_t [NUM_HEADS-1:0] geom_next;
  class_cfg_t [NUM_HEADS-1:0] class_cfg;
  geom_t [NUM_HEADS-1:0] start_geom;
  bank_cfg_t [NUM_HEADS-1:0][1:0] bank;

  always #5 clk = ~clk;

  // Cycle number, read at a falling edge or before the rising edge that ends the cycle
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Ingress of head 0, in front of the register file for the discard timing test
  logic front_on = 1'b0;
  logic front_tvalid = 1'b0;
  logic [31:0] front_tdata = '0;
  logic [2:0] front_tuser = '0;
  logic front_commit;
  logic front_err_valid;
  cause_e front_err_cause;
  logic [ECHO_CNT_W-1:0] front_discard_count;

  bsu_ingress #(
      .HEAD         (0),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_front (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(front_tvalid),
      .s_axis_tready_o(),
      .s_axis_tdata_i (front_tdata),
      .s_axis_tuser_i (front_tuser),
      .enable_i       (ctrl[0].enable),
      .geom_next_i    (geom_next[0]),
      .commit_o       (front_commit),
      .pixel_room_i   (1'b1),
      .beat_valid_o   (),
      .beat_o         (),
      .abort_valid_o  (),
      .abort_cause_o  (),
      .err_valid_o    (front_err_valid),
      .err_cause_o    (front_err_cause),
      .discard_count_o(front_discard_count),
      .status_o       ()
  );

  // Events as the register file sees them
  always_comb begin
    in_ev = ev;
    if (front_on) begin
      in_ev.commit[0] = front_commit;
      in_ev.err_valid[0] = front_err_valid;
      in_ev.err_cause[0] = front_err_cause;
      in_ev.discard_count[0] = front_discard_count;
    end
  end

  bsu_regfile #(
      .NUM_HEADS    (NUM_HEADS),
      .MAX_COLS     (MAX_COLS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .irq_o             (irq),
      .ctrl_o            (ctrl),
      .commit_i          (in_ev.commit),
      .geom_next_o       (geom_next),
      .class_cfg_o       (class_cfg),
      .start_load_i      (in_ev.start_load),
      .start_geom_o      (start_geom),
      .bank_load_i       (in_ev.bank_load),
      .bank_load_parity_i(in_ev.bank_load_parity),
      .bank_o            (bank),
      .err_valid_i       (in_ev.err_valid),
      .err_cause_i       (in_ev.err_cause),
      .discard_count_i   (in_ev.discard_count),
      .ingress_status_i  (ingress_status),
      .pub_valid_i       (in_ev.pub_valid),
      .pub_eof_i         (in_ev.pub_eof),
      .drop_valid_i      (in_ev.drop_valid),
      .drop_records_i    (in_ev.drop_records)
  );

  int errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR %0t: %s", $time, message);
  endtask

  task automatic check(input bit condition, input string message);
    if (!condition) fail(message);
  endtask

  // Register table
  reg_info_t regs[$];
  int reg_at[2][WORDS];
  logic [31:0] irq_mask;

  function automatic void add_reg(input string name, input int unsigned offset, input bit head,
                                  input access_e access, input kind_e kind,
                                  input int unsigned index, input logic [31:0] reset_value,
                                  input logic [31:0] mask);
    reg_info_t r;
    r.name = name;
    r.offset = offset;
    r.head = head;
    r.access = access;
    r.kind = kind;
    r.index = index;
    r.reset_value = reset_value;
    r.mask = mask;
    reg_at[head][offset/4] = regs.size();
    regs.push_back(r);
  endfunction

  function automatic void build_table();
    string stat_names[STAT_REGS] = '{
        "ST_ECHOES_IN",
        "ST_SAT_PIXELS",
        "ST_GHOSTS_FLAGGED",
        "ST_GHOSTS_REMOVED",
        "ST_ADMITTED",
        "ST_DROP_GHOST",
        "ST_DROP_PIXEL",
        "ST_DROP_ABORT"
    };
    string error_names[CAUSES] = '{
        "ERR_EXTRA_ECHO",
        "ERR_SHORT_LINE",
        "ERR_LONG_LINE",
        "ERR_TRUNCATED",
        "ERR_LONG_FRAME",
        "ERR_OVERFLOW",
        "ABORT_DISABLE"
    };

    foreach (reg_at[b, w]) reg_at[b][w] = -1;
    irq_mask = '0;
    for (int h = 0; h < NUM_HEADS; h++) irq_mask |= (32'h111 << h);

    add_reg("REG_ID", 'h00, 0, ACCESS_RO, KIND_ID, 0, ID_VALUE, '1);
    add_reg("REG_PARAMS", 'h04, 0, ACCESS_RO, KIND_PARAMS, 0, PARAMS_VALUE, '1);
    add_reg("REG_IRQ_STATUS", 'h08, 0, ACCESS_W1C, KIND_IRQ_STATUS, 0, 0, irq_mask);
    add_reg("REG_IRQ_ENABLE", 'h0C, 0, ACCESS_RW, KIND_IRQ_ENABLE, 0, 0, irq_mask);

    add_reg("HEAD_CTRL", 'h00, 1, ACCESS_RW, KIND_VALUE, 0, 0, 32'h1);
    add_reg("HEAD_ARM", 'h04, 1, ACCESS_W1S, KIND_ARM, 0, 0, 32'h1);
    add_reg("HEAD_STATUS", 'h08, 1, ACCESS_RO, KIND_STATUS, 0, 0, 32'h3);
    add_reg("HEAD_SCHED_WEIGHT", 'h0C, 1, ACCESS_RW, KIND_VALUE, 0, 1, 32'hF);
    add_reg("HEAD_EGRESS_WEIGHT", 'h10, 1, ACCESS_RW, KIND_VALUE, 0, 1, 32'hF);
    add_reg("HEAD_POOL_SHARE", 'h14, 1, ACCESS_RW, KIND_VALUE, 0, POOL_PAGES / NUM_HEADS, 32'h1FF);
    add_reg("HEAD_DROP_TOTAL", 'h18, 1, ACCESS_CLR, KIND_DROP_TOTAL, 0, 0, '1);
    add_reg("HEAD_DISCARDED", 'h1C, 1, ACCESS_CLR, KIND_DISCARDED, 0, 0, '1);
    add_reg("HEAD_GEOMETRY", 'h20, 1, ACCESS_RW, KIND_VALUE, 0, (128 << 16) | MAX_COLS,
            32'h07FF_07FF);
    add_reg("HEAD_MODE", 'h24, 1, ACCESS_RW, KIND_VALUE, 0, 0, 32'h3);
    add_reg("HEAD_SATURATION", 'h28, 1, ACCESS_RW, KIND_VALUE, 0, (31 << 16) | 1023, 32'h001F_03FF);
    add_reg("HEAD_T_MIN", 'h2C, 1, ACCESS_RW, KIND_VALUE, 0, 32'h100, 32'hFF_FFFF);
    add_reg("HEAD_MARGIN", 'h30, 1, ACCESS_RW, KIND_VALUE, 0, 32'h10, 32'hFF);
    add_reg("HEAD_RANGE_GATE", 'h34, 1, ACCESS_RW, KIND_VALUE, 0, 64, 32'h3FFF);
    add_reg("HEAD_W_SHIFT", 'h38, 1, ACCESS_RW, KIND_VALUE, 0, 2, 32'hF);
    for (int i = 0; i < 6; i++) begin
      add_reg($sformatf("HEAD_KERNEL%0d", i), 'h40 + 4 * i, 1, ACCESS_RW, KIND_VALUE, 0, 0, '1);
    end
    for (int i = 0; i < 4; i++) begin
      add_reg($sformatf("HEAD_WTABLE%0d", i), 'h58 + 4 * i, 1, ACCESS_RW, KIND_VALUE, 0, 0, '1);
    end
    for (int i = 0; i < 16; i++) begin
      add_reg($sformatf("HEAD_ITABLE%0d", i), 'h80 + 4 * i, 1, ACCESS_RW, KIND_VALUE, 0, 0,
              32'h0FFF_0FFF);
    end
    add_reg("HEAD_FRAME_COUNT", 'hC0, 1, ACCESS_RO, KIND_FRAME_COUNT, 0, 0, 32'hF_FFFF);
    for (int i = 0; i < STAT_REGS; i++) begin
      add_reg({"HEAD_", stat_names[i]}, 'hC4 + 4 * i, 1, ACCESS_RO, KIND_STAT, i, 0, 32'hFF_FFFF);
    end
    for (int i = 0; i < CAUSES; i++) begin
      add_reg({"HEAD_", error_names[i]}, 'hE4 + 4 * i, 1, ACCESS_CLR, KIND_ERROR, i, 0, 32'hFFFF);
    end
  endfunction

  function automatic logic [APB_ADDR_W-1:0] head_addr(input int unsigned head,
                                                      input int unsigned offset);
    return APB_ADDR_W'(32'h100 * (head + 1) + offset);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] reg_addr(input reg_info_t r, input int unsigned head);
    return r.head ? head_addr(head, r.offset) : APB_ADDR_W'(r.offset);
  endfunction

  function automatic bit value_legal(input reg_info_t r, input logic [31:0] value);
    if (r.name == "HEAD_SCHED_WEIGHT" || r.name == "HEAD_EGRESS_WEIGHT") return value[3:0] != 0;
    if (r.name == "HEAD_POOL_SHARE") return value[8:0] <= POOL_PAGES;
    if (r.name == "HEAD_GEOMETRY") begin
      return value[10:0] >= COLS_LIMIT && value[10:0] <= MAX_COLS && value[26:16] >= MIN_ROWS &&
          value[26:16] <= ROWS_LIMIT;
    end
    if (r.name == "HEAD_MODE") return value[1:0] <= 2;
    if (r.name == "HEAD_W_SHIFT") return value[3:0] <= SHIFT_LIMIT;
    return 1'b1;
  endfunction

  // A legal value with random bits outside the fields
  function automatic logic [31:0] legal_value(input reg_info_t r);
    logic [31:0] value;
    value = $urandom() & r.mask;
    if (r.name == "HEAD_SCHED_WEIGHT" || r.name == "HEAD_EGRESS_WEIGHT") begin
      value = $urandom_range(15, 1);
    end else if (r.name == "HEAD_POOL_SHARE") begin
      value = $urandom_range(POOL_PAGES, 0);
    end else if (r.name == "HEAD_GEOMETRY") begin
      value = ($urandom_range(ROWS_LIMIT, MIN_ROWS) << 16) | $urandom_range(MAX_COLS, COLS_LIMIT);
    end else if (r.name == "HEAD_MODE") begin
      value = $urandom_range(2, 0);
    end else if (r.name == "HEAD_W_SHIFT") begin
      value = $urandom_range(SHIFT_LIMIT, 0);
    end
    if ($urandom_range(1, 0) == 1) value |= $urandom() & ~r.mask;
    return value;
  endfunction

  // Expected configuration outputs, built entry by entry from register words
  function automatic class_cfg_t class_of(input words_t words);
    class_cfg_t c;
    c.amp_sat   = words[OFF_SATURATION/4][9:0];
    c.width_sat = words[OFF_SATURATION/4][20:16];
    for (int e = 0; e < ITABLE_ENTRIES; e++) begin
      c.itable[e] = words[OFF_ITABLE0/4+e/2][16*(e%2)+:12];
    end
    return c;
  endfunction

  function automatic bank_cfg_t bank_of(input words_t words);
    bank_cfg_t b;
    b.geom.cols = words[OFF_GEOMETRY/4][10:0];
    b.geom.rows = words[OFF_GEOMETRY/4][26:16];
    b.mode = mode_e'(words[OFF_MODE/4][1:0]);
    for (int k = 0; k < KERNEL_ENTRIES; k++) b.kernel[k] = words[OFF_KERNEL0/4+k/4][8*(k%4)+:8];
    for (int k = 0; k < WTABLE_ENTRIES; k++) b.wtable[k] = words[OFF_WTABLE0/4+k/4][8*(k%4)+:8];
    b.t_min = words[OFF_T_MIN/4][23:0];
    b.margin = words[OFF_MARGIN/4][7:0];
    b.range_gate = words[OFF_RANGE_GATE/4][13:0];
    b.w_shift = words[OFF_W_SHIFT/4][3:0];
    return b;
  endfunction

  function automatic head_ctrl_t ctrl_of(input words_t words);
    head_ctrl_t c;
    c.enable = words[OFF_CTRL/4][0];
    c.sched_weight = words[OFF_SCHED_WEIGHT/4][3:0];
    c.egress_weight = words[OFF_EGRESS_WEIGHT/4][3:0];
    c.pool_share = words[OFF_POOL_SHARE/4][8:0];
    return c;
  endfunction

  function automatic logic [23:0] stat_field(input frame_stats_t stats, input int unsigned index);
    case (index)
      0: return stats.echoes_in;
      1: return stats.sat_pixels;
      2: return stats.ghosts_flagged;
      3: return stats.ghosts_removed;
      4: return stats.admitted;
      5: return stats.drop_ghost;
      6: return stats.drop_pixel;
      default: return stats.drop_abort;
    endcase
  endfunction

  // Cycle model
  words_t m_word[NUM_HEADS];
  words_t m_committed[NUM_HEADS];
  words_t m_start[NUM_HEADS];
  words_t m_bank[NUM_HEADS][2];
  logic m_arm[NUM_HEADS];
  logic [15:0] m_error[NUM_HEADS][CAUSES];
  logic [31:0] m_discarded[NUM_HEADS];
  logic [31:0] m_drop_total[NUM_HEADS];
  logic [31:0] m_frame_count[NUM_HEADS];
  logic [23:0] m_stat[NUM_HEADS][STAT_REGS];
  logic [31:0] m_irq_status;
  logic [31:0] m_irq_enable;
  logic m_pready;
  logic m_pslverr;
  logic [31:0] m_prdata;
  bit model_ready = 0;

  function automatic void model_reset();
    words_t reset_words;
    foreach (reset_words[w]) reset_words[w] = '0;
    foreach (regs[i])
    if (regs[i].head && regs[i].kind == KIND_VALUE)
      reset_words[regs[i].offset/4] = regs[i].reset_value;
    for (int h = 0; h < NUM_HEADS; h++) begin
      m_word[h] = reset_words;
      m_committed[h] = reset_words;
      m_start[h] = reset_words;
      m_bank[h][0] = reset_words;
      m_bank[h][1] = reset_words;
      m_arm[h] = 1'b0;
      for (int c = 0; c < CAUSES; c++) m_error[h][c] = '0;
      m_discarded[h]   = '0;
      m_drop_total[h]  = '0;
      m_frame_count[h] = '0;
      for (int s = 0; s < STAT_REGS; s++) m_stat[h][s] = '0;
    end
    m_irq_status = '0;
    m_irq_enable = '0;
    m_pready = 1'b0;
    m_pslverr = 1'b0;
    m_prdata = '0;
  endfunction

  function automatic logic [31:0] model_read(input reg_info_t r, input int unsigned head);
    case (r.kind)
      KIND_ID: return ID_VALUE;
      KIND_PARAMS: return PARAMS_VALUE;
      KIND_IRQ_STATUS: return m_irq_status;
      KIND_IRQ_ENABLE: return m_irq_enable;
      KIND_ARM: return 32'(m_arm[head]);
      KIND_STATUS: return 32'(ingress_status[head]);
      KIND_VALUE: return m_word[head][r.offset/4];
      KIND_DROP_TOTAL: return m_drop_total[head];
      KIND_DISCARDED: return m_discarded[head];
      KIND_FRAME_COUNT: return m_frame_count[head];
      KIND_STAT: return 32'(m_stat[head][r.index]);
      default: return 32'(m_error[head][r.index]);
    endcase
  endfunction

  // Decode of one access as the specification states it
  function automatic bit decode(input logic [APB_ADDR_W-1:0] addr, output int reg_index,
                                output int unsigned head);
    int unsigned block;
    block = addr[11:8];
    head = 0;
    reg_index = -1;
    if (block == 0) begin
      reg_index = reg_at[0][addr[7:2]];
    end else if (block <= NUM_HEADS) begin
      head = block - 1;
      reg_index = reg_at[1][addr[7:2]];
    end
    return reg_index >= 0;
  endfunction

  function automatic void model_step();
    words_t old_word[NUM_HEADS];
    words_t old_committed[NUM_HEADS];
    words_t old_start[NUM_HEADS];
    logic old_arm[NUM_HEADS];
    bit access;
    bit error;
    int reg_index;
    int unsigned head;
    reg_info_t r;
    logic [31:0] rdata;
    logic [NUM_HEADS-1:0] arm_set;
    logic [NUM_HEADS-1:0] clear_drop_total;
    logic [NUM_HEADS-1:0] clear_discarded;
    logic [NUM_HEADS-1:0][CAUSES-1:0] clear_error;
    logic [31:0] irq_clear;
    logic [31:0] irq_event;
    logic [32:0] sum;

    old_word = m_word;
    old_committed = m_committed;
    old_start = m_start;
    old_arm = m_arm;
    arm_set = '0;
    clear_drop_total = '0;
    clear_discarded = '0;
    clear_error = '0;
    irq_clear = '0;
    rdata = '0;
    error = 1'b0;

    access = psel && penable && !m_pready;
    if (access) begin
      if (!decode(paddr, reg_index, head)) begin
        error = 1'b1;
      end else begin
        r = regs[reg_index];
        if (pwrite) begin
          error = r.access == ACCESS_RO || pstrb != 4'hF || !value_legal(r, pwdata);
        end else begin
          rdata = model_read(r, head);
        end
        if (pwrite && !error) begin
          case (r.kind)
            KIND_IRQ_STATUS: irq_clear = pwdata & irq_mask;
            KIND_IRQ_ENABLE: m_irq_enable = pwdata & irq_mask;
            KIND_ARM: arm_set[head] = pwdata[0];
            KIND_VALUE: m_word[head][r.offset/4] = pwdata & r.mask;
            KIND_DROP_TOTAL: clear_drop_total[head] = 1'b1;
            KIND_DISCARDED: clear_discarded[head] = 1'b1;
            KIND_ERROR: clear_error[head][r.index] = 1'b1;
            default: ;
          endcase
        end
      end
    end

    irq_event = '0;
    for (int h = 0; h < NUM_HEADS; h++) begin
      if (in_ev.commit[h] && old_arm[h]) m_committed[h] = old_word[h];
      m_arm[h] = (old_arm[h] && !in_ev.commit[h]) || arm_set[h];
      if (in_ev.start_load[h]) m_start[h] = old_committed[h];
      if (in_ev.bank_load[h]) m_bank[h][in_ev.bank_load_parity[h]] = old_start[h];

      for (int c = 0; c < CAUSES; c++) begin
        bit hit;
        hit = in_ev.err_valid[h] && (int'(in_ev.err_cause[h]) == c + 1);
        if (clear_error[h][c]) m_error[h][c] = 16'(hit);
        else if (hit && m_error[h][c] != 16'hFFFF) m_error[h][c] = m_error[h][c] + 1;
      end
      if (in_ev.err_valid[h] && in_ev.err_cause[h] != CAUSE_DISABLE) irq_event[4+h] = 1'b1;

      sum = 33'(m_discarded[h]) + 33'(in_ev.discard_count[h]);
      if (clear_discarded[h]) m_discarded[h] = 32'(in_ev.discard_count[h]);
      else m_discarded[h] = sum[32] ? '1 : sum[31:0];

      sum = 33'(m_drop_total[h]) + 33'(in_ev.drop_records[h]);
      if (clear_drop_total[h])
        m_drop_total[h] = in_ev.drop_valid[h] ? 32'(in_ev.drop_records[h]) : 0;
      else if (in_ev.drop_valid[h]) m_drop_total[h] = sum[32] ? '1 : sum[31:0];
      if (in_ev.drop_valid[h]) irq_event[8+h] = 1'b1;

      if (in_ev.pub_valid && int'(in_ev.pub_eof.head) == h) begin
        m_frame_count[h][15:0] = m_frame_count[h][15:0] + 1;
        m_frame_count[h][16] = in_ev.pub_eof.cause != CAUSE_NONE;
        m_frame_count[h][19:17] = in_ev.pub_eof.cause;
        for (int s = 0; s < STAT_REGS; s++) m_stat[h][s] = stat_field(in_ev.pub_eof.stats, s);
        irq_event[h] = 1'b1;
      end
    end
    m_irq_status = (m_irq_status & ~irq_clear) | irq_event;

    m_pready = access;
    m_pslverr = access && error;
    m_prdata = (access && !pwrite && !error) ? rdata : '0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else if (model_ready) model_step();
  end

  // Compare every output with the model on each falling edge
  always @(negedge clk) begin
    bank_cfg_t shadow_bank;
    bank_cfg_t committed_bank;
    bank_cfg_t start_bank;
    if (!rst_n) begin
      check(pready === 1'b0 && pslverr === 1'b0 && irq === 1'b0 && prdata === '0,
            "outputs not low in reset");
    end else if (model_ready) begin
      check(pready === m_pready, $sformatf("pready %b, expected %b", pready, m_pready));
      check(pslverr === m_pslverr, $sformatf("pslverr %b, expected %b", pslverr, m_pslverr));
      check(prdata === m_prdata, $sformatf("prdata %h, expected %h", prdata, m_prdata));
      check(irq === |(m_irq_status & m_irq_enable), $sformatf("irq %b", irq));
      for (int h = 0; h < NUM_HEADS; h++) begin
        check(ctrl[h] === ctrl_of(m_word[h]), $sformatf("ctrl_o[%0d] differs", h));
        check(class_cfg[h] === class_of(m_committed[h]), $sformatf("class_cfg_o[%0d] differs", h));
        shadow_bank = bank_of(m_word[h]);
        committed_bank = bank_of(m_committed[h]);
        check(geom_next[h] === (m_arm[h] ? shadow_bank.geom : committed_bank.geom), $sformatf(
              "geom_next_o[%0d] differs", h));
        start_bank = bank_of(m_start[h]);
        check(start_geom[h] === start_bank.geom, $sformatf("start_geom_o[%0d] differs", h));
        for (int p = 0; p < 2; p++) begin
          check(bank[h][p] === bank_of(m_bank[h][p]), $sformatf("bank_o[%0d][%0d] differs", h, p));
        end
      end
    end
  end

  // APB master, called at a falling edge. Events in meet are driven in the
  // first access-phase cycle, where the access acts.
  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    events_t saved;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    saved   = ev;
    if (meet != '0) ev = meet;
    check(pready === 1'b0, "pready high in the first access cycle");
    @(negedge clk);
    if (meet != '0) ev = saved;
    meet = '0;
    check(pready === 1'b1, "pready low in the second access cycle");
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwdata = $urandom();
  endtask

  task automatic write_ok(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb(1, addr, data, 4'hF, rdata, error);
    check(!error, $sformatf("write %h to %h refused", data, addr));
  endtask

  task automatic write_err(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe);
    logic [31:0] rdata;
    bit error;
    apb(1, addr, data, strobe, rdata, error);
    check(error, $sformatf("write %h to %h with strobes %h accepted", data, addr, strobe));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] rdata);
    bit error;
    apb(0, addr, $urandom(), 4'h0, rdata, error);
    check(!error, $sformatf("read of %h refused", addr));
  endtask

  task automatic read_check(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    read(addr, rdata);
    check(rdata === expected, $sformatf("read %h from %h, expected %h", rdata, addr, expected));
  endtask

  task automatic read_err(input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] rdata;
    bit error;
    apb(0, addr, $urandom(), 4'h0, rdata, error);
    check(error, $sformatf("read of %h accepted", addr));
    check(rdata === '0, $sformatf("erroring read of %h returned %h", addr, rdata));
  endtask

  task automatic pulse(input events_t e);
    ev = e;
    @(negedge clk);
    ev = '0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    ev = '0;
    idle(3);
    rst_n = 1'b1;
  endtask

  // Random legal shadow configuration for one head
  task automatic write_shadow(input int unsigned head);
    foreach (regs[i]) begin
      if (regs[i].head && regs[i].kind == KIND_VALUE && regs[i].offset >= OFF_GEOMETRY) begin
        write_ok(reg_addr(regs[i], head), legal_value(regs[i]));
      end
    end
  endtask

  // Directed cases
  task automatic test_reset_values();
    foreach (regs[i]) begin
      if (!regs[i].head) read_check(reg_addr(regs[i], 0), regs[i].reset_value);
      else
        for (int h = 0; h < NUM_HEADS; h++) read_check(reg_addr(regs[i], h), regs[i].reset_value);
    end
    for (int h = 0; h < NUM_HEADS; h++) begin
      check(
          ctrl[h].enable == 0 && ctrl[h].sched_weight == 1 && ctrl[h].egress_weight == 1 &&
                ctrl[h].pool_share == POOL_PAGES / NUM_HEADS,
          "ctrl_o reset");
      check(geom_next[h].rows == 128 && geom_next[h].cols == MAX_COLS, "geom_next_o reset");
      check(start_geom[h].rows == 128 && start_geom[h].cols == MAX_COLS, "start_geom_o reset");
      check(
          class_cfg[h].amp_sat == 1023 && class_cfg[h].width_sat == 31 && class_cfg[h].itable == '0,
          "class_cfg_o reset");
      for (int p = 0; p < 2; p++) begin
        check(
            bank[h][p].geom.rows == 128 && bank[h][p].geom.cols == MAX_COLS &&
                  bank[h][p].mode == MODE_OFF && bank[h][p].kernel == '0 &&
                  bank[h][p].wtable == '0 && bank[h][p].t_min == 24'h100 &&
                  bank[h][p].margin == 8'h10 && bank[h][p].range_gate == 64 &&
                  bank[h][p].w_shift == 2,
            "bank_o reset");
      end
    end
    check(irq === 1'b0, "irq_o after reset");
  endtask

  task automatic test_header();
    int offset;
    int reset_value;
    int access;
    int unsigned shift;
    check(hdr_register_count(NUM_HEADS, MAX_COLS) == regs.size(), "header register count");
    foreach (regs[i]) begin
      if (!hdr_lookup(regs[i].name, NUM_HEADS, MAX_COLS, offset, reset_value, access)) begin
        fail({"header lacks ", regs[i].name});
      end else begin
        check(offset == regs[i].offset, {"header offset of ", regs[i].name});
        check(access == int'(regs[i].access), {"header access type of ", regs[i].name});
        if (regs[i].kind != KIND_PARAMS) begin
          check(32'(reset_value) == regs[i].reset_value, {"header reset value of ", regs[i].name});
        end
      end
    end
    check(hdr_params(NUM_HEADS, ECHOES, KERNEL_RADIUS, MAX_COLS) == PARAMS_VALUE, "header PARAMS");
    check(hdr_geometry(1000, 300) == ((1000 << 16) | 300), "header GEOMETRY fields");
    check(hdr_saturation(1023, 31) == 32'h001F_03FF, "header SATURATION fields");
    check(hdr_frame_count(5, 1, 4) == (5 | (1 << 16) | (4 << 17)), "header FRAME_COUNT fields");
    for (int h = 0; h < 4; h++) begin
      check(hdr_irq_head(h) == (32'h111 << h), "header IRQ bits of a head");
      for (int g = 0; g < 3; g++) check(hdr_irq_bit(g, h) == (1 << (4 * g + h)), "header IRQ bit");
      check(hdr_head_reg(h, 'h20) == 'h100 * (h + 1) + 'h20, "header head base");
    end
    for (int c = 1; c <= CAUSES; c++)
      check(hdr_err_count(c) == 'hE0 + 4 * c, "header error offset");
    check(hdr_coef_address('h40, 23, shift) == 'h54 && shift == 24, "header kernel entry 23");
    check(hdr_itable_address(31, shift) == 'hBC && shift == 16, "header itable entry 31");
    check(hdr_limit("WEIGHT_MIN", NUM_HEADS, KERNEL_RADIUS) == 1, "header weight minimum");
    check(hdr_limit("WEIGHT_MAX", NUM_HEADS, KERNEL_RADIUS) == 15, "header weight maximum");
    check(hdr_limit("POOL_PAGES", NUM_HEADS, KERNEL_RADIUS) == POOL_PAGES, "header pool pages");
    check(hdr_limit("COLS_MIN", NUM_HEADS, KERNEL_RADIUS) == COLS_LIMIT, "header column minimum");
    check(hdr_limit("ROWS_MIN", NUM_HEADS, KERNEL_RADIUS) == MIN_ROWS, "header row minimum");
    check(hdr_limit("ROWS_MAX", NUM_HEADS, KERNEL_RADIUS) == ROWS_LIMIT, "header row maximum");
    check(hdr_limit("W_SHIFT_MAX", NUM_HEADS, KERNEL_RADIUS) == SHIFT_LIMIT,
          "header shift maximum");
    check(hdr_limit("MODE_REMOVE", NUM_HEADS, KERNEL_RADIUS) == 2, "header mode value");
  endtask

  task automatic test_read_write();
    foreach (regs[i]) begin
      if (regs[i].access != ACCESS_RW) continue;
      for (int h = 0; h < (regs[i].head ? NUM_HEADS : 1); h++) begin
        repeat (3) begin
          logic [31:0] value;
          value = legal_value(regs[i]);
          write_ok(reg_addr(regs[i], h), value);
          read_check(reg_addr(regs[i], h), value & regs[i].mask);
        end
      end
    end
    write_ok(OFF_IRQ_ENABLE, '0);
  endtask

  task automatic test_read_only();
    foreach (regs[i]) begin
      if (regs[i].access != ACCESS_RO) continue;
      for (int h = 0; h < (regs[i].head ? NUM_HEADS : 1); h++) begin
        logic [31:0] previous;
        read(reg_addr(regs[i], h), previous);
        write_err(reg_addr(regs[i], h), $urandom(), 4'hF);
        write_err(reg_addr(regs[i], h), '0, 4'hF);
        read_check(reg_addr(regs[i], h), previous);
      end
    end
  endtask

  task automatic test_unmapped();
    for (int w = 0; w < WORDS; w++) begin
      if (reg_at[0][w] < 0) begin
        read_err(APB_ADDR_W'(4 * w));
        write_err(APB_ADDR_W'(4 * w), '1, 4'hF);
      end
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (reg_at[1][w] < 0) begin
          read_err(head_addr(h, 4 * w));
          write_err(head_addr(h, 4 * w), '1, 4'hF);
        end
      end
      for (int block = NUM_HEADS + 1; block < 16; block++) begin
        read_err(APB_ADDR_W'(256 * block + 4 * w));
        write_err(APB_ADDR_W'(256 * block + 4 * w), $urandom(), 4'hF);
      end
    end
  endtask

  task automatic test_strobes();
    events_t e;
    foreach (regs[i]) begin
      if (regs[i].access == ACCESS_RO) continue;
      for (int h = 0; h < (regs[i].head ? NUM_HEADS : 1); h++) begin
        logic [ 3:0] strobe;
        logic [31:0] data;
        strobe = 4'($urandom_range(14, 0));
        data   = regs[i].access == ACCESS_RW ? legal_value(regs[i]) : '1;
        write_err(reg_addr(regs[i], h), data, strobe);
        write_err(reg_addr(regs[i], h), data, 4'h0);
      end
    end

    // A refused W1C, CLR or W1S has no effect
    e = '0;
    e.discard_count[0] = 1;
    e.drop_valid[0] = 1'b1;
    e.drop_records[0] = 3;
    pulse(e);
    write_ok(OFF_IRQ_ENABLE, '0);
    write_err(OFF_IRQ_STATUS, '1, 4'h7);
    read_check(OFF_IRQ_STATUS, 32'h100);
    write_err(head_addr(0, OFF_DISCARDED), 0, 4'hE);
    read_check(head_addr(0, OFF_DISCARDED), 1);
    write_err(head_addr(0, OFF_ARM), 1, 4'h1);
    read_check(head_addr(0, OFF_ARM), 0);
    write_ok(head_addr(0, OFF_DISCARDED), 0);
    write_ok(head_addr(0, OFF_DROP_TOTAL), 0);
    write_ok(OFF_IRQ_STATUS, '1);
  endtask

  task automatic test_ranges();
    for (int h = 0; h < NUM_HEADS; h++) begin
      logic [APB_ADDR_W-1:0] geometry;
      geometry = head_addr(h, OFF_GEOMETRY);

      write_err(head_addr(h, OFF_SCHED_WEIGHT), 0, 4'hF);
      write_err(head_addr(h, OFF_SCHED_WEIGHT), 32'h10, 4'hF);
      write_err(head_addr(h, OFF_EGRESS_WEIGHT), 0, 4'hF);
      write_ok(head_addr(h, OFF_SCHED_WEIGHT), 15);
      write_ok(head_addr(h, OFF_EGRESS_WEIGHT), 1);
      read_check(head_addr(h, OFF_SCHED_WEIGHT), 15);

      write_err(head_addr(h, OFF_POOL_SHARE), POOL_PAGES + 1, 4'hF);
      write_err(head_addr(h, OFF_POOL_SHARE), 511, 4'hF);
      write_ok(head_addr(h, OFF_POOL_SHARE), POOL_PAGES);
      read_check(head_addr(h, OFF_POOL_SHARE), POOL_PAGES);
      write_ok(head_addr(h, OFF_POOL_SHARE), 0);

      write_ok(geometry, hdr_geometry(MIN_ROWS, COLS_LIMIT));
      read_check(geometry, (MIN_ROWS << 16) | COLS_LIMIT);
      write_err(geometry, (MIN_ROWS << 16) | (COLS_LIMIT - 1), 4'hF);
      write_err(geometry, (MIN_ROWS << 16) | (MAX_COLS + 1), 4'hF);
      write_err(geometry, (MIN_ROWS << 16) | 2047, 4'hF);
      write_err(geometry, (MIN_ROWS << 16), 4'hF);
      write_err(geometry, ((MIN_ROWS - 1) << 16) | MAX_COLS, 4'hF);
      write_err(geometry, ((ROWS_LIMIT + 1) << 16) | MAX_COLS, 4'hF);
      write_err(geometry, (2047 << 16) | MAX_COLS, 4'hF);
      write_err(geometry, MAX_COLS, 4'hF);
      read_check(geometry, (MIN_ROWS << 16) | COLS_LIMIT);
      write_ok(geometry, hdr_geometry(ROWS_LIMIT, MAX_COLS));
      read_check(geometry, (ROWS_LIMIT << 16) | MAX_COLS);

      write_err(head_addr(h, OFF_MODE), 3, 4'hF);
      write_ok(head_addr(h, OFF_MODE), 2);
      read_check(head_addr(h, OFF_MODE), 2);

      write_err(head_addr(h, OFF_W_SHIFT), 14, 4'hF);
      write_err(head_addr(h, OFF_W_SHIFT), 15, 4'hF);
      write_ok(head_addr(h, OFF_W_SHIFT), 13);
      read_check(head_addr(h, OFF_W_SHIFT), 13);
    end

    // Address bits 1:0 are ignored
    write_ok(head_addr(0, OFF_CTRL) | 3, 1);
    read_check(head_addr(0, OFF_CTRL) | 2, 1);
    write_ok(head_addr(0, OFF_CTRL), 0);
  endtask

  task automatic test_live_controls();
    for (int h = 0; h < NUM_HEADS; h++) write_ok(head_addr(h, OFF_CTRL), 0);
    for (int h = 0; h < NUM_HEADS; h++) begin
      int unsigned sched;
      int unsigned egress;
      int unsigned share;
      sched  = $urandom_range(15, 1);
      egress = $urandom_range(15, 1);
      share  = $urandom_range(POOL_PAGES, 0);
      write_ok(head_addr(h, OFF_CTRL), 1);
      check(ctrl[h].enable == 1'b1, "ENABLE acts at once");
      write_ok(head_addr(h, OFF_SCHED_WEIGHT), sched);
      write_ok(head_addr(h, OFF_EGRESS_WEIGHT), egress);
      write_ok(head_addr(h, OFF_POOL_SHARE), share);
      check(
          ctrl[h].sched_weight == sched && ctrl[h].egress_weight == egress &&
                ctrl[h].pool_share == share,
          "live weights and share");
      for (int o = 0; o < NUM_HEADS; o++) begin
        if (o != h) check(ctrl[o].enable == 1'b0, "ENABLE of another head changed");
      end
      write_ok(head_addr(h, OFF_CTRL), 0);
    end
  endtask

  task automatic test_commit();
    events_t e;
    words_t  previous;
    for (int h = 0; h < NUM_HEADS; h++) begin
      words_t committed;
      logic [31:0] geometry;
      committed = m_committed[h];

      // No ARM, no commit
      write_shadow(h);
      check(geom_next[h] == bank_of(committed).geom, "geom_next_o follows the committed set");
      e = '0;
      e.commit[h] = 1'b1;
      pulse(e);
      check(class_cfg[h] == class_of(committed), "commit without ARM changed the committed set");

      // Armed commit
      write_ok(head_addr(h, OFF_ARM), 1);
      read_check(head_addr(h, OFF_ARM), 1);
      check(geom_next[h] == bank_of(m_word[h]).geom, "geom_next_o follows the armed shadow");
      previous = m_word[h];
      pulse(e);
      check(class_cfg[h] == class_of(previous), "armed commit");
      read_check(head_addr(h, OFF_ARM), 0);
      check(geom_next[h] == bank_of(previous).geom, "geom_next_o after commit");
      committed = previous;

      // A shadow write in the commit cycle waits for the next commit
      write_shadow(h);
      write_ok(head_addr(h, OFF_ARM), 1);
      previous = m_word[h];
      geometry =
          hdr_geometry($urandom_range(ROWS_LIMIT, MIN_ROWS), $urandom_range(MAX_COLS, COLS_LIMIT));
      meet = e;
      write_ok(head_addr(h, OFF_GEOMETRY), geometry);
      check(class_cfg[h] == class_of(previous), "commit beside a shadow write");
      check(geom_next[h] == bank_of(previous).geom, "geometry of a same-cycle write committed");
      read_check(head_addr(h, OFF_GEOMETRY), geometry);
      read_check(head_addr(h, OFF_ARM), 0);
      pulse(e);
      check(geom_next[h] == bank_of(previous).geom, "unarmed frame start committed");
      write_ok(head_addr(h, OFF_ARM), 1);
      pulse(e);
      check(geom_next[h].rows == geometry[26:16] && geom_next[h].cols == geometry[10:0],
            "held shadow write committed next time");

      // The same for the classifier fields
      write_ok(head_addr(h, OFF_ARM), 1);
      previous = m_word[h];
      meet = e;
      write_ok(head_addr(h, OFF_SATURATION), hdr_saturation(
               $urandom_range(1023, 0), $urandom_range(31, 0)));
      check(class_cfg[h] == class_of(previous), "SATURATION written in the commit cycle");
      write_ok(head_addr(h, OFF_ARM), 1);
      previous = m_word[h];
      meet = e;
      write_ok(head_addr(h, OFF_ITABLE0 + 4 * $urandom_range(15, 0)), $urandom());
      check(class_cfg[h] == class_of(previous), "ITABLE written in the commit cycle");

      // A W1S of ARM in the commit cycle keeps ARM set
      write_shadow(h);
      write_ok(head_addr(h, OFF_ARM), 1);
      previous = m_word[h];
      meet = e;
      write_ok(head_addr(h, OFF_ARM), 1);
      check(class_cfg[h] == class_of(previous), "commit beside an ARM write");
      read_check(head_addr(h, OFF_ARM), 1);
      write_shadow(h);
      previous = m_word[h];
      pulse(e);
      check(class_cfg[h] == class_of(previous), "second commit after ARM kept");
      read_check(head_addr(h, OFF_ARM), 0);

      // ARM set in the commit cycle while clear does not commit that cycle
      write_shadow(h);
      committed = m_committed[h];
      previous = m_word[h];
      meet = e;
      write_ok(head_addr(h, OFF_ARM), 1);
      check(class_cfg[h] == class_of(committed), "commit in the cycle ARM was set");
      read_check(head_addr(h, OFF_ARM), 1);
      pulse(e);
      check(class_cfg[h] == class_of(previous), "commit once ARM is set");

      // A W1S of zero in the commit cycle does not keep ARM
      write_ok(head_addr(h, OFF_ARM), 1);
      meet = e;
      write_ok(head_addr(h, OFF_ARM), 0);
      read_check(head_addr(h, OFF_ARM), 0);

      // Back-to-back frame starts commit once
      write_shadow(h);
      write_ok(head_addr(h, OFF_ARM), 1);
      previous = m_word[h];
      pulse(e);
      write_shadow(h);
      pulse(e);
      check(class_cfg[h] == class_of(previous), "second frame start without ARM");
    end
  endtask

  // Commit, frame-start copy and a bank load, one cycle each
  task automatic load_frame(input int unsigned head, input logic parity);
    events_t e;
    e = '0;
    e.commit[head] = 1'b1;
    pulse(e);
    e = '0;
    e.start_load[head] = 1'b1;
    pulse(e);
    e = '0;
    e.bank_load[head] = 1'b1;
    e.bank_load_parity[head] = parity;
    pulse(e);
  endtask

  task automatic test_bank_load();
    events_t e;
    for (int h = 0; h < NUM_HEADS; h++) begin
      words_t first;
      words_t second;
      words_t third;
      words_t fourth;
      bank_cfg_t other;
      other = bank[h][1];

      write_shadow(h);
      write_ok(head_addr(h, OFF_ARM), 1);
      first = m_word[h];
      load_frame(h, 1'b0);
      check(start_geom[h] == bank_of(first).geom, "start copy");
      check(bank[h][0] == bank_of(first), "bank 0 load");
      check(bank[h][1] == other, "bank 1 changed by a bank 0 load");

      write_shadow(h);
      write_ok(head_addr(h, OFF_ARM), 1);
      second = m_word[h];
      load_frame(h, 1'b1);
      check(bank[h][1] == bank_of(second), "bank 1 load");
      check(bank[h][0] == bank_of(first), "bank 0 changed by a bank 1 load");

      // A start load in the commit cycle takes the set committed before it
      write_shadow(h);
      write_ok(head_addr(h, OFF_ARM), 1);
      third = m_word[h];
      e = '0;
      e.commit[h] = 1'b1;
      e.start_load[h] = 1'b1;
      pulse(e);
      check(class_cfg[h] == class_of(third), "commit beside a start load");
      check(start_geom[h] == bank_of(second).geom, "start load beside a commit");
      e = '0;
      e.bank_load[h] = 1'b1;
      e.bank_load_parity[h] = 1'b0;
      pulse(e);
      check(bank[h][0] == bank_of(second), "bank load after a start load beside a commit");

      // A commit between the start load and the bank load stays out of the bank
      e = '0;
      e.start_load[h] = 1'b1;
      pulse(e);
      write_shadow(h);
      write_ok(head_addr(h, OFF_ARM), 1);
      fourth = m_word[h];
      e = '0;
      e.commit[h] = 1'b1;
      pulse(e);
      check(class_cfg[h] == class_of(fourth), "commit after a start load");
      check(start_geom[h] == bank_of(third).geom, "start copy changed by a commit");
      e = '0;
      e.bank_load[h] = 1'b1;
      e.bank_load_parity[h] = 1'b1;
      pulse(e);
      check(bank[h][1] == bank_of(third), "bank load took the set committed after the start load");

      // A bank load in the start-load cycle takes the copy before it
      e = '0;
      e.start_load[h] = 1'b1;
      e.bank_load[h] = 1'b1;
      e.bank_load_parity[h] = 1'b0;
      pulse(e);
      check(bank[h][0] == bank_of(third), "bank load beside a start load");
      check(start_geom[h] == bank_of(fourth).geom, "start load beside a bank load");
      e = '0;
      e.bank_load[h] = 1'b1;
      e.bank_load_parity[h] = 1'b0;
      pulse(e);
      check(bank[h][0] == bank_of(fourth), "bank load of the newer copy");
      for (int o = 0; o < NUM_HEADS; o++) begin
        if (o != h) check(class_cfg[o] == class_of(m_committed[o]), "other head committed");
      end
    end

    // Entry placement through the header macros
    for (int k = 0; k < KERNEL_ENTRIES; k += 5) begin
      int unsigned shift;
      int unsigned address;
      logic [7:0] coef;
      for (int i = 0; i < 6; i++) write_ok(head_addr(0, OFF_KERNEL0 + 4 * i), 0);
      for (int i = 0; i < 4; i++) write_ok(head_addr(0, OFF_WTABLE0 + 4 * i), 0);
      for (int i = 0; i < 16; i++) write_ok(head_addr(0, OFF_ITABLE0 + 4 * i), 0);
      coef = 8'($urandom_range(255, 1));
      address = hdr_coef_address(OFF_KERNEL0, k, shift);
      write_ok(head_addr(0, address), 32'(coef) << shift);
      address = hdr_coef_address(OFF_WTABLE0, k % WTABLE_ENTRIES, shift);
      write_ok(head_addr(0, address), 32'(coef) << shift);
      address = hdr_itable_address(k, shift);
      write_ok(head_addr(0, address), 32'(coef) << shift);
      write_ok(head_addr(0, OFF_ARM), 1);
      load_frame(0, 1'b0);
      check(bank[0][0].kernel == (192'(coef) << (8 * k)), $sformatf("kernel entry %0d", k));
      check(bank[0][0].wtable == (128'(coef) << (8 * (k % WTABLE_ENTRIES))), $sformatf(
            "w table entry %0d", k % WTABLE_ENTRIES));
      check(class_cfg[0].itable == (384'(coef) << (12 * k)), $sformatf("itable entry %0d", k));
    end
  endtask

  task automatic test_counters();
    events_t e;
    for (int h = 0; h < NUM_HEADS; h++) begin
      for (int c = 1; c <= CAUSES; c++) begin
        e = '0;
        e.err_valid[h] = 1'b1;
        e.err_cause[h] = cause_e'(c);
        repeat (c + 1) pulse(e);
      end
      for (int c = 1; c <= CAUSES; c++) read_check(head_addr(h, OFF_ERR_BASE + 4 * c), c + 1);

      e = '0;
      e.discard_count[h] = 1;
      repeat (5) pulse(e);
      read_check(head_addr(h, OFF_DISCARDED), 5);

      e = '0;
      e.drop_valid[h] = 1'b1;
      e.drop_records[h] = 3;
      pulse(e);
      e.drop_records[h] = 7;
      pulse(e);
      e.drop_valid[h] = 1'b0;
      pulse(e);
      read_check(head_addr(h, OFF_DROP_TOTAL), 10);

      // A read in the cycle of an event returns the old count
      e = '0;
      e.discard_count[h] = 1;
      meet = e;
      read_check(head_addr(h, OFF_DISCARDED), 5);
      read_check(head_addr(h, OFF_DISCARDED), 6);

      // Several discards in one cycle count at once
      e.discard_count[h] = ECHO_CNT_W'(ECHOES + 1);
      pulse(e);
      read_check(head_addr(h, OFF_DISCARDED), 6 + ECHOES + 1);

      // Clearing writes, alone and with an event in the same cycle
      write_ok(head_addr(h, OFF_DISCARDED), $urandom());
      read_check(head_addr(h, OFF_DISCARDED), 0);
      e.discard_count[h] = 1;
      meet = e;
      write_ok(head_addr(h, OFF_DISCARDED), $urandom());
      read_check(head_addr(h, OFF_DISCARDED), 1);
      e.discard_count[h] = ECHO_CNT_W'(ECHOES + 1);
      meet = e;
      write_ok(head_addr(h, OFF_DISCARDED), $urandom());
      read_check(head_addr(h, OFF_DISCARDED), ECHOES + 1);
      write_ok(head_addr(h, OFF_DISCARDED), 0);

      e = '0;
      e.drop_valid[h] = 1'b1;
      e.drop_records[h] = 5;
      meet = e;
      write_ok(head_addr(h, OFF_DROP_TOTAL), 0);
      read_check(head_addr(h, OFF_DROP_TOTAL), 5);
      write_ok(head_addr(h, OFF_DROP_TOTAL), 0);
      read_check(head_addr(h, OFF_DROP_TOTAL), 0);

      e = '0;
      e.err_valid[h] = 1'b1;
      e.err_cause[h] = CAUSE_TRUNCATED;
      meet = e;
      write_ok(head_addr(h, OFF_ERR_BASE + 4 * CAUSE_TRUNCATED), 0);
      read_check(head_addr(h, OFF_ERR_BASE + 4 * CAUSE_TRUNCATED), 1);
      meet = e;
      write_ok(head_addr(h, OFF_ERR_BASE + 4 * CAUSE_OVERFLOW), 0);
      read_check(head_addr(h, OFF_ERR_BASE + 4 * CAUSE_OVERFLOW), 0);
      read_check(head_addr(h, OFF_ERR_BASE + 4 * CAUSE_TRUNCATED), 2);
      for (int c = 1; c <= CAUSES; c++) write_ok(head_addr(h, OFF_ERR_BASE + 4 * c), 0);
    end
    write_ok(OFF_IRQ_STATUS, '1);
  endtask

  task automatic test_saturation();
    events_t e;

    // 16-bit counters, every cause on every head
    for (int round = 0; round < CAUSES; round++) begin
      e = '0;
      for (int h = 0; h < NUM_HEADS; h++) begin
        e.err_valid[h] = 1'b1;
        e.err_cause[h] = cause_e'((round + h) % CAUSES + 1);
      end
      ev = e;
      idle(65535 + 3);
      ev = '0;
    end
    for (int h = 0; h < NUM_HEADS; h++) begin
      for (int c = 1; c <= CAUSES; c++) read_check(head_addr(h, OFF_ERR_BASE + 4 * c), 16'hFFFF);
      for (int c = 1; c <= CAUSES; c++) write_ok(head_addr(h, OFF_ERR_BASE + 4 * c), 0);
    end

    // Carries out of the low byte of DROP_TOTAL, into one and into all upper bytes
    dut.g_head[0].u_head.drop_total_q = 32'h0001_23FC;
    m_drop_total[0] = 32'h0001_23FC;
    e = '0;
    e.drop_valid[0] = 1'b1;
    e.drop_records[0] = 7;
    pulse(e);
    read_check(head_addr(0, OFF_DROP_TOTAL), 32'h0001_2403);
    dut.g_head[0].u_head.drop_total_q = 32'h7FFF_FFFD;
    m_drop_total[0] = 32'h7FFF_FFFD;
    e.drop_records[0] = 4;
    pulse(e);
    read_check(head_addr(0, OFF_DROP_TOTAL), 32'h8000_0001);
    write_ok(head_addr(0, OFF_DROP_TOTAL), 0);

    // 32-bit counters, preloaded near the top
    dut.g_head[0].u_head.discarded_q = 32'hFFFF_FFFD;
    m_discarded[0] = 32'hFFFF_FFFD;
    dut.g_head[0].u_head.drop_total_q = 32'hFFFF_FFF0;
    m_drop_total[0] = 32'hFFFF_FFF0;
    read_check(head_addr(0, OFF_DISCARDED), 32'hFFFF_FFFD);
    read_check(head_addr(0, OFF_DROP_TOTAL), 32'hFFFF_FFF0);
    e = '0;
    e.discard_count[0] = 1;
    e.drop_valid[0] = 1'b1;
    e.drop_records[0] = 7;
    pulse(e);
    read_check(head_addr(0, OFF_DROP_TOTAL), 32'hFFFF_FFF7);
    pulse(e);
    read_check(head_addr(0, OFF_DROP_TOTAL), 32'hFFFF_FFFE);
    read_check(head_addr(0, OFF_DISCARDED), 32'hFFFF_FFFF);
    repeat (3) pulse(e);
    read_check(head_addr(0, OFF_DISCARDED), 32'hFFFF_FFFF);
    read_check(head_addr(0, OFF_DROP_TOTAL), 32'hFFFF_FFFF);
    write_ok(head_addr(0, OFF_DISCARDED), 0);
    write_ok(head_addr(0, OFF_DROP_TOTAL), 0);

    // A count of several beats that passes the top saturates
    dut.g_head[0].u_head.discarded_q = 32'hFFFF_FFFC;
    m_discarded[0] = 32'hFFFF_FFFC;
    e = '0;
    e.discard_count[0] = ECHO_CNT_W'(ECHOES + 1);
    pulse(e);
    read_check(head_addr(0, OFF_DISCARDED),
               (ECHOES + 1 > 3) ? 32'hFFFF_FFFF : 32'hFFFF_FFFC + 32'(ECHOES + 1));
    pulse(e);
    read_check(head_addr(0, OFF_DISCARDED), 32'hFFFF_FFFF);
    write_ok(head_addr(0, OFF_DISCARDED), 0);
    write_ok(OFF_IRQ_STATUS, '1);
  endtask

  task automatic test_statistics();
    events_t e;
    for (int h = 0; h < NUM_HEADS; h++) begin
      frame_stats_t stats;
      logic [31:0] count;
      read(head_addr(h, OFF_FRAME_COUNT), count);

      e = '0;
      e.pub_valid = 1'b1;
      e.pub_eof.head = HEAD_W'(h);
      e.pub_eof.cause = CAUSE_NONE;
      e.pub_eof.parity = 1'($urandom());
      e.pub_eof.had_work = 1'($urandom());
      e.pub_eof.stats = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      stats = e.pub_eof.stats;
      pulse(e);
      read_check(head_addr(h, OFF_FRAME_COUNT), hdr_frame_count(count[15:0] + 1, 0, 0));
      read_check(head_addr(h, 'hC4), 32'(stats.echoes_in));
      read_check(head_addr(h, 'hC8), 32'(stats.sat_pixels));
      read_check(head_addr(h, 'hCC), 32'(stats.ghosts_flagged));
      read_check(head_addr(h, 'hD0), 32'(stats.ghosts_removed));
      read_check(head_addr(h, 'hD4), 32'(stats.admitted));
      read_check(head_addr(h, 'hD8), 32'(stats.drop_ghost));
      read_check(head_addr(h, 'hDC), 32'(stats.drop_pixel));
      read_check(head_addr(h, 'hE0), 32'(stats.drop_abort));
      read_check(OFF_IRQ_STATUS, 1 << h);
      for (int o = 0; o < NUM_HEADS; o++) begin
        if (o != h) read_check(head_addr(o, OFF_FRAME_COUNT), m_frame_count[o]);
      end

      // Aborted frame, then a read that meets the next publication
      e.pub_eof.cause = CAUSE_TRUNCATED;
      e.pub_eof.stats.echoes_in = 24'h123456;
      pulse(e);
      read_check(head_addr(h, OFF_FRAME_COUNT), hdr_frame_count(count[15:0] + 2, 1, CAUSE_TRUNCATED
                 ));
      read_check(head_addr(h, OFF_ST_ECHOES_IN), 24'h123456);
      e.pub_eof.cause = CAUSE_NONE;
      e.pub_eof.stats.echoes_in = 24'hABCDEF;
      meet = e;
      read_check(head_addr(h, OFF_ST_ECHOES_IN), 24'h123456);
      read_check(head_addr(h, OFF_ST_ECHOES_IN), 24'hABCDEF);
      read_check(head_addr(h, OFF_FRAME_COUNT), hdr_frame_count(count[15:0] + 3, 0, 0));
      write_ok(OFF_IRQ_STATUS, '1);
    end

    // Frame count wraps to zero
    begin
      logic [31:0] count;
      read(head_addr(0, OFF_FRAME_COUNT), count);
      e = '0;
      e.pub_valid = 1'b1;
      ev = e;
      idle(32'h10000 - count[15:0]);
      ev = '0;
      read_check(head_addr(0, OFF_FRAME_COUNT), 0);
      write_ok(OFF_IRQ_STATUS, '1);
    end
  endtask

  task automatic test_interrupts();
    events_t e;
    write_ok(OFF_IRQ_ENABLE, '1);
    read_check(OFF_IRQ_ENABLE, irq_mask);
    write_ok(OFF_IRQ_ENABLE, 0);

    for (int h = 0; h < NUM_HEADS; h++) begin
      for (int g = 0; g < 3; g++) begin
        logic [31:0] bit_mask;
        bit_mask = hdr_irq_bit(g, h);
        e = '0;
        case (g)
          0: begin
            e.pub_valid = 1'b1;
            e.pub_eof.head = HEAD_W'(h);
          end
          1: begin
            e.err_valid[h] = 1'b1;
            e.err_cause[h] = CAUSE_EXTRA_ECHO;
          end
          default: begin
            e.drop_valid[h]   = 1'b1;
            e.drop_records[h] = 1;
          end
        endcase

        // Status without enable
        pulse(e);
        read_check(OFF_IRQ_STATUS, bit_mask);
        check(irq === 1'b0, "irq_o with the bit disabled");
        write_ok(OFF_IRQ_ENABLE, bit_mask);
        check(irq === 1'b1, "irq_o once enabled");
        write_ok(OFF_IRQ_ENABLE, ~bit_mask);
        check(irq === 1'b0, "irq_o with other bits enabled");
        write_ok(OFF_IRQ_ENABLE, bit_mask);

        // A write of zero and a clear of other bits leave it
        write_ok(OFF_IRQ_STATUS, 0);
        write_ok(OFF_IRQ_STATUS, ~bit_mask);
        read_check(OFF_IRQ_STATUS, bit_mask);
        check(irq === 1'b1, "irq_o after clearing other bits");

        // W1C that meets a new event of the same bit
        meet = e;
        write_ok(OFF_IRQ_STATUS, bit_mask);
        read_check(OFF_IRQ_STATUS, bit_mask);
        check(irq === 1'b1, "irq_o after a W1C that met an event");
        write_ok(OFF_IRQ_STATUS, bit_mask);
        read_check(OFF_IRQ_STATUS, 0);
        check(irq === 1'b0, "irq_o after W1C");

        // A new event raises irq_o one cycle after it
        ev = e;
        @(negedge clk);
        ev = '0;
        check(irq === 1'b1, "irq_o one cycle after the event");
        write_ok(OFF_IRQ_STATUS, bit_mask);
        write_ok(OFF_IRQ_ENABLE, 0);
      end
    end

    // The disable cause counts but raises no head error
    for (int h = 0; h < NUM_HEADS; h++) begin
      e = '0;
      e.err_valid[h] = 1'b1;
      e.err_cause[h] = CAUSE_DISABLE;
      pulse(e);
      read_check(OFF_IRQ_STATUS, 0);
      for (int c = 1; c < CAUSES; c++) begin
        e.err_cause[h] = cause_e'(c);
        pulse(e);
        read_check(OFF_IRQ_STATUS, 1 << (4 + h));
        write_ok(OFF_IRQ_STATUS, '1);
      end
      for (int c = 1; c <= CAUSES; c++) write_ok(head_addr(h, OFF_ERR_BASE + 4 * c), 0);
    end
  endtask

  task automatic test_status();
    repeat (4) begin
      for (int h = 0; h < NUM_HEADS; h++) ingress_status[h] = 2'($urandom());
      for (int h = 0; h < NUM_HEADS; h++)
      read_check(head_addr(h, OFF_STATUS), 32'(ingress_status[h]));
    end
    ingress_status = '0;
  endtask

  task automatic test_reset_in_traffic();
    events_t e;
    logic [31:0] rdata;
    bit error;

    // Leave state behind: configuration, ARM, counters, statistics, interrupt
    write_shadow(0);
    write_ok(head_addr(0, OFF_ARM), 1);
    write_ok(head_addr(0, OFF_CTRL), 1);
    write_ok(OFF_IRQ_ENABLE, '1);
    e = '0;
    e.discard_count[0] = ECHO_CNT_W'(ECHOES + 1);
    e.err_valid[0] = 1'b1;
    e.err_cause[0] = CAUSE_SHORT_LINE;
    e.pub_valid = 1'b1;
    pulse(e);
    check(irq === 1'b1, "irq_o set ahead of the reset");

    // Reset between clock edges in the middle of an access and of events
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = head_addr(0, OFF_GEOMETRY);
    pwdata = hdr_geometry(MIN_ROWS, COLS_LIMIT);
    pstrb = 4'hF;
    ev = e;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready === 1'b1 && irq === 1'b1, "pready and irq_o high as reset comes");
    #2;
    rst_n = 1'b0;
    #1;
    check(pready === 1'b0 && irq === 1'b0 && pslverr === 1'b0, "outputs at reset");
    idle(2);
    psel = 1'b0;
    penable = 1'b0;
    idle(1);
    ev = '0;
    rst_n = 1'b1;

    // An access in the first cycle after reset
    apb(0, head_addr(0, OFF_GEOMETRY), 0, 0, rdata, error);
    check(!error && rdata == ((128 << 16) | MAX_COLS), "first access after reset");
    test_reset_values();
  endtask

  // Discards through the ingress, with cycles counted from origin
  task automatic at_cycle(input int unsigned origin, input int unsigned n);
    check(cycle <= origin + n, $sformatf("cycle %0d already passed", n));
    while (cycle < origin + n) @(negedge clk);
  endtask

  task automatic front_beat(input int unsigned origin, input int unsigned n,
                            input logic frame_start);
    echo_t echo;
    at_cycle(origin, n);
    echo = '0;
    echo.valid = 1'b1;
    echo.amp = AMP_W'($urandom());
    echo.range = RANGE_W'($urandom());
    front_tvalid = 1'b1;
    front_tdata = {1'b0, echo};
    front_tuser = {frame_start, 2'b00};
    @(negedge clk);
    front_tvalid = 1'b0;
  endtask

  // A frame start and ECHOES - 1 more beats fill a pixel, so the beat at
  // last_cycle is an extra echo
  task automatic front_extra_echo(input int unsigned origin, input int unsigned last_cycle);
    for (int unsigned i = 0; i <= ECHOES; i++) begin
      front_beat(origin, last_cycle - ECHOES + i, i == 0);
    end
  endtask

  task automatic test_discard_timing();
    int unsigned origin;
    front_on = 1'b1;

    // ENABLE acts at 5, the extra echo arrives at 14 and its event cycle is 16,
    // so a clear that acts at 17 leaves nothing to count
    origin   = cycle;
    at_cycle(origin, 4);
    write_ok(head_addr(0, OFF_CTRL), 1);
    front_extra_echo(origin, 14);
    at_cycle(origin, 16);
    write_ok(head_addr(0, OFF_DISCARDED), 0);
    at_cycle(origin, 39);
    read_check(head_addr(0, OFF_DISCARDED), 0);

    // The same abort at 64, then a valid beat every cycle up to 159. The clear
    // acts at 110, the event cycle of the beat at 108, and keeps that beat's
    // count, so the beats from 108 to 159 remain.
    origin = cycle;
    fork
      begin
        front_extra_echo(origin, 64);
        for (int unsigned n = 65; n <= 159; n++) front_beat(origin, n, 1'b0);
      end
      begin
        at_cycle(origin, 109);
        write_ok(head_addr(0, OFF_DISCARDED), 0);
      end
    join
    at_cycle(origin, 199);
    read_check(head_addr(0, OFF_DISCARDED), 52);

    // Both aborts were counted once each
    read_check(head_addr(0, OFF_ERR_BASE + 4 * CAUSE_EXTRA_ECHO), 2);

    write_ok(head_addr(0, OFF_CTRL), 0);
    idle(4);
    front_on = 1'b0;
    write_ok(head_addr(0, OFF_DISCARDED), 0);
    for (int c = 1; c <= CAUSES; c++) write_ok(head_addr(0, OFF_ERR_BASE + 4 * c), 0);
    write_ok(OFF_IRQ_STATUS, '1);
  endtask

  // Random mix against the model
  bit random_running = 0;

  task automatic test_random();
    random_running = 1;
    fork
      begin : events
        while (random_running) begin
          events_t e;
          e = '0;
          for (int h = 0; h < NUM_HEADS; h++) begin
            e.commit[h] = $urandom_range(9, 0) == 0;
            e.start_load[h] = $urandom_range(9, 0) == 0;
            e.bank_load[h] = $urandom_range(9, 0) == 0;
            e.bank_load_parity[h] = 1'($urandom());
            e.err_valid[h] = $urandom_range(9, 0) == 0;
            e.err_cause[h] = cause_e'($urandom_range(CAUSES, 1));
            e.discard_count[h] = $urandom_range(4, 0) == 0 ?
                ECHO_CNT_W'($urandom_range(ECHOES + 1, 1)) : '0;
            e.drop_valid[h] = $urandom_range(9, 0) == 0;
            e.drop_records[h] = ECHO_CNT_W'($urandom());
            if ($urandom_range(19, 0) == 0) ingress_status[h] = 2'($urandom());
          end
          e.pub_valid = $urandom_range(19, 0) == 0;
          e.pub_eof.head = HEAD_W'($urandom_range(NUM_HEADS - 1, 0));
          e.pub_eof.parity = 1'($urandom());
          e.pub_eof.had_work = 1'($urandom());
          e.pub_eof.cause = cause_e'($urandom_range(CAUSES, 0));
          e.pub_eof.stats = {
            $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
          };
          ev = e;
          @(negedge clk);
        end
      end
      begin : accesses
        for (int n = 0; n < RANDOM_ACCESSES; n++) begin
          logic [APB_ADDR_W-1:0] addr;
          logic [31:0] data;
          logic [3:0] strobe;
          logic [31:0] rdata;
          bit error;
          int pick;
          int unsigned head;
          pick = $urandom_range(99, 0);
          head = $urandom_range(NUM_HEADS - 1, 0);
          if (pick < 10) begin
            addr = head_addr(head, OFF_ARM);
            data = 1;
          end else if (pick < 85) begin
            reg_info_t r;
            r = regs[$urandom_range(regs.size()-1, 0)];
            addr = reg_addr(r, head);
            data = $urandom_range(3, 0) == 0 ? $urandom() : legal_value(r);
          end else begin
            addr = APB_ADDR_W'($urandom());
            data = $urandom();
          end
          strobe = $urandom_range(9, 0) == 0 ? 4'($urandom()) : 4'hF;
          apb(1'($urandom()), addr, data, strobe, rdata, error);
          if ($urandom_range(3, 0) == 0) idle($urandom_range(2, 1));
        end
        random_running = 0;
      end
    join
    ev = '0;
    ingress_status = '0;
    @(negedge clk);
  endtask

  initial begin
    build_table();
    model_reset();
    model_ready = 1;
    idle(2);
    reset_block();

    test_header();
    test_reset_values();
    test_read_write();
    test_read_only();
    test_unmapped();
    test_strobes();
    test_ranges();
    test_live_controls();
    test_commit();
    test_bank_load();
    test_counters();
    test_discard_timing();
    test_statistics();
    test_interrupts();
    test_status();
    test_saturation();
    test_random();
    test_reset_in_traffic();

    if (errors == 0) begin
      $display("PASS tb_bsu_regfile NUM_HEADS=%0d MAX_COLS=%0d ECHOES=%0d KERNEL_RADIUS=%0d",
               NUM_HEADS, MAX_COLS, ECHOES, KERNEL_RADIUS);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_bsu_regfile: %0d errors", errors);
    end
  end

endmodule
