// Egress arbiter: record count, raster order and whole pixels on the output

module bsu_egress_arbiter_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS      = 2,
    parameter int unsigned ECHOES         = 2,
    parameter int unsigned PREFETCH_DEPTH = 4
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic    [NUM_HEADS-1:0]                               fill_valid_i,
    input record_t [NUM_HEADS-1:0]                               fill_rec_i,
    input logic    [NUM_HEADS-1:0][    $clog2(EGRESS_PAGES)-1:0] fill_page_i,
    input logic    [NUM_HEADS-1:0]                               fill_page_end_i,
    input logic    [NUM_HEADS-1:0]                               waiting_i,
    input logic    [NUM_HEADS-1:0][                WEIGHT_W-1:0] egress_weight_i,
    input logic                                                  m_axis_tready_i
);

  localparam int unsigned PREFETCH_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned BALANCE_W = PREFETCH_W + 1;

  typedef logic [ROW_W+COL_W+ECHO_IDX_W-1:0] key_t;
  typedef logic [ROW_W+COL_W-1:0] pixel_key_t;
  typedef logic [BALANCE_W-1:0] balance_t;

  logic    [NUM_HEADS-1:0][PREFETCH_W-1:0] prefetch_count;
  logic                                    m_axis_tvalid;
  record_t                                 m_axis_tdata;
  logic                                    m_axis_tlast;

  // verilator lint_off PINCONNECTEMPTY
  // Page returns and the head in service are outside these checks.
  bsu_egress_arbiter #(
      .NUM_HEADS     (NUM_HEADS),
      .PREFETCH_DEPTH(PREFETCH_DEPTH)
  ) u_arbiter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fill_valid_i    (fill_valid_i),
      .fill_rec_i      (fill_rec_i),
      .fill_page_i     (fill_page_i),
      .fill_page_end_i (fill_page_end_i),
      .waiting_i       (waiting_i),
      .egress_weight_i (egress_weight_i),
      .prefetch_count_o(prefetch_count),
      .active_head_o   (),
      .m_axis_tvalid_o (m_axis_tvalid),
      .m_axis_tready_i (m_axis_tready_i),
      .m_axis_tdata_o  (m_axis_tdata),
      .m_axis_tlast_o  (m_axis_tlast),
      .free_valid_o    (),
      .free_head_o     (),
      .free_page_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Each helper reads a few fields of a record.
  // verilator lint_off UNUSEDSIGNAL
  function automatic key_t key_of(input record_t rec);
    return {rec.row, rec.col, rec.echo_index};
  endfunction

  function automatic pixel_key_t pixel_of(input record_t rec);
    return {rec.row, rec.col};
  endfunction

  // A frame's first record carries confidence bit 0, which the arbiter never
  // reads, so that the output side knows where raster order restarts.
  function automatic logic frame_first(input record_t rec);
    return rec.confidence[0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Fill stream of each head
  logic    [NUM_HEADS-1:0] fill_any_q;
  record_t [NUM_HEADS-1:0] fill_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_any_q  <= '0;
      fill_last_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (fill_valid_i[h]) begin
          fill_any_q[h]  <= 1'b1;
          fill_last_q[h] <= fill_rec_i[h];
        end
      end
    end
  end

  // Buffer contract: records of the head, raster order within a frame, a
  // pixel's records one after another, and no fill into a full FIFO
  always_comb begin
    if (!started_q) assume (!rst_ni);
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      assume (egress_weight_i[h] != '0);
      if (fill_valid_i[h]) begin
        assume (32'(prefetch_count[h]) < PREFETCH_DEPTH);
        assume (fill_rec_i[h].head == HEAD_W'(h));
        assume (32'(fill_rec_i[h].echo_index) < ECHOES);
        if (fill_any_q[h] && !fill_last_q[h].last) begin
          assume (!frame_first(fill_rec_i[h]));
          assume (pixel_of(fill_rec_i[h]) == pixel_of(fill_last_q[h]));
        end
        if (fill_any_q[h] && !frame_first(fill_rec_i[h])) begin
          assume (key_of(fill_rec_i[h]) > key_of(fill_last_q[h]));
          if (fill_last_q[h].last) assume (pixel_of(fill_rec_i[h]) > pixel_of(fill_last_q[h]));
        end
      end
    end
  end

  // Output stream
  logic                     fire;
  balance_t [NUM_HEADS-1:0] balance_q;
  logic     [NUM_HEADS-1:0] out_any_q;
  record_t  [NUM_HEADS-1:0] out_last_q;
  logic                     out_open_q;
  logic     [   HEAD_W-1:0] out_head_q;

  assign fire = m_axis_tvalid && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q  <= '0;
      out_any_q  <= '0;
      out_last_q <= '0;
      out_open_q <= 1'b0;
      out_head_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        balance_q[h] <= balance_q[h] + balance_t'(fill_valid_i[h])
            - balance_t'(fire && m_axis_tdata.head == HEAD_W'(h));
        if (fire && m_axis_tdata.head == HEAD_W'(h)) begin
          out_any_q[h]  <= 1'b1;
          out_last_q[h] <= m_axis_tdata;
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
      // Every filled record is in the FIFO, in the output register or gone
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        assert (balance_q[h] == balance_t'(prefetch_count[h])
            + balance_t'(m_axis_tvalid && m_axis_tdata.head == HEAD_W'(h)));
      end

      assert (m_axis_tlast == m_axis_tdata.last);

      if (fire) begin
        // No other head inside a pixel
        if (out_open_q) assert (m_axis_tdata.head == out_head_q);

        // Raster order within a frame
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          if (m_axis_tdata.head == HEAD_W'(h) && out_any_q[h] && !frame_first(m_axis_tdata)) begin
            assert (key_of(m_axis_tdata) > key_of(out_last_q[h]));
          end
        end
      end
    end
  end

  // Induction lemmas: each head's records, from its last output through the
  // output register and its FIFO to its last fill, form one ordered stream,
  // and the lock follows the last bit of the record served last.
  typedef struct packed {
    record_t                         rec;
    logic [$clog2(EGRESS_PAGES)-1:0] page;
    logic                            page_end;
  } entry_view_t;

  function automatic logic follows(input record_t earlier, input record_t later);
    if (!earlier.last) begin
      return !frame_first(later) && pixel_of(later) == pixel_of(earlier) &&
          key_of(later) > key_of(earlier);
    end
    return frame_first(later) || pixel_of(later) > pixel_of(earlier);
  endfunction

  // The lemmas read records, not their pages.
  // verilator lint_off UNUSEDSIGNAL
  logic                     out_valid;
  entry_view_t              out_entry;
  logic        [HEAD_W-1:0] served_head;
  logic                     lock;
  logic        [HEAD_W-1:0] lock_head;
  // verilator lint_on UNUSEDSIGNAL

  assign out_valid   = u_arbiter.out_valid_q;
  assign out_entry   = entry_view_t'(u_arbiter.out_q);
  assign served_head = u_arbiter.out_head_q;
  assign lock        = u_arbiter.lock_q;
  assign lock_head   = u_arbiter.lock_head_q;

  always_comb begin
    if (rst_ni) begin
      if (out_valid) begin
        assert (served_head == out_entry.rec.head);
        assert (lock == !out_entry.rec.last);
        if (lock) assert (lock_head == served_head);
        if (out_open_q) assert (served_head == out_head_q);
      end else begin
        assert (lock == out_open_q);
        if (lock) assert (lock_head == out_head_q);
      end
    end
  end

  // The prefetch depth is a power of two, so the FIFO pointers wrap with
  // their width.
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_stream
    localparam int unsigned PTR_W = $clog2(PREFETCH_DEPTH);

    record_t     [PREFETCH_DEPTH:0] stream;
    int unsigned                    length;
    logic                           own_out;
    logic        [       PTR_W-1:0] read_ptr;
    logic        [       PTR_W-1:0] write_ptr;
    logic        [  PREFETCH_W-1:0] count;

    assign read_ptr  = u_arbiter.g_prefetch[h].u_fifo.read_ptr_q;
    assign write_ptr = u_arbiter.g_prefetch[h].u_fifo.write_ptr_q;
    assign count     = u_arbiter.g_prefetch[h].u_fifo.count_q;
    assign own_out   = out_valid && served_head == HEAD_W'(h);

    always_comb begin
      // verilator lint_off UNUSEDSIGNAL
      entry_view_t entry;
      // verilator lint_on UNUSEDSIGNAL

      stream = '0;
      length = 32'(count) + 32'(own_out);
      if (own_out) stream[0] = out_entry.rec;
      for (int unsigned i = 0; i < PREFETCH_DEPTH; i++) begin
        entry = entry_view_t'(u_arbiter.g_prefetch[h].u_fifo.slots_q[PTR_W'(32'(read_ptr)+i)]);
        stream[i+32'(own_out)] = entry.rec;
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (32'(count) <= PREFETCH_DEPTH);
        assert (write_ptr == PTR_W'(32'(read_ptr) + 32'(count)));
        for (int unsigned i = 0; i < PREFETCH_DEPTH + 1; i++) begin
          if (i < length) begin
            assert (stream[i].head == HEAD_W'(h));
            if (i == 0 && out_any_q[h]) assert (follows(out_last_q[h], stream[i]));
            if (i > 0) assert (follows(stream[i-1], stream[i]));
            if (i == length - 1) assert (stream[i] == fill_last_q[h]);
          end
        end
        if (length == 0 && fill_any_q[h]) assert (out_any_q[h] && out_last_q[h] == fill_last_q[h]);
        if (!fill_any_q[h]) assert (length == 0 && !out_any_q[h]);
      end
    end
  end

  // Reachability
  logic out_first;

  assign out_first = frame_first(m_axis_tdata);

  always_comb begin
    if (rst_ni) begin
      cover (fire && out_open_q && m_axis_tlast);
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        // Another head takes over at a pixel end while this one still has records
        cover (fire && !out_open_q && out_head_q == HEAD_W'(h) && m_axis_tdata.head != HEAD_W'(h)
               && balance_q[h] != '0);
        cover (fire && m_axis_tdata.head == HEAD_W'(h) && out_first && out_any_q[h]);
      end
    end
  end

endmodule
