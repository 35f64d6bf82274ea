// We hold one head's sliding window of aggressor summaries and the center words
// that trail it, and queue the scoring jobs that each column step completes.
// Columns come from the former's step queue; after a line's last column we shift
// in R empty columns ourselves. A step moves on as soon as its jobs have a place
// in the job queue, so engine cycles overlap the line-store slots of the columns
// behind them, and the end-of-frame token leaves once the frame's last job is gone.

`include "bsu_assert.svh"

module bsu_window_regs
  import bsu_pkg::*;
#(
    parameter int unsigned HEAD          = 0,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2,
    parameter int unsigned JOB_DEPTH     = 2
) (
    input logic clk_i,
    // The assertions' disable condition reads the reset, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Step queue head
    input  logic                             step_valid_i,
    output logic                             step_pop_o,
    input  logic                             step_column_i,
    input  logic                             step_abort_i,
    input  logic                             step_line_end_i,
    input  logic                             step_parity_i,
    input  logic         [        ROW_W-1:0] step_row_i,
    input  logic         [        COL_W-1:0] step_col_i,
    input  cause_e                           step_cause_i,
    input  logic                             step_row_r_i,
    input  logic         [       STAT_W-1:0] step_echoes_i,
    input  logic         [       STAT_W-1:0] step_sat_i,
    input  summary_t     [2*KERNEL_RADIUS:0] step_summary_i,
    input  center_word_t [       ECHOES-1:0] step_centers_i,

    // Frame closed without work
    output logic close_valid_o,
    output logic close_parity_o,

    // Jobs and end-of-frame token
    output logic                                 final_valid_o,
    input  logic                                 final_ready_i,
    output job_t                                 final_job_o,
    output summary_t     [ LANES-1:0]            final_lanes_o,
    output center_word_t [ECHOES-1:0]            final_echoes_o,
    output logic                                 early_valid_o,
    input  logic                                 early_ready_i,
    output job_t                                 early_job_o,
    output summary_t     [       1:0][LANES-1:0] early_lanes_o,
    output center_word_t [ECHOES-1:0]            early_echoes_o,
    output logic                                 eof_valid_o,
    input  logic                                 eof_ready_i,
    output eof_t                                 eof_o
);

  localparam int unsigned R = KERNEL_RADIUS;
  localparam int unsigned SPAN = 2 * R + 1;
  localparam int unsigned PAD_W = $clog2(R + 1);
  localparam int unsigned STAT_LOW_W = STAT_W / 2;
  localparam int unsigned STAT_HIGH_W = STAT_W - STAT_LOW_W;

  typedef center_word_t [ECHOES-1:0] centers_t;

  function automatic logic any_echo(input centers_t centers);
    logic found;
    found = 1'b0;
    for (int unsigned e = 0; e < ECHOES; e++) found |= centers[e].echo.valid;
    return found;
  endfunction

  function automatic logic [ECHO_CNT_W-1:0] valid_echoes(input centers_t centers);
    logic [ECHO_CNT_W-1:0] count;
    count = '0;
    for (int unsigned e = 0; e < ECHOES; e++) begin
      count += ECHO_CNT_W'(centers[e].echo.valid);
    end
    return count;
  endfunction

  // Kernel map lookups, wrapped so that the lanes fold to constants
  function automatic int unsigned final_kernel(input logic [2:0] lane);
    return (R > 1) ? KMAP_R2[2][lane] : KMAP_R1[lane];
  endfunction

  function automatic int unsigned early_kernel(input logic [1:0] phase, input logic [2:0] lane);
    return KMAP_R2[phase][lane];
  endfunction

  // Job queue, entry 0 presented and entries moving toward it
  localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH + 1);

  typedef struct packed {
    logic                      parity;
    logic [ROW_W-1:0]          row;
    logic [COL_W-1:0]          col;
    summary_t [LANES-1:0]      final_lanes;
    summary_t [1:0][LANES-1:0] early_lanes;
    centers_t                  final_echoes;
    centers_t                  early_echoes;
  } job_entry_t;

  // Window by column age (0 holds the newest column) and row (0 the oldest row)
  summary_t   [       SPAN-1:0][ SPAN-1:0] window_q;
  centers_t   [            R:0]            centers_q;
  summary_t   [       SPAN-1:0][ SPAN-1:0] window_d;
  centers_t   [            R:0]            centers_d;

  // Job queue
  logic       [  JOB_DEPTH-1:0]            job_final_q;
  logic       [  JOB_DEPTH-1:0]            job_early_q;
  job_entry_t [  JOB_DEPTH-1:0]            job_q;
  logic       [JOB_COUNT_W-1:0]            job_count_q;
  job_entry_t                              job_d;
  summary_t   [      LANES-1:0]            final_lanes_d;
  summary_t   [            1:0][LANES-1:0] early_lanes_d;
  centers_t                                early_echoes_d;
  logic                                    job_final_d;
  logic                                    job_early_d;
  logic                                    job_push;
  logic                                    job_done;
  logic                                    job_room;
  logic       [JOB_COUNT_W-1:0]            job_slot;

  logic                                    parity_q;
  logic       [      ROW_W-1:0]            row_q;
  logic       [      COL_W-1:0]            col_q;
  logic       [      PAD_W-1:0]            pads_q;
  logic                                    had_work_q;
  logic       [     STAT_W-1:0]            scored_q;
  logic       [ ECHO_CNT_W-1:0]            taken_echoes_q;
  logic       [   STAT_LOW_W:0]            drop_low;
  logic       [STAT_HIGH_W-1:0]            drop_high;
  logic       [STAT_HIGH_W-1:0]            drop_high_borrow;
  logic                                    eof_valid_q;
  eof_t                                    eof_q;

  logic                                    final_taken;
  logic                                    early_taken;
  logic                                    step_free;
  logic                                    do_pad;
  logic                                    do_column;
  logic                                    do_marker;
  logic                                    shift;

  // Jobs of the window position after a shift. Centers outside the line hold
  // no echo, so the echo check alone decides whether a job exists.
  assign job_final_d = any_echo(centers_q[R-1]);
  assign job_early_d = (R > 1) && any_echo(centers_q[0]);

  assign final_taken = job_final_q[0] && final_ready_i;
  assign early_taken = job_early_q[0] && early_ready_i;
  assign job_done = (job_final_q[0] || job_early_q[0]) && (!job_final_q[0] || final_ready_i) &&
                    (!job_early_q[0] || early_ready_i);
  assign job_room = (32'(job_count_q) < JOB_DEPTH) || job_done;
  assign step_free = !eof_valid_q && (job_room || !(job_final_d || job_early_d));
  assign do_pad = (pads_q != '0) && step_free;
  assign do_column = (pads_q == '0) && step_valid_i && step_column_i && step_free;
  assign do_marker   = (pads_q == '0) && step_valid_i && !step_column_i &&
                       (job_count_q == '0) && !eof_valid_q && (taken_echoes_q == '0);
  assign shift = do_pad || do_column;
  assign step_pop_o = do_column || do_marker;

  // Window shift, cleared when a frame is abandoned. The shifted window and the
  // new job tell a pad from a column by pads_q, which in a shift says the same as
  // do_pad, to keep the scheduler's ready out of their data.
  always_comb begin
    for (int unsigned a = SPAN - 1; a > 0; a--) window_d[a] = window_q[a-1];
    for (int unsigned a = R; a > 0; a--) centers_d[a] = centers_q[a-1];
    window_d[0]  = (pads_q != '0) ? '0 : step_summary_i;
    centers_d[0] = (pads_q != '0) ? '0 : step_centers_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q  <= '0;
      centers_q <= '0;
    end else if (do_marker && step_abort_i) begin
      window_q  <= '0;
      centers_q <= '0;
    end else if (shift) begin
      window_q  <= window_d;
      centers_q <= centers_d;
    end
  end

  // Window position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= 1'b0;
      row_q    <= '0;
      col_q    <= '0;
      pads_q   <= '0;
    end else begin
      if (do_column) begin
        parity_q <= step_parity_i;
        row_q    <= step_row_i;
        col_q    <= step_col_i;
        pads_q   <= step_line_end_i ? PAD_W'(R) : '0;
      end else if (do_pad) begin
        col_q  <= col_q + 1'b1;
        pads_q <= pads_q - 1'b1;
      end
    end
  end

  // New entry, taken from the shifted window
  always_comb begin
    job_d              = '0;
    job_d.parity       = (pads_q == '0) ? step_parity_i : parity_q;
    job_d.row          = (pads_q == '0) ? step_row_i : row_q;
    job_d.col          = (pads_q == '0) ? step_col_i : col_q + 1'b1;
    job_d.final_lanes  = final_lanes_d;
    job_d.final_echoes = centers_d[R];
    job_d.early_lanes  = early_lanes_d;
    job_d.early_echoes = early_echoes_d;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_final_lane
    localparam int unsigned K = final_kernel(3'(l));
    localparam int COL_AGE = int'(R) - kernel_dx(K);
    localparam int ROW_POS = int'(R) + kernel_dy(K);
    assign final_lanes_d[l] = window_d[COL_AGE][ROW_POS];
  end

  if (R > 1) begin : g_early
    for (genvar p = 0; p < 2; p++) begin : g_phase
      for (genvar l = 0; l < LANES; l++) begin : g_lane
        localparam int unsigned K = early_kernel(2'(p), 3'(l));
        localparam int COL_AGE = int'(R) - 1 - kernel_dx(K);
        localparam int ROW_POS = int'(R) + kernel_dy(K);
        assign early_lanes_d[p][l] = window_d[COL_AGE][ROW_POS];
      end
    end
    assign early_echoes_d = centers_d[R-1];
  end else begin : g_no_early
    assign early_lanes_d  = '0;
    assign early_echoes_d = '0;
  end

  // Job queue. A push goes behind the entries that stay, and a done entry 0
  // makes room in the same cycle.
  assign job_push = shift && (job_final_d || job_early_d);
  assign job_slot = job_count_q - JOB_COUNT_W'(job_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_final_q <= '0;
      job_early_q <= '0;
      job_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < JOB_DEPTH; i++) begin
        if (job_push && (32'(job_slot) == i)) begin
          job_final_q[i] <= job_final_d;
          job_early_q[i] <= job_early_d;
        end else if (job_done) begin
          job_final_q[i] <= (i + 1 < JOB_DEPTH) ? job_final_q[(i+1)%JOB_DEPTH] : 1'b0;
          job_early_q[i] <= (i + 1 < JOB_DEPTH) ? job_early_q[(i+1)%JOB_DEPTH] : 1'b0;
        end else if (i == 0) begin
          if (final_taken) job_final_q[i] <= 1'b0;
          if (early_taken) job_early_q[i] <= 1'b0;
        end
      end
      job_count_q <= job_count_q + JOB_COUNT_W'(job_push) - JOB_COUNT_W'(job_done);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < JOB_DEPTH; i++) job_q[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < JOB_DEPTH; i++) begin
        if (job_push && (32'(job_slot) == i)) begin
          job_q[i] <= job_d;
        end else if (job_done && (i + 1 < JOB_DEPTH)) begin
          job_q[i] <= job_q[(i+1)%JOB_DEPTH];
        end
      end
    end
  end

  // Frame totals and token. A taken final's echoes are counted a cycle later,
  // so a marker waits until the count is in. The drop count is a difference of
  // two halves, the high half worked out for both borrows at once.
  assign drop_low = {1'b0, step_echoes_i[STAT_LOW_W-1:0]} - {1'b0, scored_q[STAT_LOW_W-1:0]};
  assign drop_high = step_echoes_i[STAT_W-1:STAT_LOW_W] - scored_q[STAT_W-1:STAT_LOW_W];
  assign drop_high_borrow = step_echoes_i[STAT_W-1:STAT_LOW_W] + ~scored_q[STAT_W-1:STAT_LOW_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_echoes_q <= '0;
    end else begin
      taken_echoes_q <= final_taken ? valid_echoes(job_q[0].final_echoes) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      had_work_q  <= 1'b0;
      scored_q    <= '0;
      eof_valid_q <= 1'b0;
      eof_q       <= '0;
    end else if (do_marker) begin
      had_work_q             <= 1'b0;
      scored_q               <= '0;
      eof_valid_q            <= 1'b1;
      eof_q                  <= '0;
      eof_q.head             <= HEAD_W'(HEAD);
      eof_q.parity           <= step_parity_i;
      eof_q.had_work         <= had_work_q;
      eof_q.cause            <= step_cause_i;
      eof_q.stats.echoes_in  <= step_echoes_i;
      eof_q.stats.sat_pixels <= step_sat_i;
      if (step_abort_i) begin
        eof_q.stats.drop_abort <= {
          drop_low[STAT_LOW_W] ? drop_high_borrow : drop_high, drop_low[STAT_LOW_W-1:0]
        };
      end
    end else begin
      if (final_taken || early_taken) had_work_q <= 1'b1;
      scored_q <= scored_q + STAT_W'(taken_echoes_q);
      if (eof_ready_i) eof_valid_q <= 1'b0;
    end
  end

  assign close_valid_o  = do_marker && step_row_r_i && !had_work_q;
  assign close_parity_o = step_parity_i;

  // Outputs
  assign final_valid_o  = job_final_q[0];
  assign final_job_o    = '{parity: job_q[0].parity, row: job_q[0].row, col: job_q[0].col};
  assign final_lanes_o  = job_q[0].final_lanes;
  assign final_echoes_o = job_q[0].final_echoes;
  assign early_valid_o  = job_early_q[0];
  assign early_job_o    = '{parity: job_q[0].parity, row: job_q[0].row, col: job_q[0].col + 1'b1};
  assign early_lanes_o  = job_q[0].early_lanes;
  assign early_echoes_o = job_q[0].early_echoes;
  assign eof_valid_o    = eof_valid_q;
  assign eof_o          = eof_q;

  // Checks
`ifndef BSU_ASSERTIONS_OFF
  logic [$bits(final_job_o)+$bits(final_lanes_o)+$bits(final_echoes_o)-1:0] final_job;
  logic [$bits(early_job_o)+$bits(early_lanes_o)+$bits(early_echoes_o)-1:0] early_job;
  logic                                                                     final_stall;
  logic                                                                     early_stall;
  logic                                                                     eof_stall;

  assign final_job   = {final_job_o, final_lanes_o, final_echoes_o};
  assign early_job   = {early_job_o, early_lanes_o, early_echoes_o};
  assign final_stall = final_valid_o && !final_ready_i;
  assign early_stall = early_valid_o && !early_ready_i;
  assign eof_stall   = eof_valid_o && !eof_ready_i;
`endif

  `BSU_ASSERT(a_final_hold, final_stall |=> (final_valid_o && $stable(final_job)), clk_i, rst_ni)
  `BSU_ASSERT(a_early_hold, early_stall |=> (early_valid_o && $stable(early_job)), clk_i, rst_ni)
  `BSU_ASSERT(a_eof_hold, eof_stall |=> (eof_valid_o && $stable(eof_o)), clk_i, rst_ni)
  `BSU_ASSERT(a_no_job_with_token, eof_valid_o |-> (!final_valid_o && !early_valid_o), clk_i,
              rst_ni)
  `BSU_ASSERT(a_final_echo, final_valid_o |-> any_echo(final_echoes_o), clk_i, rst_ni)
  `BSU_ASSERT(a_early_echo, early_valid_o |-> any_echo(early_echoes_o), clk_i, rst_ni)
  `BSU_ASSERT(a_pads_range, 32'(pads_q) <= R, clk_i, rst_ni)
  `BSU_ASSERT(a_job_count, 32'(job_count_q) <= JOB_DEPTH, clk_i, rst_ni)
  `BSU_ASSERT(a_marker_no_job, do_marker |-> !job_push, clk_i, rst_ni)
  `BSU_COVER(c_step_on_take, shift && (final_taken || early_taken), clk_i, rst_ni)
  `BSU_COVER(c_step_past_job, job_push && (job_count_q != '0) && !job_done, clk_i, rst_ni)
  `BSU_COVER(c_job_queue_full, job_count_q == JOB_COUNT_W'(JOB_DEPTH), clk_i, rst_ni)
  `BSU_COVER(c_empty_step_past_full,
             shift && !job_push && (job_count_q == JOB_COUNT_W'(JOB_DEPTH)) && !job_done, clk_i,
             rst_ni)

  for (genvar i = 0; i < JOB_DEPTH; i++) begin : g_job_checks
    `BSU_ASSERT(a_job_flags, (32'(job_count_q) > i) == (job_final_q[i] || job_early_q[i]), clk_i,
                rst_ni)
    `BSU_ASSERT(a_job_frame, (32'(job_count_q) > i) |-> (job_q[i].parity == parity_q), clk_i,
                rst_ni)
  end
  `BSU_COVER(c_partial_drop,
             do_marker && step_abort_i && (scored_q != '0) && (scored_q != step_echoes_i), clk_i,
             rst_ni)
  `BSU_ASSERT(a_scored_all, (do_marker && !step_abort_i) |-> (scored_q == step_echoes_i), clk_i,
              rst_ni)
  `BSU_ASSERT(a_scored_part, (do_marker && step_abort_i) |-> (scored_q <= step_echoes_i), clk_i,
              rst_ni)

endmodule
