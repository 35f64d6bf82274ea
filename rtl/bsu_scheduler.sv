// Engine scheduler
//
// We issue one phase of one echo a cycle to the scorer. A final job has strict priority: the heads
// take turns round-robin, and once a head's final starts its valid echoes go back to back. Early
// jobs fill the remaining cycles, weighted round-robin in early cycles, and a turn is cut short
// while another head's pixel FIFO is filling. Every head keeps its own early progress, so a job
// whose turn ended or that a final preempted resumes where it stopped.

`include "bsu_assert.svh"

module bsu_scheduler
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2
) (
    input logic clk_i,
    // The assertions also sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [NUM_HEADS-1:0][WEIGHT_W-1:0] sched_weight_i,
    input logic [NUM_HEADS-1:0][$clog2(PIXEL_FIFO_DEPTH+1)-1:0] pixel_level_i,

    // Final jobs
    input  logic         [NUM_HEADS-1:0]             final_valid_i,
    output logic         [NUM_HEADS-1:0]             final_ready_o,
    input  job_t         [NUM_HEADS-1:0]             final_job_i,
    input  summary_t     [NUM_HEADS-1:0][ LANES-1:0] final_lanes_i,
    input  center_word_t [NUM_HEADS-1:0][ECHOES-1:0] final_echoes_i,

    // Early jobs
    input  logic         [NUM_HEADS-1:0]                        early_valid_i,
    output logic         [NUM_HEADS-1:0]                        early_ready_o,
    input  job_t         [NUM_HEADS-1:0]                        early_job_i,
    input  summary_t     [NUM_HEADS-1:0][       1:0][LANES-1:0] early_lanes_i,
    input  center_word_t [NUM_HEADS-1:0][ECHOES-1:0]            early_echoes_i,

    // End-of-frame tokens
    input  logic [NUM_HEADS-1:0] eof_valid_i,
    output logic [NUM_HEADS-1:0] eof_ready_o,
    input  eof_t [NUM_HEADS-1:0] eof_i,

    output issue_t issue_o,
    output logic   eof_valid_o,
    output eof_t   eof_o
);

  localparam int unsigned HEAD_IDX_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1;
  localparam int unsigned FINAL_WAIT_MAX = (NUM_HEADS - 1) * ECHOES;
  // Early wait bound at the largest weight, so that it holds whatever software writes
  localparam int unsigned WEIGHT_MAX = (1 << WEIGHT_W) - 1;
  localparam int unsigned EARLY_WAIT_MAX = (NUM_HEADS - 1) * WEIGHT_MAX * 2 * ECHOES;
  localparam int unsigned CREDIT_W = $clog2(WEIGHT_MAX * 2 * ECHOES + 1);
  localparam int unsigned LEVEL_W = $clog2(PIXEL_FIFO_DEPTH + 1);
  // A pixel FIFO at half its depth is filling. The other heads' turns then end after the two early
  // phases of one echo, which serves the head while its FIFO still has room for four pixels.
  localparam int unsigned FILLING_LEVEL = PIXEL_FIFO_DEPTH / 2;
  localparam int unsigned SHORT_TURN = 2;
  localparam int unsigned SHORT_WAIT_MAX = (NUM_HEADS - 1) * SHORT_TURN;

  typedef logic [NUM_HEADS-1:0] head_mask_t;
  typedef logic [HEAD_IDX_W-1:0] head_index_t;
  typedef logic [ECHOES-1:0] echo_mask_t;

  // Arbitration helpers
  function automatic head_mask_t lowest_head(input head_mask_t request);
    return request & (~request + head_mask_t'(1));
  endfunction

  function automatic echo_mask_t lowest_echo(input echo_mask_t request);
    return request & (~request + echo_mask_t'(1));
  endfunction

  // First request at or after the start index, wrapping around
  function automatic head_mask_t rotate_pick(input head_mask_t request, input head_index_t start);
    head_mask_t upper;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      upper[h] = (head_index_t'(h) >= start);
    end
    if ((request & upper) != '0) return lowest_head(request & upper);
    return lowest_head(request);
  endfunction

  function automatic head_index_t head_index(input head_mask_t onehot);
    head_index_t index;
    index = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (onehot[h]) index = index | head_index_t'(h);
    end
    return index;
  endfunction

  function automatic head_mask_t head_onehot(input head_index_t index);
    head_mask_t onehot;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      onehot[h] = (head_index_t'(h) == index);
    end
    return onehot;
  endfunction

  function automatic head_index_t next_head(input head_index_t index);
    return (index == head_index_t'(NUM_HEADS - 1)) ? '0 : index + head_index_t'(1);
  endfunction

  function automatic logic [ECHO_IDX_W-1:0] echo_index(input echo_mask_t onehot);
    logic [ECHO_IDX_W-1:0] index;
    index = '0;
    for (int unsigned e = 0; e < ECHOES; e++) begin
      if (onehot[e]) index = index | ECHO_IDX_W'(e);
    end
    return index;
  endfunction

  // Valid echoes of every presented job
  echo_mask_t [NUM_HEADS-1:0] final_echo_mask;
  echo_mask_t [NUM_HEADS-1:0] early_echo_mask;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      for (int unsigned e = 0; e < ECHOES; e++) begin
        final_echo_mask[h][e] = final_echoes_i[h][e].echo.valid;
        early_echo_mask[h][e] = early_echoes_i[h][e].echo.valid;
      end
    end
  end

  // Final job in progress
  logic                        final_busy_q;
  head_index_t                 final_head_q;
  echo_mask_t                  final_done_q;
  head_index_t                 final_start_q;

  // Early turn and per-head early progress
  head_index_t                 early_owner_q;
  logic        [ CREDIT_W-1:0] early_credit_q;
  head_mask_t                  filling_q;
  echo_mask_t  [NUM_HEADS-1:0] early_done_q;
  logic        [NUM_HEADS-1:0] early_second_q;

  head_index_t                 eof_start_q;

  // Final selection
  head_mask_t                  final_grant;
  echo_mask_t                  final_left;
  echo_mask_t                  final_pick;
  logic                        final_last;
  logic                        issue_final;

  always_comb begin
    if (final_busy_q) final_grant = head_onehot(final_head_q);
    else final_grant = rotate_pick(final_valid_i, final_start_q);

    final_left = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (final_grant[h]) final_left = final_echo_mask[h];
    end
    if (final_busy_q) final_left = final_left & ~final_done_q;

    final_pick  = lowest_echo(final_left);
    final_last  = (final_left & ~final_pick) == '0;
    issue_final = final_valid_i != '0;
  end

  // Early selection
  // Early work only issues in a cycle with no final presented anywhere. That also keeps a head's
  // early job behind its own final, which matters because the early partial sums belong to the
  // next center.
  head_mask_t early_open;
  logic       early_stay;
  head_mask_t early_grant;
  echo_mask_t early_left;
  echo_mask_t early_pick;
  logic       early_second;
  logic       early_last;
  logic       issue_early;

  always_comb begin
    early_open = (KERNEL_RADIUS == 2) ? early_valid_i : '0;
    early_stay = early_open[early_owner_q] && (early_credit_q != '0);
    early_grant = early_stay ? head_onehot(early_owner_q) :
        rotate_pick(early_open, next_head(early_owner_q));

    early_left = '0;
    early_second = 1'b0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (early_grant[h]) begin
        early_left   = early_echo_mask[h] & ~early_done_q[h];
        early_second = early_second_q[h];
      end
    end

    early_pick  = lowest_echo(early_left);
    early_last  = (early_left & ~early_pick) == '0;
    issue_early = !issue_final && (early_open != '0);
  end

  // Issue word
  head_mask_t issue_grant;
  issue_t     issue_d;

  always_comb begin
    issue_grant        = issue_final ? final_grant : early_grant;

    issue_d            = '0;
    issue_d.valid      = issue_final || issue_early;
    issue_d.head       = HEAD_W'(head_index(issue_grant));
    issue_d.echo_index = echo_index(issue_final ? final_pick : early_pick);
    issue_d.last_echo  = issue_final && final_last;

    if (issue_final) issue_d.phase = (KERNEL_RADIUS == 1) ? PHASE_WHOLE : PHASE_FINAL;
    else issue_d.phase = early_second ? PHASE_EARLY1 : PHASE_EARLY0;

    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (issue_final && final_grant[h]) begin
        issue_d.parity = final_job_i[h].parity;
        issue_d.row    = final_job_i[h].row;
        issue_d.col    = final_job_i[h].col;
        issue_d.lanes  = final_lanes_i[h];
        for (int unsigned e = 0; e < ECHOES; e++) begin
          if (final_pick[e]) issue_d.center = final_echoes_i[h][e];
        end
      end
      if (!issue_final && early_grant[h]) begin
        issue_d.parity = early_job_i[h].parity;
        issue_d.row    = early_job_i[h].row;
        issue_d.col    = early_job_i[h].col;
        issue_d.lanes  = early_lanes_i[h][early_second];
        for (int unsigned e = 0; e < ECHOES; e++) begin
          if (early_pick[e]) issue_d.center = early_echoes_i[h][e];
        end
      end
    end
  end

  // Job handshakes
  always_comb begin
    final_ready_o = (issue_final && final_last) ? final_grant : '0;
    early_ready_o = (issue_early && early_second && early_last) ? early_grant : '0;
  end

  // Final progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_busy_q  <= 1'b0;
      final_head_q  <= '0;
      final_done_q  <= '0;
      final_start_q <= '0;
    end else if (issue_final) begin
      if (final_last) begin
        final_busy_q  <= 1'b0;
        final_done_q  <= '0;
        final_start_q <= next_head(head_index(final_grant));
      end else begin
        final_busy_q <= 1'b1;
        final_head_q <= head_index(final_grant);
        final_done_q <= final_done_q | final_pick;
      end
    end
  end

  // Filling pixel FIFOs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        filling_q[h] <= pixel_level_i[h] >= LEVEL_W'(FILLING_LEVEL);
      end
    end
  end

  // Early progress and weighted turn
  // A turn lasts SCHED_WEIGHT x 2 x ECHOES early cycles. A weight of 0 is outside the register
  // range. It loads no credit, so the turn moves on after one phase and the head still makes
  // progress.
  logic [CREDIT_W-1:0] early_credit_base;
  logic                early_short;

  always_comb begin
    early_credit_base = early_stay ? early_credit_q : '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (!early_stay && early_grant[h]) begin
        early_credit_base = CREDIT_W'(sched_weight_i[h]) * CREDIT_W'(2 * ECHOES);
      end
    end

    early_short = (filling_q & ~early_grant) != '0;
    if (early_short && early_credit_base > CREDIT_W'(SHORT_TURN)) begin
      early_credit_base = CREDIT_W'(SHORT_TURN);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_owner_q  <= '0;
      early_credit_q <= '0;
      early_done_q   <= '0;
      early_second_q <= '0;
    end else if (issue_early) begin
      early_owner_q <= head_index(early_grant);
      if (early_credit_base != '0) early_credit_q <= early_credit_base - CREDIT_W'(1);
      else early_credit_q <= '0;
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (early_grant[h]) begin
          early_second_q[h] <= !early_second;
          if (early_second) begin
            early_done_q[h] <= early_last ? '0 : early_done_q[h] | early_pick;
          end
        end
      end
    end
  end

  // End-of-frame tokens
  // A token waits until its head has no job presented, so it lands behind the head's last phase.
  head_mask_t eof_open;
  head_mask_t eof_grant;
  eof_t       eof_d;

  always_comb begin
    eof_open  = eof_valid_i & ~final_valid_i & ~early_valid_i;
    eof_grant = rotate_pick(eof_open, eof_start_q);
    eof_d     = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (eof_grant[h]) eof_d = eof_i[h];
    end
  end

  assign eof_ready_o = eof_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eof_start_q <= '0;
    end else if (eof_grant != '0) begin
      eof_start_q <= next_head(head_index(eof_grant));
    end
  end

  // Output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_o <= '0;
    end else if (issue_d.valid) begin
      issue_o <= issue_d;
    end else begin
      issue_o.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eof_valid_o <= 1'b0;
      eof_o       <= '0;
    end else begin
      eof_valid_o <= eof_grant != '0;
      if (eof_grant != '0) eof_o <= eof_d;
    end
  end

  // Assertions

`ifndef BSU_ASSERTIONS_OFF
  localparam int unsigned WAIT_W = $clog2(FINAL_WAIT_MAX + 2);
  localparam int unsigned EARLY_WAIT_W = $clog2(EARLY_WAIT_MAX + 2);
  localparam int unsigned SHORT_WAIT_W = $clog2(SHORT_WAIT_MAX + 2);

  // Cycles each head's final has waited for its first echo
  logic [NUM_HEADS-1:0][      WAIT_W-1:0] final_wait_q;

  // Early cycles of other heads since each head's early job last issued
  logic [NUM_HEADS-1:0][EARLY_WAIT_W-1:0] early_wait_q;

  // Early cycles of other heads while each head's pixel FIFO is filling
  logic [NUM_HEADS-1:0][SHORT_WAIT_W-1:0] short_wait_q;

  // Early bound for the weights of this cycle
  logic [NUM_HEADS-1:0][EARLY_WAIT_W-1:0] early_bound;
  logic                                   final_bound_reached;
  logic                                   early_bound_reached;
  logic                                   short_bound_reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_wait_q <= '0;
      early_wait_q <= '0;
      short_wait_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (!final_valid_i[h] || final_grant[h]) final_wait_q[h] <= '0;
        else if (final_wait_q[h] != '1) final_wait_q[h] <= final_wait_q[h] + WAIT_W'(1);

        if (!early_valid_i[h] || (issue_early && early_grant[h])) early_wait_q[h] <= '0;
        else if (issue_early && early_wait_q[h] != '1) begin
          early_wait_q[h] <= early_wait_q[h] + EARLY_WAIT_W'(1);
        end

        if (!early_valid_i[h] || !filling_q[h] || (issue_early && early_grant[h])) begin
          short_wait_q[h] <= '0;
        end else if (issue_early && short_wait_q[h] != '1) begin
          short_wait_q[h] <= short_wait_q[h] + SHORT_WAIT_W'(1);
        end
      end
    end
  end

  always_comb begin
    final_bound_reached = 1'b0;
    early_bound_reached = 1'b0;
    short_bound_reached = 1'b0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      early_bound[h] = '0;
      for (int unsigned g = 0; g < NUM_HEADS; g++) begin
        if (g != h) early_bound[h] += EARLY_WAIT_W'(sched_weight_i[g]) * EARLY_WAIT_W'(2 * ECHOES);
      end
      if (final_valid_i[h] && final_grant[h] && !final_busy_q
          && (final_wait_q[h] == WAIT_W'(FINAL_WAIT_MAX)
              || final_wait_q[h] + WAIT_W'(1) == WAIT_W'(FINAL_WAIT_MAX))) begin
        final_bound_reached = 1'b1;
      end
      if (early_valid_i[h] && 32'(early_wait_q[h]) + 1 >= 32'(early_bound[h])) begin
        early_bound_reached = 1'b1;
      end
      if (early_valid_i[h] && filling_q[h] && issue_early && !early_grant[h]
          && short_wait_q[h] + SHORT_WAIT_W'(1) == SHORT_WAIT_W'(SHORT_WAIT_MAX)) begin
        short_bound_reached = 1'b1;
      end
    end
  end
`endif

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head_checks
    `BSU_ASSERT(a_final_wait_bound, final_wait_q[h] <= WAIT_W'(FINAL_WAIT_MAX), clk_i, rst_ni)
    `BSU_ASSERT(a_early_wait_bound, early_wait_q[h] <= EARLY_WAIT_W'(EARLY_WAIT_MAX), clk_i, rst_ni)
    `BSU_ASSERT(a_short_wait_bound, short_wait_q[h] <= SHORT_WAIT_W'(SHORT_WAIT_MAX), clk_i, rst_ni)
    `BSU_ASSERT(a_final_has_echo, final_valid_i[h] |-> (final_echo_mask[h] != '0), clk_i, rst_ni)
    `BSU_ASSERT(a_early_has_echo, early_valid_i[h] |-> (early_echo_mask[h] != '0), clk_i, rst_ni)
    `BSU_ASSERT(a_final_hold,
                (final_valid_i[h] && !final_ready_o[h]) |=> (final_valid_i[h] && $stable(
                    final_job_i[h]
                ) && $stable(
                    final_lanes_i[h]
                ) && $stable(
                    final_echoes_i[h]
                )),
                clk_i, rst_ni)
    `BSU_ASSERT(a_early_hold,
                (early_valid_i[h] && !early_ready_o[h]) |=> (early_valid_i[h] && $stable(
                    early_job_i[h]
                ) && $stable(
                    early_lanes_i[h]
                ) && $stable(
                    early_echoes_i[h]
                )),
                clk_i, rst_ni)
    `BSU_ASSERT(a_eof_hold,
                (eof_valid_i[h] && !eof_ready_o[h]) |=> (eof_valid_i[h] && $stable(eof_i[h])),
                clk_i, rst_ni)
    `BSU_ASSERT(a_early_not_under_final, (issue_early && early_grant[h]) |-> !final_valid_i[h],
                clk_i, rst_ni)
    `BSU_ASSERT(a_eof_behind_jobs, eof_ready_o[h] |-> !(final_valid_i[h] || early_valid_i[h]),
                clk_i, rst_ni)
  end

  `BSU_ASSERT(a_no_idle, ((final_valid_i != '0) || (early_valid_i != '0)) |-> issue_d.valid, clk_i,
              rst_ni)
  `BSU_ASSERT(a_final_back_to_back, final_busy_q |-> (issue_final && final_valid_i[final_head_q]),
              clk_i, rst_ni)
  `BSU_ASSERT(a_final_pick, issue_final |-> $onehot(final_pick), clk_i, rst_ni)
  `BSU_ASSERT(a_early_pick, issue_early |-> $onehot(early_pick), clk_i, rst_ni)
  `BSU_ASSERT(a_final_grant_onehot, issue_final |-> $onehot(final_grant), clk_i, rst_ni)
  `BSU_ASSERT(a_early_grant_onehot, $onehot0(early_grant), clk_i, rst_ni)
  `BSU_ASSERT(a_eof_grant_onehot, $onehot0(eof_grant), clk_i, rst_ni)
  `BSU_ASSERT(a_one_job_done, $onehot0(final_ready_o | early_ready_o), clk_i, rst_ni)

  if (KERNEL_RADIUS == 1) begin : g_whole_only
    `BSU_ASSERT(a_no_early_jobs, early_valid_i == '0, clk_i, rst_ni)
  end

  `BSU_ASSERT(a_weight_range, issue_early |-> (early_credit_base != '0), clk_i, rst_ni)
  `BSU_ASSERT(a_issue_echo_valid, issue_o.valid |-> issue_o.center.echo.valid, clk_i, rst_ni)
  `BSU_ASSERT(
      a_issue_last_on_final,
      (issue_o.valid && issue_o.last_echo) |-> (issue_o.phase inside {PHASE_FINAL, PHASE_WHOLE}),
      clk_i, rst_ni)
  // Waits within one cycle of their bounds
  `BSU_COVER(cov_final_wait_bound, final_bound_reached, clk_i, rst_ni)
  `BSU_COVER(cov_early_wait_bound, early_bound_reached, clk_i, rst_ni)
  `BSU_COVER(cov_short_wait_bound, short_bound_reached, clk_i, rst_ni)

  if (KERNEL_RADIUS == 1) begin : g_whole_phase
    `BSU_ASSERT(a_issue_whole, issue_o.valid |-> (issue_o.phase == PHASE_WHOLE), clk_i, rst_ni)
  end else begin : g_split_phases
    `BSU_ASSERT(a_issue_split, issue_o.valid |-> (issue_o.phase != PHASE_WHOLE), clk_i, rst_ni)
  end

endmodule
