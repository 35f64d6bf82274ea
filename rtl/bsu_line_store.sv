// Line store shared by all heads: one single-port RAM on a fixed time-slot wheel

`include "bsu_assert.svh"

module bsu_line_store
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned MAX_COLS  = 512,
    parameter int unsigned WORD_W    = 304
) (
    input  logic                             clk_i,
    // The reset also gates the RAM request and the assertions, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [NUM_HEADS-1:0]             req_i,
    input  logic [NUM_HEADS-1:0]             we_i,
    input  logic [NUM_HEADS-1:0][ COL_W-1:0] addr_i,
    input  logic [NUM_HEADS-1:0][WORD_W-1:0] wdata_i,
    input  logic [NUM_HEADS-1:0][WORD_W-1:0] wmask_i,
    output logic [NUM_HEADS-1:0]             gnt_o,
    output logic [NUM_HEADS-1:0]             rvalid_o,
    output logic [NUM_HEADS-1:0][WORD_W-1:0] rdata_o
);

  localparam int unsigned WORDS = NUM_HEADS * MAX_COLS;
  localparam int unsigned ADDR_W = $clog2(WORDS);

  logic [NUM_HEADS-1:0] slot_q;
  logic                 ram_req;
  logic                 ram_we;
  logic [   ADDR_W-1:0] ram_addr;
  logic [   WORD_W-1:0] ram_wdata;
  logic [   WORD_W-1:0] ram_wmask;
  logic [   WORD_W-1:0] ram_rdata;
  logic [NUM_HEADS-1:0] read_q;
  logic [NUM_HEADS-1:0] rvalid_q;
  logic [   WORD_W-1:0] rdata_q;

  // Slot wheel, one-hot
  if (NUM_HEADS > 1) begin : g_wheel
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q <= NUM_HEADS'(1);
      end else begin
        slot_q <= {slot_q[NUM_HEADS-2:0], slot_q[NUM_HEADS-1]};
      end
    end
  end else begin : g_one_head
    assign slot_q = 1'b1;
  end

  // Grant and port mux
  assign gnt_o = req_i & slot_q;

  always_comb begin
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    ram_wmask = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      ram_we |= slot_q[h] & we_i[h];
      ram_addr |= {ADDR_W{slot_q[h]}} & (ADDR_W'(h * MAX_COLS) + ADDR_W'(addr_i[h]));
      ram_wdata |= {WORD_W{slot_q[h]}} & wdata_i[h];
      ram_wmask |= {WORD_W{slot_q[h]}} & wmask_i[h];
    end
  end

  // We hold the RAM idle while the reset is low. A reset that starts low in
  // simulation gives the flops here no falling edge, so the wheel and the heads'
  // requests keep random values up to the first clock edge, and at three heads
  // such a mix can address past the last word.
  assign ram_req = |gnt_o && rst_ni;

  bsu_sram_1p #(
      .WORDS(WORDS),
      .WIDTH(WORD_W)
  ) u_sram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .rdata_o(ram_rdata)
  );

  // Read return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= '0;
      rvalid_q <= '0;
    end else begin
      read_q   <= gnt_o & ~we_i;
      rvalid_q <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|read_q) begin
      rdata_q <= ram_rdata;
    end
  end

  assign rvalid_o = rvalid_q;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_rdata
    assign rdata_o[h] = rdata_q;
  end

  // Checks
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_check
    `BSU_ASSERT(a_partition, req_i[h] |-> (32'(addr_i[h]) < MAX_COLS), clk_i, rst_ni)
    `BSU_ASSERT(a_gnt_slot, gnt_o[h] |-> (req_i[h] && slot_q[h]), clk_i, rst_ni)
    `BSU_ASSERT(a_req_hold,
                (req_i[h] && !gnt_o[h]) |=> (req_i[h] && $stable(we_i[h]) && $stable(addr_i[h])),
                clk_i, rst_ni)
  end

  `BSU_ASSERT(a_one_access, $onehot0(gnt_o), clk_i, rst_ni)
  `BSU_ASSERT(a_slot_onehot, $onehot(slot_q), clk_i, rst_ni)

  // Cover points
  `BSU_COVER(cov_every_head_requests, &req_i, clk_i, rst_ni)
  `BSU_COVER(cov_write_then_read, |(gnt_o & ~we_i) && $past(|(gnt_o & we_i)), clk_i, rst_ni)

endmodule
