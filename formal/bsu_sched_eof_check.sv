// End-of-frame tokens: a token leaves behind every phase of its head's earlier jobs

module bsu_sched_eof_check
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

  localparam int unsigned HEAD_IDX_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1;
  // Phase counts carry one spare bit, so an extra phase shows as a count that
  // does not return to zero instead of wrapping.
  localparam int unsigned PHASES_W = $clog2(2 * ECHOES + 1) + 1;

  typedef logic [ECHOES-1:0] echo_mask_t;
  typedef logic [PHASES_W-1:0] phases_t;

  logic                       seen;
  logic       [NUM_HEADS-1:0] final_valid;
  logic       [NUM_HEADS-1:0] final_ready;
  echo_mask_t [NUM_HEADS-1:0] final_mask;
  logic       [NUM_HEADS-1:0] early_valid;
  logic       [NUM_HEADS-1:0] early_ready;
  echo_mask_t [NUM_HEADS-1:0] early_mask;
  logic       [NUM_HEADS-1:0] eof_valid;
  logic       [NUM_HEADS-1:0] eof_ready;
  // The checks read only the control fields of the issue word and the token head.
  // verilator lint_off UNUSEDSIGNAL
  issue_t                     issue;
  logic                       eof_out_valid;
  eof_t                       eof_out;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off PINCONNECTEMPTY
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
      .early_valid_o  (early_valid),
      .early_ready_o  (early_ready),
      .early_mask_o   (early_mask),
      .eof_valid_o    (eof_valid),
      .eof_ready_o    (eof_ready),
      .pixel_level_o  (),
      .issue_o        (issue),
      .eof_out_valid_o(eof_out_valid),
      .eof_out_o      (eof_out)
  );
  // verilator lint_on PINCONNECTEMPTY

  function automatic phases_t echo_count(input echo_mask_t mask);
    phases_t count;
    count = '0;
    for (int unsigned e = 0; e < ECHOES; e++) count += phases_t'(mask[e]);
    return count;
  endfunction

  // Phases still to issue for presented jobs, and those owed to a waiting token
  logic    [NUM_HEADS-1:0] final_carry_q;
  logic    [NUM_HEADS-1:0] early_carry_q;
  logic    [NUM_HEADS-1:0] eof_carry_q;
  phases_t [NUM_HEADS-1:0] final_left_q;
  phases_t [NUM_HEADS-1:0] early_left_q;
  phases_t [NUM_HEADS-1:0] final_owed_q;
  phases_t [NUM_HEADS-1:0] early_owed_q;
  logic    [NUM_HEADS-1:0] behind_q;

  logic    [NUM_HEADS-1:0] final_hit;
  logic    [NUM_HEADS-1:0] early_hit;
  phases_t [NUM_HEADS-1:0] final_left;
  phases_t [NUM_HEADS-1:0] early_left;
  phases_t [NUM_HEADS-1:0] final_owed;
  phases_t [NUM_HEADS-1:0] early_owed;
  logic    [NUM_HEADS-1:0] token_new;
  logic    [NUM_HEADS-1:0] waiting;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      final_hit[h] = issue.valid && (issue.head == HEAD_W'(h)) &&
                     (issue.phase inside {PHASE_FINAL, PHASE_WHOLE});
      early_hit[h] = issue.valid && (issue.head == HEAD_W'(h)) &&
                     (issue.phase inside {PHASE_EARLY0, PHASE_EARLY1});

      // A new job adds its phases, counted before this cycle's issue
      final_left[h] = final_left_q[h];
      if (final_valid[h] && !final_carry_q[h]) final_left[h] += echo_count(final_mask[h]);
      early_left[h] = early_left_q[h];
      if (early_valid[h] && !early_carry_q[h]) early_left[h] += 2 * echo_count(early_mask[h]);

      // A new token owes every phase presented up to and including its first cycle
      token_new[h]  = eof_valid[h] && !eof_carry_q[h];
      waiting[h]    = eof_valid[h] && !eof_ready[h];
      final_owed[h] = token_new[h] ? final_left[h] : final_owed_q[h];
      early_owed[h] = token_new[h] ? early_left[h] : early_owed_q[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_carry_q <= '0;
      early_carry_q <= '0;
      eof_carry_q   <= '0;
      final_left_q  <= '0;
      early_left_q  <= '0;
      final_owed_q  <= '0;
      early_owed_q  <= '0;
      behind_q      <= '0;
    end else if (seen) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        final_carry_q[h] <= final_valid[h] && !final_ready[h];
        early_carry_q[h] <= early_valid[h] && !early_ready[h];
        eof_carry_q[h] <= waiting[h];
        final_left_q[h] <= final_left[h] - phases_t'(final_hit[h]);
        early_left_q[h] <= early_left[h] - phases_t'(early_hit[h]);
        final_owed_q[h]  <= (waiting[h] && (final_owed[h] != '0)) ?
            final_owed[h] - phases_t'(final_hit[h]) : '0;
        early_owed_q[h]  <= (waiting[h] && (early_owed[h] != '0)) ?
            early_owed[h] - phases_t'(early_hit[h]) : '0;
        if (token_new[h]) behind_q[h] <= (final_owed[h] != '0) && (early_owed[h] != '0);
      end
    end
  end

  // Checks on the previous cycle
  logic [HEAD_IDX_W-1:0] granted;

  always_comb begin
    granted = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (eof_ready[h]) granted = granted | HEAD_IDX_W'(h);
    end

    if (seen) begin
      // Owed phases issued in earlier cycles, so they reach the output first
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (eof_ready[h]) begin
          assert (eof_valid[h]);
          assert (final_owed[h] == '0);
          assert (early_owed[h] == '0);
        end

        // Token that waited behind both kinds of job
        cover (eof_ready[h] && behind_q[h]);
      end

      // One token a cycle, of the granted head
      assert ((eof_ready & (eof_ready - 1'b1)) == '0);
      assert (eof_out_valid == (eof_ready != '0));
      if (eof_out_valid) assert (eof_out.head == HEAD_W'(granted));
    end
  end

endmodule
