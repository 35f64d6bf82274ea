// We sweep the line store R more times after a frame's last line, so the window
// regs can finish the centers of the last R rows without new input. The sweep
// columns are paced by credits that replay the speed of the frame's last line,
// and once the next frame streams a step balance (a small DDA) lets its pixels
// pay for them, so the sweeps end as that frame's row R-1 ends.

`include "bsu_assert.svh"

module bsu_window_flush
  import bsu_pkg::*;
#(
    parameter int unsigned KERNEL_RADIUS = 2,
    parameter int unsigned SUM_PTR_W     = $clog2(2 * KERNEL_RADIUS),
    parameter int unsigned CTR_PTR_W     = (KERNEL_RADIUS > 1) ? $clog2(KERNEL_RADIUS) : 1,
    parameter int unsigned SWEEP_W       = $clog2(KERNEL_RADIUS + 1)
) (
    input logic clk_i,
    // The assertions' disable condition reads the reset, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Frame banks, for the flushed frame's geometry
    input bank_cfg_t [1:0] bank_i,

    // Streaming frame, its width and ring slots
    input logic                 in_frame_i,
    input logic                 parity_i,
    input logic [  COUNT_W-1:0] cols_i,
    input logic [SUM_PTR_W-1:0] sum_ptr_i,
    input logic [CTR_PTR_W-1:0] ctr_ptr_i,
    input logic [SUM_PTR_W-1:0] sum_ptr_next_i,
    input logic [CTR_PTR_W-1:0] ctr_ptr_next_i,

    // Pixel at the FIFO output
    input logic [ROW_W-1:0] pix_row_i,
    input logic [COL_W-1:0] pix_col_i,
    input logic             pix_line_end_i,
    input logic             pixel_due_i,
    input logic             pixel_go_i,
    input logic             pix_req_i,
    input logic             pix_write_gnt_i,
    input logic             frame_done_i,
    input logic             waits_on_flush_i,

    // Pixel written last cycle and frame statistics
    input logic              stat_valid_i,
    input logic              stat_start_i,
    input logic              stat_first_i,
    input logic              stat_end_i,
    input logic              stat_done_i,
    input logic [STAT_W-1:0] echoes_in_i,
    input logic [STAT_W-1:0] sat_pixels_i,

    // Step queue room now, after this cycle's pop, and for two columns after it
    input logic queue_room_i,
    input logic queue_room_after_i,
    input logic queue_room_next_i,

    // Line store grant
    input logic ls_gnt_i,

    // Sweeps
    output logic                 flush_o,
    output logic                 flush_parity_o,
    output logic [  COUNT_W-1:0] flush_rows_o,
    output logic [SUM_PTR_W-1:0] flush_sum_ptr_o,
    output logic [CTR_PTR_W-1:0] flush_ctr_ptr_o,
    output logic [  SWEEP_W-1:0] sweep_o,
    output logic [    COL_W-1:0] sweep_col_o,
    output logic                 sweep_last_col_o,
    output logic                 swept_o,
    output logic                 sweep_req_o,
    output logic                 sweep_gnt_o,
    output logic                 flush_close_o,
    output logic [   STAT_W-1:0] flush_echoes_o,
    output logic [   STAT_W-1:0] flush_sat_o
);

  localparam int unsigned R = KERNEL_RADIUS;
  localparam int unsigned CTR_SLOTS = R;
  // Line times saturate near 11 ms. A slower head only gets a faster flush.
  localparam int unsigned LINE_TIME_W = 20;
  localparam int unsigned PACE_W = LINE_TIME_W + 1;
  localparam logic [PACE_W:0] LINE_LEFT_MIN = (PACE_W + 1)'(1) - (PACE_W + 1)'(1 << LINE_TIME_W);
  // The step balance runs from about -COLS^2 to R x COLS^2.
  localparam int unsigned DDA_W = 2 * COUNT_W + 1;
  // The pace and step accumulators add in two halves, and the carry out of the
  // low half enters the high half a cycle later, so no carry chain runs their
  // full width.
  localparam int unsigned PACE_LOW_W = PACE_W / 2;
  localparam int unsigned PACE_HIGH_W = PACE_W + 1 - PACE_LOW_W;
  localparam int unsigned DDA_LOW_W = DDA_W / 2;
  localparam int unsigned DDA_HIGH_W = DDA_W - DDA_LOW_W;

  // Sign of a split accumulator whose low half carried last cycle. The high half
  // never reaches its largest positive value, so a carry can only lift it from
  // all ones to zero.
  function automatic logic split_negative(input logic high_msb, input logic high_ones,
                                          input logic carry);
    return high_msb && !(high_ones && carry);
  endfunction

  // Flush state
  logic                    flush_q;
  logic                    flush_parity_q;
  logic  [  SUM_PTR_W-1:0] flush_sum_ptr_q;
  logic  [  CTR_PTR_W-1:0] flush_ctr_ptr_q;
  logic  [    SWEEP_W-1:0] sweep_q;
  logic  [      COL_W-1:0] sweep_col_q;
  logic  [    COUNT_W-1:0] flush_cols_q;
  logic  [      COL_W-1:0] flush_last_col_q;
  logic                    flush_req_q;
  logic                    flush_req_new_q;
  logic  [     STAT_W-1:0] flush_echoes_q;
  logic  [     STAT_W-1:0] flush_sat_q;

  // Pace credits
  logic  [       PACE_W:0] line_left_q;
  logic                    credit_q;
  logic  [       PACE_W:0] pace_back_q;
  logic  [ PACE_LOW_W-1:0] pace_low_q;
  logic  [PACE_HIGH_W-1:0] pace_high_q;
  logic                    pace_carry_q;

  // Step balance
  logic                    dda_on_q;
  logic  [      DDA_W-1:0] dda_earn_q;
  logic  [      DDA_W-1:0] dda_cost_q;
  logic  [      DDA_W-1:0] dda_net_q;
  logic  [  DDA_LOW_W-1:0] dda_low_q;
  logic  [ DDA_HIGH_W-1:0] dda_high_q;
  logic                    dda_carry_q;
  logic  [  DDA_LOW_W-1:0] dda_pair_low_q;
  logic  [ DDA_HIGH_W-1:0] dda_pair_high_q;
  logic                    dda_pair_carry_q;

  // Decode
  geom_t                   flush_geom;
  logic                    flush_reads_left;
  logic                    flush_paced;
  logic                    flush_paced_next;
  logic                    sweep_more;
  logic                    sweep_serves;
  logic                    flush_raise;
  logic                    flush_read_gnt;
  logic                    flush_close;
  logic                    sweep_last_col;
  logic                    swept;
  logic  [      ROW_W-1:0] next_row;
  logic  [      COL_W-1:0] next_col;
  logic                    next_swept;
  logic                    pace_tick;
  logic  [       PACE_W:0] line_back;
  logic  [       PACE_W:0] pace_step;
  logic  [   PACE_LOW_W:0] pace_low_sum;
  logic                    dda_start;
  logic                    dda_spend;
  logic  [      DDA_W-1:0] dda_step;
  logic  [    DDA_LOW_W:0] dda_low_sum;
  logic  [      DDA_W-1:0] dda_net;
  logic  [      DDA_W-1:0] dda_first;
  logic                    dda_wider;
  logic                    dda_ready;
  logic                    dda_pair_ready;
  logic  [    DDA_LOW_W:0] dda_pair_low_sum;

  assign flush_geom = bank_i[flush_parity_q].geom;

  // Sweep columns

  assign flush_reads_left = flush_q && (32'(sweep_q) < R);
  assign sweep_last_col = (sweep_col_q == flush_last_col_q);

  // A new row k below R may overwrite column c only after flush sweep k read it.
  // The flush is set up in the cycle after the frame's last write, and pixels
  // wait in that cycle, which at most reads the first sweep column.
  assign swept = !stat_end_i &&
                 (!flush_q || (32'(sweep_q) > 32'(pix_row_i)) ||
                  ((32'(sweep_q) == 32'(pix_row_i)) && (sweep_col_q > pix_col_i)));

  // Position that follows the pixel at the FIFO output
  assign next_row = pix_line_end_i ? pix_row_i + 1'b1 : pix_row_i;
  assign next_col = pix_line_end_i ? '0 : pix_col_i + 1'b1;
  assign next_swept = (32'(sweep_q) > 32'(next_row)) ||
                      ((32'(sweep_q) == 32'(next_row)) && (sweep_col_q > next_col));

  // Until the next frame starts, a sweep column needs a pace credit. Once it
  // streams, the step balance decides. A pixel or abort that waits for a sweep
  // gets it at once in both cases, or the two sides would wait for each other.
  assign flush_paced = in_frame_i ? dda_ready : credit_q;

  // With one head the line store has a slot every cycle, so the next sweep is
  // also raised in the cycle of a pixel or sweep grant and takes the very next
  // slot. A write whose next position is not swept yet forces that sweep at
  // once, because a sweep forced a cycle later loses that cycle's slot. A raise
  // at a sweep grant is never forced and leaves the slot to a pixel that can go.
  // Room is counted after this cycle's pop, because nothing else allocates
  // while sweeps are left.
  assign sweep_more = !sweep_last_col || (32'(sweep_q) + 1 < R);
  assign sweep_serves = (32'(sweep_q) == 32'(pix_row_i)) && (sweep_col_q == pix_col_i);
  assign flush_paced_next = !in_frame_i ? credit_q : dda_spend ? dda_pair_ready : dda_ready;
  assign flush_raise = flush_reads_left &&
                       ((!flush_req_q && queue_room_after_i && (!pix_req_i || pix_write_gnt_i) &&
                         (flush_paced || waits_on_flush_i || (pix_write_gnt_i && !next_swept))) ||
                        (flush_read_gnt && sweep_more && queue_room_next_i && flush_paced_next &&
                         !(pixel_due_i && (pixel_go_i || sweep_serves))));
  assign flush_read_gnt = flush_req_q && ls_gnt_i;
  assign flush_close = flush_q && !flush_reads_left && queue_room_i;

  // Width less line time, counted down from the write of a line's first pixel.
  // At a frame end it holds the last line's excess over its width as a
  // negative number.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_left_q <= '0;
    end else if (stat_valid_i && stat_first_i) begin
      line_left_q <= (PACE_W + 1)'(cols_i) - 1'b1;
    end else if (line_left_q != LINE_LEFT_MIN) begin
      line_left_q <= line_left_q - 1'b1;
    end
  end

  // Pacing: COLS credits per measured line time. The accumulator holds the
  // credit phase minus the line's excess over its width, so its sign alone
  // says whether a credit is due.
  assign pace_tick = !split_negative(pace_high_q[PACE_HIGH_W-1], &pace_high_q, pace_carry_q);
  assign pace_step = pace_tick ? pace_back_q : (PACE_W + 1)'(flush_cols_q);
  assign pace_low_sum = {1'b0, pace_low_q} + {1'b0, pace_step[PACE_LOW_W-1:0]};

  // A line never counts shorter than its width, so one credit a cycle at most
  assign line_back = line_left_q[PACE_W] ? line_left_q : '0;

  // Step balance: a pixel of the next frame earns max(COLS_old, COLS_new) and
  // a sweep column costs COLS_new, so the sweeps end by the end of row R-1 and
  // keep ahead of a wider frame's pixels. The first pixel earns twice to keep
  // the sweeps one pixel ahead. A column is paid in the first cycle of its
  // request, so a second balance, two columns short, covers a raise made
  // before that payment is in.
  assign dda_start = flush_q && in_frame_i && stat_valid_i && stat_start_i;
  assign dda_spend = flush_req_q && flush_req_new_q && dda_on_q;
  assign dda_wider = (cols_i > flush_cols_q);
  assign dda_net = dda_wider ? '0 : DDA_W'(flush_cols_q) - DDA_W'(cols_i);
  assign dda_first = dda_wider ? DDA_W'(cols_i) : DDA_W'({flush_cols_q, 1'b0}) - DDA_W'(cols_i);
  assign dda_ready = dda_on_q && !split_negative(
      dda_high_q[DDA_HIGH_W-1], &dda_high_q, dda_carry_q
  );
  assign dda_pair_ready = dda_on_q && !split_negative(
      dda_pair_high_q[DDA_HIGH_W-1], &dda_pair_high_q, dda_pair_carry_q
  );

  always_comb begin
    case ({
      stat_valid_i, dda_spend
    })
      2'b10:   dda_step = dda_earn_q;
      2'b01:   dda_step = dda_cost_q;
      2'b11:   dda_step = dda_net_q;
      default: dda_step = '0;
    endcase
  end

  assign dda_low_sum = {1'b0, dda_low_q} + {1'b0, dda_step[DDA_LOW_W-1:0]};
  assign dda_pair_low_sum = {1'b0, dda_pair_low_q} + {1'b0, dda_step[DDA_LOW_W-1:0]};

  // First cycle of a request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_req_new_q <= 1'b0;
    else flush_req_new_q <= (frame_done_i && queue_room_i) || flush_raise;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dda_on_q    <= 1'b0;
      dda_earn_q  <= '0;
      dda_cost_q  <= '0;
      dda_net_q   <= '0;
      dda_low_q   <= '0;
      dda_high_q  <= '0;
      dda_carry_q <= 1'b0;
      dda_pair_low_q   <= '0;
      dda_pair_high_q  <= '0;
      dda_pair_carry_q <= 1'b0;
    end else if (!flush_q || !in_frame_i) begin
      dda_on_q <= 1'b0;
    end else if (dda_start) begin
      dda_on_q    <= 1'b1;
      dda_earn_q  <= dda_wider ? DDA_W'(cols_i) : DDA_W'(flush_cols_q);
      dda_cost_q  <= -DDA_W'(cols_i);
      dda_net_q   <= dda_net;
      dda_low_q   <= dda_first[DDA_LOW_W-1:0];
      dda_high_q  <= dda_first[DDA_W-1:DDA_LOW_W];
      dda_carry_q <= 1'b0;
      {dda_pair_high_q, dda_pair_low_q} <= {dda_net[DDA_W-2:0], 1'b0};
      dda_pair_carry_q <= 1'b0;
    end else if (dda_on_q) begin
      dda_low_q <= dda_low_sum[DDA_LOW_W-1:0];
      dda_high_q <= dda_high_q + dda_step[DDA_W-1:DDA_LOW_W] + DDA_HIGH_W'(dda_carry_q);
      dda_carry_q <= dda_low_sum[DDA_LOW_W];
      dda_pair_low_q <= dda_pair_low_sum[DDA_LOW_W-1:0];
      dda_pair_high_q <= dda_pair_high_q + dda_step[DDA_W-1:DDA_LOW_W] +
          DDA_HIGH_W'(dda_pair_carry_q);
      dda_pair_carry_q <= dda_pair_low_sum[DDA_LOW_W];
    end
  end

  // The flush's geometry and slots are taken at the frame's last write, and its
  // first sweep column is requested then too, so it is read in the setup cycle
  // that no pixel may use. With one head that cycle would otherwise be lost
  // for every frame. The request needs queue room now, because nothing else
  // allocates before its grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q          <= 1'b0;
      flush_parity_q   <= 1'b0;
      flush_sum_ptr_q  <= '0;
      flush_ctr_ptr_q  <= '0;
      flush_cols_q     <= '0;
      flush_last_col_q <= '0;
      sweep_q          <= '0;
      sweep_col_q      <= '0;
      flush_req_q      <= 1'b0;
      credit_q         <= 1'b0;
      pace_back_q      <= '0;
      pace_low_q       <= '0;
      pace_high_q      <= '0;
      pace_carry_q     <= 1'b0;
    end else begin
      if (frame_done_i) begin
        flush_parity_q   <= parity_i;
        flush_sum_ptr_q  <= sum_ptr_next_i;
        flush_ctr_ptr_q  <= ctr_ptr_next_i;
        flush_cols_q     <= cols_i;
        flush_last_col_q <= COL_W'(cols_i - 1'b1);
        sweep_q          <= '0;
        sweep_col_q      <= '0;
      end else if (flush_read_gnt) begin
        if (sweep_last_col) begin
          sweep_q     <= sweep_q + 1'b1;
          sweep_col_q <= '0;
        end else begin
          sweep_col_q <= sweep_col_q + 1'b1;
        end
      end

      if ((frame_done_i && queue_room_i) || flush_raise) begin
        flush_req_q <= 1'b1;
      end else if (flush_read_gnt) begin
        flush_req_q <= 1'b0;
      end

      if (stat_end_i) begin
        flush_q      <= 1'b1;
        credit_q     <= 1'b1;
        pace_back_q  <= line_back;
        pace_low_q   <= line_back[PACE_LOW_W-1:0];
        pace_high_q  <= line_back[PACE_W:PACE_LOW_W];
        pace_carry_q <= 1'b0;
      end else if (flush_q) begin
        if (pace_tick) begin
          credit_q <= 1'b1;
        end else if (flush_raise) begin
          credit_q <= 1'b0;
        end
        pace_low_q   <= pace_low_sum[PACE_LOW_W-1:0];
        pace_high_q  <= pace_high_q + pace_step[PACE_W:PACE_LOW_W] + PACE_HIGH_W'(pace_carry_q);
        pace_carry_q <= pace_low_sum[PACE_LOW_W];

        if (flush_close) flush_q <= 1'b0;
      end
    end
  end

  // Flush statistics, two cycles behind the frame end. The flush closes R lines
  // later at the earliest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_echoes_q <= '0;
      flush_sat_q    <= '0;
    end else if (stat_done_i) begin
      flush_echoes_q <= echoes_in_i;
      flush_sat_q    <= sat_pixels_i;
    end
  end

  assign flush_o          = flush_q;
  assign flush_parity_o   = flush_parity_q;
  assign flush_rows_o     = flush_geom.rows;
  assign flush_sum_ptr_o  = flush_sum_ptr_q;
  assign flush_ctr_ptr_o  = flush_ctr_ptr_q;
  assign sweep_o          = sweep_q;
  assign sweep_col_o      = sweep_col_q;
  assign sweep_last_col_o = sweep_last_col;
  assign swept_o          = swept;
  assign sweep_req_o      = flush_req_q;
  assign sweep_gnt_o      = flush_read_gnt;
  assign flush_close_o    = flush_close;
  assign flush_echoes_o   = flush_echoes_q;
  assign flush_sat_o      = flush_sat_q;

  // Checks
  `BSU_ASSERT(a_one_flush, frame_done_i |-> !flush_q, clk_i, rst_ni)
  `BSU_ASSERT(a_sweep_in_line, flush_req_q |-> (32'(sweep_col_q) < 32'(flush_geom.cols)), clk_i,
              rst_ni)
  `BSU_ASSERT(a_sweep_count, flush_req_q |-> (32'(sweep_q) < R), clk_i, rst_ni)
  `BSU_ASSERT(a_req_in_flush, flush_req_q |-> (flush_q || stat_end_i), clk_i, rst_ni)
  `BSU_ASSERT(a_flush_width, flush_q |-> (flush_cols_q == flush_geom.cols), clk_i, rst_ni)
  `BSU_ASSERT(a_close_after_sweeps, flush_close |-> !flush_req_q, clk_i, rst_ni)

`ifndef BSU_ASSERTIONS_OFF
  // Slot reuse against flush progress, counted apart from the sweep counters.
  // Summary slot k past the flush base holds a row that sweeps 0..k still read,
  // and center slot k a row that sweep k reads. Columns past the flushed
  // frame's width are never read, so a wider next frame may write them at once.
  int unsigned flush_reads;
  int unsigned sum_need;
  int unsigned ctr_need;
  logic        slot_in_sweep;
  logic        slot_swept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_reads <= 0;
    else if (frame_done_i) flush_reads <= 0;
    else if (flush_read_gnt) flush_reads <= flush_reads + 1;
  end

  always_comb begin
    int unsigned sum_offset;
    int unsigned ctr_offset;
    sum_offset = 32'(SUM_PTR_W'(sum_ptr_i - flush_sum_ptr_q));
    ctr_offset = (CTR_SLOTS == 1) ? 0 : 32'(CTR_PTR_W'(ctr_ptr_i - flush_ctr_ptr_q));
    if (sum_offset > R - 1) sum_offset = R - 1;
    sum_need = sum_offset * 32'(flush_geom.cols) + 32'(pix_col_i);
    ctr_need = ctr_offset * 32'(flush_geom.cols) + 32'(pix_col_i);
  end

  assign slot_in_sweep = flush_q && (32'(pix_col_i) < 32'(flush_geom.cols));
  assign slot_swept = (flush_reads > sum_need) && (flush_reads > ctr_need);
`endif

  `BSU_ASSERT(a_slot_swept, (pix_write_gnt_i && slot_in_sweep) |-> slot_swept, clk_i, rst_ni)

  // Cases worth seeing
  `BSU_COVER(cov_flush_dda, flush_raise && dda_ready && !waits_on_flush_i, clk_i, rst_ni)
  `BSU_COVER(c_forced_step, flush_raise && !flush_paced, clk_i, rst_ni)

endmodule
