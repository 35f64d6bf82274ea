// Echo search of one pixel, one histogram bin a cycle.
// We follow the survival count down the bins, look up its log and keep the last eight logs in a
// delay line, so that every window sum, raw count and corrected rate is a subtraction of two taps.
// Passing windows form runs, a run of at least MIN_RUN windows gives a candidate, and the
// candidates compete for the echo list, which the scan reads out once the last bin is through.

`include "bsu_assert.svh"

module bsu_hist_lane
  import bsu_hist_pkg::*;
  import bsu_hist_log_pkg::LOG_TABLE;
#(
    parameter int unsigned BINS   = 512,
    parameter int unsigned ECHOES = 3
) (
    input logic clk_i,
    // The assertions also sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Group settings, stable from the first step to the end of the hand-over
    // The lane takes the whole configuration and leaves the geometry and output fields unused.
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t               cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [SHOTS_W-1:0] shots_i,

    // Bin stream, one step a cycle without gaps from first to last
    input logic                step_valid_i,
    input logic                step_first_i,
    input logic                step_last_i,
    input logic [HCOUNT_W-1:0] step_count_i,

    // Hand-over from the head of the list
    input logic pop_i,

    // Results
    output logic                         done_o,
    output logic                         evict_o,
    output logic  [           LOG_W-1:0] ambient_o,
    output logic  [$clog2(ECHOES+1)-1:0] count_o,
    output cand_t                        head_o
);

  localparam int unsigned DEPTH = MAX_WINDOW + 1;
  localparam int unsigned COUNT_W = $clog2(ECHOES + 1);
  localparam int unsigned ENTRY_W = (ECHOES > 1) ? $clog2(ECHOES) : 1;
  localparam int unsigned PRODUCT_W = LOG_W + 3;
  localparam logic [POS_W-1:0] LAST_BIN = POS_W'(BINS - 1);
  localparam logic [RUN_W-1:0] RUN_FULL = '1;
  localparam logic [WIDTH_CNT_W-1:0] WIDTH_FULL = '1;

  // Window and blind zone of the group
  // We keep our own copies, taken with the first bin, because the shared configuration would
  // otherwise drive every tap select and shifter of the group and miss the clock.
  logic [  WINDOW_W-1:0] window_q;
  logic [  MAX_WINDOW:1] window_hot_q;
  logic [AMB_LOG2_W-1:0] amb_log2_q;
  logic [     POS_W-1:0] blind_bins;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q     <= WINDOW_W'(1);
      window_hot_q <= '0;
      amb_log2_q   <= '0;
    end else if (step_valid_i && step_first_i) begin
      window_q   <= cfg_i.window;
      amb_log2_q <= cfg_i.amb_log2;
      for (int k = 1; k <= MAX_WINDOW; k++) begin
        window_hot_q[k] <= (cfg_i.window == WINDOW_W'(k));
      end
    end
  end

  assign blind_bins = POS_W'(1) << amb_log2_q;

  // Survival
  logic                valid1_q;
  logic                last1_q;
  logic [ SHOTS_W-1:0] survival1_q;
  logic [HCOUNT_W-1:0] count1_q;
  logic [   POS_W-1:0] index1_q;
  logic [ SHOTS_W-1:0] survival_next;

  assign survival_next = (survival1_q > count1_q) ? survival1_q - count1_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q    <= 1'b0;
      last1_q     <= 1'b0;
      survival1_q <= '0;
      count1_q    <= '0;
      index1_q    <= '0;
    end else begin
      valid1_q <= step_valid_i;
      last1_q  <= step_valid_i && step_last_i;
      if (step_valid_i) begin
        survival1_q <= step_first_i ? shots_i : survival_next;
        count1_q    <= step_count_i;
        index1_q    <= step_first_i ? '0 : index1_q + POS_W'(1);
      end
    end
  end

  // Log table and delay lines
  // Entry 0 holds the newest bin and entry k the bin k steps before it.
  logic               valid2_q;
  logic               last2_q;
  logic [  POS_W-1:0] index2_q;
  logic [  LOG_W-1:0] log_line_q     [DEPTH];
  logic [SHOTS_W-1:0] survival_line_q[DEPTH];
  logic               heavy_line_q   [DEPTH];
  logic [  LOG_W-1:0] log_first_q;
  logic [  LOG_W-1:0] log_value;

  assign log_value = LOG_TABLE[survival1_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
      last2_q  <= 1'b0;
      index2_q <= '0;
    end else begin
      valid2_q <= valid1_q;
      last2_q  <= last1_q;
      if (valid1_q) begin
        index2_q <= index1_q;
      end
    end
  end

  // The lines and the window stages below shift every cycle without an enable. A stream has
  // no gaps, so the taps of a valid window never reach back past the group's first bin.
  always_ff @(posedge clk_i) begin
    log_line_q[0]      <= log_value;
    survival_line_q[0] <= survival1_q;
    heavy_line_q[0]    <= (count1_q >= cfg_i.count_min);
    for (int k = 1; k < DEPTH; k++) begin
      log_line_q[k]      <= log_line_q[k-1];
      survival_line_q[k] <= survival_line_q[k-1];
      heavy_line_q[k]    <= heavy_line_q[k-1];
    end
    if (valid1_q && index1_q == '0) begin
      log_first_q <= log_value;
    end
  end

  // Taps at the window length
  // Window b ends at the newest bin, so its first bin sits WINDOW entries back.
  logic [  LOG_W-1:0] log_at_b;
  logic [  LOG_W-1:0] log_after_b;
  logic [SHOTS_W-1:0] survival_at_b;
  logic [SHOTS_W-1:0] survival_after_b;
  logic               heavy_at_b;

  always_comb begin
    log_at_b         = '0;
    log_after_b      = '0;
    survival_at_b    = '0;
    survival_after_b = '0;
    heavy_at_b       = 1'b0;
    for (int k = 1; k <= MAX_WINDOW; k++) begin
      log_at_b |= window_hot_q[k] ? log_line_q[k] : '0;
      log_after_b |= window_hot_q[k] ? log_line_q[k-1] : '0;
      survival_at_b |= window_hot_q[k] ? survival_line_q[k] : '0;
      survival_after_b |= window_hot_q[k] ? survival_line_q[k-1] : '0;
      heavy_at_b |= window_hot_q[k] && heavy_line_q[k];
    end
  end

  // Ambient and threshold
  // The difference, W x diff as a sum of shifted copies, and the shift with T_MIN take a register
  // each, so the threshold is ready three cycles after bin A enters the delay line. Window A
  // meets it one stage later than the other window tests, in time even at W = 1.
  logic [    LOG_W-1:0] ambient_diff_q;
  logic [PRODUCT_W-1:0] ambient_product;
  logic [PRODUCT_W-1:0] ambient_product_q;
  logic [    LOG_W-1:0] ambient_shifted;
  logic [    LOG_W-1:0] ambient_q;
  logic [    THR_W-1:0] threshold_q;

  always_comb begin
    ambient_product = '0;
    for (int k = 0; k < WINDOW_W; k++) begin
      if (window_q[k]) begin
        ambient_product = ambient_product + (PRODUCT_W'(ambient_diff_q) << k);
      end
    end
  end

  assign ambient_shifted = LOG_W'(ambient_product_q >> amb_log2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ambient_diff_q    <= '0;
      ambient_product_q <= '0;
      ambient_q         <= '0;
      threshold_q       <= '0;
    end else begin
      if (valid2_q && index2_q == blind_bins) begin
        ambient_diff_q <= log_first_q - log_line_q[0];
      end
      ambient_product_q <= ambient_product;
      ambient_q         <= ambient_shifted;
      threshold_q       <= THR_W'(cfg_i.t_min) + THR_W'(ambient_shifted);
    end
  end

  // Window terms
  logic               valid3_q;
  logic               last3_q;
  logic [  POS_W-1:0] bin3_q;
  logic [  LOG_W-1:0] sum3_q;
  logic [  LOG_W-1:0] rate3_q;
  logic [SHOTS_W-1:0] raw3_q;
  logic               live3_q;
  logic               survive3_q;
  logic               exhaust3_q;
  logic               heavy3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
      last3_q  <= 1'b0;
    end else begin
      valid3_q <= valid2_q && (index2_q >= POS_W'(window_q));
      last3_q  <= last2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    bin3_q     <= index2_q - POS_W'(window_q);
    sum3_q     <= log_at_b - log_line_q[0];
    rate3_q    <= log_at_b - log_after_b;
    raw3_q     <= survival_at_b - survival_line_q[0];
    live3_q    <= (survival_at_b != '0);
    survive3_q <= (survival_at_b >= cfg_i.survival_min);
    exhaust3_q <= (survival_after_b == '0);
    heavy3_q   <= heavy_at_b;
  end

  // Window tests
  logic             valid4_q;
  logic             last4_q;
  logic [BIN_W-1:0] bin4_q;
  logic [LOG_W-1:0] sum4_q;
  logic [LOG_W-1:0] rate4_q;
  logic             eligible4_q;
  logic             pass4;
  logic             wide4_q;
  logic             pileup4_q;
  logic             in_range;

  assign in_range = (bin3_q >= blind_bins) && (bin3_q <= LAST_BIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
      last4_q <= 1'b0;
      eligible4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
      last4_q <= last3_q;
      eligible4_q <= valid3_q && in_range && (raw3_q >= cfg_i.count_min) && survive3_q;
    end
  end

  assign pass4 = eligible4_q && (THR_W'(sum4_q) >= threshold_q);

  always_ff @(posedge clk_i) begin
    bin4_q    <= BIN_W'(bin3_q);
    sum4_q    <= sum3_q;
    rate4_q   <= rate3_q;
    wide4_q   <= live3_q && (rate3_q >= cfg_i.width_level);
    pileup4_q <= heavy3_q && ((rate3_q >= cfg_i.pileup_level) || exhaust3_q);
  end

  // Runs
  logic                    in_run_q;
  logic  [      RUN_W-1:0] run_length_q;
  logic                    right_pending_q;
  logic  [      LOG_W-1:0] previous_sum_q;
  logic  [      LOG_W-1:0] best_sum_q;
  logic  [      LOG_W-1:0] best_left_q;
  logic  [      LOG_W-1:0] best_right_q;
  logic  [      BIN_W-1:0] best_pos_q;
  logic  [      LOG_W-1:0] peak_rate_q;
  logic  [      BIN_W-1:0] peak_bin_q;
  logic  [WIDTH_CNT_W-1:0] width_q;
  logic                    pileup_q;
  logic                    last5_q;
  logic                    new_best;
  logic                    close_run;
  cand_t                   cand;

  assign new_best  = !in_run_q || (sum4_q > best_sum_q);
  assign close_run = valid4_q && !pass4 && in_run_q && (run_length_q >= cfg_i.min_run);

  // The window that ends a run is the right neighbour when the best window was the run's last
  always_comb begin
    cand.pos      = best_pos_q;
    cand.peak_bin = peak_bin_q;
    cand.y_max    = best_sum_q;
    cand.y_left   = best_left_q;
    cand.y_right  = right_pending_q ? sum4_q : best_right_q;
    cand.width    = width_q;
    cand.pileup   = pileup_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_run_q        <= 1'b0;
      run_length_q    <= '0;
      right_pending_q <= 1'b0;
      last5_q         <= 1'b0;
    end else begin
      last5_q <= last4_q;
      if (valid4_q) begin
        if (pass4) begin
          in_run_q <= 1'b1;
          run_length_q <= !in_run_q ? RUN_W'(1)
                        : (run_length_q == RUN_FULL) ? RUN_FULL : run_length_q + RUN_W'(1);
          right_pending_q <= new_best;
        end else begin
          in_run_q        <= 1'b0;
          right_pending_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      previous_sum_q <= sum4_q;
      if (right_pending_q) begin
        best_right_q <= sum4_q;
      end
      if (pass4) begin
        if (new_best) begin
          best_sum_q  <= sum4_q;
          best_pos_q  <= bin4_q;
          best_left_q <= previous_sum_q;
        end
        if (!in_run_q || (rate4_q > peak_rate_q)) begin
          peak_rate_q <= rate4_q;
          peak_bin_q  <= bin4_q;
        end
        if (!in_run_q) begin
          width_q  <= WIDTH_CNT_W'(wide4_q);
          pileup_q <= pileup4_q;
        end else begin
          if (wide4_q && width_q != WIDTH_FULL) begin
            width_q <= width_q + WIDTH_CNT_W'(1);
          end
          pileup_q <= pileup_q || pileup4_q;
        end
      end
    end
  end

  // Echo list
  // A full list drops its weakest entry, the nearest of equals surviving, and takes the candidate
  // at its end, because candidates arrive in range order. We search the weakest entry one cycle
  // ahead and register it, which is safe because runs close at least two cycles apart.
  logic  [COUNT_W-1:0] count_q;
  cand_t [ ECHOES-1:0] list_q;
  logic                evict_q;
  logic                full;
  logic  [ENTRY_W-1:0] weakest;
  logic  [  LOG_W-1:0] weakest_sum;
  logic  [ENTRY_W-1:0] weakest_q;
  logic  [  LOG_W-1:0] weakest_sum_q;
  logic                replace;

  assign full = (count_q >= COUNT_W'(cfg_i.echo_limit)) || (count_q == COUNT_W'(ECHOES));

  // Every pair is compared at once. An entry is the weakest when it is below every farther
  // entry and not above any nearer one.
  logic [ECHOES-1:0] occupied;
  logic [ECHOES-1:0] lowest;

  always_comb begin
    for (int i = 0; i < ECHOES; i++) begin
      occupied[i] = COUNT_W'(i) < count_q;
    end
    for (int i = 0; i < ECHOES; i++) begin
      lowest[i] = occupied[i];
      for (int j = 0; j < i; j++) begin
        lowest[i] &= !occupied[j] || (list_q[i].y_max <= list_q[j].y_max);
      end
      for (int j = i + 1; j < ECHOES; j++) begin
        lowest[i] &= !occupied[j] || (list_q[i].y_max < list_q[j].y_max);
      end
    end
  end

  always_comb begin
    weakest     = '0;
    weakest_sum = '0;
    for (int i = 0; i < ECHOES; i++) begin
      if (lowest[i]) begin
        weakest     = ENTRY_W'(i);
        weakest_sum = list_q[i].y_max;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    weakest_q     <= weakest;
    weakest_sum_q <= weakest_sum;
  end

  assign replace = cand.y_max > weakest_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      evict_q <= 1'b0;
    end else begin
      evict_q <= close_run && full;
      if (step_valid_i && step_first_i) begin
        count_q <= '0;
      end else if (close_run && !full) begin
        count_q <= count_q + COUNT_W'(1);
      end else if (pop_i && count_q != '0) begin
        count_q <= count_q - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_run) begin
      if (!full) begin
        for (int i = 0; i < ECHOES; i++) begin
          if (count_q == COUNT_W'(i)) begin
            list_q[i] <= cand;
          end
        end
      end else if (replace) begin
        for (int i = 0; i < ECHOES; i++) begin
          if (COUNT_W'(i) + COUNT_W'(1) == count_q) begin
            list_q[i] <= cand;
          end else if (ENTRY_W'(i) >= weakest_q && COUNT_W'(i) < count_q) begin
            list_q[i] <= list_q[(i+1)%ECHOES];
          end
        end
      end
    end else if (pop_i) begin
      for (int i = 0; i + 1 < ECHOES; i++) begin
        list_q[i] <= list_q[i+1];
      end
    end
  end

  assign done_o    = last5_q;
  assign evict_o   = evict_q;
  assign ambient_o = ambient_q;
  assign count_o   = count_q;
  assign head_o    = list_q[0];

  // Checks
  `BSU_ASSERT(a_steps_without_gaps, (step_valid_i && !step_last_i) |=> step_valid_i, clk_i, rst_ni)
  `BSU_ASSERT(
      a_window_in_range,
      step_valid_i |-> (cfg_i.window >= WINDOW_W'(1) && cfg_i.window <= WINDOW_W'(MAX_WINDOW)),
      clk_i, rst_ni)
  `BSU_ASSERT(a_candidates_apart, close_run |=> !close_run, clk_i, rst_ni)
  `BSU_ASSERT(a_weakest_current, close_run && full |-> weakest_q == weakest, clk_i, rst_ni)
  `BSU_ASSERT(a_weakest_unique, $onehot0(lowest) && ((count_q == '0) == (lowest == '0)), clk_i,
              rst_ni)
  if ((1 << COUNT_W) - 1 > ECHOES) begin : g_count_check
    `BSU_ASSERT(a_count_in_range, count_q <= COUNT_W'(ECHOES), clk_i, rst_ni)
  end
  `BSU_ASSERT(a_pop_outside_search, pop_i |-> !close_run && count_q != '0, clk_i, rst_ni)
  `BSU_ASSERT(a_no_run_at_first, (step_valid_i && step_first_i) |-> !in_run_q, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_done_known, {done_o, evict_o}, clk_i, rst_ni)
  `BSU_COVER(c_evict, evict_q, clk_i, rst_ni)
  `BSU_COVER(c_replace, close_run && full && replace, clk_i, rst_ni)

endmodule
