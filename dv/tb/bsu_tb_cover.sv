// Cover groups of the top-level testbench, bound into bsu_tb

module bsu_tb_cover
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2
) (
    input logic clk
);

  typedef enum int {
    PHASE_MID_FRAME,
    PHASE_FLUSH,
    PHASE_AFTER_START,
    PHASE_OUTSIDE
  } phase_e;

  typedef enum int {
    DROP_GHOST,
    DROP_PIXEL
  } drop_e;

  // Head errors by cause and phase. A flush wins over the other phases, and a
  // frame stays right after its start until its first line end.
  covergroup cg_head_error with function sample (cause_e cause, phase_e phase);
    option.per_instance = 0;
    cp_cause: coverpoint cause {
      bins extra_echo = {CAUSE_EXTRA_ECHO};
      bins short_line = {CAUSE_SHORT_LINE};
      bins long_line = {CAUSE_LONG_LINE};
      bins truncated = {CAUSE_TRUNCATED};
      bins long_frame = {CAUSE_LONG_FRAME};
      bins overflow = {CAUSE_OVERFLOW};
      bins disable_clear = {CAUSE_DISABLE};
    }
    cp_phase: coverpoint phase {
      bins mid_frame = {PHASE_MID_FRAME};
      bins flush = {PHASE_FLUSH};
      bins after_start = {PHASE_AFTER_START};
    }
    x_cause_phase: cross cp_cause, cp_phase;
  endgroup

  // Egress drops in a published frame, by head and kind
  covergroup cg_egress_drop with function sample (int head, drop_e kind);
    option.per_instance = 0;
    cp_head: coverpoint head {bins head[] = {[0 : MAX_HEADS - 1]};}
    cp_kind: coverpoint kind {bins ghost_first = {DROP_GHOST}; bins whole_pixel = {DROP_PIXEL};}
    x_head_kind: cross cp_head, cp_kind;
  endgroup

  cg_head_error  head_error = new;
  cg_egress_drop egress_drop = new;

  // Error phase of each head
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    phase_e phase;

    always_comb begin
      if (dut.g_head[h].u_former.flush_q) begin
        phase = PHASE_FLUSH;
      end else if (!dut.g_head[h].u_ingress.in_frame) begin
        phase = PHASE_OUTSIDE;
      end else if (dut.g_head[h].u_ingress.row_q == '0) begin
        phase = PHASE_AFTER_START;
      end else begin
        phase = PHASE_MID_FRAME;
      end
    end

    always @(posedge clk) begin
      if (dut.rst_n && dut.g_head[h].u_ingress.event_valid) begin
        head_error.sample(dut.g_head[h].u_ingress.event_cause, phase);
      end
    end
  end

  // Drops, read from the statistics of each published frame
  always @(posedge clk) begin
    if (dut.rst_n && dut.pub_valid) begin
      if (dut.pub_eof.stats.drop_ghost != '0) begin
        egress_drop.sample(int'(dut.pub_eof.head), DROP_GHOST);
      end
      if (dut.pub_eof.stats.drop_pixel != '0) begin
        egress_drop.sample(int'(dut.pub_eof.head), DROP_PIXEL);
      end
    end
  end

endmodule

bind bsu_tb bsu_tb_cover #(.NUM_HEADS(NUM_HEADS)) u_cover (.clk(clk));
