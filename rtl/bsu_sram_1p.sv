// Single-port RAM wrapper: behavioral array, or tiles of SG13G2 macros

`include "bsu_assert.svh"

module bsu_sram_1p #(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(WORDS)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic [        WIDTH-1:0] wmask_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = $clog2(WORDS);

`ifdef BSU_SRAM_MACROS
  localparam bit USE_MACROS = (WORDS * WIDTH > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_array

    logic [WIDTH-1:0] mem[WORDS];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem[addr_i] <= (mem[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
      if (req_i && !we_i) begin
        rdata_q <= mem[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // Tile shape
    // Macros of 2048 words are never used because their clock-to-output at the
    // slow corner (9.0 ns) leaves no room for the read register's setup.
    localparam int unsigned TILE_DEPTH = (WORDS <= 256) ? 256 : (WORDS <= 512) ? 512 : 1024;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned BANKS = (WORDS + TILE_DEPTH - 1) / TILE_DEPTH;
    // The narrowest macro that needs no more tiles than the 64-bit one
    localparam int unsigned COLS_64 = (WIDTH + 63) / 64;
    localparam int unsigned TILE_W = ((WIDTH + 15) / 16 == COLS_64) ? 16 :
                                     ((WIDTH + 31) / 32 == COLS_64) ? 32 : 64;
    localparam int unsigned TILE_COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned PADDED_W = TILE_COLS * TILE_W;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    logic [TILE_ADDR_W-1:0]               tile_addr;
    logic [   PADDED_W-1:0]               tile_wdata;
    logic [   PADDED_W-1:0]               tile_wmask;
    logic [      BANKS-1:0]               bank_sel;
    logic [      BANKS-1:0][PADDED_W-1:0] bank_rdata;
    logic [      BANKS-1:0]               read_sel_q;
    logic [   PADDED_W-1:0]               rdata;

    // Address split
    if (BANKS > 1) begin : g_banked
      logic [BANK_W-1:0] bank;

      assign tile_addr = addr_i[TILE_ADDR_W-1:0];
      assign bank      = addr_i[ADDR_W-1:TILE_ADDR_W];

      for (genvar b = 0; b < BANKS; b++) begin : g_sel
        assign bank_sel[b] = (bank == BANK_W'(b));
      end

      // The read mux follows the bank of the last read, as the macros hold
      // their output between reads.
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_sel_q <= bank_sel;
        end
      end
    end else begin : g_single
      assign tile_addr  = TILE_ADDR_W'(addr_i);
      assign bank_sel   = 1'b1;
      assign read_sel_q = 1'b1;
    end

    assign tile_wdata = PADDED_W'(wdata_i);
    assign tile_wmask = PADDED_W'(wmask_i);

    // Macro tiles
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar t = 0; t < TILE_COLS; t++) begin : g_tile
        logic              men;
        logic [TILE_W-1:0] dout;

        assign men = req_i && bank_sel[b];
        assign bank_rdata[b][t*TILE_W+:TILE_W] = dout;

        `define BSU_SRAM_TILE(DEPTH, W) \
        RM_IHPSG13_1P_``DEPTH``x``W``_c2_bm_bist u_macro ( \
          .A_CLK      (clk_i), \
          .A_MEN      (men), \
          .A_WEN      (we_i), \
          .A_REN      (!we_i), \
          .A_ADDR     (tile_addr), \
          .A_DIN      (tile_wdata[t*TILE_W+:TILE_W]), \
          .A_DLY      (1'b1), \
          .A_DOUT     (dout), \
          .A_BM       (tile_wmask[t*TILE_W+:TILE_W]), \
          .A_BIST_CLK (1'b0), \
          .A_BIST_EN  (1'b0), \
          .A_BIST_MEN (1'b0), \
          .A_BIST_WEN (1'b0), \
          .A_BIST_REN (1'b0), \
          .A_BIST_ADDR('0), \
          .A_BIST_DIN ('0), \
          .A_BIST_BM  ('0) \
        );

        if (TILE_DEPTH == 256 && TILE_W == 16) begin : g_256x16
          `BSU_SRAM_TILE(256, 16)
        end else if (TILE_DEPTH == 256 && TILE_W == 32) begin : g_256x32
          `BSU_SRAM_TILE(256, 32)
        end else if (TILE_DEPTH == 256) begin : g_256x64
          `BSU_SRAM_TILE(256, 64)
        end else if (TILE_DEPTH == 512 && TILE_W == 16) begin : g_512x16
          `BSU_SRAM_TILE(512, 16)
        end else if (TILE_DEPTH == 512 && TILE_W == 32) begin : g_512x32
          `BSU_SRAM_TILE(512, 32)
        end else if (TILE_DEPTH == 512) begin : g_512x64
          `BSU_SRAM_TILE(512, 64)
        end else if (TILE_W == 16) begin : g_1024x16
          `BSU_SRAM_TILE(1024, 16)
        end else if (TILE_W == 32) begin : g_1024x32
          `BSU_SRAM_TILE(1024, 32)
        end else begin : g_1024x64
          `BSU_SRAM_TILE(1024, 64)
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
  `BSU_ASSERT(a_addr_range, req_i |-> (32'(addr_i) < WORDS), clk_i, 1'b1)

endmodule
