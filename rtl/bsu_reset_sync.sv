// Reset synchronizer: asserts at once, releases on the second clock edge

`include "bsu_assert.svh"

module bsu_reset_sync (
    input  logic clk_i,
    // The assertions sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  logic meta_q;
  // The released reset also feeds the disable condition of every assertion.
  // verilator lint_off SYNCASYNCNET
  logic sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

  `BSU_ASSERT(a_release_order, sync_q |-> meta_q, clk_i, rst_ni)

endmodule
