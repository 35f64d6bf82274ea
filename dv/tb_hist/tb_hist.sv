// Top-level testbench that replays one scene folder (+scene=DIR) on bsu_hist_top

`timescale 1ns / 1ps

module tb_hist #(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned GROUP     = 16,
    parameter int unsigned BINS      = 512,
    parameter int unsigned ECHOES    = 3,
    parameter int unsigned MAX_COLS  = 512
);
  import bsu_hist_pkg::*;
  import bsu_tb_pkg::*;
  import bsu_hist_tb_pkg::*;

  // 10.416 ns clock period (96 MHz)
  localparam real HALF_PERIOD_NS = 5.208;

  logic                                  clk;
  logic                                  rst_n;

  logic           [ NUM_HEADS-1:0]       s_axis_tvalid;
  logic           [ NUM_HEADS-1:0]       s_axis_tready;
  logic           [ NUM_HEADS-1:0][31:0] s_axis_tdata;
  logic           [ NUM_HEADS-1:0][ 3:0] s_axis_tuser;
  logic           [ NUM_HEADS-1:0]       m_axis_tvalid;
  logic           [ NUM_HEADS-1:0]       m_axis_tready;
  logic           [ NUM_HEADS-1:0][31:0] m_axis_tdata;
  logic           [ NUM_HEADS-1:0][ 2:0] m_axis_tuser;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic           [APB_ADDR_W-1:0]       paddr;
  logic           [APB_DATA_W-1:0]       pwdata;
  logic           [           3:0]       pstrb;
  logic           [           2:0]       pprot;
  logic           [APB_DATA_W-1:0]       prdata;
  logic                                  pready;
  logic                                  pslverr;
  logic                                  irq;

  bsu_hist_tb_env                        env;

  bsu_hist_top #(
      .NUM_HEADS(NUM_HEADS),
      .GROUP    (GROUP),
      .BINS     (BINS),
      .ECHOES   (ECHOES),
      .MAX_COLS (MAX_COLS)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tuser_o (m_axis_tuser),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_NS) clk = ~clk;
  end

  function automatic void finish_test();
    if (env != null) env.report();
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s%s", first_error, error_count > 1 ? $sformatf(" (%0d errors)",
                                                                             error_count) : "");
      $fatal(1, "scene failed");
    end
  endfunction

  // Scene and reset
  initial begin
    string dir;
    bsu_hist_tb_scene scene;
    rst_n         = 1'b1;
    s_axis_tvalid = '0;
    m_axis_tready = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    trace         = $test$plusargs("trace");
    if (!$value$plusargs("scene=%s", dir)) begin
      report_error("no scene given, run with +scene=DIR");
      finish_test();
    end
    scene = new(dir);
    if (!scene.load(NUM_HEADS, GROUP, BINS, ECHOES, MAX_COLS)) finish_test();
    $display(
        "scene %s: %0d heads, GROUP %0d, BINS %0d, ECHOES %0d, MAX_COLS %0d, watchdog %0d cycles",
        dir, NUM_HEADS, GROUP, BINS, ECHOES, MAX_COLS, scene.watchdog);
    env = new(scene);

    // The falling edge at 1 ns resets the block before the first clock edge
    #1 rst_n = 1'b0;

    // Reset changes half a cycle after the edge that decided it, so that the
    // assertion is seen asynchronously and the release through the synchronizer
    forever begin
      @(negedge clk);
      rst_n = env.rst_n;
    end
  end

  // Cycle loop. Outputs are read at the rising edge before the block's flops
  // update, and inputs change after the edge.
  always @(posedge clk) begin
    if (env != null && !env.finished) begin
      env.s_tready = MAX_HEADS'(s_axis_tready);
      env.m_tvalid = MAX_HEADS'(m_axis_tvalid);
      env.prdata   = prdata;
      env.pready   = pready;
      env.pslverr  = pslverr;
      env.irq      = irq;
      for (int h = 0; h < NUM_HEADS; h++) begin
        env.m_tdata[h] = m_axis_tdata[h];
        env.m_tuser[h] = m_axis_tuser[h];
      end
      env.step();
      drive_ports();
      if (env.finished) finish_test();
    end
  end

  task automatic drive_ports();
    logic [NUM_HEADS-1:0] tvalid;
    logic [NUM_HEADS-1:0][31:0] tdata;
    logic [NUM_HEADS-1:0][3:0] tuser;
    logic [NUM_HEADS-1:0] tready;
    for (int h = 0; h < NUM_HEADS; h++) begin
      tvalid[h] = env.s_tvalid[h];
      tdata[h]  = env.s_tdata[h];
      tuser[h]  = env.s_tuser[h];
      tready[h] = env.m_tready[h];
    end
    s_axis_tvalid <= tvalid;
    s_axis_tdata  <= tdata;
    s_axis_tuser  <= tuser;
    m_axis_tready <= tready;
    psel          <= env.apb.psel;
    penable       <= env.apb.penable;
    pwrite        <= env.apb.pwrite;
    paddr         <= env.apb.paddr;
    pwdata        <= env.apb.pwdata;
    pstrb         <= env.apb.pstrb;
    pprot         <= env.apb.pprot;
  endtask

endmodule
