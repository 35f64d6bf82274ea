// The accumulator of one head holds two banks of BINS words, one 8-bit count per lane in
// each word. Hits go into the fill bank as a three-stage read-modify-write, one a cycle,
// and a hit to a word still in flight takes the pipeline's copy. A seal hands the bank to
// the scan, which reads it bin by bin while we write each word back as zero. After reset
// one sweep clears both banks before the first entry is taken.

`include "bsu_assert.svh"

module bsu_hist_accum
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP = 16,
    parameter int unsigned BINS  = 512
) (
    input  logic clk_i,
    // The assertions sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic clear_done_o,

    // Hit FIFO head
    input  logic       entry_valid_i,
    input  hit_entry_t entry_i,
    input  desc_t      entry_desc_i,
    output logic       entry_pop_o,

    // Word stream to the scan
    input  logic                            scan_ready_i,
    output logic                            word_valid_o,
    output logic                            word_first_o,
    output logic                            word_last_o,
    output logic  [GROUP-1:0][HCOUNT_W-1:0] word_o,
    output desc_t                           word_desc_o
);

  localparam int unsigned ADDR_W = $clog2(BINS);
  localparam int unsigned SEL_W = $clog2(GROUP);
  localparam int unsigned WORD_W = GROUP * HCOUNT_W;
  localparam logic [ADDR_W-1:0] LAST_BIN = ADDR_W'(BINS - 1);
  localparam logic [HCOUNT_W-1:0] COUNT_MAX = '1;

  typedef logic [GROUP-1:0][HCOUNT_W-1:0] word_t;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_FILL,
    BANK_SEALED,
    BANK_SCANNING
  } bank_state_e;

  // Build checks
  // The product's sizes are checked at the top. Smaller ones serve the proofs.
  initial begin
    if (GROUP < 2 || GROUP > (1 << LANE_W)) $fatal(1, "GROUP must be 2 to %0d", 1 << LANE_W);
    if (BINS < 2 || BINS > (1 << BIN_W)) $fatal(1, "BINS must be 2 to %0d", 1 << BIN_W);
  end

  // Clear sweep
  logic                     clear_done_q;
  logic                     clear_last;
  logic        [ADDR_W-1:0] clear_addr_q;

  // Bank ownership
  bank_state_e              state_q        [2];
  bank_state_e              state_d        [2];
  logic                     fill_bank_q;
  logic                     fill_bank_d;
  logic                     scan_bank_q;
  desc_t                    desc_q         [2];

  // Hit pipeline, from pop and read to increment and write
  logic                     pop;
  logic                     hit_read;
  logic                     seal;
  logic                     hit1_q;
  logic                     bank1_q;
  logic        [ SEL_W-1:0] lane1_q;
  logic        [ADDR_W-1:0] bin1_q;
  logic                     hit2_q;
  logic                     bank2_q;
  logic        [ SEL_W-1:0] lane2_q;
  logic        [ADDR_W-1:0] bin2_q;
  word_t                    count2_q;
  word_t                    count2_d;
  word_t                    sum2;
  logic                     hit3_q;
  logic                     bank3_q;
  logic        [ADDR_W-1:0] bin3_q;
  word_t                    sum3_q;

  // Stream pipeline, from read to output word
  logic                     stream_start;
  logic                     scan_bank_busy;
  logic                     reading_q;
  logic        [ADDR_W-1:0] read_addr_q;
  logic                     zero_q;
  logic        [ADDR_W-1:0] zero_addr_q;
  logic                     scan_end;
  logic                     out_valid_q;
  logic                     out_first_q;
  logic                     out_last_q;
  word_t                    out_word_q;
  desc_t                    out_desc_q;

  // RAM ports, one per bank
  logic                     ram_we         [2];
  logic        [ADDR_W-1:0] ram_waddr      [2];
  logic        [WORD_W-1:0] ram_wdata      [2];
  logic        [ GROUP-1:0] ram_wmask      [2];
  logic                     ram_re         [2];
  logic        [ADDR_W-1:0] ram_raddr      [2];
  logic        [WORD_W-1:0] ram_rdata      [2];

  // Clear sweep after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_done_q <= 1'b0;
      clear_addr_q <= '0;
    end else if (!clear_done_q) begin
      clear_addr_q <= clear_addr_q + ADDR_W'(1);
      if (clear_last) clear_done_q <= 1'b1;
    end
  end

  assign clear_last   = !clear_done_q && (clear_addr_q == LAST_BIN);
  assign clear_done_o = clear_done_q;

  // Pop
  assign pop          = entry_valid_i && (state_q[fill_bank_q] == BANK_FILL);
  assign hit_read     = pop && entry_i.hit;
  assign seal         = pop && entry_i.seal;
  assign entry_pop_o  = pop;

  // Bank states
  // Fill alternates between the banks, so the scan takes them in the same order.
  assign fill_bank_d  = seal ? !fill_bank_q : fill_bank_q;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      state_d[b] = state_q[b];
      unique case (state_q[b])
        BANK_FREE: begin
          if ((clear_done_q || clear_last) && fill_bank_d == 1'(b)) state_d[b] = BANK_FILL;
        end
        BANK_FILL: begin
          if (seal) state_d[b] = BANK_SEALED;
        end
        BANK_SEALED: begin
          if (stream_start && scan_bank_q == 1'(b)) state_d[b] = BANK_SCANNING;
        end
        BANK_SCANNING: begin
          if (scan_end) state_d[b] = (fill_bank_d == 1'(b)) ? BANK_FILL : BANK_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q[0]  <= BANK_FREE;
      state_q[1]  <= BANK_FREE;
      fill_bank_q <= 1'b0;
      scan_bank_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      fill_bank_q <= fill_bank_d;
      if (scan_end) scan_bank_q <= !scan_bank_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seal) desc_q[fill_bank_q] <= entry_desc_i;
  end

  // Hit pipeline control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit1_q <= 1'b0;
      hit2_q <= 1'b0;
      hit3_q <= 1'b0;
    end else begin
      hit1_q <= hit_read;
      hit2_q <= hit1_q;
      hit3_q <= hit2_q;
    end
  end

  // Read data with forwarding
  // A word written in this cycle or the last one is not yet in the read data,
  // and a read in the cycle of its write returns X, so we take the newest copy
  // from the pipeline.
  always_comb begin
    if (hit2_q && bank2_q == bank1_q && bin2_q == bin1_q) begin
      count2_d = sum2;
    end else if (hit3_q && bank3_q == bank1_q && bin3_q == bin1_q) begin
      count2_d = sum3_q;
    end else begin
      count2_d = ram_rdata[bank1_q];
    end
  end

  // Increment, held at the top
  // A lane can only pass 255 in a discard group (a 256th shot), which we let saturate.
  always_comb begin
    sum2 = count2_q;
    if (count2_q[lane2_q] != COUNT_MAX) sum2[lane2_q] = count2_q[lane2_q] + HCOUNT_W'(1);
  end

  always_ff @(posedge clk_i) begin
    bank1_q  <= fill_bank_q;
    lane1_q  <= SEL_W'(entry_i.lane);
    bin1_q   <= ADDR_W'(entry_i.bin);
    bank2_q  <= bank1_q;
    lane2_q  <= lane1_q;
    bin2_q   <= bin1_q;
    count2_q <= count2_d;
    bank3_q  <= bank2_q;
    bin3_q   <= bin2_q;
    sum3_q   <= sum2;
  end

  // Stream control
  // The first read follows the start by a cycle, so a hit still in its read-data
  // stage holds the start back, and one in its write stage does not. A new stream
  // also waits until the previous one has left the output register.
  assign scan_bank_busy = hit1_q && (bank1_q == scan_bank_q);
  assign stream_start = (state_q[scan_bank_q] == BANK_SEALED) && scan_ready_i && !scan_bank_busy &&
                        !reading_q && !zero_q && !out_valid_q;
  assign scan_end = zero_q && (zero_addr_q == LAST_BIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q   <= 1'b0;
      read_addr_q <= '0;
      zero_q      <= 1'b0;
      zero_addr_q <= '0;
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      if (stream_start) begin
        reading_q   <= 1'b1;
        read_addr_q <= '0;
      end else if (reading_q) begin
        reading_q   <= (read_addr_q != LAST_BIN);
        read_addr_q <= read_addr_q + ADDR_W'(1);
      end
      zero_q      <= reading_q;
      zero_addr_q <= read_addr_q;
      out_valid_q <= zero_q;
      out_first_q <= zero_q && (zero_addr_q == '0);
      out_last_q  <= zero_q && (zero_addr_q == LAST_BIN);
    end
  end

  // Output word and its descriptor
  always_ff @(posedge clk_i) begin
    if (zero_q) out_word_q <= ram_rdata[scan_bank_q];
    if (zero_q && zero_addr_q == '0) out_desc_q <= desc_q[scan_bank_q];
  end

  assign word_valid_o = out_valid_q;
  assign word_first_o = out_first_q;
  assign word_last_o  = out_last_q;
  assign word_o       = out_word_q;
  assign word_desc_o  = out_desc_q;

  // Bank RAMs
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic hit_write;
    logic zero_write;

    assign hit_write  = hit2_q && (bank2_q == 1'(b));
    assign zero_write = zero_q && (scan_bank_q == 1'(b));

    always_comb begin
      ram_we[b]    = !clear_done_q || hit_write || zero_write;
      ram_waddr[b] = !clear_done_q ? clear_addr_q : hit_write ? bin2_q : zero_addr_q;
      ram_wdata[b] = hit_write ? sum2 : '0;
      ram_wmask[b] = '1;
      if (hit_write) ram_wmask[b] = GROUP'(1) << lane2_q;

      ram_re[b]    = (hit_read && fill_bank_q == 1'(b)) || (reading_q && scan_bank_q == 1'(b));
      ram_raddr[b] = (hit_read && fill_bank_q == 1'(b)) ? ADDR_W'(entry_i.bin) : read_addr_q;
    end

    bsu_sram_2p #(
        .WORDS(BINS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_we[b]),
        .waddr_i(ram_waddr[b]),
        .wdata_i(ram_wdata[b]),
        .wmask_i(ram_wmask[b]),
        .re_i   (ram_re[b]),
        .raddr_i(ram_raddr[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  // Checks

  `BSU_ASSERT_KNOWN(a_pop_known, entry_pop_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_stream_flags_known, {word_valid_o, word_first_o, word_last_o}, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_clear_done_known, clear_done_o, clk_i, rst_ni)
  `BSU_ASSERT(a_word_known, word_valid_o |-> !$isunknown(word_o), clk_i, rst_ni)
  `BSU_ASSERT(a_entry_known, entry_pop_o |-> !$isunknown({entry_i.hit, entry_i.seal}), clk_i,
              rst_ni)
  `BSU_ASSERT(a_hit_known, hit_read |-> !$isunknown({entry_i.lane, entry_i.bin}), clk_i, rst_ni)
  `BSU_ASSERT(a_clear_done_stays, clear_done_o |=> clear_done_o, clk_i, rst_ni)

  // Entries
  `BSU_ASSERT(a_pop_with_fill_bank,
              entry_pop_o |-> entry_valid_i && clear_done_q && state_q[fill_bank_q] == BANK_FILL,
              clk_i, rst_ni)
  `BSU_ASSERT(a_hit_in_range, hit_read |-> (32'(entry_i.bin) < BINS && 32'(entry_i.lane) < GROUP),
              clk_i, rst_ni)

  // Ownership
  // A bank is accumulated only in fill and sealed, and only the scan touches it in scanning.
  `BSU_ASSERT(a_one_fill_bank, !(state_q[0] == BANK_FILL && state_q[1] == BANK_FILL), clk_i, rst_ni)
  `BSU_ASSERT(a_one_scan_bank, !(state_q[0] == BANK_SCANNING && state_q[1] == BANK_SCANNING),
              clk_i, rst_ni)
  `BSU_ASSERT(a_hit_read_outside_scan, hit1_q |-> state_q[bank1_q] != BANK_SCANNING, clk_i, rst_ni)
  `BSU_ASSERT(a_hit_write_outside_scan, hit2_q |-> state_q[bank2_q] != BANK_SCANNING, clk_i, rst_ni)
  `BSU_ASSERT(a_stream_owns_bank, (reading_q || zero_q) |-> state_q[scan_bank_q] == BANK_SCANNING,
              clk_i, rst_ni)
  `BSU_ASSERT(a_fill_scan_apart, !(hit2_q && zero_q && bank2_q == scan_bank_q), clk_i, rst_ni)
  `BSU_ASSERT(a_banks_free_in_clear,
              !clear_done_q |-> state_q[0] == BANK_FREE && state_q[1] == BANK_FREE, clk_i, rst_ni)
  `BSU_ASSERT(a_idle_in_clear,
              !clear_done_q |-> !(hit1_q || hit2_q || reading_q || zero_q || out_valid_q), clk_i,
              rst_ni)

  // Stream shape
  `BSU_ASSERT(a_desc_stable, (word_valid_o && !word_first_o) |-> $stable(word_desc_o), clk_i,
              rst_ni)

`ifndef BSU_ASSERTIONS_OFF
  // Reference counts of both banks, checked on every word the stream reads
  word_t ref_q[2][BINS];

  always_ff @(posedge clk_i) begin
    if (!clear_done_q) begin
      ref_q[0][clear_addr_q] <= '0;
      ref_q[1][clear_addr_q] <= '0;
    end
    if (hit_read && ref_q[fill_bank_q][ADDR_W'(entry_i.bin)][SEL_W'(entry_i.lane)] != COUNT_MAX) begin
      ref_q[fill_bank_q][ADDR_W'(entry_i.bin)][SEL_W'(entry_i.lane)] <=
          ref_q[fill_bank_q][ADDR_W'(entry_i.bin)][SEL_W'(entry_i.lane)] + HCOUNT_W'(1);
    end
    if (zero_q) ref_q[scan_bank_q][zero_addr_q] <= '0;
  end

  `BSU_ASSERT(a_word_count, zero_q |-> (ram_rdata[scan_bank_q] == ref_q[scan_bank_q][zero_addr_q]),
              clk_i, rst_ni)
  `BSU_ASSERT(a_read_port_single, !(hit_read && reading_q && fill_bank_q == scan_bank_q), clk_i,
              rst_ni)

  // Descriptors in seal order, for the streams that follow
  desc_t seal_desc_q[2];
  logic seal_index_q;
  logic stream_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seal_index_q   <= 1'b0;
      stream_index_q <= 1'b0;
    end else begin
      if (seal) seal_index_q <= !seal_index_q;
      if (word_valid_o && word_last_o) stream_index_q <= !stream_index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seal) seal_desc_q[seal_index_q] <= entry_desc_i;
  end

  `BSU_ASSERT(a_word_desc_of_seal, word_valid_o |-> (word_desc_o == seal_desc_q[stream_index_q]),
              clk_i, rst_ni)

  // Reference counter of the words of a stream
  logic [  ADDR_W:0] stream_words_q;
  logic [ADDR_W-1:0] stream_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_words_q <= '0;
    end else if (word_valid_o) begin
      stream_words_q <= (stream_words_q == (ADDR_W + 1)'(BINS - 1)) ? '0 : stream_words_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zero_q) stream_bin_q <= zero_addr_q;
  end

  `BSU_ASSERT(a_stream_first, word_valid_o |-> (word_first_o == (stream_words_q == '0)), clk_i,
              rst_ni)
  `BSU_ASSERT(a_stream_last,
              word_valid_o |-> (word_last_o == (stream_words_q == (ADDR_W + 1)'(BINS - 1))), clk_i,
              rst_ni)
  `BSU_ASSERT(a_stream_unbroken, (stream_words_q != '0) |-> word_valid_o, clk_i, rst_ni)
  `BSU_ASSERT(a_stream_in_order, word_valid_o |-> ((ADDR_W + 1)'(stream_bin_q) == stream_words_q),
              clk_i, rst_ni)

  // Saturation only in discard groups, checked when the bank is streamed
  logic [1:0] saturated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (state_q[b] == BANK_SCANNING) begin
          saturated_q[b] <= 1'b0;
        end else if (hit2_q && bank2_q == 1'(b) && count2_q[lane2_q] == COUNT_MAX) begin
          saturated_q[b] <= 1'b1;
        end
      end
    end
  end

  `BSU_ASSERT(a_count_no_wrap,
              stream_start |-> (!saturated_q[scan_bank_q] || desc_q[scan_bank_q].discard), clk_i,
              rst_ni)

  // Freed banks are all zero, from a record of the words written non-zero
  logic [1:0][BINS-1:0] nonzero_q;
  logic [1:0]           freed_q;

  function automatic logic [WORD_W-1:0] masked_data(logic [WORD_W-1:0] data,
                                                    logic [GROUP-1:0] mask);
    for (int unsigned i = 0; i < GROUP; i++) begin
      if (!mask[i]) data[i*HCOUNT_W+:HCOUNT_W] = '0;
    end
    return data;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (ram_we[b]) begin
        nonzero_q[b][ram_waddr[b]] <= (masked_data(ram_wdata[b], ram_wmask[b]) !== '0) ||
            (nonzero_q[b][ram_waddr[b]] && ram_wmask[b] != '1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        freed_q[b] <= scan_end && scan_bank_q == 1'(b);
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_freed_check
    `BSU_ASSERT(a_freed_bank_zero, freed_q[b] |-> (nonzero_q[b] == '0), clk_i, rst_ni)
  end
`endif

  // Coverage
  `BSU_COVER(c_forward_next, hit1_q && hit2_q && bank1_q == bank2_q && bin1_q == bin2_q, clk_i,
             rst_ni)
  `BSU_COVER(c_forward_second, hit1_q && hit3_q && bank1_q == bank3_q && bin1_q == bin3_q, clk_i,
             rst_ni)
  `BSU_COVER(c_hit_after_seal, $past(seal) && hit_read, clk_i, rst_ni)
  `BSU_COVER(c_wait_for_bank, entry_valid_i && !pop && clear_done_q, clk_i, rst_ni)
  `BSU_COVER(c_stream_after_stream, stream_start && $past(scan_end, 2), clk_i, rst_ni)

endmodule
