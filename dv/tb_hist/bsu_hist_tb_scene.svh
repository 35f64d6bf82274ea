// Scene folder of the histogram engine

// The suppressor's beat list keeps three marker bits, so the four of an input
// beat are kept beside it
class bsu_hist_tb_beat_list extends bsu_tb_beat_list;
  logic [3:0] markers[$];
endclass

class bsu_hist_tb_expect_list;
  logic [31:0] data[$];
  logic [ 2:0] user[$];

  function int size();
    return data.size();
  endfunction
endclass

class bsu_hist_tb_stats_line;
  bit aborted;
  int cause;
  // Published right before the next frame, so no poll can read it
  bit unpolled;
  int counts[HIST_STAT_REGS];
endclass

class bsu_hist_tb_stats_list;
  bsu_hist_tb_stats_line line[$];
endclass

class bsu_hist_tb_error_line;
  bit given;
  int counts[HIST_ERROR_REGS];
endclass

// Lines of one side of a SYNC marker
class bsu_hist_tb_epoch;
  bsu_tb_apb_item         apb     [        $];
  bsu_hist_tb_beat_list   beats   [MAX_HEADS];
  bsu_hist_tb_expect_list expected[MAX_HEADS];
  bsu_hist_tb_stats_list  stats   [MAX_HEADS];
  bsu_hist_tb_error_line  errors  [MAX_HEADS];

  function new();
    for (int h = 0; h < MAX_HEADS; h++) begin
      beats[h]    = new;
      expected[h] = new;
      stats[h]    = new;
      errors[h]   = new;
    end
  endfunction

  function bit streaming(int head);
    return beats[head].gap.size() != 0 || stats[head].line.size() != 0;
  endfunction

  function longint span(int num_heads);
    longint longest;
    longint length;
    longest = 0;
    for (int h = 0; h < num_heads; h++) begin
      length = 0;
      foreach (beats[h].gap[i]) length += longint'(beats[h].gap[i]) + 1;
      if (length > longest) longest = length;
    end
    foreach (apb[i]) if (apb[i].cycle > longest) longest = apb[i].cycle;
    return longest;
  endfunction
endclass

class bsu_hist_tb_scene;
  string            dir;
  string            name;
  int               num_heads;
  int               group;
  int               bin_count;
  int               echoes;
  int               max_cols;

  // control.txt, where reset k is asserted in epoch k
  longint           watchdog;
  bit               latency;
  longint           latency_limit;
  int               poll_period;
  int               resets;
  longint           reset_cycle     [MAX_EPOCHS];
  int               reset_length    [MAX_EPOCHS];
  // Frames of control.txt's unpolled lines: epoch, head and frame
  int               unpolled_epoch  [         $];
  int               unpolled_head   [         $];
  int               unpolled_frame  [         $];

  // bsu_tb_sink takes its patterns from a suppressor scene object, so each
  // head gets one that holds only the patterns of its sink<h>.txt.
  bsu_tb_scene      sink_patterns   [ MAX_HEADS];

  bsu_hist_tb_epoch epochs          [MAX_EPOCHS];
  int               last_sync_epoch;

  function new(string dir);
    int slash;
    int last;
    this.dir    = dir;
    poll_period = HIST_POLL_PERIOD;
    last        = dir.len() - 1;
    while (last > 0 && dir[last] == "/") last--;
    slash = -1;
    for (int i = 0; i < last; i++) if (dir[i] == "/") slash = i;
    name = dir.substr(slash + 1, last);
    foreach (epochs[e]) epochs[e] = new;
    foreach (sink_patterns[h]) sink_patterns[h] = new(dir);
  endfunction

  function int epoch_count();
    return resets + 1;
  endfunction

  // No head error and no aborted frame in the last epoch
  function bit last_epoch_clean();
    bsu_hist_tb_epoch last;
    last = epochs[resets];
    for (int h = 0; h < num_heads; h++) begin
      foreach (last.errors[h].counts[i]) if (last.errors[h].counts[i] != 0) return 0;
      foreach (last.stats[h].line[f]) if (last.stats[h].line[f].aborted) return 0;
    end
    return 1;
  endfunction

  function bit load(int num_heads, int group, int bin_count, int echoes, int max_cols);
    this.num_heads = num_heads;
    this.group     = group;
    this.bin_count = bin_count;
    this.echoes    = echoes;
    this.max_cols  = max_cols;
    if (!load_build()) return 0;
    load_control();
    load_apb();
    for (int h = 0; h < num_heads; h++) begin
      load_sink(h);
      load_beats(h);
      load_expected(h);
      load_stats(h);
      load_errors(h);
    end
    mark_unpolled();
    if (last_sync_epoch > resets)
      report_error($sformatf(
                   "scene files have %0d SYNC lines but control.txt has %0d reset lines",
                   last_sync_epoch,
                   resets
                   ));
    for (int h = 0; h < num_heads; h++) begin
      if (sink_patterns[h].sinks.size() > 1 && sink_patterns[h].sinks.size() != epoch_count())
        report_error($sformatf(
                     "sink%0d.txt has %0d patterns for %0d epochs",
                     h,
                     sink_patterns[h].sinks.size(),
                     epoch_count()
                     ));
      if (!epochs[resets].errors[h].given)
        report_error($sformatf("errors%0d.txt has no line for the last epoch", h));
    end
    for (int e = 0; e < epoch_count(); e++) place_anchors(e);
    if (watchdog == 0) begin
      watchdog = 200_000;
      for (int e = 0; e < epoch_count(); e++) begin
        watchdog += 4 * epochs[e].span(num_heads);
        if (e < resets) watchdog += 4 * reset_cycle[e];
      end
    end
    return error_count == 0;
  endfunction

  local function void mark_unpolled();
    bsu_hist_tb_stats_list list;
    foreach (unpolled_epoch[i]) begin
      if (unpolled_epoch[i] > resets || unpolled_head[i] >= num_heads) begin
        report_error($sformatf("control.txt: unpolled line %0d names no epoch or head", i));
        continue;
      end
      list = epochs[unpolled_epoch[i]].stats[unpolled_head[i]];
      if (unpolled_frame[i] >= list.line.size()) begin
        report_error($sformatf("control.txt: unpolled line %0d names no frame", i));
        continue;
      end
      list.line[unpolled_frame[i]].unpolled = 1;
    end
  endfunction

  // A beat-anchored access starts in the cycle before its beat, which is
  // known in advance because the block never holds a beat back after cycle 0.
  local function void place_anchors(int epoch);
    bsu_hist_tb_beat_list beats;
    bsu_tb_apb_item item;
    longint beat_cycle;
    foreach (epochs[epoch].apb[i]) begin
      item = epochs[epoch].apb[i];
      if (!item.anchored) continue;
      if (item.anchor_head >= num_heads) begin
        report_error({item.origin, ": beat anchor names a head outside the build"});
        continue;
      end
      beats = epochs[epoch].beats[item.anchor_head];
      if (item.anchor_beat >= longint'(beats.gap.size())) begin
        report_error({item.origin, ": beat anchor past the end of the head's list"});
        continue;
      end
      beat_cycle = item.anchor_beat;
      for (longint b = 0; b <= item.anchor_beat; b++) beat_cycle += longint'(beats.gap[b]);
      if (beat_cycle < 1) report_error({item.origin, ": beat anchor on a beat in cycle 0"});
      item.cycle = beat_cycle - 1;
    end
  endfunction

  local function bit load_build();
    bsu_tb_reader reader;
    string line;
    int fields[5];
    reader = new({dir, "/build.txt"});
    if (!reader.found()) begin
      report_error({"scene file missing: ", reader.path});
      return 0;
    end
    if (!reader.next(
            line
        ) || $sscanf(
            line, "%d %d %d %d %d", fields[0], fields[1], fields[2], fields[3], fields[4]
        ) != 5) begin
      report_error({reader.where(), ": cannot parse the build line"});
      return 0;
    end
    reader.close();
    if (fields[0] != num_heads || fields[1] != group || fields[2] != bin_count ||
        fields[3] != echoes || fields[4] != max_cols) begin
      report_error($sformatf(
                   "scene is for build %0d %0d %0d %0d %0d, testbench is built for %0d %0d %0d %0d %0d",
                   fields[0],
                   fields[1],
                   fields[2],
                   fields[3],
                   fields[4],
                   num_heads,
                   group,
                   bin_count,
                   echoes,
                   max_cols
                   ));
      return 0;
    end
    return 1;
  endfunction

  local function void load_control();
    bsu_tb_reader reader;
    string line;
    string words[$];
    reader = new({dir, "/control.txt"});
    if (!reader.found()) return;
    while (reader.next(
        line
    )) begin
      split(line, words);
      if (words[0] == "watchdog" && words.size() == 2) watchdog = decimal(words[1]);
      else if (words[0] == "latency" && words.size() == 2 && decimal(words[1]) > 0) begin
        latency       = 1;
        latency_limit = decimal(words[1]);
      end else if (words[0] == "poll" && words.size() == 2 && decimal(words[1]) > 0)
        poll_period = int'(decimal(words[1]));
      else if (words[0] == "reset" && words.size() == 3 && resets < MAX_EPOCHS - 1) begin
        reset_cycle[resets]  = decimal(words[1]);
        reset_length[resets] = int'(decimal(words[2]));
        if (reset_length[resets] < 1) reset_length[resets] = 1;
        resets++;
      end else if (words[0] == "unpolled" && words.size() == 4) begin
        unpolled_epoch.push_back(int'(decimal(words[1])));
        unpolled_head.push_back(int'(decimal(words[2])));
        unpolled_frame.push_back(int'(decimal(words[3])));
      end else report_error({reader.where(), ": unsupported control line '", line, "'"});
    end
    reader.close();
  endfunction

  local function void load_sink(int head);
    bsu_tb_reader reader;
    bsu_tb_sink_pattern pattern;
    string line;
    string words[$];
    reader = new($sformatf("%s/sink%0d.txt", dir, head));
    if (!reader.found()) begin
      report_error({"scene file missing: ", reader.path});
      pattern = new;
      sink_patterns[head].sinks.push_back(pattern);
      return;
    end
    while (reader.next(
        line
    )) begin
      if (line == "SYNC") continue;
      split(line, words);
      pattern = new;
      if (words[0] == "always" && words.size() == 1) pattern.kind = SINK_ALWAYS;
      else if (words[0] == "random" && words.size() == 3) begin
        pattern.kind    = SINK_RANDOM;
        pattern.percent = int'(decimal(words[1]));
        pattern.seed    = 32'(decimal(words[2]));
      end else if (words[0] == "stall" && words.size() == 3) begin
        pattern.kind       = SINK_STALL;
        pattern.stall_from = signed_decimal(words[1]);
        pattern.stall_to   = signed_decimal(words[2]);
      end else begin
        report_error({reader.where(), ": unsupported sink pattern '", line, "'"});
        continue;
      end
      sink_patterns[head].sinks.push_back(pattern);
    end
    if (sink_patterns[head].sinks.size() == 0) begin
      report_error({reader.where(), ": empty sink pattern"});
      pattern = new;
      sink_patterns[head].sinks.push_back(pattern);
    end
    reader.close();
  endfunction

  // Returns 1 and moves to the next epoch on a SYNC line
  local function bit sync_line(bsu_tb_reader reader, string line, ref int epoch);
    if (line != "SYNC") return 0;
    if (epoch == MAX_EPOCHS - 1) report_error({reader.where(), ": too many SYNC lines"});
    else epoch++;
    if (epoch > last_sync_epoch) last_sync_epoch = epoch;
    return 1;
  endfunction

  local function void load_apb();
    bsu_tb_reader reader;
    bsu_tb_apb_item item;
    string line;
    string words[$];
    logic [63:0] value;
    int epoch;
    bit ok;
    epoch  = 0;
    reader = new({dir, "/apb.txt"});
    if (!reader.found()) begin
      report_error({"scene file missing: ", reader.path});
      return;
    end
    while (reader.next(
        line
    )) begin
      if (sync_line(reader, line, epoch)) continue;
      split(line, words);
      item        = new;
      item.origin = reader.where();
      item.mask   = '1;
      item.data   = '0;
      item.strb   = 4'hf;
      ok          = 1;
      case (words[0])
        "W", "WB": begin
          item.kind = ACCESS_WRITE;
          ok = words.size() == (words[0] == "W" ? 5 : 6) ||
              words.size() == (words[0] == "W" ? 6 : 7);
          if (ok) begin
            ok = access_fields(item, words, words[0] == "WB");
            if (words.size() == (words[0] == "W" ? 6 : 7)) begin
              ok &= hex(words[words.size()-1], 4, value);
              item.strb = value[3:0];
            end
          end
        end
        "R", "RB": begin
          item.kind = ACCESS_READ;
          ok = words.size() == (words[0] == "R" ? 6 : 7);
          if (ok) ok = access_fields(item, words, words[0] == "RB");
        end
        "IRQ": begin
          item.kind  = ACCESS_IRQ;
          ok         = words.size() == 2 && hex(words[1], 64, value);
          item.cycle = longint'(value);
        end
        default: ok = 0;
      endcase
      if (!ok) begin
        report_error({reader.where(), ": cannot parse '", line, "'"});
        continue;
      end
      epochs[epoch].apb.push_back(item);
    end
    reader.close();
  endfunction

  // Cycle or beat anchor, address, data, then mask for reads, then err
  local function bit access_fields(bsu_tb_apb_item item, string words[$], bit anchored);
    int field;
    logic [63:0] value;
    item.anchored = anchored;
    if (anchored) begin
      item.anchor_head = int'(decimal(words[1]));
      item.anchor_beat = decimal(words[2]);
      if (item.anchor_head < 0 || item.anchor_beat < 0) return 0;
      field = 3;
    end else begin
      if (!hex(words[1], 64, value)) return 0;
      item.cycle = longint'(value);
      field = 2;
    end
    if (!hex(words[field], 12, value)) return 0;
    item.addr = value[11:0];
    if (!hex(words[field+1], 32, value)) return 0;
    item.data = value[31:0];
    field += 2;
    if (item.kind == ACCESS_READ) begin
      if (!hex(words[field], 32, value)) return 0;
      item.mask = value[31:0];
      field++;
    end
    if (words[field] != "0" && words[field] != "1") return 0;
    item.err = words[field] == "1";
    return 1;
  endfunction

  local function void load_beats(int head);
    bsu_tb_reader reader;
    string line;
    string words[$];
    logic [63:0] data;
    logic [63:0] markers;
    longint gap;
    int epoch;
    epoch  = 0;
    reader = new($sformatf("%s/head%0d.txt", dir, head));
    if (!reader.found()) begin
      report_error({"scene file missing: ", reader.path});
      return;
    end
    while (reader.next(
        line
    )) begin
      if (sync_line(reader, line, epoch)) continue;
      split(line, words);
      gap = words.size() == 3 ? decimal(words[0]) : -1;
      if (gap < 0 || !hex(words[1], 32, data) || !hex(words[2], 4, markers)) begin
        report_error({reader.where(), ": cannot parse '", line, "'"});
        continue;
      end
      epochs[epoch].beats[head].gap.push_back(32'(gap));
      epochs[epoch].beats[head].data.push_back(data[31:0]);
      epochs[epoch].beats[head].user.push_back(markers[2:0]);
      epochs[epoch].beats[head].markers.push_back(markers[3:0]);
    end
    reader.close();
  endfunction

  local function void load_expected(int head);
    bsu_tb_reader reader;
    string line;
    string words[$];
    logic [63:0] data;
    logic [63:0] user;
    int epoch;
    epoch  = 0;
    reader = new($sformatf("%s/expect%0d.txt", dir, head));
    if (!reader.found()) begin
      report_error({"scene file missing: ", reader.path});
      return;
    end
    while (reader.next(
        line
    )) begin
      if (sync_line(reader, line, epoch)) continue;
      split(line, words);
      if (words.size() != 2 || !hex(words[0], 32, data) || !hex(words[1], 3, user)) begin
        report_error({reader.where(), ": cannot parse '", line, "'"});
        continue;
      end
      epochs[epoch].expected[head].data.push_back(data[31:0]);
      epochs[epoch].expected[head].user.push_back(user[2:0]);
    end
    reader.close();
  endfunction

  local function void load_stats(int head);
    bsu_tb_reader reader;
    bsu_hist_tb_stats_line stats;
    string line;
    string words[$];
    longint value;
    int epoch;
    bit ok;
    epoch  = 0;
    reader = new($sformatf("%s/stats%0d.txt", dir, head));
    if (!reader.found()) begin
      report_error({"scene file missing: ", reader.path});
      return;
    end
    while (reader.next(
        line
    )) begin
      if (sync_line(reader, line, epoch)) continue;
      split(line, words);
      stats = new;
      ok    = words.size() == 2 + HIST_STAT_REGS;
      for (int i = 0; ok && i < words.size(); i++) begin
        value = decimal(words[i]);
        ok    = value >= 0;
        if (i == 0) stats.aborted = value != 0;
        else if (i == 1) stats.cause = int'(value);
        else stats.counts[i-2] = int'(value);
      end
      if (!ok) begin
        report_error({reader.where(), ": cannot parse '", line, "'"});
        continue;
      end
      epochs[epoch].stats[head].line.push_back(stats);
    end
    reader.close();
  endfunction

  local function void load_errors(int head);
    bsu_tb_reader reader;
    bsu_hist_tb_error_line errors;
    string line;
    string words[$];
    longint value;
    int epoch;
    bit ok;
    epoch  = 0;
    reader = new($sformatf("%s/errors%0d.txt", dir, head));
    if (!reader.found()) begin
      report_error({"scene file missing: ", reader.path});
      return;
    end
    while (reader.next(
        line
    )) begin
      if (sync_line(reader, line, epoch)) continue;
      split(line, words);
      errors = epochs[epoch].errors[head];
      ok     = words.size() == HIST_ERROR_REGS && !errors.given;
      for (int i = 0; ok && i < words.size(); i++) begin
        value            = decimal(words[i]);
        ok               = value >= 0;
        errors.counts[i] = int'(value);
      end
      if (!ok) begin
        report_error({reader.where(), ": cannot parse '", line, "'"});
        continue;
      end
      errors.given = 1;
    end
    reader.close();

    // A file without SYNC lines gives the values after the last epoch
    if (epoch == 0 && resets != 0) begin
      epochs[resets].errors[head] = epochs[0].errors[head];
      epochs[0].errors[head]      = new;
    end
  endfunction
endclass
