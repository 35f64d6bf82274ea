// Engine use: no idle cycle with work pending, finals ahead of early work

module bsu_sched_idle_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned ECHOES        = 2,
    parameter int unsigned KERNEL_RADIUS = 2
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic [NUM_HEADS-1:0][                  WEIGHT_W-1:0] sched_weight_i,
    input logic [NUM_HEADS-1:0]                                 final_valid_i,
    input logic [NUM_HEADS-1:0][                    ECHOES-1:0] final_mask_i,
    input logic [NUM_HEADS-1:0]                                 early_valid_i,
    input logic [NUM_HEADS-1:0][                    ECHOES-1:0] early_mask_i,
    input logic [NUM_HEADS-1:0]                                 eof_valid_i,
    input logic [NUM_HEADS-1:0][$clog2(PIXEL_FIFO_DEPTH+1)-1:0] pixel_level_i
);

  logic                   seen;
  logic   [NUM_HEADS-1:0] final_valid;
  logic   [NUM_HEADS-1:0] early_valid;
  // The checks read only the control fields of the issue word.
  // verilator lint_off UNUSEDSIGNAL
  issue_t                 issue;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off PINCONNECTEMPTY
  // Only the valid inputs and the issue port matter here.
  bsu_sched_env #(
      .NUM_HEADS    (NUM_HEADS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_env (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sched_weight_i (sched_weight_i),
      .final_valid_i  (final_valid_i),
      .final_mask_i   (final_mask_i),
      .early_valid_i  (early_valid_i),
      .early_mask_i   (early_mask_i),
      .eof_valid_i    (eof_valid_i),
      .pixel_level_i  (pixel_level_i),
      .seen_o         (seen),
      .final_valid_o  (final_valid),
      .final_ready_o  (),
      .final_mask_o   (),
      .early_valid_o  (early_valid),
      .early_ready_o  (),
      .early_mask_o   (),
      .eof_valid_o    (),
      .eof_ready_o    (),
      .pixel_level_o  (),
      .issue_o        (issue),
      .eof_out_valid_o(),
      .eof_out_o      ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // A final is in progress from its first echo until its last one
  logic [NUM_HEADS-1:0] running_q;
  logic                 final_issue;
  logic                 early_issue;
  logic [NUM_HEADS-1:0] head_issue;

  always_comb begin
    final_issue = issue.valid && (issue.phase inside {PHASE_FINAL, PHASE_WHOLE});
    early_issue = issue.valid && (issue.phase inside {PHASE_EARLY0, PHASE_EARLY1});
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      head_issue[h] = issue.head == HEAD_W'(h);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
    end else if (seen) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (final_issue && head_issue[h]) running_q[h] <= !issue.last_echo;
      end
    end
  end

  // Checks on the previous cycle
  always_comb begin
    if (seen) begin
      // Work pending, one phase issued, and none without work
      if ((final_valid != '0) || (early_valid != '0)) assert (issue.valid);
      if (issue.valid) assert ((final_valid != '0) || (early_valid != '0));

      // Early work only when no final is presented
      if (early_issue) assert (final_valid == '0);

      // Never under the same head's final
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (early_issue && head_issue[h]) assert (!final_valid[h] && !running_q[h]);
      end

      // Early work held back by a final
      cover (final_issue && (early_valid != '0));
    end
  end

endmodule
