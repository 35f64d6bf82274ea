// The accumulator of one head holds two banks of BINS words, one 8-bit count per lane in
// each word. Hits go into the fill bank as a three-stage read-modify-write, one a cycle,
// and a hit to a word still in flight takes the pipeline's copy. A live bit per word in
// flops makes a word read as zero until its first hit, so a bank is cleared in one cycle:
// after the scan has read it, or at the seal of a discard group, and the next group fills
// it at once, starting with the hit that may share the discard seal's entry. Every sealed
// group waits in a queue and goes to the scan in seal order, a discard group as one empty
// word. A discard seal that finds a discard group still waiting at the tail of the queue
// takes its place and adds one to its merged frames, so a run of cut frames holds one place.

`include "bsu_assert.svh"

module bsu_hist_accum
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP = 16,
    parameter int unsigned BINS  = 512
) (
    input logic clk_i,
    // The assertions sample the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Hit FIFO head
    input  logic       entry_valid_i,
    input  hit_entry_t entry_i,
    input  desc_t      entry_desc_i,
    output logic       entry_pop_o,

    // Word stream to the scan
    input  logic                                    scan_ready_i,
    output logic                                    word_valid_o,
    output logic                                    word_first_o,
    output logic                                    word_last_o,
    output logic  [        GROUP-1:0][HCOUNT_W-1:0] word_o,
    output desc_t                                   word_desc_o,
    output logic  [FRAME_COUNT_W-1:0]               word_merged_o
);

  localparam int unsigned ADDR_W = $clog2(BINS);
  localparam int unsigned SEL_W = $clog2(GROUP);
  localparam int unsigned WORD_W = GROUP * HCOUNT_W;
  localparam int unsigned LEVEL_W = $clog2(GROUP_QUEUE_DEPTH + 1);
  localparam int unsigned INDEX_W = $clog2(GROUP_QUEUE_DEPTH);
  localparam logic [LEVEL_W-1:0] QUEUE_FULL = LEVEL_W'(GROUP_QUEUE_DEPTH);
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
    if (GROUP_QUEUE_DEPTH < 2 || (GROUP_QUEUE_DEPTH & (GROUP_QUEUE_DEPTH - 1)) != 0) begin
      $fatal(1, "GROUP_QUEUE_DEPTH must be a power of two");
    end
  end

  // Bank ownership
  bank_state_e                     state_q        [                2];
  bank_state_e                     state_d        [                2];
  logic                            fill_bank_q;
  logic                            fill_bank_d;
  logic                            scan_bank_q;
  logic        [              1:0] bank_clear;
  logic        [         BINS-1:0] live_q         [                2];

  // Sealed groups in seal order
  desc_t                           queue_desc_q   [GROUP_QUEUE_DEPTH];
  logic        [FRAME_COUNT_W-1:0] queue_merged_q [GROUP_QUEUE_DEPTH];
  logic        [      INDEX_W-1:0] queue_write_q;
  logic        [      INDEX_W-1:0] queue_read_q;
  logic        [      INDEX_W-1:0] queue_tail;
  logic        [      LEVEL_W-1:0] queue_count_q;
  logic                            queue_open_q;
  logic                            queue_full;
  logic                            queue_empty;
  logic                            queue_pop;
  logic                            queue_push;
  logic                            merge_open;
  logic                            merge_ok;
  logic                            merge;
  desc_t                           queue_head;

  // Hit pipeline, from pop and read to increment and write
  logic                            seal_waits;
  logic                            pop;
  logic                            hit_read;
  logic                            seal;
  logic                            keep_seal;
  logic                            discard_seal;
  logic                            hit1_q;
  logic                            bank1_q;
  logic        [        SEL_W-1:0] lane1_q;
  logic        [       ADDR_W-1:0] bin1_q;
  logic                            live1_q;
  logic                            hit2_q;
  logic                            bank2_q;
  logic        [        SEL_W-1:0] lane2_q;
  logic        [       ADDR_W-1:0] bin2_q;
  word_t                           count2_q;
  word_t                           count2_d;
  word_t                           sum2;
  logic                            hit3_q;
  logic                            bank3_q;
  logic        [       ADDR_W-1:0] bin3_q;
  word_t                           sum3_q;

  // Stream pipeline, from read to output word
  logic                            head_ready;
  logic                            stream_start;
  logic                            discard_start;
  logic                            scan_bank_busy;
  logic                            reading_q;
  logic        [       ADDR_W-1:0] read_addr_q;
  logic                            data_q;
  logic        [       ADDR_W-1:0] data_addr_q;
  logic                            data_live_q;
  logic                            scan_end;
  logic                            out_valid_q;
  logic                            out_first_q;
  logic                            out_last_q;
  word_t                           out_word_q;

  // RAM ports, one per bank
  logic                            ram_we         [                2];
  logic        [       ADDR_W-1:0] ram_waddr      [                2];
  logic        [       WORD_W-1:0] ram_wdata      [                2];
  logic                            ram_re         [                2];
  logic        [       ADDR_W-1:0] ram_raddr      [                2];
  logic        [       WORD_W-1:0] ram_rdata      [                2];

  // Pop
  // A seal needs a place in the queue or a discard group to merge into, a hit only the
  // fill bank. The merge decision uses the descriptor FIFO head and registers only, so it
  // stays off the late path from the hit FIFO head to the slot enables.
  assign merge_ok     = entry_desc_i.discard && merge_open;
  assign seal_waits   = entry_i.seal && queue_full && !merge_ok;
  assign pop          = entry_valid_i && (state_q[fill_bank_q] == BANK_FILL) && !seal_waits;
  assign hit_read     = pop && entry_i.hit;
  assign seal         = pop && entry_i.seal;
  assign keep_seal    = seal && !entry_desc_i.discard;
  assign discard_seal = seal && entry_desc_i.discard;
  assign entry_pop_o  = pop;

  // Bank states
  // Fill alternates between the banks for kept groups, so the scan takes their banks in the
  // same order. A discard group leaves the fill bank where it is, cleared for the next group.
  assign fill_bank_d  = keep_seal ? !fill_bank_q : fill_bank_q;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      bank_clear[b] = (discard_seal && fill_bank_q == 1'(b)) || (scan_end && scan_bank_q == 1'(b));
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      state_d[b] = state_q[b];
      unique case (state_q[b])
        BANK_FREE: begin
          if (fill_bank_d == 1'(b)) state_d[b] = BANK_FILL;
        end
        BANK_FILL: begin
          if (keep_seal) state_d[b] = BANK_SEALED;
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
      state_q[0]  <= BANK_FILL;
      state_q[1]  <= BANK_FREE;
      fill_bank_q <= 1'b0;
      scan_bank_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      fill_bank_q <= fill_bank_d;
      if (scan_end) scan_bank_q <= !scan_bank_q;
    end
  end

  // Live bits
  // A clear wins over a hit write of the same cycle, which can only be a write of the
  // discard group being sealed. The next group's first hit writes two cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '{default: '0};
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (bank_clear[b]) begin
          live_q[b] <= '0;
        end else if (hit2_q && bank2_q == 1'(b)) begin
          live_q[b][bin2_q] <= 1'b1;
        end
      end
    end
  end

  // Group queue
  // The tail stays open for merges while it holds a discard group, up to the cycle in which
  // that group leaves as the only entry, because the scan takes its descriptor then.
  assign queue_full  = (queue_count_q == QUEUE_FULL);
  assign queue_empty = (queue_count_q == '0);
  assign queue_pop   = out_valid_q && out_last_q;
  assign queue_tail  = queue_write_q - INDEX_W'(1);
  assign merge_open  = queue_open_q && !(queue_pop && queue_count_q == LEVEL_W'(1));
  assign merge       = seal && merge_ok;
  assign queue_push  = seal && !merge_ok;
  assign queue_head  = queue_desc_q[queue_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
      queue_open_q  <= 1'b0;
    end else begin
      if (queue_push) queue_write_q <= queue_write_q + INDEX_W'(1);
      if (queue_pop) queue_read_q <= queue_read_q + INDEX_W'(1);
      queue_count_q <= queue_count_q + LEVEL_W'(queue_push) - LEVEL_W'(queue_pop);
      if (queue_push) begin
        queue_open_q <= entry_desc_i.discard;
      end else if (queue_pop && queue_count_q == LEVEL_W'(1)) begin
        queue_open_q <= 1'b0;
      end
    end
  end

  // A merge keeps the newest frame's descriptor, whose statistics are the ones published.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < GROUP_QUEUE_DEPTH; i++) begin
      if (seal && (merge_ok ? (queue_tail == INDEX_W'(i)) : (queue_write_q == INDEX_W'(i)))) begin
        queue_desc_q[i]   <= entry_desc_i;
        queue_merged_q[i] <= merge_ok ? queue_merged_q[i] + FRAME_COUNT_W'(1) : '0;
      end
    end
  end

  // Hit pipeline control
  // A discard seal drops its group's hits still in the pipeline, so that none of them is
  // written or forwarded into the next group. A hit in the seal's own entry is already
  // the next group's and goes on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit1_q <= 1'b0;
      hit2_q <= 1'b0;
      hit3_q <= 1'b0;
    end else begin
      hit1_q <= hit_read;
      hit2_q <= hit1_q && !(discard_seal && bank1_q == fill_bank_q);
      hit3_q <= hit2_q && !(discard_seal && bank2_q == fill_bank_q);
    end
  end

  // Read data with forwarding
  // A word written in this cycle or the last one is not yet in the read data,
  // and a read in the cycle of its write returns X, so we take the newest copy
  // from the pipeline. A word that is not live reads as zero whatever the RAM holds.
  always_comb begin
    if (hit2_q && bank2_q == bank1_q && bin2_q == bin1_q) begin
      count2_d = sum2;
    end else if (hit3_q && bank3_q == bank1_q && bin3_q == bin1_q) begin
      count2_d = sum3_q;
    end else if (live1_q) begin
      count2_d = ram_rdata[bank1_q];
    end else begin
      count2_d = '0;
    end
  end

  // Increment, held at the top
  // A lane can only pass 255 in a discard group (a 256th shot), which we let saturate.
  always_comb begin
    sum2 = count2_q;
    if (count2_q[lane2_q] != COUNT_MAX) sum2[lane2_q] = count2_q[lane2_q] + HCOUNT_W'(1);
  end

  // A discard seal clears the live bits at the end of its cycle, so the hit of its own
  // entry must not see them.
  always_ff @(posedge clk_i) begin
    bank1_q  <= fill_bank_q;
    lane1_q  <= SEL_W'(entry_i.lane);
    bin1_q   <= ADDR_W'(entry_i.bin);
    live1_q  <= live_q[fill_bank_q][ADDR_W'(entry_i.bin)] && !discard_seal;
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
  assign head_ready = !queue_empty && scan_ready_i && !reading_q && !data_q && !out_valid_q;
  assign stream_start = head_ready && !queue_head.discard && !scan_bank_busy;
  assign discard_start = head_ready && queue_head.discard;
  assign scan_end = data_q && (data_addr_q == LAST_BIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q   <= 1'b0;
      read_addr_q <= '0;
      data_q      <= 1'b0;
      data_addr_q <= '0;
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
      data_q      <= reading_q;
      data_addr_q <= read_addr_q;
      out_valid_q <= data_q || discard_start;
      out_first_q <= (data_q && (data_addr_q == '0)) || discard_start;
      out_last_q  <= (data_q && (data_addr_q == LAST_BIN)) || discard_start;
    end
  end

  // Output word
  // The live bit is read beside the RAM and registered, so it only gates the read data.
  always_ff @(posedge clk_i) begin
    data_live_q <= live_q[scan_bank_q][read_addr_q];
    if (data_q) out_word_q <= data_live_q ? ram_rdata[scan_bank_q] : '0;
    else if (discard_start) out_word_q <= '0;
  end

  assign word_valid_o  = out_valid_q;
  assign word_first_o  = out_first_q;
  assign word_last_o   = out_last_q;
  assign word_o        = out_word_q;
  assign word_desc_o   = queue_head;
  assign word_merged_o = queue_merged_q[queue_read_q];

  // Bank RAMs
  // A hit writes the whole word, because the other lanes of a word that was not live
  // still hold counts of an earlier group.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign ram_we[b]    = hit2_q && (bank2_q == 1'(b));
    assign ram_waddr[b] = bin2_q;
    assign ram_wdata[b] = sum2;
    assign ram_re[b]    = (hit_read && fill_bank_q == 1'(b)) || (reading_q && scan_bank_q == 1'(b));
    assign ram_raddr[b] = (hit_read && fill_bank_q == 1'(b)) ? ADDR_W'(entry_i.bin) : read_addr_q;

    bsu_sram_2p #(
        .WORDS(BINS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_we[b]),
        .waddr_i(ram_waddr[b]),
        .wdata_i(ram_wdata[b]),
        .re_i   (ram_re[b]),
        .raddr_i(ram_raddr[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  // Checks

  `BSU_ASSERT_KNOWN(a_pop_known, entry_pop_o, clk_i, rst_ni)
  `BSU_ASSERT_KNOWN(a_stream_flags_known, {word_valid_o, word_first_o, word_last_o}, clk_i, rst_ni)
  `BSU_ASSERT(a_word_known, word_valid_o |-> !$isunknown({word_o, word_desc_o.discard}), clk_i,
              rst_ni)
  `BSU_ASSERT(a_entry_known, entry_pop_o |-> !$isunknown({entry_i.hit, entry_i.seal}), clk_i,
              rst_ni)
  `BSU_ASSERT(a_hit_known, hit_read |-> !$isunknown({entry_i.lane, entry_i.bin}), clk_i, rst_ni)
  `BSU_ASSERT(a_seal_known, seal |-> !$isunknown(entry_desc_i.discard), clk_i, rst_ni)

  // Entries
  `BSU_ASSERT(a_pop_with_fill_bank,
              entry_pop_o |-> entry_valid_i && state_q[fill_bank_q] == BANK_FILL, clk_i, rst_ni)
  `BSU_ASSERT(a_push_with_room, queue_push |-> !queue_full, clk_i, rst_ni)
  `BSU_ASSERT(a_pop_when_queued, queue_pop |-> !queue_empty, clk_i, rst_ni)
  `BSU_ASSERT(a_merge_into_discard, merge |-> !queue_empty && queue_desc_q[queue_tail].discard,
              clk_i, rst_ni)
  `BSU_ASSERT(a_room_while_filling, state_q[fill_bank_q] == BANK_FILL |-> !queue_full, clk_i,
              rst_ni)
  `BSU_ASSERT(
      a_sealed_banks_queued,
      32'(state_q[0] inside {BANK_SEALED, BANK_SCANNING}) + 32'(state_q[1] inside {BANK_SEALED, BANK_SCANNING}) <= 32'(queue_count_q),
      clk_i, rst_ni)
  `BSU_ASSERT(a_hit_in_range, hit_read |-> (32'(entry_i.bin) < BINS && 32'(entry_i.lane) < GROUP),
              clk_i, rst_ni)

  // Ownership
  // A bank is accumulated only in fill and sealed, and only the scan touches it in scanning.
  `BSU_ASSERT(a_one_fill_bank, !(state_q[0] == BANK_FILL && state_q[1] == BANK_FILL), clk_i, rst_ni)
  `BSU_ASSERT(a_one_scan_bank, !(state_q[0] == BANK_SCANNING && state_q[1] == BANK_SCANNING),
              clk_i, rst_ni)
  `BSU_ASSERT(a_discard_in_fill_bank, discard_seal |-> state_q[fill_bank_q] == BANK_FILL, clk_i,
              rst_ni)
  `BSU_ASSERT(a_hit_read_outside_scan, hit1_q |-> state_q[bank1_q] inside {BANK_FILL, BANK_SEALED},
              clk_i, rst_ni)
  `BSU_ASSERT(a_hit_write_outside_scan,
              hit2_q |-> state_q[bank2_q] inside {BANK_FILL, BANK_SEALED}, clk_i, rst_ni)
  `BSU_ASSERT(a_stream_owns_bank, (reading_q || data_q) |-> state_q[scan_bank_q] == BANK_SCANNING,
              clk_i, rst_ni)
  `BSU_ASSERT(a_start_on_sealed, stream_start |-> state_q[scan_bank_q] == BANK_SEALED, clk_i,
              rst_ni)
  `BSU_ASSERT(a_fill_scan_apart, !(hit2_q && reading_q && bank2_q == scan_bank_q), clk_i, rst_ni)
  // Stream shape
  `BSU_ASSERT(a_desc_stable, (word_valid_o && !word_first_o) |-> $stable(word_desc_o), clk_i,
              rst_ni)
  `BSU_ASSERT(
      a_discard_word,
      (word_valid_o && word_desc_o.discard) |-> (word_first_o && word_last_o && word_o == '0),
      clk_i, rst_ni)
  `BSU_ASSERT(a_kept_unmerged, (word_valid_o && !word_desc_o.discard) |-> (word_merged_o == '0),
              clk_i, rst_ni)

`ifndef BSU_ASSERTIONS_OFF
  // Reference counts of both banks, checked on every word the stream reads
  // A hit that shares a discard seal's entry counts from zero in the bank the seal clears.
  word_t                ref_q         [2][BINS];
  logic  [HCOUNT_W-1:0] ref_hit_count;

  assign ref_hit_count = discard_seal ? '0 :
      ref_q[fill_bank_q][ADDR_W'(entry_i.bin)][SEL_W'(entry_i.lane)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= '{default: '{default: '0}};
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (bank_clear[b]) ref_q[b] <= '{default: '0};
      end
      if (hit_read && ref_hit_count != COUNT_MAX) begin
        ref_q[fill_bank_q][ADDR_W'(entry_i.bin)][SEL_W'(entry_i.lane)] <=
            ref_hit_count + HCOUNT_W'(1);
      end
    end
  end

  `BSU_ASSERT(
      a_word_count,
      data_q |-> ((data_live_q ? ram_rdata[scan_bank_q] : '0) == ref_q[scan_bank_q][data_addr_q]),
      clk_i, rst_ni)
  `BSU_ASSERT(a_read_port_single, !(hit_read && reading_q && fill_bank_q == scan_bank_q), clk_i,
              rst_ni)

  // Forwarding never crosses a clear of its bank. A hit popped with a discard seal
  // comes after that seal's clear.
  logic [1:0] clear1_q;
  logic [1:0] clear2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear1_q <= '0;
      clear2_q <= '0;
    end else begin
      clear1_q <= bank_clear;
      clear2_q <= clear1_q;
    end
  end

  `BSU_ASSERT(a_forward_next_same_group,
              (hit1_q && hit2_q && bank2_q == bank1_q) |-> !clear1_q[bank1_q], clk_i, rst_ni)
  `BSU_ASSERT(a_forward_second_same_group,
              (hit1_q && hit3_q && bank3_q == bank1_q) |-> !clear1_q[bank1_q] && !clear2_q[bank1_q],
              clk_i, rst_ni)

  // Descriptors in seal order, for the words that follow. A merge replaces the last one.
  desc_t seal_desc_q[GROUP_QUEUE_DEPTH];
  logic [FRAME_COUNT_W-1:0] seal_merged_q[GROUP_QUEUE_DEPTH];
  logic [INDEX_W-1:0] seal_index_q;
  logic [INDEX_W-1:0] stream_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seal_index_q   <= '0;
      stream_index_q <= '0;
    end else begin
      if (seal && !merge) seal_index_q <= seal_index_q + INDEX_W'(1);
      if (word_valid_o && word_last_o) stream_index_q <= stream_index_q + INDEX_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge) begin
      seal_desc_q[seal_index_q-INDEX_W'(1)]   <= entry_desc_i;
      seal_merged_q[seal_index_q-INDEX_W'(1)] <= seal_merged_q[seal_index_q-INDEX_W'(1)] + 1'b1;
    end else if (seal) begin
      seal_desc_q[seal_index_q]   <= entry_desc_i;
      seal_merged_q[seal_index_q] <= '0;
    end
  end

  `BSU_ASSERT(a_word_desc_of_seal, word_valid_o |-> (word_desc_o == seal_desc_q[stream_index_q]),
              clk_i, rst_ni)
  `BSU_ASSERT(a_word_merged_of_seal,
              word_valid_o |-> (word_merged_o == seal_merged_q[stream_index_q]), clk_i, rst_ni)

  // Reference counter of the words of a stream
  logic [  ADDR_W:0] stream_words_q;
  logic [ADDR_W-1:0] stream_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_words_q <= '0;
    end else if (word_valid_o) begin
      stream_words_q <= word_last_o ? '0 : stream_words_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_q) stream_bin_q <= data_addr_q;
  end

  `BSU_ASSERT(a_stream_first, word_valid_o |-> (word_first_o == (stream_words_q == '0)), clk_i,
              rst_ni)
  `BSU_ASSERT(
      a_stream_last,
      (word_valid_o && !word_desc_o.discard) |-> (word_last_o == (stream_words_q == (ADDR_W + 1)'(BINS - 1))),
      clk_i, rst_ni)
  `BSU_ASSERT(a_stream_unbroken, (stream_words_q != '0) |-> word_valid_o, clk_i, rst_ni)
  `BSU_ASSERT(
      a_stream_in_order,
      (word_valid_o && !word_desc_o.discard) |-> ((ADDR_W + 1)'(stream_bin_q) == stream_words_q),
      clk_i, rst_ni)

  // Saturation only in discard groups, which are never streamed
  logic [1:0] saturated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (bank_clear[b]) begin
          saturated_q[b] <= 1'b0;
        end else if (hit2_q && bank2_q == 1'(b) && count2_q[lane2_q] == COUNT_MAX) begin
          saturated_q[b] <= 1'b1;
        end
      end
    end
  end

  `BSU_ASSERT(a_count_no_wrap, stream_start |-> !saturated_q[scan_bank_q], clk_i, rst_ni)

  // A bank handed back reads all zero
  logic [1:0] freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      freed_q <= bank_clear;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_freed_check
    `BSU_ASSERT(a_freed_bank_zero, freed_q[b] |-> (live_q[b] == '0), clk_i, rst_ni)
  end
`endif

  // Coverage
  `BSU_COVER(c_forward_next, hit1_q && hit2_q && bank1_q == bank2_q && bin1_q == bin2_q, clk_i,
             rst_ni)
  `BSU_COVER(c_forward_second, hit1_q && hit3_q && bank1_q == bank3_q && bin1_q == bin3_q, clk_i,
             rst_ni)
  `BSU_COVER(c_hit_after_seal, $past(seal) && hit_read, clk_i, rst_ni)
  `BSU_COVER(c_wait_for_bank, entry_valid_i && !pop, clk_i, rst_ni)
  `BSU_COVER(c_stream_after_stream, stream_start && $past(scan_end, 2), clk_i, rst_ni)
  `BSU_COVER(c_fill_after_discard, hit_read && $past(discard_seal), clk_i, rst_ni)
  `BSU_COVER(c_fill_with_discard, hit_read && discard_seal, clk_i, rst_ni)
  `BSU_COVER(c_discard_before_sealed, discard_start && state_q[scan_bank_q] == BANK_SEALED, clk_i,
             rst_ni)
  `BSU_COVER(c_merge, merge, clk_i, rst_ni)
  `BSU_COVER(c_merge_into_leaving_head, merge && queue_pop, clk_i, rst_ni)
  `BSU_COVER(c_merge_after_stream, merge && !queue_desc_q[queue_read_q].discard, clk_i, rst_ni)

endmodule
