// Shared types, limits and constant tables of the blooming suppressor
package bsu_pkg;

  // Build limits
  localparam int unsigned MAX_HEADS = 4;
  localparam int unsigned MAX_ECHOES = 4;
  localparam int unsigned MAX_ROWS = 1024;
  localparam int unsigned MAX_COLS_LIMIT = 1024;
  localparam int unsigned MIN_COLS = 16;
  localparam int unsigned PIXEL_FIFO_DEPTH = 8;

  // Field widths
  localparam int unsigned RANGE_W = 14;
  localparam int unsigned AMP_W = 10;
  localparam int unsigned WIDTH_W = 5;
  localparam int unsigned INTENSITY_W = 12;
  localparam int unsigned COEF_W = 8;
  localparam int unsigned MARGIN_W = 8;
  localparam int unsigned TMIN_W = 24;
  localparam int unsigned WSHIFT_W = 4;
  localparam int unsigned CONF_W = 8;
  localparam int unsigned HEAD_W = 2;
  localparam int unsigned ROW_W = 10;
  localparam int unsigned COL_W = 10;
  localparam int unsigned COUNT_W = 11;
  localparam int unsigned ECHO_IDX_W = 2;
  localparam int unsigned ECHO_CNT_W = 3;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned PAGE_CNT_W = 9;
  localparam int unsigned STAT_W = 24;

  // Arithmetic widths
  localparam int unsigned CI_W = COEF_W + INTENSITY_W;  // u12.8
  localparam int unsigned TERM_W = CI_W + COEF_W;  // u12.16
  localparam int unsigned TERM_HALF_W = TERM_W - COEF_W / 2;  // c x I times one half of w
  localparam int unsigned FLARE_W = 33;  // u17.16
  localparam int unsigned FM_W = FLARE_W + MARGIN_W;  // u21.20
  localparam int unsigned AMP_SHIFT = 20;

  // Tables
  localparam int unsigned KERNEL_ENTRIES = 24;
  localparam int unsigned WTABLE_ENTRIES = 16;
  localparam int unsigned ITABLE_ENTRIES = 32;
  localparam int unsigned LANES = 8;

  // Egress buffer
  localparam int unsigned EGRESS_RECORDS = 2048;
  localparam int unsigned PAGE_RECORDS = 8;
  localparam int unsigned EGRESS_PAGES = EGRESS_RECORDS / PAGE_RECORDS;
  localparam int unsigned RESERVE_PAGES = 32;
  localparam int unsigned DRR_QUANTUM_UNIT = 4;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [31:0] BSU_ID = 32'h4253_5501;

  // Ingress beat, tdata[31:0]
  typedef struct packed {
    logic               valid;
    logic               pileup;
    logic [WIDTH_W-1:0] width;
    logic [AMP_W-1:0]   amp;
    logic [RANGE_W-1:0] range;
  } echo_t;

  typedef struct packed {
    logic  reserved;
    echo_t echo;
  } beat_data_t;

  // tuser[2:0]
  typedef struct packed {
    logic frame_start;
    logic line_end;
    logic pixel_end;
  } beat_user_t;

  // Center echo word, one per echo slot of a pixel
  typedef struct packed {
    logic  saturated;
    echo_t echo;
  } center_word_t;

  typedef enum logic {
    SAT_SRC_THRESHOLD = 1'b0,
    SAT_SRC_PILEUP    = 1'b1
  } sat_src_e;

  // Aggressor summary, 28 bits
  typedef struct packed {
    logic                   present;
    sat_src_e               source;
    logic [RANGE_W-1:0]     range;
    logic [INTENSITY_W-1:0] intensity;
  } summary_t;

  localparam int unsigned SUMMARY_W = $bits(summary_t);
  localparam int unsigned CENTER_W = $bits(center_word_t);

  // Egress record, m_axis tdata[63:0]
  typedef struct packed {
    logic                  last;
    logic [ECHO_IDX_W-1:0] echo_index;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    logic [HEAD_W-1:0]     head;
    logic [CONF_W-1:0]     confidence;
    logic                  ghost;
    logic                  pileup;
    logic [WIDTH_W-1:0]    width;
    logic [AMP_W-1:0]      amp;
    logic [RANGE_W-1:0]    range;
  } record_t;

  typedef enum logic [1:0] {
    MODE_OFF    = 2'd0,
    MODE_FLAG   = 2'd1,
    MODE_REMOVE = 2'd2
  } mode_e;

  // Frame abort and head error causes
  typedef enum logic [2:0] {
    CAUSE_NONE       = 3'd0,
    CAUSE_EXTRA_ECHO = 3'd1,
    CAUSE_SHORT_LINE = 3'd2,
    CAUSE_LONG_LINE  = 3'd3,
    CAUSE_TRUNCATED  = 3'd4,
    CAUSE_LONG_FRAME = 3'd5,
    CAUSE_OVERFLOW   = 3'd6,
    CAUSE_DISABLE    = 3'd7
  } cause_e;

  // Work phases on the engine
  typedef enum logic [1:0] {
    PHASE_EARLY0 = 2'd0,
    PHASE_EARLY1 = 2'd1,
    PHASE_FINAL  = 2'd2,
    PHASE_WHOLE  = 2'd3
  } phase_e;

  // Frame geometry
  typedef struct packed {
    logic [COUNT_W-1:0] rows;
    logic [COUNT_W-1:0] cols;
  } geom_t;

  // Classifier fields, switched as the frame-start beat passes the classifier
  typedef struct packed {
    logic [ITABLE_ENTRIES-1:0][INTENSITY_W-1:0] itable;
    logic [WIDTH_W-1:0]                         width_sat;
    logic [AMP_W-1:0]                           amp_sat;
  } class_cfg_t;

  // Frame bank fields, read downstream of the classifier by frame parity
  typedef struct packed {
    geom_t                                 geom;
    mode_e                                 mode;
    logic [KERNEL_ENTRIES-1:0][COEF_W-1:0] kernel;
    logic [WTABLE_ENTRIES-1:0][COEF_W-1:0] wtable;
    logic [TMIN_W-1:0]                     t_min;
    logic [MARGIN_W-1:0]                   margin;
    logic [RANGE_W-1:0]                    range_gate;
    logic [WSHIFT_W-1:0]                   w_shift;
  } bank_cfg_t;

  // Live per-head controls
  typedef struct packed {
    logic                  enable;
    logic [WEIGHT_W-1:0]   sched_weight;
    logic [WEIGHT_W-1:0]   egress_weight;
    logic [PAGE_CNT_W-1:0] pool_share;
  } head_ctrl_t;

  // Ingress to classifier, one beat a cycle at most
  typedef struct packed {
    logic                  frame_start;
    logic                  frame_end;
    logic                  line_end;
    logic                  pixel_end;
    logic [ECHO_IDX_W-1:0] echo_index;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    echo_t                 echo;
  } ingress_beat_t;

  // Pixel FIFO entry header; the entry also carries ECHOES center words.
  // An abort applies to the frame before the pixel of the same entry.
  typedef struct packed {
    logic             abort_valid;
    cause_e           abort_cause;
    logic             pixel_valid;
    logic             frame_start;
    logic             frame_end;
    logic             line_end;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    summary_t         summary;
  } pixel_hdr_t;

  // Scoring job of one center, presented by a window former
  typedef struct packed {
    logic             parity;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } job_t;

  // Per-frame statistics carried by the end-of-frame token
  typedef struct packed {
    logic [STAT_W-1:0] echoes_in;
    logic [STAT_W-1:0] sat_pixels;
    logic [STAT_W-1:0] drop_abort;
    logic [STAT_W-1:0] ghosts_flagged;
    logic [STAT_W-1:0] ghosts_removed;
    logic [STAT_W-1:0] admitted;
    logic [STAT_W-1:0] drop_ghost;
    logic [STAT_W-1:0] drop_pixel;
  } frame_stats_t;

  typedef struct packed {
    logic [HEAD_W-1:0] head;
    logic              parity;
    logic              had_work;
    cause_e            cause;
    frame_stats_t      stats;
  } eof_t;

  // Scheduler to scorer, one phase of one echo a cycle
  typedef struct packed {
    logic                  valid;
    logic [HEAD_W-1:0]     head;
    logic                  parity;
    phase_e                phase;
    logic [ECHO_IDX_W-1:0] echo_index;
    logic                  last_echo;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    center_word_t          center;
    summary_t [LANES-1:0]  lanes;
  } issue_t;

  // Scorer to egress
  typedef struct packed {
    logic                  rec_valid;
    record_t               rec;
    logic                  pixel_end;
    logic [ECHO_CNT_W-1:0] pixel_count;
    logic [HEAD_W-1:0]     head;
  } score_item_t;

  // Kernel position of each (phase, lane), raster index over the 5x5 window
  // without its center: k = 5 * (dy + 2) + (dx + 2), less one past the center.
  localparam int unsigned KMAP_R2[3][LANES] = '{
      '{0, 5, 10, 14, 19, 1, 6, 11},
      '{15, 20, 2, 7, 16, 21, 3, 8},
      '{12, 17, 22, 4, 9, 13, 18, 23}
  };

  localparam int unsigned KMAP_R1[LANES] = '{6, 7, 8, 11, 12, 15, 16, 17};

  function automatic int kernel_dy(input int unsigned k);
    int unsigned raster;
    raster = (k < 12) ? k : k + 1;
    return int'(raster / 5) - 2;
  endfunction

  function automatic int kernel_dx(input int unsigned k);
    int unsigned raster;
    raster = (k < 12) ? k : k + 1;
    return int'(raster % 5) - 2;
  endfunction

  // Pool pages left after every head's reserve
  function automatic int unsigned pool_pages(input int unsigned num_heads);
    return EGRESS_PAGES - RESERVE_PAGES * num_heads;
  endfunction

  // Log2 in eighths of an octave: 8 * msb + the three bits below the leading one
  function automatic logic [8:0] log2_eighths(input logic [FM_W-1:0] value);
    int unsigned msb;
    logic [2:0] frac;
    msb  = 0;
    frac = '0;
    for (int unsigned i = 0; i < FM_W; i++) begin
      if (value[i]) msb = i;
    end
    if (msb >= 3) frac = 3'(value >> (msb - 3));
    else frac = 3'(value << (3 - msb));
    return 9'(8 * msb) + 9'(frac);
  endfunction

endpackage
