// Egress record buffer: pages, free list, SRAM writes and prefetch reads
//
// Admitted records are placed in per-head chains of pages, with record slot
// bit 0 picking one of two SRAM macros so that a write and a read can share a
// cycle. When a head has nothing waiting in the SRAM we skip the macros and
// hand its record straight to its prefetch FIFO, which is the cut-through path.
// Otherwise a reader refills the prefetch FIFOs one record per cycle, follows a
// page link in the cycle after it read a page's last slot, and the output
// returns pages as they empty.

`include "bsu_assert.svh"

module bsu_egress_pages
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS      = 2,
    parameter int unsigned BUFFER_PAGES   = EGRESS_PAGES,
    parameter int unsigned PAGE_SIZE      = PAGE_RECORDS,
    parameter int unsigned PREFETCH_DEPTH = 4,
    parameter int unsigned PREFETCH_W     = $clog2(PREFETCH_DEPTH + 1),
    parameter int unsigned PAGE_W         = $clog2(BUFFER_PAGES),
    parameter int unsigned QUEUED_W       = $clog2(BUFFER_PAGES * PAGE_SIZE + 3)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    write_valid_i,
    input  logic    [   HEAD_W-1:0]                 write_head_i,
    input  record_t                                 write_rec_i,
    input  logic    [NUM_HEADS-1:0][PREFETCH_W-1:0] prefetch_count_i,
    input  logic    [   HEAD_W-1:0]                 active_head_i,
    input  logic                                    free_valid_i,
    input  logic    [   PAGE_W-1:0]                 free_page_i,
    output logic    [NUM_HEADS-1:0]                 fill_valid_o,
    output record_t [NUM_HEADS-1:0]                 fill_rec_o,
    output logic    [NUM_HEADS-1:0][    PAGE_W-1:0] fill_page_o,
    output logic    [NUM_HEADS-1:0]                 fill_page_end_o,
    output logic    [NUM_HEADS-1:0][  QUEUED_W-1:0] queued_o,
    output logic    [NUM_HEADS-1:0]                 waiting_o
);

  localparam int unsigned RECORDS = BUFFER_PAGES * PAGE_SIZE;
  localparam int unsigned SLOT_W = $clog2(PAGE_SIZE + 1);
  localparam int unsigned INDEX_W = $clog2(PAGE_SIZE);
  localparam int unsigned RECORD_CNT_W = $clog2(RECORDS + 1);
  localparam int unsigned FREE_CNT_W = $clog2(BUFFER_PAGES + 1);
  localparam int unsigned MACRO_WORDS = RECORDS / 2;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned INFLIGHT_W = 2;

  // A slot of PAGE_SIZE means the pointer has run off the end of its page.
  localparam logic [SLOT_W-1:0] PAGE_FULL = SLOT_W'(PAGE_SIZE);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(PAGE_SIZE - 1);

  // Word of a record in its macro: the page and the slot without bit 0
  function automatic logic [MACRO_ADDR_W-1:0] macro_addr(input logic [PAGE_W-1:0] page,
                                                         input logic [INDEX_W-1:0] index);
    return MACRO_ADDR_W'({page, index} >> 1);
  endfunction

  // Page links and free list
  logic [    PAGE_W-1:0]                   link_q               [BUFFER_PAGES];
  logic [    PAGE_W-1:0]                   free_first_q;
  logic [    PAGE_W-1:0]                   free_last_q;
  logic [FREE_CNT_W-1:0]                   free_count_q;

  // Per-head pointers
  logic [ NUM_HEADS-1:0][      PAGE_W-1:0] write_page_q;
  logic [ NUM_HEADS-1:0][      SLOT_W-1:0] write_slot_q;
  logic [ NUM_HEADS-1:0][      PAGE_W-1:0] read_page_q;
  logic [ NUM_HEADS-1:0][      SLOT_W-1:0] read_slot_q;
  logic [ NUM_HEADS-1:0][RECORD_CNT_W-1:0] unread_q;
  logic [ NUM_HEADS-1:0]                   unread_any_q;
  logic [ NUM_HEADS-1:0][  INFLIGHT_W-1:0] inflight_q;

  // Writer
  logic [ NUM_HEADS-1:0]                   is_writer;
  logic [    PAGE_W-1:0]                   writer_page;
  logic [    SLOT_W-1:0]                   writer_slot;
  logic                                    writer_unread_zero;
  logic                                    writer_inflight_zero;
  logic                                    writer_prefetch_room;
  logic                                    need_page;
  logic [    PAGE_W-1:0]                   place_page;
  logic [    SLOT_W-1:0]                   place_slot;
  logic [    SLOT_W-1:0]                   after_slot;
  logic                                    direct;
  logic                                    mem_write;
  logic                                    write_macro;
  logic                                    take_page;
  logic                                    chain_page;

  always_comb begin
    writer_page          = '0;
    writer_slot          = '0;
    writer_unread_zero   = 1'b0;
    writer_inflight_zero = 1'b0;
    writer_prefetch_room = 1'b0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      is_writer[h] = write_valid_i && (write_head_i == HEAD_W'(h));
      if (write_head_i == HEAD_W'(h)) begin
        writer_page          = write_page_q[h];
        writer_slot          = write_slot_q[h];
        writer_unread_zero   = !unread_any_q[h];
        writer_inflight_zero = (inflight_q[h] == '0);
        writer_prefetch_room = (prefetch_count_i[h] < PREFETCH_W'(PREFETCH_DEPTH));
      end
    end
  end

  assign need_page   = (writer_slot == PAGE_FULL);
  assign place_page  = need_page ? free_first_q : writer_page;
  assign place_slot  = need_page ? '0 : writer_slot;
  assign after_slot  = place_slot + 1'b1;
  assign direct      = writer_unread_zero && writer_inflight_zero && writer_prefetch_room;
  assign mem_write   = write_valid_i && !direct;
  assign write_macro = place_slot[0];
  assign take_page   = write_valid_i && need_page;

  // With nothing unread, the reader already stands past the old tail page, and
  // we point it at the new page directly. The old page may be back on the free
  // list by then, so its link must not be touched.
  assign chain_page  = take_page && !writer_unread_zero;

  // Reader
  logic [NUM_HEADS-1:0] can_read;
  logic [NUM_HEADS-1:0] starving;
  logic                 starving_found;
  logic [   HEAD_W-1:0] starving_head;
  logic                 rest_found;
  logic [   HEAD_W-1:0] rest_head;
  logic                 active_ready;
  logic [   HEAD_W-1:0] read_turn_q;
  logic                 grant_valid;
  logic [   HEAD_W-1:0] grant_head;
  logic [NUM_HEADS-1:0] is_grant;
  logic [   PAGE_W-1:0] grant_page;
  logic [   SLOT_W-1:0] grant_slot;
  logic                 grant_last_unread;
  logic                 grant_follows;
  logic [   PAGE_W-1:0] next_page;
  logic [   SLOT_W-1:0] next_slot;
  logic                 cross_page;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_can_read
    logic [PREFETCH_W:0] promised;

    assign promised = (PREFETCH_W + 1)'(prefetch_count_i[h]) + (PREFETCH_W + 1)'(inflight_q[h]);
    assign can_read[h] = unread_any_q[h] && (promised < (PREFETCH_W + 1)'(PREFETCH_DEPTH)) &&
                         !(mem_write && (write_macro == read_slot_q[h][0]));
    assign starving[h] = can_read[h] && (prefetch_count_i[h] == '0) && (inflight_q[h] == '0);
  end

  // A head with an empty prefetch FIFO goes first, so that every head with
  // records keeps its next pixel in view of the arbiter. The head being served
  // comes next, and the others take turns.
  always_comb begin
    starving_found = 1'b0;
    starving_head  = '0;
    rest_found     = 1'b0;
    rest_head      = '0;
    active_ready   = 1'b0;
    // Heads after the last grant first, then from head 0 up to it
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if ((pass == 0) == (HEAD_W'(h) > read_turn_q)) begin
          if (!starving_found && starving[h]) begin
            starving_found = 1'b1;
            starving_head  = HEAD_W'(h);
          end
          if (!rest_found && can_read[h]) begin
            rest_found = 1'b1;
            rest_head  = HEAD_W'(h);
          end
        end
      end
    end
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (active_head_i == HEAD_W'(h)) active_ready = can_read[h];
    end
  end

  assign grant_valid = rest_found;
  assign grant_head  = starving_found ? starving_head : (active_ready ? active_head_i : rest_head);

  // Read pipeline: request, macro output, prefetch push
  logic                                         request_valid_q;
  logic    [   HEAD_W-1:0]                      request_head_q;
  logic    [   PAGE_W-1:0]                      request_page_q;
  logic                                         request_macro_q;
  logic                                         request_page_end_q;
  logic                                         request_follow_q;
  logic                                         data_valid_q;
  logic    [   HEAD_W-1:0]                      data_head_q;
  record_t                                      data_rec_q;
  logic    [   PAGE_W-1:0]                      data_page_q;
  logic                                         data_page_end_q;
  logic    [          1:0][$bits(record_t)-1:0] macro_rdata;
  logic    [NUM_HEADS-1:0]                      is_data;
  logic    [NUM_HEADS-1:0]                      follows;
  logic    [   PAGE_W-1:0]                      link_page;

  // A read of a page's last slot with more records behind leaves its head on
  // that page, and the link is looked up from the request register in the
  // next cycle. This keeps the link table out of the grant path. The link was
  // written with the next record, so it is there by then.
  assign link_page = link_q[request_page_q];

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_follows
    assign follows[h] = request_follow_q && (request_head_q == HEAD_W'(h));
  end

  always_comb begin
    grant_page        = '0;
    grant_slot        = '0;
    grant_last_unread = 1'b0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      is_grant[h] = grant_valid && (grant_head == HEAD_W'(h));
      if (grant_head == HEAD_W'(h)) begin
        grant_page        = read_page_q[h];
        grant_slot        = read_slot_q[h];
        grant_last_unread = (unread_q[h] == RECORD_CNT_W'(1));
      end
    end
    grant_follows = request_follow_q && (grant_head == request_head_q);
    if (grant_follows) grant_page = link_page;
  end

  assign cross_page = (grant_slot == LAST_SLOT) && !grant_last_unread;

  // A head that reads its last record while the writer starts its next page
  // in this very cycle takes the writer's place, because the link is written
  // at the same edge.
  always_comb begin
    if (grant_slot != LAST_SLOT) begin
      next_page = grant_page;
      next_slot = grant_slot + 1'b1;
    end else if (!grant_last_unread) begin
      next_page = grant_page;
      next_slot = '0;
    end else if (mem_write && write_head_i == grant_head) begin
      next_page = place_page;
      next_slot = place_slot;
    end else begin
      next_page = grant_page;
      next_slot = PAGE_FULL;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= '0;
    end else if (grant_valid) begin
      read_turn_q <= grant_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q    <= 1'b0;
      request_head_q     <= '0;
      request_page_q     <= '0;
      request_macro_q    <= 1'b0;
      request_page_end_q <= 1'b0;
      request_follow_q   <= 1'b0;
      data_valid_q       <= 1'b0;
      data_head_q        <= '0;
      data_page_q        <= '0;
      data_page_end_q    <= 1'b0;
    end else begin
      request_valid_q  <= grant_valid;
      request_follow_q <= grant_valid && cross_page;
      if (grant_valid) begin
        request_head_q     <= grant_head;
        request_page_q     <= grant_page;
        request_macro_q    <= grant_slot[0];
        request_page_end_q <= (grant_slot == LAST_SLOT);
      end
      data_valid_q <= request_valid_q;
      if (request_valid_q) begin
        data_head_q     <= request_head_q;
        data_page_q     <= request_page_q;
        data_page_end_q <= request_page_end_q;
      end
    end
  end

  // Read data is registered straight out of the macro.
  always_ff @(posedge clk_i) begin
    if (request_valid_q) begin
      data_rec_q <= macro_rdata[request_macro_q];
    end
  end

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_fill
    assign is_data[h] = data_valid_q && (data_head_q == HEAD_W'(h));

    always_comb begin
      if (is_writer[h] && direct) begin
        fill_valid_o[h]    = 1'b1;
        fill_rec_o[h]      = write_rec_i;
        fill_page_o[h]     = place_page;
        fill_page_end_o[h] = (place_slot == LAST_SLOT);
      end else begin
        fill_valid_o[h]    = is_data[h];
        fill_rec_o[h]      = data_rec_q;
        fill_page_o[h]     = data_page_q;
        fill_page_end_o[h] = data_page_end_q;
      end
    end
  end

  // Macros
  for (genvar m = 0; m < 2; m++) begin : g_macro
    logic                    write_here;
    logic                    read_here;
    logic [MACRO_ADDR_W-1:0] addr;

    assign write_here = mem_write && (write_macro == 1'(m));
    assign read_here = grant_valid && (grant_slot[0] == 1'(m));
    assign addr = write_here ? macro_addr(
        place_page, place_slot[INDEX_W-1:0]
    ) : macro_addr(
        grant_page, grant_slot[INDEX_W-1:0]
    );

    bsu_sram_1p #(
        .WORDS(MACRO_WORDS),
        .WIDTH($bits(record_t))
    ) u_sram (
        .clk_i  (clk_i),
        .req_i  (write_here || read_here),
        .we_i   (write_here),
        .addr_i (addr),
        .wdata_i(write_rec_i),
        .wmask_i('1),
        .rdata_o(macro_rdata[m])
    );
  end

  // Per-head pointers and counts
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    logic                    writer_moves_reader;
    logic                    unread_up;
    logic                    unread_down;
    logic [RECORD_CNT_W-1:0] unread_more;
    logic [RECORD_CNT_W-1:0] unread_less;

    // The writer moves the read pointer of a head with nothing unread. The
    // reader never serves such a head, so the two never meet.
    assign writer_moves_reader = is_writer[h] && writer_unread_zero;
    assign unread_up           = is_writer[h] && mem_write && !is_grant[h];
    assign unread_down         = is_grant[h] && !(is_writer[h] && mem_write);

    // Both neighbours come from the count alone, so the late grant only
    // selects and never enters a carry chain.
    assign unread_more         = unread_q[h] + 1'b1;
    assign unread_less         = unread_q[h] - 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_page_q[h] <= '0;
        write_slot_q[h] <= PAGE_FULL;
        read_page_q[h]  <= '0;
        read_slot_q[h]  <= PAGE_FULL;
        unread_q[h]     <= '0;
        unread_any_q[h] <= 1'b0;
        inflight_q[h]   <= '0;
      end else begin
        if (is_writer[h]) begin
          write_page_q[h] <= place_page;
          write_slot_q[h] <= after_slot;
        end

        if (writer_moves_reader) begin
          read_page_q[h] <= place_page;
          read_slot_q[h] <= direct ? after_slot : place_slot;
        end else if (is_grant[h]) begin
          read_page_q[h] <= next_page;
          read_slot_q[h] <= next_slot;
        end else if (follows[h]) begin
          read_page_q[h] <= link_page;
        end

        if (unread_up) begin
          unread_q[h]     <= unread_more;
          unread_any_q[h] <= 1'b1;
        end else if (unread_down) begin
          unread_q[h]     <= unread_less;
          unread_any_q[h] <= (unread_q[h] != RECORD_CNT_W'(1));
        end

        if (is_grant[h] && !is_data[h]) begin
          inflight_q[h] <= inflight_q[h] + 1'b1;
        end else if (is_data[h] && !is_grant[h]) begin
          inflight_q[h] <= inflight_q[h] - 1'b1;
        end
      end
    end

    assign queued_o[h]  = QUEUED_W'(unread_q[h]) + QUEUED_W'(inflight_q[h]);
    assign waiting_o[h] = unread_any_q[h] || (inflight_q[h] != '0);
  end

  // Free list
  logic [FREE_CNT_W-1:0] free_left;

  assign free_left = free_count_q - FREE_CNT_W'(take_page);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_first_q <= '0;
      free_last_q  <= PAGE_W'(BUFFER_PAGES - 1);
      free_count_q <= FREE_CNT_W'(BUFFER_PAGES);
    end else begin
      if (free_left == '0) begin
        if (free_valid_i) free_first_q <= free_page_i;
      end else if (take_page) begin
        free_first_q <= link_q[free_first_q];
      end
      if (free_valid_i) begin
        free_last_q <= free_page_i;
      end
      free_count_q <= free_left + FREE_CNT_W'(free_valid_i);
    end
  end

  // The link table starts as one free chain through every page.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < BUFFER_PAGES; p++) begin
        link_q[p] <= PAGE_W'(p + 1);
      end
    end else begin
      if (chain_page) begin
        link_q[writer_page] <= free_first_q;
      end
      if (free_valid_i && free_left != '0) begin
        link_q[free_last_q] <= free_page_i;
      end
    end
  end

  // Checks
  `BSU_ASSERT(a_write_head_built, write_valid_i |-> (32'(write_head_i) < NUM_HEADS), clk_i, rst_ni)
  `BSU_ASSERT(a_take_from_free, take_page |-> (free_count_q != '0), clk_i, rst_ni)
  `BSU_ASSERT(a_free_count_range, free_count_q <= FREE_CNT_W'(BUFFER_PAGES), clk_i, rst_ni)
  `BSU_ASSERT(a_free_not_full, free_valid_i |-> (free_count_q != FREE_CNT_W'(BUFFER_PAGES)), clk_i,
              rst_ni)
  `BSU_ASSERT(a_links_apart,
              (chain_page && free_valid_i && free_left != '0) |-> (writer_page != free_last_q),
              clk_i, rst_ni)
  `BSU_ASSERT(a_fill_single,
              (write_valid_i && direct) |-> !(data_valid_q && data_head_q == write_head_i), clk_i,
              rst_ni)

  `BSU_COVER(cov_cut_through, write_valid_i && direct, clk_i, rst_ni)
  `BSU_COVER(cov_prefetch, data_valid_q, clk_i, rst_ni)

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head_checks
    `BSU_ASSERT(a_follow_unread, follows[h] |-> unread_any_q[h], clk_i, rst_ni)
    `BSU_ASSERT(a_unread_flag, unread_any_q[h] == (unread_q[h] != '0), clk_i, rst_ni)
    `BSU_ASSERT(a_unread_has_slot, unread_any_q[h] |-> (read_slot_q[h] < PAGE_FULL), clk_i, rst_ni)
    `BSU_ASSERT(a_inflight_bound, inflight_q[h] <= INFLIGHT_W'(2), clk_i, rst_ni)
    `BSU_ASSERT(a_unread_bound, unread_q[h] <= RECORD_CNT_W'(RECORDS), clk_i, rst_ni)
    `BSU_ASSERT(a_prefetch_promise,
                (32'(prefetch_count_i[h]) + 32'(inflight_q[h])) <= PREFETCH_DEPTH, clk_i, rst_ni)
    `BSU_ASSERT(a_write_slot_range, write_slot_q[h] <= PAGE_FULL, clk_i, rst_ni)
    `BSU_ASSERT(a_reader_at_writer,
                !unread_any_q[h] |-> (read_page_q[h] == write_page_q[h] && read_slot_q[h] == write_slot_q[h]),
                clk_i, rst_ni)
  end

`ifndef BSU_ASSERTIONS_OFF
  // Page ownership, kept for the checks only
  logic [BUFFER_PAGES-1:0]             owned_q;
  logic [BUFFER_PAGES-1:0][HEAD_W-1:0] owner_q;
  logic [BUFFER_PAGES-1:0]             taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      owner_q <= '0;
      taken_q <= '0;
    end else begin
      if (free_valid_i) begin
        owned_q[free_page_i] <= 1'b0;
      end
      if (take_page) begin
        owned_q[free_first_q] <= 1'b1;
        owner_q[free_first_q] <= write_head_i;
        taken_q[free_first_q] <= 1'b1;
      end
    end
  end

  `BSU_ASSERT(a_take_unowned, take_page |-> !owned_q[free_first_q], clk_i, rst_ni)
  `BSU_ASSERT(
      a_write_owned,
      (write_valid_i && !need_page) |-> (owned_q[place_page] && owner_q[place_page] == write_head_i),
      clk_i, rst_ni)
  `BSU_ASSERT(a_read_owned,
              grant_valid |-> (owned_q[grant_page] && owner_q[grant_page] == grant_head), clk_i,
              rst_ni)
  `BSU_ASSERT(a_return_owned, free_valid_i |-> owned_q[free_page_i], clk_i, rst_ni)
  `BSU_ASSERT(a_free_list_count, (32'(free_count_q) + $countones(owned_q)) == BUFFER_PAGES, clk_i,
              rst_ni)
  `BSU_COVER(cov_page_reuse, take_page && taken_q[free_first_q], clk_i, rst_ni)

  // Records come back as they went in: every fill of a head is the oldest
  // record written for it and not yet filled, and every PAGE_SIZE-th fill
  // ends a page.
  record_t     written     [NUM_HEADS] [$];
  record_t     oldest      [NUM_HEADS];
  logic        fill_known  [NUM_HEADS];
  int unsigned fill_index_q[NUM_HEADS];

  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      oldest[h]     = (written[h].size() != 0) ? written[h][0] : write_rec_i;
      fill_known[h] = (written[h].size() != 0) || is_writer[h];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        written[h].delete();
        fill_index_q[h] <= 0;
      end
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (is_writer[h]) written[h].push_back(write_rec_i);
        if (fill_valid_o[h]) begin
          void'(written[h].pop_front());
          fill_index_q[h] <= (fill_index_q[h] + 1 == PAGE_SIZE) ? 0 : fill_index_q[h] + 1;
        end
      end
    end
  end

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_fill_checks
    `BSU_ASSERT(a_fill_written, fill_valid_o[h] |-> fill_known[h], clk_i, rst_ni)
    `BSU_ASSERT(a_fill_data, fill_valid_o[h] |-> (fill_rec_o[h] == oldest[h]), clk_i, rst_ni)
    `BSU_ASSERT(a_fill_page_end,
                fill_valid_o[h] |-> (fill_page_end_o[h] == (fill_index_q[h] + 1 == PAGE_SIZE)),
                clk_i, rst_ni)
  end
`endif

endmodule
