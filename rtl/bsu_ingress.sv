// Head ingress: framing check and beat position tracking.
// We register every beat, then follow it against the geometry of the frame in
// progress and pass accepted beats to the classifier with row, column and echo
// index. A framing error, an overflow or an enable clear aborts the frame, and
// we then drop beats until a frame start is accepted again.

`include "bsu_assert.svh"

module bsu_ingress
  import bsu_pkg::*;
#(
    parameter int unsigned HEAD          = 0,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2
) (
    input  logic                           clk_i,
    // The assertions sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                           s_axis_tvalid_i,
    output logic                           s_axis_tready_o,
    // Bit 31 is reserved and ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [          31:0] s_axis_tdata_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [           2:0] s_axis_tuser_i,
    input  logic                           enable_i,
    input  geom_t                          geom_next_i,
    output logic                           commit_o,
    input  logic                           pixel_room_i,
    output logic                           beat_valid_o,
    output ingress_beat_t                  beat_o,
    output logic                           abort_valid_o,
    output cause_e                         abort_cause_o,
    output logic                           err_valid_o,
    output cause_e                         err_cause_o,
    output logic          [ECHO_CNT_W-1:0] discard_count_o,
    output logic          [           1:0] status_o
);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_FRAME,
    STATE_COMPLETE,
    STATE_DISCARD
  } state_e;

  // Build checks
  initial begin
    if (HEAD >= MAX_HEADS) $fatal(1, "HEAD out of range");
    if (ECHOES < 1 || ECHOES > MAX_ECHOES) $fatal(1, "ECHOES out of range");
    if (MAX_ECHOES + 1 >= 2 ** ECHO_CNT_W) $fatal(1, "ECHO_CNT_W too narrow for a discard count");
  end

  // Input register
  logic                        in_valid_q;
  echo_t                       in_echo_q;
  beat_user_t                  in_user_q;

  // Frame tracking
  state_e                      state_q;
  state_e                      state_d;
  logic       [     ROW_W-1:0] row_q;
  logic       [     ROW_W-1:0] row_d;
  logic       [     COL_W-1:0] col_q;
  logic       [     COL_W-1:0] col_d;
  logic       [ECHO_CNT_W-1:0] echo_count_q;
  logic       [ECHO_CNT_W-1:0] echo_count_d;
  logic       [ECHO_CNT_W-1:0] partial_valid_q;
  logic       [ECHO_CNT_W-1:0] partial_valid_d;
  logic       [     ROW_W-1:0] last_row_q;
  logic       [     COL_W-1:0] last_col_q;

  // Beat decode
  logic                        in_frame;
  logic                        frame_complete;
  logic                        frame_start;
  logic                        pixel_end;
  logic                        line_end;
  logic                        frame_beat;
  logic                        in_scope;
  logic                        disable_abort;
  logic                        long_frame;
  logic       [     ROW_W-1:0] row;
  logic       [     COL_W-1:0] col;
  logic       [ECHO_CNT_W-1:0] echo_count;
  logic       [ECHO_CNT_W-1:0] partial_valid;
  logic                        row_last;
  logic                        col_last;
  logic                        extra_echo;
  logic                        short_line;
  logic                        long_line;
  logic                        overflow;
  logic                        beat_error;
  logic                        accept;
  cause_e                      event_cause;
  logic                        live_discard;
  logic       [ECHO_CNT_W-1:0] discard_count;
  logic                        event_valid;

  // Counter pulses
  logic                        err_valid_q;
  cause_e                      err_cause_q;
  logic       [ECHO_CNT_W-1:0] discard_count_q;

  assign s_axis_tready_o = rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= s_axis_tvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axis_tvalid_i) begin
      in_echo_q <= echo_t'(s_axis_tdata_i[$bits(echo_t)-1:0]);
      in_user_q <= beat_user_t'(s_axis_tuser_i);
    end
  end

  // Beat decode
  assign in_frame = (state_q == STATE_FRAME);
  assign frame_complete = (state_q == STATE_COMPLETE);
  assign pixel_end = in_user_q.pixel_end;
  assign line_end = in_user_q.line_end && !in_user_q.frame_start;
  assign frame_start = in_valid_q && enable_i && in_user_q.frame_start;
  assign frame_beat = in_valid_q && enable_i && !in_user_q.frame_start && in_frame;
  assign in_scope = frame_start || frame_beat;
  assign disable_abort = in_frame && !enable_i;
  assign long_frame = in_valid_q && enable_i && !in_user_q.frame_start && frame_complete;

  // Position of this beat; a frame start opens pixel (0, 0)
  assign row = frame_start ? '0 : row_q;
  assign col = frame_start ? '0 : col_q;
  assign echo_count = frame_start ? '0 : echo_count_q;
  assign partial_valid = frame_start ? '0 : partial_valid_q;
  assign row_last = (row_q == last_row_q);
  assign col_last = (col_q == last_col_q);

  // Framing checks. A frame start outranks every other rule of its beat, so
  // only later beats of the frame are checked, and a line end on a frame-start
  // beat is ignored.
  assign extra_echo = frame_beat && (echo_count_q == ECHO_CNT_W'(ECHOES));
  assign short_line = frame_beat && pixel_end && line_end && !col_last;
  assign long_line = frame_beat && pixel_end && !line_end && col_last;

  // A frame start needs room as well as a pixel end does, because the abort
  // marker of the new frame must find a place in the classifier. Without room
  // the frame start is refused as an overflow.
  assign overflow = (frame_start || (frame_beat && pixel_end)) && !pixel_room_i;
  assign beat_error = extra_echo || short_line || long_line || overflow;
  assign accept = in_scope && !beat_error;

  // One event a cycle at most. A refused frame start aborts the frame in
  // progress with the overflow cause, and no truncation is counted on top.
  always_comb begin
    event_cause = CAUSE_NONE;
    if (disable_abort) begin
      event_cause = CAUSE_DISABLE;
    end else if (extra_echo) begin
      event_cause = CAUSE_EXTRA_ECHO;
    end else if (short_line) begin
      event_cause = CAUSE_SHORT_LINE;
    end else if (long_line) begin
      event_cause = CAUSE_LONG_LINE;
    end else if (overflow) begin
      event_cause = CAUSE_OVERFLOW;
    end else if (frame_start && in_frame) begin
      event_cause = CAUSE_TRUNCATED;
    end else if (long_frame) begin
      event_cause = CAUSE_LONG_FRAME;
    end
  end

  // Every frame start ends the frame in progress, taken or refused
  assign abort_valid_o      = disable_abort || (in_frame && (frame_start || beat_error));
  assign abort_cause_o      = event_cause;
  assign event_valid        = abort_valid_o || beat_error || long_frame;

  // Beat to the classifier
  assign commit_o           = accept && frame_start;
  assign beat_valid_o       = accept;
  assign beat_o.frame_start = frame_start;
  assign beat_o.frame_end   = pixel_end && line_end && row_last;
  assign beat_o.line_end    = pixel_end && line_end;
  assign beat_o.pixel_end   = pixel_end;
  assign beat_o.echo_index  = echo_count[ECHO_IDX_W-1:0];
  assign beat_o.row         = row;
  assign beat_o.col         = col;
  assign beat_o.echo        = in_echo_q;

  // Frame state
  always_comb begin
    state_d = state_q;
    if (accept) begin
      state_d = beat_o.frame_end ? STATE_COMPLETE : STATE_FRAME;
    end else if (event_valid) begin
      state_d = STATE_DISCARD;
    end else if (in_valid_q && frame_complete) begin
      // A beat while disabled ends the long-frame watch
      state_d = STATE_IDLE;
    end
  end

  // Position counters
  always_comb begin
    row_d           = row_q;
    col_d           = col_q;
    echo_count_d    = echo_count_q;
    partial_valid_d = partial_valid_q;
    if (accept) begin
      row_d = row;
      col_d = col;
      if (pixel_end) begin
        echo_count_d    = '0;
        partial_valid_d = '0;
        if (line_end) begin
          row_d = row + ROW_W'(1);
          col_d = '0;
        end else begin
          col_d = col + COL_W'(1);
        end
      end else begin
        echo_count_d    = echo_count + ECHO_CNT_W'(1);
        partial_valid_d = partial_valid + ECHO_CNT_W'(in_echo_q.valid);
      end
    end
  end

  // Valid beats discarded this cycle. An abort throws away the valid beats of
  // its partial pixel together with the beat that caused it, so one cycle can
  // count up to ECHOES + 1.
  assign live_discard  = in_valid_q && in_echo_q.valid && !accept;
  assign discard_count = ECHO_CNT_W'(live_discard) + (abort_valid_o ? partial_valid_q : '0);

  // The counters sit in the register file, so we register their pulses to keep
  // the counter updates off the framing path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_cause_q <= CAUSE_NONE;
      discard_count_q <= '0;
    end else begin
      err_valid_q <= event_valid;
      err_cause_q <= event_cause;
      discard_count_q <= discard_count;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_cause_o = err_cause_q;
  assign discard_count_o = discard_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= STATE_IDLE;
      row_q           <= '0;
      col_q           <= '0;
      echo_count_q    <= '0;
      partial_valid_q <= '0;
      last_row_q      <= '0;
      last_col_q      <= '0;
    end else begin
      state_q         <= state_d;
      row_q           <= row_d;
      col_q           <= col_d;
      echo_count_q    <= echo_count_d;
      partial_valid_q <= partial_valid_d;
      if (commit_o) begin
        last_row_q <= ROW_W'(geom_next_i.rows - COUNT_W'(1));
        last_col_q <= COL_W'(geom_next_i.cols - COUNT_W'(1));
      end
    end
  end

  assign status_o = {state_q == STATE_DISCARD, in_frame};

  `BSU_ASSERT(a_one_event_source, $onehot0({disable_abort, in_scope, long_frame}), clk_i, rst_ni)
  `BSU_ASSERT(a_commit_with_start, commit_o == (beat_valid_o && beat_o.frame_start), clk_i, rst_ni)
  `BSU_ASSERT(a_no_beat_outside, beat_valid_o |-> (beat_o.frame_start || in_frame), clk_i, rst_ni)
  `BSU_ASSERT(a_row_in_frame, (beat_valid_o && in_frame) |-> (row <= last_row_q), clk_i, rst_ni)
  `BSU_ASSERT(a_col_in_frame, (beat_valid_o && in_frame) |-> (col <= last_col_q), clk_i, rst_ni)
  `BSU_ASSERT(a_line_end_last_col, (beat_valid_o && beat_o.line_end) |-> col_last, clk_i, rst_ni)
  `BSU_ASSERT(a_frame_end_last_row, (beat_valid_o && beat_o.frame_end) |-> row_last, clk_i, rst_ni)
  `BSU_ASSERT(a_abort_beat_starts, (abort_valid_o && beat_valid_o) |-> beat_o.frame_start, clk_i,
              rst_ni)
  `BSU_ASSERT(a_abort_beat_cause,
              (abort_valid_o && beat_valid_o) |-> (abort_cause_o == CAUSE_TRUNCATED), clk_i, rst_ni)
  `BSU_ASSERT(a_abort_cause, abort_valid_o |-> (abort_cause_o != CAUSE_LONG_FRAME), clk_i, rst_ni)
  `BSU_ASSERT(a_partial_bound, partial_valid_q <= ECHO_CNT_W'(ECHOES), clk_i, rst_ni)
  `BSU_ASSERT(a_discard_count_bound, discard_count <= ECHO_CNT_W'(ECHOES + 1), clk_i, rst_ni)
  `BSU_ASSERT(a_cols_range,
              commit_o |-> (int'(geom_next_i.cols) inside {[MIN_COLS : MAX_COLS_LIMIT]}), clk_i,
              rst_ni)
  `BSU_ASSERT(a_rows_range,
              commit_o |-> (int'(geom_next_i.rows) inside {[2 * KERNEL_RADIUS + 1 : MAX_ROWS]}),
              clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_beat_known, {beat_valid_o, commit_o}, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_events_known, {abort_valid_o, event_valid, discard_count}, clk_i, rst_ni)
  `BSU_ASSERT(a_event_has_cause, event_valid == (event_cause != CAUSE_NONE), clk_i, rst_ni)

  if (ECHOES < (1 << ECHO_IDX_W)) begin : g_echo_index_check
    `BSU_ASSERT(a_echo_index_range, beat_valid_o |-> (beat_o.echo_index < ECHO_IDX_W'(ECHOES)),
                clk_i, rst_ni)
  end

  // Cover points
  `BSU_COVER(cov_refused_start, frame_start && !pixel_room_i, clk_i, rst_ni)
  `BSU_COVER(cov_disable_with_beat, disable_abort && in_valid_q, clk_i, rst_ni)
  `BSU_COVER(cov_partial_pixel_thrown, abort_valid_o && (partial_valid_q != '0), clk_i, rst_ni)
  `BSU_COVER(cov_discard_bound, discard_count == ECHO_CNT_W'(ECHOES + 1), clk_i, rst_ni)
  `BSU_COVER(cov_watch_ended, in_valid_q && frame_complete && !enable_i, clk_i, rst_ni)
  `BSU_COVER(cov_start_line_end, frame_start && in_user_q.line_end, clk_i, rst_ni)

endmodule
