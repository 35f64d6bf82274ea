// Histogram engine top: one independent pipeline per head and a shared register file.
// Each head's photon beats pass the ingress and its hit FIFO into the accumulator's
// two banks; a sealed bank is read bin by bin by the scan, whose echo lists the echo
// stage turns into beats in the suppressor's ingress format. Heads share nothing but
// the register file.

`include "bsu_assert.svh"

module bsu_hist_top
  import bsu_hist_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned GROUP     = 16,
    parameter int unsigned BINS      = 512,
    parameter int unsigned ECHOES    = 3,
    parameter int unsigned MAX_COLS  = 512
) (
    input logic clk_i,
    input logic rst_ni,

    // Photon streams
    input  logic [NUM_HEADS-1:0]       s_axis_tvalid_i,
    output logic [NUM_HEADS-1:0]       s_axis_tready_o,
    input  logic [NUM_HEADS-1:0][31:0] s_axis_tdata_i,
    input  logic [NUM_HEADS-1:0][ 3:0] s_axis_tuser_i,

    // Echo streams
    output logic [NUM_HEADS-1:0]       m_axis_tvalid_o,
    input  logic [NUM_HEADS-1:0]       m_axis_tready_i,
    output logic [NUM_HEADS-1:0][31:0] m_axis_tdata_o,
    output logic [NUM_HEADS-1:0][ 2:0] m_axis_tuser_o,

    // Configuration
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o
);

  // Build checks
  initial begin
    if (NUM_HEADS < 1 || NUM_HEADS > MAX_HEADS) $fatal(1, "NUM_HEADS out of range");
    if (GROUP != 8 && GROUP != 16 && GROUP != 32) $fatal(1, "GROUP must be 8, 16 or 32");
    if (BINS != 256 && BINS != 512 && BINS != 1024) $fatal(1, "BINS must be 256, 512 or 1024");
    if (BINS > 32 * GROUP) $fatal(1, "BINS must be at most 32 x GROUP");
    if (ECHOES < 1 || ECHOES > MAX_ECHOES) $fatal(1, "ECHOES out of range");
    if (MAX_COLS < 64 || MAX_COLS > MAX_COLS_LIMIT) $fatal(1, "MAX_COLS out of range");
    if (MAX_COLS % GROUP != 0) $fatal(1, "MAX_COLS must be a multiple of GROUP");
  end

  logic rst_n;

  bsu_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Register file links
  logic         [NUM_HEADS-1:0]                    head_enable;
  cfg_t         [NUM_HEADS-1:0]                    head_shadow;
  logic         [NUM_HEADS-1:0]                    head_arm;
  logic         [NUM_HEADS-1:0]                    head_commit;
  logic         [NUM_HEADS-1:0]                    head_event_valid;
  cause_e       [NUM_HEADS-1:0]                    head_event_cause;
  logic         [NUM_HEADS-1:0]                    head_in_frame;
  logic         [NUM_HEADS-1:0]                    head_discarding;
  logic         [NUM_HEADS-1:0]                    head_publish;
  logic         [NUM_HEADS-1:0][FRAME_COUNT_W-1:0] head_frames;
  frame_stats_t [NUM_HEADS-1:0]                    head_stats;

  // Handshake outputs held low in reset
  // A flop behind the synchronizer that powers up set is only cleared at the first
  // clock edge, so we gate the handshake outputs with the reset as well.
  logic         [NUM_HEADS-1:0]                    head_tready;
  logic         [NUM_HEADS-1:0]                    head_tvalid;
  logic                                            regfile_pready;
  logic                                            regfile_irq;

  assign s_axis_tready_o = head_tready & {NUM_HEADS{rst_n}};
  assign m_axis_tvalid_o = head_tvalid & {NUM_HEADS{rst_n}};
  assign pready_o        = regfile_pready && rst_n;
  assign irq_o           = regfile_irq && rst_n;

  // Head pipelines
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    logic                                         entry_valid;
    hit_entry_t                                   entry;
    logic                                         entry_pop;
    desc_t                                        entry_desc;
    logic                                         scan_ready;
    logic                                         word_valid;
    logic                                         word_first;
    logic                                         word_last;
    logic       [        GROUP-1:0][HCOUNT_W-1:0] word;
    desc_t                                        word_desc;
    logic       [FRAME_COUNT_W-1:0]               word_merged;
    logic                                         item_valid;
    logic                                         item_ready;
    item_t                                        item;
    desc_t                                        group_desc;
    logic       [FRAME_COUNT_W-1:0]               group_merged;
    logic       [      EVICT_W-1:0]               group_evicted;
    out_beat_t                                    out_beat;
    out_user_t                                    out_user;

    bsu_hist_ingress #(
        .GROUP   (GROUP),
        .BINS    (BINS),
        .ECHOES  (ECHOES),
        .MAX_COLS(MAX_COLS)
    ) u_ingress (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .s_axis_tvalid_i(s_axis_tvalid_i[h]),
        .s_axis_tready_o(head_tready[h]),
        .s_axis_tdata_i (in_beat_t'(s_axis_tdata_i[h])),
        .s_axis_tuser_i (in_user_t'(s_axis_tuser_i[h])),
        .enable_i       (head_enable[h]),
        .shadow_i       (head_shadow[h]),
        .arm_i          (head_arm[h]),
        .commit_o       (head_commit[h]),
        .event_valid_o  (head_event_valid[h]),
        .event_cause_o  (head_event_cause[h]),
        .in_frame_o     (head_in_frame[h]),
        .discarding_o   (head_discarding[h]),
        .entry_valid_o  (entry_valid),
        .entry_o        (entry),
        .entry_desc_o   (entry_desc),
        .entry_pop_i    (entry_pop)
    );

    bsu_hist_accum #(
        .GROUP(GROUP),
        .BINS (BINS)
    ) u_accum (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .entry_valid_i(entry_valid),
        .entry_i      (entry),
        .entry_desc_i (entry_desc),
        .entry_pop_o  (entry_pop),
        .scan_ready_i (scan_ready),
        .word_valid_o (word_valid),
        .word_first_o (word_first),
        .word_last_o  (word_last),
        .word_o       (word),
        .word_desc_o  (word_desc),
        .word_merged_o(word_merged)
    );

    bsu_hist_scan #(
        .GROUP (GROUP),
        .BINS  (BINS),
        .ECHOES(ECHOES)
    ) u_scan (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .scan_ready_o   (scan_ready),
        .word_valid_i   (word_valid),
        .word_first_i   (word_first),
        .word_last_i    (word_last),
        .word_i         (word),
        .word_desc_i    (word_desc),
        .word_merged_i  (word_merged),
        .item_valid_o   (item_valid),
        .item_ready_i   (item_ready),
        .item_o         (item),
        .group_desc_o   (group_desc),
        .group_merged_o (group_merged),
        .group_evicted_o(group_evicted)
    );

    bsu_hist_echo #(
        .GROUP (GROUP),
        .BINS  (BINS),
        .ECHOES(ECHOES)
    ) u_echo (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .item_valid_i   (item_valid),
        .item_ready_o   (item_ready),
        .item_i         (item),
        .group_desc_i   (group_desc),
        .group_merged_i (group_merged),
        .group_evicted_i(group_evicted),
        .m_axis_tvalid_o(head_tvalid[h]),
        .m_axis_tready_i(m_axis_tready_i[h]),
        .m_axis_tdata_o (out_beat),
        .m_axis_tuser_o (out_user),
        .publish_o      (head_publish[h]),
        .frames_o       (head_frames[h]),
        .stats_o        (head_stats[h])
    );

    assign m_axis_tdata_o[h] = out_beat;
    assign m_axis_tuser_o[h] = out_user;
  end

  bsu_hist_regfile #(
      .NUM_HEADS(NUM_HEADS),
      .GROUP    (GROUP),
      .BINS     (BINS),
      .ECHOES   (ECHOES),
      .MAX_COLS (MAX_COLS)
  ) u_regfile (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (regfile_pready),
      .pslverr_o    (pslverr_o),
      .irq_o        (regfile_irq),
      .enable_o     (head_enable),
      .shadow_o     (head_shadow),
      .arm_o        (head_arm),
      .commit_i     (head_commit),
      .event_valid_i(head_event_valid),
      .event_cause_i(head_event_cause),
      .in_frame_i   (head_in_frame),
      .discarding_i (head_discarding),
      .publish_i    (head_publish),
      .frames_i     (head_frames),
      .stats_i      (head_stats)
  );

  `BSU_ASSERT_KNOWN(a_tready_known, s_axis_tready_o, clk_i, rst_n)
  `BSU_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o, clk_i, rst_n)
  `BSU_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_n)

endmodule
