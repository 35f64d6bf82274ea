// One kernel position of the scorer: range gate, then c x I, then x w, both products left in
// carry-save form (a sum row and a carry row) for the scorer's add tree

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
    input logic                   gate_load_i,
    input logic     [RANGE_W-1:0] center_range_i,
    input summary_t               aggressor_i,
    input logic     [RANGE_W-1:0] range_gate_i,
    input logic     [ COEF_W-1:0] coef_i,

    // Intensity product stage
    input logic                                  product_load_i,
    input logic [      WSHIFT_W-1:0]             w_shift_i,
    input logic [WTABLE_ENTRIES-1:0][COEF_W-1:0] wtable_i,

    // Term stage
    input  logic              term_load_i,
    output logic [TERM_W-1:0] term_sum_o,
    output logic [TERM_W-1:0] term_carry_o
);

  localparam int unsigned WINDEX_W = $clog2(WTABLE_ENTRIES);

  typedef logic [TERM_W-1:0] row_t;
  typedef row_t [1:0] row_pair_t;

  // Carry-save adder: sum row in [0], carry row in [1]
  function automatic row_pair_t csa(input row_t a, input row_t b, input row_t c);
    row_pair_t out;
    out[0] = a ^ b ^ c;
    out[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return out;
  endfunction

  // Four rows to two, two carry-save levels
  function automatic row_pair_t compress4(input row_t a, input row_t b, input row_t c,
                                          input row_t d);
    row_pair_t first;
    first = csa(a, b, c);
    return csa(first[0], first[1], d);
  endfunction

  // Range gate
  // We test the gate as c <= a + g and a <= c + g, and form the distance only in the next stage,
  // because the difference and the compare in series make a carry chain too long for one stage.
  logic                   in_gate;
  logic [      RANGE_W:0] difference;
  logic [INTENSITY_W-1:0] intensity_q;
  logic [     COEF_W-1:0] coef_q;
  logic [      RANGE_W:0] difference_q;

  always_comb begin
    in_gate = aggressor_i.present
              && ({1'b0, center_range_i} <= {1'b0, aggressor_i.range} + {1'b0, range_gate_i})
              && ({1'b0, aggressor_i.range} <= {1'b0, center_range_i} + {1'b0, range_gate_i});
    difference = {1'b0, center_range_i} - {1'b0, aggressor_i.range};
  end

  // An aggressor outside the gate enters with zero intensity, so its term is exactly zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intensity_q  <= '0;
      coef_q       <= '0;
      difference_q <= '0;
    end else if (gate_load_i) begin
      intensity_q  <= in_gate ? aggressor_i.intensity : '0;
      coef_q       <= coef_i;
      difference_q <= difference;
    end
  end

  // Weight index
  logic [ RANGE_W-1:0] distance;
  logic [ RANGE_W-1:0] distance_shifted;
  logic [WINDEX_W-1:0] windex;

  always_comb begin
    if (difference_q[RANGE_W]) distance = RANGE_W'(-difference_q);
    else distance = RANGE_W'(difference_q);

    distance_shifted = distance >> w_shift_i;
    if (distance_shifted > RANGE_W'(WTABLE_ENTRIES - 1)) windex = '1;
    else windex = distance_shifted[WINDEX_W-1:0];
  end

  // c x I, with the weight lookup alongside
  // The eight rows of I go through two levels of 4:2 and stay unadded, and the next stage
  // multiplies both rows by w.
  row_t      [COEF_W-1:0] intensity_rows;
  row_pair_t              intensity_low;
  row_pair_t              intensity_high;
  row_pair_t              coef_intensity;
  logic      [  CI_W-1:0] ci_sum_q;
  logic      [  CI_W-1:0] ci_carry_q;
  logic      [COEF_W-1:0] weight_q;

  always_comb begin
    for (int unsigned i = 0; i < COEF_W; i++) begin
      intensity_rows[i] = coef_q[i] ? row_t'(intensity_q) << i : '0;
    end
    intensity_low =
        compress4(intensity_rows[0], intensity_rows[1], intensity_rows[2], intensity_rows[3]);
    intensity_high =
        compress4(intensity_rows[4], intensity_rows[5], intensity_rows[6], intensity_rows[7]);
    coef_intensity =
        compress4(intensity_low[0], intensity_low[1], intensity_high[0], intensity_high[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ci_sum_q   <= '0;
      ci_carry_q <= '0;
      weight_q   <= '0;
    end else if (product_load_i) begin
      ci_sum_q   <= CI_W'(coef_intensity[0]);
      ci_carry_q <= CI_W'(coef_intensity[1]);
      weight_q   <= wtable_i[windex];
    end
  end

  // x w, one half of w at a time
  // Each weight bit takes both rows of c x I, so eight rows per half go through two levels of 4:2,
  // and one more level adds the high half at a weight of 16.
  localparam int unsigned WEIGHT_HALF_W = COEF_W / 2;

  typedef logic [TERM_HALF_W-1:0] half_t;

  row_t      [COEF_W-1:0][1:0] weight_rows;
  row_pair_t [       3:0]      weight_quarter;
  row_pair_t [       1:0]      weight_half;
  half_t     [       1:0][1:0] half_term;
  row_pair_t                   term;

  always_comb begin
    for (int unsigned j = 0; j < COEF_W; j++) begin
      weight_rows[j][0] = weight_q[j] ? row_t'(ci_sum_q) << (j % WEIGHT_HALF_W) : '0;
      weight_rows[j][1] = weight_q[j] ? row_t'(ci_carry_q) << (j % WEIGHT_HALF_W) : '0;
    end
    for (int unsigned q = 0; q < 4; q++) begin
      weight_quarter[q] = compress4(weight_rows[2*q][0], weight_rows[2*q][1], weight_rows[2*q+1][0],
                                    weight_rows[2*q+1][1]);
    end
    for (int unsigned h = 0; h < 2; h++) begin
      weight_half[h] = compress4(
        weight_quarter[2*h][0],
        weight_quarter[2*h][1],
        weight_quarter[2*h+1][0],
        weight_quarter[2*h+1][1]
      );
      half_term[h][0] = half_t'(weight_half[h][0]);
      half_term[h][1] = half_t'(weight_half[h][1]);
    end
    term = compress4(
      row_t'(half_term[0][0]),
      row_t'(half_term[0][1]),
      row_t'(half_term[1][0]) << WEIGHT_HALF_W,
      row_t'(half_term[1][1]) << WEIGHT_HALF_W
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_sum_o   <= '0;
      term_carry_o <= '0;
    end else if (term_load_i) begin
      term_sum_o   <= term[0];
      term_carry_o <= term[1];
    end
  end

  `BSU_ASSERT(a_gate_inputs_known, gate_load_i |-> !$isunknown({center_range_i, aggressor_i,
                                                                range_gate_i, coef_i}), clk_i,
              rst_ni)
  `BSU_ASSERT(a_wtable_known, product_load_i |-> !$isunknown({w_shift_i, wtable_i[windex]}), clk_i,
              rst_ni)

endmodule
