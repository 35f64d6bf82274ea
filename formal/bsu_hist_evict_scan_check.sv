// Histogram scan: a group's eviction count stays below 2^(STAT_W / 2)

module bsu_hist_evict_scan_check
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP   = 16,
    parameter int unsigned BINS    = 512,
    parameter int unsigned ECHOES  = 3,
    parameter bit          HELPERS = 1'b1
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    word_valid_i,
    input logic                                    word_first_i,
    input logic                                    word_last_i,
    input logic  [        GROUP-1:0][HCOUNT_W-1:0] word_i,
    input desc_t                                   word_desc_i,
    input logic  [FRAME_COUNT_W-1:0]               word_merged_i,
    input logic                                    item_ready_i
);

  localparam int unsigned ADDR_W = $clog2(BINS);
  localparam int unsigned SELECT_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned LANE_LIMIT = BINS / 2 - 1;
  localparam int unsigned EVICTION_LIMIT = GROUP * LANE_LIMIT;
  // The echo stage adds a count's bits from STAT_W / 2 up in a later cycle than the rest.
  localparam int unsigned SPLIT_W = STAT_W / 2;

  logic                     scan_ready;
  logic                     item_valid;
  item_t                    item;
  desc_t                    group_desc;
  logic [FRAME_COUNT_W-1:0] group_merged;
  logic [      EVICT_W-1:0] group_evicted;

  bsu_hist_scan #(
      .GROUP (GROUP),
      .BINS  (BINS),
      .ECHOES(ECHOES)
  ) u_scan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .scan_ready_o   (scan_ready),
      .word_valid_i   (word_valid_i),
      .word_first_i   (word_first_i),
      .word_last_i    (word_last_i),
      .word_i         (word_i),
      .word_desc_i    (word_desc_i),
      .word_merged_i  (word_merged_i),
      .item_valid_o   (item_valid),
      .item_ready_i   (item_ready_i),
      .item_o         (item),
      .group_desc_o   (group_desc),
      .group_merged_o (group_merged),
      .group_evicted_o(group_evicted)
  );

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Word streams and echo limits as the engine delivers them
  // The same rules are asserted on every head of the engine in bsu_hist_evict_top_check.
  logic            take_stream;
  logic            words_legal;
  logic            limit_in_range;
  logic [ADDR_W:0] stream_bin;

  assign take_stream = u_scan.take_stream;

  bsu_hist_evict_feed #(
      .BINS  (BINS),
      .ECHOES(ECHOES)
  ) u_feed (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .scan_ready_i (scan_ready),
      .word_valid_i (word_valid_i),
      .word_first_i (word_first_i),
      .word_last_i  (word_last_i),
      .word_desc_i  (word_desc_i),
      .word_merged_i(word_merged_i),
      .take_stream_i(take_stream),
      .words_legal_o(words_legal),
      .limit_legal_o(limit_in_range)
  );

  always_comb begin
    if (rst_ni) begin
      assume (words_legal);
      assume (limit_in_range);
    end
  end

  assign stream_bin = u_feed.stream_bin_q;

  // Lanes
  // The lanes are cut, so their evictions are free apart from the bound that the lane proof
  // gives for every step stream the watch calls legal. Every lane sees the same steps, so
  // the watches differ only in the evictions they count.
  logic [GROUP-1:0]              active;
  logic [GROUP-1:0][POS_W:0]     steps;
  logic [GROUP-1:0][EVICT_W-1:0] evictions;
  logic [GROUP-1:0]              stream_legal;
  logic [GROUP-1:0]              evictions_bounded;

  for (genvar l = 0; l < GROUP; l++) begin : g_watch
    bsu_hist_evict_watch #(
        .BINS  (BINS),
        .ECHOES(ECHOES)
    ) u_watch (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .step_valid_i       (u_scan.step_valid_q),
        .step_first_i       (u_scan.step_first_q),
        .step_last_i        (u_scan.step_last_q),
        .cfg_i              (u_scan.desc_q.cfg),
        .evict_i            (u_scan.lane_evict[l]),
        .active_o           (active[l]),
        .steps_o            (steps[l]),
        .evictions_o        (evictions[l]),
        .stream_legal_o     (stream_legal[l]),
        .evictions_bounded_o(evictions_bounded[l])
    );
  end

  always_comb begin
    if (rst_ni) assume (&evictions_bounded);
  end

  // Goals
  always_comb begin
    if (rst_ni) begin
      a_stream_legal : assert (stream_legal[0]);
      a_evicted_bound : assert (32'(group_evicted) <= EVICTION_LIMIT);
      a_evicted_split : assert (32'(group_evicted) < (32'(1) << SPLIT_W));
    end
  end

  // Evictions of the group, lane by lane
  // The scan adds the lanes' pulses in one sum per cycle. We keep each lane's share since the
  // group was taken, and running totals over lanes 0 to l that grow by the same partial sums
  // as the scan's, so that every helper relates only neighbouring terms. One helper against
  // the sum over all lanes took five minutes at GROUP 32, because the solver has to reorder
  // the whole sum, and these take seconds.
  localparam int unsigned POPCOUNT_W = $clog2(GROUP + 1);

  logic [GROUP-1:0][   EVICT_W-1:0] part_q;
  logic [GROUP-1:0][   EVICT_W-1:0] prefix_q;
  logic [GROUP-1:0][POPCOUNT_W-1:0] pulses_upto;

  always_comb begin
    logic [POPCOUNT_W-1:0] pulses;
    pulses = '0;
    for (int l = 0; l < GROUP; l++) begin
      pulses = pulses + POPCOUNT_W'(u_scan.lane_evict[l]);
      pulses_upto[l] = pulses;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q   <= '0;
      prefix_q <= '0;
    end else if (u_scan.take_first) begin
      part_q   <= '0;
      prefix_q <= '0;
    end else begin
      for (int l = 0; l < GROUP; l++) begin
        part_q[l]   <= part_q[l] + EVICT_W'(u_scan.lane_evict[l]);
        prefix_q[l] <= prefix_q[l] + EVICT_W'(pulses_upto[l]);
      end
    end
  end

  for (genvar l = 0; l < GROUP; l++) begin : g_part
    always_comb begin
      if (rst_ni && HELPERS) begin
        h_part : assert (part_q[l] <= evictions[l]);
        h_prefix_bound : assert (32'(prefix_q[l]) <= (l + 1) * LANE_LIMIT);
        if (l == 0) begin
          h_prefix_first : assert (prefix_q[l] == part_q[l]);
        end else begin
          h_prefix : assert (prefix_q[l] == prefix_q[l-1] + part_q[l]);
        end
      end
    end
  end

  // Induction helpers
  // The watch of lane 0 follows the scan's state: its steps lag the words by one cycle, and
  // from the last step on it counts up to the gap while the items leave.
  typedef enum logic [2:0] {
    IDLE,
    STREAM,
    FLUSH,
    DRAIN,
    SEND,
    FINISH
  } state_e;

  state_e                state;
  logic                  step_valid;
  logic                  step_first;
  logic                  step_last;
  logic                  discard;
  logic [WINDOW_W-1:0]   window;
  logic [         31:0]  flush_left;
  logic [         31:0]  steps0;
  logic                  in_stream;
  logic [          2:0]  since_last;
  logic [SELECT_W-1:0]   lane_select;
  logic                  limit_legal;

  assign state       = state_e'(u_scan.state_q);
  assign step_valid  = u_scan.step_valid_q;
  assign step_first  = u_scan.step_first_q;
  assign step_last   = u_scan.step_last_q;
  assign discard     = u_scan.desc_q.discard;
  assign window      = u_scan.desc_q.cfg.window;
  assign flush_left  = 32'(u_scan.flush_left_q);
  assign steps0      = 32'(steps[0]);
  assign in_stream   = g_watch[0].u_watch.in_stream_q;
  assign since_last  = g_watch[0].u_watch.since_last_q;
  assign lane_select = u_scan.lane_select_q;
  assign limit_legal = (u_scan.desc_q.cfg.echo_limit >= ECHO_LIMIT_W'(1))
                       && (u_scan.desc_q.cfg.echo_limit <= ECHO_LIMIT_W'(ECHOES));

  always_comb begin
    if (rst_ni && HELPERS) begin
      h_state : assert (u_scan.state_q <= 3'(FINISH));
      h_evicted_total : assert (group_evicted == prefix_q[GROUP-1]);
      h_since_last : assert (since_last != 3'd0 && since_last <= 3'd6);
      if (in_stream) h_stream_gap : assert (since_last == 3'd6);
      if (state != STREAM) h_stream_bin : assert (stream_bin == '0);
      if (state != SEND) h_select_idle : assert (lane_select == '0);
      if (state == STREAM || state == FLUSH || state == DRAIN) begin
        h_kept : assert (!discard && limit_legal);
      end
      if (state == IDLE || state == SEND || state == FINISH) begin
        h_no_step : assert (!step_valid && !in_stream);
        h_steps_done : assert (steps0 == 0 || steps0 == BINS + 32'(g_watch[0].u_watch.window_q) + 1);
      end
      if (state == IDLE || state == FINISH || (state == SEND && discard)) begin
        h_gap : assert (since_last == 3'd6);
      end
      if (state == SEND && !discard) begin
        h_send_gap : assert (since_last == 3'd6 || 32'(since_last) >= 32'(lane_select) + 1);
        h_send_legal : assert (limit_legal);
      end
      if (state == STREAM) begin
        h_stream_step : assert (step_valid && !step_last && stream_bin != '0
                                && 32'(stream_bin) <= BINS - 1);
        h_stream_first : assert (step_first == (stream_bin == 1));
        if (stream_bin == 1) begin
          h_stream_opens : assert (!in_stream && since_last == 3'd6 && group_evicted == '0
                                   && part_q == '0);
        end else begin
          h_stream_steps : assert (in_stream && steps0 == 32'(stream_bin) - 1
                                   && g_watch[0].u_watch.window_q == window);
        end
      end
      if (state == FLUSH) begin
        h_flush_step : assert (step_valid && !step_first && !step_last && in_stream);
        h_flush_left : assert (flush_left >= 1 && flush_left <= 32'(window) + 1);
        h_flush_steps : assert (steps0 == BINS + 32'(window) - flush_left
                                && g_watch[0].u_watch.window_q == window);
      end
      if (state == DRAIN) begin
        h_drain_window : assert (g_watch[0].u_watch.window_q == window);
        if (step_valid) begin
          h_drain_last : assert (step_last && !step_first && in_stream && since_last == 3'd6
                                 && steps0 == BINS + 32'(window));
        end else begin
          h_drain_done : assert (!in_stream && steps0 == BINS + 32'(window) + 1);
        end
      end
    end
  end

  for (genvar l = 1; l < GROUP; l++) begin : g_same
    always_comb begin
      if (rst_ni && HELPERS) begin
        h_watch_same : assert (steps[l] == steps[0] && active[l] == active[0]
                               && g_watch[l].u_watch.in_stream_q == in_stream
                               && g_watch[l].u_watch.window_q == g_watch[0].u_watch.window_q
                               && g_watch[l].u_watch.since_last_q == since_last);
      end
    end
  end

  // Reachability
  logic handed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) handed_q <= 1'b0;
    else if (item_valid && item_ready_i && item.group_last && !discard) handed_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      cover (item_valid && item_ready_i && item.group_last && !discard
             && 32'(group_evicted) == EVICTION_LIMIT);
      cover (take_stream && handed_q);
    end
  end

endmodule
