// Histogram accumulator: counts, bank ownership, zero banks and the descriptor of every stream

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
  localparam logic [HCOUNT_W-1:0] COUNT_MAX = '1;

  logic                            clear_done;
  logic                            entry_pop;
  logic                            word_valid;
  logic                            word_first;
  logic                            word_last;
  logic  [GROUP-1:0][HCOUNT_W-1:0] word;
  desc_t                           word_desc;

  bsu_hist_accum #(
      .GROUP(GROUP),
      .BINS (BINS)
  ) u_accum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_done_o (clear_done),
      .entry_valid_i(entry_valid_i),
      .entry_i      (entry_i),
      .entry_desc_i (entry_desc_i),
      .entry_pop_o  (entry_pop),
      .scan_ready_i (scan_ready_i),
      .word_valid_o (word_valid),
      .word_first_o (word_first),
      .word_last_o  (word_last),
      .word_o       (word),
      .word_desc_o  (word_desc)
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
  logic                watch_hit;
  logic                seal;
  logic [HCOUNT_W-1:0] open_count_q;
  logic [HCOUNT_W-1:0] sealed_count;

  assign watch_hit = entry_pop && entry_i.hit && entry_i.lane == watch_lane_i &&
                     entry_i.bin == watch_bin_i;
  assign seal = entry_pop && entry_i.seal;
  assign sealed_count = (watch_hit && open_count_q != COUNT_MAX) ? open_count_q + 1'b1 :
                        open_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_count_q <= '0;
    end else if (seal) begin
      open_count_q <= '0;
    end else begin
      open_count_q <= sealed_count;
    end
  end

  // Sealed groups in seal order
  // Two banks hold at most two sealed groups. A third seal overflows the queue,
  // which the checks below report.
  logic  [HCOUNT_W-1:0] queue_count_q [2];
  desc_t                queue_desc_q  [2];
  logic  [         1:0] queue_level_q;
  logic                 queue_pop;

  assign queue_pop = word_valid && word_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_level_q <= '0;
    end else begin
      queue_level_q <= queue_level_q + 2'(seal) - 2'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      queue_count_q[0] <= queue_count_q[1];
      queue_desc_q[0]  <= queue_desc_q[1];
    end
    if (seal) begin
      if (queue_level_q - 2'(queue_pop) == 2'd0) begin
        queue_count_q[0] <= sealed_count;
        queue_desc_q[0]  <= entry_desc_i;
      end else begin
        queue_count_q[1] <= sealed_count;
        queue_desc_q[1]  <= entry_desc_i;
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

  // Watched byte of each bank in the RAM model
  // Lanes are picked by comparison, because a variable part select would
  // bring in undefined bits past the word.
  logic [  ADDR_W-1:0]               watch_addr;
  logic [         1:0][  WORD_W-1:0] watch_ram;
  logic [         1:0][HCOUNT_W-1:0] held;
  logic [         1:0][HCOUNT_W-1:0] read_back;
  logic [HCOUNT_W-1:0]               watch_word;
  logic [HCOUNT_W-1:0]               watch_count2;
  logic [HCOUNT_W-1:0]               watch_sum3;
  logic [         1:0]               freed_q;

  assign watch_addr   = ADDR_W'(watch_bin_i);
  assign watch_ram[0] = u_accum.g_bank[0].u_ram.g_array.mem[watch_addr];
  assign watch_ram[1] = u_accum.g_bank[1].u_ram.g_array.mem[watch_addr];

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
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        freed_q[b] <= u_accum.scan_end && u_accum.scan_bank_q == 1'(b);
      end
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
      scanned[b] = (u_accum.reading_q || u_accum.zero_q) && u_accum.scan_bank_q == 1'(b);
    end
  end

  // Checks
  always_comb begin
    if (rst_ni) begin
      a_bank_apart : assert ((accumulated & scanned) == '0);
      if (freed_q[0]) a_freed_zero_0 : assert (held[0] == '0);
      if (freed_q[1]) a_freed_zero_1 : assert (held[1] == '0);
      a_queue_room : assert (!(seal && queue_level_q == 2'd2 && !queue_pop));
      a_pop_after_clear : assert (!entry_pop || clear_done);

      if (word_valid) begin
        a_stream_of_sealed : assert (queue_level_q != 2'd0);
        a_stream_first : assert (word_first == (stream_bin_q == '0));
        a_stream_last : assert (word_last == (32'(stream_bin_q) == BINS - 1));
        if (32'(stream_bin_q) == 32'(watch_bin_i)) begin
          a_count : assert (watch_word == queue_count_q[0]);
        end
        if (CHECK_DESC) a_desc : assert (word_desc == queue_desc_q[0]);
      end else begin
        a_stream_unbroken : assert (stream_bin_q == '0);
      end
    end
  end


  // Induction helpers
  // These tie the checker's counts to the banks, the hit pipeline and the
  // stream in every reachable state, so that a short k-induction closes.
  localparam logic [1:0] BANK_FREE = 2'd0;
  localparam logic [1:0] BANK_FILL = 2'd1;
  localparam logic [1:0] BANK_SEALED = 2'd2;
  localparam logic [1:0] BANK_SCANNING = 2'd3;
  localparam logic [ADDR_W-1:0] LAST_BIN = ADDR_W'(BINS - 1);

  function automatic logic [HCOUNT_W-1:0] bump(logic [HCOUNT_W-1:0] value, logic hit);
    return (hit && value != COUNT_MAX) ? value + 1'b1 : value;
  endfunction

  logic                     tail;
  logic                     scan_bank;
  logic                     fill_bank;
  logic [1:0][         1:0] state;
  logic [1:0]               pending1;
  logic [1:0]               pending2;
  logic [1:0][HCOUNT_W-1:0] settled;
  logic [1:0]               entry_of;
  logic                     streaming;

  assign tail      = word_valid && word_last;
  assign scan_bank = u_accum.scan_bank_q;
  assign fill_bank = u_accum.fill_bank_q;
  assign streaming = u_accum.reading_q || u_accum.zero_q;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      state[b] = 2'(u_accum.state_q[b]);
      pending1[b] = u_accum.hit1_q && u_accum.bank1_q == 1'(b) && u_accum.bin1_q == watch_addr &&
                    32'(u_accum.lane1_q) == 32'(watch_lane_i);
      pending2[b] = u_accum.hit2_q && u_accum.bank2_q == 1'(b) && u_accum.bin2_q == watch_addr &&
                    32'(u_accum.lane2_q) == 32'(watch_lane_i);
      settled[b] = bump(bump(held[b], pending2[b]), pending1[b]);
      entry_of[b] = (1'(b) == scan_bank) ? tail : !tail;
    end
  end

  always_comb begin
    if (rst_ni && HELPERS) begin
      if (!clear_done) begin
        h_clear_idle :
        assert (state[0] == BANK_FREE && state[1] == BANK_FREE &&
                               queue_level_q == '0 && open_count_q == '0 && !fill_bank &&
                               !scan_bank && !u_accum.hit1_q && !u_accum.hit2_q &&
                               !u_accum.hit3_q && !streaming && !word_valid);
        if (watch_addr < u_accum.clear_addr_q) begin
          h_clear_zero : assert (held[0] == '0 && held[1] == '0);
        end
      end else begin
        // Bank states for each level of the sealed queue
        h_level : assert (queue_level_q <= 2'd2);
        if (!tail && queue_level_q == 2'd0) begin
          h_states_0 :
          assert (state[scan_bank] == BANK_FILL && fill_bank == scan_bank &&
                               state[!scan_bank] == BANK_FREE);
        end
        if (!tail && queue_level_q == 2'd1) begin
          h_states_1 :
          assert (state[scan_bank][1] && fill_bank != scan_bank && state[!scan_bank] == BANK_FILL);
        end
        if (!tail && queue_level_q == 2'd2) begin
          h_states_2 :
          assert (state[scan_bank][1] && fill_bank == scan_bank &&
                               state[!scan_bank] == BANK_SEALED);
        end
        if (tail && queue_level_q == 2'd1) begin
          h_tail_1 :
          assert (state[scan_bank] == BANK_FILL && fill_bank == scan_bank &&
                             state[!scan_bank] == BANK_FREE);
        end
        if (tail && queue_level_q == 2'd2) begin
          h_tail_2 :
          assert (state[scan_bank] == BANK_SEALED && fill_bank != scan_bank &&
                             state[!scan_bank] == BANK_FILL);
        end
        if (state[fill_bank] != BANK_FILL) h_open_idle : assert (open_count_q == '0);

        // Stream pipeline
        h_scanning :
        assert ((state[scan_bank] == BANK_SCANNING) == streaming &&
                             state[!scan_bank] != BANK_SCANNING);
        if (tail) h_tail_idle : assert (!streaming);
        if (u_accum.reading_q && !u_accum.zero_q) begin
          h_read_first : assert (u_accum.read_addr_q == '0 && !word_valid);
        end
        if (u_accum.reading_q && u_accum.zero_q) begin
          h_read_ahead : assert (u_accum.read_addr_q == u_accum.zero_addr_q + 1'b1);
        end
        if (u_accum.zero_q && !u_accum.reading_q) begin
          h_zero_last : assert (u_accum.zero_addr_q == LAST_BIN);
        end
        if (u_accum.zero_q) begin
          h_zero_out : assert (word_valid == (u_accum.zero_addr_q != '0));
          if (word_valid) begin
            h_zero_behind : assert ((ADDR_W + 1)'(u_accum.zero_addr_q) == stream_bin_q + 1'b1);
          end
        end
        if (word_valid && !u_accum.zero_q) h_out_last : assert (tail);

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
          h_count2 : assert (watch_count2 == held[u_accum.bank2_q]);
        end
        if (u_accum.hit3_q && u_accum.bin3_q == watch_addr) begin
          h_sum3 : assert (watch_sum3 == held[u_accum.bank3_q]);
        end
        if (u_accum.hit1_q && u_accum.bin1_q == watch_addr &&
            !(u_accum.hit2_q && u_accum.bank2_q == u_accum.bank1_q &&
              u_accum.bin2_q == u_accum.bin1_q) &&
            !(u_accum.hit3_q && u_accum.bank3_q == u_accum.bank1_q &&
              u_accum.bin3_q == u_accum.bin1_q)) begin
          h_read1 : assert (read_back[u_accum.bank1_q] == held[u_accum.bank1_q]);
        end

        if (u_accum.reading_q && u_accum.read_addr_q <= watch_addr) begin
          h_unread : assert (held[scan_bank] == queue_count_q[0]);
        end
        if (u_accum.zero_q && u_accum.zero_addr_q == watch_addr) begin
          h_read_out : assert (read_back[scan_bank] == queue_count_q[0]);
        end
        if (u_accum.zero_q && u_accum.zero_addr_q > watch_addr) begin
          h_zeroed : assert (held[scan_bank] == '0);
        end
        if (CHECK_DESC && ((u_accum.zero_q && u_accum.zero_addr_q != '0) || word_valid)) begin
          h_out_desc : assert (u_accum.out_desc_q == queue_desc_q[0]);
        end
      end
    end
  end

  // Watched byte of every bank
  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    always_comb begin
      if (rst_ni && clear_done && HELPERS) begin
        if (state[b] == BANK_FREE) h_free_zero : assert (held[b] == '0);
        if (state[b] == BANK_FILL) h_fill_count : assert (settled[b] == open_count_q);
        if (state[b] == BANK_SEALED) begin
          h_sealed_count : assert (settled[b] == queue_count_q[entry_of[b]]);
        end
        if (CHECK_DESC && (state[b] == BANK_SEALED || state[b] == BANK_SCANNING)) begin
          h_sealed_desc : assert (u_accum.desc_q[b] == queue_desc_q[entry_of[b]]);
        end
      end
    end
  end

  // Reachability
  logic forwarded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) forwarded_q <= 1'b0;
    else if (u_accum.hit1_q && u_accum.hit2_q && u_accum.bank1_q == u_accum.bank2_q &&
             u_accum.bin1_q == u_accum.bin2_q)
      forwarded_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      cover (word_valid && 32'(stream_bin_q) == 32'(watch_bin_i) && queue_count_q[0] == 8'd3 &&
             forwarded_q);
      cover (word_valid && word_first && queue_level_q == 2'd2);
      cover (freed_q[1] && queue_level_q != 2'd0);
    end
  end

endmodule
