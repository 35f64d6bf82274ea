// Final jobs: wait bound, back-to-back echoes and the handshake on the last echo

module bsu_sched_final_check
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

  localparam int unsigned WAIT_BOUND = (NUM_HEADS - 1) * ECHOES;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);
  localparam phase_e FINAL_PHASE = (KERNEL_RADIUS == 1) ? PHASE_WHOLE : PHASE_FINAL;

  typedef logic [ECHOES-1:0] echo_mask_t;

  logic                       seen;
  logic       [NUM_HEADS-1:0] final_valid;
  logic       [NUM_HEADS-1:0] final_ready;
  echo_mask_t [NUM_HEADS-1:0] final_mask;
  // The checks read only the control fields of the issue word.
  // verilator lint_off UNUSEDSIGNAL
  issue_t                     issue;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off PINCONNECTEMPTY
  // The final checks need neither the early jobs nor the tokens on the output side.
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
      .final_ready_o  (final_ready),
      .final_mask_o   (final_mask),
      .early_valid_o  (),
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

  // Job progress as seen on the issue port
  logic       [NUM_HEADS-1:0]             carry_q;
  logic       [NUM_HEADS-1:0]             started_q;
  echo_mask_t [NUM_HEADS-1:0]             done_q;
  logic       [NUM_HEADS-1:0][WAIT_W-1:0] wait_q;

  logic       [NUM_HEADS-1:0]             new_job;
  logic       [NUM_HEADS-1:0]             held;
  logic       [NUM_HEADS-1:0]             hit;
  logic       [NUM_HEADS-1:0]             last;
  echo_mask_t [NUM_HEADS-1:0]             done;
  echo_mask_t [NUM_HEADS-1:0]             pick;
  logic       [NUM_HEADS-1:0][WAIT_W-1:0] waited;
  echo_mask_t                             issued_echo;

  always_comb begin
    issued_echo = '0;
    for (int unsigned e = 0; e < ECHOES; e++) begin
      issued_echo[e] = (issue.echo_index == ECHO_IDX_W'(e));
    end

    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      echo_mask_t left;
      new_job[h] = final_valid[h] && !carry_q[h];
      done[h] = new_job[h] ? '0 : done_q[h];
      waited[h] = new_job[h] ? '0 : wait_q[h];
      left = final_mask[h] & ~done[h];
      pick[h] = left & (~left + echo_mask_t'(1));
      last[h] = (left & ~pick[h]) == '0;
      hit[h]     = issue.valid && (issue.head == HEAD_W'(h)) &&
                   (issue.phase inside {PHASE_FINAL, PHASE_WHOLE});
      held[h] = final_valid[h] && !final_ready[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q   <= '0;
      started_q <= '0;
      done_q    <= '0;
      wait_q    <= '0;
    end else if (seen) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        carry_q[h] <= held[h];
        started_q[h] <= held[h] && (started_q[h] || hit[h]);
        done_q[h] <= held[h] ? (done[h] | (hit[h] ? issued_echo : '0)) : '0;
        if (!held[h] || started_q[h] || hit[h]) wait_q[h] <= '0;
        else if (waited[h] != '1) wait_q[h] <= waited[h] + WAIT_W'(1);
      end
    end
  end

  // Checks on the previous cycle
  always_comb begin
    if (seen) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        // Wait bound
        if (final_valid[h] && !started_q[h] && !hit[h]) assert (32'(waited[h]) < WAIT_BOUND);

        // Back to back once started
        if (started_q[h]) assert (hit[h]);

        // Each valid echo once, in order, the last one with the handshake
        if (hit[h]) begin
          assert (final_valid[h]);
          assert (issue.phase == FINAL_PHASE);
          assert (issued_echo == pick[h]);
          assert (issue.last_echo == last[h]);
          assert (issue.center.echo.valid);
        end
        assert (final_ready[h] == (hit[h] && last[h]));

        // Bound reached
        cover (final_valid[h] && hit[h] && (32'(waited[h]) == WAIT_BOUND));
      end
    end
  end

endmodule
