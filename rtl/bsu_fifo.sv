// Flop FIFO with show-ahead read

`include "bsu_assert.svh"

module bsu_fifo #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 2
) (
    input  logic                       clk_i,
    // The assertions sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       push_i,
    input  logic [          WIDTH-1:0] data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          WIDTH-1:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);

  logic [  WIDTH-1:0] slots_q     [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [LEVEL_W-1:0] count_q;
  logic               push;
  logic               pop;

  assign full_o  = (count_q == LEVEL_W'(DEPTH));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign data_o  = slots_q[read_ptr_q];

  assign push    = push_i && !full_o;
  assign pop     = pop_i && !empty_o;

  // Pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_SLOT) ? '0 : write_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_SLOT) ? '0 : read_ptr_q + PTR_W'(1);
      end
      if (push && !pop) begin
        count_q <= count_q + LEVEL_W'(1);
      end else if (pop && !push) begin
        count_q <= count_q - LEVEL_W'(1);
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      slots_q[write_ptr_q] <= data_i;
    end
  end

  `BSU_ASSERT(a_no_push_when_full, push_i |-> !full_o, clk_i, rst_ni)
  `BSU_ASSERT(a_no_pop_when_empty, pop_i |-> !empty_o, clk_i, rst_ni)
  if (DEPTH < (1 << LEVEL_W) - 1) begin : g_level_check
    `BSU_ASSERT(a_level_in_range, count_q <= LEVEL_W'(DEPTH), clk_i, rst_ni)
  end
  `BSU_ASSERT(a_head_stable, (!empty_o && !pop_i) |=> $stable(data_o), clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_flags_known, {full_o, empty_o}, clk_i, rst_ni)

endmodule
