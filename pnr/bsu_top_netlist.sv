// Parameterized face of a synthesized bsu_top netlist, for the top-level testbenches

module bsu_top
  import bsu_pkg::*;
#(
  parameter int unsigned NUM_HEADS     = 2,
  parameter int unsigned MAX_COLS      = 512,
  parameter int unsigned ECHOES        = 3,
  parameter int unsigned KERNEL_RADIUS = 2
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic [NUM_HEADS-1:0]       s_axis_tvalid_i,
  output logic [NUM_HEADS-1:0]       s_axis_tready_o,
  input  logic [NUM_HEADS-1:0][31:0] s_axis_tdata_i,
  input  logic [NUM_HEADS-1:0][2:0]  s_axis_tuser_i,
  output logic                       m_axis_tvalid_o,
  input  logic                       m_axis_tready_i,
  output logic [63:0]                m_axis_tdata_o,
  output logic                       m_axis_tlast_o,
  input  logic                       psel_i,
  input  logic                       penable_i,
  input  logic                       pwrite_i,
  input  logic [APB_ADDR_W-1:0]      paddr_i,
  input  logic [APB_DATA_W-1:0]      pwdata_i,
  input  logic [3:0]                 pstrb_i,
  input  logic [2:0]                 pprot_i,
  output logic [APB_DATA_W-1:0]      prdata_o,
  output logic                       pready_o,
  output logic                       pslverr_o,
  output logic                       irq_o
);

  // The netlist is built for one set of parameters and has none of its own.
  bsu_top_gates u_gates (.*);

endmodule
