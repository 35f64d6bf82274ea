// APB4 register file with the global block and one register bank per head.
// Every access acts in its first access-phase cycle: a write changes the
// registers at the end of that cycle and a read takes their values in it. We
// register the read data and the error flag, so pready_o, prdata_o and
// pslverr_o all come from flops in the second cycle.

`include "bsu_assert.svh"

module bsu_regfile
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned MAX_COLS      = 512,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2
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
    output head_ctrl_t [NUM_HEADS-1:0]      ctrl_o,
    input  logic       [NUM_HEADS-1:0]      commit_i,
    output geom_t      [NUM_HEADS-1:0]      geom_next_o,
    output class_cfg_t [NUM_HEADS-1:0]      class_cfg_o,
    input  logic       [NUM_HEADS-1:0]      start_load_i,
    output geom_t      [NUM_HEADS-1:0]      start_geom_o,
    input  logic       [NUM_HEADS-1:0]      bank_load_i,
    input  logic       [NUM_HEADS-1:0]      bank_load_parity_i,
    output bank_cfg_t  [NUM_HEADS-1:0][1:0] bank_o,

    // Events and status
    input logic   [NUM_HEADS-1:0]                 err_valid_i,
    input cause_e [NUM_HEADS-1:0]                 err_cause_i,
    input logic   [NUM_HEADS-1:0][ECHO_CNT_W-1:0] discard_count_i,
    input logic   [NUM_HEADS-1:0][           1:0] ingress_status_i,
    input logic                                   pub_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Parity and the had-work flag of the token are for the former only.
    input eof_t                                   pub_eof_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic   [NUM_HEADS-1:0]                 drop_valid_i,
    input logic   [NUM_HEADS-1:0][ECHO_CNT_W-1:0] drop_records_i
);

  localparam int unsigned WORD_W = 6;
  localparam int unsigned BLOCK_W = APB_ADDR_W - WORD_W - 2;

  // Global block words
  localparam logic [WORD_W-1:0] ID = WORD_W'('h00 / 4);
  localparam logic [WORD_W-1:0] PARAMS = WORD_W'('h04 / 4);
  localparam logic [WORD_W-1:0] IRQ_STATUS = WORD_W'('h08 / 4);
  localparam logic [WORD_W-1:0] IRQ_ENABLE = WORD_W'('h0C / 4);

  // Interrupt groups, each placed at bit 4 x group + head
  localparam int unsigned IRQ_GROUPS = 3;
  localparam int unsigned IRQ_GROUP_STRIDE = 4;
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_HEAD_ERROR = 1;
  localparam int unsigned IRQ_EGRESS_DROP = 2;

  // PARAMS fields
  localparam int unsigned PARAMS_HEADS_LSB = 0;
  localparam int unsigned PARAMS_ECHOES_LSB = 4;
  localparam int unsigned PARAMS_RADIUS_LSB = 8;
  localparam int unsigned PARAMS_COLS_LSB = 16;

  localparam logic [APB_DATA_W-1:0] PARAMS_VALUE =
      (APB_DATA_W'(NUM_HEADS) << PARAMS_HEADS_LSB) | (APB_DATA_W'(ECHOES) << PARAMS_ECHOES_LSB) |
      (APB_DATA_W'(KERNEL_RADIUS) << PARAMS_RADIUS_LSB) | (APB_DATA_W'(MAX_COLS) << PARAMS_COLS_LSB);

  logic access;
  logic strobe_full;
  logic [BLOCK_W-1:0] block;
  logic [WORD_W-1:0] word;
  logic global_sel;
  logic global_error;
  logic global_write;
  logic [APB_DATA_W-1:0] global_rdata;
  logic [NUM_HEADS-1:0] head_sel;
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

  // Address decode
  assign access = psel_i && penable_i && !pready_q;
  assign strobe_full = &pstrb_i;
  assign block = paddr_i[APB_ADDR_W-1-:BLOCK_W];
  assign word = paddr_i[2+:WORD_W];
  assign global_sel = block == '0;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head_sel
    assign head_sel[h] = block == BLOCK_W'(h + 1);
  end

  // Global block
  always_comb begin
    for (int unsigned g = 0; g < IRQ_GROUPS; g++) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        irq_write_bits[g][h] = pwdata_i[IRQ_GROUP_STRIDE*g+h];
      end
    end

    global_rdata = '0;
    global_error = 1'b0;
    unique case (word)
      ID: begin
        global_rdata = BSU_ID;
        global_error = pwrite_i;
      end
      PARAMS: begin
        global_rdata = PARAMS_VALUE;
        global_error = pwrite_i;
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
    global_error = global_error || (pwrite_i && !strobe_full);
  end

  assign global_write = access && global_sel && pwrite_i && !global_error;

  // Head blocks
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    bsu_regfile_head #(
        .NUM_HEADS    (NUM_HEADS),
        .MAX_COLS     (MAX_COLS),
        .ECHOES       (ECHOES),
        .KERNEL_RADIUS(KERNEL_RADIUS)
    ) u_head (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .access_i          (access && head_sel[h]),
        .write_i           (pwrite_i),
        .word_i            (word),
        .wdata_i           (pwdata_i),
        .strobe_full_i     (strobe_full),
        .rdata_o           (head_rdata[h]),
        .error_o           (head_error[h]),
        .ctrl_o            (ctrl_o[h]),
        .commit_i          (commit_i[h]),
        .geom_next_o       (geom_next_o[h]),
        .class_cfg_o       (class_cfg_o[h]),
        .start_load_i      (start_load_i[h]),
        .start_geom_o      (start_geom_o[h]),
        .bank_load_i       (bank_load_i[h]),
        .bank_load_parity_i(bank_load_parity_i[h]),
        .bank_o            (bank_o[h]),
        .err_valid_i       (err_valid_i[h]),
        .err_cause_i       (err_cause_i[h]),
        .discard_count_i   (discard_count_i[h]),
        .status_i          (ingress_status_i[h]),
        .publish_i         (irq_event[IRQ_FRAME_DONE][h]),
        .publish_cause_i   (pub_eof_i.cause),
        .publish_stats_i   (pub_eof_i.stats),
        .drop_valid_i      (drop_valid_i[h]),
        .drop_records_i    (drop_records_i[h])
    );
  end

  // Response
  always_comb begin
    rdata = '0;
    error = 1'b1;
    if (global_sel) begin
      rdata = global_rdata;
      error = global_error;
    end
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (head_sel[h]) begin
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
      prdata_q  <= (access && !pwrite_i && !error) ? rdata : '0;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // Interrupt status and enable
  // A W1C that meets a new event of the same bit leaves the bit set, because
  // the event is ORed in after the clear.
  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      irq_event[IRQ_FRAME_DONE][h]  = pub_valid_i && (pub_eof_i.head == HEAD_W'(h));
      irq_event[IRQ_HEAD_ERROR][h]  = err_valid_i[h] && (err_cause_i[h] != CAUSE_DISABLE);
      irq_event[IRQ_EGRESS_DROP][h] = drop_valid_i[h];
    end

    irq_clear = (global_write && (word == IRQ_STATUS)) ? irq_write_bits : '0;
    irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
    irq_enable_d = (global_write && (word == IRQ_ENABLE)) ? irq_write_bits : irq_enable_q;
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
  `BSU_ASSERT_KNOWN(a_pready_known, pready_o, clk_i, rst_ni)

  // Events and interrupt
  `BSU_ASSERT(a_pub_head_built, pub_valid_i |-> (32'(pub_eof_i.head) < NUM_HEADS), clk_i, rst_ni)
  `BSU_ASSERT(a_irq_from_status, irq_o == |(irq_status_q & irq_enable_q), clk_i, rst_ni)
  // verilog_format: on

  // Cover points
  `BSU_COVER(cov_irq_clear_meets_event, |(irq_clear & irq_event), clk_i, rst_ni)

endmodule
