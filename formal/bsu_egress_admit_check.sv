// Egress admission: record balance, write order and last marking at the write port

module bsu_egress_admit_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned ECHOES    = 2
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input score_item_t                                 item_i,
    input logic                                        eof_valid_i,
    input logic        [   HEAD_W-1:0]                 eof_head_i,
    input logic        [NUM_HEADS-1:0][PAGE_CNT_W-1:0] pool_share_i,
    input logic                                        free_valid_i,
    input logic        [   HEAD_W-1:0]                 free_head_i
);

  localparam int unsigned STAGE_DEPTH = 2 * ECHOES;
  // One spare bit, so that a record counted twice shows as a mismatch
  // instead of wrapping.
  localparam int unsigned BALANCE_W = $clog2(STAGE_DEPTH + 1) + 2;

  typedef logic [BALANCE_W-1:0] balance_t;

  // Same layout as the admission's verdict entry
  typedef struct packed {
    logic [HEAD_W-1:0]     head;
    logic [ECHO_CNT_W-1:0] records;
    logic [ECHO_CNT_W-1:0] kept;
    logic                  keep_ghosts;
  } verdict_view_t;

  logic    [    HEAD_W-1:0]                 pixel_head;
  logic    [ECHO_CNT_W-1:0]                 pixel_records;
  logic    [ECHO_CNT_W-1:0]                 records;
  logic                                     decide;
  logic                                     write_valid;
  logic    [    HEAD_W-1:0]                 write_head;
  // The checks read the head, the last bit and the mark of a written record.
  // verilator lint_off UNUSEDSIGNAL
  record_t                                  write_rec;
  // verilator lint_on UNUSEDSIGNAL
  logic    [ NUM_HEADS-1:0]                 drop_valid;
  logic    [ NUM_HEADS-1:0][ECHO_CNT_W-1:0] drop_records;
  eof_t                                     eof;

  // verilator lint_off PINCONNECTEMPTY
  // The checks need the open pixel's head and count only.
  bsu_egress_items #(
      .NUM_HEADS(NUM_HEADS),
      .ECHOES   (ECHOES),
      .RASTER   (1'b0)
  ) u_items (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .item_i         (item_i),
      .eof_valid_i    (eof_valid_i),
      .eof_head_i     (eof_head_i),
      .pixel_open_o   (),
      .pixel_head_o   (pixel_head),
      .pixel_records_o(pixel_records),
      .records_o      (records),
      .decide_o       (decide)
  );

  always_comb begin
    eof      = '0;
    eof.head = eof_head_i;
  end

  // Publication is outside these checks.
  bsu_egress_admit #(
      .NUM_HEADS(NUM_HEADS),
      .ECHOES   (ECHOES)
  ) u_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .item_i        (item_i),
      .eof_valid_i   (eof_valid_i),
      .eof_i         (eof),
      .pool_share_i  (pool_share_i),
      .free_valid_i  (free_valid_i),
      .free_head_i   (free_head_i),
      .write_valid_o (write_valid),
      .write_head_o  (write_head),
      .write_rec_o   (write_rec),
      .pub_valid_o   (),
      .pub_eof_o     (),
      .drop_valid_o  (drop_valid),
      .drop_records_o(drop_records)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Balance: records in less written less dropped, from the ports, against
  // what the admission holds
  balance_t [NUM_HEADS-1:0] balance_q;
  balance_t [NUM_HEADS-1:0] held;
  balance_t [NUM_HEADS-1:0] dropped_now;

  always_comb begin
    // The balance reads the head and kept count of a verdict.
    // verilator lint_off UNUSEDSIGNAL
    verdict_view_t entry;
    verdict_view_t front;
    // verilator lint_on UNUSEDSIGNAL

    front = verdict_view_t'(u_admit.verdict_front);
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      dropped_now[h] = drop_valid[h] ? balance_t'(drop_records[h]) : '0;
      held[h] = (pixel_head == HEAD_W'(h)) ? balance_t'(pixel_records) : '0;
      for (int unsigned i = 0; i < STAGE_DEPTH; i++) begin
        entry = verdict_view_t'(u_admit.verdict_q[i]);
        if (i < 32'(u_admit.verdict_count_q) && entry.head == HEAD_W'(h)) begin
          held[h] += balance_t'(entry.kept);
        end
      end
      if (u_admit.verdict_valid && front.head == HEAD_W'(h)) begin
        held[h] -= balance_t'(u_admit.written_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        balance_q[h] <= balance_q[h] + balance_t'(item_i.rec_valid && item_i.head == HEAD_W'(h))
            - balance_t'(write_valid && write_head == HEAD_W'(h)) - dropped_now[h];
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        assert (balance_q[h] == dropped_now[h] + held[h]);
      end
      if (item_i.rec_valid) assert (!u_admit.stage_full);
      if (decide) assert (!u_admit.verdict_full);
    end
  end

  // Order is checked on two records of each head that the harness marks in
  // range bits 1:0, which the admission never reads: mark 1 on one record and
  // mark 2 on a later one, every other record 0. A record written twice, or
  // records of a head written out of order, show for some choice of the two.
  typedef logic [1:0] mark_t;

  logic  [NUM_HEADS-1:0] marked_q;
  logic  [NUM_HEADS-1:0] marked_last_q;
  logic  [NUM_HEADS-1:0] wrote_marked_q;
  logic  [NUM_HEADS-1:0] wrote_marked_last_q;
  mark_t                 item_mark;
  mark_t                 write_mark;

  assign item_mark  = item_i.rec.range[1:0];
  assign write_mark = write_rec.range[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q            <= '0;
      marked_last_q       <= '0;
      wrote_marked_q      <= '0;
      wrote_marked_last_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (item_i.rec_valid && item_i.head == HEAD_W'(h)) begin
          if (item_mark == 2'd1) marked_q[h] <= 1'b1;
          if (item_mark == 2'd2) marked_last_q[h] <= 1'b1;
        end
        if (write_valid && write_head == HEAD_W'(h)) begin
          if (write_mark == 2'd1) wrote_marked_q[h] <= 1'b1;
          if (write_mark == 2'd2) wrote_marked_last_q[h] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (item_i.rec_valid) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (item_i.head == HEAD_W'(h)) begin
          assume (item_mark != 2'd3);
          if (item_mark == 2'd1) assume (!marked_q[h]);
          if (item_mark == 2'd2) assume (marked_q[h] && !marked_last_q[h]);
        end
      end
    end
  end

  // Decided pixels in write order, from the item port and the drop reports.
  // A pixel's kept count is known one cycle after its pixel end, when its
  // drops are reported, and a pixel that keeps nothing leaves the queue then.
  localparam int unsigned QUEUE_DEPTH = STAGE_DEPTH + 1;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [HEAD_W-1:0]     head;
    logic [ECHO_CNT_W-1:0] kept;
  } pixel_t;

  typedef logic [QUEUE_W-1:0] queue_count_t;

  pixel_t       [QUEUE_DEPTH-1:0] queue_q;
  queue_count_t                   queue_count_q;
  logic                           fresh_q;
  logic         [ ECHO_CNT_W-1:0] front_written_q;
  pixel_t       [QUEUE_DEPTH-1:0] queue;
  pixel_t                         front;
  pixel_t       [QUEUE_DEPTH-1:0] next_queue;
  queue_count_t                   next_count;
  logic                           fresh;
  logic                           pop;

  always_comb begin
    queue = queue_q;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (fresh_q && 32'(queue_count_q) == i + 1) begin
        queue[i].kept = queue_q[i].kept - drop_records[queue_q[i].head];
      end
    end
    front = queue[0];
  end

  // Pop the front on its last record, drop a fresh pixel that keeps nothing,
  // then take the pixel decided in this cycle.
  always_comb begin
    next_queue = queue;
    next_count = queue_count_q;
    fresh      = fresh_q && queue_count_q != '0;
    pop        = write_valid && write_rec.last && queue_count_q != '0;

    if (pop) begin
      for (int unsigned i = 0; i + 1 < QUEUE_DEPTH; i++) next_queue[i] = next_queue[i+1];
      next_count = next_count - 1'b1;
      if (next_count == '0) fresh = 1'b0;
    end

    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (fresh && 32'(next_count) == i + 1 && next_queue[i].kept == '0) begin
        next_count = next_count - 1'b1;
      end
    end

    if (decide) begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (32'(next_count) == i) next_queue[i] = '{head: item_i.head, kept: records};
      end
      next_count = next_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q         <= '0;
      queue_count_q   <= '0;
      fresh_q         <= 1'b0;
      front_written_q <= '0;
    end else begin
      queue_q       <= next_queue;
      queue_count_q <= next_count;
      fresh_q       <= decide;
      if (pop) front_written_q <= '0;
      else if (write_valid) front_written_q <= front_written_q + 1'b1;
    end
  end

  // Checks at the write port
  always_comb begin
    if (rst_ni) begin
      if (decide) assert (32'(queue_count_q) < QUEUE_DEPTH);
      if (write_valid) begin
        // The pixel at the front, its records one after another, last on the last
        assert (queue_count_q != '0 && front.kept != '0);
        assert (write_head == front.head);
        assert (write_rec.head == front.head);
        assert (write_rec.last == (front_written_q + 1'b1 == front.kept));

        // Marked records once each, in order
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          if (write_head == HEAD_W'(h)) begin
            if (write_mark == 2'd1) assert (!wrote_marked_q[h] && !wrote_marked_last_q[h]);
            if (write_mark == 2'd2) assert (!wrote_marked_last_q[h]);
          end
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (write_valid && write_rec.last && front.kept == ECHO_CNT_W'(ECHOES));
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        cover (write_valid && write_head == HEAD_W'(h) && write_mark == 2'd2 && wrote_marked_q[h]);
      end
    end
  end

endmodule
