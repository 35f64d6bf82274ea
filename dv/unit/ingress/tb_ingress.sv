// Ingress and classifier of one head against a behavioral model of framing and classification

module tb_ingress;
  import bsu_pkg::*;

  parameter int unsigned ECHOES = 3;
  parameter int unsigned SEED = 1;

  localparam int unsigned KERNEL_RADIUS = 2;
  localparam int unsigned DEPTH = PIXEL_FIFO_DEPTH;

  typedef struct packed {
    pixel_hdr_t                hdr;
    center_word_t [ECHOES-1:0] echoes;
  } entry_t;

  typedef enum int {
    MODEL_IDLE,
    MODEL_FRAME,
    MODEL_COMPLETE,
    MODEL_DISCARD
  } model_state_e;

  typedef enum int {
    READY_ALWAYS,
    READY_STALL,
    READY_RANDOM
  } ready_mode_e;

  localparam geom_t GEOM_A = '{rows: COUNT_W'(5), cols: COUNT_W'(16)};
  localparam geom_t GEOM_B = '{rows: COUNT_W'(6), cols: COUNT_W'(20)};

  // Clock, reset and the head stream
  logic                                clk = 1'b0;
  logic                                rst_raw_n = 1'b1;
  logic                                rst_n;
  logic                                s_tvalid = 1'b0;
  logic                                s_tready;
  logic          [               31:0] s_tdata = '0;
  logic          [                2:0] s_tuser = '0;

  // Register file stand-in
  logic                                enable = 1'b0;
  logic                                arm_request = 1'b0;
  logic                                armed;
  class_cfg_t                          reset_cfg;
  class_cfg_t                          shadow_cfg;
  geom_t                               shadow_geom = GEOM_A;
  class_cfg_t                          committed_cfg;
  geom_t                               committed_geom;
  geom_t                               geom_next;

  // Between the units
  logic                                commit;
  logic                                pixel_room;
  logic                                beat_valid;
  ingress_beat_t                       beat;
  logic                                abort_valid;
  cause_e                              abort_cause;
  logic                                err_valid;
  cause_e                              err_cause;
  logic          [     ECHO_CNT_W-1:0] discard_count;
  logic          [                1:0] status;
  logic                                pix_valid;
  logic          [$clog2(DEPTH+1)-1:0] pixel_level;
  logic                                pix_ready;
  pixel_hdr_t                          pix_hdr;
  center_word_t  [         ECHOES-1:0] pix_echoes;

  always #5 clk = ~clk;

  // Cycle number, read at a falling edge or before the rising edge that ends the cycle
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  bsu_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_n)
  );

  bsu_ingress #(
      .HEAD         (0),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_ingress (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tuser_i (s_tuser),
      .enable_i       (enable),
      .geom_next_i    (geom_next),
      .commit_o       (commit),
      .pixel_room_i   (pixel_room),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .abort_valid_o  (abort_valid),
      .abort_cause_o  (abort_cause),
      .err_valid_o    (err_valid),
      .err_cause_o    (err_cause),
      .discard_count_o(discard_count),
      .status_o       (status)
  );

  bsu_classifier #(
      .ECHOES(ECHOES)
  ) u_classifier (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .beat_valid_i (beat_valid),
      .beat_i       (beat),
      .abort_valid_i(abort_valid),
      .abort_cause_i(abort_cause),
      .cfg_i        (committed_cfg),
      .pixel_room_o (pixel_room),
      .pixel_level_o(pixel_level),
      .pix_valid_o  (pix_valid),
      .pix_ready_i  (pix_ready),
      .pix_hdr_o    (pix_hdr),
      .pix_echoes_o (pix_echoes)
  );

  // Commit as the register file does it: an armed shadow is taken whole
  assign geom_next = armed ? shadow_geom : committed_geom;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed          <= 1'b0;
      committed_cfg  <= reset_cfg;
      committed_geom <= GEOM_A;
    end else begin
      if (commit && armed) begin
        committed_cfg  <= shadow_cfg;
        committed_geom <= shadow_geom;
      end
      armed <= (armed && !commit) || arm_request;
    end
  end

  // Reader
  ready_mode_e ready_mode = READY_ALWAYS;

  always @(negedge clk) begin
    case (ready_mode)
      READY_ALWAYS: pix_ready <= 1'b1;
      READY_STALL:  pix_ready <= 1'b0;
      default:      pix_ready <= ($urandom_range(1) == 1);
    endcase
  end

  // Expected results
  entry_t       expected_entries      [$];
  cause_e       expected_errors       [$];
  int unsigned  expected_discards = 0;
  int unsigned  expected_discard_at   [int unsigned];
  int unsigned  expected_commits = 0;
  int unsigned  seen_discards = 0;
  int unsigned  seen_commits = 0;
  int unsigned  seen_entries = 0;
  int unsigned  failures = 0;

  // Model state
  model_state_e model_state;
  logic         model_enable;
  logic         model_armed;
  class_cfg_t   model_cfg;
  geom_t        model_geom;
  int unsigned  model_row;
  int unsigned  model_col;
  echo_t        model_beats           [$];
  logic         model_pixel_start;
  logic         model_stalled;
  int unsigned  model_fifo_level;
  logic         model_pending;
  int unsigned  model_event_cycle;

  function automatic string entry_text(entry_t e);
    string text;
    text = $sformatf(
        "abort %0d/%0d pixel %0d fs %0d fe %0d le %0d r%0d c%0d sum %07h echoes",
        e.hdr.abort_valid,
        e.hdr.abort_cause,
        e.hdr.pixel_valid,
        e.hdr.frame_start,
        e.hdr.frame_end,
        e.hdr.line_end,
        e.hdr.row,
        e.hdr.col,
        e.hdr.summary
    );
    for (int i = 0; i < ECHOES; i++) text = {text, $sformatf(" %08h", e.echoes[i])};
    return text;
  endfunction

  function automatic void fail(string text);
    failures++;
    $error("%s", text);
  endfunction

  // Model

  function automatic void model_reset();
    model_state = MODEL_IDLE;
    model_armed = 1'b0;
    model_cfg   = reset_cfg;
    model_geom  = GEOM_A;
    model_row   = 0;
    model_col   = 0;
    model_beats.delete();
    model_pixel_start = 1'b0;
  endfunction

  function automatic logic model_room();
    return !model_stalled || (!model_pending && (model_fifo_level < DEPTH));
  endfunction

  function automatic void model_push(entry_t e);
    expected_entries.push_back(e);
    if (model_stalled) begin
      if (model_fifo_level < DEPTH) begin
        model_fifo_level++;
      end else begin
        if (model_pending || e.hdr.pixel_valid) fail("model: entry has no place");
        model_pending = 1'b1;
      end
    end
  endfunction

  function automatic int unsigned valid_count(echo_t beats[$]);
    int unsigned count = 0;
    foreach (beats[i]) count += beats[i].valid;
    return count;
  endfunction

  // Discards are counted in the event cycle of the beat or of the enable clear
  function automatic void model_discard(int unsigned count);
    if (count == 0) return;
    expected_discards += count;
    if (expected_discard_at.exists(model_event_cycle)) begin
      expected_discard_at[model_event_cycle] += count;
    end else begin
      expected_discard_at[model_event_cycle] = count;
    end
  endfunction

  // Abort of the frame in progress: its partial pixel is thrown away
  function automatic void model_abort(cause_e cause);
    entry_t e = '0;
    model_discard(valid_count(model_beats));
    model_beats.delete();
    model_pixel_start = 1'b0;
    e.hdr.abort_valid = 1'b1;
    e.hdr.abort_cause = cause;
    model_push(e);
  endfunction

  function automatic entry_t model_pixel(logic line_end);
    entry_t e = '0;
    int     best = -1;
    e.hdr.pixel_valid = 1'b1;
    e.hdr.frame_start = model_pixel_start;
    e.hdr.line_end    = line_end;
    e.hdr.frame_end   = line_end && (model_row == int'(model_geom.rows) - 1);
    e.hdr.row         = ROW_W'(model_row);
    e.hdr.col         = COL_W'(model_col);
    foreach (model_beats[i]) begin
      echo_t echo = model_beats[i];
      logic  saturated;
      int    level;
      saturated = echo.amp >= model_cfg.amp_sat && echo.width >= model_cfg.width_sat;
      saturated = echo.valid && (echo.pileup || saturated);
      e.echoes[i] = '{saturated: saturated, echo: echo};
      level = int'(model_cfg.itable[echo.width]);
      if (saturated && level > best) begin
        best                    = level;
        e.hdr.summary.present   = 1'b1;
        e.hdr.summary.source    = echo.pileup ? SAT_SRC_PILEUP : SAT_SRC_THRESHOLD;
        e.hdr.summary.range     = echo.range;
        e.hdr.summary.intensity = INTENSITY_W'(level);
      end
    end
    return e;
  endfunction

  // Beat of a pixel inside the frame, already checked
  function automatic void model_take(echo_t echo, beat_user_t user, logic truncated);
    model_beats.push_back(echo);
    if (user.pixel_end) begin
      entry_t e = model_pixel(user.line_end);
      if (truncated) begin
        e.hdr.abort_valid = 1'b1;
        e.hdr.abort_cause = CAUSE_TRUNCATED;
      end
      model_push(e);
      model_beats.delete();
      model_pixel_start = 1'b0;
      if (!user.line_end) begin
        model_col++;
      end else if (model_row == int'(model_geom.rows) - 1) begin
        model_state = MODEL_COMPLETE;
      end else begin
        model_row++;
        model_col = 0;
      end
    end else if (truncated) begin
      entry_t e = '0;
      e.hdr.abort_valid = 1'b1;
      e.hdr.abort_cause = CAUSE_TRUNCATED;
      model_push(e);
    end
  endfunction

  function automatic void model_beat(echo_t echo, beat_user_t user);
    cause_e cause = CAUSE_NONE;
    logic   truncated;
    if (user.frame_start && model_enable) begin
      // A frame start outranks the line checks, and without room it is refused
      if (!model_room()) begin
        expected_errors.push_back(CAUSE_OVERFLOW);
        model_discard(int'(echo.valid));
        if (model_state == MODEL_FRAME) model_abort(CAUSE_OVERFLOW);
        model_state = MODEL_DISCARD;
        return;
      end
      if (model_state == MODEL_FRAME) begin
        expected_errors.push_back(CAUSE_TRUNCATED);
        model_discard(valid_count(model_beats));
      end
      if (model_armed) begin
        model_cfg   = shadow_cfg;
        model_geom  = shadow_geom;
        model_armed = 1'b0;
      end
      expected_commits++;
      model_row = 0;
      model_col = 0;
      model_beats.delete();
      model_pixel_start = 1'b1;
      truncated = (model_state == MODEL_FRAME);
      model_state = MODEL_FRAME;
      user.line_end = 1'b0;
      model_take(echo, user, truncated);
      return;
    end
    if (model_state == MODEL_FRAME) begin
      logic last_col = (model_col == int'(model_geom.cols) - 1);
      if (model_beats.size() == ECHOES) cause = CAUSE_EXTRA_ECHO;
      else if (user.pixel_end && user.line_end && !last_col) cause = CAUSE_SHORT_LINE;
      else if (user.pixel_end && !user.line_end && last_col) cause = CAUSE_LONG_LINE;
      else if (user.pixel_end && !model_room()) cause = CAUSE_OVERFLOW;
      if (cause != CAUSE_NONE) begin
        expected_errors.push_back(cause);
        model_discard(int'(echo.valid));
        model_abort(cause);
        model_state = MODEL_DISCARD;
      end else begin
        model_take(echo, user, 1'b0);
      end
      return;
    end
    // Outside a frame
    model_discard(int'(echo.valid));
    if (model_state == MODEL_COMPLETE) begin
      if (user.frame_start || !model_enable) begin
        model_state = MODEL_IDLE;
      end else begin
        expected_errors.push_back(CAUSE_LONG_FRAME);
        model_state = MODEL_DISCARD;
      end
    end
  endfunction

  function automatic void model_set_enable(logic value);
    if (!value && model_state == MODEL_FRAME) begin
      expected_errors.push_back(CAUSE_DISABLE);
      model_abort(CAUSE_DISABLE);
      model_state = MODEL_DISCARD;
    end
    model_enable = value;
  endfunction

  // Monitors

  always @(posedge clk) begin
    if (rst_n && pix_valid && pix_ready) begin
      automatic entry_t seen = '{hdr: pix_hdr, echoes: pix_echoes};
      seen_entries++;
      if (expected_entries.size() == 0) begin
        fail($sformatf("unexpected entry %s", entry_text(seen)));
      end else begin
        automatic entry_t want = expected_entries.pop_front();
        if (seen !== want) begin
          fail($sformatf(
               "entry %0d\n  seen %s\n  want %s", seen_entries, entry_text(seen), entry_text(want)
               ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      if (expected_errors.size() == 0) begin
        fail($sformatf("unexpected error cause %0d", err_cause));
      end else begin
        automatic cause_e want = expected_errors.pop_front();
        if (err_cause !== want) fail($sformatf("error cause %0d, want %0d", err_cause, want));
      end
    end
    if (rst_n) seen_discards += int'(discard_count);
    if (rst_n && commit) begin
      seen_commits++;
      if (!(beat_valid && beat.frame_start)) fail("commit without a frame-start beat");
    end
  end

  // Every cycle's discards arrive together in their event cycle
  always @(posedge clk) begin
    automatic int unsigned want = 0;
    if (expected_discard_at.exists(cycle)) begin
      want = expected_discard_at[cycle];
      expected_discard_at.delete(cycle);
    end
    if (rst_n && (discard_count !== ECHO_CNT_W'(want))) begin
      fail($sformatf("cycle %0d: %0d discards, want %0d", cycle, discard_count, want));
    end else if (!rst_n && want != 0) begin
      fail($sformatf("cycle %0d: %0d discards expected in reset", cycle, want));
    end
  end

  // Outputs settle to their reset values by the falling edge
  always @(negedge clk) begin
    if (!rst_n && (s_tready || err_valid || discard_count != '0 || commit || beat_valid || pix_valid))
    begin
      fail("activity in reset");
    end
  end

  // Stimulus

  function automatic echo_t random_echo();
    echo_t echo;
    echo.valid  = ($urandom_range(99) < 85);
    echo.pileup = ($urandom_range(99) < 10);
    echo.width  = WIDTH_W'($urandom_range(31));
    echo.amp    = AMP_W'($urandom_range(1023));
    echo.range  = RANGE_W'($urandom_range(16383));
    return echo;
  endfunction

  function automatic class_cfg_t random_cfg();
    class_cfg_t cfg;
    logic [INTENSITY_W-1:0] levels[4];
    levels[0] = INTENSITY_W'($urandom_range(4095));
    levels[1] = INTENSITY_W'($urandom_range(4095));
    levels[2] = '0;
    levels[3] = '1;
    // Few distinct values, so equal intensities are common
    for (int i = 0; i < ITABLE_ENTRIES; i++) cfg.itable[i] = levels[$urandom_range(3)];
    cfg.amp_sat   = AMP_W'($urandom_range(200, 900));
    cfg.width_sat = WIDTH_W'($urandom_range(4, 28));
    return cfg;
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      // Idle bus content must be ignored
      s_tvalid = 1'b0;
      s_tdata  = $urandom;
      s_tuser  = 3'($urandom_range(7));
      @(negedge clk);
    end
  endtask

  task automatic send_beat(echo_t echo, logic pixel_end, logic line_end, logic frame_start);
    beat_user_t user = '{frame_start: frame_start, line_end: line_end, pixel_end: pixel_end};
    model_event_cycle = cycle + 2;
    model_beat(echo, user);
    s_tvalid = 1'b1;
    s_tdata  = {1'($urandom_range(1)), echo};
    s_tuser  = user;
    @(negedge clk);
    s_tvalid = 1'b0;
  endtask

  // One pixel of the given beat count, with random gaps when asked
  task automatic send_pixel(int unsigned beats, logic line_end, logic frame_start,
                            int unsigned max_gap = 0);
    for (int unsigned i = 0; i < beats; i++) begin
      send_beat(random_echo(), i == beats - 1, line_end, frame_start && i == 0);
      if (max_gap > 0) idle($urandom_range(max_gap));
    end
  endtask

  // Pixels first .. first + count - 1 of a frame in raster order
  task automatic send_pixels(geom_t geom, int unsigned first, int unsigned count,
                             int unsigned max_gap = 0, int unsigned min_beats = 1);
    for (int unsigned p = first; p < first + count; p++) begin
      send_pixel($urandom_range(ECHOES, (min_beats < ECHOES) ? min_beats : ECHOES),
                 (p % int'(geom.cols)) == int'(geom.cols) - 1, p == 0, max_gap);
    end
  endtask

  task automatic send_frame(geom_t geom, int unsigned max_gap = 0, int unsigned min_beats = 1);
    send_pixels(geom, 0, int'(geom.rows) * int'(geom.cols), max_gap, min_beats);
  endtask

  task automatic set_enable(logic value);
    idle(3);
    // The enable stands in for the register, so its clear is seen in this cycle
    model_event_cycle = cycle + 1;
    model_set_enable(value);
    enable = value;
    idle(2);
  endtask

  task automatic arm(class_cfg_t cfg, geom_t geom);
    idle(3);
    shadow_cfg  = cfg;
    shadow_geom = geom;
    model_armed = 1'b1;
    arm_request = 1'b1;
    @(negedge clk);
    arm_request = 1'b0;
    idle(2);
  endtask

  task automatic stall_reader();
    idle(4 * DEPTH);
    if (pix_valid) fail("pixel FIFO not empty before a stall");
    ready_mode       = READY_STALL;
    model_stalled    = 1'b1;
    model_fifo_level = 0;
    model_pending    = 1'b0;
    idle(2);
  endtask

  task automatic release_reader();
    idle(3);
    ready_mode = READY_ALWAYS;
    idle(4 * DEPTH);
    if (pix_valid) fail("pixel FIFO not empty after release");
    model_stalled = 1'b0;
  endtask

  task automatic check(string step);
    idle(6);
    if (!model_stalled && expected_entries.size() != 0) begin
      string next = entry_text(expected_entries[0]);
      fail($sformatf("%s: %0d entries missing, next %s", step, expected_entries.size(), next));
      expected_entries.delete();
    end
    if (expected_errors.size() != 0) begin
      fail($sformatf("%s: %0d errors missing", step, expected_errors.size()));
      expected_errors.delete();
    end
    if (seen_discards != expected_discards) begin
      fail($sformatf("%s: %0d discards, want %0d", step, seen_discards, expected_discards));
      seen_discards = expected_discards;
    end
    if (seen_commits != expected_commits) begin
      fail($sformatf("%s: %0d commits, want %0d", step, seen_commits, expected_commits));
      seen_commits = expected_commits;
    end
    if (status !== {model_state == MODEL_DISCARD, model_state == MODEL_FRAME}) begin
      fail($sformatf("%s: status %b, model state %s", step, status, model_state.name()));
    end
    $display("%s: done, %0d entries so far", step, seen_entries);
  endtask

  initial begin
    class_cfg_t cfg_a;
    class_cfg_t cfg_b;
    echo_t      hot_echo;
    beat_user_t middle_user;
    beat_user_t start_user;
    void'($urandom(SEED));
    middle_user         = '{frame_start: 1'b0, line_end: 1'b0, pixel_end: 1'b0};
    start_user          = '{frame_start: 1'b1, line_end: 1'b0, pixel_end: 1'b1};

    reset_cfg           = '0;
    reset_cfg.amp_sat   = '1;
    reset_cfg.width_sat = '1;
    shadow_cfg          = reset_cfg;
    model_enable        = 1'b0;
    model_stalled       = 1'b0;
    model_fifo_level    = 0;
    model_pending       = 1'b0;
    model_reset();

    // Reset release takes exactly two rising edges
    #1 rst_raw_n = 1'b0;
    repeat (3) @(negedge clk);
    if (s_tready) fail("ready in reset");
    rst_raw_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n || s_tready) fail("reset released after one edge");
    @(posedge clk);
    #1;
    if (!rst_n || !s_tready) fail("reset still held after two edges");
    @(negedge clk);

    // Beats before enable are discarded
    send_pixels(GEOM_A, 0, 4);
    check("disabled after reset");

    // Plain frames, back to back and with gaps
    cfg_a = random_cfg();
    arm(cfg_a, GEOM_A);
    set_enable(1'b1);
    send_frame(GEOM_A);
    send_frame(GEOM_A, 2);
    send_frame(GEOM_A);
    check("plain frames");

    // New configuration commits with a frame start that directly follows the
    // last beat of the previous frame. The saturation thresholds are chosen so
    // that the same echo classifies differently under the two sets.
    cfg_a.amp_sat   = AMP_W'(100);
    cfg_a.width_sat = WIDTH_W'(2);
    arm(cfg_a, GEOM_A);
    send_frame(GEOM_A);
    cfg_b = random_cfg();
    cfg_b.amp_sat = AMP_W'(1000);
    cfg_b.width_sat = WIDTH_W'(30);
    send_pixels(GEOM_A, 0, int'(GEOM_A.rows) * int'(GEOM_A.cols) - 1);
    arm(cfg_b, GEOM_B);
    hot_echo        = random_echo();
    hot_echo.valid  = 1'b1;
    hot_echo.pileup = 1'b0;
    hot_echo.amp    = AMP_W'(600);
    hot_echo.width  = WIDTH_W'(20);
    send_beat(hot_echo, 1'b1, 1'b1, 1'b0);
    send_beat(hot_echo, 1'b1, 1'b0, 1'b1);
    send_pixels(GEOM_B, 1, int'(GEOM_B.rows) * int'(GEOM_B.cols) - 1);
    send_frame(GEOM_B);
    check("commit at a back-to-back frame start");

    // Geometry back to A with an unarmed frame in between
    arm(cfg_a, GEOM_A);
    send_frame(GEOM_A, 1);
    send_frame(GEOM_A);
    check("unarmed frame keeps the set");

    // Enable cleared in the middle of a pixel
    send_pixels(GEOM_A, 0, 20);
    send_beat(hot_echo, 1'b0, 1'b0, 1'b0);
    set_enable(1'b0);
    send_pixels(GEOM_A, 21, 5);
    check("disable abort");
    set_enable(1'b1);
    send_pixels(GEOM_A, 26, 5);
    check("discarding after disable");
    send_frame(GEOM_A);
    check("frame after disable");

    // A full pixel and an extra echo: the error beat and the pixel's beats are
    // discarded in one cycle, alone and then followed by a beat every cycle
    for (int i = 0; i <= ECHOES; i++) send_beat(hot_echo, 1'b0, 1'b0, i == 0);
    check("abort discards in one cycle");
    for (int i = 0; i <= ECHOES; i++) send_beat(hot_echo, 1'b0, 1'b0, i == 0);
    repeat (95) send_beat(hot_echo, 1'b0, 1'b0, 1'b0);
    check("abort discards among back-to-back beats");
    send_frame(GEOM_A);
    check("frame after the discard run");

    // Extra echo
    send_pixels(GEOM_A, 0, 7);
    for (int i = 0; i <= ECHOES; i++) send_beat(hot_echo, i == ECHOES, 1'b0, 1'b0);
    send_pixels(GEOM_A, 8, 10);
    send_frame(GEOM_A);
    check("extra echo");
    for (int i = 0; i <= ECHOES; i++) send_beat(hot_echo, i == ECHOES, 1'b0, i == 0);
    send_frame(GEOM_A);
    check("extra echo in the first pixel");

    // Short line and long line
    send_pixels(GEOM_A, 0, 20);
    send_pixel(2, 1'b1, 1'b0);
    send_pixels(GEOM_A, 21, 4);
    send_frame(GEOM_A);
    check("short line");
    send_pixels(GEOM_A, 0, 2 * int'(GEOM_A.cols) - 1);
    send_pixel(1, 1'b0, 1'b0);
    send_pixels(GEOM_A, 0, 3);
    send_frame(GEOM_A);
    check("long line");

    // Truncation: a multi-beat frame start, then a frame start that is a
    // whole pixel by itself and meets a partial pixel of the old frame
    send_pixels(GEOM_A, 0, 30);
    send_pixels(GEOM_A, 0, 12, 0, 2);
    send_beat(hot_echo, 1'b0, 1'b0, 1'b0);
    send_pixel(1, 1'b0, 1'b1);
    send_pixels(GEOM_A, 1, int'(GEOM_A.rows) * int'(GEOM_A.cols) - 1);
    check("truncation");

    // Long frame, then enable cleared after completion, then a disabled frame start
    send_frame(GEOM_A);
    send_pixels(GEOM_A, 1, 3);
    check("long frame");
    send_frame(GEOM_A);
    set_enable(1'b0);
    check("disable after completion");
    set_enable(1'b1);
    send_frame(GEOM_A);
    set_enable(1'b0);
    send_pixels(GEOM_A, 0, 3);
    set_enable(1'b1);
    send_pixels(GEOM_A, 3, 3);
    check("disabled frame start after completion");
    send_frame(GEOM_A);
    set_enable(1'b0);
    send_pixels(GEOM_A, 1, 2);
    set_enable(1'b1);
    send_pixels(GEOM_A, 3, 2);
    check("stray beats while disabled after completion");

    // A line end on a frame-start beat is ignored, here on a truncation
    send_pixels(GEOM_A, 0, 10);
    send_beat(hot_echo, 1'b1, 1'b1, 1'b1);
    send_pixels(GEOM_A, 1, 3);
    check("line end on a frame start");
    send_pixels(GEOM_A, 4, int'(GEOM_A.rows) * int'(GEOM_A.cols) - 4);
    check("frame after a line end on its start");

    // Overflow with a stalled reader: eight pixels fit, the ninth overflows and
    // its abort marker waits in the pending register
    stall_reader();
    send_pixels(GEOM_A, 0, DEPTH);
    send_pixel(ECHOES, 1'b0, 1'b0);
    send_pixels(GEOM_A, DEPTH + 1, 3);
    idle(4);
    if (pixel_room) fail("room while the abort marker is pending");
    if (pixel_level != ($clog2(DEPTH + 1))'(DEPTH))
      fail("pixel FIFO level below full while stalled");
    // Frame starts are refused while the marker cannot be stored
    send_pixels(GEOM_A, 0, 3, 0, 2);
    send_pixel(1, 1'b0, 1'b1);
    check("overflow, stalled");
    release_reader();
    check("overflow, drained");
    send_frame(GEOM_A);
    check("frame after overflow");

    // A frame start that finds the FIFO full ends the frame in progress
    stall_reader();
    send_pixels(GEOM_A, 0, DEPTH);
    send_pixel(2, 1'b0, 1'b1);
    release_reader();
    check("frame start without room");
    send_frame(GEOM_A);

    // Slow reader at random, sparse pixels
    ready_mode = READY_RANDOM;
    send_frame(GEOM_A, 3, 1);
    send_frame(GEOM_A, 3, 1);
    release_reader();
    check("random reader");

    // Reset in the middle of a pixel, then a frame start in the first cycle
    // after the release
    send_pixels(GEOM_A, 0, 9);
    idle(8);
    s_tvalid = 1'b1;
    s_tdata  = {1'b0, hot_echo};
    s_tuser  = middle_user;
    @(negedge clk);
    rst_raw_n = 1'b0;
    s_tuser   = start_user;
    repeat (3) @(negedge clk);
    model_reset();
    rst_raw_n = 1'b1;
    do @(negedge clk); while (!s_tready);
    // The beat on the bus is taken at the next edge
    model_event_cycle = cycle + 2;
    model_beat(hot_echo, start_user);
    @(negedge clk);
    s_tvalid = 1'b0;
    send_pixels(GEOM_A, 1, int'(GEOM_A.rows) * int'(GEOM_A.cols) - 1);
    check("reset in traffic");
    send_frame(GEOM_A, 1);
    check("frame after reset");

    idle(10);
    if (failures == 0 && seen_entries > 0) begin
      $display("TEST PASSED (%0d entries)", seen_entries);
    end else begin
      $display("TEST FAILED (%0d failures)", failures);
    end
    $finish;
  end

  initial begin
    repeat (1_000_000) @(posedge clk);
    $fatal(1, "timeout");
  end

endmodule
