// Echo search of one group: every lane takes its pixel's count of the same bin each cycle.
// A word stream from the accumulator is followed by WINDOW + 1 zero bins of our own, which
// carry the survival counts far enough to evaluate the windows up to b = BINS. Once the lanes
// are through, their echo lists leave lane by lane as items, and only after the group's last
// item do we take the next stream. A discard group comes as one word and skips the lanes, so
// it leaves at once as a single empty item that ends the group, with the count of cut frames
// merged into it.

`include "bsu_assert.svh"

module bsu_hist_scan
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP  = 16,
    parameter int unsigned BINS   = 512,
    parameter int unsigned ECHOES = 3
) (
    input logic clk_i,
    // The assertions also sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Word stream
    output logic                                    scan_ready_o,
    input  logic                                    word_valid_i,
    input  logic                                    word_first_i,
    input  logic                                    word_last_i,
    input  logic  [        GROUP-1:0][HCOUNT_W-1:0] word_i,
    input  desc_t                                   word_desc_i,
    input  logic  [FRAME_COUNT_W-1:0]               word_merged_i,

    // Item stream
    output logic                      item_valid_o,
    input  logic                      item_ready_i,
    output item_t                     item_o,
    output desc_t                     group_desc_o,
    output logic  [FRAME_COUNT_W-1:0] group_merged_o,
    output logic  [      EVICT_W-1:0] group_evicted_o
);

  localparam int unsigned COUNT_W = $clog2(ECHOES + 1);
  localparam int unsigned SELECT_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned FLUSH_W = WINDOW_W + 1;
  localparam int unsigned POPCOUNT_W = $clog2(GROUP + 1);
  localparam logic [SELECT_W-1:0] LAST_LANE = SELECT_W'(GROUP - 1);

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_STREAM,
    SCAN_FLUSH,
    SCAN_DRAIN,
    SCAN_SEND,
    SCAN_FINISH
  } scan_state_e;

  scan_state_e state_q;
  desc_t desc_q;
  logic [FRAME_COUNT_W-1:0] merged_q;
  logic [FLUSH_W-1:0] flush_left_q;
  logic [EVICT_W-1:0] evicted_q;

  // Lane steps
  logic step_valid_q;
  logic step_first_q;
  logic step_last_q;
  logic [GROUP-1:0][HCOUNT_W-1:0] step_count_q;
  logic take_first;
  logic take_stream;

  assign take_first  = (state_q == SCAN_IDLE) && word_valid_i && word_first_i;
  assign take_stream = take_first && !word_desc_i.discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_first_q <= 1'b0;
      step_last_q  <= 1'b0;
      step_count_q <= '0;
    end else begin
      step_valid_q <= 1'b0;
      step_first_q <= 1'b0;
      step_last_q  <= 1'b0;
      if (take_stream || (state_q == SCAN_STREAM && word_valid_i)) begin
        step_valid_q <= 1'b1;
        step_first_q <= take_stream;
        step_count_q <= word_i;
      end else if (state_q == SCAN_FLUSH) begin
        step_valid_q <= 1'b1;
        step_last_q  <= (flush_left_q == FLUSH_W'(1));
        step_count_q <= '0;
      end
    end
  end

  // Group descriptor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q   <= '0;
      merged_q <= '0;
    end else if (take_first) begin
      desc_q   <= word_desc_i;
      merged_q <= word_merged_i;
    end
  end

  // Lanes
  logic  [GROUP-1:0]              lane_done;
  logic  [GROUP-1:0]              lane_evict;
  logic  [GROUP-1:0][  LOG_W-1:0] lane_ambient;
  logic  [GROUP-1:0][COUNT_W-1:0] lane_count;
  cand_t [GROUP-1:0]              lane_head;
  logic  [GROUP-1:0]              lane_pop;

  for (genvar l = 0; l < GROUP; l++) begin : g_lane
    bsu_hist_lane #(
        .BINS  (BINS),
        .ECHOES(ECHOES)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cfg_i       (desc_q.cfg),
        .shots_i     (desc_q.shots),
        .step_valid_i(step_valid_q),
        .step_first_i(step_first_q),
        .step_last_i (step_last_q),
        .step_count_i(step_count_q[l]),
        .pop_i       (lane_pop[l]),
        .done_o      (lane_done[l]),
        .evict_o     (lane_evict[l]),
        .ambient_o   (lane_ambient[l]),
        .count_o     (lane_count[l]),
        .head_o      (lane_head[l])
    );
  end

  // Evictions of the group
  logic [POPCOUNT_W-1:0] evict_count;

  always_comb begin
    evict_count = '0;
    for (int l = 0; l < GROUP; l++) begin
      evict_count = evict_count + POPCOUNT_W'(lane_evict[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evicted_q <= '0;
    end else if (take_first) begin
      evicted_q <= '0;
    end else begin
      evicted_q <= evicted_q + EVICT_W'(evict_count);
    end
  end

  // Next item
  // Every item pops the head of its lane's list, so we only select among the lanes.
  logic  [SELECT_W-1:0] lane_select_q;
  logic  [ COUNT_W-1:0] select_count;
  item_t                next_item;
  logic                 item_valid_q;
  item_t                item_q;
  logic                 load_item;
  logic                 item_taken;

  assign select_count = lane_count[lane_select_q];

  // A discard group ends with its first item, so that cut frames hold up the next frame's
  // scan for a few cycles each.
  always_comb begin
    next_item = '0;
    if (desc_q.discard) begin
      next_item.pixel_end  = 1'b1;
      next_item.group_last = 1'b1;
    end else begin
      next_item.ambient = lane_ambient[lane_select_q];
      next_item.valid = (select_count != '0);
      next_item.pixel_end = (select_count == '0) || (select_count == COUNT_W'(1));
      next_item.group_last = next_item.pixel_end && (lane_select_q == LAST_LANE);
      if (select_count != '0) begin
        next_item.cand = lane_head[lane_select_q];
      end
    end
  end

  always_comb begin
    lane_pop = '0;
    lane_pop[lane_select_q] = load_item && (select_count != '0) && !desc_q.discard;
  end

  assign item_taken = item_valid_q && item_ready_i;
  assign load_item  = (state_q == SCAN_SEND) && (!item_valid_q || item_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q  <= 1'b0;
      item_q        <= '0;
      lane_select_q <= '0;
    end else begin
      if (load_item) begin
        item_valid_q <= 1'b1;
        item_q       <= next_item;
        if (next_item.pixel_end) begin
          lane_select_q <= next_item.group_last ? '0 : lane_select_q + SELECT_W'(1);
        end
      end else if (item_taken) begin
        item_valid_q <= 1'b0;
      end
    end
  end

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SCAN_IDLE;
      flush_left_q <= '0;
    end else begin
      unique case (state_q)
        SCAN_IDLE: begin
          if (take_stream) begin
            state_q <= SCAN_STREAM;
          end else if (take_first) begin
            state_q <= SCAN_SEND;
          end
        end
        SCAN_STREAM: begin
          if (word_valid_i && word_last_i) begin
            state_q      <= SCAN_FLUSH;
            flush_left_q <= FLUSH_W'(desc_q.cfg.window) + FLUSH_W'(1);
          end
        end
        SCAN_FLUSH: begin
          flush_left_q <= flush_left_q - FLUSH_W'(1);
          if (flush_left_q == FLUSH_W'(1)) begin
            state_q <= SCAN_DRAIN;
          end
        end
        SCAN_DRAIN: begin
          if (lane_done[0]) begin
            state_q <= SCAN_SEND;
          end
        end
        SCAN_SEND: begin
          if (load_item && next_item.group_last) begin
            state_q <= SCAN_FINISH;
          end
        end
        SCAN_FINISH: begin
          if (item_taken) begin
            state_q <= SCAN_IDLE;
          end
        end
      endcase
    end
  end

  assign scan_ready_o    = (state_q == SCAN_IDLE);
  assign item_valid_o    = item_valid_q;
  assign item_o          = item_q;
  assign group_desc_o    = desc_q;
  assign group_merged_o  = merged_q;
  assign group_evicted_o = evicted_q;

  // Checks
  logic window_legal;
  logic echo_limit_legal;

  assign window_legal = (word_desc_i.cfg.window >= WINDOW_W'(1))
                        && (word_desc_i.cfg.window <= WINDOW_W'(MAX_WINDOW));
  assign echo_limit_legal = (word_desc_i.cfg.echo_limit >= ECHO_LIMIT_W'(1))
                            && (word_desc_i.cfg.echo_limit <= ECHO_LIMIT_W'(ECHOES));

  `BSU_ASSERT(a_stream_starts_first, (state_q == SCAN_IDLE && word_valid_i) |-> word_first_i,
              clk_i, rst_ni)
  `BSU_ASSERT(a_stream_only_when_taken,
              word_valid_i |-> (state_q == SCAN_IDLE || state_q == SCAN_STREAM), clk_i, rst_ni)
  `BSU_ASSERT(a_stream_without_gaps, (state_q == SCAN_STREAM) |-> word_valid_i, clk_i, rst_ni)
  `BSU_ASSERT(a_stream_first_once, (state_q == SCAN_STREAM && word_valid_i) |-> !word_first_i,
              clk_i, rst_ni)
  `BSU_ASSERT(a_window_in_range, take_stream |-> window_legal, clk_i, rst_ni)
  `BSU_ASSERT(a_echo_limit_in_range, take_stream |-> echo_limit_legal, clk_i, rst_ni)
  `BSU_ASSERT(a_discard_one_word, (take_first && word_desc_i.discard) |-> word_last_i, clk_i,
              rst_ni)
  `BSU_ASSERT(a_discard_lists_empty, (take_first && word_desc_i.discard) |-> (lane_count == '0),
              clk_i, rst_ni)
  `BSU_ASSERT(a_discard_one_item, (item_valid_o && desc_q.discard) |-> item_o.group_last, clk_i,
              rst_ni)
  `BSU_ASSERT(a_lanes_in_step, lane_done == {GROUP{lane_done[0]}}, clk_i, rst_ni)
  `BSU_ASSERT(a_item_held, (item_valid_o && !item_ready_i) |=> (item_valid_o && $stable(item_o)),
              clk_i, rst_ni)
  `BSU_ASSERT(a_group_held, item_valid_o |-> $stable(group_desc_o) && $stable(group_merged_o)
                            && $stable(group_evicted_o), clk_i, rst_ni)
  `BSU_ASSERT(a_kept_unmerged, (take_stream |-> word_merged_i == '0), clk_i, rst_ni)
  `BSU_ASSERT(a_desc_held, (state_q != SCAN_IDLE) |=> $stable({desc_q, merged_q}), clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_ready_known, scan_ready_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_item_valid_known, item_valid_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_item_known, item_valid_o ? item_o : '0, clk_i, rst_ni)
  `BSU_COVER(c_item_stall, item_valid_o && !item_ready_i, clk_i, rst_ni)
  `BSU_COVER(c_discard_group, take_first && word_desc_i.discard, clk_i, rst_ni)
  `BSU_COVER(c_group_evictions, item_valid_o && item_o.group_last && group_evicted_o != '0, clk_i,
             rst_ni)

endmodule
