// Early jobs: weighted wait bound, phase order and the handshake on the last phase

module bsu_sched_early_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned ECHOES        = 2,
    parameter int unsigned KERNEL_RADIUS = 2,
    parameter int unsigned WEIGHT_MAX    = 15,
    parameter bit          WEIGHT_HOLD   = 1'b1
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

  localparam int unsigned BOUND_MAX = (NUM_HEADS - 1) * WEIGHT_MAX * 2 * ECHOES;
  localparam int unsigned BOUND_W = $clog2(BOUND_MAX + 2);
  localparam int unsigned LEVEL_W = $clog2(PIXEL_FIFO_DEPTH + 1);
  localparam int unsigned FILLING_LEVEL = PIXEL_FIFO_DEPTH / 2;
  localparam int unsigned SHORT_MAX = (NUM_HEADS - 1) * 2;

  typedef logic [ECHOES-1:0] echo_mask_t;

  logic                                    seen;
  logic       [NUM_HEADS-1:0]              early_valid;
  logic       [NUM_HEADS-1:0]              early_ready;
  echo_mask_t [NUM_HEADS-1:0]              early_mask;
  logic       [NUM_HEADS-1:0][LEVEL_W-1:0] level;
  // The checks read only the control fields of the issue word.
  // verilator lint_off UNUSEDSIGNAL
  issue_t                                  issue;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off PINCONNECTEMPTY
  // The early checks need neither the finals nor the tokens.
  bsu_sched_env #(
      .NUM_HEADS    (NUM_HEADS),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS),
      .WEIGHT_MAX   (WEIGHT_MAX),
      .WEIGHT_HOLD  (WEIGHT_HOLD)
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
      .final_valid_o  (),
      .final_ready_o  (),
      .final_mask_o   (),
      .early_valid_o  (early_valid),
      .early_ready_o  (early_ready),
      .early_mask_o   (early_mask),
      .eof_valid_o    (),
      .eof_ready_o    (),
      .pixel_level_o  (level),
      .issue_o        (issue),
      .eof_out_valid_o(),
      .eof_out_o      ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Early cycles the other heads may take while one head waits
  logic [NUM_HEADS-1:0][BOUND_W-1:0] bound;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      bound[h] = '0;
      for (int unsigned g = 0; g < NUM_HEADS; g++) begin
        if (g != h) bound[h] += BOUND_W'(sched_weight_i[g]) * BOUND_W'(2 * ECHOES);
      end
    end
  end

  // Pixel FIFO filling, as the scheduler registers it from the level
  logic [NUM_HEADS-1:0] filling_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        filling_q[h] <= seen && (level[h] >= LEVEL_W'(FILLING_LEVEL));
      end
    end
  end

  // Job progress as seen on the issue port
  logic       [NUM_HEADS-1:0]              carry_q;
  logic       [NUM_HEADS-1:0]              second_q;
  echo_mask_t [NUM_HEADS-1:0]              done_q;
  logic       [NUM_HEADS-1:0][BOUND_W-1:0] wait_q;
  logic       [NUM_HEADS-1:0][BOUND_W-1:0] short_q;

  logic                                    early_issue;
  logic       [NUM_HEADS-1:0]              hit;
  logic       [NUM_HEADS-1:0]              held;
  logic       [NUM_HEADS-1:0]              second;
  logic       [NUM_HEADS-1:0]              last;
  echo_mask_t [NUM_HEADS-1:0]              done;
  echo_mask_t [NUM_HEADS-1:0]              pick;
  logic       [NUM_HEADS-1:0][BOUND_W-1:0] waited;
  logic       [NUM_HEADS-1:0][BOUND_W-1:0] short_waited;
  echo_mask_t                              issued_echo;

  always_comb begin
    issued_echo = '0;
    for (int unsigned e = 0; e < ECHOES; e++) begin
      issued_echo[e] = (issue.echo_index == ECHO_IDX_W'(e));
    end
    early_issue = issue.valid && (issue.phase inside {PHASE_EARLY0, PHASE_EARLY1});

    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      echo_mask_t left;
      logic       new_job;
      new_job         = early_valid[h] && !carry_q[h];
      second[h]       = new_job ? 1'b0 : second_q[h];
      done[h]         = new_job ? '0 : done_q[h];
      left            = early_mask[h] & ~done[h];
      pick[h]         = left & (~left + echo_mask_t'(1));
      last[h]         = (left & ~pick[h]) == '0;
      hit[h]          = early_issue && (issue.head == HEAD_W'(h));
      waited[h]       = (early_issue && !hit[h]) ? wait_q[h] + BOUND_W'(1) : wait_q[h];
      short_waited[h] = (early_issue && !hit[h]) ? short_q[h] + BOUND_W'(1) : short_q[h];
      held[h]         = early_valid[h] && !early_ready[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q  <= '0;
      second_q <= '0;
      done_q   <= '0;
      wait_q   <= '0;
      short_q  <= '0;
    end else if (seen) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        carry_q[h]  <= held[h];
        second_q[h] <= held[h] && (second[h] ^ hit[h]);
        done_q[h]   <= held[h] ? (done[h] | ((hit[h] && second[h]) ? issued_echo : '0)) : '0;
        if (!early_valid[h] || hit[h]) wait_q[h] <= '0;
        else if (wait_q[h] != '1) wait_q[h] <= waited[h];
        if (!early_valid[h] || hit[h] || !filling_q[h]) short_q[h] <= '0;
        else if (short_q[h] != '1) short_q[h] <= short_waited[h];
      end
    end
  end

  // Checks on the previous cycle
  always_comb begin
    if (seen) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        // Wait bound for the weights held, and for the largest weight when they change
        if (early_valid[h] && !hit[h]) begin
          if (WEIGHT_HOLD) assert (waited[h] <= bound[h]);
          assert (32'(waited[h]) <= BOUND_MAX);
        end

        // Turns of the other heads cut short while the head's pixel FIFO is filling
        if (early_valid[h] && !hit[h] && filling_q[h]) assert (32'(short_waited[h]) <= SHORT_MAX);

        // Two phases per valid echo, in order, the last one with the handshake
        if (hit[h]) begin
          assert (early_valid[h]);
          assert (issue.phase == (second[h] ? PHASE_EARLY1 : PHASE_EARLY0));
          assert (issued_echo == pick[h]);
          assert (!issue.last_echo);
          assert (issue.center.echo.valid);
        end
        assert (early_ready[h] == (hit[h] && second[h] && last[h]));

        // Bounds reached
        cover (early_valid[h] && !hit[h] && (waited[h] == bound[h]));
        cover (early_valid[h] && !hit[h] && filling_q[h] && (32'(short_waited[h]) == SHORT_MAX));
      end
    end
  end

  // Turn lemmas for two heads, on the scheduler's own state. While head h waits,
  // the other head owns the early turn, and h has waited at most the early
  // cycles that head issued in this turn, which is its turn length less its
  // credit. Without them PDR took minutes to find the wait bound.
  if (NUM_HEADS == 2 && WEIGHT_HOLD) begin : g_turn
    localparam int unsigned PHASES = 2 * ECHOES;
    localparam int unsigned TURN_W = BOUND_W + WEIGHT_W + 4;

    logic                       owner;
    logic       [   TURN_W-1:0] credit;
    logic       [NUM_HEADS-1:0] in_second;
    echo_mask_t [NUM_HEADS-1:0] in_done;

    assign owner     = u_env.u_scheduler.early_owner_q;
    assign credit    = TURN_W'(u_env.u_scheduler.early_credit_q);
    assign in_second = u_env.u_scheduler.early_second_q;
    assign in_done   = u_env.u_scheduler.early_done_q;

    always_comb begin
      if (seen) begin
        // Credit left in the owner's turn
        assert (TURN_W'(credit) <= TURN_W'(sched_weight_i[owner]) * TURN_W'(PHASES));
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          // The scheduler's progress on h's job is what the checker saw
          assert (in_second[h] == (held[h] && (second[h] ^ hit[h])));
          assert (in_done[h] ==
                  (held[h] ? (done[h] | ((hit[h] && second[h]) ? issued_echo : '0)) : '0));
          if (held[h]) begin
            assert (((in_done[h] & ~early_mask[h]) == '0) && (in_done[h] != early_mask[h]));
          end

          // Wait so far
          if (early_valid[h] && !hit[h]) begin
            if (owner == 1'(h)) begin
              assert (waited[h] == '0);
            end else begin
              assert (TURN_W'(waited[h]) + TURN_W'(credit) <=
                      TURN_W'(sched_weight_i[1-h]) * TURN_W'(PHASES));
            end
          end
        end
      end
    end
  end

endmodule
