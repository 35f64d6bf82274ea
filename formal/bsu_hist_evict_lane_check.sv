// Histogram lane: at most BINS / 2 - 1 evictions per group

module bsu_hist_evict_lane_check
  import bsu_hist_pkg::*;
#(
    parameter int unsigned BINS    = 512,
    parameter int unsigned ECHOES  = 3,
    parameter bit          HELPERS = 1'b1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input cfg_t                cfg_i,
    input logic [ SHOTS_W-1:0] shots_i,
    input logic                step_valid_i,
    input logic                step_first_i,
    input logic                step_last_i,
    input logic [HCOUNT_W-1:0] step_count_i,
    input logic                pop_i
);

  localparam int unsigned COUNT_W = $clog2(ECHOES + 1);

  logic                  done;
  logic                  evict;
  logic [   LOG_W-1:0]   ambient;
  logic [ COUNT_W-1:0]   count;
  cand_t                 head;

  bsu_hist_lane #(
      .BINS  (BINS),
      .ECHOES(ECHOES)
  ) u_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .shots_i     (shots_i),
      .step_valid_i(step_valid_i),
      .step_first_i(step_first_i),
      .step_last_i (step_last_i),
      .step_count_i(step_count_i),
      .pop_i       (pop_i),
      .done_o      (done),
      .evict_o     (evict),
      .ambient_o   (ambient),
      .count_o     (count),
      .head_o      (head)
  );

  logic               active;
  logic [  POS_W:0]   steps;
  logic [EVICT_W-1:0] evictions;
  logic               stream_legal;
  logic               evictions_bounded;

  bsu_hist_evict_watch #(
      .BINS  (BINS),
      .ECHOES(ECHOES)
  ) u_watch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .step_valid_i       (step_valid_i),
      .step_first_i       (step_first_i),
      .step_last_i        (step_last_i),
      .cfg_i              (cfg_i),
      .evict_i            (evict),
      .active_o           (active),
      .steps_o            (steps),
      .evictions_o        (evictions),
      .stream_legal_o     (stream_legal),
      .evictions_bounded_o(evictions_bounded)
  );

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) assume (stream_legal);
  end

  // Windows and candidates of the group
  // windows_q counts the windows through the run stage, so the window in that stage is bin
  // windows_q. closes_q counts the runs closed there.
  logic [POS_W:0] windows_q;
  logic [POS_W:0] closes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      windows_q <= '0;
      closes_q  <= '0;
    end else if (step_valid_i && step_first_i) begin
      windows_q <= '0;
      closes_q  <= '0;
    end else begin
      windows_q <= windows_q + (POS_W + 1)'(u_lane.valid4_q);
      closes_q  <= closes_q + (POS_W + 1)'(u_lane.close_run);
    end
  end

  // Goal
  // A run closes on a failing window right after a passing one, and only windows of bins 1 to
  // BINS - 1 can pass, so the BINS + 1 windows of a group close at most BINS / 2 runs. The first
  // of them finds the list empty and is kept, which leaves BINS / 2 - 1 evictions.
  always_comb begin
    if (rst_ni) begin
      a_evictions_bounded : assert (evictions_bounded);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (32'(evictions) == BINS / 2 - 1);
      cover (step_valid_i && step_first_i && 32'(evictions) == BINS / 2 - 1);
    end
  end

  // Induction helpers
  // The watch counts steps, the lane its bin index in each stage. Once the stream has ended,
  // stage k is empty from k + 1 cycles after the last step on.
  logic [POS_W:0] window;
  logic [POS_W:0] index1;
  logic [POS_W:0] index2;
  logic [POS_W:0] bin3;
  logic [2:0]     since_last;
  logic           in_stream;

  assign window     = (POS_W + 1)'(u_watch.window_q);
  assign index1     = (POS_W + 1)'(u_lane.index1_q);
  assign index2     = (POS_W + 1)'(u_lane.index2_q);
  assign bin3       = (POS_W + 1)'(u_lane.bin3_q);
  assign since_last = u_watch.since_last_q;
  assign in_stream  = u_watch.in_stream_q;

  always_comb begin
    if (rst_ni && HELPERS) begin
      h_since_last : assert (since_last != 3'd0 && since_last <= 3'd6);
      if (in_stream) begin
        h_steps_in_stream : assert (steps != '0 && 32'(steps) < BINS + 32'(window) + 1);
      end else begin
        h_steps_at_end : assert (steps == '0 || 32'(steps) == BINS + 32'(window) + 1);
      end
      if (steps != '0) begin
        h_window : assert (u_lane.window_q == u_watch.window_q);
        h_index1 : assert (index1 == steps - (POS_W + 1)'(1));
      end else begin
        h_idle_valid : assert (!u_lane.valid1_q && !u_lane.valid2_q && !u_lane.valid3_q
                               && !u_lane.valid4_q);
      end
      if (u_lane.valid2_q) h_index2 : assert (index2 == index1 - (POS_W + 1)'(u_lane.valid1_q));
      if (u_lane.valid3_q) begin
        h_bin3 : assert (bin3 == windows_q + (POS_W + 1)'(u_lane.valid4_q));
        h_bin3_from_index : assert (bin3 + window == index2 - (POS_W + 1)'(u_lane.valid2_q));
      end
      if (u_lane.valid1_q) h_stage1 : assert (in_stream || since_last == 3'd1);
      if (u_lane.valid2_q) h_stage2 : assert (in_stream || since_last == 3'd1 || since_last == 3'd2);
      if (u_lane.valid3_q) h_stage3 : assert (in_stream || since_last <= 3'd3);
      if (u_lane.valid4_q) h_stage4 : assert (in_stream || since_last <= 3'd4);
      if (u_lane.evict_q) h_evict_pulse : assert (in_stream || since_last <= 3'd5);
      h_windows_total : assert (32'(windows_q) + 32'(window) + 32'(u_lane.valid4_q)
                                + 32'(u_lane.valid3_q)
                                + 32'(u_lane.valid2_q && index2 >= window)
                                + 32'(u_lane.valid1_q && index1 >= window)
                                == ((32'(steps) >= 32'(window)) ? 32'(steps) : 32'(window)));
      if (u_lane.valid3_q) h_valid3_late : assert (index2 >= window + (POS_W + 1)'(u_lane.valid2_q));
      if (u_lane.eligible4_q) begin
        h_eligible_valid : assert (u_lane.valid4_q);
        h_eligible_bin : assert (windows_q != '0 && 32'(windows_q) <= BINS - 1);
      end
      h_run_count : assert (2 * 32'(closes_q) + 32'(u_lane.in_run_q) + 32'(windows_q != '0)
                            <= 32'(windows_q));
      if (u_lane.in_run_q) h_run_open : assert (32'(windows_q) <= BINS);
      if (closes_q == '0) h_list_empty : assert (u_lane.count_q == '0);
      h_kept_first : assert (32'(evictions) + 32'(u_lane.evict_q) + 32'(closes_q != '0)
                             <= 32'(closes_q));
    end
  end

endmodule
