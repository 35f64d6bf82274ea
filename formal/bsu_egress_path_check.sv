// Whole egress: record balance, raster order and whole pixels from items to m_axis

module bsu_egress_path_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS    = 2,
    parameter int unsigned ECHOES       = 2,
    parameter int unsigned BUFFER_PAGES = EGRESS_PAGES,
    parameter int unsigned PAGE_SIZE    = PAGE_RECORDS,
    parameter int unsigned RESERVE      = RESERVE_PAGES,
    // The balance and the stream checks run as separate tasks, because the
    // solver takes each alone much further.
    parameter bit          BALANCE      = 1'b1,
    parameter bit          STREAM       = 1'b1,
    // Which part of the balance to check: 0 every part and their sum, 1 the
    // admission, 2 the buffer, 3 the output. A proof of one part alone
    // carries less of the design.
    parameter int unsigned BALANCE_PART = 0,
    // A page is taken only while the free list has one
    parameter bit          FREE_LIST    = 1'b1,
    // Tie the fields the egress only carries to zero and keep positions
    // small, which takes the bounded run deeper
    parameter bit          NARROW       = 1'b0,
    // Hold reset and tokens off and the output ready after the first cycle.
    // Only the cover task sets this, because a trace found under these
    // assumptions is a trace of the egress all the same, and found sooner.
    parameter bit          GUIDE        = 1'b0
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

  localparam int unsigned POOL = BUFFER_PAGES - RESERVE * NUM_HEADS;
  localparam int unsigned VERDICT_DEPTH = 2 * ECHOES;
  // One spare bit, so that a record counted twice shows as a mismatch
  // instead of wrapping.
  localparam int unsigned BALANCE_W = $clog2(BUFFER_PAGES * PAGE_SIZE + 64) + 1;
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
      .NUM_HEADS   (NUM_HEADS),
      .ECHOES      (ECHOES),
      .BUFFER_PAGES(BUFFER_PAGES),
      .PAGE_SIZE   (PAGE_SIZE),
      .RESERVE     (RESERVE)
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

  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Live registers in their range, free to change in any cycle
  always_comb begin
    if (GUIDE && started_q) assume (rst_ni && m_axis_tready_i && !eof_valid_i);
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

  logic              fire;
  logic [HEAD_W-1:0] sent_head;

  assign fire = m_axis_tvalid && m_axis_tready_i;

  // The balance counts a record for the head the arbiter sent it for, so that
  // it holds with the SRAM contents left free. a_out_head ties that head to
  // the record's own head field.
  assign sent_head = u_egress.u_arbiter.out_head_q;

  // Records the egress holds, read from its state: the open pixel, decided
  // records still to be written, the buffer, prefetch and output register.
  // The three parts are also checked one by one against the counts between
  // the units, which the proof finds easier than their sum.
  balance_t [NUM_HEADS-1:0] held;
  balance_t [NUM_HEADS-1:0] held_admit;
  balance_t [NUM_HEADS-1:0] held_buffer;
  balance_t [NUM_HEADS-1:0] held_output;
  balance_t [NUM_HEADS-1:0] dropped_now;

  always_comb begin
    // The balance reads the head and kept count of a verdict.
    // verilator lint_off UNUSEDSIGNAL
    verdict_view_t entry;
    verdict_view_t front;
    // verilator lint_on UNUSEDSIGNAL

    front = verdict_view_t'(u_egress.u_admit.verdict_front);
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      dropped_now[h] = drop_valid[h] ? balance_t'(drop_records[h]) : '0;
      held[h] = (pixel_head == HEAD_W'(h)) ? balance_t'(pixel_records) : '0;
      for (int unsigned i = 0; i < VERDICT_DEPTH; i++) begin
        entry = verdict_view_t'(u_egress.u_admit.verdict_q[i]);
        if (i < 32'(u_egress.u_admit.verdict_count_q) && entry.head == HEAD_W'(h)) begin
          held[h] += balance_t'(entry.kept);
        end
      end
      if (u_egress.u_admit.verdict_valid && front.head == HEAD_W'(h)) begin
        held[h] -= balance_t'(u_egress.u_admit.written_q);
      end
      held_admit[h]  = held[h];
      held_buffer[h] = balance_t'(u_egress.queued[h]);
      held_output[h] = balance_t'(u_egress.prefetch_count[h]) +
          balance_t'(m_axis_tvalid && sent_head == HEAD_W'(h));
      held[h] += held_buffer[h] + held_output[h];
    end
  end

  // In less written less dropped, written less filled, filled less sent
  balance_t [NUM_HEADS-1:0] admit_q;
  balance_t [NUM_HEADS-1:0] buffer_q;
  balance_t [NUM_HEADS-1:0] output_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q  <= '0;
      buffer_q <= '0;
      output_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        admit_q[h] <= admit_q[h] + balance_t'(item_i.rec_valid && item_i.head == HEAD_W'(h))
            - balance_t'(u_egress.write_valid && u_egress.write_head == HEAD_W'(h))
            - dropped_now[h];
        buffer_q[h] <= buffer_q[h]
            + balance_t'(u_egress.write_valid && u_egress.write_head == HEAD_W'(h))
            - balance_t'(u_egress.fill_valid[h]);
        output_q[h] <= output_q[h] + balance_t'(u_egress.fill_valid[h])
            - balance_t'(fire && sent_head == HEAD_W'(h));
      end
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
            - balance_t'(fire && sent_head == HEAD_W'(h)) - dropped_now[h];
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
          if (BALANCE_PART == 0 || BALANCE_PART == 1) assert (admit_q[h] == dropped_now[h] + held_admit[h]);
          if (BALANCE_PART == 0 || BALANCE_PART == 2) assert (buffer_q[h] == held_buffer[h]);
          if (BALANCE_PART == 0 || BALANCE_PART == 3) assert (output_q[h] == held_output[h]);
          if (BALANCE_PART == 0) assert (balance_q[h] == dropped_now[h] + held[h]);
        end
      end

      // The admission never lets the buffer run out of pages.
      if (FREE_LIST && u_egress.u_pages.take_page) assert (u_egress.u_pages.free_count_q != '0);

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

  // Times each page was taken from the free list, up to three
  logic [BUFFER_PAGES-1:0][1:0] takes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      takes_q <= '0;
    end else if (u_egress.u_pages.take_page && takes_q[u_egress.u_pages.free_first_q] != 2'd3) begin
      takes_q[u_egress.u_pages.free_first_q] <= takes_q[u_egress.u_pages.free_first_q] + 1'b1;
    end
  end

  // Reachability: with the stream checks, a record read back from the SRAM, a
  // page returned and a head's new frame leaving behind its old one; with the
  // balance, drops of ghosts and of whole pixels and a page taken a third
  // time, which is its second reuse
  logic reused_twice;

  always_comb begin
    reused_twice = 1'b0;
    for (int unsigned p = 0; p < BUFFER_PAGES; p++) reused_twice |= (takes_q[p] == 2'd3);
  end

  always_comb begin
    if (rst_ni && STREAM) begin
      cover (u_egress.u_pages.data_valid_q);
      cover (u_egress.free_valid);
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        cover (fire && m_axis_tdata.head == HEAD_W'(h) && out_any_q[h] && starts[h][0]);
      end
    end
    if (rst_ni && BALANCE) begin
      cover (u_egress.u_admit.decide && u_egress.u_admit.verdict == 2'd1);
      cover (u_egress.u_admit.decide && u_egress.u_admit.verdict == 2'd2);
      cover (reused_twice);
    end
  end

endmodule
