// Frame statistics read over APB and compared with the model

class bsu_tb_stats_checker;
  typedef enum int {
    POLL_IDLE,
    POLL_COUNTS,
    POLL_SET,
    POLL_TOTALS
  } poll_state_e;

  localparam int SET_RETRIES = 8;

  bsu_tb_apb_driver        apb;
  bsu_tb_scoreboard        board;
  int                      num_heads;
  int                      poll_period;
  bit                      streaming       [MAX_HEADS];
  bsu_tb_stats_list        lines           [MAX_HEADS];

  // Frames published per head, as last read
  longint                  seen            [MAX_HEADS];
  int                      compared        [MAX_HEADS];
  int                      skipped         [MAX_HEADS];
  int                      retries;

  poll_state_e             state;
  longint                  next_poll;
  int                      count_heads     [        $];
  int                      changed         [        $];
  int                      set_head;
  int                      set_retries;
  bit                      final_requested;
  bit                      final_polled;
  bit                      final_done;
  logic             [31:0] drop_total      [MAX_HEADS];

  function new(int num_heads, bsu_tb_apb_driver apb, bsu_tb_scoreboard board, int poll_period);
    this.num_heads   = num_heads;
    this.poll_period = poll_period;
    this.apb         = apb;
    this.board       = board;
    for (int h = 0; h < MAX_HEADS; h++) lines[h] = new;
  endfunction

  function void start(bsu_tb_epoch epoch, longint cycle);
    for (int h = 0; h < num_heads; h++) begin
      streaming[h] = epoch.streaming(h);
      lines[h]     = epoch.stats[h];
      seen[h]      = 0;
    end
    state           = POLL_IDLE;
    next_poll       = cycle + longint'(poll_period);
    final_requested = 0;
    final_polled    = 0;
    final_done      = 0;
  endfunction

  function void stop();
    state = POLL_IDLE;
  endfunction

  function bit all_published();
    for (int h = 0; h < num_heads; h++)
    if (streaming[h] && seen[h] != longint'(lines[h].line.size())) return 0;
    return 1;
  endfunction

  function void request_final();
    final_requested = 1;
  endfunction

  local function void issue_counts(bit every_head);
    logic [11:0] addrs[$];
    count_heads.delete();
    for (int h = 0; h < num_heads; h++) begin
      if (!every_head && !streaming[h]) continue;
      count_heads.push_back(h);
      addrs.push_back(head_reg(h, REG_FRAME_COUNT));
    end
    if (addrs.size() == 0) begin
      state = POLL_IDLE;
      return;
    end
    apb.request_reads(addrs);
    state = POLL_COUNTS;
  endfunction

  local function void issue_set(int head);
    logic [11:0] addrs[$];
    addrs.push_back(head_reg(head, REG_FRAME_COUNT));
    for (int i = 0; i < STAT_REGS; i++) addrs.push_back(head_reg(head, REG_ST_FIRST + 8'(4 * i)));
    addrs.push_back(head_reg(head, REG_FRAME_COUNT));
    set_head = head;
    apb.request_reads(addrs);
    state = POLL_SET;
  endfunction

  local function void issue_totals();
    logic [11:0] addrs[$];
    for (int h = 0; h < num_heads; h++) addrs.push_back(head_reg(h, REG_DROP_TOTAL));
    apb.request_reads(addrs);
    state = POLL_TOTALS;
  endfunction

  local function void next_step();
    if (changed.size() != 0) begin
      set_retries = 0;
      issue_set(changed.pop_front());
    end else if (final_polled) issue_totals();
    else state = POLL_IDLE;
  endfunction

  function void update(longint cycle);
    logic [31:0] data[$];
    case (state)
      POLL_IDLE: begin
        if (final_requested && !final_done) begin
          final_polled = 1;
          issue_counts(1);
          if (state == POLL_IDLE) issue_totals();
        end else if (cycle >= next_poll) begin
          next_poll = cycle + longint'(poll_period);
          issue_counts(0);
        end
      end
      POLL_COUNTS: begin
        if (!apb.reads_done()) return;
        data = apb.read_data;
        apb.release_reads();
        next_poll = cycle + longint'(poll_period);
        changed.delete();
        foreach (count_heads[i])
        if (data[i][15:0] !== 16'(seen[count_heads[i]])) changed.push_back(count_heads[i]);
        next_step();
      end
      POLL_SET: begin
        if (!apb.reads_done()) return;
        data = apb.read_data;
        apb.release_reads();
        if (data[0] === data[STAT_REGS+1]) compare(cycle, set_head, data);
        else begin
          retries++;
          set_retries++;
          if (set_retries <= SET_RETRIES) begin
            issue_set(set_head);
            return;
          end
          report_error($sformatf(
                       "head %0d: FRAME_COUNT keeps changing during the statistics reads", set_head
                       ));
        end
        next_step();
      end
      POLL_TOTALS: begin
        if (!apb.reads_done()) return;
        data = apb.read_data;
        apb.release_reads();
        for (int h = 0; h < num_heads; h++) drop_total[h] = data[h];
        final_done = 1;
        state      = POLL_IDLE;
      end
      default: ;
    endcase
  endfunction

  local function void check_field(longint cycle, int head, int frame, string name,
                                  logic [31:0] seen_value, int expected);
    if (seen_value !== 32'(expected))
      report_error($sformatf(
                   "head %0d frame %0d (read at cycle %0d): %s is %0d, model says %0d",
                   head,
                   frame,
                   cycle,
                   name,
                   seen_value,
                   expected
                   ));
  endfunction

  local function void compare(longint cycle, int head, logic [31:0] data[$]);
    bsu_tb_stats_line expected;
    logic [15:0] delta;
    int frame;
    delta = data[0][15:0] - 16'(seen[head]);
    if (delta > 1) skipped[head] += int'(delta) - 1;
    seen[head] += longint'(delta);
    frame = int'(seen[head]) - 1;
    if (frame >= lines[head].line.size()) begin
      report_error($sformatf(
                   "head %0d: frame %0d published (FRAME_COUNT %h), the scene has %0d frames",
                   head,
                   frame,
                   data[0],
                   lines[head].line.size()
                   ));
      return;
    end
    expected = lines[head].line[frame];
    if (trace) $display("[%0d] head %0d frame %0d statistics %p", cycle, head, frame, data);
    check_field(cycle, head, frame, "FRAME_COUNT aborted bit", 32'(data[0][16]),
                int'(expected.aborted));
    check_field(cycle, head, frame, "FRAME_COUNT cause", 32'(data[0][19:17]), expected.cause);
    check_field(cycle, head, frame, "ST_ECHOES_IN", data[1], expected.echoes_in);
    check_field(cycle, head, frame, "ST_SAT_PIXELS", data[2], expected.sat_pixels);
    check_field(cycle, head, frame, "ST_GHOSTS_FLAGGED", data[3], expected.ghosts_flagged);
    check_field(cycle, head, frame, "ST_GHOSTS_REMOVED", data[4], expected.ghosts_removed);
    check_field(cycle, head, frame, "ST_DROP_ABORT", data[8], expected.drop_abort);
    board.frame_stats(head, frame, int'(data[5]), int'(data[6]), int'(data[7]));
    compared[head]++;
  endfunction

  function string progress(int head);
    return $sformatf("head %0d frames published %0d of %0d", head, seen[head],
                     lines[head].line.size());
  endfunction

  function string summary(int head);
    return $sformatf(
        "head %0d statistics: %0d frames compared, %0d published between polls and not compared",
        head,
        compared[head],
        skipped[head]
    );
  endfunction
endclass
