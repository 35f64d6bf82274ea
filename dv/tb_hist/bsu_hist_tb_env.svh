// Cycle loop with resets, epochs and the end of a scene

class bsu_hist_tb_env;
  typedef enum int {
    SCENE_RUNNING,
    SCENE_FINAL_READS,
    SCENE_DONE
  } scene_phase_e;

  bsu_hist_tb_scene                        scene;
  int                                      num_heads;
  logic              [MAX_HEADS-1:0]       head_mask;
  bsu_hist_tb_head                         heads            [MAX_HEADS];
  bsu_tb_apb_driver                        apb;
  bsu_tb_sink                              sinks            [MAX_HEADS];
  bsu_hist_tb_board                        board;
  bsu_hist_tb_stats                        stats;
  bsu_hist_tb_pacing                       pacing;

  // Epoch and cycle
  int                                      epoch;
  longint                                  cycle;
  bit                                      in_reset;
  int                                      reset_left;
  bit                                      releasing;
  int                                      since_release;
  bit                                      started;
  longint                                  run_cycles;
  scene_phase_e                            phase;
  bit                                      finished;
  bit                                      tready_reported;
  bit                                      quiet_reported;
  bit                                      unknown_reported;

  // Port values sampled at the last edge
  logic              [MAX_HEADS-1:0]       s_tready;
  logic              [MAX_HEADS-1:0]       m_tvalid;
  logic              [MAX_HEADS-1:0][31:0] m_tdata;
  logic              [MAX_HEADS-1:0][ 2:0] m_tuser;
  logic              [         31:0]       prdata;
  logic                                    pready;
  logic                                    pslverr;
  logic                                    irq;

  // Port values for the next cycle
  logic                                    rst_n;
  logic              [MAX_HEADS-1:0]       s_tvalid;
  logic              [MAX_HEADS-1:0][31:0] s_tdata;
  logic              [MAX_HEADS-1:0][ 3:0] s_tuser;
  logic              [MAX_HEADS-1:0]       m_tready;

  function new(bsu_hist_tb_scene scene);
    this.scene = scene;
    num_heads  = scene.num_heads;
    head_mask  = MAX_HEADS'((1 << num_heads) - 1);
    apb        = new;
    for (int h = 0; h < MAX_HEADS; h++) begin
      heads[h]     = new(h);
      apb.heads[h] = heads[h];
      sinks[h]     = new(scene.sink_patterns[h]);
    end
    board      = new(num_heads, scene.group, scene.name);
    stats      = new(num_heads, apb, scene.poll_period, scene.name);
    pacing     = new(num_heads, scene.name);
    in_reset   = 1;
    reset_left = INITIAL_RESET_CYCLES;
    rst_n      = 0;
    phase      = SCENE_RUNNING;
    s_tvalid   = '0;
    m_tready   = '0;
  endfunction

  function void step();
    if (in_reset) check_quiet("in reset");
    else if (releasing) check_release();
    else monitor();
    if (started) run_cycles++;
    advance();
    drive();
    check_limits();
    finished = phase == SCENE_DONE;
  endfunction

  local function void check_quiet(string when);
    if (quiet_reported) return;
    if ((s_tready & head_mask) !== '0 || (m_tvalid & head_mask) !== '0 || pready !== 1'b0 ||
        irq !== 1'b0) begin
      quiet_reported = 1;
      report_error($sformatf(
                   "scene %s epoch %0d %s: s_axis_tready_o %b m_axis_tvalid_o %b pready_o %b irq_o %b, expected all low",
                   scene.name,
                   epoch,
                   when,
                   s_tready & head_mask,
                   m_tvalid & head_mask,
                   pready,
                   irq
                   ));
    end
  endfunction

  // Release cycle 0 holds the rising rst_ni, and the block leaves reset at the
  // second edge after it. Release cycle 2 is the first that may start an APB
  // access, and s_axis_tready_o must stay low in it.
  local function void check_release();
    check_quiet($sformatf("cycle %0d after reset release", since_release));
  endfunction

  local function void monitor();
    logic [3:0] markers;
    if ((s_tready & head_mask) !== head_mask && !tready_reported) begin
      tready_reported = 1;
      report_error($sformatf(
                   "scene %s epoch %0d cycle %0d: s_axis_tready_o %b out of reset",
                   scene.name,
                   epoch,
                   cycle,
                   s_tready & head_mask
                   ));
    end
    if ($isunknown({irq, pready}) && !unknown_reported) begin
      unknown_reported = 1;
      report_error($sformatf(
                   "scene %s epoch %0d cycle %0d: irq_o %b pready_o %b unknown",
                   scene.name,
                   epoch,
                   cycle,
                   irq,
                   pready
                   ));
    end
    pacing.bus(apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pwdata, pready, pslverr);
    pacing.check_cycle(cycle);
    for (int h = 0; h < num_heads; h++) begin
      markers = heads[h].markers;
      if (heads[h].monitor(cycle, s_tready[h])) begin
        board.heads[h].input_beat(cycle, markers);
        if (markers[3]) pacing.frame_start(h, cycle);
        if (trace && markers[3]) $display("[%0d] head %0d frame start", cycle, h);
      end
      pacing.output_beat(h, cycle, m_tvalid[h], m_tready[h], m_tuser[h]);
    end
    board.monitor(cycle, m_tvalid, m_tready, m_tdata, m_tuser);
    apb.monitor(cycle, pready, pslverr, prdata, irq);
    stats.update(cycle);
    if (epoch == scene.resets) progress_phase();
  endfunction

  local function void advance();
    if (in_reset) begin
      reset_left--;
      if (reset_left == 0) begin
        in_reset      = 0;
        rst_n         = 1;
        releasing     = 1;
        since_release = 0;
      end
      return;
    end
    if (releasing) begin
      since_release++;
      if (since_release == RELEASE_CYCLES) begin
        releasing = 0;
        cycle     = 0;
        start_epoch();
        check_reset();
      end
      return;
    end
    cycle++;
    check_reset();
  endfunction

  local function void check_reset();
    if (epoch < scene.resets && cycle == scene.reset_cycle[epoch]) begin
      end_epoch();
      reset_left = scene.reset_length[epoch];
      epoch++;
      in_reset = 1;
      rst_n    = 0;
      for (int h = 0; h < num_heads; h++) sinks[h].select(epoch);
    end
  endfunction

  local function void start_epoch();
    bsu_hist_tb_epoch lists;
    lists = scene.epochs[epoch];
    for (int h = 0; h < num_heads; h++) heads[h].load(lists.beats[h]);
    apb.start(lists.apb);
    board.start(epoch, lists, scene.latency, scene.latency_limit);
    stats.start(lists, cycle);
    pacing.start(epoch == scene.resets && scene.last_epoch_clean());
    tready_reported  = 0;
    quiet_reported   = 0;
    unknown_reported = 0;
    if (epoch != 0)
      note($sformatf(
           "epoch %0d starts after %0d cycles, %0d cycles after reset release",
           epoch,
           run_cycles,
           since_release
           ));
    else note($sformatf("cycle 0 is %0d cycles after reset release", since_release));
    started = 1;
  endfunction

  local function void end_epoch();
    note($sformatf("reset asserted in epoch %0d cycle %0d", epoch, cycle));
    for (int h = 0; h < num_heads; h++) begin
      note($sformatf("before reset: %s; %s", heads[h].progress(), board.heads[h].progress()));
      heads[h].stop();
    end
    apb.stop();
    stats.stop();
    board.cut();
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
          board.finish(cycle);
          pacing.finish();
          phase = SCENE_DONE;
        end
      end
      default: ;
    endcase
  endfunction

  local function void drive();
    longint sink_cycle;
    if (in_reset || releasing) begin
      for (int h = 0; h < num_heads; h++) heads[h].stop();
      apb.stop();
    end
    for (int h = 0; h < num_heads; h++) heads[h].drive(cycle);
    apb.drive(cycle);
    if (in_reset) sink_cycle = RESET_SINK_CYCLE;
    else if (releasing) sink_cycle = RELEASE_SINK_CYCLE;
    else sink_cycle = cycle;
    s_tvalid = '0;
    for (int h = 0; h < num_heads; h++) begin
      s_tvalid[h] = heads[h].valid;
      s_tdata[h]  = heads[h].data;
      s_tuser[h]  = heads[h].markers;
      m_tready[h] = sinks[h].ready(sink_cycle);
    end
  endfunction

  local function void check_limits();
    if (phase == SCENE_DONE) return;
    if (error_count >= ERROR_LIMIT) begin
      note("error limit reached");
      phase = SCENE_DONE;
    end else if (started && run_cycles >= scene.watchdog) begin
      report_error($sformatf(
                   "scene %s: watchdog of %0d cycles reached with open expectations",
                   scene.name,
                   scene.watchdog
                   ));
      open_expectations();
      phase = SCENE_DONE;
    end
  endfunction

  local function void open_expectations();
    if (in_reset || releasing) note($sformatf("epoch %0d has not reached its cycle 0", epoch));
    if (epoch < scene.resets)
      note($sformatf("reset in epoch %0d at cycle %0d not reached", epoch, scene.reset_cycle[epoch]
           ));
    for (int h = 0; h < num_heads; h++) begin
      if (!heads[h].done()) note(heads[h].progress());
      if (!board.heads[h].settled()) note(board.heads[h].progress());
      if (stats.streaming[h] && stats.seen[h] != longint'(stats.lines[h].line.size()))
        note(stats.progress(h));
    end
    if (!apb.scene_done()) note(apb.progress());
    if (board.idle_cycles < DRAIN_IDLE_CYCLES)
      note($sformatf("m_axis not idle (m_axis_tvalid_o low for %0d cycles)", board.idle_cycles));
    if (phase == SCENE_FINAL_READS) note("final register reads not finished");
  endfunction

  function void report();
    note($sformatf(
         "%0d cycles run from the first cycle 0, ending in epoch %0d cycle %0d",
         run_cycles,
         epoch,
         cycle
         ));
    for (int h = 0; h < num_heads; h++) begin
      note(board.heads[h].summary());
      note(pacing.summary(h));
      note(stats.summary(h));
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
