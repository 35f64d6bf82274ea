// Scan and lanes of one small group against a behavioral model of the histogram search

module tb_hist_lane;
  import bsu_hist_pkg::*;

  parameter int unsigned GROUP = 8;
  parameter int unsigned BINS = 256;
  parameter int unsigned ECHOES = 4;
  parameter int unsigned SEED = 1;
  parameter int unsigned RANDOM_GROUPS = 48;

  localparam int unsigned SPAN = BINS + MAX_WINDOW + 1;

  // Scan overhead beyond BINS + W + items from the first word to the last item, with the item
  // sink always ready. The group interval allows 32 cycles for the accumulator and the scan.
  localparam int unsigned OVERHEAD_LIMIT = 12;

  typedef enum int {
    CORNER_LOG_ZERO,
    CORNER_LOG_ONE,
    CORNER_LOG_FULL,
    CORNER_WINDOW_1,
    CORNER_WINDOW_8,
    CORNER_RUN_AT_BLIND_END,
    CORNER_RUN_AT_LAST_BIN,
    CORNER_PEAK_AT_LAST_BIN,
    CORNER_SHORT_RUN,
    CORNER_SUM_TIE,
    CORNER_RATE_TIE,
    CORNER_WIDTH_FULL,
    CORNER_PILEUP_LEVEL,
    CORNER_PILEUP_EXHAUSTED,
    CORNER_APPEND,
    CORNER_REPLACE,
    CORNER_TIE_KEEPS_NEAR,
    CORNER_WEAKER_LOST,
    CORNER_WEAKEST_TIE,
    CORNER_LIMIT_1,
    CORNER_LIMIT_4,
    CORNER_CLAMP,
    CORNER_EMPTY_PIXEL,
    CORNER_COUNT
  } corner_e;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic                              scan_ready;
  logic                              word_valid = 1'b0;
  logic                              word_first = 1'b0;
  logic                              word_last = 1'b0;
  logic  [  GROUP-1:0][HCOUNT_W-1:0] word = '0;
  desc_t                             word_desc = '0;
  logic  [FRAME_COUNT_W-1:0]         word_merged = '0;
  logic                              item_valid;
  logic                              item_ready = 1'b0;
  item_t                             item;
  desc_t                             group_desc;
  logic  [FRAME_COUNT_W-1:0]         group_merged;
  logic  [EVICT_W-1:0]               group_evicted;

  bsu_hist_scan #(
      .GROUP (GROUP),
      .BINS  (BINS),
      .ECHOES(ECHOES)
  ) u_scan (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .scan_ready_o   (scan_ready),
      .word_valid_i   (word_valid),
      .word_first_i   (word_first),
      .word_last_i    (word_last),
      .word_i         (word),
      .word_desc_i    (word_desc),
      .word_merged_i  (word_merged),
      .item_valid_o   (item_valid),
      .item_ready_i   (item_ready),
      .item_o         (item),
      .group_desc_o   (group_desc),
      .group_merged_o (group_merged),
      .group_evicted_o(group_evicted)
  );

  // Bookkeeping
  int unsigned failures = 0;
  int unsigned items_seen = 0;
  int unsigned groups_done = 0;
  int unsigned corner_hits[CORNER_COUNT];
  int unsigned worst_overhead = 0;

  function automatic void fail(string text);
    failures++;
    $error("%s", text);
  endfunction

  // Pseudo-random numbers, the same in every simulator
  // The sink draws from a stream of its own, so the groups do not depend on the timing of the scan.
  int unsigned random_state;
  int unsigned sink_state;

  function automatic int unsigned xorshift(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned random_word();
    return xorshift(random_state);
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % int'(high - low + 1));
  endfunction

  // Log table from its definition
  int log_model[256];

  function automatic void build_log_model();
    log_model[0] = 0;
    for (int n = 1; n < 256; n++) begin
      log_model[n] = int'($floor(2048.0 * $ln(real'(n)) / $ln(2.0) + 0.5)) + 2048;
    end
    if (log_model[1] != 2048 || log_model[3] != 5294 || log_model[255] != 18420) begin
      fail("log model disagrees with the examples of the specification");
    end
  endfunction

  // Group under construction
  cfg_t cfg;
  int shots;
  logic discard;
  int hist[GROUP][BINS];

  function automatic void base_group(int unsigned window, int unsigned limit);
    cfg              = cfg_reset(512, ECHOES);
    cfg.window       = WINDOW_W'(window);
    cfg.amb_log2     = AMB_LOG2_W'(3);
    cfg.t_min        = LOG_W'(1024);
    cfg.count_min    = HCOUNT_W'(2);
    cfg.survival_min = HCOUNT_W'(1);
    cfg.min_run      = RUN_W'(1);
    cfg.width_level  = LOG_W'(512);
    cfg.pileup_level = LOG_W'(4096);
    cfg.echo_limit   = ECHO_LIMIT_W'((limit > ECHOES) ? ECHOES : limit);
    shots            = 255;
    discard          = 1'b0;
    for (int l = 0; l < GROUP; l++) begin
      for (int b = 0; b < BINS; b++) hist[l][b] = 0;
    end
  endfunction

  // Model of one lane
  // It appends the lane's items to the expectations and returns its evictions.
  item_t expect_items  [$];
  desc_t expect_desc   [$];
  int    expect_evicted[$];
  int    expect_merged [$];
  int    expect_start  [$];

  function automatic void note(corner_e corner);
    corner_hits[corner]++;
  endfunction

  function automatic int model_lane(int lane, bit group_last, ref item_t items[$]);
    int    survivors [  SPAN];
    int    sums      [BINS+1];
    int    rates     [  BINS];
    logic  passes    [  BINS];
    int    window;
    int    blind;
    int    ambient;
    int    threshold;
    int    limit;
    int    evicted;
    cand_t list      [     $];
    int    b;

    window  = int'(cfg.window);
    blind   = 1 << cfg.amb_log2;
    limit   = int'(cfg.echo_limit);
    evicted = 0;
    if (window == 1) note(CORNER_WINDOW_1);
    if (window == 8) note(CORNER_WINDOW_8);

    // Survival, clamped at zero
    survivors[0] = shots;
    for (int i = 0; i < BINS + window; i++) begin
      int count;
      count = (i < BINS) ? hist[lane][i] : 0;
      if (count > survivors[i]) note(CORNER_CLAMP);
      survivors[i+1] = (survivors[i] > count) ? survivors[i] - count : 0;
    end
    for (int i = 0; i <= BINS + window; i++) begin
      if (survivors[i] == 0) note(CORNER_LOG_ZERO);
      if (survivors[i] == 1) note(CORNER_LOG_ONE);
      if (survivors[i] == 255) note(CORNER_LOG_FULL);
    end

    // Window sums, rates, ambient and the pass test
    for (int i = 0; i <= BINS; i++) begin
      sums[i] = log_model[survivors[i]] - log_model[survivors[i+window]];
    end
    for (int i = 0; i < BINS; i++) begin
      rates[i] = log_model[survivors[i]] - log_model[survivors[i+1]];
    end
    ambient   = (window * (log_model[survivors[0]] - log_model[survivors[blind]])) >> cfg.amb_log2;
    threshold = int'(cfg.t_min) + ambient;
    for (int i = 0; i < BINS; i++) begin
      passes[i] = (i >= blind) && (sums[i] >= threshold)
                  && (survivors[i] - survivors[i+window] >= int'(cfg.count_min))
                  && (survivors[i] >= int'(cfg.survival_min));
    end

    // Runs and candidates
    b = blind;
    while (b < BINS) begin
      int    first;
      int    last;
      int    best;
      int    peak;
      int    width;
      logic  pileup;
      cand_t cand;
      if (!passes[b]) begin
        b++;
        continue;
      end
      first = b;
      while (b < BINS && passes[b]) b++;
      last = b - 1;
      if (first == blind) note(CORNER_RUN_AT_BLIND_END);
      if (last == BINS - 1) note(CORNER_RUN_AT_LAST_BIN);
      if (last - first + 1 < int'(cfg.min_run)) begin
        note(CORNER_SHORT_RUN);
        continue;
      end
      best   = first;
      peak   = first;
      width  = 0;
      pileup = 1'b0;
      for (int i = first; i <= last; i++) begin
        if (sums[i] > sums[best]) best = i;
        if (rates[i] > rates[peak]) peak = i;
        if (survivors[i] > 0 && rates[i] >= int'(cfg.width_level)) width++;
        if (hist[lane][i] >= int'(cfg.count_min)) begin
          if (rates[i] >= int'(cfg.pileup_level)) begin
            pileup = 1'b1;
            if (survivors[i+1] != 0) note(CORNER_PILEUP_LEVEL);
          end
          if (survivors[i+1] == 0) begin
            pileup = 1'b1;
            if (rates[i] < int'(cfg.pileup_level)) note(CORNER_PILEUP_EXHAUSTED);
          end
        end
      end
      for (int i = best + 1; i <= last; i++) if (sums[i] == sums[best]) note(CORNER_SUM_TIE);
      for (int i = peak + 1; i <= last; i++) if (rates[i] == rates[peak]) note(CORNER_RATE_TIE);
      if (width > 31) begin
        note(CORNER_WIDTH_FULL);
        width = 31;
      end
      if (best == BINS - 1) note(CORNER_PEAK_AT_LAST_BIN);
      cand.pos      = BIN_W'(best);
      cand.peak_bin = BIN_W'(peak);
      cand.y_max    = LOG_W'(sums[best]);
      cand.y_left   = LOG_W'(sums[best-1]);
      cand.y_right  = LOG_W'(sums[best+1]);
      cand.width    = WIDTH_CNT_W'(width);
      cand.pileup   = pileup;

      // Echo list
      if (list.size() < limit) begin
        list.push_back(cand);
        note(CORNER_APPEND);
      end else begin
        int weakest;
        weakest = 0;
        for (int i = 1; i < list.size(); i++) begin
          if (list[i].y_max <= list[weakest].y_max) weakest = i;
        end
        evicted++;
        if (limit == 1) note(CORNER_LIMIT_1);
        if (limit == 4) note(CORNER_LIMIT_4);
        if (cand.y_max > list[weakest].y_max) begin
          note(CORNER_REPLACE);
          for (int i = 0; i < weakest; i++) begin
            if (list[i].y_max == list[weakest].y_max) note(CORNER_WEAKEST_TIE);
          end
          list.delete(weakest);
          list.push_back(cand);
        end else if (cand.y_max == list[weakest].y_max) begin
          note(CORNER_TIE_KEEPS_NEAR);
        end else begin
          note(CORNER_WEAKER_LOST);
        end
      end
    end

    // Items
    if (list.size() == 0) begin
      item_t empty;
      empty            = '0;
      empty.pixel_end  = 1'b1;
      empty.group_last = group_last;
      items.push_back(empty);
      note(CORNER_EMPTY_PIXEL);
    end
    for (int i = 0; i < list.size(); i++) begin
      item_t entry;
      entry.valid      = 1'b1;
      entry.pixel_end  = (i == list.size() - 1);
      entry.group_last = group_last && entry.pixel_end;
      entry.ambient    = LOG_W'(ambient);
      entry.cand       = list[i];
      items.push_back(entry);
    end
    return evicted;
  endfunction

  // Send the group under construction and queue what it must give
  int unsigned group_index = 0;

  task automatic send_group(int unsigned start_delay);
    item_t items   [$];
    int    evicted;
    int    merged;
    desc_t desc;

    desc            = '0;
    desc.discard    = discard;
    desc.cause      = discard ? CAUSE_OVERFLOW : CAUSE_NONE;
    desc.shots      = SHOTS_W'(shots);
    desc.row        = ROW_W'(group_index % 7);
    desc.col_base   = COL_W'((group_index * GROUP) % 1024);
    desc.frame_end  = discard;
    desc.cfg        = cfg;
    desc.stats.hits = STAT_W'(group_index);
    group_index++;

    // A discard group skips the lanes and leaves as a single empty item, with the count of
    // cut frames merged into it
    merged  = discard ? random_range(0, 3) * random_range(0, 20000) : 0;
    evicted = 0;
    if (discard) begin
      item_t empty = '0;
      empty.pixel_end  = 1'b1;
      empty.group_last = 1'b1;
      items.push_back(empty);
    end else begin
      for (int l = 0; l < GROUP; l++) evicted += model_lane(l, l == GROUP - 1, items);
    end
    foreach (items[i]) begin
      expect_items.push_back(items[i]);
      expect_desc.push_back(desc);
      expect_evicted.push_back(evicted);
      expect_merged.push_back(merged);
    end

    do @(negedge clk); while (!scan_ready);
    repeat (start_delay) @(negedge clk);
    if (discard) expect_start.push_back(int'(cycle) + items.size());
    else expect_start.push_back(int'(cycle) + int'(BINS) + int'(cfg.window) + items.size());
    for (int b = 0; b < (discard ? 1 : BINS); b++) begin
      word_valid = 1'b1;
      word_first = (b == 0);
      word_last  = discard || (b == BINS - 1);
      word_desc  = desc;
      word_merged = FRAME_COUNT_W'(merged);
      for (int l = 0; l < GROUP; l++) word[l] = HCOUNT_W'(hist[l][b]);
      @(negedge clk);
      if (scan_ready) fail("scan ready during its stream");
    end
    word_valid = 1'b0;
    word_first = 1'b0;
    word_last  = 1'b0;
    for (int l = 0; l < GROUP; l++) word[l] = HCOUNT_W'(random_word());
  endtask

  // Item sink
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_SLOW
  } ready_mode_e;

  ready_mode_e ready_mode = READY_ALWAYS;

  always @(negedge clk) begin
    unique case (ready_mode)
      READY_ALWAYS: item_ready <= 1'b1;
      READY_RANDOM: item_ready <= (xorshift(sink_state) % 3) != 0;
      default:      item_ready <= (xorshift(sink_state) % 5) == 0;
    endcase
  end

  function automatic string item_text(item_t value);
    return $sformatf(
        "valid %0d end %0d last %0d amb %0d pos %0d peak %0d y %0d/%0d/%0d width %0d pileup %0d",
        value.valid,
        value.pixel_end,
        value.group_last,
        value.ambient,
        value.cand.pos,
        value.cand.peak_bin,
        value.cand.y_left,
        value.cand.y_max,
        value.cand.y_right,
        value.cand.width,
        value.cand.pileup
    );
  endfunction

  always @(posedge clk) begin
    if (rst_n && item_valid && item_ready) begin
      if (expect_items.size() == 0) begin
        fail($sformatf("cycle %0d: unexpected item %s", cycle, item_text(item)));
      end else begin
        automatic item_t want = expect_items.pop_front();
        automatic desc_t want_desc = expect_desc.pop_front();
        automatic int want_evicted = expect_evicted.pop_front();
        automatic int want_merged = expect_merged.pop_front();
        automatic logic same;
        same = (item.valid == want.valid) && (item.pixel_end == want.pixel_end)
               && (item.group_last == want.group_last);
        if (want.valid) same = same && (item == want);
        if (!same) begin
          fail($sformatf(
               "cycle %0d item %0d:\n  expected %s\n  seen     %s",
               cycle,
               items_seen,
               item_text(
                   want
               ),
               item_text(
                   item
               )
               ));
        end
        if (group_desc != want_desc) fail($sformatf("cycle %0d: group descriptor", cycle));
        if (int'(group_merged) != want_merged) begin
          fail($sformatf("cycle %0d: merged frames %0d, expected %0d", cycle, group_merged,
                         want_merged));
        end
        if (int'(group_evicted) != want_evicted) begin
          fail($sformatf(
               "cycle %0d: evictions %0d, expected %0d", cycle, group_evicted, want_evicted));
        end
        items_seen++;
        if (item.group_last) begin
          automatic int overhead = int'(cycle) - expect_start.pop_front();
          groups_done++;
          if (ready_mode == READY_ALWAYS) begin
            if (overhead > int'(OVERHEAD_LIMIT)) begin
              fail($sformatf(
                   "cycle %0d: group took %0d cycles over its bins and items", cycle, overhead));
            end
            if (overhead > int'(worst_overhead)) worst_overhead = overhead;
          end
        end
      end
    end
  end

  // Directed groups
  task automatic directed_groups();
    // Spikes at the blind zone end and the last bin, exhaustion, halving steps of equal rate
    base_group(4, ECHOES);
    hist[0][8] = 40;
    hist[1][BINS-1] = 40;
    hist[2][40] = 255;
    hist[3][30] = 254;
    hist[3][60] = 1;
    hist[4][100] = 55;
    hist[4][140] = 100;
    hist[4][141] = 50;
    hist[4][142] = 25;
    hist[5][50] = 30;
    hist[5][51] = 20;
    hist[5][52] = 10;
    send_group(0);

    // One survivor left, exhaustion below the pile-up level
    base_group(1, ECHOES);
    cfg.count_min = 1;
    cfg.pileup_level = 20000;
    hist[0][30] = 254;
    hist[0][90] = 1;
    hist[1][BINS-1] = 200;
    hist[2][20] = 100;
    hist[2][21] = 100;
    hist[2][22] = 55;
    hist[3][8] = 3;
    hist[3][9] = 100;
    send_group(1);

    // Equal-strength echoes: every spike halves the survivors
    for (int limit = 1; limit <= 4; limit++) begin
      base_group(2, limit);
      shots = 240;
      for (int l = 0; l < GROUP; l++) begin
        int survivors = 240;
        for (int s = 0; s < 4; s++) begin
          hist[l][20+l+30*s] = survivors / 2;
          survivors /= 2;
        end
        hist[l][150] = (l % 3 == 0) ? 10 : 5;
        hist[l][190] = (l % 2 == 0) ? 4 : 1;
      end
      send_group(0);
    end

    // Long flat runs for width saturation at W = 8
    base_group(8, ECHOES);
    cfg.t_min = 0;
    cfg.count_min = 1;
    cfg.width_level = 8;
    cfg.min_run = 15;
    for (int l = 0; l < GROUP; l++) begin
      for (int b = 0; b < 60 + 10 * l && b < BINS; b++) hist[l][b] = (b >= 16) ? 2 : 1;
    end
    send_group(2);

    // Short runs dropped by MIN_RUN
    base_group(3, ECHOES);
    cfg.min_run = 4;
    for (int l = 0; l < GROUP; l++) begin
      hist[l][20+l] = 60;
      hist[l][100]  = 20 + l;
      hist[l][101]  = 20;
      hist[l][102]  = 20;
    end
    send_group(0);

    // Counts over N, which the lanes clamp although the ingress never seals them
    base_group(5, ECHOES);
    shots = 100;
    for (int l = 0; l < GROUP; l++) begin
      hist[l][12+l] = 80;
      hist[l][13+l] = 90 + l;
      hist[l][60]   = 255;
    end
    send_group(1);

    // Discard group, which skips the lanes
    base_group(5, ECHOES);
    discard = 1'b1;
    for (int l = 0; l < GROUP; l++) hist[l][20] = 200;
    send_group(1);

    // Window A at the shortest windows, right after a group whose threshold would reject it
    for (int window = 1; window <= 2; window++) begin
      base_group(window, ECHOES);
      for (int l = 0; l < GROUP; l++) begin
        for (int b = 0; b < 8; b++) hist[l][b] = 20;
      end
      send_group(0);
      base_group(window, ECHOES);
      for (int l = 0; l < GROUP; l++) hist[l][8] = 76 + 2 * l;
      send_group(0);
    end

    // Pile-up by level without exhaustion
    base_group(4, ECHOES);
    cfg.pileup_level = 2000;
    for (int l = 0; l < GROUP; l++) hist[l][30+4*l] = 160;
    send_group(0);
  endtask

  // Random groups
  task automatic random_group();
    int unsigned limit;
    limit = random_range(1, ECHOES);
    base_group(random_range(1, 8), limit);
    cfg.amb_log2     = AMB_LOG2_W'(random_range(3, 6));
    cfg.t_min        = LOG_W'(random_range(0, 4000));
    cfg.count_min    = HCOUNT_W'(random_range(1, 8));
    cfg.survival_min = HCOUNT_W'(random_range(0, 12));
    cfg.min_run      = RUN_W'(random_range(1, 5));
    cfg.width_level  = LOG_W'(random_range(0, 3000));
    cfg.pileup_level = LOG_W'(random_range(500, 20000));
    shots            = random_range(1, 255);
    discard          = (random_range(0, 9) == 0);

    // Now and then a field at the end of its register range
    if (random_range(0, 7) == 0) cfg.t_min = LOG_W'((random_range(0, 1) == 1) ? 0 : 32767);
    if (random_range(0, 7) == 0) cfg.count_min = HCOUNT_W'((random_range(0, 1) == 1) ? 1 : 255);
    if (random_range(0, 7) == 0) cfg.survival_min = HCOUNT_W'((random_range(0, 1) == 1) ? 0 : 255);
    if (random_range(0, 7) == 0) cfg.min_run = RUN_W'(15);
    if (random_range(0, 7) == 0) cfg.width_level = LOG_W'((random_range(0, 1) == 1) ? 0 : 32767);
    if (random_range(0, 7) == 0) cfg.pileup_level = LOG_W'((random_range(0, 1) == 1) ? 0 : 32767);
    for (int l = 0; l < GROUP; l++) begin
      int survivors;
      int pulses;
      int centers[6];
      int strengths[6];
      int spreads[6];
      real ambient;
      ambient = real'(random_range(0, 40)) / 4000.0;
      pulses  = random_range(0, 6);
      for (int p = 0; p < pulses; p++) begin
        centers[p]   = random_range(0, BINS - 1);
        strengths[p] = random_range(1, 60);
        spreads[p]   = random_range(0, 3);
      end
      survivors = shots;
      for (int b = 0; b < BINS; b++) begin
        real share;
        int  count;
        share = ambient;
        for (int p = 0; p < pulses; p++) begin
          int distance;
          distance = (b > centers[p]) ? b - centers[p] : centers[p] - b;
          if (distance <= spreads[p]) begin
            share += real'(strengths[p]) / 100.0 / real'(distance + 1);
          end
        end
        if (share > 1.0) share = 1.0;
        count = int'($floor(real'(survivors) * share + real'(random_word() % 1000) / 1000.0));
        if (discard && random_range(0, 30) == 0) count = random_range(0, 255);
        else if (count > survivors) count = survivors;
        hist[l][b] = count;
        survivors  = (survivors > count) ? survivors - count : 0;
      end
    end
    send_group(random_range(0, 3));
  endtask

  // Corners every build must reach
  function automatic void check_corners();
    string names[CORNER_COUNT] = '{
        "T(0)",
        "T(1)",
        "T(255)",
        "W = 1",
        "W = 8",
        "run at b = A",
        "run open at the last bin",
        "best window at the last bin",
        "run dropped by MIN_RUN",
        "tie of y",
        "tie of lambda",
        "width saturated",
        "pile-up by level",
        "pile-up by exhaustion",
        "append",
        "replace the weakest",
        "equal strength keeps the nearer",
        "weaker candidate lost",
        "weakest among equals is the farthest",
        "eviction at ECHO_LIMIT 1",
        "eviction at ECHO_LIMIT 4",
        "counts over N",
        "pixel without echoes"
    };
    for (int c = 0; c < CORNER_COUNT; c++) begin
      if (c == CORNER_LIMIT_4 && ECHOES < 4) continue;
      if (c == CORNER_WEAKEST_TIE && ECHOES < 2) continue;
      $display("corner %6d  %s", corner_hits[c], names[c]);
      if (corner_hits[c] == 0) fail($sformatf("corner not reached: %s", names[c]));
    end
  endfunction

  initial begin
    random_state = 32'h9e37_79b9 ^ SEED;
    sink_state   = 32'h85eb_ca6b ^ SEED;
    void'(random_word());
    build_log_model();
    for (int n = 0; n < 256; n++) begin
      if (int'(bsu_hist_log_pkg::LOG_TABLE[n]) != log_model[n]) begin
        fail($sformatf(
             "log table at %0d: %0d, expected %0d", n, bsu_hist_log_pkg::LOG_TABLE[n], log_model[n]
             ));
      end
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    ready_mode = READY_ALWAYS;
    directed_groups();
    for (int g = 0; g < RANDOM_GROUPS / 2; g++) random_group();
    wait (expect_items.size() == 0);
    @(negedge clk);
    ready_mode = READY_RANDOM;
    directed_groups();
    for (int g = 0; g < RANDOM_GROUPS / 2; g++) random_group();
    wait (expect_items.size() == 0);
    @(negedge clk);
    ready_mode = READY_SLOW;
    for (int g = 0; g < 4; g++) random_group();
    wait (expect_items.size() == 0);
    repeat (20) @(negedge clk);
    if (!scan_ready) fail("scan not ready after the last group");
    if (item_valid) fail("item left over after the last group");

    check_corners();
    $display("%0d groups, %0d items, scan overhead up to %0d cycles", groups_done, items_seen,
             worst_overhead);
    if (failures == 0 && items_seen > 0) begin
      $display("TEST PASSED (%0d items)", items_seen);
    end else begin
      $display("TEST FAILED (%0d failures)", failures);
    end
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "timeout");
  end

endmodule
