// Frame bank of one watched frame, from its first pixel in the former to the
// scorer's end of it

module bsu_commit_back_check
  import bsu_pkg::*;
  import bsu_commit_pkg::*;
#(
    parameter int unsigned ECHOES        = 1,
    parameter int unsigned KERNEL_RADIUS = 1,
    localparam int unsigned LS_WORD_W    = 2 * KERNEL_RADIUS * SUMMARY_W +
                                           KERNEL_RADIUS * ECHOES * CENTER_W
) (
    input logic clk_i,
    input logic rst_ni,

    // APB and frame starts of the register file
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic                  commit_i,

    // Pixel FIFO output, under the stream rules
    input logic                      pix_valid_i,
    input pixel_hdr_t                pix_hdr_i,
    input center_word_t [ECHOES-1:0] pix_echoes_i,

    // Line store and engine, both free
    input logic                 ls_gnt_i,
    input logic [LS_WORD_W-1:0] ls_rdata_i,
    input logic                 final_ready_i,
    input logic                 early_ready_i,
    input logic                 eof_ready_i,
    input logic                 eof_done_i,

    // Frame-start pixel that becomes the watched frame W
    input logic watch_i
);

  localparam int unsigned R = KERNEL_RADIUS;
  localparam int unsigned STEP_DEPTH = 4;
  localparam int unsigned PARK_DEPTH = 8;
  localparam int unsigned JOB_DEPTH = 7;
  localparam int unsigned PARK_IDX_W = $clog2(PARK_DEPTH);
  localparam int unsigned PARK_COUNT_W = $clog2(PARK_DEPTH + 1);
  // Tokens taken and not yet done. The scheduler's output register, the
  // scorer's nine side-pipe stages and its output register hold 11 at most, so
  // the count gates eof_ready in no state the design reaches.
  localparam int unsigned TOKENS = 16;
  localparam int unsigned TOKEN_IDX_W = $clog2(TOKENS);
  localparam int unsigned TOKEN_COUNT_W = $clog2(TOKENS + 1);

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  logic                  start_load;
  geom_t      [     0:0] start_geom;
  logic                  bank_load;
  logic                  bank_load_parity;
  bank_cfg_t  [0:0][1:0] bank;
  logic                  pix_ready;

  logic                  ls_req;
  logic                  ls_we;
  logic       [     1:0] ls_read_q;

  logic                  final_valid;
  job_t                  final_job;
  logic                  early_valid;
  job_t                  early_job;
  logic                  eof_valid;
  logic                  eof_ready;
  eof_t                  eof;
  logic                  eof_done;
  logic [       TOKENS-1:0] token_parity_q;
  logic [       TOKENS-1:0] token_work_q;
  logic [       TOKENS-1:0] token_watched_q;
  logic [TOKEN_COUNT_W-1:0] token_count_q;
  logic                  token_take;
  logic                  token_watched;

  // verilator lint_off PINCONNECTEMPTY
  // Read data, events, statistics and the payload of jobs play no part here.
  bsu_regfile #(
      .NUM_HEADS    (1),
      .MAX_COLS     (16),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_regfile (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pprot_i           (3'b0),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .prdata_o          (),
      .pready_o          (),
      .pslverr_o         (),
      .irq_o             (),
      .ctrl_o            (),
      .commit_i          (commit_i),
      .geom_next_o       (),
      .class_cfg_o       (),
      .start_load_i      (start_load),
      .start_geom_o      (start_geom),
      .bank_load_i       (bank_load),
      .bank_load_parity_i(bank_load_parity),
      .bank_o            (bank),
      .err_valid_i       (1'b0),
      .err_cause_i       (CAUSE_NONE),
      .discard_count_i   ('0),
      .ingress_status_i  ('0),
      .pub_valid_i       (1'b0),
      .pub_eof_i         ('0),
      .drop_valid_i      (1'b0),
      .drop_records_i    ('0)
  );

  bsu_window_former #(
      .HEAD         (0),
      .MAX_COLS     (64),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS),
      .LS_WORD_W    (LS_WORD_W)
  ) u_former (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pix_valid_i       (pix_valid_i),
      .pix_ready_o       (pix_ready),
      .pix_hdr_i         (pix_hdr_i),
      .pix_echoes_i      (pix_echoes_i),
      .ls_req_o          (ls_req),
      .ls_we_o           (ls_we),
      .ls_addr_o         (),
      .ls_wdata_o        (),
      .ls_wmask_o        (),
      .ls_gnt_i          (ls_gnt_i),
      .ls_rvalid_i       (ls_read_q[1]),
      .ls_rdata_i        (ls_rdata_i),
      .bank_i            (bank[0]),
      .start_load_o      (start_load),
      .start_geom_i      (start_geom[0]),
      .bank_load_o       (bank_load),
      .bank_load_parity_o(bank_load_parity),
      .final_valid_o     (final_valid),
      .final_ready_i     (final_ready_i),
      .final_job_o       (final_job),
      .final_lanes_o     (),
      .final_echoes_o    (),
      .early_valid_o     (early_valid),
      .early_ready_i     (early_ready_i),
      .early_job_o       (early_job),
      .early_lanes_o     (),
      .early_echoes_o    (),
      .eof_valid_o       (eof_valid),
      .eof_ready_i       (eof_ready),
      .eof_o             (eof),
      .eof_done_i        (eof_done),
      .eof_done_parity_i (token_parity_q[0]),
      .eof_done_work_i   (token_work_q[0])
  );
  // verilator lint_on PINCONNECTEMPTY

  // Pixel FIFO output as the front and FIFO proofs deliver it
  // verilator lint_off PINCONNECTEMPTY
  bsu_commit_stream #(
      .ASSUME(1'b1)
  ) u_stream (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pix_valid_i),
      .ready_i(pix_ready),
      .entry_i(entry_view(pix_hdr_i, R)),
      .open_o ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Line store: any grant, read data two cycles after a granted read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ls_read_q <= '0;
    else ls_read_q <= {ls_read_q[0], ls_req && ls_gnt_i && !ls_we};
  end

  // Engine: jobs taken at any time, tokens finish in order

  assign eof_ready  = eof_ready_i && (32'(token_count_q) < TOKENS);
  assign token_take = eof_valid && eof_ready;
  assign eof_done   = eof_done_i && (token_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_parity_q  <= '0;
      token_work_q    <= '0;
      token_watched_q <= '0;
      token_count_q   <= '0;
    end else begin
      if (eof_done && token_take) begin
        token_parity_q  <= {1'b0, token_parity_q[TOKENS-1:1]};
        token_work_q    <= {1'b0, token_work_q[TOKENS-1:1]};
        token_watched_q <= {1'b0, token_watched_q[TOKENS-1:1]};
        token_parity_q[TOKEN_IDX_W'(token_count_q-1'b1)]  <= eof.parity;
        token_work_q[TOKEN_IDX_W'(token_count_q-1'b1)]    <= eof.had_work;
        token_watched_q[TOKEN_IDX_W'(token_count_q-1'b1)] <= token_watched;
      end else if (eof_done) begin
        token_parity_q  <= {1'b0, token_parity_q[TOKENS-1:1]};
        token_work_q    <= {1'b0, token_work_q[TOKENS-1:1]};
        token_watched_q <= {1'b0, token_watched_q[TOKENS-1:1]};
        token_count_q   <= token_count_q - 1'b1;
      end else if (token_take) begin
        token_parity_q[TOKEN_IDX_W'(token_count_q)]  <= eof.parity;
        token_work_q[TOKEN_IDX_W'(token_count_q)]    <= eof.had_work;
        token_watched_q[TOKEN_IDX_W'(token_count_q)] <= token_watched;
        token_count_q                                <= token_count_q + 1'b1;
      end
    end
  end

  // Fields compared, as in the front proof
  typedef struct packed {
    geom_t               geom;
    mode_e               mode;
    logic [MARGIN_W-1:0] margin;
  } bank_view_t;

  function automatic bank_view_t bank_view(input bank_cfg_t cfg);
    return '{geom: cfg.geom, mode: cfg.mode, margin: cfg.margin};
  endfunction

  // Watched frame

  logic             pop;
  logic             pop_start;
  bank_cfg_t        committed_bank;
  bank_cfg_t        start_bank;

  assign pop = pix_valid_i && pix_ready;
  assign pop_start = pop && pix_hdr_i.pixel_valid && pix_hdr_i.frame_start;
  assign committed_bank = u_regfile.g_head[0].u_head.committed_bank_q;
  assign start_bank = u_regfile.g_head[0].u_head.start_bank_q;

  logic             chosen_q;
  logic             parity_q;
  logic             pending_q;
  logic             pixels_q;
  logic             row_r_q;
  logic             sweeps_q;
  logic [PARK_DEPTH-1:0] park_mark_q;
  logic             parked;
  logic [STEP_DEPTH-1:0] mark_q;
  logic             window_q;
  logic             token_due_q;
  logic             live_q;
  logic             work_q;
  bank_view_t       expect_q;

  logic             own_open;
  logic             own_pixels;
  logic             own_load;
  logic             own_rewind;
  logic             own_row_r;
  logic             row_r_seen;
  logic             own_step;
  logic             own_pop;
  logic             own_end;
  logic             own_final;
  logic             own_early;
  logic             own_token;
  logic             own_token_done;
  logic             reads_bank;

  assign own_open = pop_start && watch_i && !chosen_q;
  assign own_pixels = pixels_q && !u_former.abort_done_q;
  assign own_load = pending_q && bank_load;
  assign own_rewind = own_pixels && u_former.abort_go && !u_former.row_r_seen_q;
  assign own_row_r = pix_valid_i && pixels_q && pix_hdr_i.pixel_valid && !pix_hdr_i.abort_valid &&
                     !pix_hdr_i.frame_start && (32'(pix_hdr_i.row) >= R);
  assign row_r_seen = row_r_q || own_row_r;
  assign own_end = pop && pix_hdr_i.pixel_valid && pix_hdr_i.frame_end && pixels_q;

  // Steps of W: reads of its pixels, its flush and its end-of-frame or abort marker
  assign own_step = (u_former.pix_read_gnt && pixels_q) ||
                    ((u_former.flush_read_gnt || u_former.flush_close) && sweeps_q) ||
                    (u_former.abort_now && pixels_q) ||
                    (u_former.late_alloc && park_mark_q[u_former.u_park.head_q]);
  assign own_pop = u_former.step_pop && mark_q[u_former.head_q];

  assign own_final = final_valid && window_q;
  assign own_early = early_valid && window_q;
  assign own_token = eof_valid && token_due_q;
  assign own_token_done = eof_done && token_watched_q[0];
  assign token_watched = own_token;
  assign reads_bank = live_q || own_final || own_early || own_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q    <= 1'b0;
      parity_q    <= 1'b0;
      pending_q   <= 1'b0;
      pixels_q    <= 1'b0;
      row_r_q     <= 1'b0;
      sweeps_q    <= 1'b0;
      park_mark_q <= '0;
      mark_q      <= '0;
      window_q    <= 1'b0;
      token_due_q <= 1'b0;
      live_q      <= 1'b0;
      work_q      <= 1'b0;
      expect_q    <= '0;
    end else begin
      if (own_open) begin
        chosen_q <= 1'b1;
        parity_q <= !u_former.parity_q;
        pixels_q <= 1'b1;
        expect_q <= bank_view(committed_bank);
      end else if (pop && (pix_hdr_i.abort_valid || pix_hdr_i.frame_start ||
                           pix_hdr_i.frame_end)) begin
        pixels_q <= 1'b0;
      end

      if (own_open) pending_q <= 1'b1;
      else if (own_load || own_rewind) pending_q <= 1'b0;

      if (own_row_r) row_r_q <= 1'b1;

      if (own_end) sweeps_q <= 1'b1;
      else if (u_former.flush_close && sweeps_q) sweeps_q <= 1'b0;
      if (u_former.late_alloc) park_mark_q[u_former.u_park.head_q] <= 1'b0;
      if (u_former.abort_park && pixels_q) park_mark_q[u_former.u_park.tail_q] <= 1'b1;

      if (u_former.alloc) mark_q[u_former.tail_q] <= own_step;

      if (own_pop) begin
        if (u_former.step_q[u_former.head_q].kind == 2'd0) begin
          window_q <= 1'b1;
        end else begin
          window_q    <= 1'b0;
          token_due_q <= 1'b1;
        end
      end
      if (own_token && eof_ready) token_due_q <= 1'b0;

      if (own_final || own_early || own_end) live_q <= 1'b1;
      if ((own_final && final_ready_i) || (own_early && early_ready_i)) work_q <= 1'b1;
      if ((own_token && !work_q) || own_token_done) live_q <= 1'b0;
    end
  end

  // Helper state: W is done with its bank, the window regs last took a marker,
  // and the former has read a pixel of W
  logic [STEP_DEPTH-1:0] occupied;
  logic [PARK_DEPTH-1:0] park_occupied;
  logic                  finished_q;
  logic                  after_marker_q;
  logic                  read_q;
  logic [           1:0] head_slot;

  always_comb begin
    for (int unsigned i = 0; i < STEP_DEPTH; i++) begin
      occupied[i] = (3'(2'(i - 32'(u_former.head_q))) < u_former.count_q);
    end
    for (int unsigned i = 0; i < PARK_DEPTH; i++) begin
      park_occupied[i] = (PARK_COUNT_W'(PARK_IDX_W'(i - 32'(u_former.u_park.head_q))) <
                          u_former.u_park.count_q);
    end
  end

  assign parked = |park_mark_q;

  assign head_slot = u_former.head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q     <= 1'b0;
      after_marker_q <= 1'b1;
      read_q         <= 1'b0;
    end else begin
      if ((own_token && !work_q) || own_token_done) finished_q <= 1'b1;
      if (u_former.step_pop) after_marker_q <= u_former.step_q[head_slot].kind != 2'd0;
      if (u_former.pix_read_gnt && pixels_q) read_q <= 1'b1;
    end
  end

  // Bank claims. A frame claims its parity from its first write in row R
  // until its marker closes it without work or its token with work leaves the
  // scorer, which is when the former holds busy_q for that parity. The claim
  // moves along with the frame, and one term each counts it in the open frame,
  // the cycle after its last write, the flush, each parked abort, the token in
  // the window regs, a marker in the step queue or a token in the scorer. The
  // counts are wide enough for every term at once.
  localparam int unsigned STEP_TERMS = 4 + PARK_DEPTH;
  localparam int unsigned TOKEN_TERMS = STEP_TERMS + STEP_DEPTH;
  localparam int unsigned CLAIM_TERMS = TOKEN_TERMS + TOKENS;
  localparam int unsigned CLAIM_W = $clog2(CLAIM_TERMS + 1);

  logic [CLAIM_TERMS-1:0] claim_terms;
  logic [CLAIM_TERMS-1:0] claim_parity;
  logic [1:0][CLAIM_W-1:0] claims;
  logic [ STEP_DEPTH-1:0] step_next_in;
  logic [ STEP_DEPTH-1:0] step_column;
  logic                   tail_row_r;

  // W's part: its own claims, its steps in the queue, and whether W still
  // streams pixels or sweeps
  logic [    CLAIM_W-1:0] own_claims;
  logic                   own_columns;
  logic                   own_marker;
  logic                   own_stream;
  logic                   own_split;
  logic                   claim_q;
  logic                   hold_q;

  always_comb begin
    claim_terms[0]  = u_former.in_frame_q && u_former.row_r_seen_q;
    claim_parity[0] = u_former.parity_q;
    claim_terms[1]  = u_former.stat_end_q;
    claim_parity[1] = u_former.parity_q;
    claim_terms[2]  = u_former.flush_q;
    claim_parity[2] = u_former.flush_parity_q;
    claim_terms[3]  = u_former.u_regs.eof_valid_q && u_former.u_regs.eof_q.had_work;
    claim_parity[3] = u_former.u_regs.eof_q.parity;
    for (int unsigned i = 0; i < PARK_DEPTH; i++) begin
      claim_terms[4+i]  = park_occupied[i] && u_former.u_park.tag_q[i].row_r_seen;
      claim_parity[4+i] = u_former.u_park.tag_q[i].parity;
    end
    for (int unsigned i = 0; i < STEP_DEPTH; i++) begin
      claim_terms[STEP_TERMS+i]  = occupied[i] && (u_former.step_q[i].kind != 2'd0) &&
                                   u_former.step_q[i].row_r_seen;
      claim_parity[STEP_TERMS+i] = u_former.step_q[i].parity;
    end
    for (int unsigned j = 0; j < TOKENS; j++) begin
      claim_terms[TOKEN_TERMS+j]  = (32'(token_count_q) > j) && token_work_q[j];
      claim_parity[TOKEN_TERMS+j] = token_parity_q[j];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < STEP_DEPTH; i++) begin
      step_next_in[i] = (3'(2'(i - 32'(u_former.head_q))) + 3'd1 < u_former.count_q);
      step_column[i]  = u_former.step_q[i].kind == 2'd0;
    end
  end

  // Steps still to come behind the queue's tail end with a marker in row R
  assign tail_row_r = ((u_former.in_frame_q && (u_former.row_r_seen_q || u_former.read_done_q)) ||
                       u_former.stat_end_q || u_former.flush_q) &&
                      (!u_former.late_q || u_former.flush_q);

  always_comb begin
    claims = '0;
    for (int unsigned i = 0; i < CLAIM_TERMS; i++) begin
      if (claim_terms[i]) claims[claim_parity[i]] += CLAIM_W'(1);
    end

    own_columns = 1'b0;
    own_marker  = 1'b0;
    for (int unsigned i = 0; i < STEP_DEPTH; i++) begin
      own_columns |= occupied[i] && mark_q[i] && step_column[i];
      own_marker  |= occupied[i] && mark_q[i] && !step_column[i];
    end

    // W's steps sit in one run that only its marker ends
    own_split = 1'b0;
    begin
      logic seen;
      logic done;
      seen = 1'b0;
      done = 1'b0;
      for (int unsigned k = 0; k < STEP_DEPTH; k++) begin
        if (32'(u_former.count_q) > k) begin
          if (mark_q[2'(u_former.head_q + 2'(k))]) begin
            if (done) own_split = 1'b1;
            seen = 1'b1;
            if (!step_column[2'(u_former.head_q + 2'(k))]) done = 1'b1;
          end else if (seen && !done) begin
            own_split = 1'b1;
          end
        end
      end
    end
    own_stream = own_pixels || sweeps_q || parked;

    own_claims = CLAIM_W'(own_pixels && u_former.in_frame_q && u_former.row_r_seen_q) +
                 CLAIM_W'(sweeps_q && u_former.stat_end_q) +
                 CLAIM_W'(sweeps_q && u_former.flush_q) +
                 CLAIM_W'(token_due_q && u_former.u_regs.eof_valid_q &&
                          u_former.u_regs.eof_q.had_work);
    for (int unsigned i = 0; i < PARK_DEPTH; i++) begin
      own_claims += CLAIM_W'(park_occupied[i] && park_mark_q[i] &&
                             u_former.u_park.tag_q[i].row_r_seen);
    end
    for (int unsigned i = 0; i < STEP_DEPTH; i++) begin
      own_claims += CLAIM_W'(occupied[i] && mark_q[i] && !step_column[i] &&
                             u_former.step_q[i].row_r_seen);
    end
    for (int unsigned j = 0; j < TOKENS; j++) begin
      own_claims += CLAIM_W'((32'(token_count_q) > j) && token_watched_q[j] && token_work_q[j]);
    end
  end

  // W holds a claim from its first write in row R. W's bank must hold from W's
  // bank load until W is finished, unless W aborts below row R and hands its
  // parity back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= 1'b0;
      hold_q  <= 1'b0;
    end else begin
      if (own_load) hold_q <= 1'b1;
      if (own_rewind || (own_token && !work_q) || own_token_done) begin
        hold_q <= 1'b0;
      end
      if (u_former.pix_write_gnt && u_former.center_row && pixels_q) claim_q <= 1'b1;
      if ((own_pop && (u_former.step_q[head_slot].kind != 2'd0) && !u_former.u_regs.had_work_q) ||
          own_token_done) begin
        claim_q <= 1'b0;
      end
    end
  end

  // Every check below is proved for every depth by one induction. The a_
  // checks are the goals and the h_ checks the invariants that make them
  // inductive.
  always_comb begin
    if (rst_ni) begin
      // W's frame-start pixel takes the copy, and the copy keeps W's set until
      // W's bank is loaded from it or W is rewound
      if (own_open) a_open_copies: assert (start_load);
      if (pending_q) a_copy_held: assert (bank_view(start_bank) == expect_q);

      // W's bank is loaded with W's parity into a bank that no frame claims,
      // and before W requests a pixel in row R
      if (own_load) begin
        a_load_parity: assert (bank_load_parity == parity_q);
        a_load_free: assert (claims[parity_q] == '0);
      end
      if (pixels_q && u_former.pix_req && u_former.center_row) a_load_first: assert (hold_q);

      // While W streams in, the former works with W's geometry, from the copy
      // until the load and from W's bank after it
      if (own_pixels) a_frame_geom: assert (u_former.geom == expect_q.geom);

      // W's steps, window, jobs and flush all carry W's parity
      if (own_pixels) begin
        a_frame_parity: assert (u_former.in_frame_q && (u_former.parity_q == parity_q));
      end
      if (window_q) a_window_parity: assert (u_former.u_regs.parity_q == parity_q);
      if (own_final) a_final_parity: assert (final_job.parity == parity_q);
      if (own_early) a_early_parity: assert (early_job.parity == parity_q);
      if (sweeps_q && u_former.flush_q) begin
        a_flush_parity: assert (u_former.flush_parity_q == parity_q);
      end

      // No job or end of W reads W's bank before W has a pixel in row R, which
      // is where the front proof vouches for what the copy took
      if (reads_bank) a_row_r_first: assert (row_r_seen);

      // W's token carries its parity and work, and the bank holds what W
      // loaded until W's token has left the scorer
      if (token_due_q) begin
        a_token_due: assert (u_former.u_regs.eof_valid_q &&
                             (u_former.u_regs.eof_q.parity == parity_q) &&
                             (u_former.u_regs.eof_q.had_work == work_q));
      end
      if (own_token) a_own_token: assert ((eof.parity == parity_q) && (eof.had_work == work_q));
      if (reads_bank) a_bank_held: assert (bank_view(bank[0][parity_q]) == expect_q);
    end
  end

  // Harness, step queue, stream and window
  always_comb begin
    if (rst_ni) begin
      if (!chosen_q) begin
        h_unchosen: assert (!pixels_q && !row_r_q && !sweeps_q && !parked && (mark_q == '0) &&
                            !window_q && !token_due_q && !live_q && !work_q && !read_q &&
                            !pending_q && !finished_q && (token_watched_q == '0) && !claim_q &&
                            !hold_q);
      end
      h_queue_count: assert (32'(u_former.count_q) <= STEP_DEPTH);
      h_queue_tail: assert (u_former.tail_q == 2'(u_former.head_q + u_former.count_q));
      if (u_former.flush_req_q) begin
        h_sweep_room: assert ((32'(u_former.count_q) < STEP_DEPTH) &&
                              (u_former.flush_q || u_former.stat_end_q) &&
                              (32'(u_former.sweep_q) < R));
      end
      h_park_depth: assert (u_former.u_park.DEPTH == PARK_DEPTH);
      h_park_count: assert (32'(u_former.u_park.count_q) <= PARK_DEPTH);
      h_park_tail: assert (u_former.u_park.tail_q ==
                           PARK_IDX_W'(u_former.u_park.head_q + u_former.u_park.count_q));

      if (u_former.in_frame_q) h_stream_open: assert (u_stream.open_q);
      if (u_stream.open_q && !u_former.in_frame_q) h_stream_abort: assert (u_former.abort_done_q);
      if (u_former.abort_done_q) begin
        h_abort_entry: assert (!u_former.in_frame_q && u_stream.held_q &&
                               u_stream.held_entry_q.has_abort && u_stream.held_entry_q.has_pixel);
      end
      if (u_former.read_done_q) begin
        h_read_entry: assert (u_former.in_frame_q && u_stream.held_q &&
                              u_stream.held_entry_q.has_pixel && !u_stream.held_entry_q.has_abort &&
                              !u_stream.held_entry_q.start && u_stream.held_entry_q.row_r &&
                              !u_former.abort_done_q && !u_former.flush_q && !u_former.late_q &&
                              !u_former.stat_end_q);
      end

      if (after_marker_q) begin
        h_marker_empty: assert ((u_former.u_regs.job_count_q == '0) &&
                                (u_former.u_regs.pads_q == '0) && !u_former.u_regs.had_work_q);
      end
      if (window_q) h_window_work: assert (u_former.u_regs.had_work_q == work_q);
      h_job_depth: assert (u_former.u_regs.JOB_DEPTH == JOB_DEPTH);
      h_job_count: assert (32'(u_former.u_regs.job_count_q) <= JOB_DEPTH);
    end
  end

  // Job queue: entries below the count hold a job, and while the window holds
  // W every queued job is W's
  for (genvar i = 0; i < JOB_DEPTH; i++) begin : g_job
    always_comb begin
      if (rst_ni) begin
        h_job_flags: assert ((32'(u_former.u_regs.job_count_q) > i) ==
                             (u_former.u_regs.job_final_q[i] || u_former.u_regs.job_early_q[i]));
        if (window_q && (32'(u_former.u_regs.job_count_q) > i)) begin
          h_job_parity: assert (u_former.u_regs.job_q[i].parity == parity_q);
        end
      end
    end
  end

  // Claims: one frame at most per parity, busy exactly while one exists, and
  // the frame in the window ends with a marker in row R
  always_comb begin
    if (rst_ni) begin
      if (u_former.load_pending_q) begin
        h_pending_frame: assert (u_former.in_frame_q && !u_former.row_r_seen_q);
      end
      if (u_former.in_frame_q && !u_former.row_r_seen_q && !u_former.load_pending_q) begin
        h_claims_start: assert (claims[u_former.parity_q] == '0);
      end
      if (u_former.flush_q) h_flush_alone: assert (!(u_former.in_frame_q && u_former.row_r_seen_q));
      if (!after_marker_q) begin
        h_window_row_r: assert ((u_former.count_q != '0) ?
                                (step_column[head_slot] || u_former.step_q[head_slot].row_r_seen) :
                                tail_row_r);
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_parity
    always_comb begin
      if (rst_ni) begin
        h_claims_one: assert (claims[p] <= CLAIM_W'(1));
        h_claims_busy: assert (u_former.busy_q[p] == (claims[p] != '0));
      end
    end
  end

  // W's stages
  always_comb begin
    if (rst_ni) begin
      h_own_claims: assert (own_claims == CLAIM_W'(claim_q));
      h_own_run: assert (!own_split);
      if (hold_q) begin
        h_hold_bank: assert (bank_view(bank[0][parity_q]) == expect_q);
        h_hold_parity: assert (claim_q || (token_due_q && !work_q) || own_pixels);
      end
      if (pending_q) begin
        h_pending_own: assert (own_pixels && u_former.load_pending_q && !hold_q);
      end
      if (own_pixels && !pending_q) h_loaded_own: assert (!u_former.load_pending_q && hold_q);
      if (chosen_q && !hold_q && !finished_q) begin
        h_early_abort: assert (!read_q && !work_q && !live_q && !window_q && !own_columns &&
                               !sweeps_q && (own_pixels == pending_q));
      end
      if (read_q) h_read_row_r: assert (row_r_q);
      if (read_q && !token_due_q && (token_watched_q == '0) && !finished_q) begin
        h_read_window: assert (window_q || own_columns);
      end
      if (live_q || claim_q || window_q || own_columns || sweeps_q ||
          (own_pixels && u_former.read_done_q)) begin
        h_columns_read: assert (read_q);
      end
      if (work_q) begin
        h_work_live: assert ((live_q || finished_q) &&
                             (window_q || token_due_q || (token_watched_q != '0) || finished_q));
      end
      if (own_marker) h_marker_last: assert (!own_stream);
      if (parked) begin
        h_parked: assert (u_former.late_q && !sweeps_q && !own_pixels);
      end
      h_parked_once: assert ((park_mark_q & (park_mark_q - 1'b1)) == '0);
      if (sweeps_q) begin
        h_sweeps: assert ((u_former.stat_end_q || u_former.flush_q) &&
                          (u_former.flush_q || (u_former.parity_q == parity_q)) &&
                          !own_pixels);
      end
      if (token_due_q) begin
        h_due_empty: assert (!own_stream && !own_columns && !own_marker && !window_q);
      end
      if (token_watched_q != '0) begin
        h_scorer_empty: assert (!own_stream && !own_columns && !own_marker && !window_q &&
                                !token_due_q);
      end
      if (finished_q) begin
        h_finished_empty: assert (!own_stream && !own_columns && !own_marker && !window_q &&
                                  !live_q && !claim_q && !hold_q &&
                                  (!work_q || (!token_due_q && (token_watched_q == '0))));
      end

      // W's parity is busy from W's first read in row R on
      if (read_q && !finished_q && !own_token) begin
        h_busy_read: assert (u_former.busy_q[parity_q] || (u_former.read_done_q && pixels_q));
      end
    end
  end

  for (genvar i = 0; i < STEP_DEPTH; i++) begin : g_step
    localparam int unsigned PREV = (i + STEP_DEPTH - 1) % STEP_DEPTH;
    localparam int unsigned NEXT = (i + 1) % STEP_DEPTH;

    always_comb begin
      if (rst_ni) begin
        if (occupied[i] && mark_q[i]) begin
          a_step_parity: assert (u_former.step_q[i].parity == parity_q);
          if (2'(i) == head_slot) begin
            h_step_first: assert (window_q || after_marker_q);
          end else begin
            h_step_follows: assert (mark_q[PREV] || (u_former.step_q[PREV].kind != 2'd0));
          end
        end
        if (window_q && occupied[i] && (2'(i) == head_slot)) h_step_window: assert (mark_q[i]);
        if (occupied[i] && step_column[i]) begin
          h_column_row_r: assert (step_next_in[i] ?
                                  (step_column[NEXT] || u_former.step_q[NEXT].row_r_seen) :
                                  tail_row_r);
        end
      end
    end
  end

  // Parked aborts are below row R, and W's carries W's parity
  for (genvar i = 0; i < PARK_DEPTH; i++) begin : g_park
    always_comb begin
      if (rst_ni) begin
        if (park_occupied[i]) h_park_row_r: assert (!u_former.u_park.tag_q[i].row_r_seen);
        if (park_mark_q[i]) begin
          h_park_own: assert (park_occupied[i] && (u_former.u_park.tag_q[i].parity == parity_q));
        end
      end
    end
  end

  for (genvar j = 0; j < TOKENS; j++) begin : g_token
    always_comb begin
      if (rst_ni) begin
        if (32'(token_count_q) <= j) begin
          h_token_empty: assert (!token_watched_q[j] && !token_work_q[j] && !token_parity_q[j]);
        end
        if ((32'(token_count_q) > j) && token_watched_q[j]) begin
          h_token_own: assert ((token_parity_q[j] == parity_q) && (token_work_q[j] == work_q));
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (own_final && final_ready_i);
      cover (own_end);
      cover (own_token_done && work_q);
      cover ((32'(token_count_q) > 2) && token_watched_q[2] && token_work_q[2]);
      cover (live_q && bank_load);
      cover (finished_q && work_q && bank_load && (bank_load_parity == parity_q));
      cover (u_former.late_alloc && park_mark_q[PARK_IDX_W'(u_former.u_park.head_q + 1'b1)]);
      cover (start_load && (u_former.busy_q == 2'b11));
      cover (u_former.pixel_pending && u_former.center_row && u_former.load_pending_q &&
             u_former.busy_q[u_former.parity_q]);
      cover (own_load && (bank_view(committed_bank) != expect_q));
    end
  end

endmodule
