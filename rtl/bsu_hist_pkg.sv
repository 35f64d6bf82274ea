// Shared types and limits of the histogram engine
package bsu_hist_pkg;

  // Build limits
  localparam int unsigned MAX_HEADS = 4;
  localparam int unsigned MAX_ECHOES = 4;
  localparam int unsigned MAX_COLS_LIMIT = 1024;
  localparam int unsigned MAX_ROWS = 1024;
  localparam int unsigned MAX_WINDOW = 8;
  localparam int unsigned FINE_BINS = 16384;

  // Queues in front of the accumulator
  localparam int unsigned HIT_FIFO_DEPTH = 64;
  localparam int unsigned DESC_FIFO_DEPTH = 4;

  // Sealed groups waiting in the accumulator for the scan
  localparam int unsigned GROUP_QUEUE_DEPTH = 4;

  // Field widths
  localparam int unsigned TIME_W = 14;
  localparam int unsigned LANE_W = 5;
  localparam int unsigned BIN_W = 10;
  localparam int unsigned POS_W = BIN_W + 1;
  localparam int unsigned HCOUNT_W = 8;
  localparam int unsigned SHOTS_W = 8;
  localparam int unsigned LOG_W = 15;
  localparam int unsigned THR_W = LOG_W + 1;
  localparam int unsigned GEOM_W = 11;
  localparam int unsigned ROW_W = 10;
  localparam int unsigned COL_W = 10;
  localparam int unsigned BIN_SHIFT_W = 3;
  localparam int unsigned WINDOW_W = 4;
  localparam int unsigned AMB_LOG2_W = 3;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned AMP_SHIFT_W = 4;
  localparam int unsigned ECHO_LIMIT_W = 3;
  localparam int unsigned GAP_W = 8;
  localparam int unsigned WIDTH_CNT_W = 5;
  localparam int unsigned EVICT_W = 16;
  localparam int unsigned STAT_W = 28;
  localparam int unsigned ERR_CNT_W = 16;
  localparam int unsigned FRAME_COUNT_W = 16;

  // Output beat fields, the suppressor's ingress format
  localparam int unsigned RANGE_W = 14;
  localparam int unsigned AMP_W = 10;
  localparam int unsigned WIDTH_W = 5;

  // Offset divider: quotient bits of the sub-bin offset in 1/64 of a bin
  localparam int unsigned OFFSET_BITS = 5;
  localparam int unsigned OFFSET_FRAC = 6;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [31:0] HIST_ID = 32'h4253_4801;

  // Input beat, s_axis tdata[31:0]
  typedef struct packed {
    logic [11:0]       reserved;
    logic              hit;
    logic [LANE_W-1:0] lane;
    logic [TIME_W-1:0] timestamp;
  } in_beat_t;

  // Input markers, s_axis tuser[3:0]
  typedef struct packed {
    logic frame_start;
    logic line_end;
    logic group_end;
    logic shot_end;
  } in_user_t;

  // Output beat, m_axis tdata[31:0]
  typedef struct packed {
    logic               reserved;
    logic               valid;
    logic               pileup;
    logic [WIDTH_W-1:0] width;
    logic [AMP_W-1:0]   amp;
    logic [RANGE_W-1:0] range;
  } out_beat_t;

  // Output markers, m_axis tuser[2:0]
  typedef struct packed {
    logic frame_start;
    logic line_end;
    logic pixel_end;
  } out_user_t;

  // Head error and abort causes
  typedef enum logic [2:0] {
    CAUSE_NONE       = 3'd0,
    CAUSE_SHORT_LINE = 3'd1,
    CAUSE_LONG_LINE  = 3'd2,
    CAUSE_TRUNCATED  = 3'd3,
    CAUSE_LONG_FRAME = 3'd4,
    CAUSE_SHOTS      = 3'd5,
    CAUSE_OVERFLOW   = 3'd6,
    CAUSE_DISABLE    = 3'd7
  } cause_e;

  // Committed configuration of a head, copied into every group descriptor
  typedef struct packed {
    logic [GEOM_W-1:0]       cols;
    logic [GEOM_W-1:0]       rows;
    logic [BIN_SHIFT_W-1:0]  bin_shift;
    logic [WINDOW_W-1:0]     window;
    logic [AMB_LOG2_W-1:0]   amb_log2;
    logic [LOG_W-1:0]        t_min;
    logic [HCOUNT_W-1:0]     count_min;
    logic [HCOUNT_W-1:0]     survival_min;
    logic [RUN_W-1:0]        min_run;
    logic [LOG_W-1:0]        width_level;
    logic [LOG_W-1:0]        pileup_level;
    logic [AMP_SHIFT_W-1:0]  amp_shift;
    logic [ECHO_LIMIT_W-1:0] echo_limit;
    logic [GAP_W-1:0]        pixel_gap;
  } cfg_t;

  // Ingress counts of one frame, carried by the frame's last descriptor
  typedef struct packed {
    logic [STAT_W-1:0] hits;
    logic [STAT_W-1:0] out_of_range;
    logic [STAT_W-1:0] double_hits;
    logic [STAT_W-1:0] bad_lanes;
  } in_stats_t;

  // Group descriptor, written at the seal
  typedef struct packed {
    logic               discard;
    logic               frame_start;
    logic               frame_end;
    logic               line_end;
    cause_e             cause;
    logic [SHOTS_W-1:0] shots;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col_base;
    cfg_t               cfg;
    in_stats_t          stats;
  } desc_t;

  // Hit FIFO entry: a hit, a seal, or both. A kept group's seal follows the hit, and a
  // discard group's seal comes first, so that the hit opens the next group.
  typedef struct packed {
    logic              hit;
    logic [LANE_W-1:0] lane;
    logic [BIN_W-1:0]  bin;
    logic              seal;
  } hit_entry_t;

  // Echo candidate of one run
  typedef struct packed {
    logic [BIN_W-1:0]       pos;
    logic [BIN_W-1:0]       peak_bin;
    logic [LOG_W-1:0]       y_max;
    logic [LOG_W-1:0]       y_left;
    logic [LOG_W-1:0]       y_right;
    logic [WIDTH_CNT_W-1:0] width;
    logic                   pileup;
  } cand_t;

  // Scan to echo stage, one item a cycle: a candidate, or a pixel without one
  typedef struct packed {
    logic             group_last;
    logic             pixel_end;
    logic             valid;
    logic [LOG_W-1:0] ambient;
    cand_t            cand;
  } item_t;

  // Statistics of one frame, published at once
  typedef struct packed {
    logic              aborted;
    cause_e            cause;
    logic [STAT_W-1:0] hits;
    logic [STAT_W-1:0] out_of_range;
    logic [STAT_W-1:0] double_hits;
    logic [STAT_W-1:0] bad_lanes;
    logic [STAT_W-1:0] groups;
    logic [STAT_W-1:0] pixels;
    logic [STAT_W-1:0] echoes;
    logic [STAT_W-1:0] evicted;
    logic [STAT_W-1:0] pileup;
  } frame_stats_t;

  // Reset values of the shadow and committed configuration
  // The build parameters come in as int and are cut to the field widths.
  // verilator lint_off UNUSEDSIGNAL
  function automatic cfg_t cfg_reset(input int unsigned max_cols, input int unsigned echoes);
    cfg_t cfg;
    cfg.cols         = GEOM_W'(max_cols);
    cfg.rows         = GEOM_W'(128);
    cfg.bin_shift    = '0;
    cfg.window       = WINDOW_W'(4);
    cfg.amb_log2     = AMB_LOG2_W'(5);
    cfg.t_min        = LOG_W'(1024);
    cfg.count_min    = HCOUNT_W'(4);
    cfg.survival_min = HCOUNT_W'(4);
    cfg.min_run      = RUN_W'(2);
    cfg.width_level  = LOG_W'(512);
    cfg.pileup_level = LOG_W'(4096);
    cfg.amp_shift    = AMP_SHIFT_W'(4);
    cfg.echo_limit   = ECHO_LIMIT_W'(echoes);
    cfg.pixel_gap    = '0;
    return cfg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
