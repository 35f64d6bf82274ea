// Echo stage: turns each group's echo lists into beats of the suppressor's ingress format.
// A group is taken only when one of the two group places of the beat buffer is free, and its
// items then pass a fixed pipeline, one a cycle, with the sub-bin offset from a restoring divider.
// The send side reads the place back right behind the writes, spaces pixel starts by the group's
// PIXEL_GAP and feeds a four-beat output FIFO. Frame statistics are counted as items are taken,
// so discard groups are dropped there. A discard group with cut frames merged into it publishes
// all of them at once, with the statistics of the last.

`include "bsu_assert.svh"

module bsu_hist_echo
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

    // Items from the scan
    input  logic                      item_valid_i,
    output logic                      item_ready_o,
    input  item_t                     item_i,
    input  desc_t                     group_desc_i,
    input  logic  [FRAME_COUNT_W-1:0] group_merged_i,
    input  logic  [      EVICT_W-1:0] group_evicted_i,

    // Echo beats
    output logic      m_axis_tvalid_o,
    input  logic      m_axis_tready_i,
    output out_beat_t m_axis_tdata_o,
    output out_user_t m_axis_tuser_o,

    // Frame statistics
    output logic                             publish_o,
    output logic         [FRAME_COUNT_W-1:0] frames_o,
    output frame_stats_t                     stats_o
);

  localparam int unsigned GROUP_BEATS = GROUP * ECHOES;
  localparam int unsigned SLOT_W = (GROUP_BEATS > 1) ? $clog2(GROUP_BEATS) : 1;
  localparam int unsigned FILL_W = $clog2(GROUP_BEATS + 1);
  localparam int unsigned ADDR_W = SLOT_W + 1;
  localparam int unsigned BUFFER_WORDS = (GROUP_BEATS > 1) ? 2 * GROUP_BEATS : 4;
  localparam int unsigned PIXEL_W = $clog2(GROUP + 1);
  localparam int unsigned ITEMS_W = $clog2(ECHOES + 1);
  localparam int unsigned SPAN_W = LOG_W + 1;
  localparam int unsigned CENTER_W = RANGE_W + 4;
  localparam int unsigned STEP_W = OFFSET_BITS + 1;
  localparam int unsigned MAX_SHIFT = (1 << BIN_SHIFT_W) - 1;
  localparam int unsigned SCALED_W = STEP_W + MAX_SHIFT;
  localparam int unsigned HOLD_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned HOLD_LEVEL_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);

  localparam logic [CENTER_W-1:0] RANGE_LIMIT = CENTER_W'(FINE_BINS - 1);
  localparam logic [SPAN_W-1:0] AMP_LIMIT = SPAN_W'((1 << AMP_W) - 1);
  localparam logic [STEP_W-1:0] FULL_STEP = STEP_W'(1 << OFFSET_BITS);

  typedef struct packed {
    out_user_t user;
    out_beat_t data;
  } beat_t;

  localparam int unsigned BEAT_W = $bits(beat_t);

  // Beat fields known before the offset, carried through the divider
  typedef struct packed {
    logic                   place;
    logic                   group_last;
    beat_t                  beat;
    logic [CENTER_W-1:0]    center;
    logic                   negative;
    logic                   full;
    logic [BIN_SHIFT_W-1:0] bin_shift;
  } partial_t;

  localparam int unsigned PARTIAL_W = $bits(partial_t);

  // Group places
  // A place holds one group's beats at the odd or even buffer addresses, so the address is the
  // slot with the place appended and needs no adder.
  logic                   place_q;
  logic [1:0]             busy_q;
  logic [1:0]             done_q;
  logic [1:0][FILL_W-1:0] filled_q;
  logic [1:0][ GAP_W-1:0] gap_q;

  // Item hand-over
  logic                   take;
  logic                   keep;
  logic                   claim;
  logic                   in_group_q;

  // Discard groups need no place. The descriptor is only looked at with a valid item, because
  // it may be unknown before the first group.
  assign item_ready_o = in_group_q || !busy_q[place_q] || (item_valid_i && group_desc_i.discard);
  assign take         = item_valid_i && item_ready_o;
  assign keep         = take && !group_desc_i.discard;
  assign claim        = keep && !in_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_group_q <= 1'b0;
      place_q    <= 1'b0;
    end else if (take) begin
      in_group_q <= !item_i.group_last;
      if (keep && item_i.group_last) begin
        place_q <= !place_q;
      end
    end
  end

  // Taken items
  typedef struct packed {
    logic                   place;
    logic                   group_last;
    logic                   frame_start;
    logic                   line_end;
    logic [BIN_SHIFT_W-1:0] bin_shift;
    logic [WINDOW_W-1:0]    window;
    logic [AMP_SHIFT_W-1:0] amp_shift;
    item_t                  item;
  } taken_t;

  logic   taken_valid_q;
  taken_t taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_valid_q <= 1'b0;
    end else begin
      taken_valid_q <= keep;
    end
  end

  // The item register loads every cycle, so the late take decision only reaches its valid bit.
  always_ff @(posedge clk_i) begin
    taken_q.place       <= place_q;
    taken_q.group_last  <= item_i.group_last;
    taken_q.frame_start <= !in_group_q && group_desc_i.frame_start;
    taken_q.line_end    <= item_i.group_last && group_desc_i.line_end;
    taken_q.bin_shift   <= group_desc_i.cfg.bin_shift;
    taken_q.window      <= group_desc_i.cfg.window;
    taken_q.amp_shift   <= group_desc_i.cfg.amp_shift;
    taken_q.item        <= item_i;
  end

  // Parabola terms and the parts of amplitude and center
  cand_t                   cand;
  logic                    echo;
  logic     [    SPAN_W:0] difference;
  logic     [     LOG_W:0] rise;
  logic     [   LOG_W-1:0] fall;
  logic                    negative;
  logic     [   LOG_W-1:0] slope;
  logic     [  SPAN_W-1:0] excess;
  logic     [CENTER_W-1:0] base;
  logic     [CENTER_W-1:0] half;
  partial_t                partial;

  assign cand = taken_q.item.cand;
  assign echo = taken_q.item.valid;

  assign difference = (SPAN_W + 1)'({cand.y_max, 1'b0}) - (SPAN_W + 1)'(cand.y_left) -
                      (SPAN_W + 1)'(cand.y_right);
  assign rise = {1'b0, cand.y_right} - {1'b0, cand.y_left};
  assign fall = cand.y_left - cand.y_right;
  assign negative = rise[LOG_W];
  assign slope = negative ? fall : rise[LOG_W-1:0];
  assign excess = (cand.y_max > taken_q.item.ambient) ?
      SPAN_W'(cand.y_max - taken_q.item.ambient) : '0;

  // Piled-up runs take the center of their peak bin, the others the center of the best window.
  always_comb begin
    if (cand.pileup) begin
      base = CENTER_W'(cand.peak_bin) << taken_q.bin_shift;
      half = (CENTER_W'(1) << taken_q.bin_shift) >> 1;
    end else begin
      base = CENTER_W'(cand.pos) << taken_q.bin_shift;
      half = (CENTER_W'(taken_q.window) << taken_q.bin_shift) >> 1;
    end
  end

  always_comb begin
    partial                       = '0;
    partial.place                 = taken_q.place;
    partial.group_last            = taken_q.group_last;
    partial.beat.user.pixel_end   = taken_q.item.pixel_end;
    partial.beat.user.line_end    = taken_q.line_end;
    partial.beat.user.frame_start = taken_q.frame_start;
    partial.bin_shift             = taken_q.bin_shift;
    if (echo) begin
      partial.beat.data.valid  = 1'b1;
      partial.beat.data.pileup = cand.pileup;
      partial.beat.data.width  = cand.width;
      partial.negative         = negative;
    end
  end

  logic                       terms_valid_q;
  logic     [     SPAN_W-1:0] curvature_q;
  logic                       curved_q;
  logic     [      LOG_W-1:0] slope_q;
  logic     [     SPAN_W-1:0] excess_q;
  logic     [AMP_SHIFT_W-1:0] amp_shift_q;
  logic     [   CENTER_W-1:0] base_q;
  logic     [   CENTER_W-1:0] half_q;
  partial_t                   terms_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      terms_valid_q <= 1'b0;
    end else begin
      terms_valid_q <= taken_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (taken_valid_q) begin
      curvature_q <= difference[SPAN_W-1:0];
      curved_q    <= !difference[SPAN_W] && (difference[SPAN_W-1:0] != '0);
      slope_q     <= slope;
      excess_q    <= excess;
      amp_shift_q <= taken_q.amp_shift;
      base_q      <= base;
      half_q      <= half;
      terms_q     <= partial;
    end
  end

  // Divider feed, amplitude and center
  // Everything that needs no division goes through as 0 / 1.
  logic                  sloped;
  logic                  divide;
  logic     [SPAN_W-1:0] amp_scaled;
  logic                  prepared_valid_q;
  logic     [SPAN_W-1:0] dividend_q;
  logic     [SPAN_W-1:0] divisor_q;
  partial_t              prepared_q;

  assign sloped     = terms_q.beat.data.valid && !terms_q.beat.data.pileup && curved_q;
  assign divide     = sloped && (SPAN_W'(slope_q) < curvature_q);
  assign amp_scaled = excess_q >> amp_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepared_valid_q <= 1'b0;
    end else begin
      prepared_valid_q <= terms_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (terms_valid_q) begin
      dividend_q      <= divide ? SPAN_W'(slope_q) : '0;
      divisor_q       <= divide ? curvature_q : SPAN_W'(1);
      prepared_q      <= terms_q;
      prepared_q.full <= sloped && !divide;
      if (terms_q.beat.data.valid) begin
        prepared_q.beat.data.amp <= (amp_scaled > AMP_LIMIT) ? '1 : AMP_W'(amp_scaled);
        prepared_q.center        <= base_q + half_q;
      end
    end
  end

  logic                       divided_valid;
  logic     [OFFSET_BITS-1:0] quotient;
  partial_t                   divided;

  bsu_hist_divider #(
      .WIDTH     (SPAN_W),
      .QUOTIENT_W(OFFSET_BITS),
      .TAG_W     (PARTIAL_W)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (prepared_valid_q),
      .dividend_i(dividend_q),
      .divisor_i (divisor_q),
      .tag_i     (prepared_q),
      .valid_o   (divided_valid),
      .quotient_o(quotient),
      .tag_o     (divided)
  );

  // Range with the offset
  logic  [  STEP_W-1:0] step;
  logic  [SCALED_W-1:0] scaled;
  logic  [CENTER_W-1:0] offset;
  logic  [CENTER_W-1:0] range;
  beat_t                finished_beat;

  assign step   = divided.full ? FULL_STEP : STEP_W'(quotient);
  assign scaled = SCALED_W'(step) << divided.bin_shift;
  assign offset = CENTER_W'(scaled >> OFFSET_FRAC);
  assign range  = divided.negative ? divided.center - offset : divided.center + offset;

  always_comb begin
    finished_beat            = divided.beat;
    finished_beat.data.range = (range > RANGE_LIMIT) ? '1 : RANGE_W'(range);
  end

  // The slot is counted here, one stage ahead of the RAM, so the write address leaves a register.
  logic               write_valid_q;
  logic               write_place_q;
  logic               write_last_q;
  logic  [SLOT_W-1:0] write_slot_q;
  beat_t              write_beat_q;
  logic  [SLOT_W-1:0] next_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      next_slot_q   <= '0;
    end else begin
      write_valid_q <= divided_valid;
      if (divided_valid) begin
        next_slot_q <= divided.group_last ? '0 : next_slot_q + SLOT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (divided_valid) begin
      write_place_q <= divided.place;
      write_last_q  <= divided.group_last;
      write_slot_q  <= next_slot_q;
      write_beat_q  <= finished_beat;
    end
  end

  // Send side
  logic                    send_place_q;
  logic [      FILL_W-1:0] sent_q;
  logic                    available;
  logic                    drained;
  logic                    issue;
  logic                    read_valid_q;
  logic [       GAP_W-1:0] read_gap_q;
  logic                    move;
  logic                    hold_empty;
  logic [HOLD_LEVEL_W-1:0] hold_count;

  assign available = busy_q[send_place_q] && (sent_q != filled_q[send_place_q]);
  assign drained   = busy_q[send_place_q] && done_q[send_place_q] &&
                     (sent_q == filled_q[send_place_q]);

  // A read is issued only if its beat finds a place in the hold FIFO when it arrives.
  assign issue = available && ((32'(hold_count) + 32'(read_valid_q)) < (HOLD_DEPTH + 32'(move)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_place_q <= 1'b0;
      sent_q       <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
      if (drained) begin
        send_place_q <= !send_place_q;
        sent_q       <= '0;
      end else if (issue) begin
        sent_q <= sent_q + FILL_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_gap_q <= gap_q[send_place_q];
    end
  end

  // Place bookkeeping
  logic [1:0] claim_place;
  logic [1:0] write_place;
  logic [1:0] free_place;

  for (genvar p = 0; p < 2; p++) begin : g_place
    assign claim_place[p] = claim && (place_q == 1'(p));
    assign write_place[p] = write_valid_q && (write_place_q == 1'(p));
    assign free_place[p]  = drained && (send_place_q == 1'(p));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[p]   <= 1'b0;
        done_q[p]   <= 1'b0;
        filled_q[p] <= '0;
        gap_q[p]    <= '0;
      end else if (claim_place[p]) begin
        busy_q[p]   <= 1'b1;
        done_q[p]   <= 1'b0;
        filled_q[p] <= '0;
        gap_q[p]    <= group_desc_i.cfg.pixel_gap;
      end else begin
        if (free_place[p]) begin
          busy_q[p] <= 1'b0;
        end
        if (write_place[p]) begin
          filled_q[p] <= filled_q[p] + FILL_W'(1);
          done_q[p]   <= write_last_q;
        end
      end
    end

    `BSU_ASSERT(a_gap_held, busy_q[p] |=> $stable(gap_q[p]), clk_i, rst_ni)
  end

  // Beat buffer
  // The RAM takes whole bytes, so the beat is padded to the next byte.
  localparam int unsigned WORD_W = 8 * ((BEAT_W + 7) / 8);

  logic [SLOT_W-1:0] write_slot;
  logic [SLOT_W-1:0] read_slot;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [WORD_W-1:0] read_word;
  logic [BEAT_W-1:0] read_data;

  // A full place leaves its read count at GROUP_BEATS, one past the last slot. We fold every
  // slot past the last to 0, so that no address can pass the last word from any state, even the
  // random one before the first clock edge of a reset that starts low.
  assign write_slot = (32'(write_slot_q) < GROUP_BEATS) ? write_slot_q : '0;
  assign read_slot  = (32'(sent_q) < GROUP_BEATS) ? SLOT_W'(sent_q) : '0;
  assign write_addr = {write_slot, write_place_q};
  assign read_addr  = {read_slot, send_place_q};

  assign read_data  = read_word[BEAT_W-1:0];

  bsu_sram_2p #(
      .WORDS(BUFFER_WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (write_valid_q),
      .waddr_i(write_addr),
      .wdata_i(WORD_W'(write_beat_q)),
      .re_i   (issue),
      .raddr_i(read_addr),
      .rdata_o(read_word)
  );

  if (WORD_W > BEAT_W) begin : g_padding
    // The padding bits of the RAM word carry nothing.
    // verilator lint_off UNUSEDSIGNAL
    logic [WORD_W-BEAT_W-1:0] unused_padding;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_padding = read_word[WORD_W-1:BEAT_W];
  end

  // Hold FIFO and pixel pacing
  // Pacing acts where beats leave the hold FIFO, because there the beat is in a register and
  // we know from the beat before it whether it starts a pixel.
  logic  [GAP_W+BEAT_W-1:0] hold_head;
  beat_t                    hold_beat;
  logic  [       GAP_W-1:0] hold_gap;
  logic                     pixel_start_q;
  logic  [       GAP_W-1:0] since_q;
  logic                     paced;
  logic                     out_full;
  logic                     out_empty;
  logic  [ OUT_LEVEL_W-1:0] out_count;
  logic  [      BEAT_W-1:0] out_head;
  logic                     hold_full;

  bsu_fifo #(
      .WIDTH(GAP_W + BEAT_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_valid_q),
      .data_i ({read_gap_q, read_data}),
      .full_o (hold_full),
      .pop_i  (move),
      .data_o (hold_head),
      .empty_o(hold_empty),
      .count_o(hold_count)
  );

  assign hold_gap  = hold_head[GAP_W+BEAT_W-1:BEAT_W];
  assign hold_beat = hold_head[BEAT_W-1:0];
  assign paced     = !pixel_start_q || (since_q >= hold_gap);
  assign move      = !hold_empty && !out_full && paced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_start_q <= 1'b1;
      since_q       <= '1;
    end else begin
      if (move) begin
        pixel_start_q <= hold_beat.user.pixel_end;
      end
      if (move && pixel_start_q) begin
        since_q <= GAP_W'(1);
      end else if (since_q != '1) begin
        since_q <= since_q + GAP_W'(1);
      end
    end
  end

  // Output FIFO
  bsu_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (move),
      .data_i (hold_beat),
      .full_o (out_full),
      .pop_i  (m_axis_tvalid_o && m_axis_tready_i),
      .data_o (out_head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  beat_t out_beat;

  assign out_beat        = out_head;
  assign m_axis_tvalid_o = !out_empty;
  assign m_axis_tdata_o  = out_beat.data;
  assign m_axis_tuser_o  = out_beat.user;

  // Frame statistics
  // A taken item's increments are registered first, because the take decision comes late
  // through the hand-over. Each counter then adds them in two halves, the upper half one cycle
  // behind on a registered carry, so no carry chain spans the whole width. The frame is closed
  // two cycles after its last item: the halves are settled into the published copy and the
  // counters restart with the next frame's first increments.
  localparam int unsigned COUNTERS = 5;
  localparam int unsigned LOW_W = STAT_W / 2;
  localparam int unsigned HIGH_W = STAT_W - LOW_W;
  localparam int unsigned UPPER_W = EVICT_W - LOW_W;
  localparam int unsigned COUNT_GROUPS = 0;
  localparam int unsigned COUNT_PIXELS = 1;
  localparam int unsigned COUNT_ECHOES = 2;
  localparam int unsigned COUNT_EVICTED = 3;
  localparam int unsigned COUNT_PILEUP = 4;

  typedef struct packed {
    logic                     aborted;
    cause_e                   cause;
    in_stats_t                ingress;
    logic                     merged;
    logic [FRAME_COUNT_W-1:0] frames;
  } frame_info_t;

  logic                                         group_end;
  logic                                         frame_end;
  logic        [     COUNTERS-1:0][EVICT_W-1:0] increment_q;
  logic                                         frame_end_q;
  logic                                         close_q;
  logic                                         publish_q;
  frame_info_t                                  frame_info_q;
  frame_info_t                                  closing_info_q;
  frame_info_t                                  published_q;
  logic        [FRAME_COUNT_W-1:0]              frames;
  logic        [     COUNTERS-1:0][ STAT_W-1:0] settled_q;

  assign group_end = keep && item_i.group_last;
  assign frame_end = take && item_i.group_last && group_desc_i.frame_end;

  // Increments and frame end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_q <= '0;
      frame_end_q <= 1'b0;
      close_q     <= 1'b0;
      publish_q   <= 1'b0;
    end else begin
      increment_q[COUNT_GROUPS]  <= EVICT_W'(group_end);
      increment_q[COUNT_PIXELS]  <= EVICT_W'(keep && item_i.pixel_end);
      increment_q[COUNT_ECHOES]  <= EVICT_W'(keep && item_i.valid);
      increment_q[COUNT_EVICTED] <= group_end ? group_evicted_i : '0;
      increment_q[COUNT_PILEUP]  <= EVICT_W'(keep && item_i.valid && item_i.cand.pileup);
      frame_end_q                <= frame_end;
      close_q                    <= frame_end_q;
      publish_q                  <= close_q;
    end
  end

  // Descriptor fields of the frame, moved along with its close
  // The last frame of a merged run has no group of its own before its discard group, so its
  // group counts are zero. The counters then hold those of the run's first frame, which are
  // not published.
  assign frames = group_merged_i + FRAME_COUNT_W'(1);

  always_ff @(posedge clk_i) begin
    if (frame_end) begin
      frame_info_q.aborted <= group_desc_i.discard;
      frame_info_q.cause   <= group_desc_i.cause;
      frame_info_q.ingress <= group_desc_i.stats;
      frame_info_q.merged  <= (group_merged_i != '0);
      frame_info_q.frames  <= frames;
    end
    if (frame_end_q) begin
      closing_info_q <= frame_info_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_q <= '{
          aborted: 1'b0,
          cause: CAUSE_NONE,
          ingress: '0,
          merged: 1'b0,
          frames: FRAME_COUNT_W'(1)
      };
    end else if (close_q) begin
      published_q <= closing_info_q;
    end
  end

  // Split counters
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    logic [  LOW_W-1:0] low_q;
    logic               carry_q;
    logic [UPPER_W-1:0] upper_q;
    logic [ HIGH_W-1:0] high_q;
    logic [    LOW_W:0] low_sum;
    logic [ HIGH_W-1:0] high_sum;

    assign low_sum  = {1'b0, low_q} + (LOW_W + 1)'(increment_q[c][LOW_W-1:0]);
    assign high_sum = high_q + HIGH_W'(upper_q) + HIGH_W'(carry_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q        <= '0;
        carry_q      <= 1'b0;
        upper_q      <= '0;
        high_q       <= '0;
        settled_q[c] <= '0;
      end else begin
        upper_q <= increment_q[c][EVICT_W-1:LOW_W];
        if (close_q) begin
          low_q        <= increment_q[c][LOW_W-1:0];
          carry_q      <= 1'b0;
          high_q       <= '0;
          settled_q[c] <= closing_info_q.merged ? '0 : {high_sum, low_q};
        end else begin
          low_q   <= low_sum[LOW_W-1:0];
          carry_q <= low_sum[LOW_W];
          high_q  <= high_sum;
        end
      end
    end
  end

  assign publish_o            = publish_q;
  assign frames_o             = published_q.frames;
  assign stats_o.aborted      = published_q.aborted;
  assign stats_o.cause        = published_q.cause;
  assign stats_o.hits         = published_q.ingress.hits;
  assign stats_o.out_of_range = published_q.ingress.out_of_range;
  assign stats_o.double_hits  = published_q.ingress.double_hits;
  assign stats_o.bad_lanes    = published_q.ingress.bad_lanes;
  assign stats_o.groups       = settled_q[COUNT_GROUPS];
  assign stats_o.pixels       = settled_q[COUNT_PIXELS];
  assign stats_o.echoes       = settled_q[COUNT_ECHOES];
  assign stats_o.evicted      = settled_q[COUNT_EVICTED];
  assign stats_o.pileup       = settled_q[COUNT_PILEUP];

  // Checks on the item stream
  logic [PIXEL_W-1:0] group_pixels_q;
  logic [ITEMS_W-1:0] pixel_items_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_pixels_q <= '0;
      pixel_items_q  <= '0;
    end else if (take) begin
      group_pixels_q <= item_i.group_last ? '0 : group_pixels_q + PIXEL_W'(item_i.pixel_end);
      pixel_items_q  <= item_i.pixel_end ? '0 : pixel_items_q + ITEMS_W'(1);
    end
  end

  `BSU_ASSERT(a_item_stable, item_valid_i && !item_ready_o |=> item_valid_i && $stable(item_i)
                             && $stable(group_desc_i), clk_i, rst_ni)
  `BSU_ASSERT(a_group_ends_pixel, item_valid_i && item_i.group_last |-> item_i.pixel_end, clk_i,
              rst_ni)
  `BSU_ASSERT(a_group_pixels, keep && item_i.group_last |-> (32'(group_pixels_q) + 1 == GROUP),
              clk_i, rst_ni)
  `BSU_ASSERT(a_discard_one_item,
              take && group_desc_i.discard |-> item_i.group_last && !in_group_q, clk_i, rst_ni)
  `BSU_ASSERT(a_pixel_items, take |-> (32'(pixel_items_q) < ECHOES), clk_i, rst_ni)
  `BSU_ASSERT(a_position_range,
              taken_valid_q && echo |-> (32'(cand.pos) < BINS) && (32'(cand.peak_bin) < BINS),
              clk_i, rst_ni)
  `BSU_ASSERT(a_offset_below_center,
              divided_valid && divided.negative |-> (offset <= divided.center), clk_i, rst_ni)

  // Buffer checks
  `BSU_ASSERT(a_claim_free_place, claim |-> !busy_q[place_q], clk_i, rst_ni)
  logic write_in_room;

  assign write_in_room = busy_q[write_place_q] && !done_q[write_place_q] &&
                         (32'(filled_q[write_place_q]) < GROUP_BEATS);

  `BSU_ASSERT(a_write_in_room, write_valid_q |-> write_in_room, clk_i, rst_ni)
  `BSU_ASSERT(a_write_slot, write_valid_q |-> (32'(write_slot_q) == 32'(filled_q[write_place_q])),
              clk_i, rst_ni)
  `BSU_ASSERT(a_read_behind_write, busy_q[send_place_q] |-> (sent_q <= filled_q[send_place_q]),
              clk_i, rst_ni)
  `BSU_ASSERT(a_hold_room, read_valid_q |-> !hold_full || move, clk_i, rst_ni)

  // Output checks
  logic               out_after_end_q;
  logic [ITEMS_W-1:0] out_items_q;
  logic               out_transfer;

  assign out_transfer = m_axis_tvalid_o && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_after_end_q <= 1'b1;
      out_items_q     <= '0;
    end else if (out_transfer) begin
      out_after_end_q <= m_axis_tuser_o.pixel_end;
      out_items_q     <= m_axis_tuser_o.pixel_end ? '0 : out_items_q + ITEMS_W'(1);
    end
  end

  `BSU_ASSERT(a_out_stable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                            (m_axis_tdata_o) && $stable(m_axis_tuser_o), clk_i, rst_ni)
  `BSU_ASSERT(a_frame_start_on_pixel_start,
              m_axis_tvalid_o && m_axis_tuser_o.frame_start |-> out_after_end_q, clk_i, rst_ni)
  `BSU_ASSERT(a_pixel_end_every_pixel,
              m_axis_tvalid_o && (32'(out_items_q) == ECHOES - 1) |-> m_axis_tuser_o.pixel_end,
              clk_i, rst_ni)
  `BSU_ASSERT(a_line_end_on_pixel_end,
              m_axis_tvalid_o && m_axis_tuser_o.line_end |-> m_axis_tuser_o.pixel_end, clk_i,
              rst_ni)
  `BSU_ASSERT(a_empty_beat_clear,
              m_axis_tvalid_o && !m_axis_tdata_o.valid |-> (m_axis_tdata_o == '0), clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_ready_known, item_ready_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_valid_known, m_axis_tvalid_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_publish_known, publish_o, clk_i, rst_ni)
  `BSU_ASSERT(a_merged_on_discard, (take && group_merged_i != '0) |-> group_desc_i.discard, clk_i,
              rst_ni)
  `BSU_ASSERT(
      a_merged_frames_empty,
      publish_o && published_q.merged |-> (stats_o.groups == '0) && (stats_o.pixels == '0) && (stats_o.echoes == '0) && (stats_o.evicted == '0) && (stats_o.pileup == '0),
      clk_i, rst_ni)

`ifndef BSU_ASSERTIONS_OFF
  // Valid bit and markers of every kept item, in take order
  localparam int unsigned MARK_DEPTH = 2 * GROUP_BEATS + 8;
  localparam int unsigned MARK_W = $clog2(MARK_DEPTH);

  logic [       3:0] mark_q       [MARK_DEPTH];
  logic [MARK_W-1:0] mark_write_q;
  logic [MARK_W-1:0] mark_read_q;
  logic [  MARK_W:0] mark_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_write_q <= '0;
      mark_read_q  <= '0;
      mark_level_q <= '0;
    end else begin
      if (keep) mark_write_q <= (32'(mark_write_q) == MARK_DEPTH - 1) ? '0 : mark_write_q + 1'b1;
      if (out_transfer)
        mark_read_q <= (32'(mark_read_q) == MARK_DEPTH - 1) ? '0 : mark_read_q + 1'b1;
      mark_level_q <= mark_level_q + (MARK_W + 1)'(keep) - (MARK_W + 1)'(out_transfer);
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep) begin
      mark_q[mark_write_q] <= {
        item_i.valid,
        !in_group_q && group_desc_i.frame_start,
        item_i.group_last && group_desc_i.line_end,
        item_i.pixel_end
      };
    end
  end

  `BSU_ASSERT(a_beat_of_item, out_transfer |-> (mark_level_q != '0), clk_i, rst_ni)
  `BSU_ASSERT(a_beat_in_order,
              out_transfer |-> ({m_axis_tdata_o.valid, m_axis_tuser_o} == mark_q[mark_read_q]),
              clk_i, rst_ni)
`endif

  `BSU_COVER(c_both_places_busy, busy_q == 2'b11, clk_i, rst_ni)
  `BSU_COVER(c_paced, !hold_empty && !out_full && !paced, clk_i, rst_ni)
  `BSU_COVER(c_back_pressure, m_axis_tvalid_o && !m_axis_tready_i, clk_i, rst_ni)
  `BSU_COVER(c_out_full, out_count == OUT_LEVEL_W'(OUT_DEPTH), clk_i, rst_ni)
  `BSU_COVER(c_full_step, divided_valid && divided.full, clk_i, rst_ni)
  `BSU_COVER(c_range_saturated, divided_valid && (range > RANGE_LIMIT), clk_i, rst_ni)
  `BSU_COVER(c_discard_taken, take && group_desc_i.discard, clk_i, rst_ni)
  `BSU_COVER(c_merged_taken, take && group_merged_i != '0, clk_i, rst_ni)
  `BSU_COVER(c_merged_after_groups,
             close_q && closing_info_q.merged && (g_counter[COUNT_GROUPS].low_q != '0), clk_i,
             rst_ni)

`ifndef BSU_ASSERTIONS_OFF
  // Raster order of the groups as they are taken, discard groups included
  logic             placed_q;
  logic             last_frame_end_q;
  logic             last_line_end_q;
  logic [ROW_W-1:0] last_row_q;
  logic [COL_W-1:0] last_col_q;
  logic [ROW_W-1:0] expected_row;
  logic [COL_W-1:0] expected_col;
  logic             group_first;

  assign group_first = take && !in_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q <= 1'b0;
    end else if (group_first) begin
      placed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_first) begin
      last_frame_end_q <= group_desc_i.frame_end;
      last_line_end_q  <= group_desc_i.line_end;
      last_row_q       <= group_desc_i.row;
      last_col_q       <= group_desc_i.col_base;
    end
  end

  always_comb begin
    if (!placed_q || last_frame_end_q) begin
      expected_row = '0;
      expected_col = '0;
    end else if (last_line_end_q) begin
      expected_row = last_row_q + ROW_W'(1);
      expected_col = '0;
    end else begin
      expected_row = last_row_q;
      expected_col = last_col_q + COL_W'(GROUP);
    end
  end

  // A merged discard group carries the newest cut frame, which sealed nothing, so it sits at
  // the frame's first group whatever the run's first frame reached.
  `BSU_ASSERT(
      a_raster_order,
      group_first && group_merged_i == '0 |-> (group_desc_i.row == expected_row) && (group_desc_i.col_base == expected_col),
      clk_i, rst_ni)
  `BSU_ASSERT(
      a_merged_at_start,
      group_first && group_merged_i != '0 |-> (group_desc_i.row == '0) && (group_desc_i.col_base == '0),
      clk_i, rst_ni)
`endif

endmodule
