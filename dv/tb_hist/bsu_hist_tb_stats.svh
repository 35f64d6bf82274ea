// Frame statistics and error counters read over APB

class bsu_hist_tb_stats;
  typedef enum int {
    POLL_IDLE,
    POLL_COUNTS,
    POLL_SET,
    POLL_FINAL
  } poll_state_e;

  localparam int SET_RETRIES = 8;

  bsu_tb_apb_driver      apb;
  int                    num_heads;
  int                    poll_period;
  string                 scene;
  bit                    streaming       [MAX_HEADS];
  bsu_hist_tb_stats_list lines           [MAX_HEADS];
  bsu_hist_tb_error_line errors          [MAX_HEADS];

  // Frames published per head, as last read
  longint                seen            [MAX_HEADS];
  int                    compared        [MAX_HEADS];
  int                    skipped         [MAX_HEADS];
  int                    passed_over     [MAX_HEADS];
  int                    retries;

  poll_state_e           state;
  longint                next_poll;
  int                    count_heads     [        $];
  int                    changed         [        $];
  int                    set_head;
  int                    set_retries;
  bit                    final_requested;
  bit                    final_done;

  function new(int num_heads, bsu_tb_apb_driver apb, int poll_period, string scene);
    this.num_heads   = num_heads;
    this.apb         = apb;
    this.poll_period = poll_period;
    this.scene       = scene;
    for (int h = 0; h < MAX_HEADS; h++) begin
      lines[h]  = new;
      errors[h] = new;
    end
  endfunction

  function void start(bsu_hist_tb_epoch epoch, longint cycle);
    for (int h = 0; h < num_heads; h++) begin
      streaming[h] = epoch.streaming(h);
      lines[h]     = epoch.stats[h];
      errors[h]    = epoch.errors[h];
      seen[h]      = 0;
    end
    state           = POLL_IDLE;
    next_poll       = cycle + longint'(poll_period);
    final_requested = 0;
    final_done      = 0;
    changed.delete();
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

  local function void issue_counts();
    logic [11:0] addrs[$];
    count_heads.delete();
    for (int h = 0; h < num_heads; h++) begin
      if (!streaming[h]) continue;
      count_heads.push_back(h);
      addrs.push_back(head_reg(h, HIST_FRAME_COUNT));
    end
    if (addrs.size() == 0) return;
    apb.request_reads(addrs);
    state = POLL_COUNTS;
  endfunction

  // FRAME_COUNT before and after the statistics tells whether a frame was
  // published in between
  local function void issue_set(int head);
    logic [11:0] addrs[$];
    addrs.push_back(head_reg(head, HIST_FRAME_COUNT));
    for (int i = 0; i < HIST_STAT_REGS; i++)
    addrs.push_back(head_reg(head, HIST_ST_FIRST + 8'(4 * i)));
    addrs.push_back(head_reg(head, HIST_FRAME_COUNT));
    set_head = head;
    apb.request_reads(addrs);
    state = POLL_SET;
  endfunction

  local function void issue_final();
    logic [11:0] addrs[$];
    for (int h = 0; h < num_heads; h++) begin
      addrs.push_back(head_reg(h, HIST_FRAME_COUNT));
      for (int i = 0; i < HIST_ERROR_REGS; i++)
      addrs.push_back(head_reg(h, HIST_ERR_FIRST + 8'(4 * i)));
    end
    apb.request_reads(addrs);
    state = POLL_FINAL;
  endfunction

  local function void next_step();
    if (changed.size() != 0) begin
      set_retries = 0;
      issue_set(changed.pop_front());
    end else state = POLL_IDLE;
  endfunction

  function void update(longint cycle);
    logic [31:0] data[$];
    case (state)
      POLL_IDLE: begin
        if (final_requested && !final_done) issue_final();
        else if (cycle >= next_poll) begin
          next_poll = cycle + longint'(poll_period);
          issue_counts();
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
        if (data[0] === data[HIST_STAT_REGS+1]) compare(cycle, set_head, data);
        else begin
          retries++;
          set_retries++;
          if (set_retries <= SET_RETRIES) begin
            issue_set(set_head);
            return;
          end
          report_error($sformatf(
                       "scene %s head %0d: FRAME_COUNT keeps changing during the statistics reads",
                       scene,
                       set_head
                       ));
        end
        next_step();
      end
      POLL_FINAL: begin
        if (!apb.reads_done()) return;
        data = apb.read_data;
        apb.release_reads();
        for (int h = 0; h < num_heads; h++) check_final(cycle, h, data);
        final_done = 1;
        state      = POLL_IDLE;
      end
      default: ;
    endcase
  endfunction

  local function void check_field(longint cycle, int head, string what, string name,
                                  logic [31:0] seen_value, longint expected);
    if (seen_value !== 32'(expected))
      report_error($sformatf(
                   "scene %s head %0d %s (read at cycle %0d): %s is %0d, expected %0d",
                   scene,
                   head,
                   what,
                   cycle,
                   name,
                   seen_value,
                   expected
                   ));
  endfunction

  local function void compare(longint cycle, int head, logic [31:0] data[$]);
    bsu_hist_tb_stats_line expected;
    logic [15:0] delta;
    int missed;
    int frame;
    string what;
    delta  = data[0][15:0] - 16'(seen[head]);
    // Frames that the scene marks unpolled may be passed over
    missed = 0;
    for (longint f = seen[head]; f < seen[head] + longint'(delta) - 1; f++)
    if (f >= longint'(lines[head].line.size()) || !lines[head].line[f].unpolled) missed++;
    else passed_over[head]++;
    if (missed > 0) begin
      skipped[head] += missed;
      report_error($sformatf(
                   "scene %s head %0d: %0d frames from frame %0d on were published before a poll at cycle %0d could read them, so their statistics are not compared",
                   scene,
                   head,
                   missed,
                   seen[head],
                   cycle
                   ));
    end
    seen[head] += longint'(delta);
    frame = int'(seen[head]) - 1;
    if (frame >= lines[head].line.size()) begin
      report_error($sformatf(
                   "scene %s head %0d: frame %0d published (FRAME_COUNT %h at cycle %0d), stats%0d.txt has %0d frames",
                   scene,
                   head,
                   frame,
                   data[0],
                   cycle,
                   head,
                   lines[head].line.size()
                   ));
      return;
    end
    expected = lines[head].line[frame];
    what = $sformatf("frame %0d", frame);
    if (trace) $display("[%0d] head %0d frame %0d statistics %p", cycle, head, frame, data);
    check_field(cycle, head, what, "FRAME_COUNT aborted bit", 32'(data[0][16]),
                longint'(expected.aborted));
    check_field(cycle, head, what, "FRAME_COUNT cause", 32'(data[0][19:17]),
                longint'(expected.cause));
    check_field(cycle, head, what, "FRAME_COUNT bits 31:20", 32'(data[0][31:20]), 0);
    for (int i = 0; i < HIST_STAT_REGS; i++)
    check_field(cycle, head, what, stat_name(i), data[1+i], longint'(expected.counts[i]));
    compared[head]++;
  endfunction

  local function void check_final(longint cycle, int head, logic [31:0] data[$]);
    int base;
    base = head * (1 + HIST_ERROR_REGS);
    if (data[base][15:0] !== 16'(lines[head].line.size()))
      report_error($sformatf(
                   "scene %s head %0d: FRAME_COUNT reads %h at the end, stats%0d.txt has %0d frames",
                   scene,
                   head,
                   data[base],
                   head,
                   lines[head].line.size()
                   ));
    for (int i = 0; i < HIST_ERROR_REGS; i++)
    check_field(cycle, head, "at the end", error_name(i), data[base+1+i],
                longint'(errors[head].counts[i]));
  endfunction

  static function string stat_name(int index);
    string names[HIST_STAT_REGS] = '{
        "ST_HITS",
        "ST_OUT_OF_RANGE",
        "ST_DOUBLE_HITS",
        "ST_BAD_LANES",
        "ST_GROUPS",
        "ST_PIXELS",
        "ST_ECHOES",
        "ST_EVICTED",
        "ST_PILEUP"
    };
    return names[index];
  endfunction

  static function string error_name(int index);
    string names[HIST_ERROR_REGS] = '{
        "ERR_SHORT_LINE",
        "ERR_LONG_LINE",
        "ERR_TRUNCATED",
        "ERR_LONG_FRAME",
        "ERR_SHOTS",
        "ERR_OVERFLOW",
        "ABORT_DISABLE"
    };
    return names[index];
  endfunction

  function string progress(int head);
    return $sformatf("head %0d frames published %0d of %0d", head, seen[head],
                     lines[head].line.size());
  endfunction

  function string summary(int head);
    return $sformatf(
        "head %0d statistics: %0d frames compared, %0d unpolled, %0d missed between polls",
        head,
        compared[head],
        passed_over[head],
        skipped[head]
    );
  endfunction
endclass
