// Two-port RAM wrapper (one write, one read port): behavioral array, or tiles of SG13G2 macros

`include "bsu_assert.svh"

module bsu_sram_2p #(
    parameter int unsigned WORDS = 512,
    parameter int unsigned WIDTH = 128
) (
    input logic clk_i,

    // Write port
    input logic                     we_i,
    input logic [$clog2(WORDS)-1:0] waddr_i,
    input logic [        WIDTH-1:0] wdata_i,

    // Read port
    input  logic                     re_i,
    input  logic [$clog2(WORDS)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = $clog2(WORDS);

`ifdef BSU_SRAM_MACROS
  localparam bit USE_MACROS = (WORDS * WIDTH > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Build checks
  initial begin
    if (WIDTH % 8 != 0) $fatal(1, "WIDTH must be a multiple of 8");
    if (WORDS < 2) $fatal(1, "WORDS must be at least 2");
  end

  if (!USE_MACROS) begin : g_array

    logic [ WIDTH-1:0] mem           [WORDS];
    logic [ WIDTH-1:0] rdata_q;
    logic              read_in_range;
    logic [ADDR_W-1:0] read_index;

    // Out-of-range reads go to word 0 in the netlist and give X in simulation.
    assign read_in_range = (32'(raddr_i) < WORDS);

    if (WORDS == (1 << ADDR_W)) begin : g_full_range
      assign read_index = raddr_i;
    end else begin : g_part_range
      assign read_index = read_in_range ? raddr_i : '0;
    end

    // A read of the word written in the same cycle returns X. The macros do not
    // define that case, so we make any design that relies on it fail in simulation.
    always_ff @(posedge clk_i) begin
      if (we_i) mem[waddr_i] <= wdata_i;
      if (re_i) begin
        if (!read_in_range || (we_i && waddr_i == raddr_i)) rdata_q <= 'x;
        else rdata_q <= mem[read_index];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // Tile shape
    // The 2P macros come in 256 and 512 words of 8, 16 or 32 bits and in 1024
    // words of 16 or 32 bits. Deeper arrays take several banks of 1024-word
    // tiles, because the read clock-to-output at the slow corner grows from
    // 5.2 ns at 256 words to 7.3 ns at 1024, against a period of 10.4 ns.
    localparam int unsigned TILE_DEPTH = (WORDS <= 256) ? 256 : (WORDS <= 512) ? 512 : 1024;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned BANKS = (WORDS + TILE_DEPTH - 1) / TILE_DEPTH;
    // The narrowest macro that needs no more tiles than the 32-bit one
    localparam int unsigned COLS_32 = (WIDTH + 31) / 32;
    localparam int unsigned TILE_W = ((WIDTH + 7) / 8 == COLS_32 && TILE_DEPTH < 1024) ? 8 :
                                     ((WIDTH + 15) / 16 == COLS_32) ? 16 : 32;
    localparam int unsigned TILE_COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned PADDED_W = TILE_COLS * TILE_W;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    logic [TILE_ADDR_W-1:0]               tile_waddr;
    logic [TILE_ADDR_W-1:0]               tile_raddr;
    logic [   PADDED_W-1:0]               tile_wdata;
    logic [   PADDED_W-1:0]               tile_wmask;
    logic [      BANKS-1:0]               write_sel;
    logic [      BANKS-1:0]               read_sel;
    logic [      BANKS-1:0][PADDED_W-1:0] bank_rdata;
    logic [      BANKS-1:0]               read_sel_q;
    logic [   PADDED_W-1:0]               rdata;

    // Address split
    if (BANKS > 1) begin : g_banked
      logic [BANK_W-1:0] write_bank;
      logic [BANK_W-1:0] read_bank;

      assign tile_waddr = waddr_i[TILE_ADDR_W-1:0];
      assign tile_raddr = raddr_i[TILE_ADDR_W-1:0];
      assign write_bank = waddr_i[ADDR_W-1:TILE_ADDR_W];
      assign read_bank  = raddr_i[ADDR_W-1:TILE_ADDR_W];

      for (genvar b = 0; b < BANKS; b++) begin : g_sel
        assign write_sel[b] = (write_bank == BANK_W'(b));
        assign read_sel[b]  = (read_bank == BANK_W'(b));
      end

      // The read mux follows the bank of the last read, as the macros hold
      // their output between reads.
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_sel_q <= read_sel;
        end
      end
    end else begin : g_single
      assign tile_waddr = TILE_ADDR_W'(waddr_i);
      assign tile_raddr = TILE_ADDR_W'(raddr_i);
      assign write_sel  = 1'b1;
      assign read_sel   = 1'b1;
      assign read_sel_q = 1'b1;
    end

    // Whole words only, with the padding bits masked
    assign tile_wmask = PADDED_W'({WIDTH{1'b1}});

    assign tile_wdata = PADDED_W'(wdata_i);

    // Macro tiles, port A writes and port B reads
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar t = 0; t < TILE_COLS; t++) begin : g_tile
        logic              write_en;
        logic              read_en;
        logic [TILE_W-1:0] dout;
        logic [TILE_W-1:0] unused_dout;

        assign write_en = we_i && write_sel[b];
        assign read_en = re_i && read_sel[b];
        assign bank_rdata[b][t*TILE_W+:TILE_W] = dout;

        `define BSU_SRAM_TILE(DEPTH, W) \
        RM_IHPSG13_2P_``DEPTH``x``W``_c2_bm_bist u_macro ( \
          .A_CLK      (clk_i), \
          .A_MEN      (write_en), \
          .A_WEN      (1'b1), \
          .A_REN      (1'b0), \
          .A_ADDR     (tile_waddr), \
          .A_DIN      (tile_wdata[t*TILE_W+:TILE_W]), \
          .A_DLY      (1'b1), \
          .A_DOUT     (unused_dout), \
          .A_BM       (tile_wmask[t*TILE_W+:TILE_W]), \
          .A_BIST_CLK (1'b0), \
          .A_BIST_EN  (1'b0), \
          .A_BIST_MEN (1'b0), \
          .A_BIST_WEN (1'b0), \
          .A_BIST_REN (1'b0), \
          .A_BIST_ADDR('0), \
          .A_BIST_DIN ('0), \
          .A_BIST_BM  ('0), \
          .B_CLK      (clk_i), \
          .B_MEN      (read_en), \
          .B_WEN      (1'b0), \
          .B_REN      (1'b1), \
          .B_ADDR     (tile_raddr), \
          .B_DIN      ('0), \
          .B_DLY      (1'b1), \
          .B_DOUT     (dout), \
          .B_BM       ('0), \
          .B_BIST_CLK (1'b0), \
          .B_BIST_EN  (1'b0), \
          .B_BIST_MEN (1'b0), \
          .B_BIST_WEN (1'b0), \
          .B_BIST_REN (1'b0), \
          .B_BIST_ADDR('0), \
          .B_BIST_DIN ('0), \
          .B_BIST_BM  ('0) \
        );

        if (TILE_DEPTH == 256 && TILE_W == 8) begin : g_256x8
          `BSU_SRAM_TILE(256, 8)
        end else if (TILE_DEPTH == 256 && TILE_W == 16) begin : g_256x16
          `BSU_SRAM_TILE(256, 16)
        end else if (TILE_DEPTH == 256) begin : g_256x32
          `BSU_SRAM_TILE(256, 32)
        end else if (TILE_DEPTH == 512 && TILE_W == 8) begin : g_512x8
          `BSU_SRAM_TILE(512, 8)
        end else if (TILE_DEPTH == 512 && TILE_W == 16) begin : g_512x16
          `BSU_SRAM_TILE(512, 16)
        end else if (TILE_DEPTH == 512) begin : g_512x32
          `BSU_SRAM_TILE(512, 32)
        end else if (TILE_W == 16) begin : g_1024x16
          `BSU_SRAM_TILE(1024, 16)
        end else begin : g_1024x32
          `BSU_SRAM_TILE(1024, 32)
        end

        `undef BSU_SRAM_TILE
      end
    end

    // Read mux
    always_comb begin
      rdata = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (read_sel_q[b]) rdata |= bank_rdata[b];
      end
    end

    assign rdata_o = rdata[WIDTH-1:0];

  end

  // Checks
  `BSU_ASSERT(a_write_addr_range, we_i |-> (32'(waddr_i) < WORDS), clk_i, 1'b1)
  `BSU_ASSERT(a_read_addr_range, re_i |-> (32'(raddr_i) < WORDS), clk_i, 1'b1)

endmodule
