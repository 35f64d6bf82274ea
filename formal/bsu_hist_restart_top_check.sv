// Histogram engine: every head's statistics counters restart on a zero increment

module bsu_hist_restart_top_check
  import bsu_hist_pkg::*;
#(
    parameter int unsigned NUM_HEADS = 2,
    parameter int unsigned GROUP     = 16,
    parameter int unsigned BINS      = 512,
    parameter int unsigned ECHOES    = 3,
    parameter int unsigned MAX_COLS  = 512
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [ NUM_HEADS-1:0]       s_axis_tvalid_i,
    input logic [ NUM_HEADS-1:0][31:0] s_axis_tdata_i,
    input logic [ NUM_HEADS-1:0][ 3:0] s_axis_tuser_i,
    input logic [ NUM_HEADS-1:0]       m_axis_tready_i,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pwrite_i,
    input logic [APB_ADDR_W-1:0]       paddr_i,
    input logic [APB_DATA_W-1:0]       pwdata_i,
    input logic [           3:0]       pstrb_i,
    input logic [           2:0]       pprot_i
);

  localparam int unsigned COUNTERS = 5;

  logic [ NUM_HEADS-1:0]       s_axis_tready;
  logic [ NUM_HEADS-1:0]       m_axis_tvalid;
  logic [ NUM_HEADS-1:0][31:0] m_axis_tdata;
  logic [ NUM_HEADS-1:0][ 2:0] m_axis_tuser;
  logic [APB_DATA_W-1:0]       prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;

  bsu_hist_top #(
      .NUM_HEADS(NUM_HEADS),
      .GROUP    (GROUP),
      .BINS     (BINS),
      .ECHOES   (ECHOES),
      .MAX_COLS (MAX_COLS)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tuser_o (m_axis_tuser),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Every port is free. The .sby file cuts each head's word stream at the
  // accumulator and the lanes' outputs, so the scans see any word stream and
  // any echo lists.
  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Restart increments
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head_check
    for (genvar c = 0; c < COUNTERS; c++) begin : g_counter_check
      always_comb begin
        if (u_top.rst_n && u_top.g_head[h].u_echo.close_q) begin
          a_restart_empty : assert (u_top.g_head[h].u_echo.increment_q[c] == '0);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (u_top.rst_n) begin
      cover (u_top.g_head[NUM_HEADS-1].u_echo.close_q &&
             u_top.g_head[NUM_HEADS-1].u_echo.g_counter[0].low_q != '0);
    end
  end

endmodule
