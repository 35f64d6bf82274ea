// Ghost scorer
//
// We score one phase of one echo a cycle in eight lanes, one kernel position each, and add the
// lane terms exactly. Early phases leave their sum in a partial-sum register per head and echo, and
// the final (or whole) phase adds it to give the flare F, which then goes through the margin
// product, the ghost test, the confidence and the head's mode. End-of-frame tokens ride a side pipe
// of the same depth, so they leave behind every item of their head issued before them.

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
    input eof_t   eof_i,

    input bank_cfg_t [NUM_HEADS-1:0][1:0] bank_i,

    output score_item_t item_o,
    output logic        eof_valid_o,
    output eof_t        eof_o
);

  localparam int unsigned SUM_W = TERM_W + $clog2(LANES);
  localparam int unsigned LOG_W = 9;
  localparam int unsigned CONF_DIFF_W = LOG_W + 2;
  // L(A x 2^20) is L(A) + 160, and the confidence is centered at 128.
  localparam int unsigned CONF_OFFSET = 8 * AMP_SHIFT - 128;

  // Pipeline registers between the issue register and the output register
  localparam int unsigned ST_GATE = 0;
  localparam int unsigned ST_PRODUCT = 1;
  localparam int unsigned ST_TERM = 2;
  localparam int unsigned ST_FLARE = 3;
  localparam int unsigned ST_MARGIN = 4;
  localparam int unsigned STAGES = 5;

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

  // Only final and whole phases go past the flare stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_tag_q   <= '0;
    end else begin
      stage_valid_q[ST_GATE] <= issue_i.valid;
      if (issue_i.valid) stage_tag_q[ST_GATE] <= issue_tag;
      for (int unsigned s = 1; s < STAGES; s++) begin
        if (s == ST_FLARE) begin
          stage_valid_q[s] <= stage_valid_q[s-1] && phase_scores(stage_tag_q[s-1].phase);
        end else begin
          stage_valid_q[s] <= stage_valid_q[s-1];
        end
        if (stage_valid_q[s-1]) stage_tag_q[s] <= stage_tag_q[s-1];
      end
    end
  end

  // Frame bank fields, each read in the stage that uses it
  // verilator lint_off UNUSEDSIGNAL
  bank_cfg_t gate_bank;
  bank_cfg_t product_bank;
  bank_cfg_t margin_bank;
  bank_cfg_t out_bank;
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
  logic [LANES-1:0][TERM_W-1:0] lane_term;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    bsu_scorer_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .gate_load_i   (issue_i.valid),
        .center_range_i(issue_i.center.echo.range),
        .aggressor_i   (issue_i.lanes[l]),
        .range_gate_i  (gate_bank.range_gate),
        .w_shift_i     (gate_bank.w_shift),
        .coef_i        (lane_coef[l]),
        .product_load_i(stage_valid_q[ST_GATE]),
        .wtable_i      (product_bank.wtable),
        .term_load_i   (stage_valid_q[ST_PRODUCT]),
        .term_o        (lane_term[l])
    );
  end

  // Eight-way sum and partial sums
  // The partial sum is read, added and written back in this one stage, so a phase of the same head
  // and echo in the next cycle already sees the new value.
  logic   [ NUM_HEADS-1:0][ECHOES-1:0][FLARE_W-1:0] psum_q;
  logic   [     SUM_W-1:0]                          lane_sum;
  logic   [   FLARE_W-1:0]                          psum_read;
  logic   [   FLARE_W-1:0]                          flare_total;
  logic   [   FLARE_W-1:0]                          flare_q;
  logic   [    HEAD_W-1:0]                          term_head;
  logic   [ECHO_IDX_W-1:0]                          term_echo;
  phase_e                                           term_phase;

  always_comb begin
    term_head  = stage_tag_q[ST_TERM].head;
    term_echo  = stage_tag_q[ST_TERM].echo_index;
    term_phase = stage_tag_q[ST_TERM].phase;

    lane_sum   = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_sum = lane_sum + SUM_W'(lane_term[l]);
    end

    psum_read = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      for (int unsigned e = 0; e < ECHOES; e++) begin
        if (term_head == HEAD_W'(h) && term_echo == ECHO_IDX_W'(e)) psum_read = psum_q[h][e];
      end
    end
    if (KERNEL_RADIUS == 1 || term_phase == PHASE_EARLY0) psum_read = '0;
    flare_total = psum_read + FLARE_W'(lane_sum);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psum_q  <= '0;
      flare_q <= '0;
    end else if (stage_valid_q[ST_TERM]) begin
      if (phase_scores(term_phase)) begin
        flare_q <= flare_total;
      end else if (KERNEL_RADIUS == 2) begin
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          for (int unsigned e = 0; e < ECHOES; e++) begin
            if (term_head == HEAD_W'(h) && term_echo == ECHO_IDX_W'(e)) begin
              psum_q[h][e] <= flare_total;
            end
          end
        end
      end
    end
  end

  // Margin product and floor
  logic [FM_W-1:0] product_q;
  logic            floor_ok_q;

  assign margin_bank = bank_of(bank_i, stage_tag_q[ST_FLARE].head, stage_tag_q[ST_FLARE].parity);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q  <= '0;
      floor_ok_q <= 1'b0;
    end else if (stage_valid_q[ST_FLARE]) begin
      product_q  <= FM_W'(flare_q) * FM_W'(margin_bank.margin);
      floor_ok_q <= flare_q >= {1'b0, margin_bank.t_min, 8'b0};
    end
  end

  // Ghost test and confidence
  tag_t                          out_tag;
  logic                          out_valid;
  logic                          eligible;
  logic                          covered;
  logic                          product_zero;
  logic                          amp_zero;
  logic        [      LOG_W-1:0] log_product;
  logic        [      LOG_W-1:0] log_amp;
  logic signed [CONF_DIFF_W-1:0] conf_diff;
  logic        [     CONF_W-1:0] confidence;
  logic                          ghost;

  always_comb begin
    out_tag = stage_tag_q[ST_MARGIN];
    out_valid = stage_valid_q[ST_MARGIN];

    eligible = out_tag.center.echo.valid && !out_tag.center.saturated && floor_ok_q;
    covered = (FM_W'(out_tag.center.echo.amp) << AMP_SHIFT) <= product_q;
    product_zero = product_q == '0;
    amp_zero = out_tag.center.echo.amp == '0;
    log_product = log2_eighths(product_q);
    log_amp = log2_eighths(FM_W'(out_tag.center.echo.amp));
    conf_diff = CONF_DIFF_W'(log_product) - CONF_DIFF_W'(log_amp) - CONF_DIFF_W'(CONF_OFFSET);

    if (!eligible) confidence = '0;
    else if (!product_zero && !amp_zero) begin
      if (conf_diff < 0) confidence = '0;
      else if (conf_diff > $signed(CONF_DIFF_W'(255))) confidence = '1;
      else confidence = conf_diff[CONF_W-1:0];
    end else if (!product_zero) confidence = '1;
    else if (amp_zero) confidence = CONF_W'(128);
    else confidence = '0;

    ghost = eligible && covered;
  end

  // Mode and output item
  logic                         flag_mode;
  logic                         remove_mode;
  logic                         send;
  logic        [ECHO_CNT_W-1:0] pixel_count_q;
  logic        [ECHO_CNT_W-1:0] pixel_count;
  score_item_t                  item_d;

  always_comb begin
    out_bank              = bank_of(bank_i, out_tag.head, out_tag.parity);
    flag_mode             = out_bank.mode == MODE_FLAG;
    remove_mode           = out_bank.mode == MODE_REMOVE;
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

  // End-of-frame side pipe
  logic [STAGES-1:0] token_valid_q;
  eof_t [STAGES-1:0] token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= '0;
      token_q       <= '0;
    end else begin
      token_valid_q <= {token_valid_q[STAGES-2:0], eof_valid_i};
      if (eof_valid_i) token_q[0] <= eof_i;
      for (int unsigned s = 1; s < STAGES; s++) begin
        if (token_valid_q[s-1]) token_q[s] <= token_q[s-1];
      end
    end
  end

  // Ghost counts per head since the head's previous token
  // An item in the same cycle as its own head's token would count toward that token, although the
  // scheduler never issues a head's phase in the cycle it takes the head's token.
  logic [NUM_HEADS-1:0][STAT_W-1:0] flagged_q;
  logic [NUM_HEADS-1:0][STAT_W-1:0] removed_q;
  logic [NUM_HEADS-1:0][STAT_W-1:0] flagged_now;
  logic [NUM_HEADS-1:0][STAT_W-1:0] removed_now;
  logic                             token_out_valid;
  eof_t                             token_out;

  always_comb begin
    token_out_valid = token_valid_q[ST_MARGIN];
    token_out       = token_q[ST_MARGIN];
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      flagged_now[h] = flagged_q[h];
      removed_now[h] = removed_q[h];
      if (out_valid && out_tag.head == HEAD_W'(h)) begin
        flagged_now[h] = flagged_q[h] + STAT_W'(flag_mode && ghost);
        removed_now[h] = removed_q[h] + STAT_W'(remove_mode && ghost);
      end
      if (token_q[ST_MARGIN].head == HEAD_W'(h)) begin
        token_out.stats.ghosts_flagged = token_q[ST_MARGIN].stats.ghosts_flagged + flagged_now[h];
        token_out.stats.ghosts_removed = token_q[ST_MARGIN].stats.ghosts_removed + removed_now[h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flagged_q   <= '0;
      removed_q   <= '0;
      eof_valid_o <= 1'b0;
      eof_o       <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (token_out_valid && token_out.head == HEAD_W'(h)) begin
          flagged_q[h] <= '0;
          removed_q[h] <= '0;
        end else begin
          flagged_q[h] <= flagged_now[h];
          removed_q[h] <= removed_now[h];
        end
      end
      eof_valid_o <= token_out_valid;
      if (token_out_valid) eof_o <= token_out;
    end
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

  always_comb begin
    issue_epoch = 1'b0;
    out_epoch   = 1'b0;
    psum_state  = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (issue_i.head == HEAD_W'(h)) issue_epoch = epoch_in_q[h];
      if (out_tag.head == HEAD_W'(h)) out_epoch = epoch_out_q[h];
      for (int unsigned e = 0; e < ECHOES; e++) begin
        if (term_head == HEAD_W'(h) && term_echo == ECHO_IDX_W'(e)) psum_state = psum_state_q[h][e];
      end
    end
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
        if (token_out_valid && token_out.head == HEAD_W'(h)) epoch_out_q[h] <= !epoch_out_q[h];
        for (int unsigned e = 0; e < ECHOES; e++) begin
          if (stage_valid_q[ST_TERM] && term_head == HEAD_W'(h)
              && term_echo == ECHO_IDX_W'(e)) begin
            unique case (term_phase)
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

  `BSU_ASSERT(a_early1_after_early0,
              (stage_valid_q[ST_TERM] && term_phase == PHASE_EARLY1) |-> (psum_state == 2'd1),
              clk_i, rst_ni)
  `BSU_ASSERT(a_final_after_early1,
              (stage_valid_q[ST_TERM] && term_phase == PHASE_FINAL) |-> (psum_state == 2'd2),
              clk_i, rst_ni)
  `BSU_ASSERT(a_item_final_only, out_valid |-> phase_scores(out_tag.phase), clk_i, rst_ni)
  `BSU_ASSERT(a_item_needs_stage, (item_d.rec_valid || item_d.pixel_end) |-> out_valid, clk_i,
              rst_ni)
  `BSU_ASSERT(a_pixel_count_max, out_valid |-> (pixel_count <= ECHO_CNT_W'(ECHOES)), clk_i, rst_ni)
  `BSU_ASSERT(a_pixel_one_head, (out_valid && pixel_open_q) |-> (out_tag.head == pixel_head_q),
              clk_i, rst_ni)
  `BSU_ASSERT(a_item_in_epoch, out_valid |-> (epoch_pipe_q[ST_MARGIN] == out_epoch), clk_i, rst_ni)
  `BSU_ASSERT(a_token_after_pixel,
              token_out_valid |-> !(pixel_open_q && pixel_head_q == token_out.head), clk_i, rst_ni)
  `BSU_ASSERT(a_token_apart_from_item,
              (token_out_valid && out_valid) |-> (token_out.head != out_tag.head), clk_i, rst_ni)
  `BSU_ASSERT(a_token_not_with_issue,
              (eof_valid_i && issue_i.valid) |-> (eof_i.head != issue_i.head), clk_i, rst_ni)

endmodule
