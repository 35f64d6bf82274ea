// Histogram scan: the group's descriptor and the shape of its item hand-over

module bsu_hist_scan_check
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP  = 2,
    parameter int unsigned BINS   = 8,
    parameter int unsigned ECHOES = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            word_valid_i,
    input logic                            word_first_i,
    input logic                            word_last_i,
    input logic  [GROUP-1:0][HCOUNT_W-1:0] word_i,
    input desc_t                           word_desc_i,
    input logic  [       FRAME_COUNT_W-1:0] word_merged_i,
    input logic                            item_ready_i
);

  localparam int unsigned ADDR_W = $clog2(BINS);
  localparam int unsigned PIXEL_W = $clog2(GROUP + 1);

  logic                scan_ready;
  logic                item_valid;
  item_t               item;
  desc_t               group_desc;
  logic  [FRAME_COUNT_W-1:0] group_merged;
  logic  [EVICT_W-1:0] group_evicted;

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

  // Word streams as the accumulator sends them, a discard group as one word
  logic [ADDR_W:0] stream_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_bin_q <= '0;
    end else if (word_valid_i) begin
      stream_bin_q <= word_last_i ? '0 : stream_bin_q + 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (stream_bin_q != '0) assume (word_valid_i);
    if (word_valid_i) begin
      assume (word_first_i == (stream_bin_q == '0));
      assume (word_last_i == ((stream_bin_q == '0 && word_desc_i.discard) ||
                              32'(stream_bin_q) == BINS - 1));
    end
    if (word_valid_i && word_first_i) assume (scan_ready);
    if (word_valid_i && !word_desc_i.discard) assume (word_merged_i == '0);
  end

  // Group held by the scan, from its first word to its last item
  logic  taken_first;
  logic  item_taken;
  logic  busy_q;
  desc_t desc_q;
  logic [FRAME_COUNT_W-1:0] merged_q;

  assign taken_first = word_valid_i && word_first_i && scan_ready;
  assign item_taken  = item_valid && item_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (taken_first) begin
      busy_q <= 1'b1;
    end else if (item_taken && item.group_last) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (taken_first) begin
      desc_q   <= word_desc_i;
      merged_q <= word_merged_i;
    end
  end

  // Items of the group
  logic                waiting_q;
  item_t               waiting_item_q;
  logic  [PIXEL_W-1:0] pixels_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      pixels_q  <= '0;
    end else begin
      waiting_q <= item_valid && !item_ready_i;
      if (item_taken) begin
        pixels_q <= item.group_last ? '0 : pixels_q + PIXEL_W'(item.pixel_end);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    waiting_item_q <= item;
  end

  // Checks
  always_comb begin
    if (rst_ni) begin
      a_ready_when_idle : assert (!scan_ready || !busy_q);
      if (busy_q) begin
        a_desc_held : assert (group_desc == desc_q);
        a_merged_held : assert (group_merged == merged_q);
      end
      if (item_valid) begin
        a_item_in_group : assert (busy_q);
        a_group_last :
        assert (item.group_last == (item.pixel_end && (desc_q.discard || 32'(pixels_q) == GROUP - 1)));
        if (desc_q.discard) a_discard_one_item : assert (item.group_last && !item.valid);
        if (!item.valid) a_empty_ends_pixel : assert (item.pixel_end);
      end
      if (waiting_q) a_item_held : assert (item_valid && item == waiting_item_q);
    end
  end

  // Reachability
  logic handed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) handed_q <= 1'b0;
    else if (item_taken && item.group_last) handed_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      cover (item_taken && item.group_last && pixels_q == PIXEL_W'(GROUP - 1) && !desc_q.discard);
      cover (taken_first && handed_q);
      cover (item_taken && item.group_last && desc_q.discard && handed_q);
    end
  end

endmodule
