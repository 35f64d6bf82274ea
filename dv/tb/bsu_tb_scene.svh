// Scene folder contents

function automatic bit is_blank(byte character);
  return character == 8'h20 || character == 8'h09 || character == 8'h0a || character == 8'h0d;
endfunction

function automatic string strip(string text);
  int first;
  int last;
  first = 0;
  last  = text.len() - 1;
  while (first <= last && is_blank(text[first])) first++;
  while (last >= first && is_blank(text[last])) last--;
  if (first > last) return "";
  return text.substr(first, last);
endfunction

// Splits a line into words. Lines with optional fields are split first because
// the simulators return different $sscanf counts for a short line.
function automatic void split(string text, ref string words[$]);
  int first;
  words.delete();
  first = -1;
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || is_blank(text[i])) begin
      if (first >= 0) words.push_back(text.substr(first, i - 1));
      first = -1;
    end else if (first < 0) first = i;
  end
endfunction

// Unsigned hexadecimal word of at most width bits
function automatic bit hex(string word, int width, output logic [63:0] value);
  byte character;
  logic [3:0] digit;
  value = 0;
  if (word.len() == 0 || word.len() > (width + 3) / 4) return 0;
  for (int i = 0; i < word.len(); i++) begin
    character = word[i];
    if (character >= "0" && character <= "9") digit = 4'(int'(character) - "0");
    else if (character >= "a" && character <= "f") digit = 4'(int'(character) - "a" + 10);
    else if (character >= "A" && character <= "F") digit = 4'(int'(character) - "A" + 10);
    else return 0;
    value = {value[59:0], digit};
  end
  return 1;
endfunction

function automatic longint signed_decimal(string word);
  if (word.len() > 1 && word[0] == "-") return -decimal(word.substr(1, word.len() - 1));
  return decimal(word);
endfunction

function automatic longint decimal(string word);
  longint value;
  value = -1;
  if ($sscanf(word, "%d", value) != 1) value = -1;
  return value;
endfunction

class bsu_tb_reader;
  string path;
  int    fd;
  int    line_number;

  function new(string path);
    this.path   = path;
    fd          = $fopen(path, "r");
    line_number = 0;
  endfunction

  function bit found();
    return fd != 0;
  endfunction

  // Next line that is neither blank nor a comment
  function bit next(output string line);
    string raw;
    line = "";
    while (fd != 0 && !$feof(
        fd
    )) begin
      raw = "";
      if ($fgets(raw, fd) == 0) break;
      line_number++;
      line = strip(raw);
      if (line.len() != 0 && line[0] != 8'h23) return 1;
    end
    return 0;
  endfunction

  function string where();
    return $sformatf("%s:%0d", path, line_number);
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass

class bsu_tb_apb_item;
  access_kind_e        kind;
  longint              cycle;
  logic         [11:0] addr;
  logic         [31:0] data;
  logic         [31:0] mask;
  logic         [ 3:0] strb;
  logic                err;
  string               origin;

  // Access placed on a beat: its access phase is the cycle in which beat
  // anchor_beat of head anchor_head is accepted, and it starts exactly then.
  bit                  anchored;
  int                  anchor_head;
  longint              anchor_beat;
endclass

class bsu_tb_beat_list;
  int unsigned gap[$];
  logic [31:0] data[$];
  logic [2:0] user[$];
endclass

class bsu_tb_record_list;
  logic [63:0] rec[$];
endclass

class bsu_tb_stats_line;
  bit aborted;
  int cause;
  int echoes_in;
  int sat_pixels;
  int ghosts_flagged;
  int ghosts_removed;
  int drop_abort;

  // Records the frame sends when nothing is dropped at admission
  function int records();
    return echoes_in - drop_abort - ghosts_removed;
  endfunction
endclass

class bsu_tb_stats_list;
  bsu_tb_stats_line line[$];
endclass

// Lines of one side of the SYNC marker
class bsu_tb_epoch;
  bsu_tb_apb_item    apb[$];
  bsu_tb_beat_list   beats[MAX_HEADS];
  bsu_tb_record_list records[MAX_HEADS];
  bsu_tb_stats_list  stats[MAX_HEADS];

  function new();
    for (int h = 0; h < MAX_HEADS; h++) begin
      beats[h]   = new;
      records[h] = new;
      stats[h]   = new;
    end
  endfunction

  function bit streaming(int head);
    return beats[head].gap.size() != 0 || stats[head].line.size() != 0;
  endfunction

  // Cycles the stimulus of this epoch spans at least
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

class bsu_tb_sink_pattern;
  sink_kind_e  kind;
  int          percent;
  int unsigned seed;
  longint      stall_from;
  longint      stall_to;
endclass

class bsu_tb_scene;
  string              dir;
  int                 num_heads;
  int                 max_cols;
  int                 echoes;
  int                 radius;

  // control.txt; reset k is asserted in epoch k
  longint             watchdog;
  bit                 drops;
  bit                 latency;
  int                 poll_period;
  int                 resets;
  longint             reset_cycle     [MAX_EPOCHS];
  int                 reset_length    [MAX_EPOCHS];

  // sink.txt, one pattern per epoch or one for all
  bsu_tb_sink_pattern sinks           [         $];

  bsu_tb_epoch        epochs          [MAX_EPOCHS];
  int                 last_sync_epoch;

  function new(string dir);
    this.dir    = dir;
    poll_period = POLL_PERIOD;
    foreach (epochs[e]) epochs[e] = new;
  endfunction

  function int epoch_count();
    return resets + 1;
  endfunction

  function bsu_tb_sink_pattern sink(int epoch);
    return sinks[epoch<sinks.size()?epoch : sinks.size()-1];
  endfunction

  function bit load(int num_heads, int max_cols, int echoes, int radius);
    this.num_heads = num_heads;
    this.max_cols  = max_cols;
    this.echoes    = echoes;
    this.radius    = radius;
    if (!load_build()) return 0;
    load_control();
    load_sink();
    load_apb();
    for (int h = 0; h < num_heads; h++) begin
      load_beats(h);
      load_records(h);
      load_stats(h);
    end
    if (last_sync_epoch > resets)
      report_error($sformatf(
                   "scene files have %0d SYNC lines but control.txt has %0d reset lines",
                   last_sync_epoch,
                   resets
                   ));
    if (sinks.size() > 1 && sinks.size() != epoch_count())
      report_error($sformatf("sink.txt has %0d patterns for %0d epochs", sinks.size(), epoch_count()
                   ));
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

  // Beat-anchored accesses start in the cycle before the beat, which is
  // known in advance because the block never holds a beat back.
  local function void place_anchors(int epoch);
    bsu_tb_beat_list beats;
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
      if (item.anchor_beat >= beats.gap.size()) begin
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
    int fields[4];
    reader = new({dir, "/build.txt"});
    if (!reader.found()) begin
      report_error({"scene file missing: ", reader.path});
      return 0;
    end
    if (!reader.next(
            line
        ) || $sscanf(
            line, "%d %d %d %d", fields[0], fields[1], fields[2], fields[3]
        ) != 4) begin
      report_error({reader.where(), ": cannot parse the build line"});
      return 0;
    end
    reader.close();
    if (fields[0] != num_heads || fields[1] != max_cols || fields[2] != echoes ||
        fields[3] != radius) begin
      report_error($sformatf(
                   "scene is for build %0d %0d %0d %0d, testbench is built for %0d %0d %0d %0d",
                   fields[0],
                   fields[1],
                   fields[2],
                   fields[3],
                   num_heads,
                   max_cols,
                   echoes,
                   radius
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
      else if (words[0] == "drops" && words.size() == 2) drops = decimal(words[1]) != 0;
      else if (words[0] == "latency" && words.size() == 2) latency = decimal(words[1]) != 0;
      else if (words[0] == "poll" && words.size() == 2 && decimal(words[1]) > 0)
        poll_period = int'(decimal(words[1]));
      else if (words[0] == "reset" && words.size() == 3 && resets < MAX_EPOCHS - 1) begin
        reset_cycle[resets]  = decimal(words[1]);
        reset_length[resets] = int'(decimal(words[2]));
        if (reset_length[resets] < 1) reset_length[resets] = 1;
        resets++;
      end else report_error({reader.where(), ": unsupported control line '", line, "'"});
    end
    reader.close();
  endfunction

  local function void load_sink();
    bsu_tb_reader reader;
    bsu_tb_sink_pattern pattern;
    string line;
    string words[$];
    reader = new({dir, "/sink.txt"});
    if (!reader.found()) begin
      report_error({"scene file missing: ", reader.path});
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
      sinks.push_back(pattern);
    end
    if (sinks.size() == 0) begin
      report_error({reader.where(), ": empty sink pattern"});
      pattern = new;
      sinks.push_back(pattern);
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
          item.kind = ACCESS_IRQ;
          ok        = words.size() == 2 && hex(words[1], 64, item.cycle);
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
    field = 1;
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
    int gap;
    logic [31:0] data;
    logic [2:0] user;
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
      if ($sscanf(line, "%d %h %h", gap, data, user) != 3 || gap < 0) begin
        report_error({reader.where(), ": cannot parse '", line, "'"});
        continue;
      end
      epochs[epoch].beats[head].gap.push_back(gap);
      epochs[epoch].beats[head].data.push_back(data);
      epochs[epoch].beats[head].user.push_back(user);
    end
    reader.close();
  endfunction

  local function void load_records(int head);
    bsu_tb_reader reader;
    string line;
    logic [63:0] word;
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
      if ($sscanf(line, "%h", word) != 1) begin
        report_error({reader.where(), ": cannot parse '", line, "'"});
        continue;
      end
      epochs[epoch].records[head].rec.push_back(word);
    end
    reader.close();
  endfunction

  local function void load_stats(int head);
    bsu_tb_reader reader;
    bsu_tb_stats_line stats;
    string line;
    int aborted;
    int epoch;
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
      stats = new;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %d",
              aborted,
              stats.cause,
              stats.echoes_in,
              stats.sat_pixels,
              stats.ghosts_flagged,
              stats.ghosts_removed,
              stats.drop_abort
          ) != 7) begin
        report_error({reader.where(), ": cannot parse '", line, "'"});
        continue;
      end
      stats.aborted = aborted != 0;
      epochs[epoch].stats[head].line.push_back(stats);
    end
    reader.close();
  endfunction
endclass
