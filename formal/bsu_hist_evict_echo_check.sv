// Histogram echo stage: the upper increment half of every frame counter stays zero

module bsu_hist_evict_echo_check
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP  = 16,
    parameter int unsigned BINS   = 512,
    parameter int unsigned ECHOES = 3
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     item_valid_i,
    input item_t                    item_i,
    input desc_t                    group_desc_i,
    input logic [FRAME_COUNT_W-1:0] group_merged_i,
    input logic [      EVICT_W-1:0] group_evicted_i,
    input logic                     m_axis_tready_i
);

  localparam int unsigned SPLIT_W = STAT_W / 2;

  logic                     item_ready;
  logic                     m_axis_tvalid;
  out_beat_t                m_axis_tdata;
  out_user_t                m_axis_tuser;
  logic                     publish;
  logic [FRAME_COUNT_W-1:0] frames;
  frame_stats_t             stats;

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

  // The scan's count, as its own proof bounds it
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) assume (32'(group_evicted_i) < (32'(1) << SPLIT_W));
  end

  for (genvar c = 0; c < 5; c++) begin : g_counter
    always_comb begin
      if (rst_ni) begin
        a_increment_upper : assert (u_echo.increment_q[c][EVICT_W-1:SPLIT_W] == '0);
        a_upper_zero : assert (u_echo.g_counter[c].upper_q == '0);
      end
    end
  end

endmodule
