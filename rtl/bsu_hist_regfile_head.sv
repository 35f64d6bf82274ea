// Register bank of one histogram engine head with the live enable, the shadow
// configuration, the published frame statistics and the error counters. Software
// writes the shadow set and sets ARM. The ingress copies the shadow at its next
// accepted frame start and pulses commit_i, which clears ARM unless software sets
// it again in that cycle.

`include "bsu_assert.svh"

module bsu_hist_regfile_head
  import bsu_hist_pkg::*;
#(
    parameter  int unsigned GROUP    = 16,
    parameter  int unsigned BINS     = 512,
    parameter  int unsigned ECHOES   = 3,
    parameter  int unsigned MAX_COLS = 512,
    localparam int unsigned WORD_W   = 6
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
    output logic enable_o,
    output cfg_t shadow_o,
    output logic arm_o,
    input  logic commit_i,

    // Events and status
    input logic                             event_valid_i,
    input cause_e                           event_cause_i,
    input logic                             in_frame_i,
    input logic                             discarding_i,
    input logic                             publish_i,
    input logic         [FRAME_COUNT_W-1:0] frames_i,
    input frame_stats_t                     stats_i
);

  localparam int unsigned WORDS = 2 ** WORD_W;
  localparam int unsigned ERROR_COUNTERS = 7;
  localparam int unsigned STAT_WORDS = 9;

  // Word offsets of the head block
  localparam int unsigned CTRL = 'h00 / 4;
  localparam int unsigned ARM = 'h04 / 4;
  localparam int unsigned STATUS = 'h08 / 4;
  localparam int unsigned GEOMETRY = 'h10 / 4;
  localparam int unsigned BINNING = 'h14 / 4;
  localparam int unsigned T_MIN = 'h18 / 4;
  localparam int unsigned COUNTS = 'h1C / 4;
  localparam int unsigned LEVELS = 'h20 / 4;
  localparam int unsigned OUTPUT = 'h24 / 4;
  localparam int unsigned FRAME_COUNT = 'h40 / 4;
  localparam int unsigned ST_HITS = 'h44 / 4;
  localparam int unsigned ST_OUT_OF_RANGE = 'h48 / 4;
  localparam int unsigned ST_DOUBLE_HITS = 'h4C / 4;
  localparam int unsigned ST_BAD_LANES = 'h50 / 4;
  localparam int unsigned ST_GROUPS = 'h54 / 4;
  localparam int unsigned ST_PIXELS = 'h58 / 4;
  localparam int unsigned ST_ECHOES = 'h5C / 4;
  localparam int unsigned ST_EVICTED = 'h60 / 4;
  localparam int unsigned ST_PILEUP = 'h64 / 4;
  localparam int unsigned ERR_SHORT_LINE = 'h80 / 4;

  // Field positions
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned ARM_ARM = 0;
  localparam int unsigned STATUS_IN_FRAME = 0;
  localparam int unsigned STATUS_DISCARDING = 1;
  localparam int unsigned STATUS_CAUSE_LSB = 4;
  localparam int unsigned GEOMETRY_COLS_LSB = 0;
  localparam int unsigned GEOMETRY_ROWS_LSB = 16;
  localparam int unsigned BINNING_BIN_SHIFT_LSB = 0;
  localparam int unsigned BINNING_WINDOW_LSB = 8;
  localparam int unsigned BINNING_AMBIENT_LOG2_LSB = 16;
  localparam int unsigned T_MIN_LSB = 0;
  localparam int unsigned COUNTS_COUNT_MIN_LSB = 0;
  localparam int unsigned COUNTS_SURVIVAL_MIN_LSB = 8;
  localparam int unsigned COUNTS_MIN_RUN_LSB = 16;
  localparam int unsigned LEVELS_WIDTH_LEVEL_LSB = 0;
  localparam int unsigned LEVELS_PILEUP_LEVEL_LSB = 16;
  localparam int unsigned OUTPUT_AMP_SHIFT_LSB = 0;
  localparam int unsigned OUTPUT_ECHO_LIMIT_LSB = 4;
  localparam int unsigned OUTPUT_PIXEL_GAP_LSB = 8;
  localparam int unsigned FRAME_COUNT_FRAMES_LSB = 0;
  localparam int unsigned FRAME_COUNT_ABORTED = 16;
  localparam int unsigned FRAME_COUNT_CAUSE_LSB = 17;

  // Field ranges
  localparam int unsigned GROUP_LOG2 = $clog2(GROUP);
  localparam int unsigned MAX_BIN_SHIFT = $clog2(FINE_BINS) - $clog2(BINS);
  localparam int unsigned MIN_AMBIENT_LOG2 = 3;
  localparam int unsigned MAX_AMBIENT_LOG2 = 6;

  localparam cfg_t RESET_CFG = cfg_reset(MAX_COLS, ECHOES);

  // Register map attributes
  function automatic logic [WORDS-1:0] word_range(input int unsigned first,
                                                  input int unsigned count);
    logic [WORDS-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < count; i++) mask[first+i] = 1'b1;
    return mask;
  endfunction

  localparam logic [WORDS-1:0] LIVE_MAP = word_range(CTRL, STATUS - CTRL + 1);
  localparam logic [WORDS-1:0] SHADOW_MAP = word_range(GEOMETRY, OUTPUT - GEOMETRY + 1);
  localparam logic [WORDS-1:0] STAT_MAP = word_range(FRAME_COUNT, STAT_WORDS + 1);
  localparam logic [WORDS-1:0] ERROR_MAP = word_range(ERR_SHORT_LINE, ERROR_COUNTERS);
  localparam logic [WORDS-1:0] MAPPED = LIVE_MAP | SHADOW_MAP | STAT_MAP | ERROR_MAP;
  localparam logic [WORDS-1:0] READ_ONLY = word_range(STATUS, 1) | STAT_MAP;

  logic enable_q;
  logic arm_set;
  logic arm_q;
  cfg_t written;
  cfg_t shadow_d;
  cfg_t shadow_q;
  cause_e cause_q;

  logic [ERROR_COUNTERS-1:0][ERR_CNT_W-1:0] error_count_d;
  logic [ERROR_COUNTERS-1:0][ERR_CNT_W-1:0] error_count_q;
  logic [ERROR_COUNTERS-1:0] error_hit;

  logic [FRAME_COUNT_W-1:0] frame_count_q;
  frame_stats_t stats_q;

  logic [WORDS-1:0][APB_DATA_W-1:0] read_word;
  logic [WORDS-1:0] write_word;
  logic write_en;
  logic write_refused;
  logic in_range;

  // Shadow fields as the write data would set them
  always_comb begin
    written.cols         = wdata_i[GEOMETRY_COLS_LSB+:GEOM_W];
    written.rows         = wdata_i[GEOMETRY_ROWS_LSB+:GEOM_W];
    written.bin_shift    = wdata_i[BINNING_BIN_SHIFT_LSB+:BIN_SHIFT_W];
    written.window       = wdata_i[BINNING_WINDOW_LSB+:WINDOW_W];
    written.amb_log2     = wdata_i[BINNING_AMBIENT_LOG2_LSB+:AMB_LOG2_W];
    written.t_min        = wdata_i[T_MIN_LSB+:LOG_W];
    written.count_min    = wdata_i[COUNTS_COUNT_MIN_LSB+:HCOUNT_W];
    written.survival_min = wdata_i[COUNTS_SURVIVAL_MIN_LSB+:HCOUNT_W];
    written.min_run      = wdata_i[COUNTS_MIN_RUN_LSB+:RUN_W];
    written.width_level  = wdata_i[LEVELS_WIDTH_LEVEL_LSB+:LOG_W];
    written.pileup_level = wdata_i[LEVELS_PILEUP_LEVEL_LSB+:LOG_W];
    written.amp_shift    = wdata_i[OUTPUT_AMP_SHIFT_LSB+:AMP_SHIFT_W];
    written.echo_limit   = wdata_i[OUTPUT_ECHO_LIMIT_LSB+:ECHO_LIMIT_W];
    written.pixel_gap    = wdata_i[OUTPUT_PIXEL_GAP_LSB+:GAP_W];
  end

  // Range checks
  always_comb begin
    unique case (word_i)
      WORD_W'(GEOMETRY): begin
        in_range = (written.cols >= GEOM_W'(GROUP)) && (written.cols <= GEOM_W'(MAX_COLS)) &&
            (written.cols[GROUP_LOG2-1:0] == '0) && (written.rows != '0) &&
            (written.rows <= GEOM_W'(MAX_ROWS));
      end
      WORD_W'(BINNING): begin
        in_range = (written.bin_shift <= BIN_SHIFT_W'(MAX_BIN_SHIFT)) &&
            (written.window != '0) && (written.window <= WINDOW_W'(MAX_WINDOW)) &&
            (written.amb_log2 >= AMB_LOG2_W'(MIN_AMBIENT_LOG2)) &&
            (written.amb_log2 <= AMB_LOG2_W'(MAX_AMBIENT_LOG2));
      end
      WORD_W'(COUNTS): in_range = (written.count_min != '0) && (written.min_run != '0);
      WORD_W'(OUTPUT): begin
        in_range = (written.echo_limit != '0) && (written.echo_limit <= ECHO_LIMIT_W'(ECHOES));
      end
      default: in_range = 1'b1;
    endcase
  end

  assign write_refused = READ_ONLY[word_i] || !strobe_full_i || !in_range;
  assign error_o = !MAPPED[word_i] || (write_i && write_refused);
  assign write_en = access_i && write_i && !error_o;
  assign write_word = write_en ? (WORDS'(1) << word_i) : '0;

  // Read words
  always_comb begin
    read_word = '0;
    read_word[CTRL][CTRL_ENABLE] = enable_q;
    read_word[ARM][ARM_ARM] = arm_q;
    read_word[STATUS][STATUS_IN_FRAME] = in_frame_i;
    read_word[STATUS][STATUS_DISCARDING] = discarding_i;
    read_word[STATUS][STATUS_CAUSE_LSB+:$bits(cause_e)] = cause_q;
    read_word[GEOMETRY][GEOMETRY_COLS_LSB+:GEOM_W] = shadow_q.cols;
    read_word[GEOMETRY][GEOMETRY_ROWS_LSB+:GEOM_W] = shadow_q.rows;
    read_word[BINNING][BINNING_BIN_SHIFT_LSB+:BIN_SHIFT_W] = shadow_q.bin_shift;
    read_word[BINNING][BINNING_WINDOW_LSB+:WINDOW_W] = shadow_q.window;
    read_word[BINNING][BINNING_AMBIENT_LOG2_LSB+:AMB_LOG2_W] = shadow_q.amb_log2;
    read_word[T_MIN][T_MIN_LSB+:LOG_W] = shadow_q.t_min;
    read_word[COUNTS][COUNTS_COUNT_MIN_LSB+:HCOUNT_W] = shadow_q.count_min;
    read_word[COUNTS][COUNTS_SURVIVAL_MIN_LSB+:HCOUNT_W] = shadow_q.survival_min;
    read_word[COUNTS][COUNTS_MIN_RUN_LSB+:RUN_W] = shadow_q.min_run;
    read_word[LEVELS][LEVELS_WIDTH_LEVEL_LSB+:LOG_W] = shadow_q.width_level;
    read_word[LEVELS][LEVELS_PILEUP_LEVEL_LSB+:LOG_W] = shadow_q.pileup_level;
    read_word[OUTPUT][OUTPUT_AMP_SHIFT_LSB+:AMP_SHIFT_W] = shadow_q.amp_shift;
    read_word[OUTPUT][OUTPUT_ECHO_LIMIT_LSB+:ECHO_LIMIT_W] = shadow_q.echo_limit;
    read_word[OUTPUT][OUTPUT_PIXEL_GAP_LSB+:GAP_W] = shadow_q.pixel_gap;
    read_word[FRAME_COUNT][FRAME_COUNT_FRAMES_LSB+:FRAME_COUNT_W] = frame_count_q;
    read_word[FRAME_COUNT][FRAME_COUNT_ABORTED] = stats_q.aborted;
    read_word[FRAME_COUNT][FRAME_COUNT_CAUSE_LSB+:$bits(cause_e)] = stats_q.cause;
    read_word[ST_HITS] = APB_DATA_W'(stats_q.hits);
    read_word[ST_OUT_OF_RANGE] = APB_DATA_W'(stats_q.out_of_range);
    read_word[ST_DOUBLE_HITS] = APB_DATA_W'(stats_q.double_hits);
    read_word[ST_BAD_LANES] = APB_DATA_W'(stats_q.bad_lanes);
    read_word[ST_GROUPS] = APB_DATA_W'(stats_q.groups);
    read_word[ST_PIXELS] = APB_DATA_W'(stats_q.pixels);
    read_word[ST_ECHOES] = APB_DATA_W'(stats_q.echoes);
    read_word[ST_EVICTED] = APB_DATA_W'(stats_q.evicted);
    read_word[ST_PILEUP] = APB_DATA_W'(stats_q.pileup);
    for (int unsigned i = 0; i < ERROR_COUNTERS; i++) begin
      read_word[ERR_SHORT_LINE+i] = APB_DATA_W'(error_count_q[i]);
    end
  end

  assign rdata_o = read_word[word_i];

  // Shadow writes
  always_comb begin
    shadow_d = shadow_q;
    if (write_word[GEOMETRY]) begin
      shadow_d.cols = written.cols;
      shadow_d.rows = written.rows;
    end
    if (write_word[BINNING]) begin
      shadow_d.bin_shift = written.bin_shift;
      shadow_d.window    = written.window;
      shadow_d.amb_log2  = written.amb_log2;
    end
    if (write_word[T_MIN]) shadow_d.t_min = written.t_min;
    if (write_word[COUNTS]) begin
      shadow_d.count_min    = written.count_min;
      shadow_d.survival_min = written.survival_min;
      shadow_d.min_run      = written.min_run;
    end
    if (write_word[LEVELS]) begin
      shadow_d.width_level  = written.width_level;
      shadow_d.pileup_level = written.pileup_level;
    end
    if (write_word[OUTPUT]) begin
      shadow_d.amp_shift  = written.amp_shift;
      shadow_d.echo_limit = written.echo_limit;
      shadow_d.pixel_gap  = written.pixel_gap;
    end
  end

  // A W1S of ARM in the commit cycle wins over the clear, so the shadow
  // commits again at the following frame start.
  assign arm_set = write_word[ARM] && wdata_i[ARM_ARM];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      arm_q    <= 1'b0;
      shadow_q <= RESET_CFG;
    end else begin
      if (write_word[CTRL]) enable_q <= wdata_i[CTRL_ENABLE];
      arm_q    <= (arm_q && !commit_i) || arm_set;
      shadow_q <= shadow_d;
    end
  end

  assign enable_o = enable_q;
  assign arm_o = arm_q;
  assign shadow_o = shadow_q;

  // Error counters
  // A clearing write in the cycle of an event restarts the count from that
  // event rather than from zero.
  always_comb begin
    for (int unsigned i = 0; i < ERROR_COUNTERS; i++) begin
      error_hit[i] = event_valid_i && (event_cause_i == cause_e'(i + 1));
      if (write_word[ERR_SHORT_LINE+i]) begin
        error_count_d[i] = ERR_CNT_W'(error_hit[i]);
      end else if (error_hit[i] && (error_count_q[i] != '1)) begin
        error_count_d[i] = error_count_q[i] + 1'b1;
      end else begin
        error_count_d[i] = error_count_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_count_q <= '0;
      cause_q <= CAUSE_NONE;
    end else begin
      error_count_q <= error_count_d;
      if (event_valid_i) cause_q <= event_cause_i;
    end
  end

  // Frame statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count_q <= '0;
      stats_q <= '0;
    end else if (publish_i) begin
      frame_count_q <= frame_count_q + frames_i;
      stats_q <= stats_i;
    end
  end

  // Assertions
  // verilog_format: off
  `BSU_ASSERT(a_event_has_cause, event_valid_i |-> (event_cause_i != CAUSE_NONE), clk_i, rst_ni)
  `BSU_ASSERT(a_shadow_only_on_write, !$stable(shadow_q) |-> $past(write_en), clk_i, rst_ni)
  `BSU_ASSERT(a_arm_clears, (commit_i && !arm_set) |=> !arm_q, clk_i, rst_ni)
  `BSU_ASSERT(a_arm_only_on_write, $rose(arm_q) |-> $past(arm_set), clk_i, rst_ni)
  `BSU_ASSERT(a_stats_only_on_publish,
      !$stable({frame_count_q, stats_q}) |-> $past(publish_i), clk_i, rst_ni)
  `BSU_ASSERT(a_cause_reported, publish_i |-> (stats_i.aborted == (stats_i.cause != CAUSE_NONE)),
      clk_i, rst_ni)

  for (genvar i = 0; i < ERROR_COUNTERS; i++) begin : g_error_assert
    `BSU_ASSERT(a_error_no_wrap,
        !write_word[ERR_SHORT_LINE+i] |=> (error_count_q[i] >= $past(error_count_q[i])),
        clk_i, rst_ni)
    `BSU_COVER(cov_event_at_saturation, error_hit[i] && (error_count_q[i] == '1), clk_i, rst_ni)
  end

  `BSU_ASSERT_KNOWN(a_enable_known, enable_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_arm_known, arm_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_shadow_known, shadow_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_event_known, event_valid_i, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_publish_known, publish_i, clk_i, rst_ni)
  `BSU_ASSERT(a_frames_published, publish_i |-> (frames_i != '0), clk_i, rst_ni)
  // verilog_format: on

  // Cover points
  // verilog_format: off
  `BSU_COVER(cov_hist_shadow_write_at_commit, commit_i && |(write_word & SHADOW_MAP), clk_i, rst_ni)
  `BSU_COVER(cov_hist_arm_write_at_commit, commit_i && arm_set, clk_i, rst_ni)
  `BSU_COVER(cov_hist_count_clear_meets_error,
             |(write_word[ERR_SHORT_LINE+:ERROR_COUNTERS] & error_hit), clk_i, rst_ni)
  // verilog_format: on

endmodule
