// Pixel latency against the head's line times

class bsu_tb_latency_head;
  int     head;

  // Input side
  longint line_time       [$];
  int     line_frame      [$];
  int     frame;
  int     row;
  int     col;
  bit     line_ended;
  longint pixel_time[int];
  int     pixel_line[int];
  bit     pixel_used[int];

  // Results
  int     samples;
  int     unmatched;
  int     late;
  bit     have_worst;
  longint worst_excess;
  longint worst_latency;
  longint worst_lines;
  int     worst_row;
  int     worst_col;

  function new(int head);
    this.head = head;
    clear();
  endfunction

  function void clear();
    line_time.delete();
    line_frame.delete();
    pixel_time.delete();
    pixel_line.delete();
    pixel_used.delete();
    frame      = 0;
    row        = 0;
    col        = 0;
    line_ended = 0;
  endfunction

  local function void start_line(longint cycle);
    line_time.push_back(cycle);
    line_frame.push_back(frame);
  endfunction

  function void beat(longint cycle, logic [2:0] user);
    int key;
    if (user[2]) begin
      frame++;
      row        = 0;
      col        = 0;
      line_ended = 0;
      start_line(cycle);
    end else if (line_ended || line_time.size() == 0) begin
      if (line_ended) row++;
      col        = 0;
      line_ended = 0;
      start_line(cycle);
    end
    if (!user[0]) return;

    if (row < MAX_ROWS && col < MAX_COLS_LIMIT) begin
      key             = row * MAX_COLS_LIMIT + col;
      pixel_time[key] = cycle;
      pixel_line[key] = line_time.size() - 1;
      pixel_used[key] = 0;
    end
    if (user[1]) line_ended = 1;
    else col++;
  endfunction

  // Two line times from the pixel's own line start. Lines the frame has not
  // started yet are taken at its last measured line time.
  local function longint two_lines(int line);
    int last;
    longint interval;
    last = line;
    while (last < line + 2 && last + 1 < line_time.size() && line_frame[last+1] == line_frame[line])
    last++;
    interval = 0;
    if (last > 0 && line_frame[last-1] == line_frame[line])
      interval = line_time[last] - line_time[last-1];
    return line_time[last] - line_time[line] + (longint'(line) + 2 - longint'(last)) * interval;
  endfunction

  // Returns 1 when the pixel misses the target
  function bit pixel_out(int out_row, int out_col, longint cycle, ref string message);
    int key;
    longint latency;
    longint lines;
    longint excess;
    key = out_row * MAX_COLS_LIMIT + out_col;
    if (!pixel_time.exists(key)) begin
      unmatched++;
      return 0;
    end
    if (pixel_used[key]) begin
      late++;
      message = $sformatf(
          "head %0d cycle %0d: pixel row %0d col %0d left after the next frame's pixel arrived",
          head,
          cycle,
          out_row,
          out_col
      );
      return 1;
    end
    pixel_used[key] = 1;
    latency         = cycle - pixel_time[key];
    lines           = two_lines(pixel_line[key]);
    excess          = latency - lines;
    samples++;
    if (!have_worst || excess > worst_excess) begin
      have_worst    = 1;
      worst_excess  = excess;
      worst_latency = latency;
      worst_lines   = lines;
      worst_row     = out_row;
      worst_col     = out_col;
    end
    if (excess <= longint'(LATENCY_ALLOWANCE)) return 0;
    message = $sformatf(
        "head %0d cycle %0d: pixel row %0d col %0d latency %0d cycles, two line times %0d, excess %0d > %0d",
        head,
        cycle,
        out_row,
        out_col,
        latency,
        lines,
        excess,
        LATENCY_ALLOWANCE
    );
    return 1;
  endfunction

  function string summary();
    if (!have_worst) return $sformatf("head %0d latency: no pixel measured", head);
    return $sformatf(
        "head %0d latency: %0d pixels, worst latency - 2 x line time = %0d (latency %0d, two lines %0d, row %0d col %0d)%s",
        head,
        samples,
        worst_excess,
        worst_latency,
        worst_lines,
        worst_row,
        worst_col,
        unmatched != 0 ? $sformatf(
            ", %0d output pixels without input", unmatched
        ) : ""
    );
  endfunction
endclass

class bsu_tb_latency;
  bsu_tb_latency_head heads    [MAX_HEADS];
  bit                 check;
  int                 failures;

  function new(bit check);
    this.check = check;
    for (int h = 0; h < MAX_HEADS; h++) heads[h] = new(h);
  endfunction

  function void clear();
    for (int h = 0; h < MAX_HEADS; h++) heads[h].clear();
  endfunction

  function void beat(int head, longint cycle, logic [2:0] user);
    heads[head].beat(cycle, user);
  endfunction

  function void pixel_out(int head, int row, int col, longint cycle);
    string message;
    if (heads[head].pixel_out(row, col, cycle, message) && check) begin
      failures++;
      report_error(message);
    end
  endfunction
endclass
