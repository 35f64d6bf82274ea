// Echo stage: beats leave in the order their items were taken, with their markers

module bsu_hist_echo_check
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP   = 2,
    parameter int unsigned BINS    = 8,
    parameter int unsigned ECHOES  = 1,
    // Induction helpers, cleared only to see a broken design fail a goal
    parameter bit          HELPERS = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Items of the scan, under the hand-over rules
    input logic               item_valid_i,
    input logic               group_last_i,
    input logic               pixel_end_i,
    input logic               echo_i,
    input logic [WIDTH_W-1:0] tag_i,

    // Group descriptor fields the stage looks at
    input logic       discard_i,
    input logic       frame_start_i,
    input logic       line_end_i,
    input logic       frame_end_i,
    input logic [1:0] gap_i,
    input logic [1:0] merged_i,

    input logic m_axis_tready_i
);

  localparam int unsigned GROUP_BEATS = GROUP * ECHOES;
  localparam int unsigned PIXEL_W = $clog2(GROUP + 1);
  localparam int unsigned ITEMS_W = $clog2(ECHOES + 1);
  // Two group places, the buffer read, the hold FIFO and the output FIFO
  localparam int unsigned MAX_IN_FLIGHT = 2 * GROUP_BEATS + 1 + 2 + 4;
  localparam int unsigned FLIGHT_W = $clog2(MAX_IN_FLIGHT + 2);

  typedef struct packed {
    out_user_t user;
    out_beat_t data;
  } beat_t;

  // Item and descriptor as the scan would present them
  // Every candidate field but the width is zero and so is the configuration
  // but the gap, so the range, amplitude and pile-up bits of a beat are zero
  // and its width carries the tag.
  item_t        item;
  desc_t        group_desc;
  logic         item_ready;
  logic         m_axis_tvalid;
  out_beat_t    m_axis_tdata;
  out_user_t    m_axis_tuser;
  logic         publish;
  logic [FRAME_COUNT_W-1:0] frames;
  frame_stats_t stats;

  always_comb begin
    item                     = '0;
    item.group_last          = group_last_i;
    item.pixel_end           = pixel_end_i;
    item.valid               = echo_i;
    item.cand.width          = tag_i;
    group_desc               = '0;
    group_desc.discard       = discard_i;
    group_desc.frame_start   = frame_start_i;
    group_desc.line_end      = line_end_i;
    group_desc.frame_end     = frame_end_i;
    group_desc.cfg.pixel_gap = GAP_W'(gap_i);
  end

  bsu_hist_echo #(
      .GROUP (GROUP),
      .BINS  (BINS),
      .ECHOES(ECHOES)
  ) u_echo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .item_valid_i   (item_valid_i),
      .item_ready_o   (item_ready),
      .item_i         (item),
      .group_desc_i   (group_desc),
      .group_merged_i (FRAME_COUNT_W'(merged_i)),
      .group_evicted_i('0),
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

  // Hand-over state of the scan side
  logic               take;
  logic               keep;
  logic               waiting_q;
  logic               in_group_q;
  logic [PIXEL_W-1:0] pixels_q;
  logic [ITEMS_W-1:0] items_q;
  logic [        2:0] flags_q;
  logic [WIDTH_W-1:0] tag_q;
  logic [        7:0] group_q;

  assign take = item_valid_i && item_ready;
  assign keep = take && !discard_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q  <= 1'b0;
      in_group_q <= 1'b0;
      pixels_q   <= '0;
      items_q    <= '0;
    end else begin
      waiting_q <= item_valid_i && !item_ready;
      if (take) begin
        in_group_q <= !group_last_i;
        pixels_q   <= group_last_i ? '0 : pixels_q + PIXEL_W'(pixel_end_i);
        items_q    <= pixel_end_i ? '0 : items_q + ITEMS_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    flags_q <= {group_last_i, pixel_end_i, echo_i};
    tag_q   <= tag_i;
    group_q <= {discard_i, frame_start_i, line_end_i, frame_end_i, gap_i, merged_i};
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni && item_valid_i) begin
      assume (group_last_i == (pixel_end_i && (discard_i || 32'(pixels_q) == GROUP - 1)));
      if (32'(items_q) == ECHOES - 1) assume (pixel_end_i);
      if (!echo_i) assume (pixel_end_i && items_q == '0);
    end

    // An item waits unchanged, and a group keeps its descriptor
    if (rst_ni && waiting_q) begin
      assume (item_valid_i);
      assume ({group_last_i, pixel_end_i, echo_i} == flags_q && tag_i == tag_q);
    end
    if (rst_ni && (waiting_q || in_group_q)) begin
      assume ({discard_i, frame_start_i, line_end_i, frame_end_i, gap_i, merged_i} == group_q);
    end
    // Only a discard group, which ends its frame, carries merged frames
    if (merged_i != '0) assume (discard_i && frame_end_i);
  end

  // Beat expected for the item taken now
  // Only the markers, the valid bit and the tag can differ between beats, so
  // the queue below keeps just these.
  typedef struct packed {
    out_user_t          user;
    logic               valid;
    logic [WIDTH_W-1:0] width;
  } mark_t;

  function automatic beat_t beat_of(mark_t mark);
    beat_t beat;
    beat            = '0;
    beat.user       = mark.user;
    beat.data.valid = mark.valid;
    beat.data.width = mark.width;
    return beat;
  endfunction

  mark_t expected;

  always_comb begin
    expected                  = '0;
    expected.user.pixel_end   = pixel_end_i;
    expected.user.line_end    = group_last_i && line_end_i;
    expected.user.frame_start = !in_group_q && frame_start_i;
    expected.valid            = echo_i;
    if (echo_i) expected.width = tag_i;
  end

  // Expected beats of the kept items, oldest first
  localparam int unsigned QUEUE_DEPTH = 1 << $clog2(MAX_IN_FLIGHT + 1);
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  logic                 out_transfer;
  logic  [FLIGHT_W-1:0] in_flight_q;
  mark_t                queue_q       [QUEUE_DEPTH];
  logic  [ QUEUE_W-1:0] write_q;
  logic  [ QUEUE_W-1:0] read_q;
  logic  [ QUEUE_W-1:0] group_items_q;

  assign out_transfer = m_axis_tvalid && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q   <= '0;
      write_q       <= '0;
      read_q        <= '0;
      group_items_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FLIGHT_W'(keep) - FLIGHT_W'(out_transfer);
      if (keep) write_q <= write_q + 1'b1;
      if (out_transfer) read_q <= read_q + 1'b1;
      if (take && group_last_i) group_items_q <= '0;
      else if (keep) group_items_q <= group_items_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep) queue_q[write_q] <= expected;
  end

  // Gap copy of each group place
  logic [1:0][GAP_W-1:0] claimed_gap_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < 2; p++) begin
      if (u_echo.claim_place[p]) claimed_gap_q[p] <= GAP_W'(gap_i);
    end
  end

  // Checks
  always_comb begin
    if (rst_ni) begin
      a_beat_of_item : assert (!out_transfer || in_flight_q != '0);
      a_in_flight : assert (32'(in_flight_q) <= MAX_IN_FLIGHT);
      if (out_transfer)
        a_beat_in_order : assert ({m_axis_tuser, m_axis_tdata} == beat_of(queue_q[read_q]));
      if (u_echo.busy_q[0]) a_gap_held_0 : assert (u_echo.gap_q[0] == claimed_gap_q[0]);
      if (u_echo.busy_q[1]) a_gap_held_1 : assert (u_echo.gap_q[1] == claimed_gap_q[1]);
    end
  end

  // Induction helpers
  // Every kept item whose beat has not left sits in exactly one spot, and
  // these place them in take order: the output FIFO, the hold FIFO, the
  // buffer read, the unread slots of the send place, the written slots of the
  // other place, and the pipeline from the write stage back to the taken item.
  localparam int unsigned CENTER_W = RANGE_W + 4;
  localparam int unsigned SLOT_W = (GROUP_BEATS > 1) ? $clog2(GROUP_BEATS) : 1;
  localparam int unsigned FILL_W = $clog2(GROUP_BEATS + 1);
  localparam int unsigned STAGES = 9;
  localparam int unsigned BEAT_W = $bits(beat_t);

  typedef struct packed {
    logic                   place;
    logic                   group_last;
    beat_t                  beat;
    logic [CENTER_W-1:0]    center;
    logic                   negative;
    logic                   full;
    logic [BIN_SHIFT_W-1:0] bin_shift;
  } partial_t;

  logic                               send;
  logic                               other;
  logic     [        1:0]             busy;
  logic     [        1:0]             done;
  logic     [        1:0][FILL_W-1:0] filled;
  logic     [ FILL_W-1:0]             sent;
  logic     [        2:0]             out_count;
  logic     [        1:0]             hold_count;
  logic     [QUEUE_W-1:0]             base_send;
  logic     [QUEUE_W-1:0]             send_left;
  logic     [QUEUE_W-1:0]             base_other;
  logic     [QUEUE_W-1:0]             base_pipe;
  logic     [ STAGES-1:0]             stage_valid;
  partial_t [ STAGES-1:0]             stage;
  logic                               writing;
  logic                               current;

  assign send       = u_echo.send_place_q;
  assign other      = !send;
  assign busy       = u_echo.busy_q;
  assign done       = u_echo.done_q;
  assign filled     = u_echo.filled_q;
  assign sent       = u_echo.sent_q;
  assign out_count  = 3'(u_echo.u_out_fifo.count_q);
  assign hold_count = 2'(u_echo.u_hold_fifo.count_q);
  assign base_send  = QUEUE_W'(out_count) + QUEUE_W'(hold_count) + QUEUE_W'(u_echo.read_valid_q);
  assign send_left  = busy[send] ? QUEUE_W'(filled[send]) - QUEUE_W'(sent) : '0;
  assign base_other = base_send + send_left;
  assign base_pipe  = base_other + (busy[other] ? QUEUE_W'(filled[other]) : '0);
  assign writing    = busy[send] && !done[send] || busy[other] && !done[other];
  assign current    = (busy[send] && !done[send]) ? send : other;

  always_comb begin
    stage_valid = {
      u_echo.taken_valid_q,
      u_echo.terms_valid_q,
      u_echo.prepared_valid_q,
      u_echo.u_divider.g_stage[0].valid_q,
      u_echo.u_divider.g_stage[1].valid_q,
      u_echo.u_divider.g_stage[2].valid_q,
      u_echo.u_divider.g_stage[3].valid_q,
      u_echo.u_divider.g_stage[4].valid_q,
      u_echo.write_valid_q
    };
    stage[8] = u_echo.partial;
    stage[7] = u_echo.terms_q;
    stage[6] = u_echo.prepared_q;
    stage[5] = u_echo.u_divider.g_stage[0].tag_q;
    stage[4] = u_echo.u_divider.g_stage[1].tag_q;
    stage[3] = u_echo.u_divider.g_stage[2].tag_q;
    stage[2] = u_echo.u_divider.g_stage[3].tag_q;
    stage[1] = u_echo.u_divider.g_stage[4].tag_q;
    stage[0] = '0;
    stage[0].place = u_echo.write_place_q;
    stage[0].group_last = u_echo.write_last_q;
    stage[0].beat = u_echo.write_beat_q;
  end

  // Buffer, FIFOs and group places
  always_comb begin
    if (rst_ni && HELPERS) begin
      h_in_flight : assert (in_flight_q == FLIGHT_W'(QUEUE_W'(write_q - read_q)));
      h_in_group : assert (in_group_q == u_echo.in_group_q);
      h_out_fifo :
      assert (out_count <= 3'd4 && u_echo.u_out_fifo.write_ptr_q ==
                           2'(u_echo.u_out_fifo.read_ptr_q + 2'(out_count)));
      h_hold_fifo :
      assert (hold_count + 2'(u_echo.read_valid_q) <= 2'd2 &&
                            u_echo.u_hold_fifo.write_ptr_q ==
                            1'(u_echo.u_hold_fifo.read_ptr_q + 1'(hold_count)));
      h_filled : assert (32'(filled[0]) <= GROUP_BEATS && 32'(filled[1]) <= GROUP_BEATS);
      if (busy[send])
        h_sent :
        assert (sent <= filled[send]);
        else h_sent_idle : assert (sent == '0 && !busy[other] && u_echo.place_q == send);
      if (busy[other] && filled[other] != '0) h_other_after : assert (busy[send] && done[send]);
      if (busy[send] && busy[other]) begin
        h_both_busy : assert (u_echo.place_q == (u_echo.in_group_q && !discard_i ? other : send));
      end
      if (busy[send] && !busy[other]) begin
        h_one_busy : assert (u_echo.place_q == (u_echo.in_group_q && !discard_i ? send : other));
      end
      if (u_echo.in_group_q && !discard_i) begin
        h_group_place : assert (busy[u_echo.place_q] && !done[u_echo.place_q]);
      end
      if (u_echo.in_group_q && discard_i) h_discard_items : assert (group_items_q == '0);
      if (!u_echo.in_group_q) h_group_items : assert (group_items_q == '0);
      h_group_bound : assert (32'(group_items_q) <= 32'(pixels_q) * ECHOES + 32'(items_q));
      h_group_shape : assert (32'(pixels_q) < GROUP && 32'(items_q) < ECHOES);
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_out_check
    always_comb begin
      if (rst_ni && HELPERS && 3'(i) < out_count) begin
        h_out_beat :
        assert (u_echo.u_out_fifo.slots_q[2'(u_echo.u_out_fifo.read_ptr_q+2'(i))] == beat_of(
            queue_q[QUEUE_W'(read_q+QUEUE_W'(i))]
        ));
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_hold_check
    always_comb begin
      if (rst_ni && HELPERS && 2'(i) < hold_count) begin
        h_hold_beat :
        assert (u_echo.u_hold_fifo.slots_q[1'(u_echo.u_hold_fifo.read_ptr_q + 1'(i))][BEAT_W-1:0] ==
                              beat_of(
            queue_q[QUEUE_W'(read_q+QUEUE_W'(out_count)+QUEUE_W'(i))]
        ));
      end
    end
  end

  always_comb begin
    if (rst_ni && HELPERS && u_echo.read_valid_q) begin
      h_read_beat :
      assert (u_echo.read_word[BEAT_W-1:0] == beat_of(
          queue_q[QUEUE_W'(read_q+QUEUE_W'(out_count)+QUEUE_W'(hold_count))]
      ));
    end
  end

  for (genvar k = 0; k < GROUP_BEATS; k++) begin : g_slot_check
    logic [BEAT_W-1:0] send_word;
    logic [BEAT_W-1:0] other_word;

    assign send_word  = BEAT_W'(u_echo.u_buffer.g_array.mem[{SLOT_W'(k), send}]);
    assign other_word = BEAT_W'(u_echo.u_buffer.g_array.mem[{SLOT_W'(k), other}]);

    always_comb begin
      if (rst_ni && HELPERS && busy[send] && FILL_W'(k) >= sent && FILL_W'(k) < filled[send]) begin
        h_send_slot :
        assert (send_word == beat_of(
            queue_q[QUEUE_W'(read_q+base_send+QUEUE_W'(k)-QUEUE_W'(sent))]
        ));
      end
      if (rst_ni && HELPERS && busy[other] && FILL_W'(k) < filled[other]) begin
        h_other_slot :
        assert (other_word == beat_of(queue_q[QUEUE_W'(read_q+base_other+QUEUE_W'(k))]));
      end
    end
  end

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue_check
    mark_t entry;

    assign entry = queue_q[QUEUE_W'(read_q+QUEUE_W'(i))];

    always_comb begin
      if (rst_ni && HELPERS && FLIGHT_W'(i) < in_flight_q) begin
        h_queue_form : assert (entry.valid || entry.width == '0);
      end
    end
  end

  // Pipeline, oldest stage first
  logic [STAGES:0][QUEUE_W-1:0] position;
  logic [STAGES:0]              seen;
  logic [STAGES:0]              last_place;
  logic [STAGES:0]              last_end;
  logic [STAGES:0][   FILL_W:0] group_place_items;
  logic [     1:0][   FILL_W:0] stage_count;
  logic [STAGES:0][        1:0] ended;

  always_comb begin
    position[0]          = base_pipe;
    seen[0]              = 1'b0;
    last_place[0]        = current;
    last_end[0]          = 1'b0;
    group_place_items[0] = '0;
    stage_count          = '0;
    ended[0]             = '0;
    for (int unsigned j = 0; j < STAGES; j++) begin
      if (stage_valid[j]) stage_count[stage[j].place] = stage_count[stage[j].place] + 1'b1;
      ended[j+1] = ended[j];
      if (stage_valid[j] && stage[j].group_last) ended[j+1][stage[j].place] = 1'b1;
      position[j+1] = position[j] + QUEUE_W'(stage_valid[j]);
      seen[j+1] = seen[j] || stage_valid[j];
      last_place[j+1] = stage_valid[j] ? stage[j].place : last_place[j];
      last_end[j+1] = stage_valid[j] ? stage[j].group_last : last_end[j];
      group_place_items[j+1] = group_place_items[j] +
                               (FILL_W + 1)'(stage_valid[j] && stage[j].place == u_echo.place_q);
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_open_check
    always_comb begin
      if (rst_ni && HELPERS && busy[p] && !done[p]) begin
        h_open_items : assert (filled[p] != '0 || stage_count[p] != '0);
        if (!(u_echo.in_group_q && !discard_i && u_echo.place_q == 1'(p))) begin
          h_open_end : assert (ended[STAGES][p]);
        end
      end
    end
  end

  for (genvar j = 0; j < STAGES; j++) begin : g_stage_check
    always_comb begin
      if (rst_ni && HELPERS && stage_valid[j]) begin
        h_stage_beat : assert (stage[j].beat == beat_of(queue_q[QUEUE_W'(read_q+position[j])]));
        h_stage_place : assert (stage[j].place == (last_end[j] ? !last_place[j] : last_place[j]));
        h_stage_open :
        assert (busy[stage[j].place] && !done[stage[j].place] && !ended[j][stage[j].place]);
        if (j > 0) begin
          h_stage_side :
          assert (stage[j].center == '0 && !stage[j].negative && !stage[j].full &&
                                 stage[j].bin_shift == '0);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && HELPERS) begin
      h_pipe_count : assert (in_flight_q == FLIGHT_W'(position[STAGES]));
      if (seen[STAGES]) h_pipe_writing : assert (writing);
      if (u_echo.in_group_q && !discard_i) begin
        h_pipe_newest :
        assert (!seen[STAGES] || (last_place[STAGES] == u_echo.place_q && !last_end[STAGES]));
        h_group_count :
        assert (32'(group_items_q) == 32'(filled[u_echo.place_q]) + 32'(group_place_items[STAGES]));
      end else begin
        h_pipe_closed :
        assert (!seen[STAGES] || last_end[STAGES] && last_place[STAGES] != u_echo.place_q);
      end
      h_room_0 : assert (32'(filled[0]) + 32'(stage_count[0]) <= GROUP_BEATS);
      h_room_1 : assert (32'(filled[1]) + 32'(stage_count[1]) <= GROUP_BEATS);
      if (u_echo.write_valid_q) begin
        h_write_slot : assert (FILL_W'(u_echo.write_slot_q) == filled[u_echo.write_place_q]);
        h_next_slot :
        assert (u_echo.next_slot_q == (u_echo.write_last_q ? '0 : u_echo.write_slot_q + 1'b1));
      end else begin
        h_next_idle : assert (FILL_W'(u_echo.next_slot_q) == (writing ? filled[current] : '0));
      end
    end
  end

  // Publication three cycles after a frame's last item, with the frames merged into it.
  // A merged run publishes zero group counts.
  logic [2:0] ended_q;
  logic [2:0][FRAME_COUNT_W-1:0] frames_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= '0;
    end else begin
      ended_q <= {ended_q[1:0], take && group_last_i && frame_end_i};
    end
  end

  always_ff @(posedge clk_i) begin
    frames_q <= {frames_q[1:0], FRAME_COUNT_W'(merged_i) + FRAME_COUNT_W'(1)};
  end

  always_comb begin
    if (rst_ni) begin
      a_publish : assert (publish == ended_q[2]);
      if (publish) a_frames : assert (frames == frames_q[2]);
      if (publish && frames != FRAME_COUNT_W'(1)) begin
        a_merged_empty :
        assert (stats.groups == '0 && stats.pixels == '0 && stats.echoes == '0 &&
                stats.evicted == '0 && stats.pileup == '0);
      end
    end
    if (rst_ni && HELPERS) begin
      h_frame_end : assert (u_echo.frame_end_q == ended_q[0] && u_echo.close_q == ended_q[1]);
      if (ended_q[0]) begin
        h_info_frames :
        assert (u_echo.frame_info_q.frames == frames_q[0] &&
                u_echo.frame_info_q.merged == (frames_q[0] != FRAME_COUNT_W'(1)));
      end
      if (ended_q[1]) begin
        h_closing_frames :
        assert (u_echo.closing_info_q.frames == frames_q[1] &&
                u_echo.closing_info_q.merged == (frames_q[1] != FRAME_COUNT_W'(1)));
      end
      if (ended_q[2]) begin
        h_published_frames :
        assert (u_echo.published_q.frames == frames_q[2] &&
                u_echo.published_q.merged == (frames_q[2] != FRAME_COUNT_W'(1)));
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (publish && frames == FRAME_COUNT_W'(3) && ended_q[1]);
      cover (out_transfer && m_axis_tuser.line_end && m_axis_tdata.valid);
      cover (out_transfer && m_axis_tuser.frame_start && 32'(in_flight_q) > GROUP_BEATS);
      cover (u_echo.busy_q == 2'b11 && !m_axis_tready_i && 32'(in_flight_q) > GROUP_BEATS + 4);
      cover (take && discard_i && in_flight_q != '0);
    end
  end

endmodule
