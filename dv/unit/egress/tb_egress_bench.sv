// One egress build under random pixels and ready patterns, checked against a model of admission

// Head and echo indices are plain ints that select small arrays, and the
// checks read only some record fields, so unused upper bits are expected here.
/* verilator lint_off UNUSEDSIGNAL */

module tb_egress_bench
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS    = 2,
    parameter int unsigned ECHOES       = 3,
    parameter int unsigned BUFFER_PAGES = EGRESS_PAGES,
    parameter int unsigned PAGE_SIZE    = PAGE_RECORDS,
    parameter int unsigned RESERVE      = RESERVE_PAGES,
    // A head keeps its weighted share only while it can hold a whole quantum
    // of records, which a small buffer cannot.
    parameter bit          CHECK_SHARES = 1'b1,
    parameter int unsigned SEED         = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned failures
);

  localparam int unsigned POOL = BUFFER_PAGES - RESERVE * NUM_HEADS;


  // An acceptance at edge x frees its page for the room of pixel ends at edge
  // x + FREE_DELAY and later.
  localparam int unsigned FREE_DELAY = 2;

  // With nothing queued and the output ready, the last of n records of a pixel
  // is accepted n + CUT_THROUGH edges after its pixel end.
  localparam int unsigned CUT_THROUGH = 2;

  localparam int unsigned DRAIN_LIMIT = 20000;

  typedef struct {
    logic [63:0] data;
    int unsigned end_cycle;
    int unsigned size;
    bit          idle;
  } expect_t;

  typedef struct {
    int unsigned cycle;
    int unsigned head;
  } departure_t;

  typedef struct {
    int unsigned due;
    int unsigned head;
    int unsigned count;
  } drop_t;

  typedef struct {
    int unsigned due;
    eof_t        eof;
  } pub_t;

  // Device under test
  logic                                        rst_n;
  score_item_t                                 item;
  logic                                        eof_valid;
  eof_t                                        eof;
  logic        [NUM_HEADS-1:0][  WEIGHT_W-1:0] weight;
  logic        [NUM_HEADS-1:0][PAGE_CNT_W-1:0] share;
  logic                                        tvalid;
  logic                                        tready;
  logic        [         63:0]                 tdata;
  logic                                        tlast;
  logic                                        pub_valid;
  eof_t                                        pub_eof;
  logic        [NUM_HEADS-1:0]                 drop_valid;
  logic        [NUM_HEADS-1:0][ECHO_CNT_W-1:0] drop_records;

  bsu_egress #(
      .NUM_HEADS   (NUM_HEADS),
      .ECHOES      (ECHOES),
      .BUFFER_PAGES(BUFFER_PAGES),
      .PAGE_SIZE   (PAGE_SIZE),
      .RESERVE     (RESERVE)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .item_i         (item),
      .eof_valid_i    (eof_valid),
      .eof_i          (eof),
      .egress_weight_i(weight),
      .pool_share_i   (share),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .pub_valid_o    (pub_valid),
      .pub_eof_o      (pub_eof),
      .drop_valid_o   (drop_valid),
      .drop_records_o (drop_records)
  );

  // Phase settings
  int unsigned        ready_pct;
  int unsigned        start_permille  [NUM_HEADS];
  bit                 full_pixels     [NUM_HEADS];
  int unsigned        ghost_pct;
  int unsigned        remove_pct;
  int unsigned        gap_pct;
  bit                 input_on;
  bit                 protect         [NUM_HEADS];
  bit                 measure_shares;
  string              phase_name;

  // Reference model
  expect_t            expect_q        [NUM_HEADS] [$];
  int unsigned        written         [NUM_HEADS];
  int unsigned        departed        [NUM_HEADS];
  departure_t         departures      [        $];
  drop_t              drops_due       [        $];
  pub_t               pubs_due        [        $];
  int unsigned        acc_admitted    [NUM_HEADS];
  int unsigned        acc_drop_ghost  [NUM_HEADS];
  int unsigned        acc_drop_pixel  [NUM_HEADS];

  // Stimulus state
  int unsigned        cycle;
  int unsigned        row             [NUM_HEADS];
  int unsigned        col             [NUM_HEADS];
  int unsigned        pixels_left     [NUM_HEADS];
  bit                 parity          [NUM_HEADS];
  bit                 token_wait      [NUM_HEADS];
  int unsigned        token_after     [NUM_HEADS];
  score_item_t        pixel_items     [        $];
  record_t            pixel_recs      [        $];
  int unsigned        last_drop_cycle;

  // Output tracking
  bit                 open_pixel;
  int unsigned        open_head;
  int unsigned        run_head;
  int unsigned        run_length;
  int unsigned        run_start;
  int unsigned        run_weight;
  bit                 held;
  logic        [63:0] held_data;

  // Results
  int unsigned        sent            [NUM_HEADS];
  int unsigned        dropped         [NUM_HEADS];
  int unsigned        verdicts_all;
  int unsigned        verdicts_clean;
  int unsigned        verdicts_none;
  int unsigned        pubs_seen;
  int unsigned        idle_pixels;
  int unsigned        pool_full_seen;
  int unsigned        pool_blocked;
  int unsigned        latency_max;
  int unsigned        share_fires     [NUM_HEADS];

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("[%0dh %0de] cycle %0d %s: %s", NUM_HEADS, ECHOES, cycle, phase_name, what);
    end
  endfunction

  function automatic int unsigned pages_of(int unsigned h);
    return (written[h] + PAGE_SIZE - 1) / PAGE_SIZE - departed[h] / PAGE_SIZE;
  endfunction

  // Admission of one pixel as the specification states it
  function automatic void model_admit(int unsigned h);
    int unsigned pool_used;
    int unsigned pages;
    int unsigned tail_free;
    int unsigned records;
    int unsigned ghosts;
    int unsigned kept;
    bit          may_grow;
    bit          keep_ghosts;
    bit          idle;
    record_t     keep_list   [$];

    records = pixel_recs.size();
    if (records == 0) return;

    pool_used = 0;
    for (int unsigned g = 0; g < NUM_HEADS; g++) begin
      if (pages_of(g) > RESERVE) pool_used += pages_of(g) - RESERVE;
    end
    if (pool_used == POOL) pool_full_seen++;
    pages = pages_of(h);
    if (pool_used == POOL && pages >= RESERVE && pages < RESERVE + int'(share[h])) begin
      pool_blocked++;
    end
    tail_free = (written[h] % PAGE_SIZE == 0) ? 0 : PAGE_SIZE - written[h] % PAGE_SIZE;
    may_grow  = (pages < RESERVE) ||
                ((pages < RESERVE + int'(share[h])) && (pool_used < POOL));
    ghosts = 0;
    foreach (pixel_recs[i]) ghosts += int'(pixel_recs[i].ghost);

    if (protect[h] && pages >= RESERVE) begin
      fail($sformatf("scenario error: protected head %0d reached its reserve", h));
    end

    if (may_grow || records <= tail_free) begin
      keep_ghosts = 1'b1;
      verdicts_all++;
    end else if (records - ghosts <= tail_free) begin
      keep_ghosts = 1'b0;
      acc_drop_ghost[h] += ghosts;
      verdicts_clean++;
    end else begin
      acc_drop_pixel[h] += records;
      verdicts_none++;
      pixel_recs.delete();
    end

    foreach (pixel_recs[i]) begin
      if (keep_ghosts || !pixel_recs[i].ghost) keep_list.push_back(pixel_recs[i]);
    end
    kept = keep_list.size();

    idle = (ready_pct == 100) && (cycle > last_drop_cycle + ECHOES + 2);
    for (int unsigned g = 0; g < NUM_HEADS; g++) begin
      if (expect_q[g].size() != 0) idle = 1'b0;
    end

    foreach (keep_list[i]) begin
      expect_t entry;
      keep_list[i].last = (i == kept - 1);
      entry.data        = keep_list[i];
      entry.end_cycle   = cycle;
      entry.size        = kept;
      entry.idle        = idle;
      expect_q[h].push_back(entry);
    end
    written[h] += kept;
    acc_admitted[h] += kept;

    if (kept != records) begin
      drop_t drop;
      drop.due        = cycle + 1;
      drop.head       = h;
      drop.count      = records - kept;
      last_drop_cycle = cycle;
      drops_due.push_back(drop);
    end
  endfunction

  function automatic void model_token(eof_t token);
    pub_t        pub;
    int unsigned h;
    h                        = int'(token.head);
    pub.due                  = cycle + 1;
    pub.eof                  = token;
    pub.eof.stats.admitted   = STAT_W'(acc_admitted[h]);
    pub.eof.stats.drop_ghost = STAT_W'(acc_drop_ghost[h]);
    pub.eof.stats.drop_pixel = STAT_W'(acc_drop_pixel[h]);
    acc_admitted[h]          = 0;
    acc_drop_ghost[h]        = 0;
    acc_drop_pixel[h]        = 0;
    pubs_due.push_back(pub);
  endfunction

  function automatic void model_reset();
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      expect_q[h].delete();
      written[h]        = 0;
      departed[h]       = 0;
      acc_admitted[h]   = 0;
      acc_drop_ghost[h] = 0;
      acc_drop_pixel[h] = 0;
    end
    departures.delete();
    drops_due.delete();
    pubs_due.delete();
  endfunction

  // Stimulus
  function automatic void start_frame(int unsigned h);
    row[h]         = 0;
    col[h]         = $urandom % 3;
    pixels_left[h] = 20 + $urandom % 200;
    parity[h]      = !parity[h];
    token_wait[h]  = 1'b0;
  endfunction

  function automatic void build_pixel(int unsigned h);
    int unsigned issued;
    int unsigned count;
    int unsigned need;

    issued = full_pixels[h] ? ECHOES : 1 + $urandom % ECHOES;
    need   = issued;
    count  = 0;
    for (int unsigned e = 0; e < ECHOES; e++) begin
      if (need != 0 && ($urandom % (ECHOES - e)) < need) begin
        score_item_t next;
        record_t     rec;
        need--;
        rec            = {$urandom, $urandom};
        rec.ghost      = ($urandom % 100) < ghost_pct;
        rec.head       = HEAD_W'(h);
        rec.row        = ROW_W'(row[h]);
        rec.col        = COL_W'(col[h]);
        rec.echo_index = ECHO_IDX_W'(e);
        next           = '0;
        next.head      = HEAD_W'(h);
        next.rec       = rec;
        next.rec_valid = full_pixels[h] || (($urandom % 100) >= remove_pct);
        if (next.rec_valid) begin
          count++;
          pixel_recs.push_back(rec);
        end
        next.pixel_end   = (need == 0);
        next.pixel_count = ECHO_CNT_W'(count);
        pixel_items.push_back(next);
      end
    end

    col[h] += 1 + $urandom % 2;
    if (col[h] >= 40) begin
      row[h]++;
      col[h] = $urandom % 2;
    end
    pixels_left[h]--;
  endfunction

  function automatic bit ready_now();
    return ($urandom % 100) < ready_pct;
  endfunction

  function automatic eof_t random_token();
    logic [$bits(eof_t)-1:0] bits;
    for (int unsigned i = 0; i < $bits(eof_t); i += 16) begin
      bits = (bits << 16) | $bits(eof_t)'($urandom % 65536);
    end
    return bits;
  endfunction

  // Outputs after the previous edge
  function automatic void check_reports();
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      bit expected;
      expected = drops_due.size() != 0 && drops_due[0].due == cycle && drops_due[0].head == h;
      if (drop_valid[h] != expected) begin
        fail($sformatf("drop_valid[%0d] is %0b, expected %0b", h, drop_valid[h], expected));
      end else if (expected) begin
        if (drop_records[h] != ECHO_CNT_W'(drops_due[0].count)) begin
          fail($sformatf(
               "head %0d dropped %0d records, expected %0d", h, drop_records[h], drops_due[0].count
               ));
        end
        if (protect[h]) fail($sformatf("protected head %0d lost records", h));
        dropped[h] += int'(drop_records[h]);
        void'(drops_due.pop_front());
      end
    end

    if (pub_valid) begin
      if (pubs_due.size() == 0 || pubs_due[0].due != cycle) begin
        fail("unexpected publication");
      end else begin
        if (pub_eof != pubs_due[0].eof) begin
          fail($sformatf(
               "head %0d publication: admitted %0d ghost %0d pixel %0d, expected %0d %0d %0d",
               pub_eof.head,
               pub_eof.stats.admitted,
               pub_eof.stats.drop_ghost,
               pub_eof.stats.drop_pixel,
               pubs_due[0].eof.stats.admitted,
               pubs_due[0].eof.stats.drop_ghost,
               pubs_due[0].eof.stats.drop_pixel
               ));
        end
        pubs_seen++;
        void'(pubs_due.pop_front());
      end
    end else if (pubs_due.size() != 0 && pubs_due[0].due == cycle) begin
      fail("publication missing");
      void'(pubs_due.pop_front());
    end
  endfunction

  function automatic void check_output(bit ready);
    record_t     rec;
    int unsigned h;
    bit          backlogged;

    if (held && !(tvalid && tdata == held_data)) fail("output changed while stalled");
    held      = tvalid && !ready;
    held_data = tdata;
    if (!(tvalid && ready)) return;

    rec = tdata;
    h   = int'(rec.head);
    if (tlast != rec.last) fail("tlast differs from the last bit");
    if (h >= NUM_HEADS) begin
      fail($sformatf("record of head %0d", h));
      return;
    end
    if (open_pixel && h != open_head)
      fail($sformatf("head %0d inside a pixel of head %0d", h, open_head));
    open_pixel = !rec.last;
    open_head  = h;
    check_round(h);

    backlogged = 1'b1;
    for (int unsigned g = 0; g < NUM_HEADS; g++) begin
      if (expect_q[g].size() < 16) backlogged = 1'b0;
    end
    if (measure_shares && backlogged) share_fires[h]++;

    if (expect_q[h].size() == 0) begin
      fail($sformatf("unexpected record of head %0d: %016h", h, tdata));
      return;
    end
    if (tdata != expect_q[h][0].data) begin
      fail($sformatf("head %0d record %016h, expected %016h", h, tdata, expect_q[h][0].data));
    end
    if (rec.last) begin
      int unsigned latency;
      latency = cycle - expect_q[h][0].end_cycle;
      if (expect_q[h][0].idle && ready_pct == 100) begin
        idle_pixels++;
        if (latency > latency_max) latency_max = latency;
        if (latency > expect_q[h][0].size + CUT_THROUGH) begin
          fail($sformatf(
               "pixel of %0d records took %0d cycles through an empty egress",
               expect_q[h][0].size,
               latency
               ));
        end
      end
    end
    void'(expect_q[h].pop_front());
    sent[h]++;

    departures.push_back('{cycle: cycle, head: h});
  endfunction

  // One visit of the round gives a head at most its quantum plus one pixel.
  // Longer runs are legal only when no other head had a pixel in the buffer,
  // so the check counts a run only while another head's record, admitted well
  // before the run began, is still waiting.
  function automatic void check_round(int unsigned h);
    int unsigned limit;
    if (h != run_head || run_length == 0) begin
      run_head   = h;
      run_length = 0;
      run_start  = cycle;
      run_weight = int'(weight[h]);
    end
    run_length++;
    limit = DRR_QUANTUM_UNIT * ((int'(weight[h]) > run_weight) ? int'(weight[h]) : run_weight) +
            ECHOES - 1;
    if (run_length <= limit) return;
    for (int unsigned g = 0; g < NUM_HEADS; g++) begin
      if (g != h && expect_q[g].size() != 0 &&
          expect_q[g][0].end_cycle + 2 * ECHOES + 4 <= run_start) begin
        fail($sformatf(
             "head %0d sent %0d records in one turn while head %0d waited", h, run_length, g));
        run_length = 0;
        return;
      end
    end
  endfunction

  function automatic void apply_departures();
    while (departures.size() != 0 && departures[0].cycle + FREE_DELAY <= cycle) begin
      departed[departures[0].head]++;
      void'(departures.pop_front());
    end
  endfunction

  function automatic void drive_inputs();
    item      = '0;
    eof_valid = 1'b0;
    eof       = '0;

    // Items: a pixel's items follow each other, with an occasional gap
    if (pixel_items.size() == 0 && input_on) begin
      int unsigned chosen;
      int unsigned offset;
      bit          found;
      found  = 1'b0;
      offset = $urandom % NUM_HEADS;
      for (int unsigned i = 0; i < NUM_HEADS; i++) begin
        int unsigned h;
        h = (offset + i) % NUM_HEADS;
        if (!found && !token_wait[h] && ($urandom % 1000) < start_permille[h]) begin
          found  = 1'b1;
          chosen = h;
        end
      end
      if (found) build_pixel(chosen);
    end

    if (pixel_items.size() != 0 && ($urandom % 100) >= gap_pct) begin
      item = pixel_items.pop_front();
      if (item.pixel_end) begin
        int unsigned h;
        h = int'(item.head);
        model_admit(h);
        pixel_recs.delete();
        if (pixels_left[h] == 0) begin
          token_wait[h]  = 1'b1;
          token_after[h] = cycle + 1;
        end
      end
    end

    // Tokens: after the head's last item, next to any other head's item
    if (($urandom % 100) < 60) begin
      int unsigned offset;
      offset = $urandom % NUM_HEADS;
      for (int unsigned i = 0; i < NUM_HEADS; i++) begin
        int unsigned h;
        h = (offset + i) % NUM_HEADS;
        if (!eof_valid && token_wait[h] && token_after[h] <= cycle) begin
          eof_valid  = 1'b1;
          eof        = random_token();
          eof.head   = HEAD_W'(h);
          eof.parity = parity[h];
          eof.cause  = cause_e'($urandom % 8);
          model_token(eof);
          start_frame(h);
        end
      end
    end
  endfunction

  // One clock cycle, run between edges
  task automatic step();
    bit ready;
    @(negedge clk);
    cycle++;
    check_reports();
    ready  = ready_now();
    tready = ready;
    check_output(ready);
    apply_departures();
    drive_inputs();
  endtask

  task automatic run_phase(int unsigned cycles);
    for (int unsigned i = 0; i < cycles; i++) step();
  endtask

  task automatic reset_in_traffic();
    @(negedge clk);
    cycle++;
    rst_n     = 1'b0;
    item      = '0;
    eof_valid = 1'b0;
    model_reset();
    pixel_items.delete();
    pixel_recs.delete();
    open_pixel = 1'b0;
    held       = 1'b0;
    run_length = 0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) start_frame(h);
    repeat (4) begin
      @(negedge clk);
      cycle++;
      if (tvalid || pub_valid || drop_valid != '0) fail("outputs active in reset");
    end
    rst_n = 1'b1;
  endtask

  // Stop new pixels and empty the buffer, so the next phase starts from nothing queued
  task automatic settle();
    bit          busy;
    int unsigned waited;
    input_on  = 1'b0;
    ready_pct = 100;
    waited    = 0;
    do begin
      step();
      waited++;
      busy = pixel_items.size() != 0;
      for (int unsigned h = 0; h < NUM_HEADS; h++) busy = busy || expect_q[h].size() != 0;
    end while (busy && waited < DRAIN_LIMIT);
    if (busy) fail("egress did not empty");
    input_on = 1'b1;
  endtask

  function automatic void set_traffic(int unsigned permille, bit full);
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      start_permille[h] = permille;
      full_pixels[h]    = full;
      protect[h]        = 1'b0;
    end
  endfunction

  initial begin
    int unsigned drain;
    bit          busy;
    int unsigned seed_offset;

    if (!$value$plusargs("egress_seed=%d", seed_offset)) seed_offset = 0;
    void'($urandom(SEED + seed_offset));
    done            = 1'b0;
    failures        = 0;
    cycle           = 0;
    rst_n           = 1'b0;
    item            = '0;
    eof_valid       = 1'b0;
    eof             = '0;
    tready          = 1'b0;
    ready_pct       = 100;
    ghost_pct       = 30;
    remove_pct      = 10;
    gap_pct         = 5;
    input_on        = 1'b1;
    measure_shares  = 1'b0;
    last_drop_cycle = 0;
    open_pixel      = 1'b0;
    held            = 1'b0;
    run_length      = 0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      weight[h] = WEIGHT_W'(1);
      parity[h] = 1'b0;
      start_frame(h);
    end
    // Uneven pool shares, one head without any
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      share[h] = (h == NUM_HEADS - 1 && NUM_HEADS > 1) ? '0 : PAGE_CNT_W'(POOL / NUM_HEADS + 8 * h);
    end
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    phase_name = "ready always";
    ready_pct = 100;
    set_traffic(150, 1'b0);
    run_phase(6000);

    phase_name = "ready half";
    ready_pct  = 50;
    set_traffic(400, 1'b0);
    run_phase(12000);

    // Head 0 floods a rare output while the others stay well inside their reserve
    phase_name = "isolation at 5 %";
    settle();
    ready_pct = 5;
    set_traffic(3, 1'b0);
    start_permille[0] = 400;
    full_pixels[0]    = 1'b1;
    for (int unsigned h = 1; h < NUM_HEADS; h++) protect[h] = 1'b1;
    run_phase(30000);
    for (int unsigned h = 1; h < NUM_HEADS; h++) protect[h] = 1'b0;

    // The shares now add up to more than the pool, so a stall fills every page
    // and leaves heads below their share with no pool page to take
    phase_name = "long stall";
    settle();
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      share[h] = PAGE_CNT_W'((h == 0) ? POOL : POOL / 2);
    end
    ready_pct = 0;
    set_traffic(300, 1'b0);
    run_phase(8000);
    ready_pct = 100;
    run_phase(3000);
    ready_pct = 0;
    run_phase(6000);

    phase_name = "reset in traffic";
    reset_in_traffic();
    ready_pct = 50;
    run_phase(4000);

    // Every head backlogged, so the output splits by weight
    phase_name = "weighted shares";
    ready_pct  = 25;
    set_traffic(950, 1'b0);
    for (int unsigned h = 0; h < NUM_HEADS; h++) weight[h] = WEIGHT_W'(1 + 2 * h);
    measure_shares = 1'b1;
    run_phase(40000);
    measure_shares = 1'b0;

    // Close every frame and let the buffer empty
    phase_name     = "drain";
    input_on       = 1'b0;
    ready_pct      = 100;
    drain          = 0;
    while (pixel_items.size() != 0) step();
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (!token_wait[h]) begin
        token_wait[h]  = 1'b1;
        token_after[h] = cycle + 1;
      end
    end
    do begin
      step();
      drain++;
      busy = drops_due.size() != 0 || pubs_due.size() != 0;
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        busy = busy || expect_q[h].size() != 0 || token_wait[h];
      end
    end while (busy && drain < DRAIN_LIMIT);
    if (busy) fail("egress did not drain");
    run_phase(20);

    // Coverage of the admission outcomes and the share check
    if (verdicts_clean == 0) fail("no pixel lost only its ghosts");
    if (verdicts_none == 0) fail("no pixel was dropped whole");
    if (idle_pixels == 0) fail("no pixel crossed an empty egress");
    if (pool_full_seen == 0) fail("the pool never filled");
    if (pool_blocked == 0) fail("no head was held back by an empty pool");
    if (NUM_HEADS > 1 && CHECK_SHARES) begin
      int unsigned total;
      int unsigned weights;
      total   = 0;
      weights = 0;
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        total += share_fires[h];
        weights += int'(weight[h]);
      end
      if (total < 1000) begin
        fail($sformatf("only %0d records sent while every head was backlogged", total));
      end else begin
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          real got;
          real want;
          got  = real'(share_fires[h]) / real'(total);
          want = real'(weight[h]) / real'(weights);
          $display("[%0dh %0de] head %0d weight %0d: %.3f of the backlogged output, %.3f by weight",
                   NUM_HEADS, ECHOES, h, weight[h], got, want);
          if (got < 0.85 * want || got > 1.15 * want) fail($sformatf("head %0d share off", h));
        end
      end
    end

    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      $display("[%0dh %0de] head %0d: %0d records sent, %0d dropped", NUM_HEADS, ECHOES, h,
               sent[h], dropped[h]);
    end
    $display(
        "[%0dh %0de] verdicts all %0d, ghosts dropped %0d, pixel dropped %0d; %0d publications",
        NUM_HEADS, ECHOES, verdicts_all, verdicts_clean, verdicts_none, pubs_seen);
    $display("[%0dh %0de] %0d pixels through an empty egress, slowest %0d cycles", NUM_HEADS,
             ECHOES, idle_pixels, latency_max);
    done = 1'b1;
  end

endmodule
