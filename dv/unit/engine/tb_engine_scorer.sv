// Scorer against an arithmetic model written from the interface specification

module tb_engine_scorer
  import bsu_pkg::*;
#(
    parameter int unsigned     NUM_HEADS     = 2,
    parameter int unsigned     ECHOES        = 3,
    parameter int unsigned     KERNEL_RADIUS = 2,
    parameter longint unsigned SEED          = 1,
    parameter int unsigned     FRAMES        = 24
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned PHASES = (KERNEL_RADIUS == 2) ? 3 : 1;
  localparam int unsigned RANGE_MAX = (1 << RANGE_W) - 1;
  localparam int unsigned INTENSITY_MAX = (1 << INTENSITY_W) - 1;
  localparam int unsigned CYCLE_LIMIT = 400000;

  typedef summary_t [PHASES-1:0][LANES-1:0] window_t;

  typedef enum int {
    SCENE_RANDOM,
    SCENE_MAX_PRODUCT,
    SCENE_GATE_EDGE,
    SCENE_AMP_ZERO,
    SCENE_FLOOR,
    SCENE_FAINT,
    SCENE_COUNT
  } scene_e;

  // Expected output, items and tokens in one queue per head
  typedef struct packed {
    logic        is_token;
    score_item_t item;
    eof_t        token;
  } expect_t;

  // Issue waiting to be driven, with what it must produce
  typedef struct packed {
    issue_t             issue;
    logic               visible;
    score_item_t        item;
    logic [FLARE_W-1:0] flare;
    logic               flagged;
    logic               removed;
  } pending_t;

  typedef enum int {
    HEAD_START,
    HEAD_RUN,
    HEAD_TOKEN,
    HEAD_DONE
  } head_state_e;

  logic                             clk = 1'b0;
  logic                             rst_n;
  issue_t                           issue;
  logic                             eof_valid;
  eof_t                             eof;
  bank_cfg_t   [NUM_HEADS-1:0][1:0] bank;
  score_item_t                      item;
  logic                             eof_valid_out;
  eof_t                             eof_out;

  always #5ns clk = ~clk;

  bsu_scorer #(
      .NUM_HEADS    (NUM_HEADS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .issue_i    (issue),
      .eof_valid_i(eof_valid),
      .eof_i      (eof),
      .bank_i     (bank),
      .item_o     (item),
      .eof_valid_o(eof_valid_out),
      .eof_o      (eof_out)
  );

  // Random numbers, the same sequence in every simulator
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

  // Model of the flare and ghost test

  function automatic int unsigned kernel_index(input int unsigned phase, input int unsigned lane);
    if (KERNEL_RADIUS == 1) return KMAP_R1[lane];
    return KMAP_R2[phase][lane];
  endfunction

  function automatic int log_eighths(input longint unsigned value);
    int lead;
    longint unsigned frac;
    lead = 63;
    while (lead > 0 && value[lead] == 1'b0) lead--;
    if (lead >= 3) frac = (value >> (lead - 3)) & 7;
    else frac = (value << (3 - lead)) & 7;
    return 8 * lead + int'(frac);
  endfunction

  // Corner hits, each must be reached
  int hit_max_flare, hit_gate_equal, hit_gate_beyond, hit_windex_clamp;
  int hit_amp_zero_margin_zero, hit_amp_zero_product, hit_both_zero, hit_floor_equal;
  int hit_floor_below, hit_conf_low_clamp, hit_conf_high_clamp, hit_conf_between;
  int hit_ghost_flagged, hit_removed, hit_saturated, hit_mode_off;

  function automatic longint unsigned model_flare(input bank_cfg_t cfg, input center_word_t center,
                                                  input window_t window);
    longint unsigned flare;
    int              distance;
    int unsigned     windex;
    int unsigned     k;
    flare = 0;
    for (int unsigned p = 0; p < PHASES; p++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (!window[p][l].present) continue;
        if (center.echo.range >= window[p][l].range) begin
          distance = int'(center.echo.range) - int'(window[p][l].range);
        end else begin
          distance = int'(window[p][l].range) - int'(center.echo.range);
        end
        if (distance == int'(cfg.range_gate)) hit_gate_equal++;
        if (distance == int'(cfg.range_gate) + 1) hit_gate_beyond++;
        if (distance > cfg.range_gate) continue;
        windex = distance >> cfg.w_shift;
        if (windex > 15) begin
          windex = 15;
          hit_windex_clamp++;
        end
        k = kernel_index(p, l);
        flare += longint'(cfg.kernel[k]) * longint'(window[p][l].intensity)
                 * longint'(cfg.wtable[windex]);
      end
    end
    return flare;
  endfunction

  function automatic void model_score(input bank_cfg_t cfg, input center_word_t center,
                                      input longint unsigned flare, output bit ghost,
                                      output int unsigned confidence);
    longint unsigned product, amp_scaled, floor;
    int raw;
    product    = flare * cfg.margin;
    amp_scaled = longint'(center.echo.amp) << 20;
    floor      = longint'(cfg.t_min) << 8;
    ghost      = center.echo.valid && !center.saturated && flare >= floor && amp_scaled <= product;
    if (flare == floor) hit_floor_equal++;
    if (flare < floor && flare + 256 >= floor) hit_floor_below++;
    if (center.saturated || flare < floor) begin
      confidence = 0;
    end else if (product > 0 && center.echo.amp > 0) begin
      raw = 128 + log_eighths(product) - log_eighths(longint'(center.echo.amp)) - 160;
      if (raw < 0) begin
        confidence = 0;
        hit_conf_low_clamp++;
      end else if (raw > 255) begin
        confidence = 255;
        hit_conf_high_clamp++;
      end else begin
        confidence = raw;
        if (raw > 0 && raw < 255 && raw != 128) hit_conf_between++;
      end
    end else if (product > 0) begin
      confidence = 255;
      hit_amp_zero_product++;
    end else if (center.echo.amp == 0) begin
      confidence = 128;
      hit_both_zero++;
      if (cfg.margin == 0) hit_amp_zero_margin_zero++;
    end else begin
      confidence = 0;
    end
    if (center.saturated) hit_saturated++;
  endfunction

  // Stimulus

  function automatic bank_cfg_t make_bank(input scene_e scene);
    bank_cfg_t cfg;
    cfg = '0;
    for (int unsigned k = 0; k < KERNEL_ENTRIES; k++)
    cfg.kernel[k] = chance(15) ? 8'd0 : 8'(rnd(256));
    for (int unsigned j = 0; j < WTABLE_ENTRIES; j++) cfg.wtable[j] = 8'(rnd(256));
    case (rnd(
        20
    ))
      0: cfg.margin = 8'd0;
      1, 2, 3: cfg.margin = 8'(rnd(4));
      default: cfg.margin = 8'(rnd(256));
    endcase
    cfg.range_gate = chance(50) ? RANGE_W'(rnd(200)) : RANGE_W'(rnd(RANGE_MAX + 1));
    cfg.w_shift    = WSHIFT_W'(rnd(14));
    case (rnd(
        3
    ))
      0: cfg.t_min = '0;
      1: cfg.t_min = TMIN_W'(rnd(1 << 16));
      default: cfg.t_min = TMIN_W'(rnd(1 << 24));
    endcase
    case (rnd(
        10
    ))
      0, 1: cfg.mode = MODE_OFF;
      2, 3, 4: cfg.mode = MODE_REMOVE;
      default: cfg.mode = MODE_FLAG;
    endcase

    unique case (scene)
      SCENE_MAX_PRODUCT: begin
        for (int unsigned k = 0; k < KERNEL_ENTRIES; k++) cfg.kernel[k] = 8'hFF;
        for (int unsigned j = 0; j < WTABLE_ENTRIES; j++) cfg.wtable[j] = 8'hFF;
        cfg.margin = chance(50) ? 8'hFF : 8'(rnd(256));
        cfg.mode   = MODE_FLAG;
      end
      SCENE_GATE_EDGE: begin
        for (int unsigned j = 0; j < WTABLE_ENTRIES; j++) cfg.wtable[j] = 8'(1 + rnd(255));
        cfg.t_min = '0;
        cfg.mode  = chance(20) ? MODE_OFF : MODE_FLAG;
      end
      SCENE_AMP_ZERO: begin
        cfg.margin = chance(50) ? 8'd0 : 8'(1 + rnd(255));
        cfg.t_min  = chance(70) ? '0 : TMIN_W'(rnd(1 << 12));
        cfg.mode   = chance(80) ? MODE_FLAG : MODE_REMOVE;
      end
      SCENE_FLOOR: begin
        for (int unsigned k = 0; k < KERNEL_ENTRIES; k++) cfg.kernel[k] = 8'd16;
        for (int unsigned j = 0; j < WTABLE_ENTRIES; j++) cfg.wtable[j] = 8'd16;
        cfg.t_min  = TMIN_W'(1 + rnd(INTENSITY_MAX - 1));
        cfg.margin = 8'(1 + rnd(255));
        cfg.mode   = MODE_FLAG;
      end
      SCENE_FAINT: begin
        for (int unsigned k = 0; k < KERNEL_ENTRIES; k++) cfg.kernel[k] = 8'(rnd(4));
        for (int unsigned j = 0; j < WTABLE_ENTRIES; j++) cfg.wtable[j] = 8'(rnd(4));
        cfg.margin = 8'(rnd(4));
        cfg.t_min  = '0;
        cfg.mode   = MODE_FLAG;
      end
      default: ;
    endcase
    return cfg;
  endfunction

  function automatic logic [RANGE_W-1:0] offset_range(input int unsigned base, input int distance);
    int value;
    value = chance(50) ? int'(base) + distance : int'(base) - distance;
    if (value < 0) value = int'(base) + distance;
    if (value > int'(RANGE_MAX)) value = int'(base) - distance;
    if (value < 0) value = 0;
    return RANGE_W'(value);
  endfunction

  function automatic center_word_t make_center_word(input scene_e scene, input logic valid);
    center_word_t word;
    word.echo.valid  = valid;
    word.echo.pileup = chance(5);
    word.echo.width  = WIDTH_W'(rnd(32));
    word.saturated   = word.echo.pileup || chance(5);
    case (rnd(
        10
    ))
      0: word.echo.range = '0;
      1: word.echo.range = RANGE_W'(RANGE_MAX);
      default: word.echo.range = RANGE_W'(rnd(RANGE_MAX + 1));
    endcase
    case (rnd(
        10
    ))
      0: word.echo.amp = '0;
      1: word.echo.amp = '1;
      2, 3: word.echo.amp = AMP_W'(rnd(16));
      default: word.echo.amp = AMP_W'(rnd(1 << AMP_W));
    endcase
    if (scene == SCENE_AMP_ZERO && chance(60)) word.echo.amp = '0;
    if (scene == SCENE_FLOOR) word.saturated = 1'b0;
    return word;
  endfunction

  function automatic summary_t make_aggressor(input scene_e scene, input bank_cfg_t cfg,
                                              input int unsigned center_range);
    summary_t aggressor;
    int distance;
    aggressor.present = chance(45);
    aggressor.source  = sat_src_e'(rnd(2));
    case (rnd(
        10
    ))
      0: aggressor.intensity = INTENSITY_W'(INTENSITY_MAX);
      1, 2: aggressor.intensity = INTENSITY_W'(rnd(16));
      default: aggressor.intensity = INTENSITY_W'(rnd(1 << INTENSITY_W));
    endcase
    if (chance(50)) aggressor.range = offset_range(center_range, rnd(2 * cfg.range_gate + 3));
    else aggressor.range = RANGE_W'(rnd(RANGE_MAX + 1));

    unique case (scene)
      SCENE_MAX_PRODUCT: begin
        aggressor.present   = 1'b1;
        aggressor.range     = RANGE_W'(center_range);
        aggressor.intensity = INTENSITY_W'(INTENSITY_MAX);
      end
      SCENE_GATE_EDGE: begin
        aggressor.present = chance(80);
        case (rnd(
            4
        ))
          0: distance = int'(cfg.range_gate) - 1;
          1, 2: distance = int'(cfg.range_gate);
          default: distance = int'(cfg.range_gate) + 1;
        endcase
        if (distance < 0) distance = 0;
        aggressor.range = offset_range(center_range, distance);
      end
      SCENE_FAINT: aggressor.intensity = INTENSITY_W'(rnd(8));
      default: ;
    endcase
    return aggressor;
  endfunction

  // Per-head state
  head_state_e                   head_state         [NUM_HEADS];
  scene_e                        head_scene         [NUM_HEADS];
  int                            head_frame         [NUM_HEADS];
  int                            head_centers_left  [NUM_HEADS];
  int                            head_tokens_out    [NUM_HEADS];
  logic                          head_parity        [NUM_HEADS];
  int unsigned                   head_row           [NUM_HEADS];
  int unsigned                   head_col           [NUM_HEADS];
  longint unsigned               model_flagged      [NUM_HEADS];
  longint unsigned               model_removed      [NUM_HEADS];
  pending_t                      head_queue         [NUM_HEADS] [$];
  expect_t                       expected           [NUM_HEADS] [$];
  logic            [FLARE_W-1:0] expected_flare     [        $];

  int                            errors = 0;
  int                            items_checked = 0;
  int                            tokens_checked = 0;
  int                            flares_checked = 0;
  int                            centers_made = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20)
      $display("ERROR: scorer N%0d E%0d R%0d: %s", NUM_HEADS, ECHOES, KERNEL_RADIUS, message);
  endfunction

  // One center: its issues in engine order, each final with the item it must produce
  task automatic make_center(input int unsigned h);
    bank_cfg_t                    cfg;
    center_word_t                 words           [ECHOES];
    logic            [ECHOES-1:0] valid_mask;
    window_t                      window;
    int unsigned                  last_valid;
    int unsigned                  sent;
    int unsigned                  floor_lane;
    int unsigned                  floor_phase;
    int                           floor_intensity;
    pending_t                     entry;
    longint unsigned              flare;
    bit                           ghost;
    int unsigned                  confidence;
    int unsigned                  center_range;

    cfg = bank[h][head_parity[h]];

    do begin
      for (int unsigned e = 0; e < ECHOES; e++) valid_mask[e] = chance(75);
    end while (valid_mask == '0);
    for (int unsigned e = 0; e < ECHOES; e++) begin
      words[e] = make_center_word(head_scene[h], valid_mask[e]);
      if (valid_mask[e]) last_valid = e;
    end

    // Lanes are aimed at the first valid echo, so the gate cases land on a scored echo.
    center_range = 0;
    for (int e = int'(ECHOES) - 1; e >= 0; e--) begin
      if (valid_mask[e]) center_range = int'(words[e].echo.range);
    end
    for (int unsigned p = 0; p < PHASES; p++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        window[p][l] = make_aggressor(head_scene[h], cfg, center_range);
      end
    end
    if (head_scene[h] == SCENE_AMP_ZERO && chance(30)) window = '0;
    if (head_scene[h] == SCENE_FLOOR) begin
      window          = '0;
      floor_phase     = rnd(PHASES);
      floor_lane      = rnd(LANES);
      floor_intensity = int'(cfg.t_min) + int'(rnd(3)) - 1;
      if (floor_intensity > int'(INTENSITY_MAX)) floor_intensity = INTENSITY_MAX;
      for (int unsigned e = 0; e < ECHOES; e++) words[e].echo.range = RANGE_W'(center_range);
      window[floor_phase][floor_lane].present   = 1'b1;
      window[floor_phase][floor_lane].range     = RANGE_W'(center_range);
      window[floor_phase][floor_lane].intensity = INTENSITY_W'(floor_intensity);
    end

    // Early phases of every valid echo, then the finals back to back
    if (KERNEL_RADIUS == 2) begin
      for (int unsigned e = 0; e < ECHOES; e++) begin
        if (!valid_mask[e]) continue;
        for (int unsigned p = 0; p < 2; p++) begin
          entry                  = '0;
          entry.issue.valid      = 1'b1;
          entry.issue.head       = HEAD_W'(h);
          entry.issue.parity     = head_parity[h];
          entry.issue.phase      = (p == 0) ? PHASE_EARLY0 : PHASE_EARLY1;
          entry.issue.echo_index = ECHO_IDX_W'(e);
          entry.issue.row        = ROW_W'(head_row[h]);
          entry.issue.col        = COL_W'(head_col[h]);
          entry.issue.center     = words[e];
          entry.issue.lanes      = window[p];
          head_queue[h].push_back(entry);
        end
      end
    end

    sent = 0;
    for (int unsigned e = 0; e < ECHOES; e++) begin
      if (!valid_mask[e]) continue;
      flare = model_flare(cfg, words[e], window);
      model_score(cfg, words[e], flare, ghost, confidence);
      if (flare == 64'd24 * 255 * 4095 * 255 && KERNEL_RADIUS == 2) hit_max_flare++;
      if (flare == 64'd8 * 255 * 4095 * 255 && KERNEL_RADIUS == 1) hit_max_flare++;

      entry                     = '0;
      entry.issue.valid         = 1'b1;
      entry.issue.head          = HEAD_W'(h);
      entry.issue.parity        = head_parity[h];
      entry.issue.phase         = (KERNEL_RADIUS == 2) ? PHASE_FINAL : PHASE_WHOLE;
      entry.issue.echo_index    = ECHO_IDX_W'(e);
      entry.issue.last_echo     = (e == last_valid);
      entry.issue.row           = ROW_W'(head_row[h]);
      entry.issue.col           = COL_W'(head_col[h]);
      entry.issue.center        = words[e];
      entry.issue.lanes         = window[PHASES-1];
      entry.flare               = FLARE_W'(flare);

      entry.item.head           = HEAD_W'(h);
      entry.item.pixel_end      = entry.issue.last_echo;
      entry.item.rec.range      = words[e].echo.range;
      entry.item.rec.amp        = words[e].echo.amp;
      entry.item.rec.width      = words[e].echo.width;
      entry.item.rec.pileup     = words[e].echo.pileup;
      entry.item.rec.head       = HEAD_W'(h);
      entry.item.rec.col        = COL_W'(head_col[h]);
      entry.item.rec.row        = ROW_W'(head_row[h]);
      entry.item.rec.echo_index = ECHO_IDX_W'(e);
      entry.item.rec.last       = 1'b0;
      case (cfg.mode)
        MODE_FLAG: begin
          entry.item.rec_valid      = 1'b1;
          entry.item.rec.ghost      = ghost;
          entry.item.rec.confidence = CONF_W'(confidence);
          entry.flagged             = ghost;
          if (ghost) hit_ghost_flagged++;
        end
        MODE_REMOVE: begin
          entry.item.rec_valid      = !ghost;
          entry.item.rec.ghost      = 1'b0;
          entry.item.rec.confidence = CONF_W'(confidence);
          entry.removed             = ghost;
          if (ghost) hit_removed++;
        end
        default: begin
          entry.item.rec_valid      = 1'b1;
          entry.item.rec.ghost      = 1'b0;
          entry.item.rec.confidence = '0;
          hit_mode_off++;
        end
      endcase
      if (entry.item.rec_valid) sent++;
      entry.item.pixel_count = ECHO_CNT_W'(sent);
      entry.visible          = entry.item.rec_valid || entry.item.pixel_end;
      head_queue[h].push_back(entry);
    end

    centers_made++;
    head_col[h] = (head_col[h] + 1 + rnd(3)) % 1024;
    if (head_col[h] < 3) head_row[h] = (head_row[h] + 1) % 1024;
  endtask

  // Output checks
  task automatic check_outputs();
    expect_t want;
    int      item_head;
    int      token_head;
    item_head  = int'(item.head);
    token_head = int'(eof_out.head);
    if (item.rec_valid || item.pixel_end) begin
      if (item_head >= int'(NUM_HEADS) || expected[item_head].size() == 0) begin
        fail($sformatf("unexpected item of head %0d", item.head));
      end else begin
        want = expected[item_head].pop_front();
        items_checked++;
        if (want.is_token) fail($sformatf("head %0d: item before its token", item.head));
        else if (item.rec_valid != want.item.rec_valid || item.pixel_end != want.item.pixel_end
                 || item.pixel_count != want.item.pixel_count || item.head != want.item.head
                 || (item.rec_valid && item.rec != want.item.rec)) begin
          fail($sformatf(
               "item head %0d row %0d col %0d echo %0d: got %p, want %p",
               item.head,
               want.item.rec.row,
               want.item.rec.col,
               want.item.rec.echo_index,
               item,
               want.item
               ));
        end
      end
    end
    if (eof_valid_out) begin
      if (token_head >= int'(NUM_HEADS) || expected[token_head].size() == 0) begin
        fail($sformatf("unexpected token of head %0d", eof_out.head));
      end else begin
        want = expected[token_head].pop_front();
        tokens_checked++;
        if (!want.is_token) fail($sformatf("head %0d: token before an item", eof_out.head));
        else if (eof_out != want.token)
          fail($sformatf("token: got %p, want %p", eof_out, want.token));
        head_tokens_out[token_head]++;
      end
    end
    if (dut.stage_valid_q[dut.ST_FLARE]) begin
      if (expected_flare.size() == 0) fail("flare without a final phase");
      else begin
        flares_checked++;
        if (dut.flare_q != expected_flare[0]) begin
          fail($sformatf("flare: got %0d, want %0d", dut.flare_q, expected_flare[0]));
        end
        void'(expected_flare.pop_front());
      end
    end
  endtask

  // Frame control and issue
  int unsigned lock_head;
  logic        locked;
  int unsigned idle_percent;

  task automatic start_frames();
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (head_state[h] != HEAD_START) continue;
      if (head_frame[h] == int'(FRAMES)) begin
        head_state[h] = HEAD_DONE;
        continue;
      end
      // Some frames have no center and load no bank, so their tokens can follow each other in
      // consecutive cycles. A bank is reloaded only after the token of its previous frame has left
      // the scorer.
      head_parity[h] = head_frame[h][0];
      if (chance(25)) begin
        head_centers_left[h] = 0;
      end else begin
        if (head_tokens_out[h] < head_frame[h] - 1) continue;
        head_scene[h]           = scene_e'(rnd(SCENE_COUNT));
        bank[h][head_parity[h]] = make_bank(head_scene[h]);
        head_centers_left[h]    = 2 + rnd(10);
      end
      head_state[h] = HEAD_RUN;
    end
  endtask

  task automatic drive();
    int unsigned candidates  [$];
    int unsigned h;
    pending_t    entry;
    expect_t     want;
    int          issued_head;

    issue       = '0;
    eof_valid   = 1'b0;
    eof         = '0;
    issued_head = -1;

    start_frames();
    for (int unsigned k = 0; k < NUM_HEADS; k++) begin
      if (head_state[k] == HEAD_RUN && head_queue[k].size() == 0) begin
        if (head_centers_left[k] > 0) begin
          make_center(k);
          head_centers_left[k]--;
        end else begin
          head_state[k] = HEAD_TOKEN;
        end
      end
    end

    if (locked) begin
      h = lock_head;
    end else begin
      for (int unsigned k = 0; k < NUM_HEADS; k++) begin
        if (head_queue[k].size() != 0) candidates.push_back(k);
      end
      if (candidates.size() == 0 || chance(idle_percent)) h = NUM_HEADS;
      else h = candidates[rnd(candidates.size())];
    end

    if (h < NUM_HEADS) begin
      entry = head_queue[h].pop_front();
      issue = entry.issue;
      issued_head = int'(h);
      if (entry.issue.phase == PHASE_FINAL || entry.issue.phase == PHASE_WHOLE) begin
        locked    = !entry.issue.last_echo;
        lock_head = h;
        expected_flare.push_back(entry.flare);
        model_flagged[h] += entry.flagged;
        model_removed[h] += entry.removed;
        if (entry.visible) begin
          want          = '0;
          want.is_token = 1'b0;
          want.item     = entry.item;
          expected[h].push_back(want);
        end
      end
    end

    // At most one token a cycle, never for the head issued in the same cycle
    candidates.delete();
    for (int unsigned k = 0; k < NUM_HEADS; k++) begin
      if (head_state[k] == HEAD_TOKEN && int'(k) != issued_head) candidates.push_back(k);
    end
    if (candidates.size() != 0 && chance(70)) begin
      h                               = candidates[rnd(candidates.size())];
      eof_valid                       = 1'b1;
      eof.head                        = HEAD_W'(h);
      eof.parity                      = head_parity[h];
      eof.had_work                    = 1'b1;
      eof.cause                       = cause_e'(rnd(8));
      eof.stats                       = '0;
      eof.stats.echoes_in             = STAT_W'(rnd(1 << 24));
      eof.stats.sat_pixels            = STAT_W'(rnd(1 << 24));
      eof.stats.drop_abort            = STAT_W'(rnd(1 << 24));
      want                            = '0;
      want.is_token                   = 1'b1;
      want.token                      = eof;
      want.token.stats.ghosts_flagged = STAT_W'(model_flagged[h]);
      want.token.stats.ghosts_removed = STAT_W'(model_removed[h]);
      expected[h].push_back(want);
      model_flagged[h] = 0;
      model_removed[h] = 0;
      head_frame[h]++;
      head_state[h] = HEAD_START;
    end
  endtask

  function automatic bit all_done();
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (head_state[h] != HEAD_DONE || expected[h].size() != 0) return 1'b0;
    end
    return expected_flare.size() == 0;
  endfunction

  initial begin
    int cycle;
    seed_random();
    done_o    = 1'b0;
    errors_o  = 0;
    rst_n     = 1'b0;
    issue     = '0;
    eof_valid = 1'b0;
    eof       = '0;
    bank      = '0;
    locked    = 1'b0;
    lock_head = 0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      head_state[h]      = HEAD_START;
      head_frame[h]      = 0;
      head_tokens_out[h] = 0;
      head_row[h]        = rnd(1024);
      head_col[h]        = rnd(1024);
      model_flagged[h]   = 0;
      model_removed[h]   = 0;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    while (!all_done() && cycle < CYCLE_LIMIT) begin
      // Stretches with no idle cycle alternate with sparse traffic
      idle_percent = ((cycle / 2000) % 2 == 0) ? 0 : 30;
      @(negedge clk);
      check_outputs();
      drive();
      cycle++;
    end
    repeat (dut.STAGES + 4) begin
      @(negedge clk);
      check_outputs();
      issue     = '0;
      eof_valid = 1'b0;
    end

    if (!all_done()) fail("stimulus did not finish");
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (expected[h].size() != 0)
        fail($sformatf("head %0d: %0d outputs missing", h, expected[h].size()));
    end
    if (hit_max_flare == 0) fail("corner not reached: maximum flare");
    if (hit_gate_equal == 0) fail("corner not reached: dr at the gate");
    if (hit_gate_beyond == 0) fail("corner not reached: dr one past the gate");
    if (hit_windex_clamp == 0) fail("corner not reached: w index clamp");
    if (hit_amp_zero_product == 0) fail("corner not reached: amplitude 0 with F x M > 0");
    if (hit_amp_zero_margin_zero == 0) fail("corner not reached: amplitude 0 with margin 0");
    if (hit_both_zero == 0) fail("corner not reached: F x M = 0 and amplitude 0");
    if (hit_floor_equal == 0) fail("corner not reached: F exactly at the floor");
    if (hit_floor_below == 0) fail("corner not reached: F just below the floor");
    if (hit_conf_low_clamp == 0) fail("corner not reached: confidence clamped at 0");
    if (hit_conf_high_clamp == 0) fail("corner not reached: confidence clamped at 255");
    if (hit_conf_between == 0) fail("corner not reached: confidence between the clamps");
    if (hit_ghost_flagged == 0) fail("corner not reached: flagged ghost");
    if (hit_removed == 0) fail("corner not reached: removed ghost");
    if (hit_saturated == 0) fail("corner not reached: saturated echo");
    if (hit_mode_off == 0) fail("corner not reached: mode off");

    $display("scorer N%0d E%0d R%0d:", NUM_HEADS, ECHOES, KERNEL_RADIUS);
    $display("  %0d centers, %0d items, %0d tokens, %0d flares checked, %0d errors", centers_made,
             items_checked, tokens_checked, flares_checked, errors);
    $display("  maximum flare %0d, dr at gate %0d, one past %0d, w index clamp %0d", hit_max_flare,
             hit_gate_equal, hit_gate_beyond, hit_windex_clamp);
    $display("  amplitude 0: with F x M > 0 %0d, with margin 0 %0d, with F x M = 0 %0d",
             hit_amp_zero_product, hit_amp_zero_margin_zero, hit_both_zero);
    $display(
        "  F at floor %0d, just below %0d, confidence low clamp %0d, between %0d, high clamp %0d",
        hit_floor_equal, hit_floor_below, hit_conf_low_clamp, hit_conf_between,
        hit_conf_high_clamp);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
