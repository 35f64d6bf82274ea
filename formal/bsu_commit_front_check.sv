// Commit of one watched frame from the ingress into the pixel FIFO

module bsu_commit_front_check
  import bsu_pkg::*;
  import bsu_commit_pkg::*;
#(
    parameter int unsigned MAX_COLS      = 16,
    parameter int unsigned ECHOES        = 1,
    parameter int unsigned KERNEL_RADIUS = 1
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

    // Head stream and the former's pops, both free
    input logic        s_axis_tvalid_i,
    input logic [31:0] s_axis_tdata_i,
    input logic [ 2:0] s_axis_tuser_i,
    input logic        pix_ready_i,

    // Frame start that becomes the watched frame W
    input logic watch_i
);

  localparam int unsigned R = KERNEL_RADIUS;
  localparam int unsigned SLOT_W = $clog2(PIXEL_FIFO_DEPTH);

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  head_ctrl_t [           0:0] ctrl;
  logic                        commit;
  geom_t      [           0:0] geom_next;
  class_cfg_t [           0:0] class_cfg;
  logic                        err_valid;
  cause_e                      err_cause;
  logic       [ECHO_CNT_W-1:0] discard_count;
  logic       [           1:0] ingress_status;

  ingress_beat_t beat;
  logic          beat_valid;
  logic          abort_valid;
  cause_e        abort_cause;
  logic          pixel_room;
  logic          pix_valid;
  pixel_hdr_t    pix_hdr;

  // verilator lint_off PINCONNECTEMPTY
  // Read data, statistics, the frame-start copy, banks and echo words play no
  // part here.
  bsu_regfile #(
      .NUM_HEADS    (1),
      .MAX_COLS     (MAX_COLS),
      .ECHOES       (ECHOES),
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
      .pready_o          (),
      .pslverr_o         (),
      .irq_o             (),
      .ctrl_o            (ctrl),
      .commit_i          (commit),
      .geom_next_o       (geom_next),
      .class_cfg_o       (class_cfg),
      .start_load_i      (1'b0),
      .start_geom_o      (),
      .bank_load_i       (1'b0),
      .bank_load_parity_i(1'b0),
      .bank_o            (),
      .err_valid_i       (err_valid),
      .err_cause_i       (err_cause),
      .discard_count_i   (discard_count),
      .ingress_status_i  (ingress_status),
      .pub_valid_i       (1'b0),
      .pub_eof_i         ('0),
      .drop_valid_i      (1'b0),
      .drop_records_i    ('0)
  );

  bsu_ingress #(
      .HEAD         (0),
      .ECHOES       (ECHOES),
      .KERNEL_RADIUS(KERNEL_RADIUS)
  ) u_ingress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .enable_i       (ctrl[0].enable),
      .geom_next_i    (geom_next[0]),
      .commit_o       (commit),
      .pixel_room_i   (pixel_room),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .abort_valid_o  (abort_valid),
      .abort_cause_o  (abort_cause),
      .err_valid_o    (err_valid),
      .err_cause_o    (err_cause),
      .discard_count_o(discard_count),
      .status_o       (ingress_status)
  );

  bsu_classifier #(
      .ECHOES(ECHOES)
  ) u_classifier (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_valid_i (beat_valid),
      .beat_i       (beat),
      .abort_valid_i(abort_valid),
      .abort_cause_i(abort_cause),
      .cfg_i        (class_cfg[0]),
      .pixel_room_o (pixel_room),
      .pix_valid_o  (pix_valid),
      .pix_ready_i  (pix_ready_i),
      .pix_hdr_o    (pix_hdr),
      .pix_echoes_o ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Entries enter the FIFO in the former's order
  logic       push;
  pixel_hdr_t push_hdr;

  assign push     = u_classifier.push;
  assign push_hdr = u_classifier.push_entry.hdr;

  // verilator lint_off PINCONNECTEMPTY
  bsu_commit_stream #(
      .ASSUME(1'b0)
  ) u_stream (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(push),
      .ready_i(1'b1),
      .entry_i(entry_view(push_hdr, R)),
      .open_o ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Fields compared. The register-file proof shows that each set is copied
  // whole, so one field of each copy names its commit.
  typedef struct packed {
    logic [AMP_W-1:0]   amp_sat;
    logic [WIDTH_W-1:0] width_sat;
  } class_view_t;

  typedef struct packed {
    geom_t               geom;
    mode_e               mode;
    logic [MARGIN_W-1:0] margin;
  } bank_view_t;

  function automatic class_view_t class_view(input class_cfg_t cfg);
    return '{amp_sat: cfg.amp_sat, width_sat: cfg.width_sat};
  endfunction

  function automatic bank_view_t bank_view(input bank_cfg_t cfg);
    return '{geom: cfg.geom, mode: cfg.mode, margin: cfg.margin};
  endfunction

  // Watched frame

  logic              arm;
  class_cfg_t        shadow_class;
  bank_cfg_t         shadow_bank;
  class_cfg_t        committed_class;
  bank_cfg_t         committed_bank;

  logic [SLOT_W-1:0] write_slot;
  logic [SLOT_W-1:0] read_slot;
  logic              pop;

  assign arm             = u_regfile.g_head[0].u_head.arm_q;
  assign shadow_class    = u_regfile.g_head[0].u_head.shadow_class_q;
  assign shadow_bank     = u_regfile.g_head[0].u_head.shadow_bank_q;
  assign committed_class = u_regfile.g_head[0].u_head.committed_class_q;
  assign committed_bank  = u_regfile.g_head[0].u_head.committed_bank_q;
  assign write_slot      = u_classifier.u_pixel_fifo.write_ptr_q;
  assign read_slot       = u_classifier.u_pixel_fifo.read_ptr_q;
  assign pop             = pix_valid && pix_ready_i;

  logic              pick;
  logic              chosen_q;
  logic              current_q;
  logic              tracked_q;
  logic              queued_q;
  logic [SLOT_W-1:0] slot_q;
  logic              own_q;
  logic              opened_q;
  logic              wrong_q;
  class_view_t       expect_class_q;
  bank_view_t        expect_bank_q;

  logic              own_push;
  logic              own_open;
  logic              own_pixel;
  logic              own_row_r;

  assign pick = commit && !chosen_q && watch_i;

  // A beat in the classifier's input register at cycle t was accepted at t - 1,
  // so current_q names the frame of that beat and of an entry pushed at t.
  assign own_push = push && push_hdr.pixel_valid && push_hdr.frame_start && current_q && !tracked_q;
  assign own_open = pop && queued_q && (read_slot == slot_q);
  // W's pixels by FIFO order: behind its frame-start entry, up to the entry
  // that ends it
  assign own_pixel = push && own_q && push_hdr.pixel_valid && !push_hdr.abort_valid &&
                     !push_hdr.frame_start;
  assign own_row_r = own_pixel && (32'(push_hdr.row) >= R);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q       <= 1'b0;
      current_q      <= 1'b0;
      tracked_q      <= 1'b0;
      queued_q       <= 1'b0;
      slot_q         <= '0;
      own_q          <= 1'b0;
      opened_q       <= 1'b0;
      wrong_q        <= 1'b0;
      expect_class_q <= '0;
      expect_bank_q  <= '0;
    end else begin
      current_q <= pick || (current_q && !commit);
      if (pick) begin
        chosen_q       <= 1'b1;
        expect_class_q <= class_view(arm ? shadow_class : committed_class);
        expect_bank_q  <= bank_view(arm ? shadow_bank : committed_bank);
      end

      if (own_push) begin
        tracked_q <= 1'b1;
        queued_q  <= 1'b1;
        slot_q    <= write_slot;
        own_q     <= 1'b1;
      end else if (push && (push_hdr.abort_valid || push_hdr.frame_start || push_hdr.frame_end)) begin
        own_q <= 1'b0;
      end

      // The frame-start copy takes the committed set as W opens
      if (own_open) begin
        queued_q <= 1'b0;
        opened_q <= 1'b1;
        wrong_q  <= bank_view(committed_bank) != expect_bank_q;
      end
    end
  end

  // Checks
  always_comb begin
    if (rst_ni) begin
      // Every beat of W is classified with the fields of W's commit, and the
      // ingress frames W with its geometry.
      if (u_classifier.beat_valid_q && current_q) begin
        assert (class_view(class_cfg[0]) == expect_class_q);
      end
      if (current_q) begin
        assert (u_ingress.last_col_q == COL_W'(expect_bank_q.geom.cols - 1'b1));
        assert (u_ingress.last_row_q == ROW_W'(expect_bank_q.geom.rows - 1'b1));
      end

      // W's frame-start pixel is the entry we watch
      if (own_open) assert (pix_hdr.pixel_valid && pix_hdr.frame_start);

      // While W's first pixel waits in the FIFO, W fills at most the FIFO,
      // so all of W's beats so far lie in row 0
      if (queued_q && current_q) begin
        assert (u_ingress.row_q == '0);
        assert (32'(u_ingress.col_q) <= 32'(u_classifier.fifo_level) + 2);
        if (u_classifier.beat_valid_q) assert (u_classifier.beat_q.row == '0);
      end

      // No commit while W is the ingress frame, so W opens with its own set
      if (current_q) assert (bank_view(committed_bank) == expect_bank_q);
      if (current_q && opened_q) assert (!wrong_q);

      // W's pixels come from W's frame in the ingress. One in row R comes
      // only after W's frame-start pixel has left the FIFO and the copy took
      // W's set.
      if (own_pixel) assert (current_q);
      if (own_row_r) assert (opened_q && !wrong_q);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (own_open && (bank_view(committed_bank) != expect_bank_q));
      cover (own_row_r);
    end
  end

endmodule
