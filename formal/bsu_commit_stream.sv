// Pixel FIFO entries in the order the window former expects them. Each entry
// is checked in the cycle it is valid and counts as passed when it is taken.

module bsu_commit_stream
  import bsu_commit_pkg::*;
#(
    parameter bit ASSUME = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic        ready_i,
    input  entry_view_t entry_i,
    output logic        open_o
);

  // A frame is open from its frame-start pixel to its last pixel or the abort
  // behind it
  logic        open_q;
  logic        held_q;
  entry_view_t held_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      held_q       <= 1'b0;
      held_entry_q <= '0;
    end else begin
      if (valid_i && ready_i) open_q <= entry_i.has_pixel && !entry_i.last;
      held_q       <= valid_i && !ready_i;
      held_entry_q <= entry_i;
    end
  end

  assign open_o = open_q;

  // An entry holds an abort of the frame before it, a pixel, or both, and a
  // pixel next to an abort starts the next frame. A frame starts at (0, 0)
  // only when none is open, and its last pixel ends a line at row 2R or below.
  logic [5:0] rule;

  always_comb begin
    rule[0] = !held_q || (valid_i && (entry_i == held_entry_q));
    rule[1] = !valid_i || entry_i.has_abort || entry_i.has_pixel;
    rule[2] = !(valid_i && entry_i.has_abort && entry_i.has_pixel) || entry_i.start;
    rule[3] = !(valid_i && entry_i.has_pixel && entry_i.start) ||
              ((!open_q || entry_i.has_abort) && entry_i.origin && !entry_i.last && !entry_i.line_end);
    rule[4] = !(valid_i && entry_i.has_pixel && !entry_i.start) || open_q;
    rule[5] = !(valid_i && entry_i.has_pixel && entry_i.last) || (entry_i.line_end && entry_i.row_2r);
  end

  if (ASSUME) begin : g_assume
    always_comb begin
      if (rst_ni) begin
        for (int unsigned i = 0; i < 6; i++) assume (rule[i]);
      end
    end
  end else begin : g_assert
    always_comb begin
      if (rst_ni) begin
        for (int unsigned i = 0; i < 6; i++) assert (rule[i]);
      end
    end
  end

endmodule
