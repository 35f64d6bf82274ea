// Line store: wheel slots, RAM partitions and read return per head

module bsu_line_store_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned MAX_COLS  = 64,
    parameter int unsigned WORD_W    = 4
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [NUM_HEADS-1:0]             req_i,
    input logic [NUM_HEADS-1:0]             we_i,
    input logic [NUM_HEADS-1:0][ COL_W-1:0] addr_i,
    input logic [NUM_HEADS-1:0][WORD_W-1:0] wdata_i,
    input logic [NUM_HEADS-1:0][WORD_W-1:0] wmask_i,
    // Word watched for the read return, chosen freely and then held
    input logic [   HEAD_W-1:0]             watch_head_i,
    input logic [    COL_W-1:0]             watch_col_i
);

  localparam int unsigned WORDS = NUM_HEADS * MAX_COLS;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned SLOT_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1;

  logic [NUM_HEADS-1:0]             gnt;
  logic [NUM_HEADS-1:0]             rvalid;
  logic [NUM_HEADS-1:0][WORD_W-1:0] rdata;

  bsu_line_store #(
      .NUM_HEADS(NUM_HEADS),
      .MAX_COLS (MAX_COLS),
      .WORD_W   (WORD_W)
  ) u_line_store (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_i),
      .we_i    (we_i),
      .addr_i  (addr_i),
      .wdata_i (wdata_i),
      .wmask_i (wmask_i),
      .gnt_o   (gnt),
      .rvalid_o(rvalid),
      .rdata_o (rdata)
  );

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Own wheel: head 0 in the first cycle after reset, then in turn
  logic [SLOT_W-1:0] wheel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wheel_q <= '0;
    end else begin
      wheel_q <= (32'(wheel_q) == NUM_HEADS - 1) ? '0 : wheel_q + SLOT_W'(1);
    end
  end

  // Watched word and what its head last wrote there, bit by bit
  logic [HEAD_W-1:0] watch_head_q;
  logic [ COL_W-1:0] watch_col_q;
  logic              watch_set_q;
  logic [WORD_W-1:0] shadow_q;
  logic [WORD_W-1:0] known_q;
  logic              watch_write;
  logic              watch_read;

  always_comb begin
    watch_write = 1'b0;
    watch_read  = 1'b0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (watch_head_i == HEAD_W'(h) && gnt[h] && addr_i[h] == watch_col_i) begin
        watch_write = we_i[h];
        watch_read  = !we_i[h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_head_q <= '0;
      watch_col_q  <= '0;
      watch_set_q  <= 1'b0;
      shadow_q     <= '0;
      known_q      <= '0;
    end else begin
      watch_head_q <= watch_head_i;
      watch_col_q  <= watch_col_i;
      watch_set_q  <= 1'b1;
      if (watch_write) begin
        for (int unsigned h = 0; h < NUM_HEADS; h++) begin
          if (watch_head_i == HEAD_W'(h)) begin
            shadow_q <= (shadow_q & ~wmask_i[h]) | (wdata_i[h] & wmask_i[h]);
            known_q  <= known_q | wmask_i[h];
          end
        end
      end
    end
  end

  // Reads of every head on their way back, and the watched word as it was read
  logic [NUM_HEADS-1:0] read_q;
  logic [NUM_HEADS-1:0] return_q;
  logic                 watch_read_q;
  logic                 watch_return_q;
  logic [   WORD_W-1:0] expect_q;
  logic [   WORD_W-1:0] expect_known_q;
  logic [   WORD_W-1:0] return_data_q;
  logic [   WORD_W-1:0] return_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q         <= '0;
      return_q       <= '0;
      watch_read_q   <= 1'b0;
      watch_return_q <= 1'b0;
      expect_q       <= '0;
      expect_known_q <= '0;
      return_data_q  <= '0;
      return_known_q <= '0;
    end else begin
      read_q         <= gnt & ~we_i;
      return_q       <= read_q;
      watch_read_q   <= watch_read;
      watch_return_q <= watch_read_q;
      expect_q       <= shadow_q;
      expect_known_q <= known_q;
      return_data_q  <= expect_q;
      return_known_q <= expect_known_q;
    end
  end

  // Client contract: a head addresses its own columns only
  always_comb begin
    if (!started_q) assume (!rst_ni);
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (req_i[h]) assume (32'(addr_i[h]) < MAX_COLS);
    end
    if (watch_set_q) assume (watch_head_i == watch_head_q && watch_col_i == watch_col_q);
    assume (32'(watch_head_i) < NUM_HEADS);
    assume (32'(watch_col_i) < MAX_COLS);
  end

  // Checks
  logic              ram_req;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_wmask;

  assign ram_req   = u_line_store.u_sram.req_i;
  assign ram_we    = u_line_store.u_sram.we_i;
  assign ram_addr  = u_line_store.u_sram.addr_i;
  assign ram_wdata = u_line_store.u_sram.wdata_i;
  assign ram_wmask = u_line_store.u_sram.wmask_i;

  always_comb begin
    if (rst_ni) begin
      for (int unsigned h = 0; h < NUM_HEADS; h++) begin
        // Grant in the head's own slot, whenever it asks there
        assert (gnt[h] == (req_i[h] && 32'(wheel_q) == h));

        // The head's access stays in its partition and carries its port
        if (ram_req && 32'(wheel_q) == h) begin
          assert (32'(ram_addr) >= h * MAX_COLS);
          assert (32'(ram_addr) < (h + 1) * MAX_COLS);
          assert (32'(ram_addr) == h * MAX_COLS + 32'(addr_i[h]));
          assert (ram_we == we_i[h]);
          if (we_i[h]) assert (ram_wdata == wdata_i[h] && ram_wmask == wmask_i[h]);
        end

        // Read data two cycles after the grant, to the head that read
        assert (rvalid[h] == return_q[h]);
      end

      assert (ram_req == (gnt != '0));

      if (watch_return_q) begin
        assert (((rdata[watch_head_q] ^ return_data_q) & return_known_q) == '0);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (watch_return_q && return_known_q == '1);
      cover (ram_req && ram_we && 32'(ram_addr) == WORDS - 1);
    end
  end

endmodule
