// Head ingress of the histogram engine: framing, hit judgement and the queues to the
// accumulator. We register every photon beat and check it in the next cycle against the
// committed geometry, push accepted hits and group seals into the hit FIFO with a
// descriptor per seal, and seal the open group as a discard group when the frame aborts.
// The committed configuration lives here and takes the armed shadow at a frame start.
// Pushes leave from a register stage a cycle after the check, one hit FIFO entry a cycle,
// and the room rule counts the entry waiting there as already queued.

`include "bsu_assert.svh"

module bsu_hist_ingress
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP    = 16,
    parameter int unsigned BINS     = 512,
    parameter int unsigned ECHOES   = 3,
    parameter int unsigned MAX_COLS = 512
) (
    input  logic       clk_i,
    // The assertions sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic       s_axis_tvalid_i,
    output logic       s_axis_tready_o,
    // The reserved bits are ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  in_beat_t   s_axis_tdata_i,
    // verilator lint_on UNUSEDSIGNAL
    input  in_user_t   s_axis_tuser_i,
    input  logic       enable_i,
    input  cfg_t       shadow_i,
    input  logic       arm_i,
    output logic       commit_o,
    output logic       event_valid_o,
    output cause_e     event_cause_o,
    output logic       in_frame_o,
    output logic       discarding_o,
    output logic       entry_valid_o,
    output hit_entry_t entry_o,
    output desc_t      entry_desc_o,
    input  logic       entry_pop_i
);

  localparam int unsigned GROUP_SHIFT = $clog2(GROUP);
  localparam int unsigned GROUP_INDEX_W = COL_W - GROUP_SHIFT;
  localparam int unsigned SHIFT_COUNT = 1 << BIN_SHIFT_W;
  localparam int unsigned HIT_LEVEL_W = $clog2(HIT_FIFO_DEPTH + 1);
  localparam int unsigned DESC_LEVEL_W = $clog2(DESC_FIFO_DEPTH + 1);
  localparam cfg_t CFG_RESET = cfg_reset(MAX_COLS, ECHOES);
  localparam int unsigned COUNTS = $bits(in_stats_t) / STAT_W;
  localparam int unsigned SEGMENT_W = 7;
  localparam int unsigned SEGMENTS = STAT_W / SEGMENT_W;
  localparam logic [SEGMENT_W-1:0] SEGMENT_NEAR_FULL = SEGMENT_W'((1 << SEGMENT_W) - 2);

  // Highest fill that still leaves the place for an abort
  localparam logic [HIT_LEVEL_W-1:0] HIT_LEFT_LEVEL = HIT_LEVEL_W'(HIT_FIFO_DEPTH - 1);
  localparam logic [DESC_LEVEL_W-1:0] DESC_LEFT_LEVEL = DESC_LEVEL_W'(DESC_FIFO_DEPTH - 1);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_FRAME,
    STATE_COMPLETE,
    STATE_DISCARD
  } state_e;

  // Build checks
  // The product sizes are checked at the top. Here we accept every size the logic
  // supports, so that the proofs can run the unit small.
  initial begin
    if (GROUP < 2 || GROUP > (1 << LANE_W) || (GROUP & (GROUP - 1)) != 0) begin
      $fatal(1, "GROUP must be a power of two from 2 to %0d", 1 << LANE_W);
    end
    if (BINS < 8 || BINS > (1 << BIN_W) || (BINS & (BINS - 1)) != 0) begin
      $fatal(1, "BINS must be a power of two from 8 to %0d", 1 << BIN_W);
    end
    if (MAX_COLS < GROUP || MAX_COLS > MAX_COLS_LIMIT || MAX_COLS % GROUP != 0) begin
      $fatal(1, "MAX_COLS must be a multiple of GROUP up to %0d", MAX_COLS_LIMIT);
    end
    if (DESC_FIFO_DEPTH < 4) $fatal(1, "descriptor FIFO too shallow for the abort reserve");
    if (STAT_W % SEGMENT_W != 0 || SEGMENTS < 2) $fatal(1, "STAT_W must split into segments");
  end

  // Input register
  logic                                       transfer;
  logic                                       in_valid_q;
  logic                                       in_hit_q;
  logic       [       LANE_W-1:0]             in_lane_q;
  logic       [       TIME_W-1:0]             in_time_q;
  in_user_t                                   in_user_q;
  logic       [        GROUP-1:0]             in_lane_select_q;
  logic                                       in_bad_lane_q;
  logic       [  SHIFT_COUNT-1:0]             in_out_of_range_q;
  logic       [        GROUP-1:0]             lane_select;
  logic       [  SHIFT_COUNT-1:0]             out_of_range_by_shift;

  // Frame state and position
  state_e                                     state_q;
  state_e                                     state_d;
  cfg_t                                       committed_q;
  logic       [GROUP_INDEX_W-1:0]             last_group_q;
  logic       [        ROW_W-1:0]             last_row_q;
  logic       [GROUP_INDEX_W-1:0]             group_q;
  logic       [GROUP_INDEX_W-1:0]             group_d;
  logic       [        ROW_W-1:0]             row_q;
  logic       [        ROW_W-1:0]             row_d;
  logic       [      SHOTS_W-1:0]             shots_q;
  logic       [      SHOTS_W-1:0]             shots_d;
  logic       [        GROUP-1:0]             hit_record_q;
  logic       [        GROUP-1:0]             hit_record_d;

  // Frame counts, hits first as in in_stats_t
  logic       [       COUNTS-1:0][STAT_W-1:0] count_q;
  logic       [       COUNTS-1:0][STAT_W-1:0] count_now;
  logic       [       COUNTS-1:0]             count_step;

  // Beat decode
  logic                                       in_frame;
  logic                                       start_seen;
  logic                                       frame_beat;
  logic                                       disable_abort;
  logic                                       long_frame;
  logic                                       ends_group;
  logic                                       ends_shot;
  logic                                       group_last;
  logic                                       row_last;

  // Room in the queues
  logic       [  HIT_LEVEL_W-1:0]             hit_count;
  logic       [ DESC_LEVEL_W-1:0]             desc_count;
  logic       [  HIT_LEVEL_W-1:0]             hit_level;
  logic       [ DESC_LEVEL_W-1:0]             desc_level;
  logic       [              2:1]             hit_fits;
  logic       [              2:0]             desc_fits;
  logic                                       start_room;
  logic                                       beat_room;

  // Hit judgement
  logic       [  BIN_SHIFT_W-1:0]             bin_shift;
  logic       [        GROUP-1:0]             record_base;
  logic                                       bad_lane;
  logic                                       double_hit;
  logic                                       out_of_range;
  logic                                       hit_accept;

  // Checks and outcome
  logic                                       start_accept;
  logic                                       too_many_shots;
  logic                                       short_line;
  logic                                       long_line;
  logic                                       overflow;
  logic                                       beat_error;
  logic                                       beat_accept;
  logic                                       judged;
  logic                                       abort;
  logic                                       frame_done;
  cause_e                                     event_cause;

  // Queue pushes
  logic                                       beat_push;
  logic                                       seal_push;
  logic                                       entry_push;
  desc_t                                      stage_desc;
  desc_t                                      desc_push_data;
  logic                                       desc_push;

  // Push stage
  logic                                       entry_stage_q;
  logic                                       hit_stage_q;
  logic       [       LANE_W-1:0]             lane_stage_q;
  logic       [        BIN_W-1:0]             bin_stage_q;
  hit_entry_t                                 stage_entry;
  logic                                       desc_stage_q;
  logic                                       desc_stage_abort_q;
  desc_t                                      desc_stage_data_q;
  logic                                       desc_pop;
  logic                                       desc_empty;
  logic                                       desc_full;
  logic                                       hit_empty;

  // Outputs to the register file
  logic                                       event_valid_q;
  cause_e                                     event_cause_q;
  logic                                       in_frame_q;
  logic                                       discarding_q;

  // Ready one cycle after reset leaves
  logic                                       ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign s_axis_tready_o = ready_q;
  assign transfer        = s_axis_tvalid_i && ready_q;

  // Early decode of the lane and of the range at every bin shift
  always_comb begin
    for (int l = 0; l < GROUP; l++) begin
      lane_select[l] = (32'(s_axis_tdata_i.lane) == l);
    end
    for (int s = 0; s < SHIFT_COUNT; s++) begin
      out_of_range_by_shift[s] = ((32'(s_axis_tdata_i.timestamp) >> s) >= BINS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= transfer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (transfer) begin
      in_hit_q          <= s_axis_tdata_i.hit;
      in_lane_q         <= s_axis_tdata_i.lane;
      in_time_q         <= s_axis_tdata_i.timestamp;
      in_user_q         <= s_axis_tuser_i;
      in_lane_select_q  <= lane_select;
      in_bad_lane_q     <= (32'(s_axis_tdata_i.lane) >= GROUP);
      in_out_of_range_q <= out_of_range_by_shift;
    end
  end

  // Beat decode
  assign in_frame = (state_q == STATE_FRAME);
  assign start_seen = in_valid_q && enable_i && in_user_q.frame_start;
  assign frame_beat = in_valid_q && enable_i && !in_user_q.frame_start && in_frame;
  assign disable_abort = in_frame && !enable_i;
  assign long_frame    = in_valid_q && enable_i && !in_user_q.frame_start &&
                         (state_q == STATE_COMPLETE);
  assign ends_group = in_user_q.group_end && !in_user_q.frame_start;
  assign ends_shot = in_user_q.shot_end || ends_group;
  assign group_last = (group_q == last_group_q);
  assign row_last = (row_q == last_row_q);

  // Room at the start of the cycle, with the entries waiting in the push stage counted
  // as queued: n more entries fit when they leave one place of the FIFO for an abort. A
  // frame start counts as a hit entry whether or not it has a hit. The seal of a frame
  // it truncates shares that entry but needs a descriptor of its own. We compare the
  // FIFO levels against every possible number of entries to keep an adder off the decode.
  always_comb begin
    for (int n = 1; n < 3; n++) begin
      hit_fits[n] = (hit_count <= HIT_LEFT_LEVEL - HIT_LEVEL_W'(n));
    end
    for (int n = 0; n < 3; n++) begin
      desc_fits[n] = (desc_count <= DESC_LEFT_LEVEL - DESC_LEVEL_W'(n));
    end
  end

  assign start_room = hit_fits[2'(entry_stage_q)+2'(1)] && desc_fits[2'(desc_stage_q)+2'(in_frame)];
  assign beat_room = hit_fits[2'(entry_stage_q)+2'(1)] &&
                     (!ends_group || desc_fits[2'(desc_stage_q)+2'(1)]);

  // Hit judgement. Only a frame start can commit, so it alone looks at the shadow shift.
  assign bin_shift = (arm_i && in_user_q.frame_start) ? shadow_i.bin_shift : committed_q.bin_shift;
  assign record_base = in_user_q.frame_start ? '0 : hit_record_q;
  assign bad_lane = in_hit_q && in_bad_lane_q;
  assign double_hit = in_hit_q && !in_bad_lane_q && ((in_lane_select_q & record_base) != '0);
  assign out_of_range = in_hit_q && !in_bad_lane_q && !double_hit && in_out_of_range_q[bin_shift];
  assign hit_accept = in_hit_q && !in_bad_lane_q && !double_hit && !in_out_of_range_q[bin_shift];

  // Framing checks
  assign start_accept = start_seen && start_room;
  assign too_many_shots = frame_beat && ends_shot && (shots_q == '1);
  assign short_line = frame_beat && ends_group && in_user_q.line_end && !group_last;
  assign long_line = frame_beat && ends_group && !in_user_q.line_end && group_last;
  assign overflow = frame_beat && (hit_accept || ends_group) && !beat_room;
  assign beat_error = too_many_shots || short_line || long_line || overflow;
  assign beat_accept = frame_beat && !beat_error;
  assign judged = start_accept || beat_accept;
  assign abort = disable_abort || (in_frame && start_seen) || beat_error;
  assign frame_done = beat_accept && ends_group && in_user_q.line_end && row_last;
  assign commit_o = start_accept && arm_i;

  // One event a cycle. A frame start without room is an overflow alone.
  always_comb begin
    event_cause = CAUSE_NONE;
    if (disable_abort) begin
      event_cause = CAUSE_DISABLE;
    end else if (start_seen) begin
      if (!start_room) begin
        event_cause = CAUSE_OVERFLOW;
      end else if (in_frame) begin
        event_cause = CAUSE_TRUNCATED;
      end
    end else if (too_many_shots) begin
      event_cause = CAUSE_SHOTS;
    end else if (short_line) begin
      event_cause = CAUSE_SHORT_LINE;
    end else if (long_line) begin
      event_cause = CAUSE_LONG_LINE;
    end else if (overflow) begin
      event_cause = CAUSE_OVERFLOW;
    end else if (long_frame) begin
      event_cause = CAUSE_LONG_FRAME;
    end
  end

  // Frame state
  always_comb begin
    state_d = state_q;
    if (disable_abort) begin
      state_d = STATE_DISCARD;
    end else if (start_seen) begin
      state_d = start_room ? STATE_FRAME : STATE_DISCARD;
    end else if (beat_error || long_frame) begin
      state_d = STATE_DISCARD;
    end else if (frame_done) begin
      state_d = STATE_COMPLETE;
    end else if (in_valid_q && (state_q == STATE_COMPLETE)) begin
      // A beat while disabled ends the long-frame watch
      state_d = STATE_IDLE;
    end
  end

  // Position, shot count and hit record
  always_comb begin
    group_d      = group_q;
    row_d        = row_q;
    shots_d      = shots_q;
    hit_record_d = hit_record_q;
    if (abort) begin
      shots_d      = '0;
      hit_record_d = '0;
    end
    if (judged) begin
      if (in_user_q.frame_start) begin
        group_d = '0;
        row_d   = '0;
      end
      if (ends_group) begin
        shots_d      = '0;
        hit_record_d = '0;
        if (in_user_q.line_end) begin
          group_d = '0;
          row_d   = row_q + ROW_W'(1);
        end else begin
          group_d = group_q + GROUP_INDEX_W'(1);
        end
      end else if (ends_shot) begin
        shots_d      = (in_user_q.frame_start ? '0 : shots_q) + SHOTS_W'(1);
        hit_record_d = '0;
      end else begin
        shots_d      = in_user_q.frame_start ? '0 : shots_q;
        hit_record_d = record_base;
        if (in_hit_q && !in_bad_lane_q) begin
          hit_record_d = record_base | in_lane_select_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= STATE_IDLE;
      group_q      <= '0;
      row_q        <= '0;
      shots_q      <= '0;
      hit_record_q <= '0;
    end else begin
      state_q      <= state_d;
      group_q      <= group_d;
      row_q        <= row_d;
      shots_q      <= shots_d;
      hit_record_q <= hit_record_d;
    end
  end

  // Frame counts
  // The judged beat only sets a step flag, and the counters add it a cycle later. Each
  // counter is cut into segments that take their carry from registered all-ones flags,
  // so no 28-bit carry chain follows the decode or feeds the descriptor.
  assign count_step = {
    judged && hit_accept, judged && out_of_range, judged && double_hit, judged && bad_lane
  };

  for (genvar k = 0; k < COUNTS; k++) begin : g_count
    logic [  STAT_W-1:0] value_q;
    logic [  STAT_W-1:0] value_now;
    logic [SEGMENTS-2:0] full_q;
    logic [SEGMENTS-2:0] full_d;
    logic [SEGMENTS-1:0] carry;
    logic                restart_q;
    logic                step_q;

    assign carry[0] = step_q;
    for (genvar s = 1; s < SEGMENTS; s++) begin : g_carry
      assign carry[s] = step_q && (&full_q[s-1:0]);
    end

    always_comb begin
      for (int s = 0; s < SEGMENTS; s++) begin
        if (restart_q) begin
          value_now[s*SEGMENT_W+:SEGMENT_W] = (s == 0) ? SEGMENT_W'(step_q) : '0;
        end else begin
          value_now[s*SEGMENT_W+:SEGMENT_W] = value_q[s*SEGMENT_W+:SEGMENT_W] +
              SEGMENT_W'(carry[s]);
        end
      end
      for (int s = 0; s < SEGMENTS - 1; s++) begin
        full_d[s] = !restart_q && (carry[s] ?
            (value_q[s*SEGMENT_W+:SEGMENT_W] == SEGMENT_NEAR_FULL) :
            (&value_q[s*SEGMENT_W+:SEGMENT_W]));
      end
    end

    // A frame start restarts the counts. Each counter has its own copy of the flag to
    // split the fan-out.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q   <= '0;
        full_q    <= '0;
        restart_q <= 1'b0;
        step_q    <= 1'b0;
      end else begin
        value_q   <= value_now;
        full_q    <= full_d;
        restart_q <= start_accept;
        step_q    <= count_step[k];
      end
    end

    assign count_q[k]   = value_q;
    assign count_now[k] = value_now;

    for (genvar s = 0; s < SEGMENTS - 1; s++) begin : g_full_check
      `BSU_ASSERT(a_full_flag, full_q[s] == (&value_q[s*SEGMENT_W+:SEGMENT_W]), clk_i, rst_ni)
    end
  end

  // Committed configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q  <= CFG_RESET;
      last_group_q <= GROUP_INDEX_W'((MAX_COLS / GROUP) - 1);
      last_row_q   <= ROW_W'(CFG_RESET.rows - GEOM_W'(1));
    end else if (commit_o) begin
      committed_q  <= shadow_i;
      last_group_q <= GROUP_INDEX_W'(shadow_i.cols[GEOM_W-1:GROUP_SHIFT] - 1'b1);
      last_row_q   <= ROW_W'(shadow_i.rows - GEOM_W'(1));
    end
  end

  // Hit FIFO entries
  // The seal of a frame cut by a frame start and the hit of that frame start share one
  // entry, seal first. The accumulator takes one entry a cycle, so a second entry would
  // stay behind for as long as the head sends a hit every cycle.
  assign beat_push  = judged && (hit_accept || ends_group);
  assign entry_push = abort || beat_push;

  // Descriptors. The seal of an aborted frame takes the configuration the frame ran
  // with, even when the frame start that ends it commits a new one. The counts are
  // filled in at the push stage.
  assign seal_push  = beat_accept && ends_group;
  assign desc_push  = abort || seal_push;

  // Only a few fields differ between a seal and an abort, so the abort decision, which
  // comes late, selects no more than those.
  always_comb begin
    stage_desc             = '0;
    stage_desc.frame_start = (row_q == '0) && (group_q == '0);
    stage_desc.row         = row_q;
    stage_desc.col_base    = {group_q, GROUP_SHIFT'(0)};
    stage_desc.cfg         = committed_q;
    if (abort) begin
      stage_desc.discard   = 1'b1;
      stage_desc.frame_end = 1'b1;
      stage_desc.cause     = event_cause;
      stage_desc.shots     = shots_q;
    end else begin
      stage_desc.frame_end = in_user_q.line_end && row_last;
      stage_desc.line_end  = in_user_q.line_end;
      stage_desc.shots     = shots_q + SHOTS_W'(1);
    end
  end

  // Push stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_stage_q      <= 1'b0;
      hit_stage_q        <= 1'b0;
      desc_stage_q       <= 1'b0;
      desc_stage_abort_q <= 1'b0;
    end else begin
      entry_stage_q      <= entry_push;
      hit_stage_q        <= beat_push && hit_accept;
      desc_stage_q       <= desc_push;
      desc_stage_abort_q <= abort;
    end
  end

  // The data registers load on any beat or frame, not on the late push decision
  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      lane_stage_q <= in_lane_q;
      bin_stage_q  <= BIN_W'(in_time_q >> bin_shift);
    end
    if (in_frame) begin
      desc_stage_data_q <= stage_desc;
    end
  end

  // Entry of the push stage. Every seal pushes a descriptor in the same cycle.
  always_comb begin
    stage_entry      = '0;
    stage_entry.hit  = hit_stage_q;
    stage_entry.seal = desc_stage_q;
    if (hit_stage_q) begin
      stage_entry.lane = lane_stage_q;
      stage_entry.bin  = bin_stage_q;
    end
  end

  // A group end's own counts are in count_now by now. An abort takes the counts up to
  // the beat before, because its beat is either dropped or opens the next frame.
  always_comb begin
    desc_push_data       = desc_stage_data_q;
    desc_push_data.stats = in_stats_t'(desc_stage_abort_q ? count_q : count_now);
  end

  bsu_hist_hit_fifo #(
      .DEPTH(HIT_FIFO_DEPTH)
  ) u_hit_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (entry_stage_q),
      .data_i (stage_entry),
      .pop_i  (entry_pop_i),
      .data_o (entry_o),
      .empty_o(hit_empty),
      .count_o(hit_count)
  );

  assign desc_pop = entry_pop_i && entry_o.seal;

  bsu_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_FIFO_DEPTH)
  ) u_desc_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (desc_stage_q),
      .data_i (desc_push_data),
      .full_o (desc_full),
      .pop_i  (desc_pop),
      .data_o (entry_desc_o),
      .empty_o(desc_empty),
      .count_o(desc_count)
  );

  assign entry_valid_o = !hit_empty;

  // Events and status, a cycle behind the check so that they meet the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_cause_q <= CAUSE_NONE;
      in_frame_q    <= 1'b0;
      discarding_q  <= 1'b0;
    end else begin
      event_valid_q <= (event_cause != CAUSE_NONE);
      event_cause_q <= event_cause;
      in_frame_q    <= in_frame;
      discarding_q  <= (state_q == STATE_DISCARD);
    end
  end

  assign event_valid_o = event_valid_q;
  assign event_cause_o = event_cause_q;
  assign in_frame_o    = in_frame_q;
  assign discarding_o  = discarding_q;

  // Queue rules
  assign hit_level  = hit_count + HIT_LEVEL_W'(entry_stage_q);
  assign desc_level = desc_count + DESC_LEVEL_W'(desc_stage_q);

  `BSU_ASSERT(a_hit_reserve, (beat_push || start_accept) |-> (hit_level < HIT_LEFT_LEVEL), clk_i,
              rst_ni)
  `BSU_ASSERT(a_desc_reserve,
              (seal_push || (abort && start_accept)) |-> (desc_level < DESC_LEFT_LEVEL), clk_i,
              rst_ni)
  `BSU_ASSERT(a_desc_no_overflow, desc_stage_q |-> !desc_full, clk_i, rst_ni)
  `BSU_ASSERT(a_one_desc_push, !(abort && seal_push), clk_i, rst_ni)
  `BSU_ASSERT(a_frame_leaves_place,
              in_frame |-> (32'(hit_level) < HIT_FIFO_DEPTH) && (32'(desc_level) < DESC_FIFO_DEPTH),
              clk_i, rst_ni)
  `BSU_ASSERT(a_shared_entry_is_start, (abort && beat_push) |-> start_accept, clk_i, rst_ni)
  `BSU_ASSERT(a_pop_valid, entry_pop_i |-> entry_valid_o, clk_i, rst_ni)
  `BSU_ASSERT(a_seal_in_entry, (desc_stage_q || hit_stage_q) |-> entry_stage_q, clk_i, rst_ni)
  `BSU_ASSERT(a_seal_has_desc, (entry_valid_o && entry_o.seal) |-> !desc_empty, clk_i, rst_ni)

  // Commit
  `BSU_ASSERT(a_commit_on_start,
              commit_o |-> (in_valid_q && enable_i && in_user_q.frame_start && start_room), clk_i,
              rst_ni)
  `BSU_ASSERT(a_committed_stable, !commit_o |=> $stable(committed_q), clk_i, rst_ni)
  `BSU_ASSERT(
      a_commit_cols,
      commit_o |-> (shadow_i.cols >= GEOM_W'(GROUP)) && (shadow_i.cols <= GEOM_W'(MAX_COLS)) && (shadow_i.cols[GROUP_SHIFT-1:0] == '0),
      clk_i, rst_ni)
  `BSU_ASSERT(a_commit_rows,
              commit_o |-> (shadow_i.rows >= GEOM_W'(1)) && (32'(shadow_i.rows) <= MAX_ROWS),
              clk_i, rst_ni)

  // Framing
  `BSU_ASSERT(a_one_event_source, $onehot0({disable_abort, start_seen, frame_beat, long_frame}),
              clk_i, rst_ni)
  `BSU_ASSERT(a_abort_in_frame, abort |-> in_frame, clk_i, rst_ni)
  `BSU_ASSERT(a_abort_has_cause, abort |-> (event_cause != CAUSE_NONE), clk_i, rst_ni)
  `BSU_ASSERT(a_group_in_line, in_frame |-> (group_q <= last_group_q), clk_i, rst_ni)
  `BSU_ASSERT(a_row_in_frame, in_frame |-> (row_q <= last_row_q), clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_outputs_known, {commit_o, event_valid_o, entry_valid_o}, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_pushes_known, {abort, beat_push, seal_push}, clk_i, rst_ni)

  // Cover points
  `BSU_COVER(cov_truncation_with_hit, start_accept && in_frame && hit_accept, clk_i, rst_ni)
  `BSU_COVER(cov_hist_refused_start, start_seen && !start_room, clk_i, rst_ni)
  `BSU_COVER(cov_overflow_group_end, overflow && ends_group, clk_i, rst_ni)
  `BSU_COVER(cov_too_many_shots, too_many_shots, clk_i, rst_ni)
  `BSU_COVER(cov_hist_disable_with_beat, disable_abort && in_valid_q, clk_i, rst_ni)
  `BSU_COVER(cov_commit, commit_o, clk_i, rst_ni)
  `BSU_COVER(cov_hist_watch_ended, in_valid_q && (state_q == STATE_COMPLETE) && !enable_i, clk_i,
             rst_ni)

endmodule
