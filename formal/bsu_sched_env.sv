// Scheduler under the window formers' contract, seen one cycle late

module bsu_sched_env
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned ECHOES        = 2,
    parameter int unsigned KERNEL_RADIUS = 2,
    parameter int unsigned WEIGHT_MAX    = 15,
    // Clear to let SCHED_WEIGHT change in any cycle
    parameter bit          WEIGHT_HOLD   = 1'b1,
    parameter int unsigned LEVEL_W       = $clog2(PIXEL_FIFO_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Free inputs
    input logic [NUM_HEADS-1:0][WEIGHT_W-1:0] sched_weight_i,
    input logic [NUM_HEADS-1:0]               final_valid_i,
    input logic [NUM_HEADS-1:0][  ECHOES-1:0] final_mask_i,
    input logic [NUM_HEADS-1:0]               early_valid_i,
    input logic [NUM_HEADS-1:0][  ECHOES-1:0] early_mask_i,
    input logic [NUM_HEADS-1:0]               eof_valid_i,
    input logic [NUM_HEADS-1:0][ LEVEL_W-1:0] pixel_level_i,

    // Handshakes of the previous cycle
    output logic                              seen_o,
    output logic [NUM_HEADS-1:0]              final_valid_o,
    output logic [NUM_HEADS-1:0]              final_ready_o,
    output logic [NUM_HEADS-1:0][ ECHOES-1:0] final_mask_o,
    output logic [NUM_HEADS-1:0]              early_valid_o,
    output logic [NUM_HEADS-1:0]              early_ready_o,
    output logic [NUM_HEADS-1:0][ ECHOES-1:0] early_mask_o,
    output logic [NUM_HEADS-1:0]              eof_valid_o,
    output logic [NUM_HEADS-1:0]              eof_ready_o,
    output logic [NUM_HEADS-1:0][LEVEL_W-1:0] pixel_level_o,

    // Scheduler outputs, registered, so they hold the previous cycle's decisions
    output issue_t issue_o,
    output logic   eof_out_valid_o,
    output eof_t   eof_out_o
);

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Scheduler inputs. Only the echo valid bits steer the scheduler, so the
  // rest of every payload is tied to zero to keep the model small.
  logic         [NUM_HEADS-1:0]                        final_ready;
  logic         [NUM_HEADS-1:0]                        early_ready;
  logic         [NUM_HEADS-1:0]                        eof_ready;
  job_t         [NUM_HEADS-1:0]                        job;
  summary_t     [NUM_HEADS-1:0][ LANES-1:0]            final_lanes;
  summary_t     [NUM_HEADS-1:0][       1:0][LANES-1:0] early_lanes;
  center_word_t [NUM_HEADS-1:0][ECHOES-1:0]            final_echoes;
  center_word_t [NUM_HEADS-1:0][ECHOES-1:0]            early_echoes;
  eof_t         [NUM_HEADS-1:0]                        eof;

  always_comb begin
    job          = '0;
    final_lanes  = '0;
    early_lanes  = '0;
    final_echoes = '0;
    early_echoes = '0;
    eof          = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      for (int unsigned e = 0; e < ECHOES; e++) begin
        final_echoes[h][e].echo.valid = final_mask_i[h][e];
        early_echoes[h][e].echo.valid = early_mask_i[h][e];
      end
      eof[h].head = HEAD_W'(h);
    end
  end

  bsu_scheduler #(
      .NUM_HEADS    (NUM_HEADS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_scheduler (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sched_weight_i(sched_weight_i),
      .pixel_level_i (pixel_level_i),
      .final_valid_i (final_valid_i),
      .final_ready_o (final_ready),
      .final_job_i   (job),
      .final_lanes_i (final_lanes),
      .final_echoes_i(final_echoes),
      .early_valid_i (early_valid_i),
      .early_ready_o (early_ready),
      .early_job_i   (job),
      .early_lanes_i (early_lanes),
      .early_echoes_i(early_echoes),
      .eof_valid_i   (eof_valid_i),
      .eof_ready_o   (eof_ready),
      .eof_i         (eof),
      .issue_o       (issue_o),
      .eof_valid_o   (eof_out_valid_o),
      .eof_o         (eof_out_o)
  );

  // Previous cycle
  logic [NUM_HEADS-1:0][WEIGHT_W-1:0] weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_o        <= 1'b0;
      weight_q      <= '0;
      final_valid_o <= '0;
      final_ready_o <= '0;
      final_mask_o  <= '0;
      early_valid_o <= '0;
      early_ready_o <= '0;
      early_mask_o  <= '0;
      eof_valid_o   <= '0;
      eof_ready_o   <= '0;
      pixel_level_o <= '0;
    end else begin
      seen_o        <= 1'b1;
      weight_q      <= sched_weight_i;
      final_valid_o <= final_valid_i;
      final_ready_o <= final_ready;
      final_mask_o  <= final_mask_i;
      early_valid_o <= early_valid_i;
      early_ready_o <= early_ready;
      early_mask_o  <= early_mask_i;
      eof_valid_o   <= eof_valid_i;
      eof_ready_o   <= eof_ready;
      pixel_level_o <= pixel_level_i;
    end
  end

  // Former contract
  logic [NUM_HEADS-1:0] final_held;
  logic [NUM_HEADS-1:0] early_held;
  logic [NUM_HEADS-1:0] eof_held;

  assign final_held = seen_o ? final_valid_o & ~final_ready_o : '0;
  assign early_held = seen_o ? early_valid_o & ~early_ready_o : '0;
  assign eof_held   = seen_o ? eof_valid_o & ~eof_ready_o : '0;

  always_comb begin
    if (!started_q) assume (!rst_ni);

    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      // Held until taken
      if (final_held[h]) assume (final_valid_i[h] && (final_mask_i[h] == final_mask_o[h]));
      if (early_held[h]) assume (early_valid_i[h] && (early_mask_i[h] == early_mask_o[h]));
      if (eof_held[h]) assume (eof_valid_i[h]);

      // At least one valid echo
      if (final_valid_i[h]) assume (final_mask_i[h] != '0);
      if (early_valid_i[h]) assume (early_mask_i[h] != '0);

      // Window order: a column step presents its final and early together,
      // and the next step waits until both were taken.
      if (early_valid_i[h] && !early_held[h]) assume (!final_held[h]);
      if (final_valid_i[h] && !final_held[h]) assume (!early_held[h]);

      // Register range, or less where a proof needs it. At the full range the
      // upper limit is always met.
      // verilator lint_off CMPCONST
      assume ((sched_weight_i[h] != '0) && (32'(sched_weight_i[h]) <= WEIGHT_MAX));
      // verilator lint_on CMPCONST
    end

    if (seen_o && WEIGHT_HOLD) assume (sched_weight_i == weight_q);
    if (KERNEL_RADIUS == 1) assume (early_valid_i == '0);
  end

endmodule
