// Blooming suppressor top: per-head front ends, shared engine, shared egress.
// Every head has its own ingress, classifier with pixel FIFO and window former,
// all heads share the line-store macros, the scheduler, the scorer and the egress
// buffer, and one APB register file holds configuration and statistics.

`include "bsu_assert.svh"

module bsu_top
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned MAX_COLS      = 512,
    parameter int unsigned ECHOES        = 3,
    parameter int unsigned KERNEL_RADIUS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Head streams
    input  logic [NUM_HEADS-1:0]       s_axis_tvalid_i,
    output logic [NUM_HEADS-1:0]       s_axis_tready_o,
    input  logic [NUM_HEADS-1:0][31:0] s_axis_tdata_i,
    input  logic [NUM_HEADS-1:0][ 2:0] s_axis_tuser_i,

    // Record stream
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [63:0] m_axis_tdata_o,
    output logic        m_axis_tlast_o,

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

  localparam int unsigned SUMMARY_SLOTS = 2 * KERNEL_RADIUS;
  localparam int unsigned CENTER_SLOTS = KERNEL_RADIUS;
  localparam int unsigned LS_WORD_W = SUMMARY_SLOTS * SUMMARY_W + CENTER_SLOTS * ECHOES * CENTER_W;
  localparam int unsigned LEVEL_W = $clog2(PIXEL_FIFO_DEPTH + 1);

  // Build checks
  initial begin
    if (NUM_HEADS < 1 || NUM_HEADS > MAX_HEADS) $fatal(1, "NUM_HEADS out of range");
    if (MAX_COLS < 64 || MAX_COLS > MAX_COLS_LIMIT) $fatal(1, "MAX_COLS out of range");
    if (ECHOES < 1 || ECHOES > MAX_ECHOES) $fatal(1, "ECHOES out of range");
    if (KERNEL_RADIUS < 1 || KERNEL_RADIUS > 2) $fatal(1, "KERNEL_RADIUS out of range");
  end

  logic rst_n;

  bsu_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Handshake outputs held low in reset
  // A flop behind the synchronizer that powers up set is only cleared at the first
  // clock edge, so we gate the handshake outputs with the reset as well.
  logic [NUM_HEADS-1:0] head_tready;
  logic                 egress_tvalid;
  logic                 egress_tlast;
  logic                 regfile_pready;
  logic                 regfile_irq;

  assign s_axis_tready_o = head_tready & {NUM_HEADS{rst_n}};
  assign m_axis_tvalid_o = egress_tvalid && rst_n;
  assign m_axis_tlast_o  = egress_tlast && egress_tvalid && rst_n;
  assign pready_o        = regfile_pready && rst_n;
  assign irq_o           = regfile_irq && rst_n;

  // Register file connections
  head_ctrl_t   [NUM_HEADS-1:0]                            head_ctrl;
  logic         [NUM_HEADS-1:0]                            commit;
  geom_t        [NUM_HEADS-1:0]                            geom_next;
  class_cfg_t   [NUM_HEADS-1:0]                            class_cfg;
  logic         [NUM_HEADS-1:0]                            start_load;
  geom_t        [NUM_HEADS-1:0]                            start_geom;
  logic         [NUM_HEADS-1:0]                            bank_load;
  logic         [NUM_HEADS-1:0]                            bank_load_parity;
  bank_cfg_t    [NUM_HEADS-1:0][           1:0]            bank_cfg;
  logic         [NUM_HEADS-1:0]                            err_valid;
  cause_e       [NUM_HEADS-1:0]                            err_cause;
  logic         [NUM_HEADS-1:0][ECHO_CNT_W-1:0]            discard_count;
  logic         [NUM_HEADS-1:0][           1:0]            ingress_status;
  logic                                                    pub_valid;
  eof_t                                                    pub_eof;
  logic         [NUM_HEADS-1:0]                            drop_valid;
  logic         [NUM_HEADS-1:0][ECHO_CNT_W-1:0]            drop_records;

  // Pixel FIFO levels and former to scheduler
  logic         [NUM_HEADS-1:0][   LEVEL_W-1:0]            pixel_level;
  logic         [NUM_HEADS-1:0]                            final_valid;
  logic         [NUM_HEADS-1:0]                            final_ready;
  job_t         [NUM_HEADS-1:0]                            final_job;
  summary_t     [NUM_HEADS-1:0][     LANES-1:0]            final_lanes;
  center_word_t [NUM_HEADS-1:0][    ECHOES-1:0]            final_echoes;
  logic         [NUM_HEADS-1:0]                            early_valid;
  logic         [NUM_HEADS-1:0]                            early_ready;
  job_t         [NUM_HEADS-1:0]                            early_job;
  summary_t     [NUM_HEADS-1:0][           1:0][LANES-1:0] early_lanes;
  center_word_t [NUM_HEADS-1:0][    ECHOES-1:0]            early_echoes;
  logic         [NUM_HEADS-1:0]                            former_eof_valid;
  logic         [NUM_HEADS-1:0]                            former_eof_ready;
  eof_t         [NUM_HEADS-1:0]                            former_eof;

  // Line store ports
  logic         [NUM_HEADS-1:0]                            ls_req;
  logic         [NUM_HEADS-1:0]                            ls_we;
  logic         [NUM_HEADS-1:0][     COL_W-1:0]            ls_addr;
  logic         [NUM_HEADS-1:0][ LS_WORD_W-1:0]            ls_wdata;
  logic         [NUM_HEADS-1:0][ LS_WORD_W-1:0]            ls_wmask;
  logic         [NUM_HEADS-1:0]                            ls_gnt;
  logic         [NUM_HEADS-1:0]                            ls_rvalid;
  logic         [NUM_HEADS-1:0][ LS_WORD_W-1:0]            ls_rdata;

  // Engine
  issue_t                                                  issue;
  logic                                                    sched_eof_valid;
  eof_t                                                    sched_eof;
  score_item_t                                             score_item;
  logic                                                    score_eof_valid;
  eof_t                                                    score_eof;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    ingress_beat_t              beat;
    logic                       beat_valid;
    logic                       abort_valid;
    cause_e                     abort_cause;
    logic                       pixel_room;
    logic                       pix_valid;
    logic                       pix_ready;
    pixel_hdr_t                 pix_hdr;
    center_word_t  [ECHOES-1:0] pix_echoes;

    bsu_ingress #(
        .HEAD         (h),
        .ECHOES       (ECHOES),
        .KERNEL_RADIUS(KERNEL_RADIUS)
    ) u_ingress (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .s_axis_tvalid_i(s_axis_tvalid_i[h]),
        .s_axis_tready_o(head_tready[h]),
        .s_axis_tdata_i (s_axis_tdata_i[h]),
        .s_axis_tuser_i (s_axis_tuser_i[h]),
        .enable_i       (head_ctrl[h].enable),
        .geom_next_i    (geom_next[h]),
        .commit_o       (commit[h]),
        .pixel_room_i   (pixel_room),
        .beat_valid_o   (beat_valid),
        .beat_o         (beat),
        .abort_valid_o  (abort_valid),
        .abort_cause_o  (abort_cause),
        .err_valid_o    (err_valid[h]),
        .err_cause_o    (err_cause[h]),
        .discard_count_o(discard_count[h]),
        .status_o       (ingress_status[h])
    );

    bsu_classifier #(
        .ECHOES(ECHOES)
    ) u_classifier (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .beat_valid_i (beat_valid),
        .beat_i       (beat),
        .abort_valid_i(abort_valid),
        .abort_cause_i(abort_cause),
        .cfg_i        (class_cfg[h]),
        .pixel_room_o (pixel_room),
        .pixel_level_o(pixel_level[h]),
        .pix_valid_o  (pix_valid),
        .pix_ready_i  (pix_ready),
        .pix_hdr_o    (pix_hdr),
        .pix_echoes_o (pix_echoes)
    );

    bsu_window_former #(
        .NUM_HEADS    (NUM_HEADS),
        .HEAD         (h),
        .MAX_COLS     (MAX_COLS),
        .ECHOES       (ECHOES),
        .KERNEL_RADIUS(KERNEL_RADIUS),
        .LS_WORD_W    (LS_WORD_W)
    ) u_former (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .pix_valid_i       (pix_valid),
        .pix_ready_o       (pix_ready),
        .pix_hdr_i         (pix_hdr),
        .pix_echoes_i      (pix_echoes),
        .ls_req_o          (ls_req[h]),
        .ls_we_o           (ls_we[h]),
        .ls_addr_o         (ls_addr[h]),
        .ls_wdata_o        (ls_wdata[h]),
        .ls_wmask_o        (ls_wmask[h]),
        .ls_gnt_i          (ls_gnt[h]),
        .ls_rvalid_i       (ls_rvalid[h]),
        .ls_rdata_i        (ls_rdata[h]),
        .bank_i            (bank_cfg[h]),
        .start_load_o      (start_load[h]),
        .start_geom_i      (start_geom[h]),
        .bank_load_o       (bank_load[h]),
        .bank_load_parity_o(bank_load_parity[h]),
        .final_valid_o     (final_valid[h]),
        .final_ready_i     (final_ready[h]),
        .final_job_o       (final_job[h]),
        .final_lanes_o     (final_lanes[h]),
        .final_echoes_o    (final_echoes[h]),
        .early_valid_o     (early_valid[h]),
        .early_ready_i     (early_ready[h]),
        .early_job_o       (early_job[h]),
        .early_lanes_o     (early_lanes[h]),
        .early_echoes_o    (early_echoes[h]),
        .eof_valid_o       (former_eof_valid[h]),
        .eof_ready_i       (former_eof_ready[h]),
        .eof_o             (former_eof[h]),
        .eof_done_i        (score_eof_valid && (score_eof.head == HEAD_W'(h))),
        .eof_done_parity_i (score_eof.parity),
        .eof_done_work_i   (score_eof.had_work)
    );

    // Commit checks
`ifndef BSU_ASSERTIONS_OFF
    bsu_commit_check #(
        .HEAD(h)
    ) u_commit_check (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .psel_i            (psel_i),
        .penable_i         (penable_i),
        .pwrite_i          (pwrite_i),
        .paddr_i           (paddr_i),
        .pready_i          (pready_o),
        .arm_i             (u_regfile.g_head[h].u_head.arm_q),
        .shadow_class_i    (u_regfile.g_head[h].u_head.shadow_class_q),
        .shadow_bank_i     (u_regfile.g_head[h].u_head.shadow_bank_q),
        .committed_class_i (class_cfg[h]),
        .committed_bank_i  (u_regfile.g_head[h].u_head.committed_bank_q),
        .bank_i            (bank_cfg[h]),
        .commit_i          (commit[h]),
        .beat_valid_i      (beat_valid),
        .last_col_i        (u_ingress.last_col_q),
        .last_row_i        (u_ingress.last_row_q),
        .pix_valid_i       (pix_valid),
        .pix_ready_i       (pix_ready),
        .pix_hdr_i         (pix_hdr),
        .start_load_i      (start_load[h]),
        .start_parity_i    (!u_former.parity_q),
        .bank_load_i       (bank_load[h]),
        .bank_load_parity_i(bank_load_parity[h]),
        .final_valid_i     (final_valid[h]),
        .final_ready_i     (final_ready[h]),
        .final_job_i       (final_job[h]),
        .early_valid_i     (early_valid[h]),
        .early_ready_i     (early_ready[h]),
        .early_job_i       (early_job[h]),
        .eof_valid_i       (former_eof_valid[h]),
        .eof_ready_i       (former_eof_ready[h]),
        .eof_i             (former_eof[h]),
        .eof_done_i        (score_eof_valid && (score_eof.head == HEAD_W'(h))),
        .done_eof_i        (score_eof)
    );
`endif
  end

  bsu_line_store #(
      .NUM_HEADS(NUM_HEADS),
      .MAX_COLS (MAX_COLS),
      .WORD_W   (LS_WORD_W)
  ) u_line_store (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .req_i   (ls_req),
      .we_i    (ls_we),
      .addr_i  (ls_addr),
      .wdata_i (ls_wdata),
      .wmask_i (ls_wmask),
      .gnt_o   (ls_gnt),
      .rvalid_o(ls_rvalid),
      .rdata_o (ls_rdata)
  );

  logic [NUM_HEADS-1:0][  WEIGHT_W-1:0] sched_weight;
  logic [NUM_HEADS-1:0][  WEIGHT_W-1:0] egress_weight;
  logic [NUM_HEADS-1:0][PAGE_CNT_W-1:0] pool_share;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_ctrl
    assign sched_weight[h]  = head_ctrl[h].sched_weight;
    assign egress_weight[h] = head_ctrl[h].egress_weight;
    assign pool_share[h]    = head_ctrl[h].pool_share;
  end

  bsu_scheduler #(
      .NUM_HEADS    (NUM_HEADS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_scheduler (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .sched_weight_i(sched_weight),
      .pixel_level_i (pixel_level),
      .final_valid_i (final_valid),
      .final_ready_o (final_ready),
      .final_job_i   (final_job),
      .final_lanes_i (final_lanes),
      .final_echoes_i(final_echoes),
      .early_valid_i (early_valid),
      .early_ready_o (early_ready),
      .early_job_i   (early_job),
      .early_lanes_i (early_lanes),
      .early_echoes_i(early_echoes),
      .eof_valid_i   (former_eof_valid),
      .eof_ready_o   (former_eof_ready),
      .eof_i         (former_eof),
      .issue_o       (issue),
      .eof_valid_o   (sched_eof_valid),
      .eof_o         (sched_eof)
  );

  bsu_scorer #(
      .NUM_HEADS    (NUM_HEADS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_scorer (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .issue_i    (issue),
      .eof_valid_i(sched_eof_valid),
      .eof_i      (sched_eof),
      .bank_i     (bank_cfg),
      .item_o     (score_item),
      .eof_valid_o(score_eof_valid),
      .eof_o      (score_eof)
  );

  bsu_egress #(
      .NUM_HEADS(NUM_HEADS),
      .ECHOES   (ECHOES)
  ) u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .item_i         (score_item),
      .eof_valid_i    (score_eof_valid),
      .eof_i          (score_eof),
      .egress_weight_i(egress_weight),
      .pool_share_i   (pool_share),
      .m_axis_tvalid_o(egress_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (egress_tlast),
      .pub_valid_o    (pub_valid),
      .pub_eof_o      (pub_eof),
      .drop_valid_o   (drop_valid),
      .drop_records_o (drop_records)
  );

  bsu_regfile #(
      .NUM_HEADS    (NUM_HEADS),
      .MAX_COLS     (MAX_COLS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_regfile (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (regfile_pready),
      .pslverr_o         (pslverr_o),
      .irq_o             (regfile_irq),
      .ctrl_o            (head_ctrl),
      .commit_i          (commit),
      .geom_next_o       (geom_next),
      .class_cfg_o       (class_cfg),
      .start_load_i      (start_load),
      .start_geom_o      (start_geom),
      .bank_load_i       (bank_load),
      .bank_load_parity_i(bank_load_parity),
      .bank_o            (bank_cfg),
      .err_valid_i       (err_valid),
      .err_cause_i       (err_cause),
      .discard_count_i   (discard_count),
      .ingress_status_i  (ingress_status),
      .pub_valid_i       (pub_valid),
      .pub_eof_i         (pub_eof),
      .drop_valid_i      (drop_valid),
      .drop_records_i    (drop_records)
  );

  // Top-level protocol checks
  `BSU_ASSERT(a_m_axis_hold, (m_axis_tvalid_o && !m_axis_tready_i) |=> (m_axis_tvalid_o && $stable
                             (m_axis_tdata_o) && $stable(m_axis_tlast_o)), clk_i, rst_n)
  `BSU_ASSERT(a_m_axis_tlast, m_axis_tvalid_o |-> (m_axis_tlast_o == m_axis_tdata_o[63]), clk_i,
              rst_n)
  `BSU_ASSERT(a_irq_known, !$isunknown(irq_o), clk_i, rst_n)

endmodule
