// Egress record buffer: records come back from the SRAM as they were written

module bsu_egress_pages_data_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS      = 2,
    parameter int unsigned PREFETCH_DEPTH = 4,
    // Written records kept per head for the comparison, more than a bounded
    // run can write
    parameter int unsigned DATA_DEPTH     = 24
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               write_valid_i,
    input logic    [              HEAD_W-1:0] write_head_i,
    input record_t                            write_rec_i,
    input logic    [           NUM_HEADS-1:0] pop_i,
    input logic    [              HEAD_W-1:0] active_head_i,
    input logic                               free_valid_i,
    input logic    [$clog2(EGRESS_PAGES)-1:0] free_page_i
);

  localparam int unsigned PREFETCH_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned PAGE_W = $clog2(EGRESS_PAGES);
  localparam int unsigned SLOT_W = $clog2(PAGE_RECORDS + 1);
  localparam int unsigned DATA_W = $clog2(DATA_DEPTH + 1);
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
      .queued_o        ()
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

  // Records written and not yet filled, per head
  record_t [NUM_HEADS-1:0][DATA_DEPTH-1:0] written_q;
  logic    [NUM_HEADS-1:0][    DATA_W-1:0] written_count_q;
  record_t [NUM_HEADS-1:0][DATA_DEPTH-1:0] written;
  logic    [NUM_HEADS-1:0][    DATA_W-1:0] written_count;

  always_comb begin
    written       = written_q;
    written_count = written_count_q;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (write_valid_i && write_head_i == HEAD_W'(h)) begin
        written[h][written_count[h]] = write_rec_i;
        written_count[h] += 1'b1;
      end
      if (fill_valid[h]) begin
        for (int unsigned i = 0; i + 1 < DATA_DEPTH; i++) written[h][i] = written[h][i+1];
        written_count[h] -= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q       <= '0;
      written_count_q <= '0;
    end else begin
      written_q       <= written;
      written_count_q <= written_count;
    end
  end

  // Admission and arbiter contract. A record carries its head, and the fields
  // the buffer only carries are narrowed to the last bit, the echo index and
  // two column bits, which still tell every record from its neighbours.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (write_valid_i) begin
      assume (32'(write_head_i) < NUM_HEADS);
      assume (write_rec_i.head == write_head_i);
      assume (write_rec_i.range == '0 && write_rec_i.amp == '0 && write_rec_i.width == '0);
      assume (!write_rec_i.pileup && !write_rec_i.ghost && write_rec_i.confidence == '0);
      assume (write_rec_i.row == '0 && write_rec_i.col < COL_W'(4));
    end
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (write_valid_i && write_head_i == HEAD_W'(h)) begin
        assume (32'(written_count_q[h]) + 1 < DATA_DEPTH);
      end
      if (pop_i[h]) assume (prefetch_count_q[h] != '0);
    end
    assume ((pop_i & (pop_i - 1'b1)) == '0);
    if (page_popped) assume (32'(return_count_q) < RETURN_DEPTH);
    if (free_valid_i) assume (return_count_q != '0 && free_page_i == returns_q[0]);
  end

  // A record written with nothing older waiting may be filled at once.
  always_comb begin
    if (rst_ni) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (fill_valid[h]) begin
          assert (32'(prefetch_count_q[h]) < PREFETCH_DEPTH);
          if (written_count_q[h] != '0) begin
            assert (fill_rec[h] == written_q[h][0]);
          end else begin
            assert (write_valid_i && write_head_i == HEAD_W'(h) && fill_rec[h] == write_rec_i);
          end
        end
      end
    end
  end

  // Reachability: a page return, and a read that follows a page link
  always_comb begin
    if (rst_ni) begin
      cover (free_valid_i);
      cover (u_pages.grant_valid && u_pages.grant_slot == SLOT_W'(PAGE_RECORDS - 1)
             && !u_pages.grant_last_unread);
    end
  end

endmodule
