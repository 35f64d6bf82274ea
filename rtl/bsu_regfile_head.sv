// Register bank of one head: live controls, configuration, frame banks, counters.
// Software writes the shadow set and sets ARM. On each accepted frame start the
// ingress pulses commit_i, and if ARM is set we copy the whole shadow into the
// committed set. The window former copies the committed set aside as it takes the
// frame-start pixel and later loads a frame bank from that copy, so every stage
// after the classifier reads values that belong to its frame.

`include "bsu_assert.svh"

module bsu_regfile_head
  import bsu_pkg::*;
#(
    parameter  int unsigned NUM_HEADS     = 2,
    parameter  int unsigned MAX_COLS      = 512,
    parameter  int unsigned ECHOES        = 3,
    parameter  int unsigned KERNEL_RADIUS = 2,
    localparam int unsigned WORD_W        = 6
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use the reset in disable iff, which counts as a synchronous use.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Register access
    input  logic                  access_i,
    input  logic                  write_i,
    input  logic [    WORD_W-1:0] word_i,
    input  logic [APB_DATA_W-1:0] wdata_i,
    input  logic                  strobe_full_i,
    output logic [APB_DATA_W-1:0] rdata_o,
    output logic                  error_o,

    // Configuration
    output head_ctrl_t       ctrl_o,
    input  logic             commit_i,
    output geom_t            geom_next_o,
    output class_cfg_t       class_cfg_o,
    input  logic             start_load_i,
    output geom_t            start_geom_o,
    input  logic             bank_load_i,
    input  logic             bank_load_parity_i,
    output bank_cfg_t  [1:0] bank_o,

    // Events and status
    input logic                          err_valid_i,
    input cause_e                        err_cause_i,
    input logic         [ECHO_CNT_W-1:0] discard_count_i,
    input logic         [           1:0] status_i,
    input logic                          publish_i,
    input cause_e                        publish_cause_i,
    input frame_stats_t                  publish_stats_i,
    input logic                          drop_valid_i,
    input logic         [ECHO_CNT_W-1:0] drop_records_i
);

  localparam int unsigned WORDS = 2 ** WORD_W;
  localparam int unsigned POOL_PAGES = pool_pages(NUM_HEADS);
  localparam int unsigned MIN_ROWS = 2 * KERNEL_RADIUS + 1;
  localparam int unsigned RESET_ROWS = 128;
  localparam int unsigned MAX_W_SHIFT = RANGE_W - 1;
  localparam int unsigned KERNEL_WORDS = KERNEL_ENTRIES / 4;
  localparam int unsigned WTABLE_WORDS = WTABLE_ENTRIES / 4;
  localparam int unsigned ITABLE_WORDS = ITABLE_ENTRIES / 2;
  localparam int unsigned ERROR_COUNTERS = 7;
  localparam int unsigned ERROR_COUNT_W = 16;
  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned DROP_LOW_W = 8;
  localparam int unsigned FRAME_COUNT_W = 16;
  localparam int unsigned DISCARD_MAX = ECHOES + 1;

  // Word offsets of the head block
  localparam int unsigned CTRL = 'h00 / 4;
  localparam int unsigned ARM = 'h04 / 4;
  localparam int unsigned STATUS = 'h08 / 4;
  localparam int unsigned SCHED_WEIGHT = 'h0C / 4;
  localparam int unsigned EGRESS_WEIGHT = 'h10 / 4;
  localparam int unsigned POOL_SHARE = 'h14 / 4;
  localparam int unsigned DROP_TOTAL = 'h18 / 4;
  localparam int unsigned DISCARDED = 'h1C / 4;
  localparam int unsigned GEOMETRY = 'h20 / 4;
  localparam int unsigned MODE = 'h24 / 4;
  localparam int unsigned SATURATION = 'h28 / 4;
  localparam int unsigned T_MIN = 'h2C / 4;
  localparam int unsigned MARGIN = 'h30 / 4;
  localparam int unsigned RANGE_GATE = 'h34 / 4;
  localparam int unsigned W_SHIFT = 'h38 / 4;
  localparam int unsigned KERNEL0 = 'h40 / 4;
  localparam int unsigned WTABLE0 = 'h58 / 4;
  localparam int unsigned ITABLE0 = 'h80 / 4;
  localparam int unsigned FRAME_COUNT = 'hC0 / 4;
  localparam int unsigned ST_ECHOES_IN = 'hC4 / 4;
  localparam int unsigned ST_SAT_PIXELS = 'hC8 / 4;
  localparam int unsigned ST_GHOSTS_FLAGGED = 'hCC / 4;
  localparam int unsigned ST_GHOSTS_REMOVED = 'hD0 / 4;
  localparam int unsigned ST_ADMITTED = 'hD4 / 4;
  localparam int unsigned ST_DROP_GHOST = 'hD8 / 4;
  localparam int unsigned ST_DROP_PIXEL = 'hDC / 4;
  localparam int unsigned ST_DROP_ABORT = 'hE0 / 4;
  localparam int unsigned ERR_EXTRA_ECHO = 'hE4 / 4;

  // Fields that do not start at bit 0
  localparam int unsigned GEOMETRY_ROWS_LSB = 16;
  localparam int unsigned SATURATION_WIDTH_LSB = 16;
  localparam int unsigned ITABLE_ODD_LSB = 16;
  localparam int unsigned MODE_W = $bits(mode_e);

  // Reset configuration
  localparam head_ctrl_t RESET_CTRL = '{
      enable: 1'b0,
      sched_weight: WEIGHT_W'(1),
      egress_weight: WEIGHT_W'(1),
      pool_share: PAGE_CNT_W'(POOL_PAGES / NUM_HEADS)
  };

  localparam class_cfg_t RESET_CLASS = '{itable: '0, width_sat: '1, amp_sat: '1};

  localparam bank_cfg_t RESET_BANK = '{
      geom: '{rows: COUNT_W'(RESET_ROWS), cols: COUNT_W'(MAX_COLS)},
      mode: MODE_OFF,
      kernel: '0,
      wtable: '0,
      t_min: TMIN_W'('h100),
      margin: MARGIN_W'('h10),
      range_gate: RANGE_W'(64),
      w_shift: WSHIFT_W'(2)
  };

  // Register map attributes
  function automatic logic [WORDS-1:0] word_range(input int unsigned first,
                                                  input int unsigned count);
    logic [WORDS-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < count; i++) mask[first+i] = 1'b1;
    return mask;
  endfunction

  localparam logic [WORDS-1:0] CONFIG_MAP = word_range(CTRL, W_SHIFT - CTRL + 1);
  localparam logic [WORDS-1:0] COEF_MAP = word_range(KERNEL0, KERNEL_WORDS + WTABLE_WORDS);
  localparam logic [WORDS-1:0] ITABLE_MAP = word_range(ITABLE0, ITABLE_WORDS);
  localparam logic [WORDS-1:0] STAT_MAP = word_range(FRAME_COUNT, ERR_EXTRA_ECHO - FRAME_COUNT);
  localparam logic [WORDS-1:0] ERROR_MAP = word_range(ERR_EXTRA_ECHO, ERROR_COUNTERS);
  localparam logic [WORDS-1:0] MAPPED = CONFIG_MAP | COEF_MAP | ITABLE_MAP | STAT_MAP | ERROR_MAP;
  localparam logic [WORDS-1:0] READ_ONLY = word_range(STATUS, 1) | STAT_MAP;

  head_ctrl_t ctrl_d;
  head_ctrl_t ctrl_q;
  logic arm_set;
  logic arm_q;
  class_cfg_t shadow_class_d;
  class_cfg_t shadow_class_q;
  bank_cfg_t shadow_bank_d;
  bank_cfg_t shadow_bank_q;
  class_cfg_t committed_class_q;
  bank_cfg_t committed_bank_q;
  bank_cfg_t start_bank_q;
  bank_cfg_t [1:0] bank_q;
  logic commit_take;

  logic [ERROR_COUNTERS-1:0][ERROR_COUNT_W-1:0] error_count_d;
  logic [ERROR_COUNTERS-1:0][ERROR_COUNT_W-1:0] error_count_q;
  logic [ERROR_COUNTERS-1:0] error_hit;
  logic [TOTAL_W-1:0] discarded_d;
  logic [TOTAL_W-1:0] discarded_q;
  logic [TOTAL_W:0] discarded_sum;
  logic [TOTAL_W-1:0] drop_total_d;
  logic [TOTAL_W-1:0] drop_total_q;
  logic [DROP_LOW_W:0] drop_low_sum;
  logic [TOTAL_W-DROP_LOW_W-1:0] drop_high_next;
  logic drop_high_full;

  logic [FRAME_COUNT_W-1:0] frame_count_q;
  logic last_aborted_q;
  cause_e last_cause_q;
  frame_stats_t stats_q;

  logic [WORDS-1:0][APB_DATA_W-1:0] read_word;
  logic [WORDS-1:0] write_word;
  logic [KERNEL_WORDS-1:0][APB_DATA_W-1:0] kernel_words;
  logic [WTABLE_WORDS-1:0][APB_DATA_W-1:0] wtable_words;
  logic write_en;
  logic write_refused;
  logic in_range;

  // Write fields
  logic [COUNT_W-1:0] write_cols;
  logic [COUNT_W-1:0] write_rows;

  assign write_cols = wdata_i[COUNT_W-1:0];
  assign write_rows = wdata_i[GEOMETRY_ROWS_LSB+:COUNT_W];

  // Range checks
  always_comb begin
    in_range = 1'b1;
    unique case (word_i)
      WORD_W'(SCHED_WEIGHT), WORD_W'(EGRESS_WEIGHT): in_range = wdata_i[WEIGHT_W-1:0] != '0;
      WORD_W'(POOL_SHARE): in_range = wdata_i[PAGE_CNT_W-1:0] <= PAGE_CNT_W'(POOL_PAGES);
      WORD_W'(GEOMETRY): begin
        in_range = (write_cols >= COUNT_W'(MIN_COLS)) && (write_cols <= COUNT_W'(MAX_COLS)) &&
            (write_rows >= COUNT_W'(MIN_ROWS)) && (write_rows <= COUNT_W'(MAX_ROWS));
      end
      WORD_W'(MODE): in_range = wdata_i[MODE_W-1:0] <= MODE_REMOVE;
      WORD_W'(W_SHIFT): in_range = wdata_i[WSHIFT_W-1:0] <= WSHIFT_W'(MAX_W_SHIFT);
      default: in_range = 1'b1;
    endcase
  end

  assign write_refused = READ_ONLY[word_i] || !strobe_full_i || !in_range;
  assign error_o = !MAPPED[word_i] || (write_i && write_refused);
  assign write_en = access_i && write_i && !error_o;
  assign write_word = write_en ? (WORDS'(1) << word_i) : '0;

  // Read words
  assign kernel_words = shadow_bank_q.kernel;
  assign wtable_words = shadow_bank_q.wtable;

  always_comb begin
    read_word = '0;
    read_word[CTRL] = APB_DATA_W'(ctrl_q.enable);
    read_word[ARM] = APB_DATA_W'(arm_q);
    read_word[STATUS] = APB_DATA_W'(status_i);
    read_word[SCHED_WEIGHT] = APB_DATA_W'(ctrl_q.sched_weight);
    read_word[EGRESS_WEIGHT] = APB_DATA_W'(ctrl_q.egress_weight);
    read_word[POOL_SHARE] = APB_DATA_W'(ctrl_q.pool_share);
    read_word[DROP_TOTAL] = drop_total_q;
    read_word[DISCARDED] = discarded_q;
    read_word[GEOMETRY][COUNT_W-1:0] = shadow_bank_q.geom.cols;
    read_word[GEOMETRY][GEOMETRY_ROWS_LSB+:COUNT_W] = shadow_bank_q.geom.rows;
    read_word[MODE] = APB_DATA_W'(shadow_bank_q.mode);
    read_word[SATURATION][AMP_W-1:0] = shadow_class_q.amp_sat;
    read_word[SATURATION][SATURATION_WIDTH_LSB+:WIDTH_W] = shadow_class_q.width_sat;
    read_word[T_MIN] = APB_DATA_W'(shadow_bank_q.t_min);
    read_word[MARGIN] = APB_DATA_W'(shadow_bank_q.margin);
    read_word[RANGE_GATE] = APB_DATA_W'(shadow_bank_q.range_gate);
    read_word[W_SHIFT] = APB_DATA_W'(shadow_bank_q.w_shift);
    for (int unsigned i = 0; i < KERNEL_WORDS; i++) read_word[KERNEL0+i] = kernel_words[i];
    for (int unsigned i = 0; i < WTABLE_WORDS; i++) read_word[WTABLE0+i] = wtable_words[i];
    for (int unsigned i = 0; i < ITABLE_WORDS; i++) begin
      read_word[ITABLE0+i][INTENSITY_W-1:0] = shadow_class_q.itable[2*i];
      read_word[ITABLE0+i][ITABLE_ODD_LSB+:INTENSITY_W] = shadow_class_q.itable[2*i+1];
    end
    read_word[FRAME_COUNT] = APB_DATA_W'({last_cause_q, last_aborted_q, frame_count_q});
    read_word[ST_ECHOES_IN] = APB_DATA_W'(stats_q.echoes_in);
    read_word[ST_SAT_PIXELS] = APB_DATA_W'(stats_q.sat_pixels);
    read_word[ST_GHOSTS_FLAGGED] = APB_DATA_W'(stats_q.ghosts_flagged);
    read_word[ST_GHOSTS_REMOVED] = APB_DATA_W'(stats_q.ghosts_removed);
    read_word[ST_ADMITTED] = APB_DATA_W'(stats_q.admitted);
    read_word[ST_DROP_GHOST] = APB_DATA_W'(stats_q.drop_ghost);
    read_word[ST_DROP_PIXEL] = APB_DATA_W'(stats_q.drop_pixel);
    read_word[ST_DROP_ABORT] = APB_DATA_W'(stats_q.drop_abort);
    for (int unsigned i = 0; i < ERROR_COUNTERS; i++) begin
      read_word[ERR_EXTRA_ECHO+i] = APB_DATA_W'(error_count_q[i]);
    end
  end

  assign rdata_o = read_word[word_i];

  // Live and shadow writes
  always_comb begin
    ctrl_d = ctrl_q;
    shadow_class_d = shadow_class_q;
    shadow_bank_d = shadow_bank_q;

    if (write_word[CTRL]) ctrl_d.enable = wdata_i[0];
    if (write_word[SCHED_WEIGHT]) ctrl_d.sched_weight = wdata_i[WEIGHT_W-1:0];
    if (write_word[EGRESS_WEIGHT]) ctrl_d.egress_weight = wdata_i[WEIGHT_W-1:0];
    if (write_word[POOL_SHARE]) ctrl_d.pool_share = wdata_i[PAGE_CNT_W-1:0];

    if (write_word[GEOMETRY]) begin
      shadow_bank_d.geom.cols = write_cols;
      shadow_bank_d.geom.rows = write_rows;
    end
    if (write_word[MODE]) shadow_bank_d.mode = mode_e'(wdata_i[MODE_W-1:0]);
    if (write_word[SATURATION]) begin
      shadow_class_d.amp_sat   = wdata_i[AMP_W-1:0];
      shadow_class_d.width_sat = wdata_i[SATURATION_WIDTH_LSB+:WIDTH_W];
    end
    if (write_word[T_MIN]) shadow_bank_d.t_min = wdata_i[TMIN_W-1:0];
    if (write_word[MARGIN]) shadow_bank_d.margin = wdata_i[MARGIN_W-1:0];
    if (write_word[RANGE_GATE]) shadow_bank_d.range_gate = wdata_i[RANGE_W-1:0];
    if (write_word[W_SHIFT]) shadow_bank_d.w_shift = wdata_i[WSHIFT_W-1:0];

    for (int unsigned i = 0; i < KERNEL_WORDS; i++) begin
      if (write_word[KERNEL0+i]) shadow_bank_d.kernel[4*i+:4] = wdata_i;
    end
    for (int unsigned i = 0; i < WTABLE_WORDS; i++) begin
      if (write_word[WTABLE0+i]) shadow_bank_d.wtable[4*i+:4] = wdata_i;
    end
    for (int unsigned i = 0; i < ITABLE_WORDS; i++) begin
      if (write_word[ITABLE0+i]) begin
        shadow_class_d.itable[2*i]   = wdata_i[INTENSITY_W-1:0];
        shadow_class_d.itable[2*i+1] = wdata_i[ITABLE_ODD_LSB+:INTENSITY_W];
      end
    end
  end

  // A W1S of ARM in the commit cycle wins over the clear, so the same shadow
  // commits again at the next frame start.
  assign arm_set = write_word[ARM] && wdata_i[0];
  assign commit_take = commit_i && arm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= RESET_CTRL;
      arm_q <= 1'b0;
      shadow_class_q <= RESET_CLASS;
      shadow_bank_q <= RESET_BANK;
    end else begin
      ctrl_q <= ctrl_d;
      arm_q <= (arm_q && !commit_i) || arm_set;
      shadow_class_q <= shadow_class_d;
      shadow_bank_q <= shadow_bank_d;
    end
  end

  // Commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_class_q <= RESET_CLASS;
      committed_bank_q  <= RESET_BANK;
    end else if (commit_take) begin
      committed_class_q <= shadow_class_q;
      committed_bank_q  <= shadow_bank_q;
    end
  end

  // Frame-start copy
  // The former may take a frame's first pixels before a bank is free for it, and
  // the ingress can commit the next frame's set meanwhile, so the bank loads from
  // this copy rather than from the committed set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_bank_q <= RESET_BANK;
    end else if (start_load_i) begin
      start_bank_q <= committed_bank_q;
    end
  end

  // Frame banks
  for (genvar p = 0; p < 2; p++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q[p] <= RESET_BANK;
      end else if (bank_load_i && (bank_load_parity_i == 1'(p))) begin
        bank_q[p] <= start_bank_q;
      end
    end
  end

  assign ctrl_o = ctrl_q;
  assign geom_next_o = arm_q ? shadow_bank_q.geom : committed_bank_q.geom;
  assign class_cfg_o = committed_class_q;
  assign start_geom_o = start_bank_q.geom;
  assign bank_o = bank_q;

  // Drop total
  // The report of a drop only reaches the low byte's adder and the selects. The
  // upper bits' increment and their all-ones test come from the register
  // alone, which keeps a 32-bit carry chain out of the egress-to-counter path.
  assign drop_low_sum = {1'b0, drop_total_q[DROP_LOW_W-1:0]} + (DROP_LOW_W + 1)'(drop_records_i);
  assign drop_high_next = drop_total_q[TOTAL_W-1:DROP_LOW_W] + 1'b1;
  assign drop_high_full = &drop_total_q[TOTAL_W-1:DROP_LOW_W];

  // Event counters
  // A clearing write in the cycle of an event restarts the count from that
  // event rather than from zero. DISCARDED takes the whole count of its cycle.
  assign discarded_sum = {1'b0, discarded_q} + (TOTAL_W + 1)'(discard_count_i);

  always_comb begin
    for (int unsigned i = 0; i < ERROR_COUNTERS; i++) begin
      error_hit[i] = err_valid_i && (err_cause_i == cause_e'(i + 1));
      if (write_word[ERR_EXTRA_ECHO+i]) begin
        error_count_d[i] = ERROR_COUNT_W'(error_hit[i]);
      end else if (error_hit[i] && (error_count_q[i] != '1)) begin
        error_count_d[i] = error_count_q[i] + 1'b1;
      end else begin
        error_count_d[i] = error_count_q[i];
      end
    end

    if (write_word[DISCARDED]) begin
      discarded_d = TOTAL_W'(discard_count_i);
    end else if (discarded_sum[TOTAL_W]) begin
      discarded_d = '1;
    end else begin
      discarded_d = discarded_sum[TOTAL_W-1:0];
    end

    if (write_word[DROP_TOTAL]) begin
      drop_total_d = drop_valid_i ? TOTAL_W'(drop_records_i) : '0;
    end else if (!drop_valid_i) begin
      drop_total_d = drop_total_q;
    end else if (!drop_low_sum[DROP_LOW_W]) begin
      drop_total_d = {drop_total_q[TOTAL_W-1:DROP_LOW_W], drop_low_sum[DROP_LOW_W-1:0]};
    end else if (drop_high_full) begin
      drop_total_d = '1;
    end else begin
      drop_total_d = {drop_high_next, drop_low_sum[DROP_LOW_W-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_count_q <= '0;
      discarded_q   <= '0;
      drop_total_q  <= '0;
    end else begin
      error_count_q <= error_count_d;
      discarded_q   <= discarded_d;
      drop_total_q  <= drop_total_d;
    end
  end

  // Frame statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count_q <= '0;
      last_aborted_q <= 1'b0;
      last_cause_q <= CAUSE_NONE;
      stats_q <= '0;
    end else if (publish_i) begin
      frame_count_q <= frame_count_q + 1'b1;
      last_aborted_q <= publish_cause_i != CAUSE_NONE;
      last_cause_q <= publish_cause_i;
      stats_q <= publish_stats_i;
    end
  end

  // Assertions
  // verilog_format: off
  `BSU_ASSERT(a_commit_atomic,
      !$stable({committed_class_q, committed_bank_q}) |-> $past(commit_take), clk_i, rst_ni)
  `BSU_ASSERT(a_commit_whole,
      commit_take |=> ({committed_class_q, committed_bank_q} ==
                       $past({shadow_class_q, shadow_bank_q})),
      clk_i, rst_ni)
  `BSU_ASSERT(a_arm_clears, (commit_take && !arm_set) |=> !arm_q, clk_i, rst_ni)
  `BSU_ASSERT(a_start_only_on_load, !$stable(start_bank_q) |-> $past(start_load_i), clk_i, rst_ni)
  `BSU_ASSERT(a_bank_only_on_load, !$stable(bank_q) |-> $past(bank_load_i), clk_i, rst_ni)
  `BSU_ASSERT(a_err_cause_valid, err_valid_i |-> (err_cause_i != CAUSE_NONE), clk_i, rst_ni)

  // Saturating counters
  `BSU_ASSERT(a_discarded_no_wrap,
      !write_word[DISCARDED] |=> (discarded_q >= $past(discarded_q)), clk_i, rst_ni)
  `BSU_ASSERT(a_discard_count_bound, discard_count_i <= ECHO_CNT_W'(DISCARD_MAX), clk_i, rst_ni)
  `BSU_ASSERT(a_drop_total_no_wrap,
      !write_word[DROP_TOTAL] |=> (drop_total_q >= $past(drop_total_q)), clk_i, rst_ni)

  for (genvar i = 0; i < ERROR_COUNTERS; i++) begin : g_error_assert
    `BSU_ASSERT(a_error_no_wrap,
        !write_word[ERR_EXTRA_ECHO+i] |=> (error_count_q[i] >= $past(error_count_q[i])),
        clk_i, rst_ni)
  end

  `BSU_ASSERT_KNOWN(a_ctrl_known, ctrl_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_geom_next_known, geom_next_o, clk_i, rst_ni)
  // verilog_format: on

  // Cover points
  // verilog_format: off
  `BSU_COVER(cov_shadow_write_at_commit,
             commit_take && |(write_word & (word_range(GEOMETRY, W_SHIFT - GEOMETRY + 1) |
                                            COEF_MAP | ITABLE_MAP)), clk_i, rst_ni)
  `BSU_COVER(cov_arm_write_at_commit, commit_take && arm_set, clk_i, rst_ni)
  `BSU_COVER(cov_count_clear_meets_error,
             |(write_word[ERR_EXTRA_ECHO+:ERROR_COUNTERS] & error_hit), clk_i, rst_ni)
  // verilog_format: on

endmodule
