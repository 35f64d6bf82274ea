// Echo stage: the statistics counters restart on a zero increment

module bsu_hist_restart_echo_check
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP     = 16,
    parameter int unsigned BINS      = 512,
    parameter int unsigned ECHOES    = 3,
    // Assumption on the item port, cleared only to see the goal fail
    parameter bit          SCAN_RULE = 1'b1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      item_valid_i,
    input item_t                     item_i,
    input desc_t                     group_desc_i,
    input logic  [FRAME_COUNT_W-1:0] group_merged_i,
    input logic  [      EVICT_W-1:0] group_evicted_i,
    input logic                      m_axis_tready_i
);

  localparam int unsigned COUNTERS = 5;

  logic                             item_ready;
  logic                             m_axis_tvalid;
  out_beat_t                        m_axis_tdata;
  out_user_t                        m_axis_tuser;
  logic                             publish;
  logic         [FRAME_COUNT_W-1:0] frames;
  frame_stats_t                     stats;

  bsu_hist_echo #(
      .GROUP (GROUP),
      .BINS  (BINS),
      .ECHOES(ECHOES)
  ) u_echo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .item_valid_i   (item_valid_i),
      .item_ready_o   (item_ready),
      .item_i         (item_i),
      .group_desc_i   (group_desc_i),
      .group_merged_i (group_merged_i),
      .group_evicted_i(group_evicted_i),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tuser_o (m_axis_tuser),
      .publish_o      (publish),
      .frames_o       (frames),
      .stats_o        (stats)
  );

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Scan side
  // Items, descriptors and the output's ready are free but for one rule, which
  // is a_idle_after_group of bsu_hist_restart_scan_check, written over the same
  // port signals. The scan drives this port directly in bsu_hist_top.
  logic last_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_taken_q <= 1'b0;
    end else begin
      last_taken_q <= item_valid_i && item_ready && item_i.group_last;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (SCAN_RULE && rst_ni && last_taken_q) assume (!item_valid_i);
  end

  // Restart increments
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter_check
    always_comb begin
      if (rst_ni && u_echo.close_q) a_restart_empty : assert (u_echo.increment_q[c] == '0);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (u_echo.close_q && !u_echo.closing_info_q.merged &&
             u_echo.g_counter[0].low_q != '0 && u_echo.g_counter[2].low_q != '0);
      cover (u_echo.close_q && u_echo.keep);
    end
  end

endmodule
