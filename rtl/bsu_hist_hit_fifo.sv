// Hit FIFO of one head: flop FIFO with show-ahead read

`include "bsu_assert.svh"

module bsu_hist_hit_fifo
  import bsu_hist_pkg::*;
#(
    parameter int unsigned DEPTH = HIT_FIFO_DEPTH
) (
    input  logic                             clk_i,
    // The assertions sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                             push_i,
    input  hit_entry_t                       data_i,
    input  logic                             pop_i,
    output hit_entry_t                       data_o,
    output logic                             empty_o,
    output logic       [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  // Build checks
  initial begin
    if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) $fatal(1, "DEPTH must be a power of two");
  end

  hit_entry_t               slots_q     [DEPTH];
  logic       [  PTR_W-1:0] write_ptr_q;
  logic       [  PTR_W-1:0] read_ptr_q;
  logic       [LEVEL_W-1:0] count_q;
  logic                     pop;

  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign data_o  = slots_q[read_ptr_q];

  assign pop     = pop_i && !empty_o;

  // Pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + PTR_W'(1);
      end
      count_q <= count_q + LEVEL_W'(push_i) - LEVEL_W'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      slots_q[write_ptr_q] <= data_i;
    end
  end

  `BSU_ASSERT(a_no_overflow, (32'(count_q) + 32'(push_i)) <= DEPTH, clk_i, rst_ni)
  `BSU_ASSERT(a_no_pop_when_empty, pop_i |-> !empty_o, clk_i, rst_ni)
  `BSU_ASSERT(a_level_in_range, 32'(count_q) <= DEPTH, clk_i, rst_ni)
  `BSU_ASSERT(a_head_stable, (!empty_o && !pop_i) |=> $stable(data_o), clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_controls_known, {push_i, pop_i}, clk_i, rst_ni)
  `BSU_ASSERT(a_head_known, !empty_o |-> !$isunknown(data_o), clk_i, rst_ni)

  `BSU_COVER(cov_full, 32'(count_q) == DEPTH, clk_i, rst_ni)

endmodule
