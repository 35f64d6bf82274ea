// Pipelined restoring divider for fractions: floor(dividend x 2^QUOTIENT_W / divisor)

`include "bsu_assert.svh"

module bsu_hist_divider #(
    parameter int unsigned WIDTH      = 16,
    parameter int unsigned QUOTIENT_W = 5,
    parameter int unsigned TAG_W      = 1
) (
    input logic clk_i,
    // The assertions also sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic             valid_i,
    input logic [WIDTH-1:0] dividend_i,
    input logic [WIDTH-1:0] divisor_i,
    input logic [TAG_W-1:0] tag_i,

    output logic                  valid_o,
    output logic [QUOTIENT_W-1:0] quotient_o,
    output logic [     TAG_W-1:0] tag_o
);

  // Stage s decides quotient bit QUOTIENT_W-1-s. The dividend must be below the divisor, so every
  // partial remainder stays below the divisor and fits WIDTH bits.
  for (genvar s = 0; s < QUOTIENT_W; s++) begin : g_stage
    logic             valid_in;
    logic [WIDTH-1:0] remainder_in;
    logic [WIDTH-1:0] divisor_in;
    logic [TAG_W-1:0] tag_in;
    logic [  WIDTH:0] doubled;
    logic [  WIDTH:0] trial;
    logic             bit_set;
    logic             valid_q;
    logic [      s:0] quotient_next;
    logic [      s:0] quotient_q;
    logic [TAG_W-1:0] tag_q;

    if (s == 0) begin : g_first
      assign valid_in      = valid_i;
      assign remainder_in  = dividend_i;
      assign divisor_in    = divisor_i;
      assign tag_in        = tag_i;
      assign quotient_next = bit_set;
    end else begin : g_next
      assign valid_in      = g_stage[s-1].valid_q;
      assign remainder_in  = g_stage[s-1].g_carry.remainder_q;
      assign divisor_in    = g_stage[s-1].g_carry.divisor_q;
      assign tag_in        = g_stage[s-1].tag_q;
      assign quotient_next = {g_stage[s-1].quotient_q, bit_set};
    end

    // Trial subtraction
    assign doubled = {remainder_in, 1'b0};
    assign trial   = doubled - {1'b0, divisor_in};
    assign bit_set = !trial[WIDTH];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_in;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_in) begin
        quotient_q <= quotient_next;
        tag_q      <= tag_in;
      end
    end

    // Remainder and divisor for the next stage
    if (s < QUOTIENT_W - 1) begin : g_carry
      logic [WIDTH-1:0] remainder_q;
      logic [WIDTH-1:0] divisor_q;

      always_ff @(posedge clk_i) begin
        if (valid_in) begin
          remainder_q <= bit_set ? trial[WIDTH-1:0] : doubled[WIDTH-1:0];
          divisor_q   <= divisor_in;
        end
      end
    end
  end

  assign valid_o    = g_stage[QUOTIENT_W-1].valid_q;
  assign quotient_o = g_stage[QUOTIENT_W-1].quotient_q;
  assign tag_o      = g_stage[QUOTIENT_W-1].tag_q;

  `BSU_ASSERT(a_proper_fraction, valid_i |-> (dividend_i < divisor_i), clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)

endmodule
