// Whole egress: record balance, raster order and whole pixels from items to m_axis

module bsu_egress_path_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned ECHOES    = 2,
    // The balance and the stream checks run as separate tasks, because the
    // solver takes each alone much further.
    parameter bit          BALANCE   = 1'b1,
    parameter bit          STREAM    = 1'b1,
    // Tie the fields the egress only carries to zero and keep positions
    // small, which takes the bounded run deeper
    parameter bit          NARROW    = 1'b0
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input score_item_t                                 item_i,
    input logic                                        eof_valid_i,
    input logic        [   HEAD_W-1:0]                 eof_head_i,
    input logic        [NUM_HEADS-1:0][  WEIGHT_W-1:0] egress_weight_i,
    input logic        [NUM_HEADS-1:0][PAGE_CNT_W-1:0] pool_share_i,
    input logic                                        m_axis_tready_i
);

  localparam int unsigned POOL = pool_pages(NUM_HEADS);
  localparam int unsigned VERDICT_DEPTH = 2 * ECHOES;
  // One spare bit, so that a record counted twice shows as a mismatch
  // instead of wrapping.
  localparam int unsigned BALANCE_W = $clog2(EGRESS_RECORDS + 64) + 1;
  // Frame starts are tracked this many records ahead of the output, which
  // no bounded run of this check gets near.
  localparam int unsigned AHEAD = 32;

  typedef logic [BALANCE_W-1:0] balance_t;
  typedef logic [ROW_W+COL_W+ECHO_IDX_W-1:0] key_t;

  // Same layout as the admission's verdict entry
  typedef struct packed {
    logic [HEAD_W-1:0]     head;
    logic [ECHO_CNT_W-1:0] records;
    logic [ECHO_CNT_W-1:0] kept;
    logic                  keep_ghosts;
  } verdict_view_t;

  logic                                     m_axis_tvalid;
  // The checks read the head, position and last bit of a record.
  // verilator lint_off UNUSEDSIGNAL
  record_t                                  m_axis_tdata;
  // verilator lint_on UNUSEDSIGNAL
  logic                                     m_axis_tlast;
  logic    [ NUM_HEADS-1:0]                 drop_valid;
  logic    [ NUM_HEADS-1:0][ECHO_CNT_W-1:0] drop_records;
  // verilator lint_off UNUSEDSIGNAL
  // The balance reads the open pixel's head and count only.
  logic                                     pixel_open;
  // verilator lint_on UNUSEDSIGNAL
  logic    [    HEAD_W-1:0]                 pixel_head;
  logic    [ECHO_CNT_W-1:0]                 pixel_records;
  eof_t                                     eof;

  // Only the head of a token matters to the egress.
  always_comb begin
    eof      = '0;
    eof.head = eof_head_i;
  end

  // verilator lint_off PINCONNECTEMPTY
  // Publication is outside these checks.
  bsu_egress #(
      .NUM_HEADS(NUM_HEADS),
      .ECHOES   (ECHOES)
  ) u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .item_i         (item_i),
      .eof_valid_i    (eof_valid_i),
      .eof_i          (eof),
      .egress_weight_i(egress_weight_i),
      .pool_share_i   (pool_share_i),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tlast_o (m_axis_tlast),
      .pub_valid_o    (),
      .pub_eof_o      (),
      .drop_valid_o   (drop_valid),
      .drop_records_o (drop_records)
  );

  bsu_egress_items #(
      .NUM_HEADS(NUM_HEADS),
      .ECHOES   (ECHOES),
      .RASTER   (1'b1)
  ) u_items (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .item_i         (item_i),
      .eof_valid_i    (eof_valid_i),
      .eof_head_i     (eof_head_i),
      .pixel_open_o   (pixel_open),
      .pixel_head_o   (pixel_head),
      .pixel_records_o(pixel_records),
      .records_o      (),
      .decide_o       ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Live registers in their range, free to change in any cycle
  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      assume (egress_weight_i[h] != '0);
      assume (32'(pool_share_i[h]) <= POOL);
    end
    if (NARROW) begin
      assume (item_i.rec.range == '0 && item_i.rec.amp == '0 && item_i.rec.width == '0);
      assume (!item_i.rec.pileup && item_i.rec.confidence == '0);
      assume (item_i.rec.row < ROW_W'(4) && item_i.rec.col < COL_W'(8));
    end
  end

  logic fire;

  assign fire = m_axis_tvalid && m_axis_tready_i;

  // Records the egress holds, read from its state: the open pixel, decided
  // records still to be written, the buffer, prefetch and output register
  balance_t [NUM_HEADS-1:0] held;
  balance_t [NUM_HEADS-1:0] dropped_now;

  always_comb begin
    // The balance reads the head and kept count of a verdict.
    // verilator lint_off UNUSEDSIGNAL
    verdict_view_t entry;
    verdict_view_t front;
    // verilator lint_on UNUSEDSIGNAL
    int unsigned   slot;

    front = verdict_view_t'(u_egress.u_admit.verdict_front);
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      dropped_now[h] = drop_valid[h] ? balance_t'(drop_records[h]) : '0;
      held[h] = (pixel_head == HEAD_W'(h)) ? balance_t'(pixel_records) : '0;
      for (int unsigned i = 0; i < VERDICT_DEPTH; i++) begin
        slot = 32'(u_egress.u_admit.u_verdicts.read_ptr_q) + i;
        if (slot >= VERDICT_DEPTH) slot -= VERDICT_DEPTH;
        entry = verdict_view_t'(u_egress.u_admit.u_verdicts.slots_q[slot]);
        if (i < 32'(u_egress.u_admit.u_verdicts.count_q) && entry.head == HEAD_W'(h)) begin
          held[h] += balance_t'(entry.kept);
        end
      end
      if (!u_egress.u_admit.verdict_empty && front.head == HEAD_W'(h)) begin
        held[h] -= balance_t'(u_egress.u_admit.written_q);
      end
      held[h] += balance_t'(u_egress.queued[h]);
      held[h] += balance_t'(u_egress.prefetch_count[h]);
      held[h] += balance_t'(m_axis_tvalid && m_axis_tdata.head == HEAD_W'(h));
    end
  end

  // In less out less dropped, from the ports. A frame of a head starts on
  // the output once the records its token found kept and not yet sent have
  // gone, and a bit per record ahead marks those starts.
  balance_t [NUM_HEADS-1:0]            balance_q;
  logic     [NUM_HEADS-1:0][AHEAD-1:0] starts_q;
  logic     [NUM_HEADS-1:0][AHEAD-1:0] starts;
  logic     [NUM_HEADS-1:0]            out_any_q;
  key_t     [NUM_HEADS-1:0]            out_key_q;
  logic                                out_open_q;
  logic     [   HEAD_W-1:0]            out_head_q;
  key_t                                out_key;

  assign out_key = {m_axis_tdata.row, m_axis_tdata.col, m_axis_tdata.echo_index};

  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      balance_t ahead;

      ahead     = balance_q[h] - dropped_now[h];
      starts[h] = starts_q[h];
      if (eof_valid_i && eof_head_i == HEAD_W'(h) && 32'(ahead) < AHEAD) begin
        starts[h][$clog2(AHEAD)'(ahead)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q  <= '0;
      starts_q   <= '0;
      out_any_q  <= '0;
      out_key_q  <= '0;
      out_open_q <= 1'b0;
      out_head_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        balance_q[h] <= balance_q[h] + balance_t'(item_i.rec_valid && item_i.head == HEAD_W'(h))
            - balance_t'(fire && m_axis_tdata.head == HEAD_W'(h)) - dropped_now[h];
        if (fire && m_axis_tdata.head == HEAD_W'(h)) begin
          starts_q[h]  <= starts[h] >> 1;
          out_any_q[h] <= 1'b1;
          out_key_q[h] <= out_key;
        end else begin
          starts_q[h] <= starts[h];
        end
      end
      if (fire) begin
        out_open_q <= !m_axis_tlast;
        out_head_q <= m_axis_tdata.head;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Records dropped in this cycle's report are no longer held.
      if (BALANCE) begin
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          assert (balance_q[h] == dropped_now[h] + held[h]);
        end
      end

      if (STREAM) assert (m_axis_tlast == m_axis_tdata.last);

      if (STREAM && fire) begin
        // No other head inside a pixel
        if (out_open_q) assert (m_axis_tdata.head == out_head_q);

        // Raster order within a frame
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          if (m_axis_tdata.head == HEAD_W'(h) && out_any_q[h] && !starts[h][0]) begin
            assert (out_key > out_key_q[h]);
          end
        end
      end
    end
  end

  // Reachability: a record read back from the SRAM, a page returned, and a
  // head's new frame leaving behind its old one
  always_comb begin
    if (rst_ni) begin
      cover (u_egress.u_pages.data_valid_q);
      cover (u_egress.free_valid);
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        cover (fire && m_axis_tdata.head == HEAD_W'(h) && out_any_q[h] && starts[h][0]);
      end
    end
  end

endmodule
