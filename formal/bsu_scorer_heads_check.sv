// Head numbers that reach the scorer's bank lookups

module bsu_scorer_heads_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 3,
    parameter int unsigned ECHOES        = 1,
    parameter int unsigned KERNEL_RADIUS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Scheduler inputs, all free
    input logic         [NUM_HEADS-1:0][                  WEIGHT_W-1:0]            sched_weight_i,
    input logic         [NUM_HEADS-1:0][$clog2(PIXEL_FIFO_DEPTH+1)-1:0]            pixel_level_i,
    input logic         [NUM_HEADS-1:0]                                            final_valid_i,
    input job_t         [NUM_HEADS-1:0]                                            final_job_i,
    input summary_t     [NUM_HEADS-1:0][                     LANES-1:0]            final_lanes_i,
    input center_word_t [NUM_HEADS-1:0][                    ECHOES-1:0]            final_echoes_i,
    input logic         [NUM_HEADS-1:0]                                            early_valid_i,
    input job_t         [NUM_HEADS-1:0]                                            early_job_i,
    input summary_t     [NUM_HEADS-1:0][                           1:0][LANES-1:0] early_lanes_i,
    input center_word_t [NUM_HEADS-1:0][                    ECHOES-1:0]            early_echoes_i,
    input logic         [NUM_HEADS-1:0]                                            eof_valid_i,
    input eof_t         [NUM_HEADS-1:0]                                            eof_i,

    input bank_cfg_t [NUM_HEADS-1:0][1:0] bank_i
);

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  issue_t issue;
  logic   eof_valid;
  eof_t   eof;

  // verilator lint_off PINCONNECTEMPTY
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
      .final_ready_o (),
      .final_job_i   (final_job_i),
      .final_lanes_i (final_lanes_i),
      .final_echoes_i(final_echoes_i),
      .early_valid_i (early_valid_i),
      .early_ready_o (),
      .early_job_i   (early_job_i),
      .early_lanes_i (early_lanes_i),
      .early_echoes_i(early_echoes_i),
      .eof_valid_i   (eof_valid_i),
      .eof_ready_o   (),
      .eof_i         (eof_i),
      .issue_o       (issue),
      .eof_valid_o   (eof_valid),
      .eof_o         (eof)
  );

  bsu_scorer #(
      .NUM_HEADS    (NUM_HEADS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_scorer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (issue),
      .eof_valid_i(eof_valid),
      .eof_i      (eof),
      .bank_i     (bank_i),
      .item_o     (),
      .eof_valid_o(),
      .eof_o      ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Every bank lookup takes its head from the issue word or from a stage tag
  always_comb begin
    if (rst_ni) begin
      assert (32'(issue.head) < NUM_HEADS);
      foreach (u_scorer.stage_tag_q[s]) assert (32'(u_scorer.stage_tag_q[s].head) < NUM_HEADS);
    end
  end

endmodule
