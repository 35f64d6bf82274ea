// Window former and line store against a behavioral window model

module tb_former;
  import bsu_pkg::*;

  parameter int unsigned NUM_HEADS = 2;
  parameter int unsigned MAX_COLS = 64;
  parameter int unsigned ECHOES = 3;
  parameter int unsigned KERNEL_RADIUS = 2;
  parameter int unsigned FRAMES = 47;
  parameter int unsigned SEED = 1;

  localparam int unsigned R = KERNEL_RADIUS;
  localparam int unsigned LS_WORD_W = 2 * R * SUMMARY_W + R * ECHOES * CENTER_W;
  localparam int unsigned FIFO_DEPTH = PIXEL_FIFO_DEPTH;
  localparam int unsigned MAX_CYCLES = 2_000_000;
  // Pixel gap of the back-to-back frames, enough for a pixel write and the
  // 2.5 sweep columns per pixel that a 40-to-16 narrowing takes
  localparam int unsigned STEADY_GAP = 4 * NUM_HEADS + 2;
  // Sweep columns that may run before the next frame's first pixel is written
  localparam int unsigned HEAD_START = 2;
  // Runs of one-echo centers in the flushed rows of frame 14 at one head
  localparam int BURST_START = 16;
  localparam int BURST_EVERY = 48;
  // Frame starts behind busy banks, in the last seven frames
  localparam int LOAD_FULL = FRAMES - 7;
  localparam int LOAD_CUT = FRAMES - 6;
  localparam int LOAD_DROP = FRAMES - 5;
  localparam int LOAD_START = FRAMES - 4;
  localparam int DROP_FULL = FRAMES - 3;
  localparam int DROP_CUT = FRAMES - 2;
  localparam int DROP_REWIND = FRAMES - 1;
  // Cycles that row R of LOAD_START waits at the FIFO output before the scorer
  // lets the token of LOAD_FULL go
  localparam int LOAD_HOLD = 40;
  localparam int LOAD_HOLD_LIMIT = 20000;

  typedef center_word_t [ECHOES-1:0] centers_t;

  typedef struct packed {
    pixel_hdr_t hdr;
    centers_t   echoes;
  } entry_t;

  typedef struct {
    int                   frame;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    summary_t [LANES-1:0] lanes;
    centers_t             echoes;
  } final_exp_t;

  typedef struct {
    int                        frame;
    logic [ROW_W-1:0]          row;
    logic [COL_W-1:0]          col;
    summary_t [1:0][LANES-1:0] lanes;
    centers_t                  echoes;
  } early_exp_t;

  typedef struct {
    int frame;
    int col;
    int cycle;
  } sweep_job_t;

  typedef struct {
    int                frame;
    bit                started;
    cause_e            cause;
    logic              had_work;
    logic [STAT_W-1:0] echoes_in;
    logic [STAT_W-1:0] sat_pixels;
    logic [STAT_W-1:0] drop_abort;
  } token_exp_t;

  logic clk;
  logic rst_n;
  logic check_now;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Shared line store
  logic [NUM_HEADS-1:0]                ls_req;
  logic [NUM_HEADS-1:0]                ls_we;
  logic [NUM_HEADS-1:0][    COL_W-1:0] ls_addr;
  logic [NUM_HEADS-1:0][LS_WORD_W-1:0] ls_wdata;
  logic [NUM_HEADS-1:0][LS_WORD_W-1:0] ls_wmask;
  logic [NUM_HEADS-1:0]                ls_gnt;
  logic [NUM_HEADS-1:0]                ls_rvalid;
  logic [NUM_HEADS-1:0][LS_WORD_W-1:0] ls_rdata;
  logic [NUM_HEADS-1:0]                head_done;

  bsu_line_store #(
      .NUM_HEADS(NUM_HEADS),
      .MAX_COLS (MAX_COLS),
      .WORD_W   (LS_WORD_W)
  ) u_line_store (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .req_i   (ls_req),
      .we_i    (ls_we),
      .addr_i  (ls_addr),
      .wdata_i (ls_wdata),
      .wmask_i (ls_wmask),
      .gnt_o   (ls_gnt),
      .rvalid_o(ls_rvalid),
      .rdata_o (ls_rdata)
  );

  function automatic logic any_echo(input centers_t centers);
    for (int e = 0; e < ECHOES; e++) if (centers[e].echo.valid) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int echo_count(input centers_t centers);
    int count = 0;
    for (int e = 0; e < ECHOES; e++) count += int'(centers[e].echo.valid);
    return count;
  endfunction

  function automatic int final_kernel(input int lane);
    return (R > 1) ? int'(KMAP_R2[2][lane]) : int'(KMAP_R1[lane]);
  endfunction

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head

    // Stimulus and expected results
    entry_t      entries         [     $];
    int          entry_gap       [     $];
    int          pop_time        [     $];
    final_exp_t  finals          [     $];
    early_exp_t  earlies         [     $];
    token_exp_t  tokens          [     $];
    geom_t       start_geom      [     $];
    int          start_frame     [     $];
    logic        start_parity    [     $];
    int          token_order     [     $];
    geom_t       frame_geom      [FRAMES];
    logic        frame_parity    [FRAMES];
    int unsigned rng;
    int          aggressor_final;
    int          aggressor_early;
    int          finals_seen;
    int          earlies_seen;
    int          tokens_seen;

    // Flush pacing probes: a slow last line followed by silence (1), by a fast
    // next frame (2), by a next frame of another width at a steady rate (3) or
    // by a much narrower frame at the narrow-frame rate limit (4)
    int          pace_mode       [FRAMES];
    int          last_line_first [FRAMES];
    int          last_line_last  [FRAMES];
    int          next_start      [FRAMES];
    int          next_row_r      [FRAMES];
    sweep_job_t  last_row_jobs   [     $];
    int          sweep_first_time[FRAMES];
    int          sweep_first_col [FRAMES];
    int          sweep_last_time [FRAMES];
    int          sweep_last_col  [FRAMES];
    int          pace_checks;
    int          hold_index;
    int          limit_first;
    int          limit_last;
    int          limit_row_r;
    int          limit_stalls;
    int          limit_fill;
    bit          rule_entry      [     $];
    bit          rule_now;
    int          rule_stalls;
    int          rule_entries;
    int          load_drop_index;
    int          drop_abort_index;
    logic        drop_cut_live;
    int          load_start_index;
    int          load_row_r_index;

    function automatic int unsigned rand_int(input int unsigned range);
      rng ^= rng << 13;
      rng ^= rng >> 17;
      rng ^= rng << 5;
      return rng % range;
    endfunction

    function automatic void push(input entry_t entry, input int gap);
      entries.push_back(entry);
      entry_gap.push_back(gap);
      rule_entry.push_back(rule_now);
    endfunction

    function automatic entry_t abort_entry(input cause_e cause);
      entry_t entry = '0;
      entry.hdr.abort_valid = 1'b1;
      entry.hdr.abort_cause = cause;
      return entry;
    endfunction

    task automatic build();
      bit parity = 1'b0;
      bit merge_abort = 1'b0;
      int pace_next = 0;
      for (int f = 0; f < FRAMES; f++) begin
        int         cols = 16 + int'(rand_int(9));
        int         rows = 2 * R + 1 + int'(rand_int(5));
        int         fate = int'(rand_int(10));
        int         accepted;
        bit         directed = (h == 0) && (f == 0);
        summary_t   sums                                 [][];
        centers_t   echoes                               [][];
        token_exp_t token;
        int         scored_echoes = 0;
        int         rate = 1 + int'(rand_int(12));
        int         pace_from = pace_next;

        token = '{
            frame: f,
            started: 1'b1,
            cause: CAUSE_NONE,
            had_work: 1'b0,
            echoes_in: '0,
            sat_pixels: '0,
            drop_abort: '0
        };
        if (directed) begin
          cols = 16;
          rows = 7;
          fate = 0;
        end

        // Every run starts with two complete frames, the second with a slow last
        // line, then a frame that comes fast and is truncated within its first R
        // rows while the flush before it runs. The scheduler holds the token of
        // frame 1 until frame 3 has passed row R, so the truncated frame closes
        // after a frame on the same bank has started work. Frames 4 and 5 are
        // complete, and the token of frame 4 is slow to leave the scorer, so row
        // R of frame 6 has to wait for its bank load. Frames 6 to 8 are complete,
        // and the last lines of 6 and 7 come slowly, followed by silence and by a
        // fast frame.
        // Frame 9 never gets a pixel. Frames 10 to 13 follow each other without
        // blanking at a steady rate, each narrower, wider and as wide as the
        // one before. Frame 15 is 16 columns wide and follows frame 14, up to
        // 512 columns wide, at once. Its first R rows come at the slowest rate
        // the narrow-frame rule allows and row R right behind them at full rate.
        // Frames 16 to 23 are 16 columns wide and come at 2 x NUM_HEADS cycles
        // per pixel without blanking. Frames 17 and 18 are cut by the next frame
        // start after two pixels each, so two aborts meet the flush of frame 16.
        // None of them may find the pixel FIFO full. The last seven frames put
        // frame starts behind busy banks. LOAD_FULL is complete, LOAD_CUT is
        // aborted after the first pixel of its row R, and LOAD_DROP and
        // LOAD_START follow at once while the scorer holds the token of
        // LOAD_FULL, so both banks are busy. LOAD_DROP is aborted after its row
        // 0, which drops its load. DROP_FULL, DROP_CUT and DROP_REWIND repeat the
        // first three, but the scorer takes the token of DROP_FULL and holds back
        // its done. DROP_CUT has no work and gives its bank back as its window
        // closes, so a load that DROP_REWIND failed to drop would find a free bank.
        if (f <= 1 || (f >= 3 && f <= 8) || (f >= 10 && f <= 23)) fate = 0;
        if (f == LOAD_FULL || f == LOAD_START || f == DROP_FULL) fate = 0;
        if (f == 2 || f == LOAD_CUT || f == LOAD_DROP || f == DROP_CUT || f == DROP_REWIND) begin
          fate = 6;
        end
        if (f == 17 || f == 18) fate = 7;
        rule_now = (f >= 16 && f <= 23);
        if (f == 9) fate = 9;
        if (f >= 10 && f <= 13) cols = (f == 11) ? 16 : 40;
        if (f == 14) cols = (MAX_COLS < 512) ? int'(MAX_COLS) : 512;
        if (f >= 15 && f <= 23) cols = 16;
        pace_next    = 0;
        pace_mode[f] = 0;
        if (f >= 10 && f <= 12) begin
          pace_mode[f] = 3;
        end else if (f == 14) begin
          pace_mode[f] = 4;
        end else if (f == 1 || f == 7) begin
          pace_mode[f] = 2;
        end else if (f == 6) begin
          pace_mode[f] = 1;
        end else if (f > 5 && (f < 13 || f > 23) && fate < 6 && f + 1 < LOAD_FULL) begin
          if (rand_int(4) == 0) pace_mode[f] = 1 + int'(rand_int(2));
        end

        // Frame whose first pixel never completed
        if (fate == 9) begin
          if (merge_abort) push(abort_entry(CAUSE_TRUNCATED), 0);
          merge_abort   = 1'b0;
          pace_next     = 0;
          token.started = 1'b0;
          token.cause   = cause_e'(3'(1 + rand_int(3)));
          tokens.push_back(token);
          token_order.push_back(f);
          push(abort_entry(token.cause),
               (pace_from == 1) ? 2 * int'(R) * 40 * 24 + 400 : int'(rand_int(4)));
          continue;
        end

        accepted = rows * cols;
        if (f == 2) begin
          accepted = 1 + int'(rand_int(R * cols - 1));
        end else if (f == LOAD_CUT || f == DROP_CUT) begin
          accepted = R * cols + 1;
        end else if (f == LOAD_DROP || f == DROP_REWIND) begin
          accepted = cols;
        end else if (f == 17 || f == 18) begin
          accepted = 2;
        end else if (fate >= 6) begin
          accepted = (rand_int(2) == 0) ? 1 + int'(rand_int(3 * cols)) :
              1 + int'(rand_int(rows * cols - 1));
        end

        // Pixels
        sums   = new[rows];
        echoes = new[rows];
        for (int r = 0; r < rows; r++) begin
          sums[r]   = new[cols];
          echoes[r] = new[cols];
          for (int c = 0; c < cols; c++) begin
            summary_t sum = '0;
            centers_t cw = '0;
            if (directed) begin
              if (r == 3 && c == 5) begin
                sum.present   = 1'b1;
                sum.source    = SAT_SRC_PILEUP;
                sum.range     = 14'd1234;
                sum.intensity = 12'd4000;
              end
              cw[0].echo.valid = 1'b1;
              cw[0].echo.range = RANGE_W'(r * 64 + c);
            end else begin
              if (rand_int(6) == 0) begin
                sum.present   = 1'b1;
                sum.source    = sat_src_e'(rand_int(2));
                sum.range     = RANGE_W'(rand_int(1 << RANGE_W));
                sum.intensity = INTENSITY_W'(1 + rand_int((1 << INTENSITY_W) - 1));
              end
              for (int e = 0; e < ECHOES; e++) begin
                if (rand_int(5) < 2) begin
                  cw[e].echo.valid  = 1'b1;
                  cw[e].echo.range  = RANGE_W'(rand_int(1 << RANGE_W));
                  cw[e].echo.amp    = AMP_W'(rand_int(1 << AMP_W));
                  cw[e].echo.width  = WIDTH_W'(rand_int(1 << WIDTH_W));
                  cw[e].echo.pileup = 1'(rand_int(2));
                  cw[e].saturated   = 1'(rand_int(2));
                end
              end
            end
            // With one head, frame 14 comes every two cycles and a center with
            // work holds the job ports for two cycles at R = 2, so the engine
            // budget leaves it echoes in one column of four. At R = 2 each
            // pixel of frame 15 flushes up to 32 columns of its last R rows,
            // which get runs of eight one-echo centers 48 pixels apart in
            // raster order. Such a run is at the edge of the burst limit and
            // fills the job queue while the sweeps need nearly every slot.
            if (NUM_HEADS == 1 && pace_mode[f] == 4) begin
              if (R > 1 && r >= rows - int'(R)) begin
                int flushed = (r - (rows - int'(R))) * cols + c;
                if (!(flushed >= BURST_START && (flushed - BURST_START) % BURST_EVERY < 8)) begin
                  cw = '0;
                end else begin
                  for (int e = 1; e < ECHOES; e++) cw[e] = '0;
                  cw[0].echo.valid = 1'b1;
                end
              end else if (c % 4 != 0) begin
                cw = '0;
              end
            end
            sums[r][c]   = sum;
            echoes[r][c] = cw;
          end
        end

        frame_geom[f] = '{rows: COUNT_W'(rows), cols: COUNT_W'(cols)};
        start_geom.push_back(frame_geom[f]);
        start_frame.push_back(f);
        parity = !parity;
        start_parity.push_back(parity);

        for (int i = 0; i < accepted; i++) begin
          entry_t entry = '0;
          int gap;
          int r = i / cols;
          int c = i % cols;
          if (i == 0 && merge_abort) begin
            entry.hdr.abort_valid = 1'b1;
            entry.hdr.abort_cause = CAUSE_TRUNCATED;
          end
          entry.hdr.pixel_valid = 1'b1;
          entry.hdr.frame_start = (i == 0);
          entry.hdr.line_end    = (c == cols - 1);
          entry.hdr.frame_end   = (i == rows * cols - 1);
          entry.hdr.row         = ROW_W'(r);
          entry.hdr.col         = COL_W'(c);
          entry.hdr.summary     = sums[r][c];
          entry.echoes          = echoes[r][c];
          if (rule_now) begin
            gap = 2 * NUM_HEADS;
          end else if (f == LOAD_DROP || f == DROP_REWIND ||
                       (f == LOAD_START && i <= R * cols)) begin
            gap = 1;
          end else if (pace_mode[f] == 4) begin
            gap = 2 * NUM_HEADS;
            if (r == rows - 1 && c == 0) last_line_first[f] = entries.size();
            if (r == rows - 1 && c == cols - 1) last_line_last[f] = entries.size();
          end else if (pace_from == 4) begin
            if (i == 0 || i == R * cols) begin
              gap = 1;
            end else if (i < R * cols) begin
              gap = (NUM_HEADS * (2 * cols + int'(frame_geom[f-1].cols)) + cols - 1) / cols;
              // Row R-1 may end too soon for the spare slots when R x COLS is small
              if (gap < (NUM_HEADS * (R * cols - 1 + R * int'(frame_geom[f-1].cols)) + R * cols - 2) /
                      (R * cols - 1))
                gap = (NUM_HEADS * (R * cols - 1 + R * int'(frame_geom[f-1].cols)) + R * cols - 2) /
                    (R * cols - 1);
            end else begin
              gap = 2 * NUM_HEADS;
            end
            if (i == 0) limit_first = entries.size();
            if (i == R * cols) limit_row_r = entries.size();
            limit_last = entries.size();
          end else if (pace_mode[f] != 0 && r == rows - 1) begin
            gap = (pace_mode[f] == 3) ? STEADY_GAP : 40;
            if (c == 0) last_line_first[f] = entries.size();
            if (c == cols - 1) last_line_last[f] = entries.size();
          end else if (pace_from == 2 && i < (R + 1) * cols) begin
            gap = 0;
          end else if (pace_from == 3 && i < (R + 1) * cols) begin
            gap = (i == 0) ? 0 : STEADY_GAP;
          end else if (pace_from == 1 && i == 0) begin
            gap = 2 * int'(R) * 40 * cols + 400;
          end else begin
            gap = int'(rand_int(rate));
          end
          if (pace_from >= 2 && i == 0) next_start[f-1] = entries.size();
          if (pace_from >= 2 && i == R * cols) next_row_r[f-1] = entries.size();
          if (f == 3 && i == R * cols) hold_index = entries.size();
          if (f == LOAD_DROP && i == 0) load_drop_index = entries.size();
          if (f == LOAD_START && i == 0) load_start_index = entries.size();
          if (f == LOAD_START && i == R * cols) load_row_r_index = entries.size();
          push(entry, gap);
          token.echoes_in += STAT_W'(echo_count(echoes[r][c]));
          token.sat_pixels += STAT_W'(sums[r][c].present);
        end
        merge_abort = 1'b0;

        // Expected jobs, in raster order of their centers
        for (int r = 0; r < rows; r++) begin
          for (int c = 0; c < cols; c++) begin
            bit do_final;
            bit do_early;
            if (r * cols + c >= accepted || !any_echo(echoes[r][c])) continue;
            do_final = (accepted == rows * cols) ||
                       ((r + R < rows) && ((r + R) * cols + ((c + R < cols) ? c + R : cols - 1)
                                           < accepted));
            do_early = (R > 1) && ((accepted == rows * cols) ||
                                   ((r + R < rows) &&
                                    ((r + R) * cols + ((c + 1 < cols) ? c + 1 : cols - 1)
                                     < accepted)));
            if (do_final) begin
              final_exp_t item;
              item.frame  = f;
              item.row    = ROW_W'(r);
              item.col    = COL_W'(c);
              item.echoes = echoes[r][c];
              for (int l = 0; l < LANES; l++) begin
                int k = final_kernel(l);
                int y = r + kernel_dy(k);
                int x = c + kernel_dx(k);
                item.lanes[l] = (y >= 0 && y < rows && x >= 0 && x < cols) ? sums[y][x] : '0;
              end
              finals.push_back(item);
              scored_echoes += echo_count(echoes[r][c]);
              token.had_work = 1'b1;
            end
            if (do_early) begin
              early_exp_t item;
              item.frame  = f;
              item.row    = ROW_W'(r);
              item.col    = COL_W'(c);
              item.echoes = echoes[r][c];
              for (int p = 0; p < 2; p++) begin
                for (int l = 0; l < LANES; l++) begin
                  int k = int'(KMAP_R2[p][l]);
                  int y = r + kernel_dy(k);
                  int x = c + kernel_dx(k);
                  item.lanes[p][l] = (y >= 0 && y < rows && x >= 0 && x < cols) ? sums[y][x] : '0;
                end
              end
              earlies.push_back(item);
              token.had_work = 1'b1;
            end
          end
        end

        // Frame end or abort
        if (accepted < rows * cols) begin
          // Parity and slots go back when no pixel of row R was accepted.
          if (accepted <= R * cols) parity = !parity;
          token.drop_abort = token.echoes_in - STAT_W'(scored_echoes);
          if (f < LOAD_CUT && (f == 17 || f == 18 || rand_int(2) == 0)) begin
            token.cause = CAUSE_TRUNCATED;
            merge_abort = 1'b1;
          end else begin
            token.cause = cause_e'(3'(1 + rand_int(3)));
            push(abort_entry(token.cause), (f >= LOAD_CUT) ? 1 : int'(rand_int(rate)));
            if (f == DROP_REWIND) drop_abort_index = entries.size() - 1;
          end
        end
        tokens.push_back(token);
        token_order.push_back(f);
        pace_next = pace_mode[f];
      end
      if (merge_abort) push(abort_entry(CAUSE_TRUNCATED), 0);
    endtask

    // Former under test
    logic                             pix_valid;
    logic                             pix_ready;
    entry_t                           pix_head;
    bank_cfg_t [      1:0]            bank;
    logic                             start_load;
    geom_t                            copy_geom;
    logic                             bank_load;
    logic                             bank_load_parity;
    logic                             final_valid;
    logic                             final_ready;
    job_t                             final_job;
    summary_t  [LANES-1:0]            final_lanes;
    centers_t                         final_echoes;
    logic                             early_valid;
    logic                             early_ready;
    job_t                             early_job;
    summary_t  [      1:0][LANES-1:0] early_lanes;
    centers_t                         early_echoes;
    logic                             eof_valid;
    logic                             eof_ready;
    eof_t                             eof;
    logic                             eof_done;
    logic                             eof_done_parity;
    logic                             eof_done_work;

    bsu_window_former #(
        .NUM_HEADS    (NUM_HEADS),
        .HEAD         (h),
        .MAX_COLS     (MAX_COLS),
        .ECHOES       (ECHOES),
        .KERNEL_RADIUS(KERNEL_RADIUS),
        .LS_WORD_W    (LS_WORD_W)
    ) u_former (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .pix_valid_i       (pix_valid),
        .pix_ready_o       (pix_ready),
        .pix_hdr_i         (pix_head.hdr),
        .pix_echoes_i      (pix_head.echoes),
        .ls_req_o          (ls_req[h]),
        .ls_we_o           (ls_we[h]),
        .ls_addr_o         (ls_addr[h]),
        .ls_wdata_o        (ls_wdata[h]),
        .ls_wmask_o        (ls_wmask[h]),
        .ls_gnt_i          (ls_gnt[h]),
        .ls_rvalid_i       (ls_rvalid[h]),
        .ls_rdata_i        (ls_rdata[h]),
        .bank_i            (bank),
        .start_load_o      (start_load),
        .start_geom_i      (copy_geom),
        .bank_load_o       (bank_load),
        .bank_load_parity_o(bank_load_parity),
        .final_valid_o     (final_valid),
        .final_ready_i     (final_ready),
        .final_job_o       (final_job),
        .final_lanes_o     (final_lanes),
        .final_echoes_o    (final_echoes),
        .early_valid_o     (early_valid),
        .early_ready_i     (early_ready),
        .early_job_o       (early_job),
        .early_lanes_o     (early_lanes),
        .early_echoes_o    (early_echoes),
        .eof_valid_o       (eof_valid),
        .eof_ready_i       (eof_ready),
        .eof_o             (eof),
        .eof_done_i        (eof_done),
        .eof_done_parity_i (eof_done_parity),
        .eof_done_work_i   (eof_done_work)
    );

    // Pixel FIFO: show-ahead, each entry pushed a set gap after the one before
    entry_t fifo       [$];
    int     next_entry;
    int     last_push;

    always @(posedge clk) begin
      if (rst_n) begin
        if (pix_valid && pix_ready) begin
          fifo.pop_front();
          pop_time.push_back(cycle);
        end
        if (next_entry >= limit_first && next_entry <= limit_last &&
            cycle >= last_push + entry_gap[next_entry]) begin
          if (fifo.size() >= FIFO_DEPTH) limit_stalls++;
          if (fifo.size() > limit_fill) limit_fill = fifo.size();
        end
        if (next_entry < entries.size() && rule_entry[next_entry] &&
            cycle >= last_push + entry_gap[next_entry]) begin
          if (fifo.size() >= FIFO_DEPTH) rule_stalls++;
        end
        // The abort of DROP_REWIND waits until DROP_CUT has given its bank back
        if (next_entry < entries.size() && fifo.size() < FIFO_DEPTH &&
            cycle >= last_push + entry_gap[next_entry] &&
            !(next_entry == drop_abort_index && drop_cut_live)) begin
          fifo.push_back(entries[next_entry]);
          rule_entries += int'(rule_entry[next_entry]);
          next_entry++;
          last_push = cycle;
        end
      end
      pix_valid <= (fifo.size() != 0);
      pix_head  <= (fifo.size() != 0) ? fifo[0] : '0;
    end

    // Register file: a frame-start copy taken at each frame-start pop, and a
    // frame bank loaded from the copy. A frame holds its bank from its first
    // center-row pop until its token is done, or until the token is shown when
    // the frame had no work, because the window closes such a frame a cycle
    // before it shows the token.
    int   copy_frame;
    logic copy_parity;
    bit   copy_loaded;
    bit   copy_dropped;
    int   live_frame      [2];
    bit   frame_live      [FRAMES];
    int   tokens_shown;
    bit   token_shown;
    int   dones_seen;
    int   pop_count;
    int   entry_wait;
    int   load_drop_wait;
    bit   drop_seen;
    bit   drop_pending;
    bit   drop_held;
    bit   drop_other_free;
    bit   load_drop_both_live;
    bit   load_dropped;
    int   load_start_wait;
    int   load_row_r_wait;
    int   load_hold_cycles;
    int   load_cycle;
    bit   load_both_live;
    int   dropped_loads;

    function automatic void release_bank(input int f);
      if (f >= 0 && f < FRAMES && frame_live[f]) begin
        frame_live[f] = 1'b0;
        if (live_frame[frame_parity[f]] == f) live_frame[frame_parity[f]] = -1;
      end
    endfunction

    always @(posedge clk) begin
      if (rst_n) begin
        automatic bit popped = pix_valid && pix_ready;
        automatic bit start_pop = popped && pix_head.hdr.pixel_valid && pix_head.hdr.frame_start;
        automatic bit abort_taken = pix_valid && pix_head.hdr.abort_valid &&
            pix_head.hdr.pixel_valid && u_former.abort_go;

        // Banks given back
        if (eof_done) begin
          if (dones_seen < token_order.size() && eof_done_work) begin
            release_bank(token_order[dones_seen]);
          end
          dones_seen++;
        end
        if (eof_valid && !token_shown) begin
          if (tokens_shown < token_order.size() && !eof.had_work) begin
            release_bank(token_order[tokens_shown]);
          end
          tokens_shown++;
        end
        token_shown = eof_valid && !eof_ready;

        // Center rows need their frame's bank
        if (popped && pix_head.hdr.pixel_valid && 32'(pix_head.hdr.row) >= R) begin
          if (copy_frame < 0 || !copy_loaded) begin
            $error("head %0d frame %0d: row %0d written before the bank load", h, copy_frame,
                   pix_head.hdr.row);
            errors++;
          end else if (!frame_live[copy_frame]) begin
            if (live_frame[copy_parity] >= 0) begin
              $error("head %0d frame %0d: goes live on bank %0d, which frame %0d holds", h,
                     copy_frame, copy_parity, live_frame[copy_parity]);
              errors++;
            end
            frame_live[copy_frame] = 1'b1;
            live_frame[copy_parity] = copy_frame;
          end
        end

        if (popped && pop_count == drop_abort_index) begin
          drop_seen = 1'b1;
          drop_pending = (copy_frame == DROP_REWIND) && !copy_loaded;
          drop_held = (live_frame[copy_parity] == DROP_FULL);
          drop_other_free = (live_frame[!copy_parity] < 0);
        end

        if (bank_load) begin
          if (copy_frame < 0 || copy_loaded || copy_dropped) begin
            $error("head %0d: bank %0d loaded with no load pending (frame %0d, %s)", h,
                   bank_load_parity, copy_frame, copy_loaded ? "loaded" : "dropped");
            errors++;
          end else begin
            if (bank_load_parity !== copy_parity) begin
              $error("head %0d frame %0d: loads bank %0d, expected %0d", h, copy_frame,
                     bank_load_parity, copy_parity);
              errors++;
            end
            if (live_frame[bank_load_parity] >= 0) begin
              $error("head %0d frame %0d: loads bank %0d while frame %0d holds it", h, copy_frame,
                     bank_load_parity, live_frame[bank_load_parity]);
              errors++;
            end
            if (copy_frame == LOAD_START) load_cycle = cycle;
          end
          bank[bank_load_parity].geom <= copy_geom;
          copy_loaded = 1'b1;
        end

        // A rewinding abort drops the load that is still pending. A load in the
        // abort's own cycle is still the frame's. An abort that rides on the next
        // frame-start pixel leaves the FIFO with that pixel, so we take it from
        // the former's abort grant.
        if ((abort_taken || (popped && !pix_head.hdr.pixel_valid)) && copy_frame >= 0 &&
            !frame_live[copy_frame] && !copy_loaded && !copy_dropped) begin
          copy_dropped = 1'b1;
          dropped_loads++;
          if (copy_frame == LOAD_DROP) load_dropped = 1'b1;
        end

        if (start_load !== start_pop) begin
          $error("head %0d: start load %b, frame-start pop %b", h, start_load, start_pop);
          errors++;
        end
        if (start_load) begin
          if (start_frame.size() == 0) begin
            $error("head %0d: start load without a frame start", h);
            errors++;
          end else begin
            copy_frame = start_frame.pop_front();
            copy_parity = start_parity.pop_front();
            copy_geom <= start_geom.pop_front();
            copy_loaded = 1'b0;
            copy_dropped = 1'b0;
            frame_parity[copy_frame] = copy_parity;
            if (copy_frame == LOAD_DROP) begin
              load_drop_both_live = (live_frame[0] >= 0) && (live_frame[1] >= 0);
            end
            if (copy_frame == LOAD_START) begin
              load_both_live = (live_frame[0] >= 0) && (live_frame[1] >= 0);
            end
          end
        end

        drop_cut_live <= frame_live[DROP_CUT];

        // Cycles each entry waits at the FIFO output
        if (popped) begin
          if (pop_count == load_drop_index) load_drop_wait = entry_wait;
          if (pop_count == load_start_index) load_start_wait = entry_wait;
          if (pop_count == load_row_r_index) load_row_r_wait = entry_wait;
          pop_count++;
          entry_wait = 0;
        end else if (pix_valid) begin
          entry_wait++;
          if (pop_count == load_row_r_index) load_row_r_wait = entry_wait;
        end
      end
    end

    // Scheduler and scorer: random acceptance, finals before earlies, tokens last
    int done_at[$];
    logic done_parity[$];
    logic done_work[$];

    // The scorer takes every job while frame 14 flushes and in frames 16 to 23.
    // With one head it works as the engine does while frame 15's first R rows
    // arrive, a cycle per echo for a final and two for early work, so the job
    // queue meets the backlog of the runs in frame 14's last rows.
    logic scorer_fast;
    logic engine_timed;
    int final_need;
    int early_need;
    int engine_need;
    int engine_spent;
    assign scorer_fast = ((next_entry >= limit_first) && (next_entry <= limit_last)) ||
                         (next_entry < entries.size() && rule_entry[next_entry]);
    assign engine_timed = (NUM_HEADS == 1) && (next_entry >= limit_first) &&
                          (next_entry < limit_row_r);
    assign final_need = echo_count(final_echoes);
    assign early_need = ((R > 1) ? 2 : 1) * echo_count(early_echoes);
    assign engine_need = final_valid ? final_need : early_need;

    always @(negedge clk) begin
      automatic bit load_held = (tokens.size() != 0) && (tokens[0].frame == LOAD_FULL);
      if (engine_timed) begin
        final_ready <= final_valid && (engine_spent + 1 >= engine_need);
        early_ready <= early_valid && !final_valid && (engine_spent + 1 >= engine_need);
        engine_spent <= ((final_valid || early_valid) && engine_spent + 1 < engine_need) ?
            engine_spent + 1 : 0;
      end else begin
        final_ready  <= final_valid && (scorer_fast || rand_int(4) != 0);
        early_ready  <= early_valid && !final_valid && (scorer_fast || rand_int(3) != 0);
        engine_spent <= 0;
      end
      eof_ready <= eof_valid && !final_valid && !early_valid && (scorer_fast || rand_int(
          3
      ) != 0) && !(tokens.size() != 0 && tokens[0].frame == 1 && pop_time.size() <= hold_index) &&
          !(load_held && load_row_r_wait < LOAD_HOLD && load_hold_cycles < LOAD_HOLD_LIMIT);
      if (eof_valid && load_held) load_hold_cycles++;
    end

    always @(posedge clk) begin
      eof_done <= 1'b0;
      if (rst_n) begin
        if (done_at.size() != 0 && done_at[0] <= cycle) begin
          void'(done_at.pop_front());
          eof_done        <= 1'b1;
          eof_done_parity <= done_parity.pop_front();
          eof_done_work   <= done_work.pop_front();
        end

        if (final_valid && final_ready) begin
          final_exp_t item;
          finals_seen++;
          if (finals.size() == 0) begin
            $error("head %0d: unexpected final job row %0d col %0d", h, final_job.row,
                   final_job.col);
            errors++;
          end else begin
            item = finals.pop_front();
            if (final_job.row !== item.row || final_job.col !== item.col ||
                final_job.parity !== frame_parity[item.frame] ||
                final_lanes !== item.lanes || final_echoes !== item.echoes) begin
              $error(
                  "head %0d frame %0d: final job (%0d, %0d) p%0d differs, expected (%0d, %0d) p%0d",
                  h, item.frame, final_job.row, final_job.col, final_job.parity, item.row,
                  item.col, frame_parity[item.frame]);
              errors++;
            end
            if (pace_mode[item.frame] != 0 &&
                32'(item.row) == 32'(frame_geom[item.frame].rows) - 1) begin
              if (sweep_first_time[item.frame] < 0) begin
                sweep_first_time[item.frame] = cycle;
                sweep_first_col[item.frame]  = int'(item.col);
              end
              sweep_last_time[item.frame] = cycle;
              sweep_last_col[item.frame]  = int'(item.col);
              last_row_jobs.push_back('{item.frame, int'(item.col), cycle});
            end
            if (bank[final_job.parity].geom !== frame_geom[item.frame]) begin
              $error("head %0d frame %0d: bank changed under a pending job", h, item.frame);
              errors++;
            end
            if (h == 0 && item.frame == 0) begin
              for (int l = 0; l < LANES; l++) aggressor_final += int'(final_lanes[l].present);
              // The aggressor sits at (3, 5), in the newest column of center (3, 5 - R).
              if (item.row == 3 && item.col == COL_W'(5 - R)) begin
                for (int l = 0; l < LANES; l++) begin
                  if (final_lanes[l].present !== (l == ((R > 1) ? 5 : 4))) begin
                    $error("center (3, %0d): lane %0d present %0b", 5 - R, l,
                           final_lanes[l].present);
                    errors++;
                  end
                end
              end
            end
          end
        end

        if (early_valid && early_ready) begin
          early_exp_t item;
          earlies_seen++;
          if (earlies.size() == 0) begin
            $error("head %0d: unexpected early job row %0d col %0d", h, early_job.row,
                   early_job.col);
            errors++;
          end else begin
            item = earlies.pop_front();
            if (early_job.row !== item.row || early_job.col !== item.col ||
                early_job.parity !== frame_parity[item.frame] ||
                early_lanes !== item.lanes || early_echoes !== item.echoes) begin
              $error("head %0d frame %0d: early job (%0d, %0d) differs, expected (%0d, %0d)", h,
                     item.frame, early_job.row, early_job.col, item.row, item.col);
              errors++;
            end
            if (h == 0 && item.frame == 0) begin
              for (int p = 0; p < 2; p++) begin
                for (int l = 0; l < LANES; l++) aggressor_early += int'(early_lanes[p][l].present);
              end
            end
          end
        end

        if (eof_valid && eof_ready) begin
          token_exp_t item;
          item.frame = -1;
          tokens_seen++;
          if (tokens.size() == 0) begin
            $error("head %0d: unexpected token", h);
            errors++;
          end else begin
            item = tokens.pop_front();
            if ((finals.size() != 0 && finals[0].frame <= item.frame) ||
                (earlies.size() != 0 && earlies[0].frame <= item.frame)) begin
              $error("head %0d frame %0d: token ahead of the frame's jobs", h, item.frame);
              errors++;
            end
            if (eof.head !== HEAD_W'(h) || eof.cause !== item.cause ||
                eof.had_work !== item.had_work || eof.stats.echoes_in !== item.echoes_in ||
                eof.stats.sat_pixels !== item.sat_pixels ||
                eof.stats.drop_abort !== item.drop_abort || eof.stats.ghosts_flagged !== '0 ||
                eof.stats.admitted !== '0 ||
                (item.started && eof.parity !== frame_parity[item.frame])) begin
              $error(
                  "head %0d frame %0d: token %p, expected cause %0d work %0b in %0d sat %0d drop %0d",
                  h, item.frame, eof, item.cause, item.had_work, item.echoes_in, item.sat_pixels,
                  item.drop_abort);
              errors++;
            end
          end
          if (item.frame == 4 || item.frame == DROP_FULL) done_at.push_back(cycle + 6000);
          else done_at.push_back(cycle + 2 + int'(rand_int(40)));
          done_parity.push_back(eof.parity);
          done_work.push_back(eof.had_work);
        end
      end
    end

    // Hazards reached, counted on the former's own signals
    int behind_sweep;
    int abort_waits;
    int rewinds;
    int rewinds_behind_flush;
    int empty_aborts;
    int busy_starts;
    int load_waits;
    bit load_wait_counted;
    int forced_steps;
    int dda_steps;
    int parked_aborts;
    int second_aborts;

    always @(posedge clk) begin
      if (rst_n) begin
        behind_sweep += int'(u_former.pix_write_gnt && u_former.flush_q);
        abort_waits += int'(u_former.abort_pending && u_former.flush_q);
        rewinds += int'(u_former.rewind);
        rewinds_behind_flush += int'(u_former.abort_pending && u_former.flush_q &&
                                     u_former.in_frame_q && !u_former.row_r_seen_q);
        empty_aborts += int'(u_former.abort_go && !u_former.in_frame_q);
        busy_starts += int'(u_former.start_load_o && u_former.busy_q[!u_former.parity_q]);
        if (u_former.pixel_pending && u_former.center_row && u_former.load_pending_q &&
            !load_wait_counted) begin
          load_waits++;
          load_wait_counted = 1'b1;
        end
        if (pix_ready) load_wait_counted = 1'b0;
        // A write asks for its next position's column at once, so a pixel
        // rarely waits for a sweep that the pacing holds back. We count every
        // sweep that a pixel or an abort asks for.
        forced_steps += int'(u_former.u_flush.flush_raise &&
                             (u_former.waits_on_flush ||
                              (u_former.pix_write_gnt && !u_former.u_flush.next_swept)));
        dda_steps += int'(u_former.u_flush.flush_raise && u_former.in_frame_q &&
                          u_former.u_flush.dda_ready && !u_former.waits_on_flush);
        parked_aborts += int'(u_former.abort_park);
        second_aborts += int'(u_former.abort_park && u_former.late_q);
      end
    end

    // End of test
    always @(posedge check_now) begin
      $display("head %0d: %0d finals, %0d earlies, %0d tokens checked", h, finals_seen,
               earlies_seen, tokens_seen);
      if (finals.size() != 0 || earlies.size() != 0 || tokens.size() != 0) begin
        $error("head %0d: %0d finals, %0d earlies, %0d tokens never came", h, finals.size(),
               earlies.size(), tokens.size());
        errors++;
      end
      if (tokens_seen != FRAMES || finals_seen == 0) begin
        $error("head %0d: too little traffic checked", h);
        errors++;
      end

      // Pacing: a sweep lasts about as long as the frame's last line took to
      // arrive, unless the next frame's pixels wait for it.
      for (int f = 0; f < FRAMES; f++) begin
        int line_time;
        int cols;
        if (pace_mode[f] == 0) continue;
        line_time = pop_time[last_line_last[f]] - pop_time[last_line_first[f]];
        cols = int'(frame_geom[f].cols);
        if (pace_mode[f] == 1 && sweep_first_time[f] >= 0 &&
            sweep_last_col[f] - sweep_first_col[f] >= 8) begin
          int span;
          int low;
          int high;
          span = sweep_last_time[f] - sweep_first_time[f];
          low  = (sweep_last_col[f] - sweep_first_col[f] - 4) * line_time / cols - 64;
          high = (sweep_last_col[f] - sweep_first_col[f] + 4) * line_time / cols + 256;
          pace_checks++;
          if (span < low || span > high) begin
            $error("head %0d frame %0d: last sweep took %0d cycles for a %0d-cycle line", h, f,
                   span, line_time);
            errors++;
          end
        end
        if (pace_mode[f] == 2 && next_row_r[f] >= 0 && next_row_r[f] < pop_time.size()) begin
          int wait_time;
          wait_time = pop_time[next_row_r[f]] - pop_time[last_line_last[f]];
          pace_checks++;
          if (wait_time > int'(R) * line_time / 2) begin
            $error("head %0d frame %0d: next frame reached row R after %0d cycles, line %0d", h, f,
                   wait_time, line_time);
            errors++;
          end
        end
        if (pace_mode[f] == 3) begin
          int old_cols;
          int new_cols;
          int wait_time;
          int allowance;
          int popped;
          int earned;
          pace_checks++;
          old_cols = int'(frame_geom[f].cols);
          new_cols = int'(frame_geom[f+1].cols);
          earned   = (new_cols > old_cols) ? new_cols : old_cols;
          if (next_start[f] < 0 || next_row_r[f] < 0 || next_row_r[f] >= pop_time.size()) begin
            $error("head %0d frame %0d: the next frame never reached row R", h, f);
            errors++;
          end else begin
            // Too slow: row R of the next frame may wait for a few sweep columns
            // that its last pixels paid for, no more.
            wait_time = pop_time[next_row_r[f]] - pop_time[next_row_r[f]-1];
            allowance = (old_cols / new_cols + 2) * (NUM_HEADS + 8) + int'(STEADY_GAP);
            $display("head %0d frame %0d: %0d to %0d columns, row R waited %0d of %0d cycles", h,
                     f, old_cols, new_cols, wait_time, allowance);
            if (wait_time > allowance) begin
              $error("head %0d frame %0d: row R of the next frame waited %0d cycles, %0d allowed",
                     h, f, wait_time, allowance);
              errors++;
            end

            // Too fast: a sweep column needs the next frame's pixels that pay
            // for it, or one of them waiting for it. A pixel earns the wider of
            // the two widths.
            popped = 0;
            foreach (last_row_jobs[j]) begin
              int column;
              int paid;
              int waited;
              if (last_row_jobs[j].frame != f) continue;
              column = (int'(R) - 1) * old_cols +
                  ((last_row_jobs[j].col + int'(R) < old_cols) ? last_row_jobs[j].col + int'(R) :
                                                                 old_cols - 1);
              while (next_start[f] + popped < pop_time.size() &&
                     pop_time[next_start[f]+popped] < last_row_jobs[j].cycle) begin
                popped++;
              end
              paid = (column + 1 - int'(HEAD_START)) * new_cols;
              paid = (paid <= 0) ? 0 : (paid + earned - 1) / earned;
              waited = (column % old_cols < new_cols) ?
                  (column / old_cols) * new_cols + column % old_cols :
                  (column / old_cols + 1) * new_cols;
              if (popped + 1 < ((paid < waited) ? paid : waited)) begin
                $error("head %0d frame %0d: sweep column %0d ran after %0d next-frame pixels", h,
                       f, column, popped);
                errors++;
              end
            end
          end
        end
      end
      $display("head %0d: %0d pacing checks", h, pace_checks);

      // A narrower frame inside the rate rule never fills the pixel FIFO
      $display("head %0d: %0d to 16 columns at the rate limit, pixel FIFO held %0d of %0d", h,
               int'(frame_geom[14].cols), limit_fill, FIFO_DEPTH);
      if (limit_stalls != 0 || limit_last <= limit_first) begin
        $error("head %0d frame 15: pixel FIFO full for %0d cycles", h, limit_stalls);
        errors++;
      end

      // Equal frames at 2 x NUM_HEADS, two of them cut while one flush runs
      $display("head %0d: %0d entries of frames 16 to 23, pixel FIFO full for %0d cycles", h,
               rule_entries, rule_stalls);
      if (rule_stalls != 0 || rule_entries < 6 * (2 * int'(R) + 1) * 16) begin
        $error("head %0d frames 16 to 23: pixel FIFO full for %0d cycles", h, rule_stalls);
        errors++;
      end

      // Hazards reached
      $display("head %0d: cycles writing behind a sweep %0d, abort waiting %0d", h, behind_sweep,
               abort_waits);
      $display("head %0d: rewinds %0d, cycles of a rewind waiting for a flush %0d", h, rewinds,
               rewinds_behind_flush);
      $display("head %0d: aborts without pixels %0d, loads dropped by an abort %0d", h,
               empty_aborts, dropped_loads);
      $display("head %0d: frame starts beside a busy bank %0d, center rows waiting for a load %0d",
               h, busy_starts, load_waits);
      $display("head %0d: flush steps asked for by a pixel %0d, paid by the next frame %0d", h,
               forced_steps, dda_steps);
      $display("head %0d: aborts parked behind a flush %0d, behind another parked abort %0d", h,
               parked_aborts, second_aborts);
      if (behind_sweep == 0 || rewinds == 0 || rewinds_behind_flush == 0 || empty_aborts == 0 ||
          busy_starts == 0 || load_waits == 0 || dropped_loads == 0 || forced_steps == 0 ||
          dda_steps == 0 || parked_aborts == 0 || second_aborts == 0 || pace_checks < 5) begin
        $error("head %0d: stimulus missed a hazard", h);
        errors++;
      end

      // Frame starts behind two busy banks
      $display("head %0d frame %0d: start waited %0d cycles, both banks held %0b, load dropped %0b",
               h, LOAD_DROP, load_drop_wait, load_drop_both_live, load_dropped);
      $display("head %0d frame %0d: start waited %0d cycles, row R %0d, both banks held %0b", h,
               LOAD_START, load_start_wait, load_row_r_wait, load_both_live);
      if (!load_drop_both_live || load_drop_wait < 0 || load_drop_wait > 2 * int'(NUM_HEADS) + 2 ||
          !load_dropped) begin
        $error("head %0d frame %0d: frame start not taken at once beside two busy banks", h,
               LOAD_DROP);
        errors++;
      end
      if (!load_both_live || load_start_wait < 0 || load_start_wait > 2 * int'(NUM_HEADS) + 2) begin
        $error("head %0d frame %0d: frame start not taken at once beside two busy banks", h,
               LOAD_START);
        errors++;
      end
      if (load_row_r_wait < LOAD_HOLD || load_cycle < 0) begin
        $error("head %0d frame %0d: row R did not wait for the bank load", h, LOAD_START);
        errors++;
      end
      $display("head %0d frame %0d: abort beside a pending load %0b, held bank %0b, free bank %0b",
               h, DROP_REWIND, drop_pending, drop_held, drop_other_free);
      if (!drop_seen || !drop_pending || !drop_held || !drop_other_free) begin
        $error("head %0d frame %0d: abort did not meet a pending load beside a free bank", h,
               DROP_REWIND);
        errors++;
      end

      if (h == 0 && (aggressor_final != 8 || aggressor_early != ((R > 1) ? 16 : 0))) begin
        $error("aggressor seen in %0d final and %0d early lanes", aggressor_final, aggressor_early);
        errors++;
      end
    end

    assign head_done[h] = (next_entry == entries.size()) && (fifo.size() == 0) &&
                          (tokens.size() == 0) && (done_at.size() == 0);

    initial begin
      rng = 32'h1234_5677 + 32'(SEED) * 32'h9E37_79B9 + 32'(h) * 32'h85EB_CA6B;
      next_entry = 0;
      last_push = 0;
      pace_checks = 0;
      hold_index = 0;
      limit_first = -1;
      limit_last = -1;
      limit_row_r = -1;
      limit_stalls = 0;
      rule_now = 1'b0;
      rule_stalls = 0;
      rule_entries = 0;
      limit_fill = 0;
      behind_sweep = 0;
      abort_waits = 0;
      rewinds = 0;
      rewinds_behind_flush = 0;
      empty_aborts = 0;
      busy_starts = 0;
      load_waits = 0;
      load_wait_counted = 1'b0;
      copy_frame = -1;
      copy_parity = 1'b0;
      copy_loaded = 1'b0;
      copy_dropped = 1'b0;
      copy_geom = '0;
      live_frame[0] = -1;
      live_frame[1] = -1;
      tokens_shown = 0;
      token_shown = 1'b0;
      dones_seen = 0;
      pop_count = 0;
      entry_wait = 0;
      load_drop_index = -1;
      drop_abort_index = -1;
      drop_seen = 1'b0;
      drop_pending = 1'b0;
      drop_held = 1'b0;
      drop_other_free = 1'b0;
      drop_cut_live = 1'b0;
      load_drop_wait = -1;
      load_drop_both_live = 1'b0;
      load_dropped = 1'b0;
      load_start_index = -1;
      load_row_r_index = -1;
      load_start_wait = -1;
      load_row_r_wait = 0;
      load_hold_cycles = 0;
      load_cycle = -1;
      load_both_live = 1'b0;
      dropped_loads = 0;
      forced_steps = 0;
      dda_steps = 0;
      parked_aborts = 0;
      second_aborts = 0;
      pix_valid = 1'b0;
      pix_head = '0;
      for (int f = 0; f < FRAMES; f++) begin
        next_start[f] = -1;
        next_row_r[f] = -1;
        sweep_first_time[f] = -1;
        frame_live[f] = 1'b0;
      end
      bank = '0;
      final_ready = 1'b0;
      early_ready = 1'b0;
      eof_ready = 1'b0;
      eof_done = 1'b0;
      eof_done_parity = 1'b0;
      eof_done_work = 1'b0;
      aggressor_final = 0;
      aggressor_early = 0;
      finals_seen = 0;
      earlies_seen = 0;
      tokens_seen = 0;
      build();
    end
  end

  initial begin
    errors    = 0;
    cycle     = 0;
    check_now = 1'b0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    while (!(&head_done) && cycle < MAX_CYCLES) @(posedge clk);
    repeat (20) @(posedge clk);

    check_now = 1'b1;
    repeat (2) @(posedge clk);

    if (cycle >= MAX_CYCLES) begin
      $error("timeout");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
