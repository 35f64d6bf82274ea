// Cycle loop with reset, epochs and the end of a scene

class bsu_tb_env;
  typedef enum int {
    SCENE_RUNNING,
    SCENE_FINAL_READS,
    SCENE_DONE
  } scene_phase_e;

  bsu_tb_scene                               scene;
  int                                        num_heads;
  logic                [MAX_HEADS-1:0]       head_mask;
  bsu_tb_head_driver                         heads           [MAX_HEADS];
  bsu_tb_apb_driver                          apb;
  bsu_tb_sink                                sink;
  bsu_tb_latency                             latency;
  bsu_tb_scoreboard                          board;
  bsu_tb_stats_checker                       stats;

  // Cycle count and reset. Cycle 0 of an epoch is the first cycle out of
  // reset, and the two synchronizer cycles before it are -2 and -1.
  int                                        epoch;
  longint                                    cycle;
  bit                                        in_reset;
  int                                        reset_left;
  bit                                        started;
  longint                                    run_cycles;
  scene_phase_e                              phase;
  bit                                        finished;
  bit                                        tready_reported;
  bit                                        quiet_reported;
  longint                                    missing         [MAX_HEADS];

  // Port values sampled at the last edge
  logic                [MAX_HEADS-1:0]       s_tready;
  logic                                      m_tvalid;
  logic                [         63:0]       m_tdata;
  logic                                      m_tlast;
  logic                [         31:0]       prdata;
  logic                                      pready;
  logic                                      pslverr;
  logic                                      irq;

  // Port values for the next cycle
  logic                                      rst_n;
  logic                [MAX_HEADS-1:0]       s_tvalid;
  logic                [MAX_HEADS-1:0][31:0] s_tdata;
  logic                [MAX_HEADS-1:0][ 2:0] s_tuser;
  logic                                      m_tready;

  function new(bsu_tb_scene scene);
    this.scene = scene;
    num_heads  = scene.num_heads;
    head_mask  = MAX_HEADS'((1 << num_heads) - 1);
    for (int h = 0; h < MAX_HEADS; h++) heads[h] = new(h);
    apb        = new;
    apb.heads  = heads;
    sink       = new(scene);
    latency    = new(scene.latency);
    board      = new(num_heads, scene.drops, latency);
    stats      = new(num_heads, apb, board, scene.poll_period);
    in_reset   = 1;
    reset_left = INITIAL_RESET_CYCLES;
    rst_n      = 0;
    phase      = SCENE_RUNNING;
    s_tvalid   = '0;
    m_tready   = 0;
  endfunction

  function void step();
    if (in_reset || cycle < 0) check_quiet();
    else monitor();
    if (started) run_cycles++;
    advance();
    drive();
    check_limits();
    finished = phase == SCENE_DONE;
  endfunction

  // Outputs held low in reset and while the release is synchronized. This
  // includes the first edge after power-up, before which reset was asserted
  // asynchronously. A synchronizer that powers up at 0 gives no falling
  // reset edge in simulation, so the block must hold these outputs low
  // without one.
  local function void check_quiet();
    if (trace)
      $display(
          "[%0t] quiet cycle %0d: tready %b m_axis_tvalid %b pready %b irq %b",
          $time,
          cycle,
          s_tready & head_mask,
          m_tvalid,
          pready,
          irq
      );
    if (quiet_reported) return;
    if ((s_tready & head_mask) !== '0 || m_tvalid !== 1'b0 || pready !== 1'b0 || irq !== 1'b0) begin
      quiet_reported = 1;
      report_error($sformatf(
                   "epoch %0d cycle %0d%s: tready %b m_axis_tvalid %b pready %b irq %b, expected all low",
                   epoch,
                   cycle,
                   in_reset ? " (in reset)" : "",
                   s_tready & head_mask,
                   m_tvalid,
                   pready,
                   irq
                   ));
    end
  endfunction

  local function void monitor();
    logic [2:0] user;
    if ((s_tready & head_mask) !== head_mask && !tready_reported) begin
      tready_reported = 1;
      report_error(
          $sformatf(
          "epoch %0d cycle %0d: s_axis_tready_o %b out of reset", epoch, cycle, s_tready & head_mask
          ));
    end
    for (int h = 0; h < num_heads; h++) begin
      user = heads[h].user;
      if (heads[h].monitor(cycle, s_tready[h])) begin
        latency.beat(h, cycle, user);
        if (trace && user[2]) $display("[%0d] head %0d frame start", cycle, h);
      end
    end
    board.monitor(cycle, m_tvalid, m_tready, m_tdata, m_tlast);
    apb.monitor(cycle, pready, pslverr, prdata, irq);
    stats.update(cycle);
    if (epoch == final_epoch()) progress_phase();
  endfunction

  local function int final_epoch();
    return scene.resets;
  endfunction

  local function void advance();
    if (in_reset) begin
      reset_left--;
      if (reset_left == 0) begin
        in_reset = 0;
        rst_n    = 1;
        cycle    = -2;
      end
      return;
    end
    cycle++;
    if (cycle == 0) start_epoch();
    if (epoch < scene.resets && cycle == scene.reset_cycle[epoch]) begin
      end_epoch();
      reset_left = scene.reset_length[epoch];
      epoch++;
      in_reset = 1;
      rst_n    = 0;
      sink.select(epoch);
    end
  endfunction

  local function void start_epoch();
    bsu_tb_epoch lists;
    lists = scene.epochs[epoch];
    for (int h = 0; h < num_heads; h++) heads[h].start(lists.beats[h]);
    apb.start(lists.apb);
    board.start(lists, epoch == final_epoch());
    stats.start(lists, cycle);
    latency.clear();
    tready_reported = 0;
    quiet_reported  = 0;
    started         = 1;
    if (epoch != 0) note($sformatf("epoch %0d starts after %0d cycles", epoch, run_cycles));
  endfunction

  local function void end_epoch();
    note($sformatf("reset asserted in epoch %0d cycle %0d", epoch, cycle));
    for (int h = 0; h < num_heads; h++) begin
      note($sformatf("before reset: %s; %s", heads[h].progress(), board.progress(h)));
      heads[h].stop();
    end
    apb.stop();
    stats.stop();
    board.cut(cycle);
    latency.clear();
  endfunction

  local function bit heads_done();
    for (int h = 0; h < num_heads; h++) if (!heads[h].done()) return 0;
    return 1;
  endfunction

  local function void progress_phase();
    case (phase)
      SCENE_RUNNING: begin
        if (heads_done() && apb.scene_done() && board.settled() && stats.all_published() &&
            board.idle_cycles >= DRAIN_IDLE_CYCLES) begin
          stats.request_final();
          phase = SCENE_FINAL_READS;
        end
      end
      SCENE_FINAL_READS: begin
        if (stats.final_done) begin
          final_checks();
          phase = SCENE_DONE;
        end
      end
      default: ;
    endcase
  endfunction

  local function void final_checks();
    board.finish(missing);
    for (int h = 0; h < num_heads; h++) begin
      if (apb.drop_total_written[h])
        note($sformatf("head %0d: DROP_TOTAL was cleared by the scene and is not compared", h));
      else if (stats.drop_total[h] !== 32'(missing[h]))
        report_error($sformatf(
                     "head %0d: DROP_TOTAL is %0d, %0d expected records did not arrive",
                     h,
                     stats.drop_total[h],
                     missing[h]
                     ));
    end
  endfunction

  local function void drive();
    if (in_reset || cycle < 0) begin
      for (int h = 0; h < num_heads; h++) heads[h].stop();
      apb.stop();
    end else begin
      for (int h = 0; h < num_heads; h++) heads[h].drive(cycle);
      apb.drive(cycle);
    end
    s_tvalid = '0;
    for (int h = 0; h < num_heads; h++) begin
      s_tvalid[h] = heads[h].valid;
      s_tdata[h]  = heads[h].data;
      s_tuser[h]  = heads[h].user;
    end
    m_tready = sink.ready(in_reset ? RESET_SINK_CYCLE : cycle);
  endfunction

  local function void check_limits();
    if (phase == SCENE_DONE) return;
    if (error_count >= ERROR_LIMIT) begin
      note("error limit reached");
      phase = SCENE_DONE;
    end else if (started && run_cycles >= scene.watchdog) begin
      report_error($sformatf("watchdog of %0d cycles reached with open expectations", scene.watchdog
                   ));
      open_expectations();
      phase = SCENE_DONE;
    end
  endfunction

  local function void open_expectations();
    if (epoch < scene.resets)
      note($sformatf("reset in epoch %0d at cycle %0d not reached", epoch, scene.reset_cycle[epoch]
           ));
    for (int h = 0; h < num_heads; h++) begin
      if (!heads[h].done()) note(heads[h].progress());
      if (board.heads[h].next_pixel < board.heads[h].pixels()) note(board.progress(h));
      if (stats.streaming[h] && stats.seen[h] != longint'(stats.lines[h].line.size()))
        note(stats.progress(h));
    end
    if (!apb.scene_done()) note(apb.progress());
    if (board.open) note($sformatf("a pixel of head %0d is open on m_axis", board.open_head));
    if (board.idle_cycles < DRAIN_IDLE_CYCLES)
      note($sformatf("m_axis not idle (m_axis_tvalid_o low for %0d cycles)", board.idle_cycles));
    if (phase == SCENE_FINAL_READS) note("final statistics reads not finished");
  endfunction

  function void report();
    note($sformatf(
         "%0d cycles after the first reset, %0d records seen", run_cycles, board.records_seen));
    for (int h = 0; h < num_heads; h++) begin
      note($sformatf(
           "head %0d records: %0d expected, %0d arrived, DROP_TOTAL %s",
           h,
           board.heads[h].records(),
           board.heads[h].arrived,
           stats.final_done ? $sformatf(
               "%0d", stats.drop_total[h]
           ) : "not read"
           ));
      note(stats.summary(h));
      note(latency.heads[h].summary());
    end
    if (apb.delayed != 0)
      note($sformatf("%0d scene accesses started late behind statistics reads", apb.delayed));
    if (stats.retries != 0)
      note($sformatf(
           "%0d statistics read bursts retried because a frame was published meanwhile",
           stats.retries
           ));
  endfunction
endclass
