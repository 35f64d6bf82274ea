// Histogram accumulator checks

module bsu_hist_accum_check
  import bsu_hist_pkg::*;
#(
    parameter int unsigned GROUP      = 2,
    parameter int unsigned BINS       = 8,
    parameter bit          CHECK_DESC = 1'b0,
    // Induction helpers, cleared only to see a broken design fail a goal
    parameter bit          HELPERS    = 1'b1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    entry_valid_i,
    input hit_entry_t              entry_i,
    input desc_t                   entry_desc_i,
    input logic                    scan_ready_i,
    // Lane and bin watched, chosen freely and then held
    input logic       [LANE_W-1:0] watch_lane_i,
    input logic       [ BIN_W-1:0] watch_bin_i
);

  localparam int unsigned ADDR_W = $clog2(BINS);
  localparam int unsigned WORD_W = GROUP * HCOUNT_W;
  localparam int unsigned DEPTH = GROUP_QUEUE_DEPTH;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam logic [HCOUNT_W-1:0] COUNT_MAX = '1;

  logic                            entry_pop;
  logic                            word_valid;
  logic                            word_first;
  logic                            word_last;
  logic  [GROUP-1:0][HCOUNT_W-1:0] word;
  desc_t                           word_desc;
  logic  [FRAME_COUNT_W-1:0]       word_merged;

  bsu_hist_accum #(
      .GROUP(GROUP),
      .BINS (BINS)
  ) u_accum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_valid_i(entry_valid_i),
      .entry_i      (entry_i),
      .entry_desc_i (entry_desc_i),
      .entry_pop_o  (entry_pop),
      .scan_ready_i (scan_ready_i),
      .word_valid_o (word_valid),
      .word_first_o (word_first),
      .word_last_o  (word_last),
      .word_o       (word),
      .word_desc_o  (word_desc),
      .word_merged_o(word_merged)
  );

  // Reset in the first cycle, free after that. The initial value exists for
  // the proof only, which starts every register from it.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) started_q <= 1'b1;

  logic [LANE_W-1:0] watch_lane_q;
  logic [ BIN_W-1:0] watch_bin_q;

  always_ff @(posedge clk_i) begin
    watch_lane_q <= watch_lane_i;
    watch_bin_q  <= watch_bin_i;
  end

  // Hit FIFO side
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (watch_lane_i == watch_lane_q && watch_bin_i == watch_bin_q);
    assume (32'(watch_lane_i) < GROUP);
    assume (32'(watch_bin_i) < BINS);
    if (entry_valid_i && entry_i.hit) begin
      assume (32'(entry_i.lane) < GROUP);
      assume (32'(entry_i.bin) < BINS);
    end
  end

  // Hits to the watched word in the open group
  // The hit of an entry with a discard seal comes after the seal, so it opens the next group.
  logic                watch_hit;
  logic                seal;
  logic                discard_seal;
  logic                group_hit;
  logic [HCOUNT_W-1:0] open_count_q;
  logic [HCOUNT_W-1:0] sealed_count;

  assign watch_hit = entry_pop && entry_i.hit && entry_i.lane == watch_lane_i &&
                     entry_i.bin == watch_bin_i;
  assign seal = entry_pop && entry_i.seal;
  assign discard_seal = seal && entry_desc_i.discard;
  assign group_hit = watch_hit && !discard_seal;
  assign sealed_count = (group_hit && open_count_q != COUNT_MAX) ? open_count_q + 1'b1 :
                        open_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_count_q <= '0;
    end else if (seal) begin
      open_count_q <= HCOUNT_W'(discard_seal && watch_hit);
    end else begin
      open_count_q <= sealed_count;
    end
  end

  // Sealed groups in seal order, discard groups included
  // A discard seal merges into a discard group waiting at the tail, unless that group is
  // the only one and leaves in this cycle. A push into a full queue is reported below.
  logic  [     HCOUNT_W-1:0] queue_count_q  [DEPTH];
  logic                      queue_discard_q[DEPTH];
  desc_t                     queue_desc_q   [DEPTH];
  logic  [FRAME_COUNT_W-1:0] queue_merged_q [DEPTH];
  logic  [      LEVEL_W-1:0] queue_level_q;
  logic  [      LEVEL_W-1:0] push_slot;
  logic  [      LEVEL_W-1:0] tail_slot;
  logic  [      LEVEL_W-1:0] merge_slot;
  logic                      queue_pop;
  logic                      tail_discard;
  logic                      merge;
  logic                      push;

  assign queue_pop    = word_valid && word_last;
  assign push_slot    = queue_level_q - LEVEL_W'(queue_pop);
  assign tail_slot    = queue_level_q - LEVEL_W'(1);
  assign merge_slot   = tail_slot - LEVEL_W'(queue_pop);
  assign tail_discard = queue_level_q != '0 && queue_discard_q[INDEX_W'(tail_slot)];
  assign merge        = discard_seal && tail_discard &&
                        !(queue_pop && queue_level_q == LEVEL_W'(1));
  assign push         = seal && !merge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_level_q <= '0;
    end else begin
      queue_level_q <= queue_level_q + LEVEL_W'(push) - LEVEL_W'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (queue_pop && i + 1 < DEPTH) begin
        queue_count_q[i]   <= queue_count_q[i+1];
        queue_discard_q[i] <= queue_discard_q[i+1];
        queue_desc_q[i]    <= queue_desc_q[i+1];
        queue_merged_q[i]  <= queue_merged_q[i+1];
      end
      if (push && 32'(push_slot) == i) begin
        queue_count_q[i]   <= sealed_count;
        queue_discard_q[i] <= entry_desc_i.discard;
        queue_desc_q[i]    <= entry_desc_i;
        queue_merged_q[i]  <= '0;
      end
      if (merge && 32'(merge_slot) == i) begin
        queue_desc_q[i]   <= entry_desc_i;
        queue_merged_q[i] <= queue_merged_q[INDEX_W'(tail_slot)] + 1'b1;
      end
    end
  end

  // Position in the stream
  logic [ADDR_W:0] stream_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_bin_q <= '0;
    end else if (word_valid) begin
      stream_bin_q <= word_last ? '0 : stream_bin_q + 1'b1;
    end
  end

  // Discard seal in the last cycle
  logic discarded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discarded_q <= 1'b0;
    end else begin
      discarded_q <= discard_seal;
    end
  end

  // Watched byte of each bank, as the RAM model and the live bit give it
  // Lanes are picked by comparison, because a variable part select would
  // bring in undefined bits past the word.
  logic [  ADDR_W-1:0]               watch_addr;
  logic [         1:0][  WORD_W-1:0] watch_ram;
  logic [         1:0]               watch_live;
  logic [         1:0][HCOUNT_W-1:0] held;
  logic [         1:0][HCOUNT_W-1:0] value;
  logic [         1:0][HCOUNT_W-1:0] read_back;
  logic [HCOUNT_W-1:0]               watch_word;
  logic [HCOUNT_W-1:0]               watch_count2;
  logic [HCOUNT_W-1:0]               watch_sum3;
  logic [         1:0]               freed_q;

  assign watch_addr    = ADDR_W'(watch_bin_i);
  assign watch_ram[0]  = u_accum.g_bank[0].u_ram.g_array.mem[watch_addr];
  assign watch_ram[1]  = u_accum.g_bank[1].u_ram.g_array.mem[watch_addr];
  assign watch_live[0] = u_accum.live_q[0][watch_addr];
  assign watch_live[1] = u_accum.live_q[1][watch_addr];

  always_comb begin
    held         = '0;
    read_back    = '0;
    watch_word   = '0;
    watch_count2 = '0;
    watch_sum3   = '0;
    for (int unsigned l = 0; l < GROUP; l++) begin
      if (32'(watch_lane_i) == l) begin
        watch_word   = word[l];
        watch_count2 = u_accum.count2_q[l];
        watch_sum3   = u_accum.sum3_q[l];
        for (int unsigned b = 0; b < 2; b++) begin
          held[b]      = watch_ram[b][l*HCOUNT_W+:HCOUNT_W];
          read_back[b] = u_accum.ram_rdata[b][l*HCOUNT_W+:HCOUNT_W];
        end
      end
    end
    for (int unsigned b = 0; b < 2; b++) begin
      value[b] = watch_live[b] ? held[b] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      freed_q <= u_accum.bank_clear;
    end
  end

  // Bank use
  logic [1:0] accumulated;
  logic [1:0] scanned;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      accumulated[b] = (u_accum.hit_read && u_accum.fill_bank_q == 1'(b)) ||
                       (u_accum.hit1_q && u_accum.bank1_q == 1'(b)) ||
                       (u_accum.hit2_q && u_accum.bank2_q == 1'(b));
      scanned[b] = (u_accum.reading_q || u_accum.data_q) && u_accum.scan_bank_q == 1'(b);
    end
  end

  // Checks
  always_comb begin
    if (rst_ni) begin
      a_bank_apart : assert ((accumulated & scanned) == '0);
      if (freed_q[0]) a_freed_zero_0 : assert (value[0] == '0);
      if (freed_q[1]) a_freed_zero_1 : assert (value[1] == '0);
      a_queue_room : assert (!(push && 32'(queue_level_q) == DEPTH));
      if (entry_valid_i && 2'(u_accum.state_q[u_accum.fill_bank_q]) == 2'd1) begin
        a_no_wait_with_bank : assert (entry_pop);
      end
      if (discarded_q && entry_valid_i && !entry_i.seal) a_discard_hand_back : assert (entry_pop);

      if (word_valid) begin
        a_stream_of_sealed : assert (queue_level_q != '0);
        a_stream_first : assert (word_first == (stream_bin_q == '0));
        if (queue_discard_q[0]) begin
          a_discard_word : assert (word_first && word_last && word == '0);
        end else begin
          a_stream_last : assert (word_last == (32'(stream_bin_q) == BINS - 1));
          if (32'(stream_bin_q) == 32'(watch_bin_i)) begin
            a_count : assert (watch_word == queue_count_q[0]);
          end
        end
        if (CHECK_DESC) a_desc : assert (word_desc == queue_desc_q[0]);
        a_merged : assert (word_merged == queue_merged_q[0]);
      end else begin
        a_stream_unbroken : assert (stream_bin_q == '0);
      end
    end
  end


  // Induction helpers
  // These tie the checker's queue and counts to the banks, the hit pipeline and the
  // stream in every reachable state, so that a short k-induction closes.
  localparam logic [1:0] BANK_FREE = 2'd0;
  localparam logic [1:0] BANK_FILL = 2'd1;
  localparam logic [1:0] BANK_SEALED = 2'd2;
  localparam logic [1:0] BANK_SCANNING = 2'd3;
  localparam logic [ADDR_W-1:0] LAST_BIN = ADDR_W'(BINS - 1);

  function automatic logic [HCOUNT_W-1:0] bump(logic [HCOUNT_W-1:0] count, logic hit);
    return (hit && count != COUNT_MAX) ? count + 1'b1 : count;
  endfunction

  function automatic logic holding(logic [1:0] state);
    return state == BANK_SEALED || state == BANK_SCANNING;
  endfunction

  logic                     tail;
  logic                     ending;
  logic                     scan_bank;
  logic                     fill_bank;
  logic [1:0][         1:0] state;
  logic [1:0]               pending1;
  logic [1:0]               pending2;
  logic [1:0][HCOUNT_W-1:0] settled;
  logic                     streaming;
  logic [        LEVEL_W:0] kept;
  logic [    INDEX_W-1:0]   first_kept;
  logic [    INDEX_W-1:0]   second_kept;
  logic [1:0][INDEX_W-1:0]  entry_of;
  logic [             1:0]  read_ptr;

  assign tail      = word_valid && word_last;
  assign ending    = tail && !queue_discard_q[0];
  assign scan_bank = u_accum.scan_bank_q;
  assign fill_bank = u_accum.fill_bank_q;
  assign streaming = u_accum.reading_q || u_accum.data_q;
  assign read_ptr  = 2'(u_accum.queue_read_q);

  // Kept groups that still hold a bank, in seal order
  always_comb begin
    kept        = '0;
    first_kept  = '0;
    second_kept = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (32'(queue_level_q) > i && !queue_discard_q[i] && !(i == 0 && ending)) begin
        if (kept == '0) first_kept = INDEX_W'(i);
        else if (kept == (LEVEL_W + 1)'(1)) second_kept = INDEX_W'(i);
        kept = kept + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      state[b] = 2'(u_accum.state_q[b]);
      pending1[b] = u_accum.hit1_q && u_accum.bank1_q == 1'(b) && u_accum.bin1_q == watch_addr &&
                    32'(u_accum.lane1_q) == 32'(watch_lane_i);
      pending2[b] = u_accum.hit2_q && u_accum.bank2_q == 1'(b) && u_accum.bin2_q == watch_addr &&
                    32'(u_accum.lane2_q) == 32'(watch_lane_i);
      settled[b] = bump(bump(value[b], pending2[b]), pending1[b]);
      entry_of[b] = (1'(b) == scan_bank) ? first_kept : second_kept;
    end
  end

  always_comb begin
    if (rst_ni && HELPERS) begin
      // Queue and bank states
      h_level : assert (32'(queue_level_q) <= DEPTH && queue_level_q == u_accum.queue_count_q);
      h_write_ptr : assert (u_accum.queue_write_q == 2'(read_ptr + 2'(queue_level_q)));
      h_open : assert (u_accum.queue_open_q == tail_discard);
      // A full queue starts with a discard group, and then both banks are held
      if (32'(queue_level_q) == DEPTH) h_full_head : assert (queue_discard_q[0]);
      if (state[fill_bank] == BANK_FILL) h_fill_room : assert (32'(queue_level_q) < DEPTH);
      h_kept : assert (kept <= (LEVEL_W + 1)'(2));
      if (kept == '0) begin
        h_states_0 :
        assert (fill_bank == scan_bank && state[scan_bank] == BANK_FILL &&
                             state[!scan_bank] == BANK_FREE);
      end
      if (kept == (LEVEL_W + 1)'(1)) begin
        h_states_1 :
        assert (fill_bank != scan_bank && holding(state[scan_bank]) &&
                             state[!scan_bank] == BANK_FILL);
      end
      if (kept == (LEVEL_W + 1)'(2)) begin
        h_states_2 :
        assert (fill_bank == scan_bank && holding(state[scan_bank]) &&
                             state[!scan_bank] == BANK_SEALED);
      end
      if (state[fill_bank] != BANK_FILL) h_open_idle : assert (open_count_q == '0);
      if (discarded_q) begin
        h_discarded :
        assert (state[fill_bank] == BANK_FILL && open_count_q == HCOUNT_W'(pending1[fill_bank]) &&
                              u_accum.live_q[fill_bank] == '0 &&
                              !(u_accum.hit2_q && u_accum.bank2_q == fill_bank) &&
                              !(u_accum.hit3_q && u_accum.bank3_q == fill_bank));
      end

      // Stream pipeline
      h_scanning :
      assert ((state[scan_bank] == BANK_SCANNING) == streaming &&
                           state[!scan_bank] != BANK_SCANNING);
      if (streaming) h_stream_head : assert (queue_level_q != '0 && !queue_discard_q[0]);
      if (tail || (queue_level_q != '0 && queue_discard_q[0])) h_head_idle : assert (!streaming);
      if (u_accum.reading_q && !u_accum.data_q) begin
        h_read_first : assert (u_accum.read_addr_q == '0 && !word_valid);
      end
      if (u_accum.reading_q && u_accum.data_q) begin
        h_read_ahead : assert (u_accum.read_addr_q == u_accum.data_addr_q + 1'b1);
      end
      if (u_accum.data_q && !u_accum.reading_q) begin
        h_data_last : assert (u_accum.data_addr_q == LAST_BIN);
      end
      if (u_accum.data_q) begin
        h_data_out : assert (word_valid == (u_accum.data_addr_q != '0));
        if (word_valid) begin
          h_data_behind : assert ((ADDR_W + 1)'(u_accum.data_addr_q) == stream_bin_q + 1'b1);
        end
      end
      if (word_valid && !u_accum.data_q) h_out_last : assert (tail);

      // Hit pipeline
      if (u_accum.hit1_q) begin
        h_hit1_bank :
        assert (state[u_accum.bank1_q] == BANK_FILL || state[u_accum.bank1_q] == BANK_SEALED);
      end
      if (u_accum.hit2_q) begin
        h_hit2_bank :
        assert (state[u_accum.bank2_q] == BANK_FILL || state[u_accum.bank2_q] == BANK_SEALED);
      end
      if (u_accum.hit2_q && u_accum.bin2_q == watch_addr) begin
        h_count2 : assert (watch_count2 == value[u_accum.bank2_q]);
      end
      if (u_accum.hit3_q && u_accum.bin3_q == watch_addr) begin
        h_sum3 : assert (watch_sum3 == value[u_accum.bank3_q]);
      end
      if (u_accum.hit1_q && u_accum.bin1_q == watch_addr &&
          !(u_accum.hit2_q && u_accum.bank2_q == u_accum.bank1_q &&
            u_accum.bin2_q == u_accum.bin1_q) &&
          !(u_accum.hit3_q && u_accum.bank3_q == u_accum.bank1_q &&
            u_accum.bin3_q == u_accum.bin1_q)) begin
        h_read1 :
        assert ((u_accum.live1_q ? read_back[u_accum.bank1_q] : '0) == value[u_accum.bank1_q]);
      end

      if (u_accum.data_q && u_accum.data_addr_q == watch_addr) begin
        h_read_out :
        assert ((u_accum.data_live_q ? read_back[scan_bank] : '0) == queue_count_q[0]);
      end
    end
  end

  // Descriptors in the accumulator's queue
  for (genvar i = 0; i < DEPTH; i++) begin : g_queue_check
    desc_t slot;

    assign slot = u_accum.queue_desc_q[2'(read_ptr+2'(i))];

    always_comb begin
      if (rst_ni && HELPERS && 32'(queue_level_q) > i) begin
        h_queue_discard : assert (slot.discard == queue_discard_q[i]);
        h_queue_merged : assert (u_accum.queue_merged_q[2'(read_ptr+2'(i))] == queue_merged_q[i]);
        if (CHECK_DESC) h_queue_desc : assert (slot == queue_desc_q[i]);
        if (i > 0) h_no_discard_pair : assert (!(queue_discard_q[i] && queue_discard_q[i-1]));
        if (!queue_discard_q[i]) h_kept_unmerged : assert (queue_merged_q[i] == '0);
      end
    end
  end

  // Watched byte of every bank
  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    always_comb begin
      if (rst_ni && HELPERS) begin
        if (state[b] == BANK_FREE) h_free_clear : assert (u_accum.live_q[b] == '0);
        if (state[b] == BANK_FILL) h_fill_count : assert (settled[b] == open_count_q);
        if (state[b] == BANK_SEALED) begin
          h_sealed_count : assert (settled[b] == queue_count_q[entry_of[b]]);
        end
        if (state[b] == BANK_SCANNING) h_scanned_count : assert (value[b] == queue_count_q[0]);
      end
    end
  end

  // Reachability
  logic forwarded_q;
  logic refilled_q;
  logic shared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= 1'b0;
      refilled_q  <= 1'b0;
      shared_q    <= 1'b0;
    end else begin
      if (u_accum.hit1_q && u_accum.hit2_q && u_accum.bank1_q == u_accum.bank2_q &&
          u_accum.bin1_q == u_accum.bin2_q) begin
        forwarded_q <= 1'b1;
      end
      if (discard_seal && sealed_count != '0) refilled_q <= 1'b1;
      if (discard_seal && sealed_count != '0 && watch_hit) shared_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (word_valid && !queue_discard_q[0] && 32'(stream_bin_q) == 32'(watch_bin_i) &&
             queue_count_q[0] == 8'd3 && forwarded_q);
      cover (word_valid && word_first && !queue_discard_q[0] && kept == (LEVEL_W + 1)'(2));
      cover (freed_q[1] && queue_level_q != '0);
      cover (word_valid && !queue_discard_q[0] && 32'(stream_bin_q) == 32'(watch_bin_i) &&
             queue_count_q[0] == 8'd1 && refilled_q);
      cover (entry_valid_i && entry_i.seal && 32'(queue_level_q) == DEPTH);
      cover (word_valid && queue_discard_q[0] && queue_merged_q[0] == FRAME_COUNT_W'(3));
      cover (merge && !queue_discard_q[0] && queue_level_q == LEVEL_W'(2));
      cover (word_valid && !queue_discard_q[0] && 32'(stream_bin_q) == 32'(watch_bin_i) &&
             queue_count_q[0] == 8'd1 && shared_q);
    end
  end

endmodule
