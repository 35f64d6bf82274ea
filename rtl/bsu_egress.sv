// Egress buffer and arbiter: admission, paged record buffer, output by deficit round-robin

`include "bsu_assert.svh"

module bsu_egress
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS    = 2,
    parameter int unsigned ECHOES       = 3,
    // Buffer size; the proofs shrink it, every shipped build keeps the default
    parameter int unsigned BUFFER_PAGES = EGRESS_PAGES,
    parameter int unsigned PAGE_SIZE    = PAGE_RECORDS,
    parameter int unsigned RESERVE      = RESERVE_PAGES
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  score_item_t                                 item_i,
    input  logic                                        eof_valid_i,
    input  eof_t                                        eof_i,
    input  logic        [NUM_HEADS-1:0][  WEIGHT_W-1:0] egress_weight_i,
    input  logic        [NUM_HEADS-1:0][PAGE_CNT_W-1:0] pool_share_i,
    output logic                                        m_axis_tvalid_o,
    input  logic                                        m_axis_tready_i,
    output logic        [         63:0]                 m_axis_tdata_o,
    output logic                                        m_axis_tlast_o,
    output logic                                        pub_valid_o,
    output eof_t                                        pub_eof_o,
    output logic        [NUM_HEADS-1:0]                 drop_valid_o,
    output logic        [NUM_HEADS-1:0][ECHO_CNT_W-1:0] drop_records_o
);

  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned PAGE_W = $clog2(BUFFER_PAGES);
  localparam int unsigned QUEUED_W = $clog2(BUFFER_PAGES * PAGE_SIZE + 3);

  // Admission to buffer
  logic                                    write_valid;
  logic    [   HEAD_W-1:0]                 write_head;
  record_t                                 write_rec;

  // Buffer to output
  logic    [NUM_HEADS-1:0]                 fill_valid;
  record_t [NUM_HEADS-1:0]                 fill_rec;
  logic    [NUM_HEADS-1:0][    PAGE_W-1:0] fill_page;
  logic    [NUM_HEADS-1:0]                 fill_page_end;
  logic    [NUM_HEADS-1:0][  QUEUED_W-1:0] queued;
  logic    [NUM_HEADS-1:0]                 waiting;
  logic    [NUM_HEADS-1:0][PREFETCH_W-1:0] prefetch_count;
  logic    [   HEAD_W-1:0]                 active_head;

  // Page returns
  logic                                    free_valid;
  logic    [   HEAD_W-1:0]                 free_head;
  logic    [   PAGE_W-1:0]                 free_page;

  bsu_egress_admit #(
      .NUM_HEADS   (NUM_HEADS),
      .ECHOES      (ECHOES),
      .BUFFER_PAGES(BUFFER_PAGES),
      .PAGE_SIZE   (PAGE_SIZE),
      .RESERVE     (RESERVE)
  ) u_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .item_i        (item_i),
      .eof_valid_i   (eof_valid_i),
      .eof_i         (eof_i),
      .pool_share_i  (pool_share_i),
      .free_valid_i  (free_valid),
      .free_head_i   (free_head),
      .write_valid_o (write_valid),
      .write_head_o  (write_head),
      .write_rec_o   (write_rec),
      .pub_valid_o   (pub_valid_o),
      .pub_eof_o     (pub_eof_o),
      .drop_valid_o  (drop_valid_o),
      .drop_records_o(drop_records_o)
  );

  bsu_egress_pages #(
      .NUM_HEADS     (NUM_HEADS),
      .BUFFER_PAGES  (BUFFER_PAGES),
      .PAGE_SIZE     (PAGE_SIZE),
      .PREFETCH_DEPTH(PREFETCH_DEPTH),
      .PAGE_W        (PAGE_W),
      .QUEUED_W      (QUEUED_W)
  ) u_pages (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_valid_i   (write_valid),
      .write_head_i    (write_head),
      .write_rec_i     (write_rec),
      .prefetch_count_i(prefetch_count),
      .active_head_i   (active_head),
      .free_valid_i    (free_valid),
      .free_page_i     (free_page),
      .fill_valid_o    (fill_valid),
      .fill_rec_o      (fill_rec),
      .fill_page_o     (fill_page),
      .fill_page_end_o (fill_page_end),
      .queued_o        (queued),
      .waiting_o       (waiting)
  );

  bsu_egress_arbiter #(
      .NUM_HEADS     (NUM_HEADS),
      .PREFETCH_DEPTH(PREFETCH_DEPTH),
      .PAGE_W        (PAGE_W)
  ) u_arbiter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fill_valid_i    (fill_valid),
      .fill_rec_i      (fill_rec),
      .fill_page_i     (fill_page),
      .fill_page_end_i (fill_page_end),
      .waiting_i       (waiting),
      .egress_weight_i (egress_weight_i),
      .prefetch_count_o(prefetch_count),
      .active_head_o   (active_head),
      .m_axis_tvalid_o (m_axis_tvalid_o),
      .m_axis_tready_i (m_axis_tready_i),
      .m_axis_tdata_o  (m_axis_tdata_o),
      .m_axis_tlast_o  (m_axis_tlast_o),
      .free_valid_o    (free_valid),
      .free_head_o     (free_head),
      .free_page_o     (free_page)
  );

`ifndef BSU_ASSERTIONS_OFF
  // Record balance per head
  // verilator lint_off UNUSEDSIGNAL
  // The checks read only the head and position fields of the record.
  record_t out_rec;
  // verilator lint_on UNUSEDSIGNAL
  logic    fire;

  assign out_rec = m_axis_tdata_o;
  assign fire    = m_axis_tvalid_o && m_axis_tready_i;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_balance
    int unsigned in_count_q;
    int unsigned drop_count_q;
    int unsigned write_count_q;
    int unsigned sent_count_q;
    int unsigned held;
    logic        out_here;

    assign out_here = m_axis_tvalid_o && (out_rec.head == HEAD_W'(h));
    assign held     = 32'(queued[h]) + 32'(prefetch_count[h]) + 32'(out_here);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_count_q    <= 0;
        drop_count_q  <= 0;
        write_count_q <= 0;
        sent_count_q  <= 0;
      end else begin
        in_count_q    <= in_count_q + 32'(item_i.rec_valid && item_i.head == HEAD_W'(h));
        drop_count_q  <= drop_count_q + (drop_valid_o[h] ? 32'(drop_records_o[h]) : 0);
        write_count_q <= write_count_q + 32'(write_valid && write_head == HEAD_W'(h));
        sent_count_q  <= sent_count_q + 32'(fire && out_rec.head == HEAD_W'(h));
      end
    end

    // The admission holds at most its staging queue; a_admission_balance in
    // the admission makes the count exact.
    `BSU_ASSERT(a_admission_pending,
                in_count_q >= drop_count_q + write_count_q &&
                in_count_q - drop_count_q - write_count_q <= 2 * ECHOES,
                clk_i, rst_ni)
    `BSU_ASSERT(a_buffer_balance, write_count_q == sent_count_q + held, clk_i, rst_ni)
  end

  // Raster order per head, restarting at each frame end seen by admission
  typedef logic [ROW_W+COL_W+ECHO_IDX_W-1:0] order_key_t;

  order_key_t out_key;

  assign out_key = {out_rec.row, out_rec.col, out_rec.echo_index};

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_order
    longint unsigned frame_ends       [$];
    longint unsigned admitted_total_q;
    longint unsigned sent_total_q;
    order_key_t      last_key_q;
    logic            sent_any_q;
    logic            passed_q;
    logic            pub_here;
    logic            fire_here;
    logic            restart;

    assign pub_here  = pub_valid_o && (pub_eof_o.head == HEAD_W'(h));
    assign fire_here = fire && (out_rec.head == HEAD_W'(h));

    // A frame end at or below the records sent lies before the next record.
    // Ends are dropped in the cycle in which they are passed, and passed_q
    // keeps the restart for the next record, so frames that send nothing
    // leave no entry behind.
    always_comb begin
      restart = passed_q || ((frame_ends.size() > 0) && (frame_ends[0] <= sent_total_q));
    end

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        frame_ends.delete();
        admitted_total_q <= 0;
        sent_total_q     <= 0;
        last_key_q       <= '0;
        sent_any_q       <= 1'b0;
        passed_q         <= 1'b0;
      end else begin
        if (pub_here) begin
          if (frame_ends.size() == 0 ||
              frame_ends[$] != admitted_total_q + longint'(pub_eof_o.stats.admitted)) begin
            frame_ends.push_back(admitted_total_q + longint'(pub_eof_o.stats.admitted));
          end
          admitted_total_q <= admitted_total_q + longint'(pub_eof_o.stats.admitted);
        end
        while (frame_ends.size() > 0 && frame_ends[0] <= sent_total_q) begin
          void'(frame_ends.pop_front());
          passed_q <= !fire_here;
        end
        if (fire_here) begin
          last_key_q   <= out_key;
          sent_total_q <= sent_total_q + 1;
          sent_any_q   <= 1'b1;
          passed_q     <= 1'b0;
        end
      end
    end

    // Queue bounded by the records it can wait for
    `BSU_ASSERT(a_order_ends_bound, frame_ends.size() <= EGRESS_RECORDS + 1, clk_i, rst_ni)
    `BSU_ASSERT(a_raster_order, (fire_here && sent_any_q && !restart) |-> (out_key > last_key_q),
                clk_i, rst_ni)
  end
`endif

endmodule
