// Register header test: runs the C program of bsu_header_test.c on bsu_top

`timescale 1ns / 1ps

module tb_bsu_header
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned MAX_COLS      = 512,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2
);

  localparam real HALF_PERIOD_NS = 5.208;
  localparam int RESET_CYCLES = 5;
  localparam int READY_LIMIT = 20;
  localparam int ACCESS_LIMIT = 8;

  // Operation kinds of the C program
  localparam int OP_END = 0;
  localparam int OP_WRITE = 1;
  localparam int OP_READ = 2;
  localparam int OP_BEAT = 3;
  localparam int OP_IDLE = 4;
  localparam int OP_WAIT_IRQ = 5;
  localparam int OP_SINK = 6;
  localparam int OP_BEAT_LATER = 7;
  localparam int OP_IRQ_LEVEL = 8;
  localparam int OP_RESET = 9;

  import "DPI-C" function int hdr_test_start(
    input int heads,
    input int cols,
    input int echo_count,
    input int window_radius
  );
  import "DPI-C" function int hdr_test_next(
    output int          head,
    output int unsigned addr,
    output int unsigned data,
    output int unsigned user
  );
  import "DPI-C" function void hdr_test_result(
    input int unsigned rdata,
    input int          err
  );
  import "DPI-C" function void hdr_test_record(input longint unsigned tdata);
  import "DPI-C" function int hdr_test_finish();

  logic                                clk;
  logic                                rst_n;
  logic         [NUM_HEADS-1:0]        s_axis_tvalid;
  logic         [NUM_HEADS-1:0]        s_axis_tready;
  logic         [NUM_HEADS-1:0][ 31:0] s_axis_tdata;
  logic         [NUM_HEADS-1:0][  2:0] s_axis_tuser;
  logic                                m_axis_tvalid;
  logic                                m_axis_tready;
  logic         [           63:0]      m_axis_tdata;
  logic                                m_axis_tlast;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic         [APB_ADDR_W-1:0]       paddr;
  logic         [APB_DATA_W-1:0]       pwdata;
  logic         [APB_DATA_W-1:0]       prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;
  int                                  problems;

  // Beats of the program, and one beat placed ahead of the operations after it
  logic         [NUM_HEADS-1:0]        beat_valid;
  logic         [NUM_HEADS-1:0][ 31:0] beat_data;
  logic         [NUM_HEADS-1:0][  2:0] beat_user;
  logic         [NUM_HEADS-1:0]        later_valid;
  logic         [           31:0]      later_data;
  logic         [            2:0]      later_user;
  logic                                later_request;
  int                                  later_head;
  int                                  later_delay;
  int                                  later_wait;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_beat
    assign s_axis_tvalid[h] = beat_valid[h] | later_valid[h];
    assign s_axis_tdata[h]  = later_valid[h] ? later_data : beat_data[h];
    assign s_axis_tuser[h]  = later_valid[h] ? later_user : beat_user[h];
  end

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
      .pstrb_i        (4'hf),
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

  // The request is taken at the edge after the operation that placed it, so
  // the beat's cycle does not depend on which process runs first at an edge.
  initial later_wait = -1;
  always @(posedge clk) begin
    later_valid <= '0;
    if (later_request) begin
      later_request <= 1'b0;
      later_wait = later_delay;
    end
    if (later_wait == 0) later_valid[later_head] <= 1'b1;
    if (later_wait >= 0) later_wait--;
  end

  // Outputs stay low in reset and up to the second rising edge after it
  task automatic check_quiet(input string when);
    if (irq !== 1'b0 || pready !== 1'b0 || m_axis_tvalid !== 1'b0 || s_axis_tready !== '0) begin
      $display("MISMATCH %s: irq %b pready %b m_axis_tvalid %b s_axis_tready %b", when, irq,
               pready, m_axis_tvalid, s_axis_tready);
      problems++;
    end
  endtask

  task automatic reset_block(input int cycles);
    int waited;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check_quiet("in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);
    check_quiet("in the first cycle after reset");
    waited = 1;
    while (s_axis_tready !== '1 && waited < READY_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (s_axis_tready !== '1 || waited != 2) begin
      $display("MISMATCH s_axis_tready_o high %0d cycles after reset, expected 2", waited);
      problems++;
    end
  endtask

  // Inputs change after a rising edge and outputs are sampled at the falling
  // edge, so nothing races with the block's flops.
  always @(negedge clk) begin
    if (rst_n && m_axis_tvalid === 1'b1 && m_axis_tready) begin
      if ($isunknown(m_axis_tdata) || m_axis_tlast !== m_axis_tdata[63]) begin
        $display("MISMATCH record %h with tlast %b", m_axis_tdata, m_axis_tlast);
        problems++;
      end
      hdr_test_record(m_axis_tdata);
    end
  end

  task automatic apb(input bit write, input int unsigned addr, input int unsigned data,
                     output int unsigned rdata, output int err);
    int cycles = 0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= APB_ADDR_W'(addr);
    pwdata  <= write ? data : 'x;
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
    if (!write && $isunknown(prdata)) begin
      $display("MISMATCH read of %03h returned %h", addr, prdata);
      problems++;
    end
    rdata = prdata;
    err = pslverr === 1'b1 ? 1 : pslverr === 1'b0 ? 0 : 2;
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
    beat_valid    = '0;
    beat_data     = 'x;
    beat_user     = 'x;
    later_request = 1'b0;
    m_axis_tready = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'bx;
    paddr         = 'x;
    pwdata        = 'x;
    void'(hdr_test_start(NUM_HEADS, MAX_COLS, ECHOES, KERNEL_RADIUS));

    // Reset and wait for the ingress to come up
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_quiet("in the first reset");
    end
    rst_n = 1'b1;
    cycles = 0;
    do begin
      @(negedge clk);
      cycles++;
    end while (s_axis_tready !== '1 && cycles < READY_LIMIT);
    if (s_axis_tready !== '1) begin
      $display("MISMATCH s_axis_tready_o not high after reset");
      problems++;
    end
    @(posedge clk);

    // Program loop, one operation at a time, each starting after a rising edge
    forever begin
      kind = hdr_test_next(head, addr, data, user);
      if (kind == OP_END) break;
      rdata = 0;
      err = 0;
      if (kind != OP_BEAT) beat_valid <= '0;
      if (kind != OP_WRITE && kind != OP_READ) release_bus();
      case (kind)
        OP_WRITE: apb(1'b1, addr, data, rdata, err);
        OP_READ: apb(1'b0, addr, 0, rdata, err);
        OP_BEAT: begin
          beat_valid <= NUM_HEADS'(1) << head;
          beat_data[head] <= data;
          beat_user[head] <= 3'(user);
          @(negedge clk);
          err = s_axis_tready[head] === 1'b1 ? 0 : 1;
          @(posedge clk);
        end
        OP_BEAT_LATER: begin
          later_head = head;
          later_delay = int'(addr);
          later_data = data;
          later_user = 3'(user);
          later_request <= 1'b1;
        end
        OP_IRQ_LEVEL: begin
          @(negedge clk);
          rdata = irq === 1'b1 ? 1 : irq === 1'b0 ? 0 : 2;
          @(posedge clk);
        end
        OP_RESET: begin
          reset_block(int'(data));
          @(posedge clk);
        end
        OP_IDLE: repeat (data) @(posedge clk);
        OP_SINK: begin
          m_axis_tready <= data[0];
          @(posedge clk);
        end
        OP_WAIT_IRQ: begin
          cycles = 0;
          forever begin
            @(negedge clk);
            if (irq === 1'b1 || cycles >= data) break;
            cycles++;
            @(posedge clk);
          end
          err = irq === 1'b1 ? 0 : 1;
          @(posedge clk);
        end
        default: begin
          $display("MISMATCH unknown operation %0d", kind);
          problems++;
        end
      endcase
      hdr_test_result(rdata, err);
    end

    beat_valid <= '0;
    release_bus();
    failures = hdr_test_finish() + problems;
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d mismatches", failures);
      $fatal(1, "header test failed");
    end
  end

endmodule
