// We hold one head's sliding window of aggressor summaries and the center words
// that trail it, and present the scoring jobs that each column step completes.
// Columns come from the former's step queue; after a line's last column we shift
// in R empty columns ourselves. A step waits until every job of the previous step
// was taken, and the end-of-frame token leaves once the frame's last job is gone.

`include "bsu_assert.svh"

module bsu_window_regs
  import bsu_pkg::*;
#(
    parameter int unsigned HEAD          = 0,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2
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

  // Window by column age (0 holds the newest column) and row (0 the oldest row)
  summary_t [       SPAN-1:0][SPAN-1:0] window_q;
  centers_t [            R:0]           centers_q;

  logic                                 final_q;
  logic                                 early_q;
  logic                                 parity_q;
  logic     [      ROW_W-1:0]           row_q;
  logic     [      COL_W-1:0]           col_q;
  logic     [      PAD_W-1:0]           pads_q;
  logic                                 had_work_q;
  logic     [     STAT_W-1:0]           scored_q;
  logic     [ ECHO_CNT_W-1:0]           taken_echoes_q;
  logic     [   STAT_LOW_W:0]           drop_low;
  logic     [STAT_HIGH_W-1:0]           drop_high;
  logic     [STAT_HIGH_W-1:0]           drop_high_borrow;
  logic                                 eof_valid_q;
  eof_t                                 eof_q;

  logic                                 final_taken;
  logic                                 early_taken;
  logic                                 jobs_clear;
  logic                                 do_pad;
  logic                                 do_column;
  logic                                 do_marker;
  logic                                 shift;

  assign final_taken = final_q && final_ready_i;
  assign early_taken = early_q && early_ready_i;
  assign jobs_clear = (!final_q || final_ready_i) && (!early_q || early_ready_i) && !eof_valid_q;
  assign do_pad = (pads_q != '0) && jobs_clear;
  assign do_column = (pads_q == '0) && step_valid_i && step_column_i && jobs_clear;
  assign do_marker   = (pads_q == '0) && step_valid_i && !step_column_i &&
                       !final_q && !early_q && !eof_valid_q && (taken_echoes_q == '0);
  assign shift = do_pad || do_column;
  assign step_pop_o = do_column || do_marker;

  // Window shift, cleared when a frame is abandoned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q  <= '0;
      centers_q <= '0;
    end else if (do_marker && step_abort_i) begin
      window_q  <= '0;
      centers_q <= '0;
    end else if (shift) begin
      for (int unsigned a = SPAN - 1; a > 0; a--) window_q[a] <= window_q[a-1];
      for (int unsigned a = R; a > 0; a--) centers_q[a] <= centers_q[a-1];
      window_q[0]  <= do_pad ? '0 : step_summary_i;
      centers_q[0] <= do_pad ? '0 : step_centers_i;
    end
  end

  // Jobs of the new window position. Centers outside the line hold no echo, so
  // the echo check alone decides whether a job exists.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q  <= 1'b0;
      early_q  <= 1'b0;
      parity_q <= 1'b0;
      row_q    <= '0;
      col_q    <= '0;
      pads_q   <= '0;
    end else begin
      if (shift) begin
        final_q <= any_echo(centers_q[R-1]);
        early_q <= (R > 1) && any_echo(centers_q[0]);
      end else begin
        if (final_taken) final_q <= 1'b0;
        if (early_taken) early_q <= 1'b0;
      end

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
      taken_echoes_q <= final_taken ? valid_echoes(centers_q[R]) : '0;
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
  assign final_valid_o  = final_q;
  assign final_job_o    = '{parity: parity_q, row: row_q, col: col_q};
  assign final_echoes_o = centers_q[R];
  assign early_valid_o  = early_q;
  assign early_job_o    = '{parity: parity_q, row: row_q, col: col_q + 1'b1};
  assign eof_valid_o    = eof_valid_q;
  assign eof_o          = eof_q;

  for (genvar l = 0; l < LANES; l++) begin : g_final_lane
    localparam int unsigned K = final_kernel(3'(l));
    localparam int COL_AGE = int'(R) - kernel_dx(K);
    localparam int ROW_POS = int'(R) + kernel_dy(K);
    assign final_lanes_o[l] = window_q[COL_AGE][ROW_POS];
  end

  if (R > 1) begin : g_early
    for (genvar p = 0; p < 2; p++) begin : g_phase
      for (genvar l = 0; l < LANES; l++) begin : g_lane
        localparam int unsigned K = early_kernel(2'(p), 3'(l));
        localparam int COL_AGE = int'(R) - 1 - kernel_dx(K);
        localparam int ROW_POS = int'(R) + kernel_dy(K);
        assign early_lanes_o[p][l] = window_q[COL_AGE][ROW_POS];
      end
    end
    assign early_echoes_o = centers_q[R-1];
  end else begin : g_no_early
    assign early_lanes_o  = '0;
    assign early_echoes_o = '0;
  end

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
  `BSU_COVER(c_step_on_take, shift && (final_taken || early_taken), clk_i, rst_ni)
  `BSU_COVER(c_partial_drop,
             do_marker && step_abort_i && (scored_q != '0) && (scored_q != step_echoes_i), clk_i,
             rst_ni)
  `BSU_ASSERT(a_scored_all, (do_marker && !step_abort_i) |-> (scored_q == step_echoes_i), clk_i,
              rst_ni)
  `BSU_ASSERT(a_scored_part, (do_marker && step_abort_i) |-> (scored_q <= step_echoes_i), clk_i,
              rst_ni)

endmodule
