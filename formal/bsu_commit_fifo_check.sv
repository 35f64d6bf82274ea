// Pixel FIFO: entries leave in the order and form they came in

module bsu_commit_fifo_check
  import bsu_pkg::*;
  import bsu_commit_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        push_i,
    input entry_view_t entry_i,
    input logic        pop_i,
    // Frame-start entry that becomes the watched frame W
    input logic        watch_i
);

  // Each entry carries its view, whether it is W's frame-start entry, and
  // whether it was pushed as one of W's pixels. The FIFO moves every bit the
  // same way, so the real entries behave as these do.
  typedef struct packed {
    entry_view_t entry;
    logic        start;
    logic        own;
  } item_t;

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  logic         full;
  logic         empty;
  item_t        item_in;
  item_t        item_out;
  logic         push;
  logic         pop;

  // verilator lint_off PINCONNECTEMPTY
  // The fill level is not needed.
  bsu_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(PIXEL_FIFO_DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (item_in),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (item_out),
      .empty_o(empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign push = push_i && !full;
  assign pop  = pop_i && !empty;

  // Entries pushed follow the rules, and the classifier never pushes into a full FIFO
  // verilator lint_off PINCONNECTEMPTY
  bsu_commit_stream #(
      .ASSUME(1'b1)
  ) u_in (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(push_i),
      .ready_i(1'b1),
      .entry_i(entry_i),
      .open_o ()
  );

  bsu_commit_stream #(
      .ASSUME(1'b0)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(!empty),
      .ready_i(pop_i),
      .entry_i(item_out.entry),
      .open_o ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    if (rst_ni) assume (!(push_i && full));
  end

  // W by order on both sides: its frame-start entry and the pixels behind it
  // up to the abort or last pixel that ends it
  logic chosen_q;
  logic in_own_q;
  logic out_own_q;
  logic pick;

  assign pick = push && entry_i.has_pixel && entry_i.start && watch_i && !chosen_q;

  always_comb begin
    item_in.entry = entry_i;
    item_in.start = pick;
    item_in.own   = in_own_q && entry_i.has_pixel && !entry_i.has_abort;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q  <= 1'b0;
      in_own_q  <= 1'b0;
      out_own_q <= 1'b0;
    end else begin
      if (pick) begin
        chosen_q <= 1'b1;
        in_own_q <= 1'b1;
      end else if (push && (entry_i.has_abort || entry_i.start || entry_i.last)) begin
        in_own_q <= 1'b0;
      end

      if (pop && item_out.start) begin
        out_own_q <= 1'b1;
      end else if (pop && (item_out.entry.has_abort || item_out.entry.start || item_out.entry.last)) begin
        out_own_q <= 1'b0;
      end
    end
  end

  // Checks
  always_comb begin
    if (rst_ni && !empty) begin
      // A pixel the output counts as W's was pushed as W's, with the same view
      if (out_own_q && item_out.entry.has_pixel && !item_out.entry.has_abort && !item_out.entry.start) begin
        assert (item_out.own);
      end
      if (item_out.own) assert (out_own_q);
      if (item_out.start) assert (item_out.entry.has_pixel && item_out.entry.start);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (pop && item_out.own && item_out.entry.row_r && full);
    end
  end

endmodule
