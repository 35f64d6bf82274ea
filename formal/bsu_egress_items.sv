// Scorer items and tokens as the egress may receive them

module bsu_egress_items
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned ECHOES    = 2,
    // Records of each head in raster order, restarting after the head's token
    parameter bit          RASTER    = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  score_item_t                  item_i,
    input  logic                         eof_valid_i,
    input  logic        [    HEAD_W-1:0] eof_head_i,
    output logic                         pixel_open_o,
    output logic        [    HEAD_W-1:0] pixel_head_o,
    output logic        [ECHO_CNT_W-1:0] pixel_records_o,
    // Records of the pixel including this cycle's item
    output logic        [ECHO_CNT_W-1:0] records_o,
    output logic                         decide_o
);

  typedef logic [ROW_W+COL_W+ECHO_IDX_W-1:0] key_t;
  typedef logic [ROW_W+COL_W-1:0] pixel_key_t;

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Pixel in progress
  logic [    HEAD_W-1:0] pixel_head_q;
  logic [ECHO_CNT_W-1:0] pixel_records_q;
  logic                  item_active;

  assign records_o   = pixel_records_q + ECHO_CNT_W'(item_i.rec_valid);
  assign decide_o    = item_i.pixel_end && (records_o != '0);
  assign item_active = item_i.rec_valid || item_i.pixel_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_head_q    <= '0;
      pixel_records_q <= '0;
    end else begin
      if (item_i.rec_valid) pixel_head_q <= item_i.head;
      if (item_i.pixel_end) pixel_records_q <= '0;
      else if (item_i.rec_valid) pixel_records_q <= records_o;
    end
  end

  assign pixel_open_o    = (pixel_records_q != '0);
  assign pixel_head_o    = pixel_head_q;
  assign pixel_records_o = pixel_records_q;

  // Last record of each head in the current frame
  logic       [NUM_HEADS-1:0] seen_q;
  key_t       [NUM_HEADS-1:0] key_q;
  key_t                       key;
  pixel_key_t                 pixel_key;

  assign key       = {item_i.rec.row, item_i.rec.col, item_i.rec.echo_index};
  assign pixel_key = {item_i.rec.row, item_i.rec.col};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      key_q  <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (eof_valid_i && eof_head_i == HEAD_W'(h)) begin
          seen_q[h] <= 1'b0;
        end else if (item_i.rec_valid && item_i.head == HEAD_W'(h)) begin
          seen_q[h] <= 1'b1;
          key_q[h]  <= key;
        end
      end
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);

    // One head per pixel, at most ECHOES records, the count on the pixel end
    if (item_active) begin
      assume (32'(item_i.head) < NUM_HEADS);
      if (pixel_open_o) assume (item_i.head == pixel_head_q);
    end
    if (item_i.rec_valid) begin
      assume (item_i.rec.head == item_i.head);
      assume (!item_i.rec.last);
      assume (32'(pixel_records_q) < ECHOES);
      assume (32'(item_i.rec.echo_index) < ECHOES);
    end
    if (item_i.pixel_end) assume (item_i.pixel_count == records_o);

    // A token comes after its head's last pixel has closed
    if (eof_valid_i) begin
      assume (32'(eof_head_i) < NUM_HEADS);
      assume (!(pixel_open_o && pixel_head_q == eof_head_i));
      assume (!(item_active && item_i.head == eof_head_i));
    end

    // Echoes of a pixel share its position, and positions follow the raster
    if (RASTER && item_i.rec_valid) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        if (item_i.head == HEAD_W'(h) && seen_q[h]) begin
          if (pixel_open_o) begin
            assume (pixel_key == key_q[h][ROW_W+COL_W+ECHO_IDX_W-1:ECHO_IDX_W]);
            assume (key > key_q[h]);
          end else begin
            assume (pixel_key > key_q[h][ROW_W+COL_W+ECHO_IDX_W-1:ECHO_IDX_W]);
          end
        end
      end
    end
  end

endmodule
