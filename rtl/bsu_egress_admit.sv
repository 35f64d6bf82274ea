// Egress admission: staging, room check, page accounting and per-frame counts
//
// Records wait in a small staging queue until their pixel end arrives. At the
// pixel end we weigh the whole pixel against its head's room and update the
// page accounting in that same cycle, so the next pixel of any head already
// sees the new counts. The frame counts take the verdict one cycle later, and a
// token arriving in that cycle publishes them with the pending pixel added. The
// write side pops the pixel's records against the queued verdict, drops what it
// says and marks the last record kept.

`include "bsu_assert.svh"

module bsu_egress_admit
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS    = 2,
    parameter int unsigned ECHOES       = 3,
    parameter int unsigned BUFFER_PAGES = EGRESS_PAGES,
    parameter int unsigned PAGE_SIZE    = PAGE_RECORDS,
    parameter int unsigned RESERVE      = RESERVE_PAGES
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  score_item_t                                 item_i,
    input  logic                                        eof_valid_i,
    input  eof_t                                        eof_i,
    input  logic        [NUM_HEADS-1:0][PAGE_CNT_W-1:0] pool_share_i,
    input  logic                                        free_valid_i,
    input  logic        [   HEAD_W-1:0]                 free_head_i,
    output logic                                        write_valid_o,
    output logic        [   HEAD_W-1:0]                 write_head_o,
    output record_t                                     write_rec_o,
    output logic                                        pub_valid_o,
    output eof_t                                        pub_eof_o,
    output logic        [NUM_HEADS-1:0]                 drop_valid_o,
    output logic        [NUM_HEADS-1:0][ECHO_CNT_W-1:0] drop_records_o
);

  localparam int unsigned STAGE_DEPTH = 2 * ECHOES;
  localparam int unsigned STAGE_LEVEL_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned POOL = BUFFER_PAGES - RESERVE * NUM_HEADS;
  localparam int unsigned SLOT_W = $clog2(PAGE_SIZE + 1);
  localparam int unsigned ROOM_W = (SLOT_W > ECHO_CNT_W) ? SLOT_W : ECHO_CNT_W;
  localparam int unsigned LIMIT_W = PAGE_CNT_W + 1;

  // A tail slot of PAGE_SIZE means the head has no page with a free slot.
  localparam logic [SLOT_W-1:0] PAGE_FULL = SLOT_W'(PAGE_SIZE);

  typedef enum logic [1:0] {
    VERDICT_ALL,
    VERDICT_CLEAN,
    VERDICT_NONE
  } verdict_e;

  typedef struct packed {
    logic [HEAD_W-1:0]     head;
    logic [ECHO_CNT_W-1:0] records;
    logic [ECHO_CNT_W-1:0] kept;
    logic                  keep_ghosts;
  } verdict_t;

  // Pixel in progress
  logic [ECHO_CNT_W-1:0] pixel_records_q;
  logic [ECHO_CNT_W-1:0] pixel_clean_q;
  logic [ECHO_CNT_W-1:0] records;
  logic [ECHO_CNT_W-1:0] clean;

  assign records = pixel_records_q + ECHO_CNT_W'(item_i.rec_valid);
  assign clean   = pixel_clean_q + ECHO_CNT_W'(item_i.rec_valid && !item_i.rec.ghost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_records_q <= '0;
      pixel_clean_q   <= '0;
    end else if (item_i.pixel_end) begin
      pixel_records_q <= '0;
      pixel_clean_q   <= '0;
    end else if (item_i.rec_valid) begin
      pixel_records_q <= records;
      pixel_clean_q   <= clean;
    end
  end

  // Room of every head
  logic [ NUM_HEADS-1:0][    SLOT_W-1:0] tail_slot_q;
  logic [ NUM_HEADS-1:0][PAGE_CNT_W-1:0] pages_q;
  logic [ NUM_HEADS-1:0][   LIMIT_W-1:0] limit_q;
  logic [PAGE_CNT_W-1:0]                 pool_used_q;
  logic [ NUM_HEADS-1:0][    ROOM_W-1:0] tail_free;
  logic [ NUM_HEADS-1:0]                 may_grow;
  logic [ NUM_HEADS-1:0]                 fits_tail;
  logic [ NUM_HEADS-1:0]                 fits_clean;
  logic                                  pool_free;

  assign pool_free = (pool_used_q < PAGE_CNT_W'(POOL));

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_room
    assign tail_free[h] = ROOM_W'(PAGE_FULL - tail_slot_q[h]);
    assign may_grow[h]   = (pages_q[h] < PAGE_CNT_W'(RESERVE)) ||
                           ((LIMIT_W'(pages_q[h]) < limit_q[h]) && pool_free);
    assign fits_tail[h] = (ROOM_W'(records) <= tail_free[h]);
    assign fits_clean[h] = (ROOM_W'(clean) <= tail_free[h]);
  end

  // Verdict at the pixel end
  logic     [ NUM_HEADS-1:0] is_item_head;
  logic                      decide;
  verdict_e                  verdict;
  logic     [ECHO_CNT_W-1:0] kept;
  logic     [ECHO_CNT_W-1:0] dropped;
  logic     [ NUM_HEADS-1:0] take;
  logic     [ NUM_HEADS-1:0] give;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_item_head
    assign is_item_head[h] = (item_i.head == HEAD_W'(h));
    assign give[h]         = free_valid_i && (free_head_i == HEAD_W'(h));
  end

  assign decide = item_i.pixel_end && (records != '0);

  always_comb begin
    if ((is_item_head & (may_grow | fits_tail)) != '0) begin
      verdict = VERDICT_ALL;
    end else if ((is_item_head & fits_clean) != '0) begin
      verdict = VERDICT_CLEAN;
    end else begin
      verdict = VERDICT_NONE;
    end
  end

  always_comb begin
    unique case (verdict)
      VERDICT_ALL:   kept = records;
      VERDICT_CLEAN: kept = clean;
      default:       kept = '0;
    endcase
  end

  assign dropped = records - kept;
  assign take    = decide ? (is_item_head & ~fits_tail & may_grow) : '0;

  // Page accounting
  logic                 pool_take;
  logic                 pool_give;
  logic [NUM_HEADS-1:0] at_reserve;
  logic [NUM_HEADS-1:0] over_reserve;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_reserve
    assign at_reserve[h]   = (pages_q[h] >= PAGE_CNT_W'(RESERVE));
    assign over_reserve[h] = (pages_q[h] > PAGE_CNT_W'(RESERVE));
  end

  // A head that takes and returns a page in one cycle keeps its count, so the
  // pool sees neither event.
  assign pool_take = ((take & ~give & at_reserve) != '0);
  assign pool_give = ((give & ~take & over_reserve) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_used_q <= '0;
    end else if (pool_take != pool_give) begin
      pool_used_q <= pool_take ? pool_used_q + 1'b1 : pool_used_q - 1'b1;
    end
  end

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_pages
    logic [SLOT_W-1:0] filled;

    assign filled = tail_slot_q[h] + SLOT_W'(kept);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_slot_q[h] <= PAGE_FULL;
        pages_q[h]     <= '0;
        limit_q[h]     <= LIMIT_W'(RESERVE);
      end else begin
        limit_q[h] <= LIMIT_W'(RESERVE) + LIMIT_W'(pool_share_i[h]);
        if (decide && is_item_head[h]) begin
          tail_slot_q[h] <= take[h] ? filled - PAGE_FULL : filled;
        end
        if (take[h] != give[h]) begin
          pages_q[h] <= take[h] ? pages_q[h] + 1'b1 : pages_q[h] - 1'b1;
        end
      end
    end
  end

  // Drop reports, and the verdict kept for the frame counts
  logic                  tally_whole_q;
  logic [ECHO_CNT_W-1:0] tally_kept_q;
  logic [ NUM_HEADS-1:0] tally_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_q        <= '0;
      tally_kept_q   <= '0;
      tally_whole_q  <= 1'b0;
      drop_valid_o   <= '0;
      drop_records_o <= '0;
    end else begin
      tally_q <= decide ? is_item_head : '0;
      if (decide) begin
        tally_kept_q  <= kept;
        tally_whole_q <= (verdict == VERDICT_NONE);
      end
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        drop_valid_o[h]   <= decide && is_item_head[h] && (dropped != '0);
        drop_records_o[h] <= (decide && is_item_head[h]) ? dropped : '0;
      end
    end
  end

  // Frame counts, one cycle behind the verdict
  logic [NUM_HEADS-1:0][STAT_W-1:0] admitted_q;
  logic [NUM_HEADS-1:0][STAT_W-1:0] drop_ghost_q;
  logic [NUM_HEADS-1:0][STAT_W-1:0] drop_pixel_q;
  logic [NUM_HEADS-1:0][STAT_W-1:0] admitted;
  logic [NUM_HEADS-1:0][STAT_W-1:0] drop_ghost;
  logic [NUM_HEADS-1:0][STAT_W-1:0] drop_pixel;
  logic [NUM_HEADS-1:0]             is_eof_head;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_counts
    assign is_eof_head[h] = eof_valid_i && (eof_i.head == HEAD_W'(h));
    assign admitted[h]    = admitted_q[h] + (tally_q[h] ? STAT_W'(tally_kept_q) : '0);
    assign drop_ghost[h]  = drop_ghost_q[h] + (tally_whole_q ? '0 : STAT_W'(drop_records_o[h]));
    assign drop_pixel[h]  = drop_pixel_q[h] + (tally_whole_q ? STAT_W'(drop_records_o[h]) : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        admitted_q[h]   <= '0;
        drop_ghost_q[h] <= '0;
        drop_pixel_q[h] <= '0;
      end else if (is_eof_head[h]) begin
        admitted_q[h]   <= '0;
        drop_ghost_q[h] <= '0;
        drop_pixel_q[h] <= '0;
      end else begin
        admitted_q[h]   <= admitted[h];
        drop_ghost_q[h] <= drop_ghost[h];
        drop_pixel_q[h] <= drop_pixel[h];
      end
    end
  end

  // Publication
  eof_t pub_eof;

  always_comb begin
    pub_eof = eof_i;
    pub_eof.stats.admitted = '0;
    pub_eof.stats.drop_ghost = '0;
    pub_eof.stats.drop_pixel = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (is_eof_head[h]) begin
        pub_eof.stats.admitted   = admitted[h];
        pub_eof.stats.drop_ghost = drop_ghost[h];
        pub_eof.stats.drop_pixel = drop_pixel[h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pub_valid_o <= 1'b0;
      pub_eof_o   <= '0;
    end else begin
      pub_valid_o <= eof_valid_i;
      if (eof_valid_i) begin
        pub_eof_o <= pub_eof;
      end
    end
  end

  // Staging and verdict queues
  // Both shift towards entry 0, so the front is a register and no index ever
  // names an entry beyond the depth.
  record_t  [  STAGE_DEPTH-1:0] stage_q;
  verdict_t [  STAGE_DEPTH-1:0] verdict_q;
  logic     [STAGE_LEVEL_W-1:0] stage_count_q;
  logic     [STAGE_LEVEL_W-1:0] verdict_count_q;
  logic     [STAGE_LEVEL_W-1:0] stage_tail;
  logic     [STAGE_LEVEL_W-1:0] verdict_tail;
  verdict_t                     verdict_entry;
  verdict_t                     verdict_front;
  record_t                      stage_front;
  logic                         verdict_valid;
  logic                         stage_pop;
  logic                         verdict_pop;

  assign verdict_entry = '{
          head: item_i.head,
          records: records,
          kept: kept,
          keep_ghosts: (verdict == VERDICT_ALL)
      };

  assign stage_tail = stage_count_q - STAGE_LEVEL_W'(stage_pop);
  assign verdict_tail = verdict_count_q - STAGE_LEVEL_W'(verdict_pop);
  assign stage_front = stage_q[0];
  assign verdict_front = verdict_q[0];
  assign verdict_valid = (verdict_count_q != '0);

  for (genvar i = 0; i < STAGE_DEPTH; i++) begin : g_queue
    record_t  stage_behind;
    verdict_t verdict_behind;
    logic     stage_load;
    logic     verdict_load;

    if (i + 1 < STAGE_DEPTH) begin : g_shift
      assign stage_behind   = stage_q[i+1];
      assign verdict_behind = verdict_q[i+1];
    end else begin : g_end
      assign stage_behind   = stage_q[i];
      assign verdict_behind = verdict_q[i];
    end

    assign stage_load   = item_i.rec_valid && (stage_tail == STAGE_LEVEL_W'(i));
    assign verdict_load = decide && (verdict_tail == STAGE_LEVEL_W'(i));

    always_ff @(posedge clk_i) begin
      if (stage_load || stage_pop) begin
        stage_q[i] <= stage_load ? item_i.rec : stage_behind;
      end
      if (verdict_load || verdict_pop) begin
        verdict_q[i] <= verdict_load ? verdict_entry : verdict_behind;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_count_q   <= '0;
      verdict_count_q <= '0;
    end else begin
      stage_count_q   <= stage_tail + STAGE_LEVEL_W'(item_i.rec_valid);
      verdict_count_q <= verdict_tail + STAGE_LEVEL_W'(decide);
    end
  end

  // Write side
  logic [ECHO_CNT_W-1:0] popped_q;
  logic [ECHO_CNT_W-1:0] written_q;
  logic                  keep;
  logic                  last;
  logic                  pixel_done;

  assign keep = verdict_front.keep_ghosts || ((verdict_front.kept != '0) && !stage_front.ghost);
  assign last = keep && (written_q + 1'b1 == verdict_front.kept);
  assign pixel_done = (popped_q + 1'b1 == verdict_front.records);
  assign stage_pop = verdict_valid;
  assign verdict_pop = verdict_valid && pixel_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q  <= '0;
      written_q <= '0;
    end else if (stage_pop) begin
      popped_q  <= pixel_done ? '0 : popped_q + 1'b1;
      written_q <= pixel_done ? '0 : written_q + ECHO_CNT_W'(keep);
    end
  end

  always_comb begin
    write_valid_o    = verdict_valid && keep;
    write_head_o     = verdict_front.head;
    write_rec_o      = stage_front;
    write_rec_o.last = last;
  end

  // Checks
  logic stage_full;
  logic verdict_full;

  assign stage_full   = (stage_count_q == STAGE_LEVEL_W'(STAGE_DEPTH));
  assign verdict_full = (verdict_count_q == STAGE_LEVEL_W'(STAGE_DEPTH));

  `BSU_ASSERT(a_stage_room, item_i.rec_valid |-> !stage_full, clk_i, rst_ni)
  `BSU_ASSERT(a_verdict_room, decide |-> !verdict_full, clk_i, rst_ni)
  `BSU_ASSERT(a_stage_level, stage_count_q <= STAGE_LEVEL_W'(STAGE_DEPTH), clk_i, rst_ni)
  `BSU_ASSERT(a_verdict_level, verdict_count_q <= stage_count_q, clk_i, rst_ni)
  `BSU_ASSERT(a_item_head_built,
              (item_i.rec_valid || item_i.pixel_end) |-> (32'(item_i.head) < NUM_HEADS), clk_i,
              rst_ni)
  `BSU_ASSERT(a_item_head_field, item_i.rec_valid |-> (item_i.rec.head == item_i.head), clk_i,
              rst_ni)
  `BSU_ASSERT(a_pixel_count, item_i.pixel_end |-> (item_i.pixel_count == records), clk_i, rst_ni)
  `BSU_ASSERT(a_pixel_size, records <= ECHO_CNT_W'(ECHOES), clk_i, rst_ni)
  `BSU_ASSERT(a_write_head, verdict_valid |-> (stage_front.head == verdict_front.head), clk_i,
              rst_ni)
  `BSU_ASSERT(a_eof_head_built, eof_valid_i |-> (32'(eof_i.head) < NUM_HEADS), clk_i, rst_ni)
  `BSU_ASSERT(
      a_eof_after_items,
      eof_valid_i |-> !((item_i.rec_valid || item_i.pixel_end) && item_i.head == eof_i.head),
      clk_i, rst_ni)
  `BSU_ASSERT(a_pool_bound, pool_used_q <= PAGE_CNT_W'(POOL), clk_i, rst_ni)

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head_checks
    `BSU_ASSERT(a_tail_slot_range, tail_slot_q[h] <= PAGE_FULL, clk_i, rst_ni)
    `BSU_ASSERT(a_no_page_no_tail, (pages_q[h] == '0) |-> (tail_slot_q[h] == PAGE_FULL), clk_i,
                rst_ni)
    `BSU_ASSERT(a_free_owned, give[h] |-> (pages_q[h] != '0), clk_i, rst_ni)
    `BSU_ASSERT(a_grow_allowed, take[h] |-> may_grow[h], clk_i, rst_ni)

    `BSU_COVER(cov_drop_ghost, decide && is_item_head[h] && verdict == VERDICT_CLEAN, clk_i, rst_ni)
    `BSU_COVER(cov_drop_pixel, decide && is_item_head[h] && verdict == VERDICT_NONE, clk_i, rst_ni)
  end

`ifndef BSU_ASSERTIONS_OFF
  // Items of one pixel come from one head
  logic              pixel_open_q;
  logic [HEAD_W-1:0] pixel_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_open_q <= 1'b0;
      pixel_head_q <= '0;
    end else if (item_i.pixel_end) begin
      pixel_open_q <= 1'b0;
    end else if (item_i.rec_valid) begin
      pixel_open_q <= 1'b1;
      pixel_head_q <= item_i.head;
    end
  end

  `BSU_ASSERT(
      a_pixel_one_head,
      (pixel_open_q && (item_i.rec_valid || item_i.pixel_end)) |-> (item_i.head == pixel_head_q),
      clk_i, rst_ni)

  // Pool and page totals
  logic [PAGE_CNT_W-1:0] pool_sum;
  logic [PAGE_CNT_W+HEAD_W-1:0] page_sum;

  always_comb begin
    pool_sum = '0;
    page_sum = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      page_sum = page_sum + (PAGE_CNT_W + HEAD_W)'(pages_q[h]);
      if (over_reserve[h]) begin
        pool_sum = pool_sum + pages_q[h] - PAGE_CNT_W'(RESERVE);
      end
    end
  end

  `BSU_ASSERT(a_pool_count, pool_used_q == pool_sum, clk_i, rst_ni)
  `BSU_ASSERT(a_page_total, page_sum <= (PAGE_CNT_W + HEAD_W)'(BUFFER_PAGES), clk_i, rst_ni)

  // Balance per head: records in equal records written, plus records reported
  // dropped, plus the open pixel and the kept records of queued verdicts
  int unsigned in_count_q     [NUM_HEADS];
  int unsigned written_count_q[NUM_HEADS];
  int unsigned dropped_count_q[NUM_HEADS];
  int unsigned held           [NUM_HEADS];

  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      held[h] = (pixel_open_q && pixel_head_q == HEAD_W'(h)) ? 32'(pixel_records_q) : 0;
      for (int unsigned i = 0; i < STAGE_DEPTH; i++) begin
        if (i < 32'(verdict_count_q) && verdict_q[i].head == HEAD_W'(h)) begin
          held[h] += 32'(verdict_q[i].kept);
        end
      end
      if (verdict_valid && verdict_front.head == HEAD_W'(h)) held[h] -= 32'(written_q);
      // A drop report names records that left the verdict stage a cycle ago.
      if (drop_valid_o[h]) held[h] += 32'(drop_records_o[h]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        in_count_q[h]      <= 0;
        written_count_q[h] <= 0;
        dropped_count_q[h] <= 0;
      end
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        in_count_q[h] <= in_count_q[h] + 32'(item_i.rec_valid && is_item_head[h]);
        written_count_q[h] <= written_count_q[h] + 32'(write_valid_o && write_head_o == HEAD_W'(h));
        dropped_count_q[h] <= dropped_count_q[h] + (drop_valid_o[h] ? 32'(drop_records_o[h]) : 0);
      end
    end
  end

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_balance
    `BSU_ASSERT(a_admission_balance,
                in_count_q[h] == written_count_q[h] + dropped_count_q[h] + held[h], clk_i, rst_ni)
  end

  // Write order and last marking: the kept records of every decided pixel, in
  // the order the pixels were decided, with last on the final one
  record_t pixel_records  [        $];
  record_t expected       [NUM_HEADS] [$];
  record_t write_expected;
  logic    write_known;

  always_comb begin
    write_known    = 1'b0;
    write_expected = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (write_head_o == HEAD_W'(h) && expected[h].size() != 0) begin
        write_known    = 1'b1;
        write_expected = expected[h][0];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_records.delete();
      for (int unsigned h = 0; h < NUM_HEADS; h++) expected[h].delete();
    end else begin
      if (write_valid_o) begin
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          if (write_head_o == HEAD_W'(h) && expected[h].size() != 0) begin
            void'(expected[h].pop_front());
          end
        end
      end
      if (item_i.rec_valid) pixel_records.push_back(item_i.rec);
      if (item_i.pixel_end) begin
        int unsigned kept_count;
        record_t     rec;
        kept_count = 0;
        foreach (pixel_records[i]) begin
          rec = pixel_records[i];
          if (decide && (verdict == VERDICT_ALL || (verdict == VERDICT_CLEAN && !rec.ghost))) begin
            kept_count++;
            rec.last = (kept_count == 32'(kept));
            for (int unsigned h = 0; h < NUM_HEADS; h++) begin
              if (is_item_head[h]) expected[h].push_back(rec);
            end
          end
        end
        pixel_records.delete();
      end
    end
  end

  `BSU_ASSERT(a_write_order, write_valid_o |-> (write_known && write_rec_o == write_expected),
              clk_i, rst_ni)
`endif

endmodule
