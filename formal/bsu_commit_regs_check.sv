// Register file: shadow, arm, committed set, frame-start copy and frame banks of every head

module bsu_commit_regs_check
  import bsu_pkg::*;
#(
    parameter int unsigned NUM_HEADS     = 2,
    parameter int unsigned MAX_COLS      = 64,
    parameter int unsigned KERNEL_RADIUS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,

    // Frame starts, start loads and bank loads, free
    input logic [NUM_HEADS-1:0] commit_i,
    input logic [NUM_HEADS-1:0] start_load_i,
    input logic [NUM_HEADS-1:0] bank_load_i,
    input logic [NUM_HEADS-1:0] bank_load_parity_i
);

  localparam int unsigned WORD_W = 6;

  // Word offsets inside a head block
  localparam int unsigned ARM = 'h04 / 4;
  localparam int unsigned GEOMETRY = 'h20 / 4;
  localparam int unsigned W_SHIFT = 'h38 / 4;
  localparam int unsigned KERNEL0 = 'h40 / 4;
  localparam int unsigned WTABLE3 = 'h64 / 4;
  localparam int unsigned ITABLE0 = 'h80 / 4;
  localparam int unsigned ITABLE15 = 'hBC / 4;

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  geom_t      [NUM_HEADS-1:0]      geom_next;
  class_cfg_t [NUM_HEADS-1:0]      class_cfg;
  geom_t      [NUM_HEADS-1:0]      start_geom;
  bank_cfg_t  [NUM_HEADS-1:0][1:0] bank;
  logic                            pready;

  // verilator lint_off PINCONNECTEMPTY
  // Read data, events and statistics play no part in the commit.
  bsu_regfile #(
      .NUM_HEADS    (NUM_HEADS),
      .MAX_COLS     (MAX_COLS),
      .ECHOES       (2),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_regfile (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pprot_i           (3'b0),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .prdata_o          (),
      .pready_o          (pready),
      .pslverr_o         (),
      .irq_o             (),
      .ctrl_o            (),
      .commit_i          (commit_i),
      .geom_next_o       (geom_next),
      .class_cfg_o       (class_cfg),
      .start_load_i      (start_load_i),
      .start_geom_o      (start_geom),
      .bank_load_i       (bank_load_i),
      .bank_load_parity_i(bank_load_parity_i),
      .bank_o            (bank),
      .err_valid_i       ('0),
      .err_cause_i       ('0),
      .discard_count_i   ('0),
      .ingress_status_i  ('0),
      .pub_valid_i       (1'b0),
      .pub_eof_i         ('0),
      .drop_valid_i      ('0),
      .drop_records_i    ('0)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Accesses, decoded from the map
  logic                 access;
  logic [WORD_W-1:0]    word;
  logic [NUM_HEADS-1:0] head_write;
  logic [NUM_HEADS-1:0] arm_write;
  logic [NUM_HEADS-1:0] shadow_write;
  logic                 past_q;

  assign access = psel_i && penable_i && !pready;
  assign word   = paddr_i[2+:WORD_W];

  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      head_write[h] = access && pwrite_i && (32'(paddr_i[APB_ADDR_W-1:8]) == h + 1);
      arm_write[h] = head_write[h] && (32'(word) == ARM) && (pstrb_i == '1) && pwdata_i[0];
      shadow_write[h] = head_write[h] &&
          (((32'(word) >= GEOMETRY) && (32'(word) <= W_SHIFT)) ||
           ((32'(word) >= KERNEL0) && (32'(word) <= WTABLE3)) ||
           ((32'(word) >= ITABLE0) && (32'(word) <= ITABLE15)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) past_q <= 1'b0;
    else past_q <= 1'b1;
  end

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    logic       arm_q;
    logic       take;
    logic       rtl_arm;
    class_cfg_t shadow_class;
    bank_cfg_t  shadow_bank;
    class_cfg_t committed_class;
    bank_cfg_t  committed_bank;
    bank_cfg_t  start_bank;

    // Previous cycle
    logic            take_q;
    logic            write_q;
    logic            start_q;
    logic            load_q;
    logic            load_parity_q;
    class_cfg_t      shadow_class_q;
    bank_cfg_t       shadow_bank_q;
    class_cfg_t      committed_class_q;
    bank_cfg_t       committed_bank_q;
    bank_cfg_t       start_bank_q;
    bank_cfg_t [1:0] bank_q;

    assign rtl_arm         = u_regfile.g_head[h].u_head.arm_q;
    assign shadow_class    = u_regfile.g_head[h].u_head.shadow_class_q;
    assign shadow_bank     = u_regfile.g_head[h].u_head.shadow_bank_q;
    assign committed_class = u_regfile.g_head[h].u_head.committed_class_q;
    assign committed_bank  = u_regfile.g_head[h].u_head.committed_bank_q;
    assign start_bank      = u_regfile.g_head[h].u_head.start_bank_q;

    // ARM as software sees it: set by a write of 1, cleared by a frame start,
    // and the write wins when both meet
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) arm_q <= 1'b0;
      else arm_q <= (arm_q && !commit_i[h]) || arm_write[h];
    end

    assign take = commit_i[h] && arm_q;

    always_ff @(posedge clk_i) begin
      take_q            <= take;
      write_q           <= shadow_write[h];
      start_q           <= start_load_i[h];
      load_q            <= bank_load_i[h];
      load_parity_q     <= bank_load_parity_i[h];
      shadow_class_q    <= shadow_class;
      shadow_bank_q     <= shadow_bank;
      committed_class_q <= committed_class;
      committed_bank_q  <= committed_bank;
      start_bank_q      <= start_bank;
      bank_q            <= bank[h];
    end

    always_comb begin
      if (rst_ni) begin
        assert (rtl_arm == arm_q);
        assert (class_cfg[h] == committed_class);
        assert (geom_next[h] == (arm_q ? shadow_bank.geom : committed_bank.geom));
        assert (start_geom[h] == start_bank.geom);
        assert (bank[h] == u_regfile.g_head[h].u_head.bank_q);

        if (past_q) begin
          // An armed frame start copies the whole shadow as it stood before
          // any write of the same cycle, and nothing else changes the set.
          if (take_q) begin
            assert (committed_class == shadow_class_q);
            assert (committed_bank == shadow_bank_q);
          end else begin
            assert (committed_class == committed_class_q);
            assert (committed_bank == committed_bank_q);
          end

          // Only a write changes the shadow, so a commit leaves it as it was
          if (!write_q) begin
            assert (shadow_class == shadow_class_q);
            assert (shadow_bank == shadow_bank_q);
          end

          // A start load copies the committed set as it stood before a commit
          // of the same cycle
          if (start_q) assert (start_bank == committed_bank_q);
          else assert (start_bank == start_bank_q);

          // A bank changes only when its own parity loads, from the frame-start
          // copy as it stood before a start load of the same cycle
          for (int unsigned p = 0; p < 2; p++) begin
            if (load_q && (load_parity_q == 1'(p))) assert (bank[h][p] == start_bank_q);
            else assert (bank[h][p] == bank_q[p]);
          end
        end
      end
    end

    // Reachability
    always_comb begin
      if (rst_ni) begin
        cover (take && shadow_write[h]);
        cover (take && arm_write[h]);
        cover (commit_i[h] && !arm_q);
        cover (past_q && take_q && write_q && (shadow_bank != committed_bank));
        cover (past_q && take_q && start_q && (start_bank != committed_bank));
        cover (past_q && start_q && load_q && (bank[h][load_parity_q] != start_bank));
      end
    end
  end

endmodule
