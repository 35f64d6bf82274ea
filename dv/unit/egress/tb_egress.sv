// Egress unit test: several builds side by side, each against its own admission model

module tb_egress;

  logic              clk;
  logic        [4:0] done;
  int unsigned       failures[5];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_egress_bench #(
      .NUM_HEADS(2),
      .ECHOES   (3),
      .SEED     (11)
  ) u_default (
      .clk     (clk),
      .done    (done[0]),
      .failures(failures[0])
  );

  tb_egress_bench #(
      .NUM_HEADS(4),
      .ECHOES   (4),
      .SEED     (23)
  ) u_wide (
      .clk     (clk),
      .done    (done[1]),
      .failures(failures[1])
  );

  tb_egress_bench #(
      .NUM_HEADS(3),
      .ECHOES   (1),
      .SEED     (37)
  ) u_single_echo (
      .clk     (clk),
      .done    (done[2]),
      .failures(failures[2])
  );

  tb_egress_bench #(
      .NUM_HEADS(2),
      .ECHOES   (2),
      .SEED     (41)
  ) u_two_echoes (
      .clk     (clk),
      .done    (done[3]),
      .failures(failures[3])
  );

  // A buffer of 16 pages of 2 records, as the proofs see it, so that every
  // page is reused many times
  tb_egress_bench #(
      .NUM_HEADS   (2),
      .ECHOES      (2),
      .BUFFER_PAGES(16),
      .PAGE_SIZE   (2),
      .RESERVE     (4),
      .CHECK_SHARES(1'b0),
      .SEED        (53)
  ) u_small (
      .clk     (clk),
      .done    (done[4]),
      .failures(failures[4])
  );

  initial begin
    int unsigned total;
    wait (done == '1);
    total = failures[0] + failures[1] + failures[2] + failures[3] + failures[4];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d failures)", total);
    $finish;
  end

  initial begin
    #20ms;
    $display("TEST FAILED (timeout)");
    $fatal(1, "timeout");
  end

endmodule
