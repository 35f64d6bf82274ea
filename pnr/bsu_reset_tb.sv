// Reset of the synthesized netlist from an unknown state

`timescale 1ns / 1ps

module bsu_reset_tb #(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned MAX_COLS      = 512,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2
);
  import bsu_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned WATCH_CYCLES = 64;

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic [NUM_HEADS-1:0]       s_axis_tready;
  logic                       m_axis_tvalid;
  logic [63:0]                m_axis_tdata;
  logic                       m_axis_tlast;
  logic [APB_DATA_W-1:0]      prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;
  int unsigned                failures = 0;

  bsu_top #(
      .NUM_HEADS    (NUM_HEADS),
      .MAX_COLS     (MAX_COLS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i('0),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i ('0),
      .s_axis_tuser_i ('0),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tlast_o (m_axis_tlast),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .paddr_i        ('0),
      .pwdata_i       ('0),
      .pstrb_i        ('0),
      .pprot_i        ('0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  always #5.208 clk = ~clk;

  // Control outputs
  function automatic void check_known(string when);
    if ($isunknown({s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq})) begin
      failures++;
      $display("%t %s: tready %b tvalid %b tlast %b pready %b pslverr %b irq %b", $realtime,
               when, s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq);
    end
  endfunction

  initial begin
    // The block powers up with the reset released, so every flop starts unknown.
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 check_known("in reset");
    @(negedge clk) rst_n = 1'b1;

    repeat (WATCH_CYCLES) begin
      @(posedge clk);
      #1 check_known("after reset");
    end

    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d cycles with an unknown control output", failures);
      $fatal(1, "reset check failed");
    end
  end

endmodule
