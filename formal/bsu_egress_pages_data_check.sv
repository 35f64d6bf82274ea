// Egress record buffer: records come back from the SRAM as they were written

module bsu_egress_pages_data_check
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
  localparam int unsigned PAGE_W = $clog2(BUFFER_PAGES);
  localparam int unsigned SLOT_W = $clog2(PAGE_SIZE + 1);
  // Sequence numbers wrap well beyond the records a head can have in flight.
  localparam int unsigned SEQ_W = $clog2(BUFFER_PAGES * PAGE_SIZE + 2 * PREFETCH_DEPTH) + 1;
  localparam int unsigned RETURN_DEPTH = 4;
  localparam int unsigned RETURN_W = $clog2(RETURN_DEPTH + 1);

  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic              page_end;
  } slot_t;

  logic    [NUM_HEADS-1:0][PREFETCH_W-1:0] prefetch_count_q;
  logic    [NUM_HEADS-1:0]                 fill_valid;
  record_t [NUM_HEADS-1:0]                 fill_rec;
  logic    [NUM_HEADS-1:0][    PAGE_W-1:0] fill_page;
  logic    [NUM_HEADS-1:0]                 fill_page_end;

  // verilator lint_off PINCONNECTEMPTY
  // The queued counts belong to the unbounded check.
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
      .fill_rec_o      (fill_rec),
      .fill_page_o     (fill_page),
      .fill_page_end_o (fill_page_end),
      .queued_o        (),
      .waiting_o       ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Arbiter side: prefetch FIFOs popped one record a cycle, and the pages of
  // popped page ends returned in order, each some cycles after its pop
  slot_t [   NUM_HEADS-1:0][PREFETCH_DEPTH-1:0] prefetch_q;
  slot_t [   NUM_HEADS-1:0]                     front;
  logic  [RETURN_DEPTH-1:0][        PAGE_W-1:0] returns_q;
  logic  [    RETURN_W-1:0]                     return_count_q;
  logic                                         page_popped;
  logic  [      PAGE_W-1:0]                     popped_page;

  always_comb begin
    page_popped = 1'b0;
    popped_page = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      front[h] = prefetch_q[h][0];
      if (pop_i[h] && front[h].page_end) begin
        page_popped = 1'b1;
        popped_page = front[h].page;
      end
    end
  end

  slot_t [   NUM_HEADS-1:0][PREFETCH_DEPTH-1:0] prefetch;
  logic  [   NUM_HEADS-1:0][    PREFETCH_W-1:0] prefetch_count;
  logic  [RETURN_DEPTH-1:0][        PAGE_W-1:0] returns;
  logic  [    RETURN_W-1:0]                     return_count;

  always_comb begin
    prefetch       = prefetch_q;
    prefetch_count = prefetch_count_q;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (pop_i[h]) begin
        for (int unsigned i = 0; i + 1 < PREFETCH_DEPTH; i++) prefetch[h][i] = prefetch[h][i+1];
        prefetch_count[h] -= 1'b1;
      end
      if (fill_valid[h]) begin
        prefetch[h][prefetch_count[h]] = '{page: fill_page[h], page_end: fill_page_end[h]};
        prefetch_count[h] += 1'b1;
      end
    end

    returns      = returns_q;
    return_count = return_count_q;
    if (free_valid_i) begin
      for (int unsigned i = 0; i + 1 < RETURN_DEPTH; i++) returns[i] = returns[i+1];
      return_count -= 1'b1;
    end
    if (page_popped) begin
      returns[return_count] = popped_page;
      return_count += 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_q       <= '0;
      prefetch_count_q <= '0;
      returns_q        <= '0;
      return_count_q   <= '0;
    end else begin
      prefetch_q       <= prefetch;
      prefetch_count_q <= prefetch_count;
      returns_q        <= returns;
      return_count_q   <= return_count;
    end
  end

  // Records are numbered per head in write order, and every bit of a record
  // follows from its head and number. The buffer never looks inside a record,
  // so a record lost, repeated, reordered or corrupted in any bit shows as a
  // fill that differs from the next number of its head.
  typedef logic [SEQ_W-1:0] seq_t;

  function automatic record_t tag(input logic [HEAD_W-1:0] head, input seq_t seq);
    logic [$bits(record_t)-1:0] bits;
    record_t                    rec;
    for (int unsigned i = 0; i < $bits(record_t); i++) begin
      bits[i] = seq[i%SEQ_W] ^ ((i / SEQ_W) % 2 == 1);
    end
    rec      = bits;
    rec.head = head;
    return rec;
  endfunction

  seq_t [NUM_HEADS-1:0] written_q;
  seq_t [NUM_HEADS-1:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      filled_q  <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (write_valid_i && write_head_i == HEAD_W'(h)) written_q[h] <= written_q[h] + 1'b1;
        if (fill_valid[h]) filled_q[h] <= filled_q[h] + 1'b1;
      end
    end
  end

  // Admission and arbiter contract
  always_comb begin
    if (!started_q) assume (!rst_ni);
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (write_valid_i && write_head_i == HEAD_W'(h)) assume (write_rec_i == tag(HEAD_W'(h), written_q[h]));
      if (pop_i[h]) assume (prefetch_count_q[h] != '0);
    end
    if (write_valid_i) assume (32'(write_head_i) < NUM_HEADS);
    assume ((pop_i & (pop_i - 1'b1)) == '0);
    // The admission hands out no more pages than the buffer has.
    if (u_pages.take_page) assume (u_pages.free_count_q != '0);
    if (page_popped) assume (32'(return_count_q) < RETURN_DEPTH);
    if (free_valid_i) assume (return_count_q != '0 && free_page_i == returns_q[0]);
  end

  // A fill is the head's oldest record not yet filled, written before or in
  // this cycle.
  always_comb begin
    if (rst_ni) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (fill_valid[h]) begin
          assert (32'(prefetch_count_q[h]) < PREFETCH_DEPTH);
          assert (fill_rec[h] == tag(HEAD_W'(h), filled_q[h]));
          assert (filled_q[h] != written_q[h] || (write_valid_i && write_head_i == HEAD_W'(h)));
        end
      end
    end
  end

  // Times each page was taken from the free list, up to three
  logic [BUFFER_PAGES-1:0][1:0] takes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      takes_q <= '0;
    end else if (u_pages.take_page && takes_q[u_pages.free_first_q] != 2'd3) begin
      takes_q[u_pages.free_first_q] <= takes_q[u_pages.free_first_q] + 1'b1;
    end
  end

  // Reachability: a page return, a read that follows a page link, and every
  // page taken a third time, which is its second reuse
  always_comb begin
    if (rst_ni) begin
      cover (free_valid_i);
      cover (u_pages.grant_valid && u_pages.grant_slot == SLOT_W'(PAGE_SIZE - 1)
             && !u_pages.grant_last_unread);
      for (int unsigned p = 0; p < BUFFER_PAGES; p++) cover (takes_q[p] == 2'd3);
    end
  end

endmodule
