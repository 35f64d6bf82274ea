// Histogram engine: every head's scan gets the word streams and echo limits the scan proof assumes

module bsu_hist_evict_top_check
  import bsu_hist_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned GROUP     = 16,
    parameter int unsigned BINS      = 512,
    parameter int unsigned ECHOES    = 3,
    parameter int unsigned MAX_COLS  = 512,
    parameter int unsigned FIRST     = 0,
    parameter int unsigned LAST      = NUM_HEADS - 1,
    parameter bit          HELPERS   = 1'b1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [ NUM_HEADS-1:0]       s_axis_tvalid_i,
    input logic [ NUM_HEADS-1:0][31:0] s_axis_tdata_i,
    input logic [ NUM_HEADS-1:0][ 3:0] s_axis_tuser_i,
    input logic [ NUM_HEADS-1:0]       m_axis_tready_i,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pwrite_i,
    input logic [APB_ADDR_W-1:0]       paddr_i,
    input logic [APB_DATA_W-1:0]       pwdata_i,
    input logic [           3:0]       pstrb_i,
    input logic [           2:0]       pprot_i
);

  logic [ NUM_HEADS-1:0]       s_axis_tready;
  logic [ NUM_HEADS-1:0]       m_axis_tvalid;
  logic [ NUM_HEADS-1:0][31:0] m_axis_tdata;
  logic [ NUM_HEADS-1:0][ 2:0] m_axis_tuser;
  logic [APB_DATA_W-1:0]       prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;

  bsu_hist_top #(
      .NUM_HEADS(NUM_HEADS),
      .GROUP    (GROUP),
      .BINS     (BINS),
      .ECHOES   (ECHOES),
      .MAX_COLS (MAX_COLS)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tuser_o (m_axis_tuser),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Every port is free. The .sby file cuts the lanes' outputs and the bank RAMs' read
  // data, which steer nothing in the word stream.
  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Scan inputs of every head
  // A task may check only heads FIRST to LAST, which keeps the induction of the largest
  // build short. The heads share nothing but the register file, whose shadow registers
  // are checked per head as well.
  logic [NUM_HEADS-1:0] words_legal;
  logic [NUM_HEADS-1:0] limit_in_range;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head_check
    bsu_hist_evict_feed #(
        .BINS  (BINS),
        .ECHOES(ECHOES)
    ) u_feed (
        .clk_i        (clk_i),
        .rst_ni       (u_top.rst_n),
        .scan_ready_i (u_top.g_head[h].scan_ready),
        .word_valid_i (u_top.g_head[h].word_valid),
        .word_first_i (u_top.g_head[h].word_first),
        .word_last_i  (u_top.g_head[h].word_last),
        .word_desc_i  (u_top.g_head[h].word_desc),
        .word_merged_i(u_top.g_head[h].word_merged),
        .take_stream_i(u_top.g_head[h].u_scan.take_stream),
        .words_legal_o(words_legal[h]),
        .limit_legal_o(limit_in_range[h])
    );

    always_comb begin
      if (u_top.rst_n && h >= FIRST && h <= LAST) begin
        a_words_legal : assert (words_legal[h]);
        a_limit_in_range : assert (limit_in_range[h]);
      end
    end
  end

  // Induction helpers
  // Every descriptor carries the committed configuration, so every one of them has its echo
  // limit in range, not only the kept ones. A seal in the hit FIFO always has its
  // descriptor in the descriptor FIFO, because both are pushed in the same cycle and popped
  // together. Induction needs that count spelled out.
  localparam int unsigned ADDR_W = $clog2(BINS);
  localparam int unsigned HIT_PTR_W = $clog2(HIT_FIFO_DEPTH);
  localparam int unsigned DESC_PTR_W = $clog2(DESC_FIFO_DEPTH);
  localparam int unsigned QUEUE_PTR_W = $clog2(GROUP_QUEUE_DEPTH);
  localparam int unsigned HIT_LEVEL_W = $clog2(HIT_FIFO_DEPTH + 1);
  localparam logic [ADDR_W-1:0] LAST_BIN = ADDR_W'(BINS - 1);
  localparam logic [2:0] SCAN_IDLE = 3'd0;
  localparam logic [2:0] SCAN_STREAM = 3'd1;
  localparam logic [2:0] SCAN_FINISH = 3'd5;

  function automatic logic limit_legal(input cfg_t cfg);
    return (cfg.echo_limit >= ECHO_LIMIT_W'(1)) && (cfg.echo_limit <= ECHO_LIMIT_W'(ECHOES));
  endfunction

  for (genvar h = FIRST; h <= LAST; h++) begin : g_helper
    logic                   rst_n;
    cfg_t                   shadow;
    cfg_t                   committed;
    logic                   in_frame;
    logic                   entry_stage;
    logic                   desc_stage;
    desc_t                  desc_stage_data;
    hit_entry_t             hit_slot        [HIT_FIFO_DEPTH];
    logic [HIT_PTR_W-1:0]   hit_read;
    logic [HIT_PTR_W-1:0]   hit_write;
    logic [HIT_LEVEL_W-1:0] hit_count;
    logic [HIT_LEVEL_W-1:0] hit_seals;
    desc_t                  desc_slot       [DESC_FIFO_DEPTH];
    logic [DESC_PTR_W-1:0]  desc_read;
    logic [DESC_PTR_W-1:0]  desc_write;
    logic [DESC_PTR_W:0]    desc_count;
    desc_t                  queue_desc      [GROUP_QUEUE_DEPTH];
    logic [FRAME_COUNT_W-1:0] queue_merged  [GROUP_QUEUE_DEPTH];
    logic [QUEUE_PTR_W-1:0] queue_read;
    logic [QUEUE_PTR_W-1:0] queue_write;
    logic [QUEUE_PTR_W-1:0] queue_tail;
    logic [QUEUE_PTR_W:0]   queue_count;
    logic                   queue_open;
    logic                   reading;
    logic [ADDR_W-1:0]      read_addr;
    logic                   data;
    logic [ADDR_W-1:0]      data_addr;
    logic                   out_valid;
    logic                   out_first;
    logic                   out_last;
    logic [2:0]             scan_state;
    logic [ADDR_W:0]        stream_bin;
    logic                   head_discard;
    logic                   busy;

    assign rst_n           = u_top.rst_n;
    assign shadow          = u_top.u_regfile.g_head[h].u_head.shadow_q;
    assign committed       = u_top.g_head[h].u_ingress.committed_q;
    assign in_frame        = u_top.g_head[h].u_ingress.in_frame;
    assign entry_stage     = u_top.g_head[h].u_ingress.entry_stage_q;
    assign desc_stage      = u_top.g_head[h].u_ingress.desc_stage_q;
    assign desc_stage_data = u_top.g_head[h].u_ingress.desc_stage_data_q;
    assign hit_slot        = u_top.g_head[h].u_ingress.u_hit_fifo.slots_q;
    assign hit_read        = u_top.g_head[h].u_ingress.u_hit_fifo.read_ptr_q;
    assign hit_write       = u_top.g_head[h].u_ingress.u_hit_fifo.write_ptr_q;
    assign hit_count       = u_top.g_head[h].u_ingress.u_hit_fifo.count_q;
    assign desc_slot       = u_top.g_head[h].u_ingress.u_desc_fifo.slots_q;
    assign desc_read       = u_top.g_head[h].u_ingress.u_desc_fifo.read_ptr_q;
    assign desc_write      = u_top.g_head[h].u_ingress.u_desc_fifo.write_ptr_q;
    assign desc_count      = u_top.g_head[h].u_ingress.u_desc_fifo.count_q;
    assign queue_desc      = u_top.g_head[h].u_accum.queue_desc_q;
    assign queue_merged    = u_top.g_head[h].u_accum.queue_merged_q;
    assign queue_read      = u_top.g_head[h].u_accum.queue_read_q;
    assign queue_write     = u_top.g_head[h].u_accum.queue_write_q;
    assign queue_tail      = u_top.g_head[h].u_accum.queue_tail;
    assign queue_count     = u_top.g_head[h].u_accum.queue_count_q;
    assign queue_open      = u_top.g_head[h].u_accum.queue_open_q;
    assign reading         = u_top.g_head[h].u_accum.reading_q;
    assign read_addr       = u_top.g_head[h].u_accum.read_addr_q;
    assign data            = u_top.g_head[h].u_accum.data_q;
    assign data_addr       = u_top.g_head[h].u_accum.data_addr_q;
    assign out_valid       = u_top.g_head[h].u_accum.out_valid_q;
    assign out_first       = u_top.g_head[h].u_accum.out_first_q;
    assign out_last        = u_top.g_head[h].u_accum.out_last_q;
    assign scan_state      = u_top.g_head[h].u_scan.state_q;
    assign stream_bin      = g_head_check[h].u_feed.stream_bin_q;
    assign head_discard    = queue_desc[queue_read].discard;
    assign busy            = reading || data || out_valid;

    // Seals waiting in the hit FIFO
    always_comb begin
      logic [HIT_PTR_W-1:0] offset;
      hit_seals = '0;
      for (int i = 0; i < HIT_FIFO_DEPTH; i++) begin
        offset = HIT_PTR_W'(i) - hit_read;
        if (HIT_LEVEL_W'(offset) < hit_count) begin
          hit_seals = hit_seals + HIT_LEVEL_W'(hit_slot[i].seal);
        end
      end
    end

    // Descriptors in flight
    always_comb begin
      if (rst_n && HELPERS) begin
        h_shadow_legal : assert (limit_legal(shadow));
        h_committed_legal : assert (limit_legal(committed));
        if (desc_stage) h_stage_legal : assert (limit_legal(desc_stage_data.cfg));
        h_stage_entry : assert (!desc_stage || entry_stage);
        h_hit_room : assert (32'(hit_count) + 32'(entry_stage) <= HIT_FIFO_DEPTH);
        h_desc_room : assert (32'(desc_count) + 32'(desc_stage) <= DESC_FIFO_DEPTH);
        if (in_frame) begin
          h_hit_frame_room : assert (32'(hit_count) + 32'(entry_stage) < HIT_FIFO_DEPTH);
          h_desc_frame_room : assert (32'(desc_count) + 32'(desc_stage) < DESC_FIFO_DEPTH);
        end
        h_hit_pointers : assert (hit_write == hit_read + HIT_PTR_W'(hit_count));
        h_desc_pointers : assert (desc_write == desc_read + DESC_PTR_W'(desc_count));
        h_queue_pointers : assert (queue_write == queue_read + QUEUE_PTR_W'(queue_count));
        h_seals_described : assert (hit_seals == HIT_LEVEL_W'(desc_count));
        h_queue_count : assert (32'(queue_count) <= GROUP_QUEUE_DEPTH);
        if (queue_open) begin
          h_queue_open : assert (queue_count != '0 && queue_desc[queue_tail].discard);
        end
      end
    end

    for (genvar i = 0; i < DESC_FIFO_DEPTH; i++) begin : g_desc_slot
      always_comb begin
        if (rst_n && HELPERS && 32'(DESC_PTR_W'(i - 32'(desc_read))) < 32'(desc_count)) begin
          h_desc_slot_legal : assert (limit_legal(desc_slot[i].cfg));
        end
      end
    end

    for (genvar i = 0; i < GROUP_QUEUE_DEPTH; i++) begin : g_queue_slot
      always_comb begin
        if (rst_n && HELPERS && 32'(QUEUE_PTR_W'(i - 32'(queue_read))) < 32'(queue_count)) begin
          h_queue_slot_legal : assert (limit_legal(queue_desc[i].cfg));
          if (!queue_desc[i].discard) h_queue_slot_unmerged : assert (queue_merged[i] == '0);
        end
      end
    end

    // Stream pipeline against the words already sent
    always_comb begin
      if (rst_n && HELPERS) begin
        h_scan_state : assert (scan_state <= SCAN_FINISH);
        if (busy) h_stream_queued : assert (queue_count != '0);
        if (reading || data) h_stream_kept : assert (!head_discard);
        if (scan_state != SCAN_IDLE && scan_state != SCAN_STREAM) h_scan_busy : assert (!busy);
        h_scan_stream : assert ((scan_state == SCAN_STREAM) == (stream_bin != '0));
        if ((reading || data) && stream_bin == '0 && !out_valid) begin
          h_scan_waits : assert (scan_state == SCAN_IDLE);
        end
        if (reading && !data) h_read_opens : assert (read_addr == '0 && !out_valid && stream_bin == '0);
        if (reading && data) h_read_next : assert (read_addr == data_addr + ADDR_W'(1));
        if (data && !out_valid) h_data_opens : assert (data_addr == '0 && stream_bin == '0);
        if (data && out_valid) begin
          h_data_next : assert (!head_discard && !out_last
                                && 32'(data_addr) == 32'(stream_bin) + 1);
        end
        if (data) h_data_last : assert (reading == (data_addr != LAST_BIN));
        if (out_valid && !data) h_out_closes : assert (out_last);
        if (out_valid && head_discard) h_out_discard : assert (!reading && !data && stream_bin == '0);
        if (!busy) h_idle_bin : assert (stream_bin == '0);
      end
    end
  end

  // Reachability
  always_comb begin
    if (u_top.rst_n) begin
      cover (u_top.g_head[NUM_HEADS-1].u_scan.take_stream);
      cover (u_top.g_head[NUM_HEADS-1].u_scan.take_first
             && u_top.g_head[NUM_HEADS-1].word_desc.discard);
    end
  end

endmodule
