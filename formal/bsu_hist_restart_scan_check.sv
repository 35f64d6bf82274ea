// Histogram scan: no item is presented in the cycle after a group's last item is taken

module bsu_hist_restart_scan_check
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP  = 16,
    parameter int unsigned BINS   = 512,
    parameter int unsigned ECHOES = 3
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

  logic                      scan_ready;
  logic                      item_valid;
  item_t                     item;
  desc_t                     group_desc;
  logic  [FRAME_COUNT_W-1:0] group_merged;
  logic  [      EVICT_W-1:0] group_evicted;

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

  // The word stream, the echo stage's ready and the lanes' outputs (cut in the
  // .sby file) are left free, so the goal holds for any neighbors.
  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Group end handed over in the cycle before
  // bsu_hist_restart_echo_check assumes this same goal at the echo stage's
  // item port, which the scan drives directly in bsu_hist_top.
  logic last_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_taken_q <= 1'b0;
    end else begin
      last_taken_q <= item_valid && item_ready_i && item.group_last;
    end
  end

  always_comb begin
    if (rst_ni && last_taken_q) a_idle_after_group : assert (!item_valid);
  end

  // Reachability
  // A discard group's item can follow three cycles after a group end.
  logic [2:0] since_last_q;
  logic       kept_last;

  assign kept_last = item_valid && item_ready_i && item.group_last && !group_desc.discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_last_q <= '0;
    end else begin
      since_last_q <= {since_last_q[1:0], item_valid && item_ready_i && item.group_last};
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (kept_last);
      cover (since_last_q[2] && item_valid);
    end
  end

endmodule
