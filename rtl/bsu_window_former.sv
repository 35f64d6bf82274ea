// We turn one head's pixel stream into window columns. Every pixel reads its column
// word from the line store and then writes its own summary and center words into
// the slots that two ring pointers name, and the words read reach bsu_window_regs
// in issue order through a short step queue. After a frame's last line
// bsu_window_flush sweeps the line store R more times, and the next frame's first
// R rows are written behind the sweeps. A frame's first rows also stream in before
// its frame bank is free, and only row R waits for the bank. An abort that meets a
// flush waits in bsu_window_park until the flush's own marker is queued.

`include "bsu_assert.svh"

module bsu_window_former
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned HEAD          = 0,
    parameter int unsigned MAX_COLS      = 512,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2,
    parameter int unsigned LS_WORD_W     = 304
) (
    input logic clk_i,
    // The assertions' disable condition reads the reset, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Pixel FIFO
    input  logic                      pix_valid_i,
    output logic                      pix_ready_o,
    input  pixel_hdr_t                pix_hdr_i,
    input  center_word_t [ECHOES-1:0] pix_echoes_i,

    // Line store
    output logic                 ls_req_o,
    output logic                 ls_we_o,
    output logic [    COL_W-1:0] ls_addr_o,
    output logic [LS_WORD_W-1:0] ls_wdata_o,
    output logic [LS_WORD_W-1:0] ls_wmask_o,
    input  logic                 ls_gnt_i,
    input  logic                 ls_rvalid_i,
    input  logic [LS_WORD_W-1:0] ls_rdata_i,

    // Frame banks
    input  bank_cfg_t [1:0] bank_i,
    output logic            start_load_o,
    input  geom_t           start_geom_i,
    output logic            bank_load_o,
    output logic            bank_load_parity_o,

    // Jobs and end-of-frame token
    output logic                                 final_valid_o,
    input  logic                                 final_ready_i,
    output job_t                                 final_job_o,
    output summary_t     [ LANES-1:0]            final_lanes_o,
    output center_word_t [ECHOES-1:0]            final_echoes_o,
    output logic                                 early_valid_o,
    input  logic                                 early_ready_i,
    output job_t                                 early_job_o,
    output summary_t     [       1:0][LANES-1:0] early_lanes_o,
    output center_word_t [ECHOES-1:0]            early_echoes_o,
    output logic                                 eof_valid_o,
    input  logic                                 eof_ready_i,
    output eof_t                                 eof_o,
    input  logic                                 eof_done_i,
    input  logic                                 eof_done_parity_i,
    input  logic                                 eof_done_work_i
);

  localparam int unsigned R = KERNEL_RADIUS;
  localparam int unsigned SPAN = 2 * R + 1;
  localparam int unsigned SUM_SLOTS = 2 * R;
  localparam int unsigned CTR_SLOTS = R;
  localparam int unsigned SUM_PTR_W = $clog2(SUM_SLOTS);
  localparam int unsigned CTR_PTR_W = (CTR_SLOTS > 1) ? $clog2(CTR_SLOTS) : 1;
  localparam int unsigned SWEEP_W = $clog2(R + 1);
  // Four entries cover the two-cycle read return and a scheduler that answers a
  // cycle late. A lone head gets a line-store slot every cycle, and at P = 2
  // it needs every one of them, so a slot lost to a full queue is never made
  // up. We give it eight entries, which ride out a burst of engine work as
  // long as four entries do at two heads. The pointers wrap on their own.
  localparam int unsigned STEP_DEPTH = (NUM_HEADS == 1) ? 8 : 4;
  localparam int unsigned IDX_W = $clog2(STEP_DEPTH);
  localparam int unsigned COUNT_Q_W = $clog2(STEP_DEPTH + 1);
  // Jobs of window positions waiting for the engine. A position's final takes a
  // cycle per echo and its early work two, and the window moves on while they
  // wait. While a narrow frame's first R rows come at the rate rule's second
  // bound, the sweeps need nearly every line-store slot and the heads' flushed
  // centers together reach the engine about once a cycle, so the queue must take
  // the engine's backlog from a burst of flushed centers at the burst limit on
  // every head at once, on top of a steady load at the engine budget. The queue
  // counts positions, not cycles, and a lone one-echo center spreads its three
  // cycles over two positions. The depths are the fewest that kept the sweeps on
  // time in simulation with such bursts (7, 6, 7 and 9 entries at one to four
  // heads), plus one entry of margin.
  function automatic int unsigned job_depth(input int unsigned heads);
    case (heads)
      1: return 8;
      2: return 7;
      3: return 8;
      default: return 10;
    endcase
  endfunction

  localparam int unsigned JOB_DEPTH = job_depth(NUM_HEADS);
  // Aborts that meet a flush are parked until its own marker is queued. Eight
  // is a pixel FIFO's worth, and a ninth abort in one flush forces the sweeps.
  localparam int unsigned PARK_DEPTH = 8;

  typedef center_word_t [ECHOES-1:0] centers_t;
  typedef summary_t [SPAN-1:0] column_t;

  // Column word in the line store, summary slots in the low bits
  typedef struct packed {
    centers_t [CTR_SLOTS-1:0] centers;
    summary_t [SUM_SLOTS-1:0] summaries;
  } line_word_t;

  typedef enum logic [1:0] {
    STEP_COLUMN = 2'd0,
    STEP_EOF    = 2'd1,
    STEP_ABORT  = 2'd2
  } step_kind_e;

  typedef struct packed {
    step_kind_e        kind;
    logic              line_end;
    logic              parity;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    cause_e            cause;
    logic              row_r_seen;
    logic [STAT_W-1:0] echoes_in;
    logic [STAT_W-1:0] sat_pixels;
  } step_t;

  typedef struct packed {
    logic [IDX_W-1:0]     index;
    logic [SUM_PTR_W-1:0] sum_base;
    logic [CTR_PTR_W-1:0] ctr_slot;
    logic [SUM_SLOTS-1:0] rows_in;
  } read_tag_t;

  function automatic logic [CTR_PTR_W-1:0] ctr_next(input logic [CTR_PTR_W-1:0] slot,
                                                    input logic [CTR_PTR_W-1:0] offset);
    return (CTR_SLOTS == 1) ? '0 : slot + offset;
  endfunction

  function automatic logic [ECHO_CNT_W-1:0] valid_echoes(input centers_t centers);
    logic [ECHO_CNT_W-1:0] count;
    count = '0;
    for (int unsigned e = 0; e < ECHOES; e++) begin
      count += ECHO_CNT_W'(centers[e].echo.valid);
    end
    return count;
  endfunction

  if ($bits(line_word_t) != LS_WORD_W) begin : g_word_check
    $error("LS_WORD_W does not match the column word layout");
  end

  // Pixel side state

  logic                       parity_q;
  logic                       in_frame_q;
  logic                       row_r_seen_q;
  logic      [ SUM_PTR_W-1:0] sum_ptr_q;
  logic      [ CTR_PTR_W-1:0] ctr_ptr_q;
  logic                       start_parity_q;
  logic      [ SUM_PTR_W-1:0] start_sum_ptr_q;
  logic      [ CTR_PTR_W-1:0] start_ctr_ptr_q;
  logic      [    STAT_W-1:0] echoes_in_q;
  logic      [    STAT_W-1:0] sat_pixels_q;
  logic      [    STAT_W-1:0] echoes_in_d;
  logic      [    STAT_W-1:0] sat_pixels_d;
  logic                       abort_done_q;
  logic                       read_done_q;
  logic      [           1:0] busy_q;
  logic                       load_pending_q;

  // Pixel written last cycle, for the statistics and the flush steps
  logic                       stat_valid_q;
  logic                       stat_start_q;
  logic                       stat_first_q;
  logic                       stat_end_q;
  logic                       stat_done_q;
  logic      [ECHO_CNT_W-1:0] stat_echoes_q;
  logic                       stat_sat_q;

  // Aborts parked behind a flush
  logic                       late_q;
  logic                       park_full;
  logic                       late_parity;
  cause_e                     late_cause;
  logic                       late_row_r_seen;
  logic      [    STAT_W-1:0] late_echoes_in;
  logic      [    STAT_W-1:0] late_sat_pixels;
  step_t                      late_step;
  logic                       late_alloc;

  // Flush sweeps. The flush's registers keep their names on this side, so the
  // checks and the testbenches find them where they always were.
  logic                       flush_q;
  logic                       flush_parity_q;
  logic      [   COUNT_W-1:0] flush_rows;
  logic      [ SUM_PTR_W-1:0] flush_sum_ptr_q;
  logic      [ CTR_PTR_W-1:0] flush_ctr_ptr_q;
  logic      [   SWEEP_W-1:0] sweep_q;
  logic      [     COL_W-1:0] sweep_col_q;
  logic                       sweep_last_col;
  logic                       flush_req_q;
  logic                       flush_read_gnt;
  logic                       flush_close;
  logic      [    STAT_W-1:0] flush_echoes_q;
  logic      [    STAT_W-1:0] flush_sat_q;

  // Step queue
  step_t     [STEP_DEPTH-1:0] step_q;
  column_t   [STEP_DEPTH-1:0] column_q;
  centers_t  [STEP_DEPTH-1:0] centers_q;
  logic      [STEP_DEPTH-1:0] filled_q;
  logic      [     IDX_W-1:0] head_q;
  logic      [     IDX_W-1:0] tail_q;
  logic      [ COUNT_Q_W-1:0] count_q;
  logic                       queue_room;
  logic                       queue_room_after;
  logic                       queue_room_next;
  read_tag_t                  tag_d;
  read_tag_t [           1:0] tag_q;
  logic      [           1:0] tag_valid_q;

  // Head entry decode
  logic                       abort_pending;
  logic                       pixel_pending;
  logic                       pixel_due;
  logic                       center_row;
  logic                       swept;
  logic                       pixel_go;
  logic                       pix_req;
  logic                       pix_read;
  logic                       pix_read_gnt;
  logic                       pix_write_gnt;
  logic                       abort_now;
  logic                       abort_park;
  logic                       abort_go;
  logic                       rewind;
  step_t                      abort_step;
  logic                       frame_done;
  logic                       waits_on_flush;
  logic      [ECHO_CNT_W-1:0] pix_echo_count;
  logic      [ SUM_PTR_W-1:0] sum_ptr_next;
  logic      [ CTR_PTR_W-1:0] ctr_ptr_next;
  geom_t                      geom;

  // Queue traffic
  logic                       alloc;
  step_t                      alloc_step;
  summary_t                   alloc_summary;
  logic                       step_valid;
  logic                       step_pop;
  logic                       close_valid;
  logic                       close_parity;

  assign geom = load_pending_q ? start_geom_i : bank_i[parity_q].geom;
  assign queue_room = (32'(count_q) < STEP_DEPTH);
  assign queue_room_after = queue_room || step_pop;
  assign queue_room_next = (32'(count_q) + 1 < STEP_DEPTH + 32'(step_pop));
  assign pix_echo_count = valid_echoes(pix_echoes_i);
  assign sum_ptr_next = sum_ptr_q + 1'b1;
  assign ctr_ptr_next = ctr_next(ctr_ptr_q, CTR_PTR_W'(1));

  // Pixel side

  assign abort_pending = pix_valid_i && pix_hdr_i.abort_valid && !abort_done_q;
  assign pixel_pending = pix_valid_i && pix_hdr_i.pixel_valid && !abort_pending;
  assign center_row = (32'(pix_hdr_i.row) >= R);

  always_comb begin
    if (pix_hdr_i.frame_start) begin
      pixel_go = swept;
    end else if (center_row) begin
      pixel_go = !flush_q && !late_q && !load_pending_q && (read_done_q || queue_room);
    end else begin
      pixel_go = swept;
    end
  end

  assign pix_req = pixel_pending && pixel_go && !flush_req_q;
  assign pix_read = center_row && !read_done_q;
  assign pix_read_gnt = pix_req && pix_read && ls_gnt_i;
  assign pix_write_gnt = pix_req && !pix_read && ls_gnt_i;
  // An abort that meets a flush can only be of a frame below row R, which owns
  // no step. We park its marker and queue it behind the flush's own, so the
  // next frame can stream in behind the sweeps meanwhile. Parked markers leave
  // in arrival order once the flush has closed, and center rows wait for them.
  // An abort right after a frame's last write waits for the flush to be set up
  // and parks, because a marker queued ahead of the sweeps would clear the
  // flushed frame's window.
  assign abort_now = abort_pending && !stat_end_q && !flush_q && !late_q && queue_room;
  assign abort_park = abort_pending && flush_q && !park_full;
  assign abort_go = abort_now || abort_park;
  assign rewind = abort_go && in_frame_q && !row_r_seen_q;
  assign pixel_due = pix_valid_i && pix_hdr_i.pixel_valid && (!abort_pending || abort_go);
  assign late_alloc = late_q && !flush_q && queue_room;
  assign frame_done = pix_write_gnt && pix_hdr_i.frame_end;

  assign waits_on_flush = flush_q && ((abort_pending && park_full) ||
                                      (pixel_pending && (center_row || !swept)));

  assign pix_ready_o = pix_write_gnt || (abort_go && !pix_hdr_i.pixel_valid);
  assign start_load_o = pix_write_gnt && pix_hdr_i.frame_start;

  // Entry progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_done_q <= 1'b0;
      read_done_q  <= 1'b0;
    end else if (pix_ready_o) begin
      abort_done_q <= 1'b0;
      read_done_q  <= 1'b0;
    end else begin
      if (abort_go) abort_done_q <= 1'b1;
      if (pix_read_gnt) read_done_q <= 1'b1;
    end
  end

  // Frame, parity and ring pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q        <= 1'b0;
      in_frame_q      <= 1'b0;
      row_r_seen_q    <= 1'b0;
      sum_ptr_q       <= '0;
      ctr_ptr_q       <= '0;
      start_parity_q  <= 1'b0;
      start_sum_ptr_q <= '0;
      start_ctr_ptr_q <= '0;
    end else if (abort_go) begin
      in_frame_q <= 1'b0;
      // Aborted before any job: hand parity and slots back to the next frame.
      if (rewind) begin
        parity_q  <= start_parity_q;
        sum_ptr_q <= start_sum_ptr_q;
        ctr_ptr_q <= start_ctr_ptr_q;
      end
    end else if (pix_write_gnt) begin
      if (pix_hdr_i.frame_start) begin
        parity_q        <= !parity_q;
        in_frame_q      <= 1'b1;
        row_r_seen_q    <= 1'b0;
        start_parity_q  <= parity_q;
        start_sum_ptr_q <= sum_ptr_q;
        start_ctr_ptr_q <= ctr_ptr_q;
      end
      if (center_row) row_r_seen_q <= 1'b1;
      if (pix_hdr_i.line_end) begin
        sum_ptr_q <= sum_ptr_next;
        ctr_ptr_q <= ctr_ptr_next;
      end
      if (pix_hdr_i.frame_end) in_frame_q <= 1'b0;
    end
  end

  // Frame statistics. A pixel is counted in the cycle after its write, which
  // keeps the pixel FIFO read out of the counters' carry chains. The flush reads
  // the counters a cycle later still, and an abort in the counting cycle takes
  // the sums that are being written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q  <= 1'b0;
      stat_start_q  <= 1'b0;
      stat_first_q  <= 1'b0;
      stat_end_q    <= 1'b0;
      stat_done_q   <= 1'b0;
      stat_echoes_q <= '0;
      stat_sat_q    <= 1'b0;
    end else begin
      stat_valid_q  <= pix_write_gnt;
      stat_start_q  <= pix_hdr_i.frame_start;
      stat_first_q  <= (pix_hdr_i.col == '0);
      stat_end_q    <= frame_done;
      stat_done_q   <= stat_end_q;
      stat_echoes_q <= pix_echo_count;
      stat_sat_q    <= pix_hdr_i.summary.present;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echoes_in_q  <= '0;
      sat_pixels_q <= '0;
    end else if (stat_valid_q) begin
      echoes_in_q  <= echoes_in_d;
      sat_pixels_q <= sat_pixels_d;
    end
  end

  assign echoes_in_d  = (stat_start_q ? '0 : echoes_in_q) + STAT_W'(stat_echoes_q);
  assign sat_pixels_d = (stat_start_q ? '0 : sat_pixels_q) + STAT_W'(stat_sat_q);

  // Bank load. The frame-start pixel only takes a copy of the committed set, and
  // the bank of the new parity is loaded from it once the frame that used that
  // bank has left the scorer. An abort before row R gives the parity back, and
  // its load is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pending_q <= 1'b0;
    end else if (start_load_o) begin
      load_pending_q <= 1'b1;
    end else if (bank_load_o || rewind) begin
      load_pending_q <= 1'b0;
    end
  end

  assign bank_load_o = load_pending_q && !busy_q[parity_q];
  assign bank_load_parity_o = parity_q;

  // Banks in use. A parity stays busy from the first job-bearing row of its
  // frame until that frame's token has left the scorer, or until the frame
  // closes without work.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (pix_write_gnt && center_row && (parity_q == p[0])) begin
          busy_q[p] <= 1'b1;
        end else if ((eof_done_i && eof_done_work_i && (eof_done_parity_i == p[0])) ||
                     (close_valid && (close_parity == p[0]))) begin
          busy_q[p] <= 1'b0;
        end
      end
    end
  end

  // Flush sweeps

  bsu_window_flush #(
      .KERNEL_RADIUS(KERNEL_RADIUS),
      .SUM_PTR_W    (SUM_PTR_W),
      .CTR_PTR_W    (CTR_PTR_W),
      .SWEEP_W      (SWEEP_W)
  ) u_flush (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bank_i            (bank_i),
      .in_frame_i        (in_frame_q),
      .parity_i          (parity_q),
      .cols_i            (geom.cols),
      .sum_ptr_i         (sum_ptr_q),
      .ctr_ptr_i         (ctr_ptr_q),
      .sum_ptr_next_i    (sum_ptr_next),
      .ctr_ptr_next_i    (ctr_ptr_next),
      .pix_row_i         (pix_hdr_i.row),
      .pix_col_i         (pix_hdr_i.col),
      .pix_line_end_i    (pix_hdr_i.line_end),
      .pixel_due_i       (pixel_due),
      .pixel_go_i        (pixel_go),
      .pix_req_i         (pix_req),
      .pix_write_gnt_i   (pix_write_gnt),
      .frame_done_i      (frame_done),
      .waits_on_flush_i  (waits_on_flush),
      .stat_valid_i      (stat_valid_q),
      .stat_start_i      (stat_start_q),
      .stat_first_i      (stat_first_q),
      .stat_end_i        (stat_end_q),
      .stat_done_i       (stat_done_q),
      .echoes_in_i       (echoes_in_q),
      .sat_pixels_i      (sat_pixels_q),
      .queue_room_i      (queue_room),
      .queue_room_after_i(queue_room_after),
      .queue_room_next_i (queue_room_next),
      .ls_gnt_i          (ls_gnt_i),
      .flush_o           (flush_q),
      .flush_parity_o    (flush_parity_q),
      .flush_rows_o      (flush_rows),
      .flush_sum_ptr_o   (flush_sum_ptr_q),
      .flush_ctr_ptr_o   (flush_ctr_ptr_q),
      .sweep_o           (sweep_q),
      .sweep_col_o       (sweep_col_q),
      .sweep_last_col_o  (sweep_last_col),
      .swept_o           (swept),
      .sweep_req_o       (flush_req_q),
      .sweep_gnt_o       (flush_read_gnt),
      .flush_close_o     (flush_close),
      .flush_echoes_o    (flush_echoes_q),
      .flush_sat_o       (flush_sat_q)
  );

  // Abort markers
  always_comb begin
    abort_step            = '0;
    abort_step.kind       = STEP_ABORT;
    abort_step.parity     = in_frame_q ? parity_q : !parity_q;
    abort_step.cause      = pix_hdr_i.abort_cause;
    abort_step.row_r_seen = in_frame_q && row_r_seen_q;
    if (in_frame_q) begin
      abort_step.echoes_in  = stat_valid_q ? echoes_in_d : echoes_in_q;
      abort_step.sat_pixels = stat_valid_q ? sat_pixels_d : sat_pixels_q;
    end
  end

  // Parked aborts
  bsu_window_park #(
      .DEPTH(PARK_DEPTH)
  ) u_park (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (abort_park),
      .push_parity_i(abort_step.parity),
      .push_cause_i (abort_step.cause),
      .push_row_r_i (abort_step.row_r_seen),
      .push_echoes_i(abort_step.echoes_in),
      .push_sat_i   (abort_step.sat_pixels),
      .full_o       (park_full),
      .pop_i        (late_alloc),
      .waiting_o    (late_q),
      .head_parity_o(late_parity),
      .head_cause_o (late_cause),
      .head_row_r_o (late_row_r_seen),
      .head_echoes_o(late_echoes_in),
      .head_sat_o   (late_sat_pixels)
  );

  always_comb begin
    late_step            = '0;
    late_step.kind       = STEP_ABORT;
    late_step.parity     = late_parity;
    late_step.cause      = late_cause;
    late_step.row_r_seen = late_row_r_seen;
    late_step.echoes_in  = late_echoes_in;
    late_step.sat_pixels = late_sat_pixels;
  end

  // Line store port

  always_comb begin
    line_word_t word;
    word = '0;
    for (int unsigned s = 0; s < SUM_SLOTS; s++) word.summaries[s] = pix_hdr_i.summary;
    for (int unsigned s = 0; s < CTR_SLOTS; s++) word.centers[s] = pix_echoes_i;
    ls_wdata_o = word;

    word = '0;
    word.summaries[sum_ptr_q] = '1;
    word.centers[ctr_ptr_q] = '1;
    ls_wmask_o = word;
  end

  assign ls_req_o = pix_req || flush_req_q;
  assign ls_we_o = pix_req && !pix_read;
  assign ls_addr_o = flush_req_q ? sweep_col_q : pix_hdr_i.col;

  // Step queue: entries are taken in issue order, and read data fills them later.
  // The free entry at the tail is written in every cycle with room, and the
  // issue decisions only move the pointers, so the pixel FIFO read does not
  // reach the payload's write enables. At most one source can allocate in a
  // given state, which lets flops choose what is written.
  assign alloc = pix_read_gnt || flush_read_gnt || abort_now || flush_close || late_alloc;

  always_comb begin
    alloc_step    = '0;
    alloc_summary = '0;
    tag_d         = '0;

    if (flush_req_q) begin
      alloc_step.kind     = STEP_COLUMN;
      alloc_step.line_end = sweep_last_col;
      alloc_step.parity   = flush_parity_q;
      alloc_step.row      = ROW_W'(flush_rows + COUNT_W'(sweep_q) - COUNT_W'(R));
      alloc_step.col      = sweep_col_q - COL_W'(R);
      tag_d.sum_base      = flush_sum_ptr_q + SUM_PTR_W'(sweep_q);
      tag_d.ctr_slot      = ctr_next(flush_ctr_ptr_q, CTR_PTR_W'(sweep_q));
      for (int unsigned i = 0; i < SUM_SLOTS; i++) begin
        tag_d.rows_in[i] = (i + 32'(sweep_q) < SUM_SLOTS);
      end
    end else if (flush_q) begin
      alloc_step.kind       = STEP_EOF;
      alloc_step.parity     = flush_parity_q;
      alloc_step.cause      = CAUSE_NONE;
      alloc_step.row_r_seen = 1'b1;
      alloc_step.echoes_in  = flush_echoes_q;
      alloc_step.sat_pixels = flush_sat_q;
    end else if (late_q) begin
      alloc_step = late_step;
    end else if (abort_pending) begin
      alloc_step = abort_step;
    end else begin
      alloc_step.kind     = STEP_COLUMN;
      alloc_step.line_end = pix_hdr_i.line_end;
      alloc_step.parity   = parity_q;
      alloc_step.row      = pix_hdr_i.row - ROW_W'(R);
      alloc_step.col      = pix_hdr_i.col - COL_W'(R);
      alloc_summary       = pix_hdr_i.summary;
      tag_d.sum_base      = sum_ptr_q;
      tag_d.ctr_slot      = ctr_ptr_q;
      for (int unsigned i = 0; i < SUM_SLOTS; i++) begin
        tag_d.rows_in[i] = (32'(pix_hdr_i.row) + i >= SUM_SLOTS);
      end
    end
    tag_d.index = tail_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      filled_q    <= '0;
      tag_q       <= '0;
      tag_valid_q <= '0;
    end else begin
      if (alloc) begin
        tail_q           <= tail_q + 1'b1;
        filled_q[tail_q] <= (alloc_step.kind != STEP_COLUMN);
      end
      if (ls_rvalid_i) begin
        filled_q[tag_q[1].index] <= 1'b1;
      end
      if (step_pop) begin
        head_q           <= head_q + 1'b1;
        filled_q[head_q] <= 1'b0;
      end
      count_q     <= count_q + COUNT_Q_W'(alloc) - COUNT_Q_W'(step_pop);

      tag_valid_q <= {tag_valid_q[0], alloc && (pix_read_gnt || flush_read_gnt)};
      tag_q       <= {tag_q[0], tag_d};
    end
  end

  // Queue payload, not reset
  always_ff @(posedge clk_i) begin
    if (queue_room) begin
      step_q[tail_q]           <= alloc_step;
      column_q[tail_q][SPAN-1] <= alloc_summary;
    end
    if (ls_rvalid_i) begin
      line_word_t word;
      word = ls_rdata_i;
      for (int unsigned i = 0; i < SUM_SLOTS; i++) begin
        column_q[tag_q[1].index][i] <= tag_q[1].rows_in[i] ?
            word.summaries[SUM_PTR_W'(tag_q[1].sum_base + SUM_PTR_W'(i))] : '0;
      end
      centers_q[tag_q[1].index] <= word.centers[tag_q[1].ctr_slot];
    end
  end

  assign step_valid = (count_q != '0) && filled_q[head_q];

  // Window and jobs

  bsu_window_regs #(
      .HEAD         (HEAD),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS),
      .JOB_DEPTH    (JOB_DEPTH)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_valid_i   (step_valid),
      .step_pop_o     (step_pop),
      .step_column_i  (step_q[head_q].kind == STEP_COLUMN),
      .step_abort_i   (step_q[head_q].kind == STEP_ABORT),
      .step_line_end_i(step_q[head_q].line_end),
      .step_parity_i  (step_q[head_q].parity),
      .step_row_i     (step_q[head_q].row),
      .step_col_i     (step_q[head_q].col),
      .step_cause_i   (step_q[head_q].cause),
      .step_row_r_i   (step_q[head_q].row_r_seen),
      .step_echoes_i  (step_q[head_q].echoes_in),
      .step_sat_i     (step_q[head_q].sat_pixels),
      .step_summary_i (column_q[head_q]),
      .step_centers_i (centers_q[head_q]),
      .close_valid_o  (close_valid),
      .close_parity_o (close_parity),
      .final_valid_o  (final_valid_o),
      .final_ready_i  (final_ready_i),
      .final_job_o    (final_job_o),
      .final_lanes_o  (final_lanes_o),
      .final_echoes_o (final_echoes_o),
      .early_valid_o  (early_valid_o),
      .early_ready_i  (early_ready_i),
      .early_job_o    (early_job_o),
      .early_lanes_o  (early_lanes_o),
      .early_echoes_o (early_echoes_o),
      .eof_valid_o    (eof_valid_o),
      .eof_ready_i    (eof_ready_i),
      .eof_o          (eof_o)
  );

  // Checks

`ifndef BSU_ASSERTIONS_OFF
  logic [$bits(pix_hdr_i)+$bits(pix_echoes_i)-1:0] pix_entry;
  logic                                            pixel_in_geom;
  logic [                                 COL_W:0] port_access;

  assign pix_entry = {pix_hdr_i, pix_echoes_i};
  assign pixel_in_geom = (32'(pix_hdr_i.col) < 32'(geom.cols)) &&
                         (32'(pix_hdr_i.col) < MAX_COLS) &&
                         (32'(pix_hdr_i.row) < 32'(geom.rows));
  assign port_access = {ls_we_o, ls_addr_o};
`endif

  // Pixel FIFO side
  `BSU_ASSERT(a_pix_hold, (pix_valid_i && !pix_ready_o) |=> (pix_valid_i && $stable(pix_entry)),
              clk_i, rst_ni)
  `BSU_ASSERT(a_pix_entry, pix_valid_i |-> (pix_hdr_i.abort_valid || pix_hdr_i.pixel_valid), clk_i,
              rst_ni)
  `BSU_ASSERT(a_start_out_of_frame, (pixel_pending && pix_hdr_i.frame_start) |-> !in_frame_q,
              clk_i, rst_ni)
  `BSU_ASSERT(a_pixel_in_frame, (pixel_pending && !pix_hdr_i.frame_start) |-> in_frame_q, clk_i,
              rst_ni)
  `BSU_ASSERT(a_pixel_in_geom, (pixel_pending && in_frame_q) |-> pixel_in_geom, clk_i, rst_ni)

  // Line store side
  `BSU_ASSERT(a_req_hold, (ls_req_o && !ls_gnt_i) |=> (ls_req_o && $stable(port_access)), clk_i,
              rst_ni)
  `BSU_ASSERT(a_write_in_line,
              (pix_req && ls_we_o && !pix_hdr_i.frame_start) |-> (32'(ls_addr_o) < 32'(geom.cols)),
              clk_i, rst_ni)
  `BSU_ASSERT(a_ring_range, (32'(sum_ptr_q) < SUM_SLOTS) && (32'(ctr_ptr_q) < CTR_SLOTS), clk_i,
              rst_ni)
  `BSU_ASSERT(a_read_return, ls_rvalid_i == tag_valid_q[1], clk_i, rst_ni)

  // Step queue
  `BSU_ASSERT(a_one_alloc, $onehot0({pix_read_gnt, flush_read_gnt, abort_now, flush_close,
                                     late_alloc}), clk_i, rst_ni)
  `BSU_ASSERT(a_queue_alloc, alloc |-> queue_room, clk_i, rst_ni)
  `BSU_ASSERT(
      a_alloc_column,
      (pix_read_gnt || flush_read_gnt) |-> ((alloc_step.kind == STEP_COLUMN) && (flush_read_gnt == flush_req_q)),
      clk_i, rst_ni)
  `BSU_ASSERT(a_alloc_abort, abort_now |-> (alloc_step == abort_step), clk_i, rst_ni)
  `BSU_ASSERT(a_alloc_eof, flush_close |-> (alloc_step.kind == STEP_EOF), clk_i, rst_ni)
  `BSU_ASSERT(a_alloc_late, late_alloc |-> (alloc_step == late_step), clk_i, rst_ni)
  `BSU_ASSERT(a_park_below_r, abort_park |-> !abort_step.row_r_seen, clk_i, rst_ni)
  `BSU_ASSERT(a_park_before_flush, frame_done |-> !late_q, clk_i, rst_ni)
  `BSU_ASSERT(a_park_before_jobs, pix_read_gnt |-> !late_q, clk_i, rst_ni)
  `BSU_ASSERT(a_queue_pop, step_pop |-> step_valid, clk_i, rst_ni)

  // Frames
  `BSU_ASSERT(a_flush_setup, stat_end_q |-> !pix_write_gnt, clk_i, rst_ni)
  `BSU_ASSERT(a_start_unloaded, start_load_o |-> !load_pending_q, clk_i, rst_ni)
  `BSU_ASSERT(a_center_loaded, (pix_write_gnt && center_row) |-> !load_pending_q, clk_i, rst_ni)
  `BSU_ASSERT(a_pending_in_frame, load_pending_q |-> (in_frame_q && !row_r_seen_q), clk_i, rst_ni)
  `BSU_ASSERT(a_bank_free, bank_load_o |-> !busy_q[bank_load_parity_o], clk_i, rst_ni)
  `BSU_ASSERT(a_done_busy, (eof_done_i && eof_done_work_i) |-> busy_q[eof_done_parity_i], clk_i,
              rst_ni)

  // Cases worth seeing
  `BSU_COVER(cov_write_behind_sweep, pix_write_gnt && flush_q, clk_i, rst_ni)
  `BSU_COVER(cov_abort_behind_flush, abort_park, clk_i, rst_ni)
  `BSU_COVER(c_abort_waits_park, abort_park && late_q, clk_i, rst_ni)
  `BSU_COVER(c_rewind, rewind, clk_i, rst_ni)
  `BSU_COVER(c_abort_no_pixel, abort_go && !in_frame_q, clk_i, rst_ni)
  `BSU_COVER(c_bank_wait, start_load_o && busy_q[!parity_q], clk_i, rst_ni)
  `BSU_COVER(c_center_waits_bank, pixel_pending && center_row && load_pending_q, clk_i, rst_ni)

`ifndef BSU_ASSERTIONS_OFF
  // Frame parities in order, from frame start to the window's close of that
  // frame. The flushed frame, the streaming one and every parked abort can be
  // open at once.
  localparam int unsigned TRACK_DEPTH = 16;
  localparam int unsigned TRACK_IDX_W = $clog2(TRACK_DEPTH);
  localparam int unsigned TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);

  logic [  TRACK_DEPTH-1:0] frame_parity;
  logic [  TRACK_IDX_W-1:0] frame_head;
  logic [  TRACK_IDX_W-1:0] frame_tail;
  logic [TRACK_COUNT_W-1:0] frame_count;
  logic                     frame_open;
  logic                     frame_open_parity;
  logic                     frame_shut;
  logic                     parity_ok;

  // An abort of a frame whose first pixel never arrived opens and shuts it at once.
  assign frame_open = start_load_o || (abort_go && !in_frame_q);
  assign frame_open_parity = !parity_q;
  assign frame_shut = step_pop && (step_q[head_q].kind != STEP_COLUMN);
  assign parity_ok = (frame_count != '0) && (final_job_o.parity == frame_parity[frame_head]) &&
                     (early_job_o.parity == frame_parity[frame_head]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_parity <= '0;
      frame_head   <= '0;
      frame_tail   <= '0;
      frame_count  <= '0;
    end else begin
      if (frame_open) begin
        frame_parity[frame_tail] <= frame_open_parity;
        frame_tail <= frame_tail + 1'b1;
      end
      if (frame_shut) frame_head <= frame_head + 1'b1;
      frame_count <= frame_count + TRACK_COUNT_W'(frame_open) - TRACK_COUNT_W'(frame_shut);
    end
  end

  `BSU_ASSERT(a_job_parity, (final_valid_o || early_valid_o) |-> parity_ok, clk_i, rst_ni)
  `BSU_ASSERT(a_track_room, frame_open |-> (32'(frame_count) < TRACK_DEPTH), clk_i, rst_ni)
`endif

endmodule
