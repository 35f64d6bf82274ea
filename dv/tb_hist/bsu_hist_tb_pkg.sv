// Testbench classes of the histogram engine top
package bsu_hist_tb_pkg;
  import bsu_hist_pkg::*;
  import bsu_tb_pkg::*;

  // Head block offsets
  localparam logic [7:0] HIST_FRAME_COUNT = 8'h40;
  localparam logic [7:0] HIST_ST_FIRST = 8'h44;
  localparam int HIST_STAT_REGS = 9;
  localparam logic [7:0] HIST_ERR_FIRST = 8'h80;
  localparam int HIST_ERROR_REGS = 7;

  // Run limits
  localparam int HIST_POLL_PERIOD = 64;

  // Cycles from the one that releases reset up to cycle 0
  localparam int RELEASE_CYCLES = 3;

  // Cycle number the ready pattern sees between reset release and cycle 0
  localparam longint RELEASE_SINK_CYCLE = -1;

  `include "bsu_hist_tb_scene.svh"
  `include "bsu_hist_tb_head.svh"
  `include "bsu_hist_tb_board.svh"
  `include "bsu_hist_tb_pacing.svh"
  `include "bsu_hist_tb_stats.svh"
  `include "bsu_hist_tb_env.svh"

endpackage
