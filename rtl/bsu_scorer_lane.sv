// One kernel position of the scorer: range gate, then c x I, then x w in two weight halves

`include "bsu_assert.svh"

module bsu_scorer_lane
  import bsu_pkg::*;
(
    input logic clk_i,
    // The assertions also sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Gate stage
    input logic                    gate_load_i,
    input logic     [ RANGE_W-1:0] center_range_i,
    input summary_t                aggressor_i,
    input logic     [ RANGE_W-1:0] range_gate_i,
    input logic     [WSHIFT_W-1:0] w_shift_i,
    input logic     [  COEF_W-1:0] coef_i,

    // Intensity product stage
    input logic                                  product_load_i,
    input logic [WTABLE_ENTRIES-1:0][COEF_W-1:0] wtable_i,

    // Term stage
    input  logic                   term_load_i,
    output logic [TERM_HALF_W-1:0] term_low_o,
    output logic [TERM_HALF_W-1:0] term_high_o
);

  localparam int unsigned WINDEX_W = $clog2(WTABLE_ENTRIES);

  // Range gate and weight index
  logic [ RANGE_W-1:0] distance;
  logic [ RANGE_W-1:0] distance_shifted;
  logic                in_gate;
  logic [WINDEX_W-1:0] windex;

  always_comb begin
    if (center_range_i >= aggressor_i.range) distance = center_range_i - aggressor_i.range;
    else distance = aggressor_i.range - center_range_i;

    in_gate          = aggressor_i.present && (distance <= range_gate_i);
    distance_shifted = distance >> w_shift_i;

    if (distance_shifted > RANGE_W'(WTABLE_ENTRIES - 1)) windex = '1;
    else windex = distance_shifted[WINDEX_W-1:0];
  end

  // An aggressor outside the gate enters with zero intensity, so its term is exactly zero.
  logic [INTENSITY_W-1:0] intensity_q;
  logic [     COEF_W-1:0] coef_q;
  logic [   WINDEX_W-1:0] windex_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intensity_q <= '0;
      coef_q      <= '0;
      windex_q    <= '0;
    end else if (gate_load_i) begin
      intensity_q <= in_gate ? aggressor_i.intensity : '0;
      coef_q      <= coef_i;
      windex_q    <= windex;
    end
  end

  // c x I, with the weight lookup alongside
  logic [  CI_W-1:0] coef_intensity_q;
  logic [COEF_W-1:0] weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_intensity_q <= '0;
      weight_q         <= '0;
    end else if (product_load_i) begin
      coef_intensity_q <= CI_W'(coef_q) * CI_W'(intensity_q);
      weight_q         <= wtable_i[windex_q];
    end
  end

  // x w
  // We multiply by each half of the weight, which keeps this stage short, and the scorer's add tree
  // weighs the high half by 16.
  localparam int unsigned WEIGHT_HALF_W = COEF_W / 2;

  logic [WEIGHT_HALF_W-1:0] weight_low;
  logic [WEIGHT_HALF_W-1:0] weight_high;

  assign weight_low  = weight_q[WEIGHT_HALF_W-1:0];
  assign weight_high = weight_q[COEF_W-1:WEIGHT_HALF_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_low_o  <= '0;
      term_high_o <= '0;
    end else if (term_load_i) begin
      term_low_o  <= TERM_HALF_W'(coef_intensity_q) * TERM_HALF_W'(weight_low);
      term_high_o <= TERM_HALF_W'(coef_intensity_q) * TERM_HALF_W'(weight_high);
    end
  end

  `BSU_ASSERT(a_gate_inputs_known, gate_load_i |-> !$isunknown({center_range_i, aggressor_i,
                                                                range_gate_i, w_shift_i, coef_i}),
              clk_i, rst_ni)
  `BSU_ASSERT(a_wtable_known, product_load_i |-> !$isunknown(wtable_i[windex_q]), clk_i, rst_ni)

endmodule
