// Scheduler against window-former models: order, wait bounds, no idle cycle, token placement

module tb_engine_scheduler
  import bsu_pkg::*;
#(
    parameter int unsigned            NUM_HEADS     = 4,
    parameter int unsigned            ECHOES        = 3,
    parameter int unsigned            KERNEL_RADIUS = 2,
    parameter longint unsigned        SEED          = 1,
    parameter int unsigned            STEPS         = 400,
    parameter int unsigned            GAP_MAX       = 0,
    parameter logic            [15:0] WEIGHTS       = 16'h1111,
    // Every head opens its steps in the same cycle with all echoes valid, so the final wait bound
    // must be reached exactly.
    parameter bit                     ALIGNED       = 1'b0,
    // Every step carries a final and an early job with all echoes valid, and the heads run free. Each
    // head's early wait must then reach its own bound exactly.
    parameter bit                     DENSE         = 1'b0,
    // Pixel FIFO levels wander at random, so turns are cut short while a FIFO is filling.
    parameter bit                     FILLING       = 1'b0
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned FINAL_WAIT_MAX = (NUM_HEADS - 1) * ECHOES;
  localparam int unsigned CYCLE_LIMIT = 200000;
  localparam int unsigned LEVEL_W = $clog2(PIXEL_FIFO_DEPTH + 1);
  localparam int unsigned FILLING_LEVEL = PIXEL_FIFO_DEPTH / 2;
  localparam int unsigned SHORT_WAIT_MAX = (NUM_HEADS - 1) * 2;

  logic                                                  clk = 1'b0;
  logic                                                  rst_n;
  logic         [NUM_HEADS-1:0][WEIGHT_W-1:0]            weight;
  logic         [NUM_HEADS-1:0][ LEVEL_W-1:0]            level;
  logic         [NUM_HEADS-1:0]                          final_valid;
  logic         [NUM_HEADS-1:0]                          final_ready;
  job_t         [NUM_HEADS-1:0]                          final_job;
  summary_t     [NUM_HEADS-1:0][   LANES-1:0]            final_lanes;
  center_word_t [NUM_HEADS-1:0][  ECHOES-1:0]            final_echoes;
  logic         [NUM_HEADS-1:0]                          early_valid;
  logic         [NUM_HEADS-1:0]                          early_ready;
  job_t         [NUM_HEADS-1:0]                          early_job;
  summary_t     [NUM_HEADS-1:0][         1:0][LANES-1:0] early_lanes;
  center_word_t [NUM_HEADS-1:0][  ECHOES-1:0]            early_echoes;
  logic         [NUM_HEADS-1:0]                          eof_valid;
  logic         [NUM_HEADS-1:0]                          eof_ready;
  eof_t         [NUM_HEADS-1:0]                          eof;
  issue_t                                                issue;
  logic                                                  eof_valid_out;
  eof_t                                                  eof_out;

  always #5ns clk = ~clk;

  bsu_scheduler #(
      .NUM_HEADS    (NUM_HEADS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sched_weight_i(weight),
      .pixel_level_i (level),
      .final_valid_i (final_valid),
      .final_ready_o (final_ready),
      .final_job_i   (final_job),
      .final_lanes_i (final_lanes),
      .final_echoes_i(final_echoes),
      .early_valid_i (early_valid),
      .early_ready_o (early_ready),
      .early_job_i   (early_job),
      .early_lanes_i (early_lanes),
      .early_echoes_i(early_echoes),
      .eof_valid_i   (eof_valid),
      .eof_ready_o   (eof_ready),
      .eof_i         (eof),
      .issue_o       (issue),
      .eof_valid_o   (eof_valid_out),
      .eof_o         (eof_out)
  );

  longint unsigned rng_state;

  // +engine_seed=N moves every run to another sequence
  task automatic seed_random();
    longint unsigned extra;
    if (!$value$plusargs("engine_seed=%d", extra)) extra = 0;
    rng_state = (SEED + extra * 1000) * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
  endtask

  function automatic longint unsigned rnd64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int unsigned rnd(input int unsigned limit);
    return int'(rnd64() % longint'(limit));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20)
      $display("ERROR: scheduler N%0d E%0d R%0d: %s", NUM_HEADS, ECHOES, KERNEL_RADIUS, message);
  endfunction

  function automatic int unsigned early_wait_max(input int unsigned head);
    int unsigned total;
    total = 0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (h != head) total += weight[h] * 2 * ECHOES;
    end
    return total;
  endfunction

  // Former models
  int unsigned steps_done    [NUM_HEADS];
  int unsigned steps_to_token[NUM_HEADS];
  int unsigned gap_left      [NUM_HEADS];
  logic        step_open     [NUM_HEADS];
  logic        token_pending [NUM_HEADS];
  logic        finished      [NUM_HEADS];
  int          final_since   [NUM_HEADS];
  logic        final_started [NUM_HEADS];

  function automatic job_t random_job();
    job_t job;
    job.parity = 1'(rnd(2));
    job.row    = ROW_W'(rnd(1024));
    job.col    = COL_W'(rnd(1024));
    return job;
  endfunction

  function automatic summary_t random_summary();
    return summary_t'(rnd64());
  endfunction

  task automatic random_echoes(output center_word_t [ECHOES-1:0] words);
    logic [ECHOES-1:0] mask;
    do begin
      for (int unsigned e = 0; e < ECHOES; e++) mask[e] = ALIGNED || DENSE || chance(70);
    end while (mask == '0);
    for (int unsigned e = 0; e < ECHOES; e++) begin
      words[e]            = center_word_t'(rnd64());
      words[e].echo.valid = mask[e];
    end
  endtask

  task automatic open_step(input int unsigned h, input int cycle);
    int unsigned kind;
    kind = (KERNEL_RADIUS == 2 && !ALIGNED && !DENSE) ? rnd(10) : 0;
    if (kind != 9) begin
      final_valid[h] = 1'b1;
      final_job[h]   = random_job();
      random_echoes(final_echoes[h]);
      for (int unsigned l = 0; l < LANES; l++) final_lanes[h][l] = random_summary();
      final_since[h]   = cycle;
      final_started[h] = 1'b0;
    end
    if (KERNEL_RADIUS == 2 && kind != 8) begin
      early_valid[h] = 1'b1;
      early_job[h]   = random_job();
      random_echoes(early_echoes[h]);
      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned l = 0; l < LANES; l++) early_lanes[h][p][l] = random_summary();
      end
    end
    step_open[h] = 1'b1;
  endtask

  task automatic open_token(input int unsigned h);
    logic [255:0] payload;
    eof_valid[h] = 1'b1;
    for (int unsigned w = 0; w < 4; w++) payload[64*w+:64] = rnd64();
    eof[h]           = eof_t'(payload[$bits(eof_t)-1:0]);
    eof[h].head      = HEAD_W'(h);
    token_pending[h] = 1'b1;
  endtask

  // Snapshot of what was presented in the previous cycle
  logic         [NUM_HEADS-1:0]                        seen_final_valid;
  logic         [NUM_HEADS-1:0]                        seen_early_valid;
  logic         [NUM_HEADS-1:0]                        seen_eof_valid;
  logic         [NUM_HEADS-1:0]                        seen_final_ready;
  logic         [NUM_HEADS-1:0]                        seen_early_ready;
  logic         [NUM_HEADS-1:0]                        seen_eof_ready;
  logic         [NUM_HEADS-1:0][LEVEL_W-1:0]           seen_level;
  logic         [NUM_HEADS-1:0]                        filling;
  job_t         [NUM_HEADS-1:0]                        seen_final_job;
  summary_t     [NUM_HEADS-1:0][ LANES-1:0]            seen_final_lanes;
  center_word_t [NUM_HEADS-1:0][ECHOES-1:0]            seen_final_echoes;
  job_t         [NUM_HEADS-1:0]                        seen_early_job;
  summary_t     [NUM_HEADS-1:0][       1:0][LANES-1:0] seen_early_lanes;
  center_word_t [NUM_HEADS-1:0][ECHOES-1:0]            seen_early_echoes;
  eof_t         [NUM_HEADS-1:0]                        seen_eof;

  // Expected progress per head
  logic         [   ECHOES-1:0]                        final_issued       [NUM_HEADS];
  logic         [   ECHOES-1:0]                        early_issued       [NUM_HEADS];
  logic                                                early_second       [NUM_HEADS];
  int                                                  final_owner;
  int unsigned                                         early_others       [NUM_HEADS];
  int unsigned                                         short_others       [NUM_HEADS];
  int unsigned                                         max_short_wait = 0;

  int unsigned                                         phases_issued = 0;
  int unsigned                                         finals_done = 0;
  int unsigned                                         earlies_done = 0;
  int unsigned                                         tokens_done = 0;
  int unsigned                                         busy_cycles = 0;
  int unsigned                                         max_final_wait = 0;
  int unsigned                                         max_early_wait = 0;
  int unsigned                                         early_wait_peak    [NUM_HEADS];

  function automatic int lowest_left(input logic [ECHOES-1:0] valid, input logic [ECHOES-1:0] done);
    for (int unsigned e = 0; e < ECHOES; e++) begin
      if (valid[e] && !done[e]) return int'(e);
    end
    return -1;
  endfunction

  function automatic logic [ECHOES-1:0] valid_mask(input center_word_t [ECHOES-1:0] words);
    logic [ECHOES-1:0] mask;
    for (int unsigned e = 0; e < ECHOES; e++) mask[e] = words[e].echo.valid;
    return mask;
  endfunction

  // Issue and handshakes of the previous cycle
  task automatic check_cycle(input int cycle);
    int unsigned                 h;
    int                          want_echo;
    logic        [   ECHOES-1:0] mask;
    logic                        final_done_now;
    logic                        early_done_now;
    logic        [NUM_HEADS-1:0] want_final_ready;
    logic        [NUM_HEADS-1:0] want_early_ready;

    want_final_ready = '0;
    want_early_ready = '0;

    if ((seen_final_valid != '0 || seen_early_valid != '0)) begin
      busy_cycles++;
      if (!issue.valid) fail($sformatf("cycle %0d: idle with work pending", cycle - 1));
    end
    if (final_owner >= 0 && !(issue.valid && int'(issue.head) == final_owner
                              && issue.phase inside {PHASE_FINAL, PHASE_WHOLE})) begin
      fail($sformatf("cycle %0d: final of head %0d interrupted", cycle - 1, final_owner));
    end

    if (issue.valid) begin
      phases_issued++;
      h = int'(issue.head);
      if (h >= NUM_HEADS) begin
        fail($sformatf("issue for head %0d", h));
        return;
      end

      if (issue.phase inside {PHASE_FINAL, PHASE_WHOLE}) begin
        if (issue.phase != ((KERNEL_RADIUS == 2) ? PHASE_FINAL : PHASE_WHOLE)) begin
          fail($sformatf("final phase %0d in a build of radius %0d", issue.phase, KERNEL_RADIUS));
        end
        if (!seen_final_valid[h]) fail($sformatf("head %0d: final issued without a job", h));
        mask      = valid_mask(seen_final_echoes[h]);
        want_echo = lowest_left(mask, final_issued[h]);
        if (want_echo != int'(issue.echo_index)) begin
          fail($sformatf("head %0d: final echo %0d, want %0d", h, issue.echo_index, want_echo));
        end
        if (issue.parity != seen_final_job[h].parity || issue.row != seen_final_job[h].row
            || issue.col != seen_final_job[h].col || issue.lanes != seen_final_lanes[h]
            || issue.center != seen_final_echoes[h][issue.echo_index]) begin
          fail($sformatf("head %0d: final issue content differs from its job", h));
        end
        if (!final_started[h]) begin
          final_started[h] = 1'b1;
          if (cycle - 1 - final_since[h] > max_final_wait)
            max_final_wait = cycle - 1 - final_since[h];
          if (cycle - 1 - final_since[h] > int'(FINAL_WAIT_MAX)) begin
            fail($sformatf(
                 "head %0d: final waited %0d cycles, bound %0d",
                 h,
                 cycle - 1 - final_since[h],
                 FINAL_WAIT_MAX
                 ));
          end
        end
        final_issued[h][int'(issue.echo_index)] = 1'b1;
        final_done_now = lowest_left(mask, final_issued[h]) < 0;
        if (issue.last_echo != final_done_now) fail($sformatf("head %0d: last_echo wrong", h));
        if (final_done_now) begin
          want_final_ready[h] = 1'b1;
          final_issued[h]     = '0;
          final_owner         = -1;
          finals_done++;
        end else begin
          final_owner = int'(h);
        end
      end else begin
        if (KERNEL_RADIUS == 1) fail("early phase in a build of radius 1");
        if (!seen_early_valid[h]) fail($sformatf("head %0d: early issued without a job", h));
        if (seen_final_valid[h]) fail($sformatf("head %0d: early issued while its final waits", h));
        if (issue.last_echo) fail($sformatf("head %0d: last_echo on an early phase", h));
        mask      = valid_mask(seen_early_echoes[h]);
        want_echo = lowest_left(mask, early_issued[h]);
        if (want_echo != int'(issue.echo_index)
            || issue.phase != (early_second[h] ? PHASE_EARLY1 : PHASE_EARLY0)) begin
          fail($sformatf(
               "head %0d: early echo %0d phase %0d, want echo %0d second %0d",
               h,
               issue.echo_index,
               issue.phase,
               want_echo,
               early_second[h]
               ));
        end
        if (issue.parity != seen_early_job[h].parity || issue.row != seen_early_job[h].row
            || issue.col != seen_early_job[h].col
            || issue.lanes != seen_early_lanes[h][issue.phase == PHASE_EARLY1]
            || issue.center != seen_early_echoes[h][issue.echo_index]) begin
          fail($sformatf("head %0d: early issue content differs from its job", h));
        end
        early_done_now = 1'b0;
        if (early_second[h]) begin
          early_issued[h][int'(issue.echo_index)] = 1'b1;
          early_done_now = lowest_left(mask, early_issued[h]) < 0;
        end
        early_second[h] = !early_second[h];
        if (early_done_now) begin
          want_early_ready[h] = 1'b1;
          early_issued[h]     = '0;
          earlies_done++;
        end

        // Early cycles of other heads while a head's early work waits
        for (int unsigned k = 0; k < NUM_HEADS; k++) begin
          if (k == h || !seen_early_valid[k]) continue;
          if (filling[k]) begin
            short_others[k]++;
            if (short_others[k] > max_short_wait) max_short_wait = short_others[k];
            if (short_others[k] > SHORT_WAIT_MAX) begin
              fail($sformatf("head %0d: early waited %0d early cycles of others while filling",
                             k, short_others[k]));
            end
          end
          early_others[k]++;
          if (early_others[k] > max_early_wait) max_early_wait = early_others[k];
          if (early_others[k] > early_wait_peak[k]) early_wait_peak[k] = early_others[k];
          if (early_others[k] > early_wait_max(k)) begin
            fail($sformatf(
                 "head %0d: early waited %0d early cycles of others, bound %0d",
                 k,
                 early_others[k],
                 early_wait_max(
                     k
                 )
                 ));
          end
        end
        early_others[h] = 0;
        short_others[h] = 0;
      end
    end
    for (int unsigned k = 0; k < NUM_HEADS; k++) begin
      if (!seen_early_valid[k]) early_others[k] = 0;
      if (!seen_early_valid[k] || !filling[k]) short_others[k] = 0;
    end

    if (seen_final_ready != want_final_ready) begin
      fail($sformatf(
           "cycle %0d: final_ready %b, want %b", cycle - 1, seen_final_ready, want_final_ready));
    end
    if (seen_early_ready != want_early_ready) begin
      fail($sformatf(
           "cycle %0d: early_ready %b, want %b", cycle - 1, seen_early_ready, want_early_ready));
    end

    // Tokens
    if (!$onehot0(seen_eof_ready)) fail("two tokens taken in one cycle");
    if (eof_valid_out != (seen_eof_ready != '0)) fail("token output without a taken token");
    for (int unsigned k = 0; k < NUM_HEADS; k++) begin
      if (!seen_eof_ready[k]) continue;
      tokens_done++;
      if (!seen_eof_valid[k] || seen_final_valid[k] || seen_early_valid[k]) begin
        fail($sformatf("head %0d: token taken beside a job", k));
      end
      if (eof_valid_out && eof_out != seen_eof[k]) fail($sformatf("head %0d: token payload", k));
      if (issue.valid && issue.head == HEAD_W'(k))
        fail($sformatf("head %0d: token beside its issue", k));
    end
  endtask

  // Handshakes of the previous cycle move the former models on
  task automatic advance(input int cycle);
    logic all_idle;
    // A level moves by at most one a cycle, as a FIFO's does.
    for (int unsigned h = 0; h < NUM_HEADS && FILLING; h++) begin
      if (chance(50)) begin
        if (level[h] == '0 || (level[h] < LEVEL_W'(PIXEL_FIFO_DEPTH) && chance(50))) level[h]++;
        else level[h]--;
      end
    end

    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (seen_final_ready[h]) final_valid[h] = 1'b0;
      if (seen_early_ready[h]) early_valid[h] = 1'b0;
      if (seen_eof_ready[h]) begin
        eof_valid[h]     = 1'b0;
        token_pending[h] = 1'b0;
        if (steps_done[h] >= STEPS) finished[h] = 1'b1;
      end

      if (step_open[h] && !final_valid[h] && !early_valid[h]) begin
        step_open[h] = 1'b0;
        steps_done[h]++;
        gap_left[h] = rnd(GAP_MAX + 1);
        if (steps_to_token[h] > 0) steps_to_token[h]--;
      end

      if (step_open[h] || token_pending[h] || finished[h] || ALIGNED) continue;
      if (gap_left[h] > 0) begin
        gap_left[h]--;
        continue;
      end
      if (steps_done[h] >= STEPS || steps_to_token[h] == 0) begin
        open_token(h);
        steps_to_token[h] = 5 + rnd(16);
      end else begin
        open_step(h, cycle);
        // Half of the tokens are presented beside the last step before them and must wait for it.
        if (steps_to_token[h] == 1 && steps_done[h] + 1 < STEPS && chance(50)) begin
          open_token(h);
          steps_to_token[h] = 6 + rnd(16);
        end
      end
    end

    if (ALIGNED) begin
      all_idle = 1'b1;
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (step_open[h] || token_pending[h]) all_idle = 1'b0;
      end
      for (int unsigned h = 0; h < NUM_HEADS && all_idle; h++) begin
        if (finished[h]) continue;
        if (steps_done[h] >= STEPS || steps_to_token[h] == 0) begin
          open_token(h);
          steps_to_token[h] = 5 + rnd(16);
        end else begin
          open_step(h, cycle);
        end
      end
    end
  endtask

  function automatic bit all_finished();
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (!finished[h]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int cycle;
    seed_random();
    done_o       = 1'b0;
    errors_o     = 0;
    rst_n        = 1'b0;
    final_valid  = '0;
    early_valid  = '0;
    eof_valid    = '0;
    final_job    = '0;
    final_lanes  = '0;
    final_echoes = '0;
    early_job    = '0;
    early_lanes  = '0;
    early_echoes = '0;
    eof          = '0;
    level        = '0;
    final_owner  = -1;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      weight[h]          = WEIGHTS[4*h+:4];
      steps_done[h]      = 0;
      steps_to_token[h]  = 5 + rnd(16);
      gap_left[h]        = rnd(GAP_MAX + 1);
      step_open[h]       = 1'b0;
      token_pending[h]   = 1'b0;
      finished[h]        = 1'b0;
      final_started[h]   = 1'b1;
      final_since[h]     = 0;
      final_issued[h]    = '0;
      early_issued[h]    = '0;
      early_second[h]    = 1'b0;
      early_others[h]    = 0;
      short_others[h]    = 0;
      early_wait_peak[h] = 0;
    end
    seen_final_valid = '0;
    seen_early_valid = '0;
    seen_eof_valid   = '0;
    seen_final_ready = '0;
    seen_early_ready = '0;
    seen_eof_ready   = '0;
    seen_level       = '0;
    filling          = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    while (!all_finished() && cycle < CYCLE_LIMIT) begin
      @(negedge clk);
      cycle++;
      check_cycle(cycle);
      advance(cycle);

      #1ps;
      seen_final_valid  = final_valid;
      seen_early_valid  = early_valid;
      seen_eof_valid    = eof_valid;
      seen_final_ready  = final_ready;
      seen_early_ready  = early_ready;
      seen_eof_ready    = eof_ready;
      // The scheduler registers the filling test, so it acts a cycle after the level.
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        filling[h] = seen_level[h] >= LEVEL_W'(FILLING_LEVEL);
      end
      seen_level = level;
      seen_final_job    = final_job;
      seen_final_lanes  = final_lanes;
      seen_final_echoes = final_echoes;
      seen_early_job    = early_job;
      seen_early_lanes  = early_lanes;
      seen_early_echoes = early_echoes;
      seen_eof          = eof;
    end
    @(negedge clk);
    check_cycle(cycle + 1);

    if (!all_finished()) fail("former models did not finish");
    if (busy_cycles == 0) fail("no cycle with work");
    if ((ALIGNED || DENSE) && max_final_wait != FINAL_WAIT_MAX) begin
      fail($sformatf(
           "aligned or dense heads: longest final wait %0d, expected exactly %0d",
           max_final_wait,
           FINAL_WAIT_MAX
           ));
    end

    if (FILLING && KERNEL_RADIUS == 2 && max_short_wait != SHORT_WAIT_MAX) begin
      fail($sformatf("filling heads: longest early wait %0d, expected exactly %0d", max_short_wait,
                     SHORT_WAIT_MAX));
    end

    for (int unsigned h = 0; h < NUM_HEADS && DENSE && KERNEL_RADIUS == 2; h++) begin
      if (early_wait_peak[h] != early_wait_max(h)) begin
        fail($sformatf(
             "dense heads: head %0d longest early wait %0d, expected exactly %0d",
             h,
             early_wait_peak[h],
             early_wait_max(
                 h
             )
             ));
      end
    end

    $display("scheduler N%0d E%0d R%0d gap %0d aligned %0d dense %0d:", NUM_HEADS, ECHOES,
             KERNEL_RADIUS, GAP_MAX, ALIGNED, DENSE);
    $display("  %0d finals, %0d earlies, %0d tokens, %0d phases in %0d busy cycles", finals_done,
             earlies_done, tokens_done, phases_issued, busy_cycles);
    $display("  final wait max %0d (bound %0d), early wait max %0d, %0d errors", max_final_wait,
             FINAL_WAIT_MAX, max_early_wait, errors);
    if (FILLING) begin
      $display("  early wait max while filling %0d (bound %0d)", max_short_wait, SHORT_WAIT_MAX);
    end
    for (int unsigned h = 0; h < NUM_HEADS && KERNEL_RADIUS == 2; h++) begin
      $display("  head %0d weight %0d: early wait max %0d (bound %0d)", h, weight[h],
               early_wait_peak[h], early_wait_max(h));
    end
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
