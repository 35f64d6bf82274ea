// Aggressor classifier and pixel FIFO of one head.
// We register each beat, mark its echo saturated, look up the intensity and
// gather the pixel's echoes together with its strongest aggressor. At pixel
// end the pixel enters the FIFO. An abort drops the partial pixel and leaves a
// marker entry, which waits in a pending register when the FIFO is full.

`include "bsu_assert.svh"

module bsu_classifier
  import bsu_pkg::*;
#(
    parameter int unsigned ECHOES = 3
) (
    input  logic                                           clk_i,
    // The assertions sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic                                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                           beat_valid_i,
    input  ingress_beat_t                                  beat_i,
    input  logic                                           abort_valid_i,
    input  cause_e                                         abort_cause_i,
    input  class_cfg_t                                     cfg_i,
    output logic                                           pixel_room_o,
    output logic          [$clog2(PIXEL_FIFO_DEPTH+1)-1:0] pixel_level_o,
    output logic                                           pix_valid_o,
    input  logic                                           pix_ready_i,
    output pixel_hdr_t                                     pix_hdr_o,
    output center_word_t  [                    ECHOES-1:0] pix_echoes_o
);

  localparam int unsigned ENTRY_W = $bits(pixel_hdr_t) + ECHOES * CENTER_W;
  localparam int unsigned LEVEL_W = $clog2(PIXEL_FIFO_DEPTH + 1);

  typedef struct packed {
    pixel_hdr_t                hdr;
    center_word_t [ECHOES-1:0] echoes;
  } entry_t;

  // Input register
  logic                            beat_valid_q;
  ingress_beat_t                   beat_q;
  logic                            abort_valid_q;
  cause_e                          abort_cause_q;

  // Pixel under construction
  center_word_t  [     ECHOES-1:0] slots_q;
  center_word_t  [     ECHOES-1:0] slots_d;
  summary_t                        best_q;
  summary_t                        best_d;
  logic                            pixel_start_q;
  logic                            pixel_start_d;

  // Pending abort marker
  logic                            pending_q;
  logic                            pending_d;
  cause_e                          pending_cause_q;
  cause_e                          pending_cause_d;

  // Classification
  logic                            saturated;
  logic          [INTENSITY_W-1:0] intensity;
  center_word_t                    word;
  center_word_t  [     ECHOES-1:0] slots_base;
  center_word_t  [     ECHOES-1:0] slots_next;
  summary_t                        best_base;
  summary_t                        best_next;
  logic                            pixel_start_next;

  // FIFO side
  logic                            pixel_done;
  logic                            entry_valid;
  entry_t                          entry;
  entry_t                          pending_entry;
  entry_t                          push_entry;
  entry_t                          head_entry;
  logic                            push;
  logic                            pop;
  logic                            fifo_full;
  logic                            fifo_empty;
  logic          [    LEVEL_W-1:0] fifo_level;
  logic          [     ECHOES-1:0] push_saturated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q  <= 1'b0;
      abort_valid_q <= 1'b0;
      abort_cause_q <= CAUSE_NONE;
    end else begin
      beat_valid_q  <= beat_valid_i;
      abort_valid_q <= abort_valid_i;
      abort_cause_q <= abort_valid_i ? abort_cause_i : CAUSE_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      beat_q <= beat_i;
    end
  end

  // Saturation and intensity
  assign saturated = beat_q.echo.valid &&
                     (beat_q.echo.pileup || ((beat_q.echo.amp >= cfg_i.amp_sat) &&
                                             (beat_q.echo.width >= cfg_i.width_sat)));
  assign intensity = cfg_i.itable[beat_q.echo.width];
  assign word = '{saturated: saturated, echo: beat_q.echo};

  // Merge the beat into the pixel. An abort empties the pixel first, so a
  // frame-start beat of the same cycle opens a clean one.
  always_comb begin
    slots_base       = abort_valid_q ? '0 : slots_q;
    best_base        = abort_valid_q ? '0 : best_q;
    slots_next       = slots_base;
    best_next        = best_base;
    pixel_start_next = abort_valid_q ? 1'b0 : pixel_start_q;
    if (beat_valid_q) begin
      for (int unsigned i = 0; i < ECHOES; i++) begin
        if (beat_q.echo_index == ECHO_IDX_W'(i)) begin
          slots_next[i] = word;
        end
      end
      // Strictly greater, so the earlier beat keeps a tie
      if (saturated && (!best_base.present || (intensity > best_base.intensity))) begin
        best_next = '{
            present: 1'b1,
            source: beat_q.echo.pileup ? SAT_SRC_PILEUP : SAT_SRC_THRESHOLD,
            range: beat_q.echo.range,
            intensity: intensity
        };
      end
      pixel_start_next = pixel_start_next || beat_q.frame_start;
    end
  end

  assign pixel_done    = beat_valid_q && beat_q.pixel_end;
  assign entry_valid   = abort_valid_q || pixel_done;

  assign slots_d       = pixel_done ? '0 : slots_next;
  assign best_d        = pixel_done ? '0 : best_next;
  assign pixel_start_d = pixel_done ? 1'b0 : pixel_start_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q       <= '0;
      best_q        <= '0;
      pixel_start_q <= 1'b0;
    end else begin
      slots_q       <= slots_d;
      best_q        <= best_d;
      pixel_start_q <= pixel_start_d;
    end
  end

  // Entry of this cycle; an abort-only entry carries nothing else
  always_comb begin
    entry                 = '0;
    entry.hdr.abort_valid = abort_valid_q;
    entry.hdr.abort_cause = abort_cause_q;
    if (pixel_done) begin
      entry.hdr.pixel_valid = 1'b1;
      entry.hdr.frame_start = pixel_start_next;
      entry.hdr.frame_end   = beat_q.frame_end;
      entry.hdr.line_end    = beat_q.line_end;
      entry.hdr.row         = beat_q.row;
      entry.hdr.col         = beat_q.col;
      entry.hdr.summary     = best_next;
      entry.echoes          = slots_next;
    end
  end

  always_comb begin
    pending_entry                 = '0;
    pending_entry.hdr.abort_valid = 1'b1;
    pending_entry.hdr.abort_cause = pending_cause_q;
  end

  // An entry that meets a full FIFO can only be an abort marker, because
  // pixel_room_o kept pixels out until there was space for them. Nothing else
  // arrives while the marker waits: the ingress starts no frame without room.
  assign push            = (pending_q || entry_valid) && !fifo_full;
  assign push_entry      = pending_q ? pending_entry : entry;
  assign pending_d       = (pending_q || entry_valid) && fifo_full;
  assign pending_cause_d = pending_q ? pending_cause_q : abort_cause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= 1'b0;
      pending_cause_q <= CAUSE_NONE;
    end else begin
      pending_q       <= pending_d;
      pending_cause_q <= pending_cause_d;
    end
  end

  // The ingress asks for room at every pixel end and frame start. A pixel
  // leaving it now is pushed next cycle, so it needs the pending register empty
  // and a slot beyond the entry in our input register.
  assign pixel_room_o = !pending_q &&
                        ((fifo_level + LEVEL_W'(entry_valid)) < LEVEL_W'(PIXEL_FIFO_DEPTH));

  bsu_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(PIXEL_FIFO_DEPTH)
  ) u_pixel_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (push_entry),
      .full_o (fifo_full),
      .pop_i  (pop),
      .data_o (head_entry),
      .empty_o(fifo_empty),
      .count_o(fifo_level)
  );

  assign pixel_level_o = fifo_level;
  assign pix_valid_o   = !fifo_empty;
  assign pop           = pix_valid_o && pix_ready_i;
  assign pix_hdr_o     = head_entry.hdr;
  assign pix_echoes_o  = head_entry.echoes;

  for (genvar i = 0; i < ECHOES; i++) begin : g_saturated
    assign push_saturated[i] = push_entry.echoes[i].saturated;
  end

  `BSU_ASSERT(a_entry_kind, push |-> (push_entry.hdr.pixel_valid || push_entry.hdr.abort_valid),
              clk_i, rst_ni)
  `BSU_ASSERT(a_summary_needs_saturation,
              (push && push_entry.hdr.summary.present) |-> (|push_saturated), clk_i, rst_ni)
  `BSU_ASSERT(a_saturation_has_summary,
              (push && (|push_saturated)) |-> push_entry.hdr.summary.present, clk_i, rst_ni)
  `BSU_ASSERT(a_pixel_never_held, pixel_done |-> (!pending_q && !fifo_full), clk_i, rst_ni)
  `BSU_ASSERT(a_nothing_behind_pending, entry_valid |-> !pending_q, clk_i, rst_ni)
  `BSU_ASSERT(a_abort_only_with_start, (abort_valid_q && beat_valid_q) |-> beat_q.frame_start,
              clk_i, rst_ni)
  `BSU_ASSERT(a_open_slots_empty,
              (beat_valid_q && !abort_valid_q && (beat_q.echo_index == '0)) |-> (slots_q == '0),
              clk_i, rst_ni)
  `BSU_ASSERT(a_open_summary_empty,
              (beat_valid_q && !abort_valid_q && (beat_q.echo_index == '0)) |-> (best_q == '0),
              clk_i, rst_ni)
  `BSU_ASSERT(a_open_without_start,
              (beat_valid_q && !abort_valid_q && (beat_q.echo_index == '0)) |-> !pixel_start_q,
              clk_i, rst_ni)
  `BSU_ASSERT(a_pix_held, (pix_valid_o && !pix_ready_i) |=> (pix_valid_o && $stable(pix_hdr_o)
                          && $stable(pix_echoes_o)), clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_controls_known, {pixel_room_o, pix_valid_o, push}, clk_i, rst_ni)

  // Cover points
  `BSU_COVER(cov_marker_waits, pending_q, clk_i, rst_ni)
  `BSU_COVER(cov_abort_with_start, abort_valid_q && beat_valid_q, clk_i, rst_ni)
  `BSU_COVER(cov_intensity_tie,
             beat_valid_q && saturated && best_base.present && (intensity == best_base.intensity),
             clk_i, rst_ni)

endmodule
