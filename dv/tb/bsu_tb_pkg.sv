// Testbench classes of the blooming suppressor top
package bsu_tb_pkg;
  import bsu_pkg::*;

  // Run limits
  localparam int ERROR_LIMIT = 20;
  localparam int DRAIN_IDLE_CYCLES = 64;
  localparam int POLL_PERIOD = 256;
  localparam int LATENCY_ALLOWANCE = 160;
  localparam int INITIAL_RESET_CYCLES = 5;

  // Epochs of a scene, which its resets separate
  localparam int MAX_EPOCHS = 8;

  // Cycle number the ready pattern sees while reset is asserted
  localparam longint RESET_SINK_CYCLE = -3;

  // The poller starts a read burst only when the next scene access is further
  // away than this, so scene accesses keep their cycles.
  localparam int POLL_GUARD_CYCLES = 48;

  // Register offsets
  localparam logic [11:0] HEAD_BLOCK = 12'h100;
  localparam logic [7:0] REG_DROP_TOTAL = 8'h18;
  localparam logic [7:0] REG_FRAME_COUNT = 8'hC0;
  localparam logic [7:0] REG_ST_FIRST = 8'hC4;
  localparam int STAT_REGS = 8;

  // Scene lines
  typedef enum int {
    ACCESS_WRITE,
    ACCESS_READ,
    ACCESS_IRQ
  } access_kind_e;

  typedef enum int {
    SINK_ALWAYS,
    SINK_RANDOM,
    SINK_STALL
  } sink_kind_e;

  // Failure log
  int error_count = 0;
  string first_error = "";
  bit trace = 0;
  int records_file = 0;

  function automatic void report_error(string message);
    if (error_count == 0) first_error = message;
    error_count++;
    if (error_count <= ERROR_LIMIT) $display("ERROR: %s", message);
  endfunction

  function automatic void note(string message);
    $display("NOTE: %s", message);
  endfunction

  function automatic logic [11:0] head_reg(int head, logic [7:0] offset);
    return HEAD_BLOCK * 12'(head + 1) + 12'(offset);
  endfunction

  function automatic string describe(logic [63:0] word);
    record_t rec;
    rec = record_t'(word);
    return $sformatf(
        "row %0d col %0d echo %0d ghost %0d conf %0d amp %0d range %0d last %0d",
        rec.row,
        rec.col,
        rec.echo_index,
        rec.ghost,
        rec.confidence,
        rec.amp,
        rec.range,
        rec.last
    );
  endfunction

  `include "bsu_tb_scene.svh"
  `include "bsu_tb_head.svh"
  `include "bsu_tb_apb.svh"
  `include "bsu_tb_sink.svh"
  `include "bsu_tb_latency.svh"
  `include "bsu_tb_scoreboard.svh"
  `include "bsu_tb_stats.svh"
  `include "bsu_tb_env.svh"

endpackage
