// Engine unit test: scheduler and scorer, each in several builds at once

module tb_engine;

  localparam int unsigned SCHEDULER_RUNS = 13;
  localparam int unsigned SCORER_RUNS = 5;
  localparam int unsigned TIMEOUT_NS = 20_000_000;

  logic [SCHEDULER_RUNS-1:0] scheduler_done;
  int                        scheduler_errors[SCHEDULER_RUNS];
  logic [   SCORER_RUNS-1:0] scorer_done;
  int                        scorer_errors   [   SCORER_RUNS];

  // Scheduler builds: heads in lockstep, unequal weights, sparse traffic, radius 1
  tb_engine_scheduler #(
      .NUM_HEADS(4),
      .ECHOES(3),
      .KERNEL_RADIUS(2),
      .SEED(11),
      .GAP_MAX(0),
      .WEIGHTS(16'h1111)
  ) u_sched_full (
      .done_o  (scheduler_done[0]),
      .errors_o(scheduler_errors[0])
  );

  tb_engine_scheduler #(
      .NUM_HEADS(4),
      .ECHOES(4),
      .KERNEL_RADIUS(2),
      .SEED(12),
      .GAP_MAX(0),
      .WEIGHTS(16'hF731)
  ) u_sched_weights (
      .done_o  (scheduler_done[1]),
      .errors_o(scheduler_errors[1])
  );

  tb_engine_scheduler #(
      .NUM_HEADS(3),
      .ECHOES(2),
      .KERNEL_RADIUS(2),
      .SEED(13),
      .GAP_MAX(6),
      .WEIGHTS(16'h0253)
  ) u_sched_sparse (
      .done_o  (scheduler_done[2]),
      .errors_o(scheduler_errors[2])
  );

  tb_engine_scheduler #(
      .NUM_HEADS(2),
      .ECHOES(3),
      .KERNEL_RADIUS(1),
      .SEED(14),
      .GAP_MAX(2),
      .WEIGHTS(16'h0021)
  ) u_sched_whole (
      .done_o  (scheduler_done[3]),
      .errors_o(scheduler_errors[3])
  );

  tb_engine_scheduler #(
      .NUM_HEADS(1),
      .ECHOES(4),
      .KERNEL_RADIUS(2),
      .SEED(15),
      .GAP_MAX(1),
      .WEIGHTS(16'h0003)
  ) u_sched_single (
      .done_o  (scheduler_done[4]),
      .errors_o(scheduler_errors[4])
  );

  tb_engine_scheduler #(
      .NUM_HEADS(4),
      .ECHOES(1),
      .KERNEL_RADIUS(1),
      .SEED(16),
      .GAP_MAX(0),
      .WEIGHTS(16'h2F15)
  ) u_sched_one_echo (
      .done_o  (scheduler_done[5]),
      .errors_o(scheduler_errors[5])
  );

  tb_engine_scheduler #(
      .NUM_HEADS(4),
      .ECHOES(4),
      .KERNEL_RADIUS(2),
      .SEED(17),
      .GAP_MAX(0),
      .WEIGHTS(16'h1111),
      .ALIGNED(1'b1)
  ) u_sched_aligned (
      .done_o  (scheduler_done[6]),
      .errors_o(scheduler_errors[6])
  );

  tb_engine_scheduler #(
      .NUM_HEADS(3),
      .ECHOES(3),
      .KERNEL_RADIUS(1),
      .SEED(18),
      .GAP_MAX(0),
      .WEIGHTS(16'h0111),
      .ALIGNED(1'b1)
  ) u_sched_aligned_whole (
      .done_o  (scheduler_done[7]),
      .errors_o(scheduler_errors[7])
  );

  // Dense heads at unequal weights, the largest among them, reach every head's early wait bound
  tb_engine_scheduler #(
      .NUM_HEADS(3),
      .ECHOES(3),
      .KERNEL_RADIUS(2),
      .SEED(19),
      .GAP_MAX(0),
      .WEIGHTS(16'h0F31),
      .DENSE(1'b1)
  ) u_sched_dense (
      .done_o  (scheduler_done[8]),
      .errors_o(scheduler_errors[8])
  );

  tb_engine_scheduler #(
      .NUM_HEADS(3),
      .ECHOES(2),
      .KERNEL_RADIUS(2),
      .SEED(20),
      .GAP_MAX(0),
      .WEIGHTS(16'h03F1),
      .DENSE(1'b1)
  ) u_sched_dense_two (
      .done_o  (scheduler_done[9]),
      .errors_o(scheduler_errors[9])
  );

  tb_engine_scheduler #(
      .NUM_HEADS(4),
      .ECHOES(3),
      .KERNEL_RADIUS(2),
      .SEED(27),
      .GAP_MAX(0),
      .WEIGHTS(16'hF731),
      .DENSE(1'b1)
  ) u_sched_dense_four (
      .done_o  (scheduler_done[10]),
      .errors_o(scheduler_errors[10])
  );

  // Random pixel FIFO levels cut turns short at the largest weights
  tb_engine_scheduler #(
      .NUM_HEADS(4),
      .ECHOES(3),
      .KERNEL_RADIUS(2),
      .SEED(28),
      .GAP_MAX(0),
      .WEIGHTS(16'hF73F),
      .FILLING(1'b1)
  ) u_sched_filling_four (
      .done_o  (scheduler_done[11]),
      .errors_o(scheduler_errors[11])
  );

  tb_engine_scheduler #(
      .NUM_HEADS(2),
      .ECHOES(3),
      .KERNEL_RADIUS(2),
      .SEED(29),
      .GAP_MAX(1),
      .WEIGHTS(16'h00F1),
      .FILLING(1'b1)
  ) u_sched_filling_two (
      .done_o  (scheduler_done[12]),
      .errors_o(scheduler_errors[12])
  );

  // Scorer builds
  tb_engine_scorer #(
      .NUM_HEADS(2),
      .ECHOES(3),
      .KERNEL_RADIUS(2),
      .SEED(21),
      .FRAMES(60)
  ) u_score_default (
      .done_o  (scorer_done[0]),
      .errors_o(scorer_errors[0])
  );

  tb_engine_scorer #(
      .NUM_HEADS(4),
      .ECHOES(4),
      .KERNEL_RADIUS(2),
      .SEED(22),
      .FRAMES(40)
  ) u_score_wide (
      .done_o  (scorer_done[1]),
      .errors_o(scorer_errors[1])
  );

  tb_engine_scorer #(
      .NUM_HEADS(3),
      .ECHOES(2),
      .KERNEL_RADIUS(1),
      .SEED(23),
      .FRAMES(60)
  ) u_score_whole (
      .done_o  (scorer_done[2]),
      .errors_o(scorer_errors[2])
  );

  tb_engine_scorer #(
      .NUM_HEADS(1),
      .ECHOES(1),
      .KERNEL_RADIUS(2),
      .SEED(24),
      .FRAMES(120)
  ) u_score_single (
      .done_o  (scorer_done[3]),
      .errors_o(scorer_errors[3])
  );

  tb_engine_scorer #(
      .NUM_HEADS(4),
      .ECHOES(1),
      .KERNEL_RADIUS(1),
      .SEED(25),
      .FRAMES(60)
  ) u_score_one_echo (
      .done_o  (scorer_done[4]),
      .errors_o(scorer_errors[4])
  );

  initial begin
    int total;
    fork
      wait (scheduler_done == '1 && scorer_done == '1);
      #(TIMEOUT_NS * 1ns);
    join_any
    total = 0;
    for (int i = 0; i < SCHEDULER_RUNS; i++) total += scheduler_errors[i];
    for (int i = 0; i < SCORER_RUNS; i++) total += scorer_errors[i];
    if (scheduler_done != '1 || scorer_done != '1) begin
      $display("ERROR: engine runs still busy after %0d ns", TIMEOUT_NS);
      total++;
    end
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", total);
    end
  end

endmodule
