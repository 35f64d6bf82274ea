// Top-level testbench that replays one scene folder (+scene=DIR) on bsu_top

`timescale 1ns / 1ps

module bsu_tb #(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned MAX_COLS      = 512,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2
);
  import bsu_pkg::*;
  import bsu_tb_pkg::*;

  // 10.416 ns clock period (96 MHz)
  localparam real HALF_PERIOD_NS = 5.208;

  logic                             clk;
  logic                             rst_n;

  logic      [ NUM_HEADS-1:0]       s_axis_tvalid;
  logic      [ NUM_HEADS-1:0]       s_axis_tready;
  logic      [ NUM_HEADS-1:0][31:0] s_axis_tdata;
  logic      [ NUM_HEADS-1:0][ 2:0] s_axis_tuser;
  logic                             m_axis_tvalid;
  logic                             m_axis_tready;
  logic      [          63:0]       m_axis_tdata;
  logic                             m_axis_tlast;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic      [APB_ADDR_W-1:0]       paddr;
  logic      [APB_DATA_W-1:0]       pwdata;
  logic      [           3:0]       pstrb;
  logic      [           2:0]       pprot;
  logic      [APB_DATA_W-1:0]       prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq;

  bsu_tb_env                        env;

  bsu_top #(
      .NUM_HEADS    (NUM_HEADS),
      .MAX_COLS     (MAX_COLS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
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
      .m_axis_tlast_o (m_axis_tlast),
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
    if (records_file != 0) $fclose(records_file);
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
    string records_path;
    bsu_tb_scene scene;
    rst_n         = 1'b1;
    s_axis_tvalid = '0;
    m_axis_tready = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    trace         = $test$plusargs("trace");
    if ($value$plusargs("records=%s", records_path)) records_file = $fopen(records_path, "w");
    if (!$value$plusargs("scene=%s", dir)) begin
      report_error("no scene given, run with +scene=DIR");
      finish_test();
    end
    scene = new(dir);
    if (!scene.load(NUM_HEADS, MAX_COLS, ECHOES, KERNEL_RADIUS)) finish_test();
    $display("scene %s: %0d heads, MAX_COLS %0d, ECHOES %0d, R %0d, watchdog %0d cycles", dir,
             NUM_HEADS, MAX_COLS, ECHOES, KERNEL_RADIUS, scene.watchdog);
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

  // Cycle loop. Outputs are read here before the block's flops update, and
  // inputs change after the edge.
  always @(posedge clk) begin
    if (env != null && !env.finished) begin
      env.s_tready = MAX_HEADS'(s_axis_tready);
      env.m_tvalid = m_axis_tvalid;
      env.m_tdata  = m_axis_tdata;
      env.m_tlast  = m_axis_tlast;
      env.prdata   = prdata;
      env.pready   = pready;
      env.pslverr  = pslverr;
      env.irq      = irq;
      env.step();

      s_axis_tvalid <= env.s_tvalid[NUM_HEADS-1:0];
      s_axis_tdata  <= env.s_tdata[NUM_HEADS-1:0];
      s_axis_tuser  <= env.s_tuser[NUM_HEADS-1:0];
      m_axis_tready <= env.m_tready;
      psel          <= env.apb.psel;
      penable       <= env.apb.penable;
      pwrite        <= env.apb.pwrite;
      paddr         <= env.apb.paddr;
      pwdata        <= env.apb.pwdata;
      pstrb         <= env.apb.pstrb;
      pprot         <= env.apb.pprot;
      if (env.finished) finish_test();
    end
  end

endmodule
