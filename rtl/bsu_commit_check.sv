// Configuration commit checks of one head, for simulation only.
// We note the committed set at every accepted frame start and follow each frame
// through the pixel FIFO into the former. The classifier must see that set for
// every beat of the frame, the former's frame-start copy must take it, and the
// frame bank of its parity must hold it from the frame's first job or last line
// until its token has left the scorer.

`include "bsu_assert.svh"

module bsu_commit_check
  import bsu_pkg::*;
#(
    parameter int unsigned HEAD = 0
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use the reset in disable iff, which counts as a synchronous use.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Register accesses
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    // verilator lint_off UNUSEDSIGNAL
    // Bits 1:0 of the address are ignored by the map.
    input logic [APB_ADDR_W-1:0] paddr_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  pready_i,

    // Register file
    input logic             arm_i,
    // verilator lint_off UNUSEDSIGNAL
    // Geometry is the only shadow field the ingress reads directly.
    input class_cfg_t       shadow_class_i,
    input bank_cfg_t        shadow_bank_i,
    input class_cfg_t       committed_class_i,
    input bank_cfg_t        committed_bank_i,
    // verilator lint_on UNUSEDSIGNAL
    input bank_cfg_t  [1:0] bank_i,

    // Ingress and classifier
    input logic             commit_i,
    input logic             beat_valid_i,
    input logic [COL_W-1:0] last_col_i,
    input logic [ROW_W-1:0] last_row_i,

    // Pixel FIFO output and bank load
    input logic       pix_valid_i,
    input logic       pix_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the entry's kind and frame flags matter here.
    input pixel_hdr_t pix_hdr_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       start_load_i,
    input logic       start_parity_i,
    input logic       bank_load_i,
    input logic       bank_load_parity_i,

    // Jobs and end-of-frame tokens
    input logic final_valid_i,
    input logic final_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    // Jobs and tokens are checked for their parity and work flag only.
    input job_t final_job_i,
    input logic early_valid_i,
    input logic early_ready_i,
    input job_t early_job_i,
    input logic eof_valid_i,
    input logic eof_ready_i,
    input eof_t eof_i,
    input logic eof_done_i,
    input eof_t done_eof_i
    // verilator lint_on UNUSEDSIGNAL
);

`ifndef BSU_ASSERTIONS_OFF

  localparam int unsigned WORD_W = 6;
  localparam int unsigned GEOMETRY = 'h20 / 4;
  localparam int unsigned W_SHIFT = 'h38 / 4;
  localparam int unsigned KERNEL0 = 'h40 / 4;
  localparam int unsigned WTABLE3 = 'h64 / 4;
  localparam int unsigned ITABLE0 = 'h80 / 4;
  localparam int unsigned ITABLE15 = 'hBC / 4;

  // Frames started at the ingress and not yet seen at the FIFO output, frames
  // in the former whose token has not left it, and tokens in the engine. The
  // former holds up to ten frames (the flushed one, eight parked aborts and
  // the frame that streams), so FRAMES leaves room above that.
  localparam int unsigned STARTS = 16;
  localparam int unsigned FRAMES = 16;
  localparam int unsigned TOKENS = 16;
  localparam int unsigned START_W = $clog2(STARTS);
  localparam int unsigned FRAME_W = $clog2(FRAMES);
  localparam int unsigned TOKEN_W = $clog2(TOKENS);
  localparam int unsigned USE_W = 4;

  typedef struct packed {
    logic      has_bank;
    logic      parity;
    logic      live;
    logic      work;
    logic      token_seen;
    bank_cfg_t expected;
  } frame_t;

  // Shadow writes, for the cover of a write in the commit cycle
  logic [WORD_W-1:0] word;
  logic              shadow_write;

  assign word = paddr_i[2+:WORD_W];
  assign shadow_write = psel_i && penable_i && !pready_i && pwrite_i &&
      (32'(paddr_i[APB_ADDR_W-1:8]) == HEAD + 1) &&
      (((32'(word) >= GEOMETRY) && (32'(word) <= W_SHIFT)) ||
       ((32'(word) >= KERNEL0) && (32'(word) <= WTABLE3)) ||
       ((32'(word) >= ITABLE0) && (32'(word) <= ITABLE15)));

  // Committed set of the frame in the ingress
  class_cfg_t start_class;
  bank_cfg_t  start_bank;
  class_cfg_t frame_class_q;
  geom_t      frame_geom_q;
  logic       framed_q;
  logic       beat_valid_q;

  assign start_class = arm_i ? shadow_class_i : committed_class_i;
  assign start_bank  = arm_i ? shadow_bank_i : committed_bank_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_class_q <= '0;
      frame_geom_q  <= '0;
      framed_q      <= 1'b0;
      beat_valid_q  <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_i;
      if (commit_i) begin
        frame_class_q <= start_class;
        frame_geom_q  <= start_bank.geom;
        framed_q      <= 1'b1;
      end
    end
  end

  // Frames between the ingress and the FIFO output

  bank_cfg_t [ STARTS-1:0]            start_q;
  logic      [START_W-1:0]            start_write_q;
  logic      [START_W-1:0]            start_read_q;
  logic      [  START_W:0]            start_count_q;

  // Frames in the former, oldest at frame_head_q
  frame_t    [ FRAMES-1:0]            frame_q;
  frame_t    [ FRAMES-1:0]            frame_d;
  logic      [FRAME_W-1:0]            frame_head_q;
  logic      [FRAME_W-1:0]            frame_head_d;
  logic      [FRAME_W-1:0]            frame_tail_q;
  logic      [FRAME_W-1:0]            frame_tail_d;
  logic      [  FRAME_W:0]            frame_count_q;
  logic      [  FRAME_W:0]            frame_count_d;

  // Tokens between the former and the scorer's output, and whether each one
  // releases a bank when it leaves
  logic      [ TOKENS-1:0]            token_parity_q;
  logic      [ TOKENS-1:0]            token_work_q;
  logic      [ TOKENS-1:0]            token_release_q;
  logic      [TOKEN_W-1:0]            token_write_q;
  logic      [TOKEN_W-1:0]            token_read_q;
  logic      [  TOKEN_W:0]            token_count_q;

  // Banks in use by live frames
  logic      [        1:0][USE_W-1:0] use_q;
  logic      [        1:0][USE_W-1:0] use_d;
  bank_cfg_t [        1:0]            expected_q;
  bank_cfg_t [        1:0]            expected_d;

  logic                               open_q;
  logic                               open_d;
  logic                               pop;
  logic                               abort_noted_q;
  logic                               abort_new;
  logic                               lost_start;
  logic                               frame_start;
  logic                               frame_end;
  logic      [        1:0]            starts_taken;
  frame_t                             head;
  // verilator lint_off UNUSEDSIGNAL
  // The newest frame's work and token flags are never read.
  frame_t                             tail;
  // verilator lint_on UNUSEDSIGNAL
  logic                               job_seen;
  logic                               job_taken;
  logic                               token_first;
  logic                               token_taken;
  logic                               token_done;
  logic                               job_ok;
  logic                               token_ok;
  logic                               start_ok;
  logic                               load_ok;
  logic                               share_ok;
  logic                               end_ok;

  assign pop = pix_valid_i && pix_ready_i;

  // The former takes an abort as soon as it sees it and may send its token
  // before the frame-start pixel of the same entry leaves the FIFO, so we count
  // the abort in its first cycle at the FIFO output. An abort with no frame
  // open ends a frame whose first pixel never reached the FIFO, and its start
  // is dropped here. A frame-start pixel opens the next frame when it leaves.
  assign abort_new    = pix_valid_i && pix_hdr_i.abort_valid && !abort_noted_q;
  assign lost_start   = abort_new && !open_q;
  assign frame_start  = pop && pix_hdr_i.pixel_valid && pix_hdr_i.frame_start;
  assign frame_end    = pop && pix_hdr_i.pixel_valid && pix_hdr_i.frame_end;
  assign starts_taken = 2'(lost_start) + 2'(frame_start);

  always_comb begin
    open_d = open_q;
    if (abort_new) open_d = 1'b0;
    if (frame_start) open_d = 1'b1;
    if (frame_end) open_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_write_q <= '0;
      start_read_q  <= '0;
      start_count_q <= '0;
      open_q        <= 1'b0;
      abort_noted_q <= 1'b0;
    end else begin
      abort_noted_q <= (abort_noted_q || abort_new) && !pop;
      if (commit_i) start_write_q <= start_write_q + 1'b1;
      start_read_q  <= start_read_q + START_W'(starts_taken);
      start_count_q <= start_count_q + (START_W + 1)'(commit_i) - (START_W + 1)'(starts_taken);
      open_q        <= open_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_i) start_q[start_write_q] <= start_bank;
  end

  // Jobs and tokens belong to the oldest frame whose token is still in the former
  assign head        = frame_q[frame_head_q];
  assign tail        = frame_q[frame_tail_q-1'b1];
  assign job_seen    = final_valid_i || early_valid_i;
  assign job_taken   = (final_valid_i && final_ready_i) || (early_valid_i && early_ready_i);
  assign token_first = eof_valid_i && !head.token_seen;
  assign token_taken = eof_valid_i && eof_ready_i;
  assign token_done  = eof_done_i && (token_count_q != '0);

  always_comb begin
    frame_d       = frame_q;
    frame_head_d  = frame_head_q;
    frame_tail_d  = frame_tail_q;
    frame_count_d = frame_count_q;
    use_d         = use_q;
    expected_d    = expected_q;

    // A frame goes live with its first job or its last line, and the bank of
    // its parity is then its own until the token releases it.
    if (job_seen && !head.live) begin
      frame_d[frame_head_q].live = 1'b1;
      use_d[head.parity]         = use_d[head.parity] + 1'b1;
      expected_d[head.parity]    = head.expected;
    end
    if (job_taken) frame_d[frame_head_q].work = 1'b1;

    // A token without work releases its bank as soon as the window closes.
    if (token_first) begin
      frame_d[frame_head_q].token_seen = 1'b1;
      if (head.live && !head.work) use_d[head.parity] = use_d[head.parity] - 1'b1;
    end
    if (token_taken) begin
      frame_head_d  = frame_head_d + 1'b1;
      frame_count_d = frame_count_d - 1'b1;
    end

    if (token_done && token_release_q[token_read_q]) begin
      use_d[token_parity_q[token_read_q]] = use_d[token_parity_q[token_read_q]] - 1'b1;
    end

    if (lost_start) begin
      frame_d[frame_tail_d] = '0;
      frame_tail_d          = frame_tail_d + 1'b1;
      frame_count_d         = frame_count_d + 1'b1;
    end
    if (frame_start) begin
      frame_d[frame_tail_d] = '{
          has_bank: 1'b1,
          parity: start_parity_i,
          live: 1'b0,
          work: 1'b0,
          token_seen: 1'b0,
          expected: start_q[start_read_q+START_W'(lost_start)]
      };
      frame_tail_d = frame_tail_d + 1'b1;
      frame_count_d = frame_count_d + 1'b1;
    end

    if (frame_end && !tail.live) begin
      frame_d[frame_tail_q-1'b1].live = 1'b1;
      use_d[tail.parity]              = use_d[tail.parity] + 1'b1;
      expected_d[tail.parity]         = tail.expected;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q         <= '0;
      frame_head_q    <= '0;
      frame_tail_q    <= '0;
      frame_count_q   <= '0;
      use_q           <= '0;
      expected_q      <= '0;
      token_parity_q  <= '0;
      token_work_q    <= '0;
      token_release_q <= '0;
      token_write_q   <= '0;
      token_read_q    <= '0;
      token_count_q   <= '0;
    end else begin
      frame_q       <= frame_d;
      frame_head_q  <= frame_head_d;
      frame_tail_q  <= frame_tail_d;
      frame_count_q <= frame_count_d;
      use_q         <= use_d;
      expected_q    <= expected_d;

      if (token_taken) begin
        token_parity_q[token_write_q]  <= eof_i.parity;
        token_work_q[token_write_q]    <= eof_i.had_work;
        token_release_q[token_write_q] <= head.live && head.work;
        token_write_q                  <= token_write_q + 1'b1;
      end
      if (token_done) token_read_q <= token_read_q + 1'b1;
      token_count_q <= token_count_q + (TOKEN_W + 1)'(token_taken) - (TOKEN_W + 1)'(token_done);
    end
  end

  // Check terms
  always_comb begin
    job_ok = 1'b1;
    if (final_valid_i) job_ok &= head.has_bank && (final_job_i.parity == head.parity);
    if (early_valid_i) job_ok &= head.has_bank && (early_job_i.parity == head.parity);
    job_ok &= (frame_count_q != '0);

    token_ok = (frame_count_q != '0) && (eof_i.had_work == head.work) &&
               (!head.has_bank || (eof_i.parity == head.parity));

    start_ok = (frame_start == start_load_i) &&
               (!frame_start || (start_count_q >= (START_W + 1)'(starts_taken)));

    // A bank is loaded for the newest frame, before it goes live, into a bank
    // that no live frame holds.
    load_ok = !bank_load_i || ((frame_count_q != '0) && tail.has_bank && !tail.live &&
                               (bank_load_parity_i == tail.parity) &&
                               (use_q[bank_load_parity_i] == '0));

    share_ok = 1'b1;
    if (job_seen && !head.live) share_ok &= (use_q[head.parity] == '0);
    if (frame_end && !tail.live) share_ok &= (use_q[tail.parity] == '0);

    end_ok = !frame_end || ((frame_count_q != '0) && tail.has_bank &&
                            (bank_i[tail.parity] == tail.expected));
  end

  // verilog_format: off
  // Classifier and ingress framing
  `BSU_ASSERT(a_class_of_frame, beat_valid_q |-> (committed_class_i == frame_class_q), clk_i, rst_ni)
  `BSU_ASSERT(a_geometry_of_frame,
      framed_q |-> ((last_col_i == COL_W'(frame_geom_q.cols - 1'b1)) &&
                    (last_row_i == ROW_W'(frame_geom_q.rows - 1'b1))),
      clk_i, rst_ni)

  // Frames from the FIFO into the former
  `BSU_ASSERT(a_start_takes_copy, start_ok, clk_i, rst_ni)
  `BSU_ASSERT(a_bank_load_of_frame, load_ok, clk_i, rst_ni)
  `BSU_ASSERT(a_lost_start_known, !lost_start || (start_count_q != '0), clk_i, rst_ni)
  `BSU_ASSERT(a_job_parity_of_frame, job_seen |-> job_ok, clk_i, rst_ni)
  `BSU_ASSERT(a_job_bank_of_frame,
      job_seen |-> ((frame_count_q != '0) && (bank_i[head.parity] == head.expected)), clk_i, rst_ni)
  `BSU_ASSERT(a_end_bank_of_frame, end_ok, clk_i, rst_ni)
  `BSU_ASSERT(a_token_of_frame, eof_valid_i |-> token_ok, clk_i, rst_ni)

  // One live frame per bank, and its bank unchanged while it is live
  `BSU_ASSERT(a_bank_not_shared, share_ok, clk_i, rst_ni)
  `BSU_ASSERT(a_bank0_held, (use_q[0] != '0) |-> (bank_i[0] == expected_q[0]), clk_i, rst_ni)
  `BSU_ASSERT(a_bank1_held, (use_q[1] != '0) |-> (bank_i[1] == expected_q[1]), clk_i, rst_ni)
  `BSU_ASSERT(a_done_in_order,
      eof_done_i |-> ((token_count_q != '0) &&
                      (done_eof_i.parity == token_parity_q[token_read_q]) &&
                      (done_eof_i.had_work == token_work_q[token_read_q])),
      clk_i, rst_ni)

  // Checker room
  `BSU_ASSERT(a_starts_room, 32'(start_count_q) < STARTS, clk_i, rst_ni)
  `BSU_ASSERT(a_frames_room, 32'(frame_count_q) < FRAMES, clk_i, rst_ni)
  `BSU_ASSERT(a_tokens_room, 32'(token_count_q) < TOKENS, clk_i, rst_ni)

  `BSU_COVER(cov_commit_same_cycle_write, commit_i && arm_i && shadow_write, clk_i, rst_ni)
  `BSU_COVER(cov_unarmed_frame, commit_i && !arm_i, clk_i, rst_ni)
  // verilog_format: on

`endif

endmodule
