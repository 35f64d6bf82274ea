// Histogram lane: rules of its step stream and the bound on its evictions per group

module bsu_hist_evict_watch
  import bsu_hist_pkg::*;
#(
    parameter int unsigned BINS   = 512,
    parameter int unsigned ECHOES = 3
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               step_valid_i,
    input  logic               step_first_i,
    input  logic               step_last_i,
    input  cfg_t               cfg_i,
    input  logic               evict_i,
    output logic               active_o,
    output logic [POS_W:0]     steps_o,
    output logic [EVICT_W-1:0] evictions_o,
    output logic               stream_legal_o,
    output logic               evictions_bounded_o
);

  // A new stream waits this many cycles after the last step of the one before, which covers
  // the lane's five pipeline stages and its eviction pulse.
  localparam int unsigned GAP = 6;
  localparam int unsigned EVICTION_LIMIT = BINS / 2 - 1;

  logic                in_stream_q;
  logic [   POS_W:0]   steps_q;
  logic [WINDOW_W-1:0] window_q;
  logic [       2:0]   since_last_q;
  logic [ EVICT_W-1:0] evictions_q;
  logic [   POS_W:0]   steps_next;
  logic [WINDOW_W-1:0] window_next;

  assign steps_next  = step_first_i ? (POS_W + 1)'(1) : steps_q + (POS_W + 1)'(1);
  assign window_next = step_first_i ? cfg_i.window : window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_stream_q  <= 1'b0;
      steps_q      <= '0;
      window_q     <= '0;
      since_last_q <= 3'(GAP);
      evictions_q  <= '0;
    end else begin
      if (step_valid_i) begin
        in_stream_q <= !step_last_i;
        steps_q     <= steps_next;
        window_q    <= window_next;
      end
      if (step_valid_i && step_last_i) begin
        since_last_q <= 3'd1;
      end else if (since_last_q != 3'(GAP)) begin
        since_last_q <= since_last_q + 3'd1;
      end
      if (step_valid_i && step_first_i) begin
        evictions_q <= EVICT_W'(evict_i);
      end else begin
        evictions_q <= evictions_q + EVICT_W'(evict_i);
      end
    end
  end

  // Stream rules
  // A stream is BINS words and WINDOW + 1 flush steps without gaps, the window taken from the
  // first step. The echo limit decides at every candidate whether the list is full, so it
  // must be in its register range from the first step until the pipeline is empty.
  assign active_o = step_valid_i || in_stream_q || (since_last_q != 3'(GAP));

  always_comb begin
    stream_legal_o = 1'b1;
    if (step_valid_i && !in_stream_q && !step_first_i) stream_legal_o = 1'b0;
    if (in_stream_q && !(step_valid_i && !step_first_i)) stream_legal_o = 1'b0;
    if (step_valid_i && (step_last_i != (32'(steps_next) == BINS + 32'(window_next) + 1))) begin
      stream_legal_o = 1'b0;
    end
    if (step_valid_i && step_first_i && since_last_q != 3'(GAP)) stream_legal_o = 1'b0;
    if (active_o && !((cfg_i.echo_limit >= ECHO_LIMIT_W'(1))
                      && (cfg_i.echo_limit <= ECHO_LIMIT_W'(ECHOES)))) begin
      stream_legal_o = 1'b0;
    end
  end

  // Lane guarantee
  // The lane proof assumes the stream rules and proves this bound, and the scan proof does the
  // reverse for every lane, so both take the two rules from here.
  assign evictions_bounded_o = (32'(evictions_q) <= EVICTION_LIMIT);

  assign steps_o     = steps_q;
  assign evictions_o = evictions_q;

endmodule
