// Ghost scorer
//
// We score one phase of one echo a cycle in eight lanes, one kernel position each. The lane products
// and their sum stay in carry-save form (a sum row and a carry row) through the partial-sum
// registers, one per head and echo, and the flare F and the margin product F x M are resolved over
// two stages each with the carry registered halfway, so no stage holds a carry chain longer than
// 21 bits. F x M then gives the log2 for the confidence, the ghost test and the head's mode. An
// end-of-frame token and its statistics run down a side pipe of the same depth, so it leaves
// behind every item of its head issued before it.

`include "bsu_assert.svh"

module bsu_scorer
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2
) (
    input logic clk_i,
    // The assertions also sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input issue_t issue_i,
    input logic   eof_valid_i,
    // The scorer keeps head, parity, cause and the front-end counts of a token. It fills in the
    // ghost counts, and the egress fills in its own.
    // verilator lint_off UNUSEDSIGNAL
    input eof_t   eof_i,
    // verilator lint_on UNUSEDSIGNAL

    input bank_cfg_t [NUM_HEADS-1:0][1:0] bank_i,

    output score_item_t item_o,
    output logic        eof_valid_o,
    output eof_t        eof_o
);

  localparam int unsigned LOG_W = 9;
  localparam int unsigned CONF_DIFF_W = LOG_W + 2;
  // L(A x 2^20) is L(A) + 160, and the confidence is centered at 128.
  localparam int unsigned CONF_OFFSET = 8 * AMP_SHIFT - 128;

  // Pipeline registers between the issue register and the output register
  localparam int unsigned ST_GATE = 0;
  localparam int unsigned ST_PRODUCT = 1;
  localparam int unsigned ST_TERM = 2;
  localparam int unsigned ST_SUM = 3;
  localparam int unsigned ST_ACCUMULATE = 4;
  localparam int unsigned ST_SCALE = 5;
  localparam int unsigned ST_FLARE = 6;
  localparam int unsigned ST_MARGIN = 7;
  localparam int unsigned ST_LOG = 8;
  localparam int unsigned STAGES = 9;

  // Split points of the two wide sums
  localparam int unsigned FLARE_LOW_W = 17;
  localparam int unsigned FLARE_HIGH_W = FLARE_W - FLARE_LOW_W;
  localparam int unsigned PRODUCT_LOW_W = 21;
  localparam int unsigned PRODUCT_HIGH_W = FM_W - PRODUCT_LOW_W;

  typedef struct packed {
    logic [HEAD_W-1:0]     head;
    logic                  parity;
    phase_e                phase;
    logic [ECHO_IDX_W-1:0] echo_index;
    logic                  last_echo;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    center_word_t          center;
  } tag_t;

  function automatic bank_cfg_t bank_of(input bank_cfg_t [NUM_HEADS-1:0][1:0] banks,
                                        input logic [HEAD_W-1:0] head, input logic parity);
    bank_cfg_t bank;
    bank = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (head == HEAD_W'(h)) bank = banks[h][parity];
    end
    return bank;
  endfunction

  function automatic logic phase_scores(input phase_e phase);
    return (phase == PHASE_FINAL) || (phase == PHASE_WHOLE);
  endfunction

  // Rows are as wide as the margin product, the widest sum here.
  typedef logic [FM_W-1:0] row_t;
  typedef row_t [1:0] row_pair_t;

  // Carry-save adder: sum row in [0], carry row in [1]
  function automatic row_pair_t csa(input row_t a, input row_t b, input row_t c);
    row_pair_t out;
    out[0] = a ^ b ^ c;
    out[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return out;
  endfunction

  function automatic row_pair_t compress4(input row_t a, input row_t b, input row_t c,
                                          input row_t d);
    row_pair_t first;
    first = csa(a, b, c);
    return csa(first[0], first[1], d);
  endfunction

  // Stage valids and tags
  logic [STAGES-1:0] stage_valid_q;
  tag_t [STAGES-1:0] stage_tag_q;
  tag_t              issue_tag;

  always_comb begin
    issue_tag.head       = issue_i.head;
    issue_tag.parity     = issue_i.parity;
    issue_tag.phase      = issue_i.phase;
    issue_tag.echo_index = issue_i.echo_index;
    issue_tag.last_echo  = issue_i.last_echo;
    issue_tag.row        = issue_i.row;
    issue_tag.col        = issue_i.col;
    issue_tag.center     = issue_i.center;
  end

  // Only final and whole phases go past the partial-sum stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_tag_q   <= '0;
    end else begin
      stage_valid_q[ST_GATE] <= issue_i.valid;
      if (issue_i.valid) stage_tag_q[ST_GATE] <= issue_tag;
      for (int unsigned s = 1; s < STAGES; s++) begin
        if (s == ST_ACCUMULATE) begin
          stage_valid_q[s] <= stage_valid_q[s-1] && phase_scores(stage_tag_q[s-1].phase);
        end else begin
          stage_valid_q[s] <= stage_valid_q[s-1];
        end
        if (stage_valid_q[s-1]) stage_tag_q[s] <= stage_tag_q[s-1];
      end
    end
  end

  // Frame bank fields, each read one stage ahead of its use
  // verilator lint_off UNUSEDSIGNAL
  bank_cfg_t gate_bank;
  bank_cfg_t product_bank;
  bank_cfg_t flare_bank;
  bank_cfg_t floor_bank;
  bank_cfg_t log_bank;
  // verilator lint_on UNUSEDSIGNAL

  // Lane coefficients
  logic [LANES-1:0][COEF_W-1:0] lane_coef;

  always_comb begin
    gate_bank    = bank_of(bank_i, issue_i.head, issue_i.parity);
    product_bank = bank_of(bank_i, stage_tag_q[ST_GATE].head, stage_tag_q[ST_GATE].parity);

    for (int unsigned l = 0; l < LANES; l++) begin
      if (KERNEL_RADIUS == 1) begin
        lane_coef[l] = gate_bank.kernel[KMAP_R1[l]];
      end else begin
        unique case (issue_i.phase)
          PHASE_EARLY0: lane_coef[l] = gate_bank.kernel[KMAP_R2[0][l]];
          PHASE_EARLY1: lane_coef[l] = gate_bank.kernel[KMAP_R2[1][l]];
          default:      lane_coef[l] = gate_bank.kernel[KMAP_R2[2][l]];
        endcase
      end
    end
  end

  // Lanes
  logic [LANES-1:0][TERM_W-1:0] term_sum;
  logic [LANES-1:0][TERM_W-1:0] term_carry;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    bsu_scorer_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .gate_load_i   (issue_i.valid),
        .center_range_i(issue_i.center.echo.range),
        .aggressor_i   (issue_i.lanes[l]),
        .range_gate_i  (gate_bank.range_gate),
        .coef_i        (lane_coef[l]),
        .product_load_i(stage_valid_q[ST_GATE]),
        .w_shift_i     (product_bank.w_shift),
        .wtable_i      (product_bank.wtable),
        .term_load_i   (stage_valid_q[ST_PRODUCT]),
        .term_sum_o    (term_sum[l]),
        .term_carry_o  (term_carry[l])
    );
  end

  // Add tree, sixteen rows to two
  row_pair_t [        3:0] tree_quarter;
  row_pair_t [        1:0] tree_half;
  row_pair_t               tree_out;
  logic      [FLARE_W-1:0] phase_sum_q;
  logic      [FLARE_W-1:0] phase_carry_q;

  always_comb begin
    for (int unsigned q = 0; q < 4; q++) begin
      tree_quarter[q] = compress4(
        row_t'(term_sum[2*q]),
        row_t'(term_carry[2*q]),
        row_t'(term_sum[2*q+1]),
        row_t'(term_carry[2*q+1])
      );
    end
    for (int unsigned h = 0; h < 2; h++) begin
      tree_half[h] = compress4(tree_quarter[2*h][0], tree_quarter[2*h][1], tree_quarter[2*h+1][0],
                               tree_quarter[2*h+1][1]);
    end
    tree_out = compress4(tree_half[0][0], tree_half[0][1], tree_half[1][0], tree_half[1][1]);
  end

  // Partial-sum select
  // We decode the head and echo here, a stage ahead of the partial-sum update, to keep the decode
  // out of the read-modify-write loop.
  logic   [ NUM_HEADS-1:0][ECHOES-1:0] psum_select;
  logic   [ NUM_HEADS-1:0][ECHOES-1:0] psum_select_q;
  logic                                psum_fresh_q;
  logic   [    HEAD_W-1:0]             term_head;
  logic   [ECHO_IDX_W-1:0]             term_echo;
  phase_e                              term_phase;

  always_comb begin
    term_head  = stage_tag_q[ST_TERM].head;
    term_echo  = stage_tag_q[ST_TERM].echo_index;
    term_phase = stage_tag_q[ST_TERM].phase;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      for (int unsigned e = 0; e < ECHOES; e++) begin
        psum_select[h][e] = term_head == HEAD_W'(h) && term_echo == ECHO_IDX_W'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_sum_q   <= '0;
      phase_carry_q <= '0;
      psum_select_q <= '0;
      psum_fresh_q  <= 1'b0;
    end else if (stage_valid_q[ST_TERM]) begin
      phase_sum_q   <= FLARE_W'(tree_out[0]);
      phase_carry_q <= FLARE_W'(tree_out[1]);
      psum_select_q <= psum_select;
      psum_fresh_q  <= KERNEL_RADIUS == 1 || term_phase == PHASE_EARLY0;
    end
  end

  // Partial sums
  // The partial sums stay in carry-save form, so the read-modify-write below is a 4:2 compressor
  // with no carry chain. A phase of the same head and echo in the next cycle already sees the new
  // value and needs no forwarding.
  logic      [ NUM_HEADS-1:0][ECHOES-1:0][FLARE_W-1:0] psum_sum_q;
  logic      [ NUM_HEADS-1:0][ECHOES-1:0][FLARE_W-1:0] psum_carry_q;
  logic      [   FLARE_W-1:0]                          psum_read_sum;
  logic      [   FLARE_W-1:0]                          psum_read_carry;
  row_pair_t                                           accumulated;
  logic      [   FLARE_W-1:0]                          flare_sum_q;
  logic      [   FLARE_W-1:0]                          flare_carry_q;
  logic      [  MARGIN_W-1:0]                          margin_q;
  logic      [    HEAD_W-1:0]                          sum_head;
  logic      [ECHO_IDX_W-1:0]                          sum_echo;
  phase_e                                              sum_phase;

  always_comb begin
    sum_head        = stage_tag_q[ST_SUM].head;
    sum_echo        = stage_tag_q[ST_SUM].echo_index;
    sum_phase       = stage_tag_q[ST_SUM].phase;
    flare_bank      = bank_of(bank_i, sum_head, stage_tag_q[ST_SUM].parity);

    psum_read_sum   = '0;
    psum_read_carry = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      for (int unsigned e = 0; e < ECHOES; e++) begin
        if (psum_select_q[h][e]) begin
          psum_read_sum   = psum_read_sum | psum_sum_q[h][e];
          psum_read_carry = psum_read_carry | psum_carry_q[h][e];
        end
      end
    end
    if (psum_fresh_q) begin
      psum_read_sum   = '0;
      psum_read_carry = '0;
    end
    accumulated = compress4(row_t'(psum_read_sum), row_t'(psum_read_carry), row_t'(phase_sum_q),
                            row_t'(phase_carry_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psum_sum_q    <= '0;
      psum_carry_q  <= '0;
      flare_sum_q   <= '0;
      flare_carry_q <= '0;
      margin_q      <= '0;
    end else if (stage_valid_q[ST_SUM]) begin
      if (phase_scores(sum_phase)) begin
        flare_sum_q   <= FLARE_W'(accumulated[0]);
        flare_carry_q <= FLARE_W'(accumulated[1]);
        margin_q      <= flare_bank.margin;
      end else if (KERNEL_RADIUS == 2) begin
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          for (int unsigned e = 0; e < ECHOES; e++) begin
            if (psum_select_q[h][e]) begin
              psum_sum_q[h][e]   <= FLARE_W'(accumulated[0]);
              psum_carry_q[h][e] <= FLARE_W'(accumulated[1]);
            end
          end
        end
      end
    end
  end

  // Margin product rows, and the low half of the flare
  // Each margin bit takes both rows of the flare, so sixteen rows go through three levels of 4:2.
  row_t      [    MARGIN_W-1:0][1:0] margin_rows;
  row_pair_t [             3:0]      margin_quarter;
  row_pair_t [             1:0]      margin_half;
  row_pair_t                         margin_out;
  row_t                              scale_sum_q;
  row_t                              scale_carry_q;
  logic      [   FLARE_LOW_W:0]      flare_low;
  logic      [ FLARE_LOW_W-1:0]      flare_low_q;
  logic                              flare_low_carry_q;
  logic      [FLARE_HIGH_W-1:0]      flare_high_sum_q;
  logic      [FLARE_HIGH_W-1:0]      flare_high_carry_q;

  always_comb begin
    for (int unsigned i = 0; i < MARGIN_W; i++) begin
      margin_rows[i][0] = margin_q[i] ? row_t'(flare_sum_q) << i : '0;
      margin_rows[i][1] = margin_q[i] ? row_t'(flare_carry_q) << i : '0;
    end
    for (int unsigned q = 0; q < 4; q++) begin
      margin_quarter[q] = compress4(margin_rows[2*q][0], margin_rows[2*q][1], margin_rows[2*q+1][0],
                                    margin_rows[2*q+1][1]);
    end
    for (int unsigned h = 0; h < 2; h++) begin
      margin_half[h] = compress4(
        margin_quarter[2*h][0],
        margin_quarter[2*h][1],
        margin_quarter[2*h+1][0],
        margin_quarter[2*h+1][1]
      );
    end
    margin_out =
        compress4(margin_half[0][0], margin_half[0][1], margin_half[1][0], margin_half[1][1]);
    flare_low = {1'b0, flare_sum_q[FLARE_LOW_W-1:0]} + {1'b0, flare_carry_q[FLARE_LOW_W-1:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_sum_q        <= '0;
      scale_carry_q      <= '0;
      flare_low_q        <= '0;
      flare_low_carry_q  <= 1'b0;
      flare_high_sum_q   <= '0;
      flare_high_carry_q <= '0;
    end else if (stage_valid_q[ST_ACCUMULATE]) begin
      scale_sum_q        <= margin_out[0];
      scale_carry_q      <= margin_out[1];
      flare_low_q        <= flare_low[FLARE_LOW_W-1:0];
      flare_low_carry_q  <= flare_low[FLARE_LOW_W];
      flare_high_sum_q   <= flare_sum_q[FLARE_W-1:FLARE_LOW_W];
      flare_high_carry_q <= flare_carry_q[FLARE_W-1:FLARE_LOW_W];
    end
  end

  // Flare, and the low half of the margin product
  logic [       FLARE_W-1:0] flare_q;
  logic [   PRODUCT_LOW_W:0] product_low;
  logic [ PRODUCT_LOW_W-1:0] product_low_q;
  logic                      product_low_carry_q;
  logic [PRODUCT_HIGH_W-1:0] product_high_sum_q;
  logic [PRODUCT_HIGH_W-1:0] product_high_carry_q;

  assign product_low = {1'b0, scale_sum_q[PRODUCT_LOW_W-1:0]}
                       + {1'b0, scale_carry_q[PRODUCT_LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flare_q              <= '0;
      product_low_q        <= '0;
      product_low_carry_q  <= 1'b0;
      product_high_sum_q   <= '0;
      product_high_carry_q <= '0;
    end else if (stage_valid_q[ST_SCALE]) begin
      flare_q[FLARE_LOW_W-1:0] <= flare_low_q;
      flare_q[FLARE_W-1:FLARE_LOW_W] <= flare_high_sum_q + flare_high_carry_q
                                        + FLARE_HIGH_W'(flare_low_carry_q);
      product_low_q <= product_low[PRODUCT_LOW_W-1:0];
      product_low_carry_q <= product_low[PRODUCT_LOW_W];
      product_high_sum_q <= scale_sum_q[FM_W-1:PRODUCT_LOW_W];
      product_high_carry_q <= scale_carry_q[FM_W-1:PRODUCT_LOW_W];
    end
  end

  // Margin product and floor
  logic [FM_W-1:0] product_q;
  logic            floor_ok_q;

  assign floor_bank = bank_of(bank_i, stage_tag_q[ST_FLARE].head, stage_tag_q[ST_FLARE].parity);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q  <= '0;
      floor_ok_q <= 1'b0;
    end else if (stage_valid_q[ST_FLARE]) begin
      product_q[PRODUCT_LOW_W-1:0] <= product_low_q;
      product_q[FM_W-1:PRODUCT_LOW_W] <= product_high_sum_q + product_high_carry_q
                                         + PRODUCT_HIGH_W'(product_low_carry_q);
      floor_ok_q <= flare_q >= {1'b0, floor_bank.t_min, 8'b0};
    end
  end

  // Logarithms and ghost test
  logic  [AMP_W-1:0] margin_amp;
  logic              margin_eligible;
  logic  [LOG_W-1:0] log_product_q;
  logic  [LOG_W-1:0] log_amp_q;
  logic              product_zero_q;
  logic              covered_q;
  logic              eligible_q;
  mode_e             mode_q;

  always_comb begin
    margin_amp = stage_tag_q[ST_MARGIN].center.echo.amp;
    margin_eligible = stage_tag_q[ST_MARGIN].center.echo.valid
                      && !stage_tag_q[ST_MARGIN].center.saturated && floor_ok_q;
    log_bank = bank_of(bank_i, stage_tag_q[ST_MARGIN].head, stage_tag_q[ST_MARGIN].parity);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_product_q  <= '0;
      log_amp_q      <= '0;
      product_zero_q <= 1'b0;
      covered_q      <= 1'b0;
      eligible_q     <= 1'b0;
      mode_q         <= MODE_OFF;
    end else if (stage_valid_q[ST_MARGIN]) begin
      log_product_q  <= log2_eighths(product_q);
      log_amp_q      <= log2_eighths(FM_W'(margin_amp));
      product_zero_q <= product_q == '0;
      covered_q      <= (FM_W'(margin_amp) << AMP_SHIFT) <= product_q;
      eligible_q     <= margin_eligible;
      mode_q         <= log_bank.mode;
    end
  end

  // Confidence
  // The mode comes from its own register, so the output stage leaves the tag's parity unread.
  // verilator lint_off UNUSEDSIGNAL
  tag_t                          out_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic                          out_valid;
  logic                          amp_zero;
  logic signed [CONF_DIFF_W-1:0] conf_diff;
  logic        [     CONF_W-1:0] confidence;
  logic                          ghost;

  always_comb begin
    out_tag   = stage_tag_q[ST_LOG];
    out_valid = stage_valid_q[ST_LOG];

    amp_zero  = out_tag.center.echo.amp == '0;
    conf_diff = CONF_DIFF_W'(log_product_q) - CONF_DIFF_W'(log_amp_q) - CONF_DIFF_W'(CONF_OFFSET);

    if (!eligible_q) confidence = '0;
    else if (!product_zero_q && !amp_zero) begin
      if (conf_diff < 0) confidence = '0;
      else if (conf_diff > $signed(CONF_DIFF_W'(255))) confidence = '1;
      else confidence = conf_diff[CONF_W-1:0];
    end else if (!product_zero_q) confidence = '1;
    else if (amp_zero) confidence = CONF_W'(128);
    else confidence = '0;

    ghost = eligible_q && covered_q;
  end

  // Mode and output item
  logic                         flag_mode;
  logic                         remove_mode;
  logic                         send;
  logic        [ECHO_CNT_W-1:0] pixel_count_q;
  logic        [ECHO_CNT_W-1:0] pixel_count;
  score_item_t                  item_d;

  always_comb begin
    flag_mode             = mode_q == MODE_FLAG;
    remove_mode           = mode_q == MODE_REMOVE;
    send                  = !(remove_mode && ghost);
    pixel_count           = pixel_count_q + ECHO_CNT_W'(send);

    item_d                = '0;
    item_d.rec_valid      = out_valid && send;
    item_d.pixel_end      = out_valid && out_tag.last_echo;
    item_d.pixel_count    = pixel_count;
    item_d.head           = out_tag.head;
    item_d.rec.range      = out_tag.center.echo.range;
    item_d.rec.amp        = out_tag.center.echo.amp;
    item_d.rec.width      = out_tag.center.echo.width;
    item_d.rec.pileup     = out_tag.center.echo.pileup;
    item_d.rec.ghost      = flag_mode && ghost;
    item_d.rec.confidence = (flag_mode || remove_mode) ? confidence : '0;
    item_d.rec.head       = out_tag.head;
    item_d.rec.col        = out_tag.col;
    item_d.rec.row        = out_tag.row;
    item_d.rec.echo_index = out_tag.echo_index;
    item_d.rec.last       = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_count_q <= '0;
      item_o        <= '0;
    end else if (out_valid) begin
      pixel_count_q <= out_tag.last_echo ? '0 : pixel_count;
      item_o        <= item_d;
    end else begin
      item_o <= '0;
    end
  end

  // Token pipe
  typedef struct packed {
    logic [HEAD_W-1:0] head;
    logic              parity;
    logic              had_work;
    cause_e            cause;
    logic [STAT_W-1:0] echoes_in;
    logic [STAT_W-1:0] sat_pixels;
    logic [STAT_W-1:0] drop_abort;
  } token_t;

  token_t              token_in;
  logic   [STAGES-1:0] token_valid_q;
  token_t [STAGES-1:0] token_q;
  token_t              eof_token_q;

  always_comb begin
    token_in            = '0;
    token_in.head       = eof_i.head;
    token_in.parity     = eof_i.parity;
    token_in.had_work   = eof_i.had_work;
    token_in.cause      = eof_i.cause;
    token_in.echoes_in  = eof_i.stats.echoes_in;
    token_in.sat_pixels = eof_i.stats.sat_pixels;
    token_in.drop_abort = eof_i.stats.drop_abort;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= '0;
      token_q       <= '0;
    end else begin
      token_valid_q <= {token_valid_q[STAGES-2:0], eof_valid_i};
      if (eof_valid_i) token_q[0] <= token_in;
      for (int unsigned s = 1; s < STAGES; s++) begin
        if (token_valid_q[s-1]) token_q[s] <= token_q[s-1];
      end
    end
  end

  // Ghost counts per head since the head's previous token
  // An item in the same cycle as its own head's marker would count toward that token, although the
  // scheduler never issues a head's phase in the cycle it takes the head's token.
  logic [NUM_HEADS-1:0][STAT_W-1:0] flagged_q;
  logic [NUM_HEADS-1:0][STAT_W-1:0] removed_q;
  logic [NUM_HEADS-1:0][STAT_W-1:0] flagged_now;
  logic [NUM_HEADS-1:0][STAT_W-1:0] removed_now;
  logic                             marker_out_valid;
  logic [   HEAD_W-1:0]             marker_out_head;
  logic [   STAT_W-1:0]             marker_flagged;
  logic [   STAT_W-1:0]             marker_removed;
  logic [   STAT_W-1:0]             eof_flagged_q;
  logic [   STAT_W-1:0]             eof_removed_q;

  always_comb begin
    marker_out_valid = token_valid_q[STAGES-1];
    marker_out_head  = token_q[STAGES-1].head;
    marker_flagged   = '0;
    marker_removed   = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      flagged_now[h] = flagged_q[h];
      removed_now[h] = removed_q[h];
      if (out_valid && out_tag.head == HEAD_W'(h)) begin
        flagged_now[h] = flagged_q[h] + STAT_W'(flag_mode && ghost);
        removed_now[h] = removed_q[h] + STAT_W'(remove_mode && ghost);
      end
      if (marker_out_head == HEAD_W'(h)) begin
        marker_flagged = flagged_now[h];
        marker_removed = removed_now[h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flagged_q     <= '0;
      removed_q     <= '0;
      eof_valid_o   <= 1'b0;
      eof_token_q   <= '0;
      eof_flagged_q <= '0;
      eof_removed_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (marker_out_valid && marker_out_head == HEAD_W'(h)) begin
          flagged_q[h] <= '0;
          removed_q[h] <= '0;
        end else begin
          flagged_q[h] <= flagged_now[h];
          removed_q[h] <= removed_now[h];
        end
      end
      eof_valid_o <= marker_out_valid;
      if (marker_out_valid) begin
        eof_token_q   <= token_q[STAGES-1];
        eof_flagged_q <= marker_flagged;
        eof_removed_q <= marker_removed;
      end
    end
  end

  // Output token
  always_comb begin
    eof_o                      = '0;
    eof_o.head                 = eof_token_q.head;
    eof_o.parity               = eof_token_q.parity;
    eof_o.had_work             = eof_token_q.had_work;
    eof_o.cause                = eof_token_q.cause;
    eof_o.stats.echoes_in      = eof_token_q.echoes_in;
    eof_o.stats.sat_pixels     = eof_token_q.sat_pixels;
    eof_o.stats.drop_abort     = eof_token_q.drop_abort;
    eof_o.stats.ghosts_flagged = eof_flagged_q;
    eof_o.stats.ghosts_removed = eof_removed_q;
  end

  // Assertions

`ifndef BSU_ASSERTIONS_OFF
  // Head epochs: a token flips its head's epoch at the input and again at the output, so every
  // item must leave in the epoch it entered.
  logic [NUM_HEADS-1:0]                  epoch_in_q;
  logic [NUM_HEADS-1:0]                  epoch_out_q;
  logic [   STAGES-1:0]                  epoch_pipe_q;
  logic                                  issue_epoch;
  logic                                  out_epoch;

  // Partial-sum sequence per head and echo: 0 idle, 1 after EARLY0, 2 after EARLY1
  logic [NUM_HEADS-1:0][ECHOES-1:0][1:0] psum_state_q;
  logic [          1:0]                  psum_state;

  // Head of the pixel whose items are open at the output
  logic                                  pixel_open_q;
  logic [   HEAD_W-1:0]                  pixel_head_q;

  // Token fields that the scorer and the egress fill in
  logic                                  eof_later_fields;

  always_comb begin
    issue_epoch = 1'b0;
    out_epoch   = 1'b0;
    psum_state  = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (issue_i.head == HEAD_W'(h)) issue_epoch = epoch_in_q[h];
      if (out_tag.head == HEAD_W'(h)) out_epoch = epoch_out_q[h];
      for (int unsigned e = 0; e < ECHOES; e++) begin
        if (sum_head == HEAD_W'(h) && sum_echo == ECHO_IDX_W'(e)) psum_state = psum_state_q[h][e];
      end
    end
    eof_later_fields = (eof_i.stats.ghosts_flagged | eof_i.stats.ghosts_removed
                        | eof_i.stats.admitted | eof_i.stats.drop_ghost
                        | eof_i.stats.drop_pixel) != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_in_q   <= '0;
      epoch_out_q  <= '0;
      epoch_pipe_q <= '0;
      psum_state_q <= '0;
      pixel_open_q <= 1'b0;
      pixel_head_q <= '0;
    end else begin
      epoch_pipe_q <= {epoch_pipe_q[STAGES-2:0], issue_epoch};
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (eof_valid_i && eof_i.head == HEAD_W'(h)) epoch_in_q[h] <= !epoch_in_q[h];
        if (marker_out_valid && marker_out_head == HEAD_W'(h)) epoch_out_q[h] <= !epoch_out_q[h];
        for (int unsigned e = 0; e < ECHOES; e++) begin
          if (stage_valid_q[ST_SUM] && sum_head == HEAD_W'(h) && sum_echo == ECHO_IDX_W'(e)) begin
            unique case (sum_phase)
              PHASE_EARLY0: psum_state_q[h][e] <= 2'd1;
              PHASE_EARLY1: psum_state_q[h][e] <= 2'd2;
              default:      psum_state_q[h][e] <= 2'd0;
            endcase
          end
        end
      end
      if (out_valid) begin
        pixel_open_q <= !out_tag.last_echo;
        pixel_head_q <= out_tag.head;
      end
    end
  end
`endif

  if (KERNEL_RADIUS == 1) begin : g_whole_phase
    `BSU_ASSERT(a_issue_whole, issue_i.valid |-> (issue_i.phase == PHASE_WHOLE), clk_i, rst_ni)
  end else begin : g_split_phases
    `BSU_ASSERT(a_issue_split, issue_i.valid |-> (issue_i.phase != PHASE_WHOLE), clk_i, rst_ni)
  end

  if (NUM_HEADS < MAX_HEADS) begin : g_head_range
    `BSU_ASSERT(a_issue_head_range, issue_i.valid |-> (issue_i.head < HEAD_W'(NUM_HEADS)), clk_i,
                rst_ni)
    `BSU_ASSERT(a_eof_head_range, eof_valid_i |-> (eof_i.head < HEAD_W'(NUM_HEADS)), clk_i, rst_ni)
  end

  if (ECHOES < MAX_ECHOES) begin : g_echo_range
    `BSU_ASSERT(a_issue_echo_range, issue_i.valid |-> (issue_i.echo_index < ECHO_IDX_W'(ECHOES)),
                clk_i, rst_ni)
  end

  `BSU_ASSERT(a_eof_later_fields_clear, eof_valid_i |-> !eof_later_fields, clk_i, rst_ni)
  `BSU_ASSERT(a_early1_after_early0,
              (stage_valid_q[ST_SUM] && sum_phase == PHASE_EARLY1) |-> (psum_state == 2'd1), clk_i,
              rst_ni)
  `BSU_ASSERT(a_final_after_early1,
              (stage_valid_q[ST_SUM] && sum_phase == PHASE_FINAL) |-> (psum_state == 2'd2), clk_i,
              rst_ni)
  `BSU_ASSERT(a_item_final_only, out_valid |-> phase_scores(out_tag.phase), clk_i, rst_ni)
  `BSU_ASSERT(a_item_needs_stage, (item_d.rec_valid || item_d.pixel_end) |-> out_valid, clk_i,
              rst_ni)
  `BSU_ASSERT(a_pixel_count_max, out_valid |-> (pixel_count <= ECHO_CNT_W'(ECHOES)), clk_i, rst_ni)
  `BSU_ASSERT(a_pixel_one_head, (out_valid && pixel_open_q) |-> (out_tag.head == pixel_head_q),
              clk_i, rst_ni)
  `BSU_ASSERT(a_item_in_epoch, out_valid |-> (epoch_pipe_q[STAGES-1] == out_epoch), clk_i, rst_ni)
  `BSU_ASSERT(a_token_after_pixel,
              marker_out_valid |-> !(pixel_open_q && pixel_head_q == marker_out_head), clk_i,
              rst_ni)
  `BSU_ASSERT(a_token_apart_from_item,
              (marker_out_valid && out_valid) |-> (marker_out_head != out_tag.head), clk_i, rst_ni)
  `BSU_ASSERT(a_token_not_with_issue,
              (eof_valid_i && issue_i.valid) |-> (eof_i.head != issue_i.head), clk_i, rst_ni)

  // Confidence corners and a ghost in every mode
  `BSU_COVER(cov_conf_0, out_valid && eligible_q && (confidence == CONF_W'(0)), clk_i, rst_ni)
  `BSU_COVER(cov_conf_128, out_valid && (confidence == CONF_W'(128)), clk_i, rst_ni)
  `BSU_COVER(cov_conf_255, out_valid && (confidence == CONF_W'(255)), clk_i, rst_ni)
  `BSU_COVER(cov_mode_off_ghost, out_valid && ghost && (mode_q == MODE_OFF), clk_i, rst_ni)
  `BSU_COVER(cov_mode_flag_ghost, out_valid && ghost && (mode_q == MODE_FLAG), clk_i, rst_ni)
  `BSU_COVER(cov_mode_remove_ghost, out_valid && ghost && (mode_q == MODE_REMOVE), clk_i, rst_ni)

endmodule
