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
  logic                err;
  string               origin;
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

class bsu_tb_scene;
  string       dir;
  int          num_heads;
  int          max_cols;
  int          echoes;
  int          radius;

  // control.txt
  longint      watchdog;
  bit          drops;
  bit          latency;
  bit          has_reset;
  longint      reset_cycle;
  int          reset_length;

  // sink.txt
  sink_kind_e  sink_kind;
  int          sink_percent;
  int unsigned sink_seed;
  longint      stall_from;
  longint      stall_to;

  bsu_tb_epoch epochs       [2];
  bit          has_sync;

  function new(string dir);
    this.dir  = dir;
    epochs[0] = new;
    epochs[1] = new;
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
    if (has_sync && !has_reset) report_error("scene has SYNC lines but control.txt has no reset");
    if (watchdog == 0)
      watchdog = 4 * (epochs[0].span(
          num_heads
      ) + epochs[1].span(
          num_heads
      )) + 4 * reset_cycle + 200_000;
    return error_count == 0;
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
      else if (words[0] == "reset" && words.size() == 3 && !has_reset) begin
        has_reset    = 1;
        reset_cycle  = decimal(words[1]);
        reset_length = int'(decimal(words[2]));
        if (reset_length < 1) reset_length = 1;
      end else report_error({reader.where(), ": unsupported control line '", line, "'"});
    end
    reader.close();
  endfunction

  local function void load_sink();
    bsu_tb_reader reader;
    string line;
    string words[$];
    reader = new({dir, "/sink.txt"});
    if (!reader.found()) begin
      report_error({"scene file missing: ", reader.path});
      return;
    end
    if (!reader.next(line)) begin
      report_error({reader.where(), ": empty sink pattern"});
      return;
    end
    split(line, words);
    if (words[0] == "always" && words.size() == 1) sink_kind = SINK_ALWAYS;
    else if (words[0] == "random" && words.size() == 3) begin
      sink_kind    = SINK_RANDOM;
      sink_percent = int'(decimal(words[1]));
      sink_seed    = 32'(decimal(words[2]));
    end else if (words[0] == "stall" && words.size() == 3) begin
      sink_kind  = SINK_STALL;
      stall_from = decimal(words[1]);
      stall_to   = decimal(words[2]);
    end else report_error({reader.where(), ": unsupported sink pattern '", line, "'"});
    reader.close();
  endfunction

  // Returns 1 and moves to the next epoch on a SYNC line
  local function bit sync_line(bsu_tb_reader reader, string line, ref int epoch);
    if (line != "SYNC") return 0;
    if (epoch == 1) report_error({reader.where(), ": second SYNC"});
    epoch    = 1;
    has_sync = 1;
    return 1;
  endfunction

  local function void load_apb();
    bsu_tb_reader reader;
    bsu_tb_apb_item item;
    string line;
    string kind;
    logic [63:0] cycle;
    logic [31:0] addr;
    int epoch;
    int count;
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
      item        = new;
      item.origin = reader.where();
      item.mask   = '1;
      item.data   = '0;
      kind        = "";
      count       = $sscanf(line, "%s", kind);
      if (kind == "W") begin
        item.kind = ACCESS_WRITE;
        count     = $sscanf(line, "%s %h %h %h %h", kind, cycle, addr, item.data, item.err);
        count     = count == 5 ? 1 : 0;
      end else if (kind == "R") begin
        item.kind = ACCESS_READ;
        count =
            $sscanf(line, "%s %h %h %h %h %h", kind, cycle, addr, item.data, item.mask, item.err);
        count = count == 6 ? 1 : 0;
      end else if (kind == "IRQ") begin
        item.kind = ACCESS_IRQ;
        count     = $sscanf(line, "%s %h", kind, cycle);
        count     = count == 2 ? 1 : 0;
      end else count = 0;
      if (count == 0) begin
        report_error({reader.where(), ": cannot parse '", line, "'"});
        continue;
      end
      item.cycle = longint'(cycle);
      item.addr  = addr[11:0];
      epochs[epoch].apb.push_back(item);
    end
    reader.close();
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
