// APB4 register file of the histogram engine, with the global block and one bank
// per head. Every access acts in its first access-phase cycle, so a write changes
// the registers at the end of that cycle and a read takes the values they hold in
// it. We capture the address, direction, strobes and write data in the setup
// phase, so the access phase decodes from flops, and pready_o, prdata_o and
// pslverr_o all come from flops in the second access-phase cycle.

`include "bsu_assert.svh"

module bsu_hist_regfile
  import bsu_hist_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned GROUP     = 16,
    parameter int unsigned BINS      = 512,
    parameter int unsigned ECHOES    = 3,
    parameter int unsigned MAX_COLS  = 512
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use the reset in disable iff, which counts as a synchronous use.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // APB
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    // verilator lint_off UNUSEDSIGNAL
    // Bits 1:0 of the address and the protection type are ignored by the map.
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [           2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o,

    // Configuration
    output logic [NUM_HEADS-1:0] enable_o,
    output cfg_t [NUM_HEADS-1:0] shadow_o,
    output logic [NUM_HEADS-1:0] arm_o,
    input  logic [NUM_HEADS-1:0] commit_i,

    // Events and status
    input logic         [NUM_HEADS-1:0]                    event_valid_i,
    input cause_e       [NUM_HEADS-1:0]                    event_cause_i,
    input logic         [NUM_HEADS-1:0]                    in_frame_i,
    input logic         [NUM_HEADS-1:0]                    discarding_i,
    input logic         [NUM_HEADS-1:0]                    publish_i,
    input logic         [NUM_HEADS-1:0][FRAME_COUNT_W-1:0] frames_i,
    input frame_stats_t [NUM_HEADS-1:0]                    stats_i
);

  localparam int unsigned WORD_W = 6;
  localparam int unsigned BLOCK_W = APB_ADDR_W - WORD_W - 2;
  localparam int unsigned BINS_UNIT = 256;

  // Global block words
  localparam logic [WORD_W-1:0] ID = WORD_W'('h00 / 4);
  localparam logic [WORD_W-1:0] PARAMS = WORD_W'('h04 / 4);
  localparam logic [WORD_W-1:0] IRQ_STATUS = WORD_W'('h08 / 4);
  localparam logic [WORD_W-1:0] IRQ_ENABLE = WORD_W'('h0C / 4);

  // Interrupt groups, each placed at bit 4 x group + head
  localparam int unsigned IRQ_GROUPS = 2;
  localparam int unsigned IRQ_GROUP_STRIDE = 4;
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_HEAD_ERROR = 1;

  // PARAMS fields
  localparam int unsigned PARAMS_HEADS_LSB = 0;
  localparam int unsigned PARAMS_ECHOES_LSB = 4;
  localparam int unsigned PARAMS_GROUP_LSB = 8;
  localparam int unsigned PARAMS_COLS_LSB = 16;
  localparam int unsigned PARAMS_BINS_LSB = 28;

  localparam logic [APB_DATA_W-1:0] PARAMS_VALUE =
      (APB_DATA_W'(NUM_HEADS) << PARAMS_HEADS_LSB) | (APB_DATA_W'(ECHOES) << PARAMS_ECHOES_LSB) |
      (APB_DATA_W'(GROUP) << PARAMS_GROUP_LSB) | (APB_DATA_W'(MAX_COLS) << PARAMS_COLS_LSB) |
      (APB_DATA_W'(BINS / BINS_UNIT) << PARAMS_BINS_LSB);

  logic setup;
  logic access;
  logic [BLOCK_W-1:0] block;
  logic request_q;
  logic write_q;
  logic strobe_full_q;
  logic [WORD_W-1:0] word_q;
  logic global_sel_q;
  logic [NUM_HEADS-1:0] head_sel_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic global_error;
  logic global_write;
  logic [APB_DATA_W-1:0] global_rdata;
  logic [NUM_HEADS-1:0] head_error;
  logic [NUM_HEADS-1:0][APB_DATA_W-1:0] head_rdata;
  logic error;
  logic [APB_DATA_W-1:0] rdata;

  logic pready_q;
  logic pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;

  logic [IRQ_GROUPS-1:0][NUM_HEADS-1:0] irq_event;
  logic [IRQ_GROUPS-1:0][NUM_HEADS-1:0] irq_clear;
  logic [IRQ_GROUPS-1:0][NUM_HEADS-1:0] irq_status_d;
  logic [IRQ_GROUPS-1:0][NUM_HEADS-1:0] irq_status_q;
  logic [IRQ_GROUPS-1:0][NUM_HEADS-1:0] irq_enable_d;
  logic [IRQ_GROUPS-1:0][NUM_HEADS-1:0] irq_enable_q;
  logic [IRQ_GROUPS-1:0][NUM_HEADS-1:0] irq_write_bits;
  logic irq_q;

  // Request capture
  // The ports reach only these flops and the access qualifier, which keeps the
  // input delay of the bus off the decode and range-check paths.
  assign setup  = psel_i && !penable_i;
  assign access = request_q && psel_i && penable_i;
  assign block  = paddr_i[APB_ADDR_W-1-:BLOCK_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q     <= 1'b0;
      write_q       <= 1'b0;
      strobe_full_q <= 1'b0;
      word_q        <= '0;
      global_sel_q  <= 1'b0;
      head_sel_q    <= '0;
      wdata_q       <= '0;
    end else begin
      request_q <= setup;
      if (setup) begin
        write_q       <= pwrite_i;
        strobe_full_q <= &pstrb_i;
        word_q        <= paddr_i[2+:WORD_W];
        global_sel_q  <= block == '0;
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          head_sel_q[h] <= block == BLOCK_W'(h + 1);
        end
        wdata_q <= pwdata_i;
      end
    end
  end

  // Global block
  always_comb begin
    for (int unsigned g = 0; g < IRQ_GROUPS; g++) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        irq_write_bits[g][h] = wdata_q[IRQ_GROUP_STRIDE*g+h];
      end
    end

    global_rdata = '0;
    global_error = 1'b0;
    unique case (word_q)
      ID: begin
        global_rdata = HIST_ID;
        global_error = write_q;
      end
      PARAMS: begin
        global_rdata = PARAMS_VALUE;
        global_error = write_q;
      end
      IRQ_STATUS: begin
        for (int unsigned g = 0; g < IRQ_GROUPS; g++) begin
          for (int unsigned h = 0; h < NUM_HEADS; h++) begin
            global_rdata[IRQ_GROUP_STRIDE*g+h] = irq_status_q[g][h];
          end
        end
      end
      IRQ_ENABLE: begin
        for (int unsigned g = 0; g < IRQ_GROUPS; g++) begin
          for (int unsigned h = 0; h < NUM_HEADS; h++) begin
            global_rdata[IRQ_GROUP_STRIDE*g+h] = irq_enable_q[g][h];
          end
        end
      end
      default: global_error = 1'b1;
    endcase
    global_error = global_error || (write_q && !strobe_full_q);
  end

  assign global_write = access && global_sel_q && write_q && !global_error;

  // Head blocks
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    bsu_hist_regfile_head #(
        .GROUP   (GROUP),
        .BINS    (BINS),
        .ECHOES  (ECHOES),
        .MAX_COLS(MAX_COLS)
    ) u_head (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .access_i     (access && head_sel_q[h]),
        .write_i      (write_q),
        .word_i       (word_q),
        .wdata_i      (wdata_q),
        .strobe_full_i(strobe_full_q),
        .rdata_o      (head_rdata[h]),
        .error_o      (head_error[h]),
        .enable_o     (enable_o[h]),
        .shadow_o     (shadow_o[h]),
        .arm_o        (arm_o[h]),
        .commit_i     (commit_i[h]),
        .event_valid_i(event_valid_i[h]),
        .event_cause_i(event_cause_i[h]),
        .in_frame_i   (in_frame_i[h]),
        .discarding_i (discarding_i[h]),
        .publish_i    (publish_i[h]),
        .frames_i     (frames_i[h]),
        .stats_i      (stats_i[h])
    );
  end

  // Response
  always_comb begin
    rdata = '0;
    error = 1'b1;
    if (global_sel_q) begin
      rdata = global_rdata;
      error = global_error;
    end
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (head_sel_q[h]) begin
        rdata = head_rdata[h];
        error = head_error[h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && error;
      prdata_q  <= (access && !write_q && !error) ? rdata : '0;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // Interrupt status and enable
  // A W1C that meets a new event of the same bit leaves the bit set, because
  // the event is ORed in after the clear. A disable abort is no head error.
  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      irq_event[IRQ_FRAME_DONE][h] = publish_i[h];
      irq_event[IRQ_HEAD_ERROR][h] = event_valid_i[h] &&
          (event_cause_i[h] inside {[CAUSE_SHORT_LINE : CAUSE_OVERFLOW]});
    end

    irq_clear = (global_write && (word_q == IRQ_STATUS)) ? irq_write_bits : '0;
    irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
    irq_enable_d = (global_write && (word_q == IRQ_ENABLE)) ? irq_write_bits : irq_enable_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // APB protocol
  // verilog_format: off
  `BSU_ASSERT(a_apb_enable_in_select, penable_i |-> psel_i, clk_i, rst_ni)
  `BSU_ASSERT(a_apb_setup_first, $rose(penable_i) |-> $past(psel_i && !penable_i), clk_i, rst_ni)
  `BSU_ASSERT(a_apb_setup_to_access,
      (psel_i && !penable_i) |=> (psel_i && penable_i), clk_i, rst_ni)
  `BSU_ASSERT(a_apb_hold_until_ready,
      (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i), clk_i, rst_ni)
  `BSU_ASSERT(a_apb_end_after_ready, (penable_i && pready_o) |=> !penable_i, clk_i, rst_ni)
  `BSU_ASSERT(a_apb_controls_stable,
      (psel_i && penable_i) |-> ($stable(paddr_i) && $stable(pwrite_i) && $stable(pprot_i)),
      clk_i, rst_ni)
  `BSU_ASSERT(a_apb_write_data_stable,
      (psel_i && penable_i && pwrite_i) |-> ($stable(pwdata_i) && $stable(pstrb_i)),
      clk_i, rst_ni)

  // One wait state
  `BSU_ASSERT(a_ready_after_wait, access |=> pready_o, clk_i, rst_ni)
  `BSU_ASSERT(a_ready_only_after_wait, pready_o |-> $past(access), clk_i, rst_ni)
  `BSU_ASSERT(a_error_with_ready, pslverr_o |-> pready_o, clk_i, rst_ni)
  `BSU_ASSERT(a_read_data_with_ready, !pready_o |-> (prdata_o == '0), clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_pready_known, pready_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_pslverr_known, pslverr_o, clk_i, rst_ni)

  // Interrupt
  `BSU_ASSERT(a_irq_from_status, irq_o == |(irq_status_q & irq_enable_q), clk_i, rst_ni)
  // verilog_format: on

  // Cover points
  `BSU_COVER(cov_hist_irq_clear_meets_event, |(irq_clear & irq_event), clk_i, rst_ni)
  `BSU_COVER(cov_error_access, pready_o && pslverr_o, clk_i, rst_ni)

endmodule
