// Histogram engine register header test: runs the C program of bsu_hist_header_test.c on bsu_hist_top

`timescale 1ns / 1ps

module tb_bsu_hist_header
  import bsu_hist_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned GROUP     = 16,
    parameter int unsigned BINS      = 512,
    parameter int unsigned ECHOES    = 3,
    parameter int unsigned MAX_COLS  = 512
);

  localparam real HALF_PERIOD_NS = 5.208;
  localparam int ACCESS_LIMIT = 8;
  localparam int BEAT_LIMIT = 64;
  localparam int POLL_GAP = 16;
  localparam int POLL_LIMIT = 20000;

  // Operation kinds of the C program
  localparam int OP_END = 0;
  localparam int OP_WRITE = 1;
  localparam int OP_READ = 2;
  localparam int OP_POLL = 3;
  localparam int OP_BEAT = 4;
  localparam int OP_IDLE = 5;
  localparam int OP_SINK = 6;
  localparam int OP_IRQ_LEVEL = 7;
  localparam int OP_RESET = 8;
  localparam int OP_WAIT_READY = 9;

  import "DPI-C" function int hist_test_start(
    input int heads,
    input int group_size,
    input int bin_count,
    input int echo_count,
    input int cols
  );
  import "DPI-C" function int hist_test_next(
    output int          head,
    output int unsigned addr,
    output int unsigned data,
    output int unsigned user
  );
  import "DPI-C" function void hist_test_result(
    input int unsigned rdata,
    input int          err
  );
  import "DPI-C" function void hist_test_beat(
    input int          head,
    input int unsigned tdata,
    input int unsigned tuser
  );
  import "DPI-C" function int hist_test_finish();

  logic                        clk;
  logic                        rst_n;
  logic [ NUM_HEADS-1:0]       s_axis_tvalid;
  logic [ NUM_HEADS-1:0]       s_axis_tready;
  logic [ NUM_HEADS-1:0][31:0] s_axis_tdata;
  logic [ NUM_HEADS-1:0][ 3:0] s_axis_tuser;
  logic [ NUM_HEADS-1:0]       m_axis_tvalid;
  logic [ NUM_HEADS-1:0]       m_axis_tready;
  logic [ NUM_HEADS-1:0][31:0] m_axis_tdata;
  logic [ NUM_HEADS-1:0][ 2:0] m_axis_tuser;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [APB_ADDR_W-1:0]       paddr;
  logic [APB_DATA_W-1:0]       pwdata;
  logic [           3:0]       pstrb;
  logic [APB_DATA_W-1:0]       prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;
  int                          problems;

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
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_NS) clk = ~clk;
  end

  // Inputs change after a rising edge and outputs are sampled at the falling
  // edge, so nothing races with the block's flops.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (m_axis_tvalid[h] === 1'b1 && m_axis_tready[h]) begin
          if ($isunknown({m_axis_tdata[h], m_axis_tuser[h]})) begin
            $display("MISMATCH head %0d beat %h user %b", h, m_axis_tdata[h], m_axis_tuser[h]);
            problems++;
          end
          hist_test_beat(h, m_axis_tdata[h], 32'(m_axis_tuser[h]));
        end
      end
    end
  end

  // Outputs stay low in reset and up to the second rising edge after it
  task automatic check_quiet(input string when);
    if (irq !== 1'b0 || pready !== 1'b0 || m_axis_tvalid !== '0 || s_axis_tready !== '0) begin
      $display("MISMATCH %s: irq %b pready %b m_axis_tvalid %b s_axis_tready %b", when, irq,
               pready, m_axis_tvalid, s_axis_tready);
      problems++;
    end
  endtask

  // A frame-start beat of every head waits at the inputs through the reset.
  // The task returns at the second rising edge after the release, so the next
  // access starts in the first cycle in which the block may take it.
  task automatic reset_block(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    s_axis_tvalid = '1;
    for (int h = 0; h < NUM_HEADS; h++) begin
      s_axis_tdata[h] = 32'h0008_0010;
      s_axis_tuser[h] = 4'b1001;
    end
    repeat (cycles) begin
      @(negedge clk);
      check_quiet("in reset");
    end
    rst_n = 1'b1;
    @(posedge clk);
    s_axis_tvalid <= '0;
    @(negedge clk);
    check_quiet("between the release and the second rising edge");
    @(posedge clk);
  endtask

  task automatic apb(input bit write, input int unsigned addr, input int unsigned data,
                     input int unsigned strobe, output int unsigned rdata, output int err);
    int cycles = 0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= APB_ADDR_W'(addr);
    pwdata  <= write ? data : 'x;
    pstrb   <= write ? 4'(strobe) : 4'b0000;
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(negedge clk);
      cycles++;
      if (pready === 1'b1 || cycles == ACCESS_LIMIT) break;
      @(posedge clk);
    end
    if (pready !== 1'b1) begin
      $display("MISMATCH access to %03h never completed", addr);
      problems++;
    end else if (cycles != 2) begin
      $display("MISMATCH access to %03h completed after %0d access cycles", addr, cycles);
      problems++;
    end
    if ($isunknown({prdata, pslverr})) begin
      $display("MISMATCH access to %03h returned %h, error %b", addr, prdata, pslverr);
      problems++;
    end
    rdata = prdata;
    err   = pslverr === 1'b1 ? 1 : 0;
    @(posedge clk);
  endtask

  // Each input is assigned once per edge. Two nonblocking assignments to one
  // signal in the same time step, one before a task returns and one after,
  // were not always resolved in program order.
  task automatic release_bus();
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'bx;
    paddr   <= 'x;
    pwdata  <= 'x;
    pstrb   <= 'x;
  endtask

  initial begin
    int kind;
    int head;
    int unsigned addr;
    int unsigned data;
    int unsigned user;
    int unsigned rdata;
    int err;
    int cycles;
    int failures;

    problems      = 0;
    rst_n         = 1'b0;
    s_axis_tvalid = '0;
    s_axis_tdata  = 'x;
    s_axis_tuser  = 'x;
    m_axis_tready = '1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'bx;
    paddr         = 'x;
    pwdata        = 'x;
    pstrb         = 'x;
    void'(hist_test_start(NUM_HEADS, GROUP, BINS, ECHOES, MAX_COLS));
    @(posedge clk);

    // Program loop, one operation at a time, each starting after a rising edge
    forever begin
      kind = hist_test_next(head, addr, data, user);
      if (kind == OP_END) break;
      rdata = 0;
      err   = 0;
      if (kind != OP_BEAT) s_axis_tvalid <= '0;
      if (kind != OP_WRITE && kind != OP_READ && kind != OP_POLL) release_bus();
      case (kind)
        OP_WRITE: apb(1'b1, addr, data, user, rdata, err);
        OP_READ:  apb(1'b0, addr, 0, 0, rdata, err);
        OP_POLL: begin
          // Reads until the value under the mask (user) is data
          cycles = 0;
          forever begin
            apb(1'b0, addr, 0, 0, rdata, err);
            cycles++;
            if ((rdata & user) == data || cycles >= POLL_LIMIT) break;
            release_bus();
            repeat (POLL_GAP) @(posedge clk);
          end
        end
        OP_BEAT: begin
          s_axis_tvalid <= NUM_HEADS'(1) << head;
          s_axis_tdata[head] <= data;
          s_axis_tuser[head] <= 4'(user);
          cycles = 0;
          forever begin
            @(negedge clk);
            cycles++;
            if (s_axis_tready[head] === 1'b1 || cycles == BEAT_LIMIT) break;
            @(posedge clk);
          end
          err = s_axis_tready[head] === 1'b1 ? 0 : 1;
          @(posedge clk);
        end
        OP_IRQ_LEVEL: begin
          @(negedge clk);
          rdata = irq === 1'b1 ? 1 : irq === 1'b0 ? 0 : 2;
          @(posedge clk);
        end
        OP_RESET: reset_block(int'(data));
        OP_WAIT_READY: begin
          // Counts the cycles from the last reset's second rising edge
          cycles = 0;
          forever begin
            @(negedge clk);
            if (s_axis_tready === '1 || cycles >= data) break;
            cycles++;
            @(posedge clk);
          end
          rdata = cycles;
          err   = s_axis_tready === '1 ? 0 : 1;
          @(posedge clk);
        end
        OP_IDLE:  repeat (data) @(posedge clk);
        OP_SINK: begin
          m_axis_tready[head] <= data[0];
          @(posedge clk);
        end
        default: begin
          $display("MISMATCH unknown operation %0d", kind);
          problems++;
        end
      endcase
      hist_test_result(rdata, err);
    end

    s_axis_tvalid <= '0;
    release_bus();
    failures = hist_test_finish() + problems;
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d mismatches", failures);
      $fatal(1, "header test failed");
    end
  end

endmodule
