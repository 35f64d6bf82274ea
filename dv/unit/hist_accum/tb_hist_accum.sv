// Accumulator of one head against a behavioral histogram of every group

module tb_hist_accum;
  import bsu_hist_pkg::*;

  parameter int unsigned GROUP = 8;
  parameter int unsigned BINS = 256;
  parameter int unsigned SEED = 1;

  localparam int unsigned FIFO_DEPTH = HIT_FIFO_DEPTH;
  localparam int unsigned COUNT_MAX = 255;
  // First word at most this many cycles after the seal, the previous last word or scan ready
  localparam int unsigned START_LATENCY = 8;
  localparam int unsigned STALL_LIMIT = 16 * BINS + 1000;
  // Places of the hit FIFO that a beat or a frame start needs, one being kept for an abort
  localparam int unsigned BEAT_ROOM = 2;
  // Scan of a kept group after its last word, and of a discard group after its word
  localparam int unsigned WINDOW = 8;
  localparam int unsigned SCAN_TAIL = WINDOW + 16 + 3 * GROUP;
  localparam int unsigned DISCARD_TAIL = 2;
  // Shots of a group at the reference pace (PIXEL_GAP 58) and of the dense case
  localparam int unsigned PACE_SHOTS = 58;
  localparam int unsigned DENSE_SHOTS = 30;

  typedef logic [GROUP-1:0][HCOUNT_W-1:0] word_t;

  typedef struct packed {
    hit_entry_t entry;
    desc_t      desc;
  } queued_t;

  // Arrival of an entry at the hit FIFO in timed feeding, from the start of the scene
  typedef struct {int unsigned at;} arrival_t;

  typedef enum int {
    FEED_BURST,
    FEED_STEADY,
    FEED_SPARSE,
    FEED_TIMED
  } feed_mode_e;

  typedef enum int {
    SCAN_FAST,
    SCAN_RANDOM,
    SCAN_SLOW,
    SCAN_PACED
  } scan_mode_e;

  typedef enum int {
    KIND_TRAINS,
    KIND_SPARSE,
    KIND_EMPTY,
    KIND_FULL,
    KIND_SATURATE
  } group_kind_e;

  // Expected histogram of one group, and for a discard group the cut frames merged into it
  class group_c;
    desc_t       desc;
    int unsigned counts[];
    int unsigned merged;

    function new();
      merged = 0;
      counts = new[BINS * GROUP];
      foreach (counts[i]) counts[i] = 0;
    endfunction

    function void add(int unsigned lane, int unsigned bin);
      if (counts[bin*GROUP+lane] < COUNT_MAX) counts[bin*GROUP+lane]++;
    endfunction
  endclass

  logic       clk = 1'b0;
  logic       rst_raw_n = 1'b0;
  logic       rst_n;
  logic       entry_valid = 1'b0;
  hit_entry_t entry = '0;
  desc_t      entry_desc = '0;
  logic       entry_pop;
  logic       scan_ready = 1'b0;
  logic       word_valid;
  logic       word_first;
  logic       word_last;
  word_t      word;
  desc_t      word_desc;
  logic [FRAME_COUNT_W-1:0] word_merged;

  always #5 clk = ~clk;

  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  bsu_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_n)
  );

  bsu_hist_accum #(
      .GROUP(GROUP),
      .BINS (BINS)
  ) u_accum (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .entry_valid_i(entry_valid),
      .entry_i      (entry),
      .entry_desc_i (entry_desc),
      .entry_pop_o  (entry_pop),
      .scan_ready_i (scan_ready),
      .word_valid_o (word_valid),
      .word_first_o (word_first),
      .word_last_o  (word_last),
      .word_o       (word),
      .word_desc_o  (word_desc),
      .word_merged_o(word_merged)
  );

  int unsigned failures = 0;

  function automatic void fail(string text);
    failures++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Entries not yet in the hit FIFO, the FIFO, the groups in generation order, and the
  // groups in the group queue after their seals, a run of discard groups merged into one
  queued_t     pending                     [    $];
  arrival_t    arrivals                    [    $];
  queued_t     fifo                        [    $];
  group_c      expected                    [    $];
  group_c      sealed                      [    $];
  feed_mode_e  feed_mode = FEED_BURST;
  scan_mode_e  scan_mode = SCAN_FAST;
  logic        feed_on = 1'b0;
  logic        feed_at_release = 1'b0;
  int unsigned timed_start;
  int unsigned overflows = 0;

  // Scan stand-in, ready while idle and busy for a while after each stream
  logic        scan_idle;
  int unsigned scan_busy_left;
  int unsigned scan_idle_since;

  // Monitor state
  int unsigned sealed_count;
  int unsigned completed_count;
  int unsigned kept_sealed;
  int unsigned kept_completed;
  int unsigned discard_seal_cycle;
  logic        discard_sealed;
  int unsigned stream_pos;
  logic        in_stream;
  logic        desc_seen;
  desc_t       last_desc;
  group_c      current;
  int unsigned last_seal_cycle;
  int unsigned last_word_cycle;
  logic        release_seen;
  int unsigned progress_cycle;

  // Pops of the last three cycles, for the scenario counts
  logic        hist_valid                  [    3];
  logic        hist_hit                    [    3];
  logic        hist_seal                   [    3];
  int unsigned hist_bin                    [    3];
  int unsigned run_length;

  // Scenario counts
  int unsigned words_checked = 0;
  int unsigned groups_checked = 0;
  int unsigned hits_popped = 0;
  int unsigned forward_next                [GROUP];
  int unsigned forward_second              [GROUP];
  int unsigned trains                      [    5];
  int unsigned hit_after_seal = 0;
  int unsigned same_word_after_seal = 0;
  int unsigned blocked_cycles = 0;
  int unsigned discard_groups = 0;
  int unsigned discard_refills = 0;
  int unsigned same_word_after_discard = 0;
  int unsigned shared_entries = 0;
  int unsigned same_word_shared = 0;
  int unsigned merges = 0;
  int unsigned longest_merge = 0;
  logic        popped_hit_valid;
  int unsigned popped_hit_bin;
  logic        discard_hit_valid;
  int unsigned discard_hit_bin;
  int unsigned full_words = 0;
  int unsigned first_cycle_pops = 0;
  int unsigned traffic_resets = 0;

  function automatic void monitor_reset();
    sealed_count      = 0;
    completed_count   = 0;
    sealed.delete();
    kept_sealed       = 0;
    kept_completed    = 0;
    discard_sealed    = 1'b0;
    popped_hit_valid  = 1'b0;
    discard_hit_valid = 1'b0;
    stream_pos        = 0;
    in_stream         = 1'b0;
    desc_seen         = 1'b0;
    current           = null;
    last_seal_cycle   = 0;
    last_word_cycle   = 0;
    release_seen      = 1'b0;
    scan_idle         = 1'b1;
    scan_busy_left    = 0;
    scan_idle_since   = cycle;
    run_length        = 0;
    for (int i = 0; i < 3; i++) begin
      hist_valid[i] = 1'b0;
      hist_hit[i]   = 1'b0;
      hist_seal[i]  = 1'b0;
      hist_bin[i]   = 0;
    end
  endfunction

  function automatic int unsigned scan_delay(logic discard);
    case (scan_mode)
      SCAN_FAST:   return $urandom_range(3);
      SCAN_RANDOM: return $urandom_range(BINS);
      SCAN_PACED:  return discard ? DISCARD_TAIL : SCAN_TAIL;
      default:     return $urandom_range(4 * BINS, 2 * BINS);
    endcase
  endfunction

  // Streamed words against the expected groups
  function automatic void check_word();
    if (word_first) begin
      if (in_stream) fail($sformatf("first word at position %0d of a stream", stream_pos));
      if (!scan_idle) fail("stream started while the scan was not ready");
      if (sealed.size() == 0) begin
        fail("stream without a sealed group");
        current = null;
      end else begin
        current = sealed.pop_front();
      end
      in_stream  = 1'b1;
      stream_pos = 0;
      scan_idle  = 1'b0;
      last_desc  = word_desc;
      desc_seen  = 1'b1;
    end else if (!in_stream) begin
      fail("word outside a stream");
      return;
    end
    if (current != null && current.desc.discard) begin
      // A discard group passes as one empty word
      if (!(word_first && word_last)) fail("discard group not a single word");
      if (word !== '0) fail("discard word not empty");
      if (word_desc !== current.desc) fail("descriptor of a discard group differs");
      if (word_merged !== FRAME_COUNT_W'(current.merged)) begin
        fail($sformatf("discard group with %0d merged frames, want %0d", word_merged,
                       current.merged));
      end
      words_checked++;
      in_stream = 1'b0;
      completed_count++;
      last_word_cycle = cycle;
      progress_cycle  = cycle;
      scan_busy_left  = scan_delay(1'b1);
      groups_checked++;
      discard_groups++;
      return;
    end
    if (word_merged !== '0) fail("kept group with merged frames");
    if (current != null) begin
      if (word_desc !== current.desc) begin
        fail($sformatf(
             "descriptor of bin %0d differs (row %0d col %0d, want row %0d col %0d)",
             stream_pos,
             word_desc.row,
             word_desc.col_base,
             current.desc.row,
             current.desc.col_base
             ));
      end
      for (int unsigned lane = 0; lane < GROUP; lane++) begin
        int unsigned want = current.counts[stream_pos*GROUP+lane];
        if (word[lane] !== HCOUNT_W'(want)) begin
          fail($sformatf("bin %0d lane %0d: count %0d, want %0d", stream_pos, lane, word[lane], want
               ));
        end
        if (want == COUNT_MAX) full_words++;
      end
    end
    words_checked++;
    if (word_last !== (stream_pos == BINS - 1)) begin
      fail($sformatf("last flag %0b at bin %0d", word_last, stream_pos));
    end
    if (word_last) begin
      in_stream = 1'b0;
      completed_count++;
      kept_completed++;
      last_word_cycle = cycle;
      progress_cycle  = cycle;
      scan_busy_left  = scan_delay(1'b0);
      if (current != null) groups_checked++;
    end
    stream_pos++;
  endfunction

  function automatic void end_train();
    if (run_length > 4) trains[4]++;
    else if (run_length > 0) trains[run_length]++;
    run_length = 0;
  endfunction

  // A sealed group joins the group queue. A discard group takes the place of a discard group
  // still waiting at the tail, including one whose word has not left before this cycle.
  function automatic void seal_group(logic discard, int unsigned queued);
    group_c group;
    if (expected.size() == 0) begin
      fail("seal without a generated group");
      return;
    end
    group = expected.pop_front();
    if (group.desc.discard !== discard) fail("seal of the wrong kind of group");
    if (discard && sealed.size() > 0 && sealed[$].desc.discard) begin
      merges++;
      sealed[$].desc = group.desc;
      sealed[$].merged++;
      if (sealed[$].merged > longest_merge) longest_merge = sealed[$].merged;
    end else begin
      if (queued >= GROUP_QUEUE_DEPTH) fail("seal pushed into a full group queue");
      sealed.push_back(group);
    end
  endfunction

  // Entry popped in this cycle, if any
  function automatic void take_entry(logic pop, int unsigned queued);
    queued_t popped;
    for (int i = 2; i > 0; i--) begin
      hist_valid[i] = hist_valid[i-1];
      hist_hit[i]   = hist_hit[i-1];
      hist_seal[i]  = hist_seal[i-1];
      hist_bin[i]   = hist_bin[i-1];
    end
    hist_valid[0] = 1'b0;
    hist_hit[0]   = 1'b0;
    hist_seal[0]  = 1'b0;
    if (!pop) begin
      end_train();
      return;
    end
    if (fifo.size() == 0) begin
      fail("pop from an empty hit FIFO");
      return;
    end
    popped = fifo.pop_front();
    progress_cycle = cycle;
    if (discard_sealed && cycle - discard_seal_cycle == 1 && popped.entry.hit) begin
      discard_refills++;
      if (discard_hit_valid && int'(popped.entry.bin) == discard_hit_bin) same_word_after_discard++;
    end
    if (popped.entry.seal && popped.desc.discard && popped.entry.hit) begin
      shared_entries++;
      if (popped_hit_valid && int'(popped.entry.bin) == popped_hit_bin) same_word_shared++;
    end
    hist_valid[0] = 1'b1;
    hist_hit[0]   = popped.entry.hit;
    hist_seal[0]  = popped.entry.seal;
    hist_bin[0]   = int'(popped.entry.bin);
    // A discard seal comes before the hit of its entry
    if (popped.entry.seal && popped.desc.discard) begin
      end_train();
      seal_group(1'b1, queued);
      sealed_count++;
      last_seal_cycle    = cycle;
      discard_sealed     = 1'b1;
      discard_seal_cycle = cycle;
      discard_hit_valid  = popped_hit_valid;
      discard_hit_bin    = popped_hit_bin;
      hist_seal[0]       = 1'b0;
      hist_valid[1]      = 1'b0;
      hist_valid[2]      = 1'b0;
    end
    if (popped.entry.hit) begin
      int unsigned lane = int'(popped.entry.lane);
      hits_popped++;
      popped_hit_valid = 1'b1;
      popped_hit_bin   = int'(popped.entry.bin);
      // A seal between two hits puts them in different banks
      if (hist_valid[1] && hist_hit[1] && !hist_seal[1] && hist_bin[1] == hist_bin[0]) begin
        forward_next[lane]++;
        run_length++;
      end else begin
        end_train();
        run_length = 1;
      end
      if (hist_valid[2] && hist_hit[2] && !hist_seal[2] && !hist_seal[1] &&
          hist_bin[2] == hist_bin[0] && !(hist_hit[1] && hist_bin[1] == hist_bin[0])) begin
        forward_second[lane]++;
      end
      if (hist_valid[1] && hist_seal[1]) begin
        hit_after_seal++;
        if (hist_hit[1] && hist_bin[1] == hist_bin[0]) same_word_after_seal++;
      end
    end else begin
      end_train();
    end
    if (popped.entry.seal && !popped.desc.discard) begin
      end_train();
      seal_group(1'b0, queued);
      sealed_count++;
      last_seal_cycle = cycle;
      kept_sealed++;
    end
  endfunction

  // Hit FIFO and scan stand-in, checked at every rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      monitor_reset();
    end else begin
      int unsigned outstanding;
      int unsigned queued;
      logic        waiting;

      // First cycle after reset
      if (!release_seen && entry_valid && entry_pop) first_cycle_pops++;
      release_seen = 1'b1;

      // Places of the group queue taken as the cycle starts, the streaming group included
      queued = sealed.size() + int'(in_stream);

      // Words
      if (word_valid) begin
        check_word();
      end else if (in_stream) begin
        fail($sformatf("gap in a stream at bin %0d", stream_pos));
        in_stream = 1'b0;
      end
      if (in_stream && desc_seen && word_desc !== last_desc) begin
        fail("descriptor changed in a stream");
      end

      // Pops, taken up again as soon as a stream has freed its bank. Only kept groups hold
      // a bank, and the group after a discard group fills its bank from the next cycle. A
      // seal never waits for the group queue, because discard groups merge.
      outstanding = kept_sealed - kept_completed;
      if (outstanding > 2) fail($sformatf("%0d banks sealed", outstanding));
      if (entry_pop && !entry_valid) begin
        fail("pop without an entry");
      end else if (entry_valid && outstanding < 2 && !entry_pop) begin
        fail("entry not popped while a bank is free");
      end else if (entry_pop && outstanding >= 2) begin
        fail("entry popped while both banks are sealed");
      end
      if (entry_valid && !entry_pop) blocked_cycles++;
      take_entry(entry_pop && entry_valid, queued);

      // Stream start latency, from the seal, the last stream or the scan ready
      waiting = sealed.size() > 0;
      if (scan_idle && !(word_valid && word_first) && waiting) begin
        automatic int unsigned since = last_seal_cycle;
        if (last_word_cycle > since) since = last_word_cycle;
        if (scan_idle_since > since) since = scan_idle_since;
        if (cycle - since > START_LATENCY) begin
          fail($sformatf("no stream %0d cycles after the group could start", cycle - since));
          scan_idle_since = cycle;
        end
      end

      // Scan stand-in
      if (!scan_idle && !in_stream) begin
        if (scan_busy_left == 0) begin
          scan_idle = 1'b1;
          scan_idle_since = cycle + 1;
        end else begin
          scan_busy_left--;
        end
      end

      if ((expected.size() > 0 || sealed.size() > 0) && cycle - progress_cycle > STALL_LIMIT) begin
        $fatal(1, "no progress for %0d cycles", STALL_LIMIT);
      end
    end
  end

  // Inputs change at the falling edge
  task automatic tick();
    @(negedge clk);
    if (!rst_n) fifo.delete();
    if (feed_at_release && rst_n) begin
      feed_at_release = 1'b0;
      feed_on = 1'b1;
    end
    if (feed_on && feed_mode == FEED_TIMED) begin
      // Entries arrive at the head's pace, and one without room is an overflow
      while (pending.size() > 0 && arrivals[0].at <= cycle - timed_start) begin
        if (fifo.size() + BEAT_ROOM > FIFO_DEPTH) begin
          overflows++;
          if (overflows == 1) begin
            fail($sformatf(
                 "hit FIFO overflow at scene cycle %0d, %0d entries waiting",
                 cycle - timed_start,
                 fifo.size()
                 ));
          end
        end
        fifo.push_back(pending.pop_front());
        void'(arrivals.pop_front());
      end
    end else if (feed_on) begin
      int unsigned room = FIFO_DEPTH - fifo.size();
      int unsigned count;
      case (feed_mode)
        FEED_BURST:  count = 2;
        FEED_STEADY: count = 1;
        default:     count = ($urandom_range(7) == 0) ? 1 : 0;
      endcase
      if (count > room) count = room;
      for (int unsigned i = 0; i < count && pending.size() > 0; i++) begin
        fifo.push_back(pending.pop_front());
        void'(arrivals.pop_front());
      end
    end
    entry_valid = (fifo.size() > 0);
    if (entry_valid) begin
      entry = fifo[0].entry;
      // The descriptor FIFO head belongs to the entry only at a seal
      entry_desc = fifo[0].entry.seal ? fifo[0].desc : desc_t'(random_bits());
    end else begin
      entry = random_entry();
      entry_desc = desc_t'(random_bits());
    end
    scan_ready = rst_n && scan_idle;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  function automatic logic [$bits(desc_t)-1:0] random_bits();
    logic [$bits(desc_t)-1:0] bits;
    for (int unsigned i = 0; i < $bits(desc_t); i++) bits[i] = 1'($urandom_range(1));
    return bits;
  endfunction

  function automatic hit_entry_t random_entry();
    logic [$bits(hit_entry_t)-1:0] bits;
    for (int unsigned i = 0; i < $bits(hit_entry_t); i++) bits[i] = 1'($urandom_range(1));
    return hit_entry_t'(bits);
  endfunction

  // Group generation

  int unsigned lane_cursor = 0;
  logic        repeat_word = 1'b0;
  logic        last_hit_valid = 1'b0;
  int unsigned last_hit_lane;
  int unsigned last_hit_bin;

  function automatic int unsigned random_bin();
    case ($urandom_range(
        9
    ))
      0:       return 0;
      1:       return BINS - 1;
      default: return $urandom_range(BINS - 1);
    endcase
  endfunction

  // The last pending entry is a discard seal that the next group's first hit may share,
  // as the hit of the frame start that cut the frame does
  logic shareable = 1'b0;

  function automatic void push_entry(queued_t q, int unsigned at);
    arrival_t arrival;
    arrival.at = at;
    pending.push_back(q);
    arrivals.push_back(arrival);
    shareable = 1'b0;
  endfunction

  function automatic void push_discard_seal(desc_t desc, int unsigned at);
    queued_t q;
    q.entry = random_entry();
    q.entry.hit = 1'b0;
    q.entry.seal = 1'b1;
    q.desc = desc;
    push_entry(q, at);
    shareable = 1'b1;
  endfunction

  // A hit arriving in the cycle of a shareable seal goes into its entry
  function automatic void push_hit_entry(int unsigned lane, int unsigned bin, logic seal,
                                         desc_t desc, int unsigned at, logic share);
    queued_t q;
    if (share && shareable && pending.size() > 0 && arrivals[$].at == at) begin
      pending[$].entry.hit = 1'b1;
      pending[$].entry.lane = LANE_W'(lane);
      pending[$].entry.bin = BIN_W'(bin);
      shareable = 1'b0;
      return;
    end
    q.entry = '{hit: 1'b1, lane: LANE_W'(lane), bin: BIN_W'(bin), seal: seal};
    q.desc  = desc;
    push_entry(q, at);
  endfunction

  function automatic void push_hit(group_c group, int unsigned lane, int unsigned bin);
    push_hit_entry(lane, bin, 1'b0, desc_t'(random_bits()), 0, $urandom_range(1) == 0);
    group.add(lane, bin);
    last_hit_valid = 1'b1;
    last_hit_lane  = lane;
    last_hit_bin   = bin;
  endfunction

  // Same-word trains of one to four hits, with the lanes of every train either one
  // lane, neighbours, or at random
  function automatic void push_trains(group_c group, int unsigned count);
    for (int unsigned t = 0; t < count; t++) begin
      int unsigned bin = random_bin();
      int unsigned length = $urandom_range(4, 1);
      int unsigned style = $urandom_range(2);
      int unsigned lane = lane_cursor;
      lane_cursor = (lane_cursor + 1) % GROUP;
      for (int unsigned i = 0; i < length; i++) begin
        push_hit(group, lane, bin);
        if (style == 1) lane = (lane + 1) % GROUP;
        else if (style == 2) lane = $urandom_range(GROUP - 1);
      end
      // Same word again two hits later
      if ($urandom_range(2) == 0) begin
        int unsigned other = (bin + 1 + $urandom_range(BINS - 2)) % BINS;
        push_hit(group, $urandom_range(GROUP - 1), other);
        push_hit(group, lane_cursor, bin);
      end
    end
  endfunction

  function automatic void push_group(group_kind_e kind, logic discard);
    group_c      group = new();
    queued_t     q;
    int unsigned first_entry = pending.size();
    int unsigned lane = $urandom_range(GROUP - 1);
    int unsigned bin = random_bin();

    group.desc = desc_t'(random_bits());
    group.desc.discard = discard;

    // The first hit of a group sometimes repeats the last word of the one before
    if (kind != KIND_EMPTY && last_hit_valid && (repeat_word || $urandom_range(1) == 0)) begin
      repeat (repeat_word ? $urandom_range(3, 1) : 1) push_hit(group, last_hit_lane, last_hit_bin);
    end

    case (kind)
      KIND_TRAINS: push_trains(group, $urandom_range(3 * GROUP, GROUP / 2));
      KIND_SPARSE: begin
        repeat ($urandom_range(2 * GROUP)) push_hit(group, $urandom_range(GROUP - 1), random_bin());
      end
      KIND_FULL: begin
        // A sealed group holds at most 255 hits of one lane
        for (int unsigned i = group.counts[bin*GROUP+lane]; i < COUNT_MAX; i++) begin
          push_hit(group, lane, bin);
        end
      end
      KIND_SATURATE: begin
        // Only a discard group can pass 255, and its count stays there
        repeat (COUNT_MAX + $urandom_range(4, 1)) push_hit(group, lane, bin);
      end
      default: ;
    endcase

    // A kept group seals on its last hit or on an entry of its own. A discard seal comes
    // first in its entry, so it is either alone or shares the entry with the next hit.
    if (discard) begin
      push_discard_seal(group.desc, 0);
    end else if (pending.size() > first_entry && !pending[$].entry.seal && $urandom_range(
            1
        ) == 0) begin
      pending[$].entry.seal = 1'b1;
      pending[$].desc = group.desc;
    end else begin
      q.entry = random_entry();
      q.entry.hit = 1'b0;
      q.entry.seal = 1'b1;
      q.desc = group.desc;
      push_entry(q, 0);
    end
    expected.push_back(group);
  endfunction

  function automatic void push_mixed(int unsigned count);
    for (int unsigned g = 0; g < count; g++) begin
      int unsigned pick = $urandom_range(19);
      logic discard = ($urandom_range(5) == 0);
      if (pick < 9) push_group(KIND_TRAINS, discard);
      else if (pick < 15) push_group(KIND_SPARSE, discard);
      else if (pick < 17) push_group(KIND_EMPTY, discard);
      else if (pick < 18) push_group(KIND_FULL, discard);
      else push_group(KIND_SATURATE, 1'b1);
    end
  endfunction

  // A cut in mid-group followed at once by a group that starts on the cut group's last word
  function automatic void push_cut_handover();
    repeat_word = 1'b1;
    push_group(KIND_TRAINS, 1'b1);
    push_group(KIND_TRAINS, 1'b0);
    repeat_word = 1'b0;
  endfunction

  // Head pace: a beat a cycle, a shot of GROUP beats with lane = beat, a hit on a beat with
  // the given chance in tenths, at a bin of timestamps 40 to 400
  int unsigned scene_time;
  int unsigned scene_overflows;

  function automatic group_c open_group(logic discard);
    group_c group = new();
    group.desc = desc_t'(random_bits());
    group.desc.discard = discard;
    return group;
  endfunction

  function automatic void pace_beats(group_c group, int unsigned beats, int unsigned tenths,
                                     logic close);
    for (int unsigned i = 0; i < beats; i++) begin
      queued_t q;
      logic    last = close && (i == beats - 1);
      q.desc = last ? group.desc : desc_t'(random_bits());
      if ($urandom_range(9) < tenths) begin
        int unsigned lane = i % GROUP;
        int unsigned bin = $urandom_range(400, 40) % BINS;
        push_hit_entry(lane, bin, last, q.desc, scene_time, 1'b1);
        group.add(lane, bin);
      end else if (last) begin
        q.entry = random_entry();
        q.entry.hit = 1'b0;
        q.entry.seal = 1'b1;
        push_entry(q, scene_time);
      end
      scene_time++;
    end
    if (close) expected.push_back(group);
  endfunction

  // The frame start that truncates a frame seals its open group in the same cycle, and its
  // hit shares the seal's entry
  function automatic void pace_abort(group_c group);
    push_discard_seal(group.desc, scene_time);
    expected.push_back(group);
  endfunction

  // Complete group, a cut frame of the given beats, and the next frame's complete group
  function automatic void pace_cut(int unsigned gap, int unsigned cut_beats,
                                   int unsigned cut_tenths, int unsigned pause, int unsigned shots,
                                   int unsigned tenths);
    group_c cut = open_group(1'b1);
    scene_time += gap;
    pace_beats(cut, cut_beats, cut_tenths, 1'b0);
    scene_time += pause;
    pace_abort(cut);
    pace_beats(open_group(1'b0), shots * GROUP, tenths, 1'b1);
  endfunction

  // Complete group, then cut frames of the given beats one after another, and the next
  // frame's complete group
  function automatic void pace_cuts(int unsigned cuts, int unsigned cut_beats, int unsigned shots);
    for (int unsigned c = 0; c < cuts; c++) begin
      automatic group_c cut = open_group(1'b1);
      pace_beats(cut, cut_beats, 10, 1'b0);
      pace_abort(cut);
    end
    pace_beats(open_group(1'b0), shots * GROUP, 10, 1'b1);
  endfunction

  task automatic run_timed(string label);
    feed_mode = FEED_TIMED;
    scan_mode = SCAN_PACED;
    overflows = 0;
    timed_start = cycle;
    feed_on = 1'b1;
    while (pending.size() > 0) tick();
    drain(label);
    $display("%s: %0d hit FIFO overflows", label, overflows);
  endtask

  // Reset

  // Reset edges fall anywhere between the clock edges
  task automatic skew();
    case ($urandom_range(
        2
    ))
      0: #1;
      1: #2;
      default: #4;
    endcase
  endtask

  task automatic apply_reset();
    @(negedge clk);
    skew();
    rst_raw_n = 1'b0;
    feed_on = 1'b0;
    feed_at_release = 1'b0;
    pending.delete();
    arrivals.delete();
    fifo.delete();
    expected.delete();
    last_hit_valid = 1'b0;
    shareable = 1'b0;
    idle($urandom_range(4, 1));
    skew();
    rst_raw_n = 1'b1;
  endtask

  // Wait for every group to be streamed
  task automatic drain(string label);
    int unsigned start = cycle;
    while (pending.size() > 0 || fifo.size() > 0 || expected.size() > 0 || sealed.size() > 0 ||
           in_stream) begin
      tick();
      if (cycle - start > 200 * BINS + 100_000) begin
        fail($sformatf("%s: %0d groups never streamed", label, expected.size() + sealed.size()));
        return;
      end
    end
    idle(4);
    $display("%s: %0d groups, %0d words checked", label, groups_checked, words_checked);
  endtask

  initial begin
    void'($urandom(SEED));
    monitor_reset();
    progress_cycle = 0;

    // Entries wait from the first cycle after reset
    apply_reset();
    feed_mode = FEED_BURST;
    scan_mode = SCAN_FAST;
    push_group(KIND_TRAINS, 1'b0);
    push_group(KIND_TRAINS, 1'b0);
    feed_on = 1'b1;
    drain("entries waiting at reset release");

    // Back-to-back trains on every lane with a fast scan
    for (int unsigned g = 0; g < 12; g++) push_group(KIND_TRAINS, 1'b0);
    drain("trains, fast scan");

    // Seals while the scan is busy, with long stretches without ready
    scan_mode = SCAN_SLOW;
    for (int unsigned g = 0; g < 8; g++) push_group(g % 3 == 2 ? KIND_EMPTY : KIND_TRAINS, 1'b0);
    drain("hand-over, slow scan");

    // Mixed groups at every feed rate, with discard and full groups
    scan_mode = SCAN_RANDOM;
    feed_mode = FEED_STEADY;
    push_mixed(12);
    drain("mixed, steady feed");
    feed_mode = FEED_SPARSE;
    push_mixed(6);
    drain("mixed, sparse feed");
    feed_mode = FEED_BURST;
    push_group(KIND_FULL, 1'b0);
    push_group(KIND_SATURATE, 1'b1);
    push_mixed(10);
    drain("mixed, burst feed");

    // Cut groups handed back at once, with same-word trains across the hand-over
    for (int unsigned r = 0; r < 3; r++) begin
      scan_mode = scan_mode_e'(r);
      feed_mode = FEED_BURST;
      for (int unsigned g = 0; g < 8; g++) push_cut_handover();
      drain($sformatf("cut and hand-over %0d", r));
    end

    // Discard groups behind two sealed banks, far more than the group queue has places
    scan_mode = SCAN_SLOW;
    feed_mode = FEED_BURST;
    push_group(KIND_SPARSE, 1'b0);
    push_group(KIND_SPARSE, 1'b0);
    for (int unsigned g = 0; g < 5; g++) push_group(KIND_EMPTY, 1'b1);
    push_group(KIND_TRAINS, 1'b0);
    drain("discard groups queued");

    // Runs of discard groups between kept groups while the scan stays busy, as it does while
    // the output is held
    for (int unsigned run = 0; run < 6; run++) begin
      push_group(KIND_SPARSE, 1'b0);
      for (int unsigned g = 0; g < 4 + 3 * run; g++) begin
        push_group(g % 2 == 0 ? KIND_EMPTY : KIND_TRAINS, 1'b1);
      end
    end
    push_group(KIND_TRAINS, 1'b0);
    drain("discard runs, slow scan");

    // A frame cut at the reference pace, the next frame starting at once
    scene_time = 0;
    pace_beats(open_group(1'b0), PACE_SHOTS * GROUP, 9, 1'b1);
    pace_cut(10, 6 * GROUP, 9, 0, PACE_SHOTS, 9);
    run_timed("cut at the reference pace");

    // Dense case: a short frame, a frame start with four hits, and a dense frame
    scene_time = 0;
    pace_beats(open_group(1'b0), 4 * GROUP, 9, 1'b1);
    pace_cut(0, 4, 10, 100, DENSE_SHOTS, 10);
    run_timed("cut before a dense frame");

    // A cut at every shot count of the group, each inside its shot
    scene_time = 0;
    pace_beats(open_group(1'b0), PACE_SHOTS * GROUP, 9, 1'b1);
    for (int unsigned shots = 0; shots < PACE_SHOTS; shots++) begin
      pace_cut(10, shots * GROUP + $urandom_range(GROUP, 1), 9, 0, PACE_SHOTS, 9);
    end
    run_timed("cut at every shot count");

    // Cuts with a hit on every beat and no idle cycle, one or two between group ends, more
    // than the FIFO holds, so that a cycle lost at a cut would add up to an overflow
    scene_time = 0;
    pace_beats(open_group(1'b0), PACE_SHOTS * GROUP, 10, 1'b1);
    for (int unsigned cut = 0; cut < 2 * FIFO_DEPTH; cut++) begin
      if (cut % 2 == 1) begin
        automatic group_c first = open_group(1'b1);
        pace_beats(first, $urandom_range(2 * GROUP, 1), 10, 1'b0);
        pace_abort(first);
      end
      pace_cut(0, $urandom_range(2 * GROUP, 1), 10, 0, PACE_SHOTS, 10);
    end
    run_timed("cuts without idle cycles");

    // Three frames of one beat cut right after a group end, while that group still streams
    scene_time = 0;
    pace_beats(open_group(1'b0), PACE_SHOTS * GROUP, 10, 1'b1);
    for (int unsigned run = 0; run < 8; run++) pace_cuts(3, 1 + run % 2, PACE_SHOTS);
    run_timed("three cuts after a group end");

    // Runs of 4 to 16 and 80 frames of one or two beats cut right after a group end
    scene_time = 0;
    pace_beats(open_group(1'b0), PACE_SHOTS * GROUP, 10, 1'b1);
    for (int unsigned cuts = 4; cuts <= 16; cuts++) pace_cuts(cuts, 1 + cuts % 2, PACE_SHOTS);
    pace_cuts(80, 1, PACE_SHOTS);
    run_timed("runs of cuts after a group end");

    // Resets in the middle of traffic, each followed by an entry in the first cycle
    // after the release
    for (int unsigned r = 0; r < 6; r++) begin
      scan_mode = scan_mode_e'($urandom_range(2));
      feed_mode = feed_mode_e'($urandom_range(1));
      push_mixed(4);
      idle($urandom_range((r % 3 == 0) ? 3 * BINS : BINS / 2, r % 3 == 0 ? BINS : 2));
      if (sealed_count > 0 || fifo.size() > 0 || in_stream) traffic_resets++;
      apply_reset();
      push_group(KIND_TRAINS, 1'b0);
      push_mixed(3);
      feed_at_release = 1'b1;
      drain($sformatf("reset %0d", r));
    end

    // Random tail
    for (int unsigned r = 0; r < 4; r++) begin
      scan_mode = scan_mode_e'($urandom_range(2));
      feed_mode = feed_mode_e'($urandom_range(2));
      push_mixed(6);
      drain($sformatf("random %0d", r));
    end

    // Every scenario must have been reached
    for (int unsigned lane = 0; lane < GROUP; lane++) begin
      if (forward_next[lane] == 0) fail($sformatf("lane %0d: no hit on the word before", lane));
      if (forward_second[lane] == 0) fail($sformatf("lane %0d: no hit two words on", lane));
    end
    for (int unsigned length = 1; length <= 4; length++) begin
      if (trains[length] == 0) fail($sformatf("no same-word train of length %0d", length));
    end
    if (hit_after_seal == 0) fail("no hit right after a seal");
    if (same_word_after_seal == 0) fail("no hit on the sealed word right after its seal");
    if (blocked_cycles == 0) fail("no entry waited for a bank");
    if (discard_groups == 0) fail("no discard group");
    if (full_words == 0) fail("no count of 255 in a sealed group");
    if (first_cycle_pops == 0) fail("no pop in the first cycle after reset");
    if (discard_refills == 0) fail("no hit into a bank right after its discard seal");
    if (same_word_after_discard == 0) fail("no hit on a discarded word right after the cut");
    if (shared_entries == 0) fail("no hit in the entry of a discard seal");
    if (same_word_shared == 0) fail("no hit on a discarded word in the entry of its seal");
    if (merges == 0) fail("no discard group merged into a waiting one");
    if (longest_merge < 16) fail($sformatf("longest merged run only %0d frames", longest_merge));
    if (traffic_resets == 0) fail("no reset in traffic");

    $display("groups %0d, words %0d, hits %0d, trains %0d/%0d/%0d/%0d, hits after a seal %0d,",
             groups_checked, words_checked, hits_popped, trains[1], trains[2], trains[3],
             trains[4], hit_after_seal);
    $display("blocked cycles %0d, discard groups %0d, resets in traffic %0d", blocked_cycles,
             discard_groups, traffic_resets);
    $display("merges %0d, longest run %0d", merges, longest_merge);
    if (failures == 0 && groups_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d failures)", failures);
    end
    $finish;
  end

endmodule
