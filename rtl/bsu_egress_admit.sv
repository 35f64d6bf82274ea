// Egress admission: staging, room check and per-frame admission counts
//
// Records wait in a small staging FIFO until their pixel end arrives. At the
// pixel end we weigh the whole pixel against its head's room and update the
// page accounting in that same cycle, so the next pixel of any head already sees
// the new counts. The verdict is queued, and the write side then pops the
// pixel's records against it, drops what it says and marks the last record kept.

`include "bsu_assert.svh"

module bsu_egress_admit
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned ECHOES    = 3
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
  localparam int unsigned POOL = pool_pages(NUM_HEADS);
  localparam int unsigned SLOT_W = $clog2(PAGE_RECORDS + 1);
  localparam int unsigned LIMIT_W = PAGE_CNT_W + 1;

  // A tail slot of PAGE_RECORDS means the head has no page with a free slot.
  localparam logic [SLOT_W-1:0] PAGE_FULL = SLOT_W'(PAGE_RECORDS);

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
  logic [ECHO_CNT_W-1:0] pixel_ghosts_q;
  logic [ECHO_CNT_W-1:0] records;
  logic [ECHO_CNT_W-1:0] ghosts;
  logic [ECHO_CNT_W-1:0] clean;

  assign records = pixel_records_q + ECHO_CNT_W'(item_i.rec_valid);
  assign ghosts  = pixel_ghosts_q + ECHO_CNT_W'(item_i.rec_valid && item_i.rec.ghost);
  assign clean   = records - ghosts;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_records_q <= '0;
      pixel_ghosts_q  <= '0;
    end else if (item_i.pixel_end) begin
      pixel_records_q <= '0;
      pixel_ghosts_q  <= '0;
    end else if (item_i.rec_valid) begin
      pixel_records_q <= records;
      pixel_ghosts_q  <= ghosts;
    end
  end

  // Room of every head
  logic [ NUM_HEADS-1:0][    SLOT_W-1:0] tail_slot_q;
  logic [ NUM_HEADS-1:0][PAGE_CNT_W-1:0] pages_q;
  logic [ NUM_HEADS-1:0][   LIMIT_W-1:0] limit_q;
  logic [PAGE_CNT_W-1:0]                 pool_used_q;
  logic [ NUM_HEADS-1:0][    SLOT_W-1:0] tail_free;
  logic [ NUM_HEADS-1:0]                 may_grow;
  logic [ NUM_HEADS-1:0]                 fits_tail;
  logic [ NUM_HEADS-1:0]                 fits_clean;
  logic                                  pool_free;

  assign pool_free = (pool_used_q < PAGE_CNT_W'(POOL));

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_room
    assign tail_free[h] = PAGE_FULL - tail_slot_q[h];
    assign may_grow[h]   = (pages_q[h] < PAGE_CNT_W'(RESERVE_PAGES)) ||
                           ((LIMIT_W'(pages_q[h]) < limit_q[h]) && pool_free);
    assign fits_tail[h] = (SLOT_W'(records) <= tail_free[h]);
    assign fits_clean[h] = (SLOT_W'(clean) <= tail_free[h]);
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
    assign at_reserve[h]   = (pages_q[h] >= PAGE_CNT_W'(RESERVE_PAGES));
    assign over_reserve[h] = (pages_q[h] > PAGE_CNT_W'(RESERVE_PAGES));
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
        limit_q[h]     <= LIMIT_W'(RESERVE_PAGES);
      end else begin
        limit_q[h] <= LIMIT_W'(RESERVE_PAGES) + LIMIT_W'(pool_share_i[h]);
        if (decide && is_item_head[h]) begin
          tail_slot_q[h] <= take[h] ? filled - PAGE_FULL : filled;
        end
        if (take[h] != give[h]) begin
          pages_q[h] <= take[h] ? pages_q[h] + 1'b1 : pages_q[h] - 1'b1;
        end
      end
    end
  end

  // Frame counts and drop reports
  logic [NUM_HEADS-1:0][STAT_W-1:0] admitted_q;
  logic [NUM_HEADS-1:0][STAT_W-1:0] drop_ghost_q;
  logic [NUM_HEADS-1:0][STAT_W-1:0] drop_pixel_q;
  logic [NUM_HEADS-1:0]             is_eof_head;
  logic [   STAT_W-1:0]             add_admitted;
  logic [   STAT_W-1:0]             add_drop_ghost;
  logic [   STAT_W-1:0]             add_drop_pixel;

  assign add_admitted   = decide ? STAT_W'(kept) : '0;
  assign add_drop_ghost = (decide && verdict == VERDICT_CLEAN) ? STAT_W'(ghosts) : '0;
  assign add_drop_pixel = (decide && verdict == VERDICT_NONE) ? STAT_W'(records) : '0;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_counts
    assign is_eof_head[h] = eof_valid_i && (eof_i.head == HEAD_W'(h));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        admitted_q[h]     <= '0;
        drop_ghost_q[h]   <= '0;
        drop_pixel_q[h]   <= '0;
        drop_valid_o[h]   <= 1'b0;
        drop_records_o[h] <= '0;
      end else begin
        if (is_eof_head[h]) begin
          admitted_q[h]   <= '0;
          drop_ghost_q[h] <= '0;
          drop_pixel_q[h] <= '0;
        end else if (decide && is_item_head[h]) begin
          admitted_q[h]   <= admitted_q[h] + add_admitted;
          drop_ghost_q[h] <= drop_ghost_q[h] + add_drop_ghost;
          drop_pixel_q[h] <= drop_pixel_q[h] + add_drop_pixel;
        end
        drop_valid_o[h]   <= decide && is_item_head[h] && (dropped != '0);
        drop_records_o[h] <= (decide && is_item_head[h]) ? dropped : '0;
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
        pub_eof.stats.admitted   = admitted_q[h];
        pub_eof.stats.drop_ghost = drop_ghost_q[h];
        pub_eof.stats.drop_pixel = drop_pixel_q[h];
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
  verdict_t                     verdict_entry;
  verdict_t                     verdict_front;
  record_t                      stage_front;
  logic                         stage_full;
  logic                         stage_empty;
  logic     [STAGE_LEVEL_W-1:0] stage_level;
  logic                         verdict_full;
  logic                         verdict_empty;
  logic     [STAGE_LEVEL_W-1:0] verdict_level;
  logic                         stage_pop;
  logic                         verdict_pop;

  assign verdict_entry = '{
          head: item_i.head,
          records: records,
          kept: kept,
          keep_ghosts: (verdict == VERDICT_ALL)
      };

  bsu_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (item_i.rec_valid),
      .data_i (item_i.rec),
      .full_o (stage_full),
      .pop_i  (stage_pop),
      .data_o (stage_front),
      .empty_o(stage_empty),
      .count_o(stage_level)
  );

  bsu_fifo #(
      .WIDTH($bits(verdict_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_verdicts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (decide),
      .data_i (verdict_entry),
      .full_o (verdict_full),
      .pop_i  (verdict_pop),
      .data_o (verdict_front),
      .empty_o(verdict_empty),
      .count_o(verdict_level)
  );

  // Write side
  logic [ECHO_CNT_W-1:0] popped_q;
  logic [ECHO_CNT_W-1:0] written_q;
  logic                  keep;
  logic                  last;
  logic                  pixel_done;

  assign keep = verdict_front.keep_ghosts || ((verdict_front.kept != '0) && !stage_front.ghost);
  assign last = keep && (written_q + 1'b1 == verdict_front.kept);
  assign pixel_done = (popped_q + 1'b1 == verdict_front.records);
  assign stage_pop = !verdict_empty;
  assign verdict_pop = !verdict_empty && pixel_done;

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
    write_valid_o    = !verdict_empty && keep;
    write_head_o     = verdict_front.head;
    write_rec_o      = stage_front;
    write_rec_o.last = last;
  end

  // Checks
  `BSU_ASSERT(a_stage_room, item_i.rec_valid |-> !stage_full, clk_i, rst_ni)
  `BSU_ASSERT(a_verdict_room, decide |-> !verdict_full, clk_i, rst_ni)
  `BSU_ASSERT(a_verdict_has_records, !verdict_empty |-> !stage_empty, clk_i, rst_ni)
  `BSU_ASSERT(a_verdict_level, verdict_level <= stage_level, clk_i, rst_ni)
  `BSU_ASSERT(a_item_head_built,
              (item_i.rec_valid || item_i.pixel_end) |-> (32'(item_i.head) < NUM_HEADS), clk_i,
              rst_ni)
  `BSU_ASSERT(a_item_head_field, item_i.rec_valid |-> (item_i.rec.head == item_i.head), clk_i,
              rst_ni)
  `BSU_ASSERT(a_pixel_count, item_i.pixel_end |-> (item_i.pixel_count == records), clk_i, rst_ni)
  `BSU_ASSERT(a_pixel_size, records <= ECHO_CNT_W'(ECHOES), clk_i, rst_ni)
  `BSU_ASSERT(a_write_head, !verdict_empty |-> (stage_front.head == verdict_front.head), clk_i,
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
        pool_sum = pool_sum + pages_q[h] - PAGE_CNT_W'(RESERVE_PAGES);
      end
    end
  end

  `BSU_ASSERT(a_pool_count, pool_used_q == pool_sum, clk_i, rst_ni)
  `BSU_ASSERT(a_page_total, page_sum <= (PAGE_CNT_W + HEAD_W)'(EGRESS_PAGES), clk_i, rst_ni)
`endif

endmodule
