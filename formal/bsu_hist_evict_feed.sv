// Histogram scan: rules of its word stream and of a kept group's echo limit

module bsu_hist_evict_feed
  import bsu_hist_pkg::*;
#(
    parameter int unsigned BINS   = 512,
    parameter int unsigned ECHOES = 3
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     scan_ready_i,
    input  logic                     word_valid_i,
    input  logic                     word_first_i,
    input  logic                     word_last_i,
    input  desc_t                    word_desc_i,
    input  logic [FRAME_COUNT_W-1:0] word_merged_i,
    input  logic                     take_stream_i,
    output logic                     words_legal_o,
    output logic                     limit_legal_o
);

  localparam int unsigned ADDR_W = $clog2(BINS);

  logic [ADDR_W:0] stream_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_bin_q <= '0;
    end else if (word_valid_i) begin
      stream_bin_q <= word_last_i ? '0 : stream_bin_q + 1'b1;
    end
  end

  // Word rules
  // A kept stream is BINS words without gaps, a discard group one word with both markers,
  // and a first word comes only while the scan is ready.
  always_comb begin
    words_legal_o = 1'b1;
    if (stream_bin_q != '0 && !word_valid_i) words_legal_o = 1'b0;
    if (word_valid_i) begin
      if (word_first_i != (stream_bin_q == '0)) words_legal_o = 1'b0;
      if (word_last_i != ((stream_bin_q == '0 && word_desc_i.discard) ||
                          32'(stream_bin_q) == BINS - 1)) begin
        words_legal_o = 1'b0;
      end
      if (word_first_i && !scan_ready_i) words_legal_o = 1'b0;
      if (!word_desc_i.discard && word_merged_i != '0) words_legal_o = 1'b0;
    end
  end

  // Echo limit of a kept group in its register range
  assign limit_legal_o = !take_stream_i
                         || ((word_desc_i.cfg.echo_limit >= ECHO_LIMIT_W'(1))
                             && (word_desc_i.cfg.echo_limit <= ECHO_LIMIT_W'(ECHOES)));

endmodule
