// We hold the abort markers that meet a flush until the flush's own marker is
// queued, and hand them back in arrival order. Each marker keeps its control
// bits apart from its statistics, so the former decodes the head entry from a
// few flops.

`include "bsu_assert.svh"

module bsu_window_park
  import bsu_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic clk_i,
    // The assertions' disable condition reads the reset, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Marker in
    input  logic                push_i,
    input  logic                push_parity_i,
    input  cause_e              push_cause_i,
    input  logic                push_row_r_i,
    input  logic   [STAT_W-1:0] push_echoes_i,
    input  logic   [STAT_W-1:0] push_sat_i,
    output logic                full_o,

    // Oldest marker
    input  logic                pop_i,
    output logic                waiting_o,
    output logic                head_parity_o,
    output cause_e              head_cause_o,
    output logic                head_row_r_o,
    output logic   [STAT_W-1:0] head_echoes_o,
    output logic   [STAT_W-1:0] head_sat_o
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic   parity;
    cause_e cause;
    logic   row_r_seen;
  } park_tag_t;

  typedef struct packed {
    logic [STAT_W-1:0] echoes_in;
    logic [STAT_W-1:0] sat_pixels;
  } park_stats_t;

  // The pointers wrap on their own.
  if (DEPTH != (1 << IDX_W)) begin : g_depth_check
    $error("DEPTH must be a power of two");
  end

  park_tag_t   [  DEPTH-1:0] tag_q;
  park_stats_t [  DEPTH-1:0] stats_q;
  logic        [  IDX_W-1:0] head_q;
  logic        [  IDX_W-1:0] tail_q;
  logic        [LEVEL_W-1:0] count_q;

  assign waiting_o     = (count_q != '0);
  assign full_o        = (32'(count_q) == DEPTH);

  assign head_parity_o = tag_q[head_q].parity;
  assign head_cause_o  = tag_q[head_q].cause;
  assign head_row_r_o  = tag_q[head_q].row_r_seen;
  assign head_echoes_o = stats_q[head_q].echoes_in;
  assign head_sat_o    = stats_q[head_q].sat_pixels;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) tail_q <= IDX_W'(tail_q + 1'b1);
      if (pop_i) head_q <= IDX_W'(head_q + 1'b1);
      count_q <= count_q + LEVEL_W'(push_i) - LEVEL_W'(pop_i);
    end
  end

  // Markers, not reset
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      tag_q[tail_q]   <= '{push_parity_i, push_cause_i, push_row_r_i};
      stats_q[tail_q] <= '{push_echoes_i, push_sat_i};
    end
  end

  // Checks
  `BSU_ASSERT(a_park_count, 32'(count_q) <= DEPTH, clk_i, rst_ni)
  `BSU_ASSERT(a_park_tail, tail_q == IDX_W'(head_q + count_q), clk_i, rst_ni)
  `BSU_ASSERT(a_push_room, push_i |-> !full_o, clk_i, rst_ni)
  `BSU_ASSERT(a_pop_waiting, pop_i |-> waiting_o, clk_i, rst_ni)
  `BSU_ASSERT(a_head_known, waiting_o |-> !$isunknown(tag_q[head_q]), clk_i, rst_ni)

endmodule
