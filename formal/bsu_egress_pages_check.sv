// Egress record buffer: every written record is queued or filled, once

module bsu_egress_pages_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS      = 2,
    parameter int unsigned BUFFER_PAGES   = EGRESS_PAGES,
    parameter int unsigned PAGE_SIZE      = PAGE_RECORDS,
    parameter int unsigned PREFETCH_DEPTH = 4
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               write_valid_i,
    input logic    [              HEAD_W-1:0] write_head_i,
    input record_t                            write_rec_i,
    input logic    [           NUM_HEADS-1:0] pop_i,
    input logic    [              HEAD_W-1:0] active_head_i,
    input logic                               free_valid_i,
    input logic    [$clog2(BUFFER_PAGES)-1:0] free_page_i
);

  localparam int unsigned PREFETCH_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned RECORDS = BUFFER_PAGES * PAGE_SIZE;
  localparam int unsigned QUEUED_W = $clog2(RECORDS + 3);
  localparam int unsigned SLOT_W = $clog2(PAGE_SIZE + 1);
  localparam int unsigned INDEX_W = $clog2(PAGE_SIZE);
  // One spare bit, so that a record counted twice shows as a mismatch
  // instead of wrapping.
  localparam int unsigned BALANCE_W = QUEUED_W + 1;

  typedef logic [BALANCE_W-1:0] balance_t;

  logic [NUM_HEADS-1:0][PREFETCH_W-1:0] prefetch_count_q;
  logic [NUM_HEADS-1:0]                 fill_valid;
  logic [NUM_HEADS-1:0]                 fill_page_end;
  logic [NUM_HEADS-1:0][  QUEUED_W-1:0] queued;

  // verilator lint_off PINCONNECTEMPTY
  // Records and page numbers depend on the SRAM and the free list, which
  // these checks leave free.
  bsu_egress_pages #(
      .NUM_HEADS     (NUM_HEADS),
      .BUFFER_PAGES  (BUFFER_PAGES),
      .PAGE_SIZE     (PAGE_SIZE),
      .PREFETCH_DEPTH(PREFETCH_DEPTH)
  ) u_pages (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_valid_i   (write_valid_i),
      .write_head_i    (write_head_i),
      .write_rec_i     (write_rec_i),
      .prefetch_count_i(prefetch_count_q),
      .active_head_i   (active_head_i),
      .free_valid_i    (free_valid_i),
      .free_page_i     (free_page_i),
      .fill_valid_o    (fill_valid),
      .fill_rec_o      (),
      .fill_page_o     (),
      .fill_page_end_o (fill_page_end),
      .queued_o        (queued),
      .waiting_o       ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Prefetch FIFO levels as the arbiter keeps them, popped freely
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_count_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        prefetch_count_q[h] <= prefetch_count_q[h] + PREFETCH_W'(fill_valid[h])
            - PREFETCH_W'(pop_i[h]);
      end
    end
  end

  // Written less filled, per head
  balance_t [NUM_HEADS-1:0] balance_q;
  balance_t                 stored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        balance_q[h] <= balance_q[h] + balance_t'(write_valid_i && write_head_i == HEAD_W'(h))
            - balance_t'(fill_valid[h]);
      end
    end
  end

  // Records in pages, queued or prefetched. The admission keeps them within
  // the buffer, which has room for RECORDS.
  always_comb begin
    stored = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      stored += balance_q[h] + balance_t'(prefetch_count_q[h]);
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (write_valid_i) begin
      assume (32'(write_head_i) < NUM_HEADS);
      assume (32'(stored) < RECORDS);
    end
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (pop_i[h]) assume (prefetch_count_q[h] != '0);
    end
  end

  // Records of a head take the slots of its pages in turn, so every eighth
  // filled record ends a page.
  logic [NUM_HEADS-1:0][INDEX_W-1:0] fill_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_index_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (fill_valid[h]) fill_index_q[h] <= fill_index_q[h] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        assert (balance_q[h] == balance_t'(queued[h]));
        if (fill_valid[h]) begin
          assert (32'(prefetch_count_q[h]) < PREFETCH_DEPTH);
          assert (fill_page_end[h] == (fill_index_q[h] == INDEX_W'(PAGE_SIZE - 1)));
        end
      end
    end
  end

  // Reachability: reads from the SRAM for each head, a second page chained
  // to the first, and a read that follows that link
  always_comb begin
    if (rst_ni) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        cover (u_pages.data_valid_q && u_pages.data_head_q == HEAD_W'(h));
      end
      cover (u_pages.chain_page);
      cover (u_pages.grant_valid && u_pages.grant_slot == SLOT_W'(PAGE_SIZE - 1)
             && !u_pages.grant_last_unread);
    end
  end

endmodule
