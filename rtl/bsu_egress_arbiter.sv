// Egress output: per-head prefetch FIFOs and deficit round-robin by pixel
//
// Each head has a small prefetch FIFO that the buffer keeps filled. Between
// pixels we pick a head by deficit round-robin over every head with records in
// the buffer, then lock onto it until a record with last set has gone into the
// output register, one record per cycle. When a page's final record is
// accepted downstream, we hand the page back to the buffer.

`include "bsu_assert.svh"

module bsu_egress_arbiter
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS      = 2,
    parameter int unsigned PREFETCH_DEPTH = 4,
    parameter int unsigned PREFETCH_W     = $clog2(PREFETCH_DEPTH + 1),
    parameter int unsigned PAGE_W         = $clog2(EGRESS_PAGES)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic    [NUM_HEADS-1:0]                 fill_valid_i,
    input  record_t [NUM_HEADS-1:0]                 fill_rec_i,
    input  logic    [NUM_HEADS-1:0][    PAGE_W-1:0] fill_page_i,
    input  logic    [NUM_HEADS-1:0]                 fill_page_end_i,
    input  logic    [NUM_HEADS-1:0]                 waiting_i,
    input  logic    [NUM_HEADS-1:0][  WEIGHT_W-1:0] egress_weight_i,
    output logic    [NUM_HEADS-1:0][PREFETCH_W-1:0] prefetch_count_o,
    output logic    [   HEAD_W-1:0]                 active_head_o,
    output logic                                    m_axis_tvalid_o,
    input  logic                                    m_axis_tready_i,
    output logic    [         63:0]                 m_axis_tdata_o,
    output logic                                    m_axis_tlast_o,
    output logic                                    free_valid_o,
    output logic    [   HEAD_W-1:0]                 free_head_o,
    output logic    [   PAGE_W-1:0]                 free_page_o
);

  localparam int unsigned DEFICIT_W = 8;
  localparam logic signed [DEFICIT_W:0] DEFICIT_MAX = 2 ** (DEFICIT_W - 1) - 1;
  localparam logic signed [DEFICIT_W:0] RECORD_COST = 1;
  localparam int DEFICIT_FLOOR = -int'(MAX_ECHOES);

  typedef struct packed {
    record_t           rec;
    logic [PAGE_W-1:0] page;
    logic              page_end;
  } entry_t;

  // Prefetch FIFOs
  entry_t [NUM_HEADS-1:0] front;
  logic   [NUM_HEADS-1:0] prefetched;
  logic   [NUM_HEADS-1:0] pop;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_prefetch
    entry_t fill;
    logic   full;
    logic   empty;

    assign fill = '{rec: fill_rec_i[h], page: fill_page_i[h], page_end: fill_page_end_i[h]};

    bsu_fifo #(
        .WIDTH($bits(entry_t)),
        .DEPTH(PREFETCH_DEPTH)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (fill_valid_i[h]),
        .data_i (fill),
        .full_o (full),
        .pop_i  (pop[h]),
        .data_o (front[h]),
        .empty_o(empty),
        .count_o(prefetch_count_o[h])
    );

    assign prefetched[h] = !empty;

    `BSU_ASSERT(a_fill_room, fill_valid_i[h] |-> !full, clk_i, rst_ni)
  end

  // Deficit round-robin
  logic signed [DEFICIT_W-1:0] deficit_q   [NUM_HEADS];
  logic        [   HEAD_W-1:0] turn_q;
  logic                        lock_q;
  logic        [   HEAD_W-1:0] lock_head_q;
  logic                        out_valid_q;
  entry_t                      out_q;
  logic        [   HEAD_W-1:0] out_head_q;
  logic        [NUM_HEADS-1:0] has_work;
  logic                        load;
  logic                        stay;
  logic                        visit_valid;
  logic        [   HEAD_W-1:0] visit_head;
  logic                        visit;
  logic        [   HEAD_W-1:0] pick;
  logic                        pick_ready;
  entry_t                      pick_front;
  logic                        serve;

  // A pixel waits as soon as it is in the buffer, prefetched or not. A head
  // whose turn comes before its prefetch is filled holds the output for the
  // few cycles the read takes, so that the round stays exact.
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_work
    assign has_work[h] = prefetched[h] || waiting_i[h];
  end

  assign load = !out_valid_q || m_axis_tready_i;

  always_comb begin
    stay = 1'b0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (turn_q == HEAD_W'(h)) stay = has_work[h] && (deficit_q[h] > 0);
    end
  end

  // Next head of the round with work, the current one coming last
  always_comb begin
    visit_valid = 1'b0;
    visit_head  = '0;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if ((pass == 0) == (HEAD_W'(h) > turn_q) && !visit_valid && has_work[h]) begin
          visit_valid = 1'b1;
          visit_head  = HEAD_W'(h);
        end
      end
    end
  end

  assign visit = load && !lock_q && !stay && visit_valid;
  assign pick  = lock_q ? lock_head_q : (stay ? turn_q : visit_head);

  always_comb begin
    pick_ready = 1'b0;
    pick_front = front[0];
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (pick == HEAD_W'(h)) begin
        pick_ready = prefetched[h];
        pick_front = front[h];
      end
    end
  end

  assign serve = load && (lock_q || stay || visit_valid) && pick_ready;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_deficit
    logic                      visit_here;
    logic signed [DEFICIT_W:0] quantum;
    logic signed [DEFICIT_W:0] cost;
    logic signed [DEFICIT_W:0] credit;

    assign pop[h] = serve && (pick == HEAD_W'(h));
    assign visit_here = visit && (visit_head == HEAD_W'(h));
    assign quantum = visit_here ? $signed(
        (DEFICIT_W + 1)'(DRR_QUANTUM_UNIT * egress_weight_i[h])
    ) : '0;
    assign cost = pop[h] ? RECORD_COST : '0;
    assign credit = deficit_q[h] + quantum - cost;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        deficit_q[h] <= '0;
      end else if (visit_here || pop[h]) begin
        deficit_q[h] <= (credit > DEFICIT_MAX) ? DEFICIT_W'(DEFICIT_MAX) : DEFICIT_W'(credit);
      end else if (!has_work[h] && !(lock_q && lock_head_q == HEAD_W'(h))) begin
        deficit_q[h] <= '0;
      end
    end

    // Only the turn holds credit, and it keeps the turn while it does, so a
    // visit starts from no credit. The clamp matters only for quanta above 127.
    `BSU_ASSERT(a_visit_without_credit, visit_here |-> (deficit_q[h] <= 0), clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q      <= '0;
      lock_q      <= 1'b0;
      lock_head_q <= '0;
    end else begin
      if (visit) begin
        turn_q <= visit_head;
      end
      if (serve) begin
        lock_q      <= !pick_front.rec.last;
        lock_head_q <= pick;
      end
    end
  end

  assign active_head_o = lock_q ? lock_head_q : turn_q;

  // Output register
  logic fire;

  assign fire = out_valid_q && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_head_q   <= '0;
      free_valid_o <= 1'b0;
      free_head_o  <= '0;
      free_page_o  <= '0;
    end else begin
      if (load) begin
        out_valid_q <= serve;
      end
      if (serve) begin
        out_head_q <= pick;
      end
      free_valid_o <= fire && out_q.page_end;
      if (fire) begin
        free_head_o <= out_head_q;
        free_page_o <= out_q.page;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (serve) begin
      out_q <= pick_front;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_q.rec;
  assign m_axis_tlast_o  = out_q.rec.last;

  // Checks
  logic stalled;

  assign stalled = m_axis_tvalid_o && !m_axis_tready_i;

  `BSU_ASSERT(a_out_hold, stalled |=> (m_axis_tvalid_o && $stable(m_axis_tdata_o)), clk_i, rst_ni)
  `BSU_ASSERT(a_out_head, m_axis_tvalid_o |-> (out_q.rec.head == out_head_q), clk_i, rst_ni)
  `BSU_ASSERT(a_lock_head_built, lock_q |-> (32'(lock_head_q) < NUM_HEADS), clk_i, rst_ni)

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_deficit_checks
    `BSU_ASSERT(a_deficit_floor, int'(deficit_q[h]) >= DEFICIT_FLOOR, clk_i, rst_ni)
  end

`ifndef BSU_ASSERTIONS_OFF
  // No other head between a pixel's first and last record
  logic              open_q;
  logic [HEAD_W-1:0] open_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      open_head_q <= '0;
    end else if (fire) begin
      open_q      <= !m_axis_tlast_o;
      open_head_q <= out_head_q;
    end
  end

  `BSU_ASSERT(a_pixel_whole, (fire && open_q) |-> (out_head_q == open_head_q), clk_i, rst_ni)
  `BSU_ASSERT(a_tlast, m_axis_tvalid_o |-> (m_axis_tlast_o == m_axis_tdata_o[63]), clk_i, rst_ni)

  // Records filled equal records sent, plus the prefetch level, plus the output register
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_balance
    int unsigned filled_q;
    int unsigned sent_q;
    int unsigned held;

    assign held = 32'(prefetch_count_o[h]) + 32'(out_valid_q && out_head_q == HEAD_W'(h));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        filled_q <= 0;
        sent_q   <= 0;
      end else begin
        filled_q <= filled_q + 32'(fill_valid_i[h]);
        sent_q   <= sent_q + 32'(fire && out_head_q == HEAD_W'(h));
      end
    end

    `BSU_ASSERT(a_prefetch_balance, filled_q == sent_q + held, clk_i, rst_ni)
  end
`endif

endmodule
