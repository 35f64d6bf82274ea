// Record checker against the model's lists

// Expected records of one head, grouped into pixels and frames
class bsu_tb_head_expect;
  int                head;
  bsu_tb_record_list list;
  int                pixel_start   [$];
  int                next_pixel;
  longint            arrived;

  // Frames, from the statistics lines
  bit                frames_known;
  int                frame_end     [$];
  int                frame_arrived [$];
  bit                frame_closed  [$];
  bit                frame_read    [$];
  int                frame_admitted[$];
  int                frame_dropped [$];
  int                frame_cursor;

  function new(int head);
    this.head = head;
    list      = new;
    pixel_start.push_back(0);
  endfunction

  function int pixels();
    return pixel_start.size() - 1;
  endfunction

  function int records();
    return list.rec.size();
  endfunction

  function void load(bsu_tb_record_list list, bsu_tb_stats_list stats, bit complete);
    int total;
    this.list = list;
    pixel_start.delete();
    pixel_start.push_back(0);
    foreach (list.rec[i]) if (list.rec[i][63]) pixel_start.push_back(i + 1);
    if (pixel_start[pixels()] != records())
      report_error($sformatf("scene: expect%0d.txt ends inside a pixel", head));

    // Frame boundaries in the record list
    total = 0;
    foreach (stats.line[f]) begin
      if (stats.line[f].records() < 0)
        report_error($sformatf(
                     "scene: stats%0d.txt frame %0d counts fewer echoes than drops", head, f));
      total += stats.line[f].records();
      frame_end.push_back(total);
      frame_arrived.push_back(0);
      frame_closed.push_back(0);
      frame_read.push_back(0);
      frame_admitted.push_back(0);
      frame_dropped.push_back(0);
    end
    frames_known = complete ? total == records() : total <= records();
    if (complete && !frames_known)
      report_error($sformatf(
                   "scene: stats%0d.txt accounts for %0d records, expect%0d.txt holds %0d",
                   head,
                   total,
                   head,
                   records()
                   ));
  endfunction

  // Closes every frame that ends at or before record index
  function void close_frames(int index);
    while (frames_known && frame_cursor < frame_end.size() && frame_end[frame_cursor] <= index) begin
      frame_closed[frame_cursor] = 1;
      check_frame(frame_cursor);
      frame_cursor++;
    end
  endfunction

  // Consumes pixel q, of which count records arrived
  function void consume(int q, int count);
    close_frames(pixel_start[q]);
    if (frames_known && frame_cursor < frame_end.size()) frame_arrived[frame_cursor] += count;
    arrived += longint'(count);
    next_pixel = q + 1;
    close_frames(pixel_start[next_pixel]);
  endfunction

  function void frame_stats(int frame, int admitted, int drop_ghost, int drop_pixel);
    if (!frames_known || frame >= frame_end.size()) return;
    frame_read[frame]     = 1;
    frame_admitted[frame] = admitted;
    frame_dropped[frame]  = drop_ghost + drop_pixel;
    check_frame(frame);
  endfunction

  local function void check_frame(int frame);
    int expected;
    if (!frame_closed[frame] || !frame_read[frame]) return;
    expected = frame_end[frame] - (frame != 0 ? frame_end[frame-1] : 0);
    if (frame_admitted[frame] != frame_arrived[frame])
      report_error($sformatf(
                   "head %0d frame %0d: ST_ADMITTED %0d, records arrived %0d",
                   head,
                   frame,
                   frame_admitted[frame],
                   frame_arrived[frame]
                   ));
    if (frame_dropped[frame] != expected - frame_arrived[frame])
      report_error($sformatf(
                   "head %0d frame %0d: ST_DROP_GHOST + ST_DROP_PIXEL = %0d, records missing %0d",
                   head,
                   frame,
                   frame_dropped[frame],
                   expected - frame_arrived[frame]
                   ));
  endfunction
endclass

class bsu_tb_scoreboard;
  int                       num_heads;
  bit                       drops;
  bsu_tb_latency            latency;
  bsu_tb_head_expect        heads        [MAX_HEADS];

  // Pixel on the bus
  bit                       open;
  int                       open_head;
  logic              [63:0] packet       [        $];

  // Stream protocol
  bit                       holding;
  logic              [63:0] held_data;
  logic                     held_last;
  int                       idle_cycles;
  longint                   records_seen;

  function new(int num_heads, bit drops, bsu_tb_latency latency);
    this.num_heads = num_heads;
    this.drops     = drops;
    this.latency   = latency;
    for (int h = 0; h < MAX_HEADS; h++) heads[h] = new(h);
  endfunction

  function void start(bsu_tb_epoch epoch, bit complete);
    for (int h = 0; h < num_heads; h++) begin
      heads[h] = new(h);
      heads[h].load(epoch.records[h], epoch.stats[h], complete);
      heads[h].close_frames(0);
    end
    open        = 0;
    holding     = 0;
    idle_cycles = 0;
    packet.delete();
  endfunction

  // Reset cut the epoch short: what arrived must be a prefix of each list
  function void cut(longint cycle);
    if (open && drops && find_pixel(open_head, 1) < 0)
      report_error($sformatf(
                   "head %0d cycle %0d: partial pixel before reset matches no expected pixel (seen %016h: %s)",
                   open_head,
                   cycle,
                   packet[0],
                   describe(
                       packet[0]
                   )
                   ));
    open    = 0;
    holding = 0;
    packet.delete();
  endfunction

  function void monitor(longint cycle, logic tvalid, logic tready, logic [63:0] tdata, logic tlast);
    if ($isunknown(tvalid)) report_error($sformatf("cycle %0d: m_axis_tvalid_o unknown", cycle));
    if (holding && (tvalid !== 1'b1 || tdata !== held_data || tlast !== held_last))
      report_error($sformatf(
                   "cycle %0d: m_axis record %016h changed or withdrawn before it was accepted",
                   cycle,
                   held_data
                   ));
    holding   = tvalid === 1'b1 && tready !== 1'b1;
    held_data = tdata;
    held_last = tlast;
    if (tvalid === 1'b1) idle_cycles = 0;
    else idle_cycles++;
    if (tvalid === 1'b1 && tready === 1'b1) take(cycle, tdata, tlast);
  endfunction

  local function void take(longint cycle, logic [63:0] tdata, logic tlast);
    record_t rec;
    int head;
    records_seen++;
    if ($isunknown({tdata, tlast})) begin
      report_error($sformatf("cycle %0d: record with unknown bits %h last %b", cycle, tdata, tlast
                   ));
      return;
    end
    rec = record_t'(tdata);
    if (records_file != 0) $fwrite(records_file, "%016h\n", tdata);
    head = int'(rec.head);
    if (trace) $display("[%0d] record head %0d %016h %s", cycle, head, tdata, describe(tdata));
    if (tlast !== rec.last)
      report_error($sformatf(
                   "cycle %0d: m_axis_tlast_o %b but record bit 63 is %b (%016h)",
                   cycle,
                   tlast,
                   rec.last,
                   tdata
                   ));
    if (head >= num_heads) begin
      report_error(
          $sformatf(
          "cycle %0d: record of head %0d in a %0d-head build: %016h", cycle, head, num_heads, tdata
          ));
      return;
    end
    if (open && head != open_head) begin
      report_error($sformatf(
                   "cycle %0d: record of head %0d inside a pixel of head %0d (%s, pixel began %016h)",
                   cycle,
                   head,
                   open_head,
                   describe(
                       tdata
                   ),
                   packet[0]
                   ));
      open = 0;
    end
    if (!open) begin
      open      = 1;
      open_head = head;
      packet.delete();
    end
    packet.push_back(tdata);
    if (!drops) check_in_order(cycle, head, tdata);
    if (rec.last) begin
      open = 0;
      close_pixel(cycle, head);
    end
  endfunction

  // Without drops every record is compared as it arrives
  local function void check_in_order(longint cycle, int head, logic [63:0] tdata);
    bsu_tb_head_expect expect_head;
    int index;
    expect_head = heads[head];
    if (expect_head.next_pixel >= expect_head.pixels()) begin
      report_error($sformatf(
                   "head %0d cycle %0d: record after the last expected one, seen %016h (%s)",
                   head,
                   cycle,
                   tdata,
                   describe(
                       tdata
                   )
                   ));
      return;
    end
    index = expect_head.pixel_start[expect_head.next_pixel] + packet.size() - 1;
    if (index >= expect_head.pixel_start[expect_head.next_pixel+1]) begin
      report_error($sformatf(
                   "head %0d cycle %0d: pixel longer than expected, seen %016h (%s)",
                   head,
                   cycle,
                   tdata,
                   describe(
                       tdata
                   )
                   ));
      return;
    end
    if (tdata !== expect_head.list.rec[index])
      report_error($sformatf(
                   "head %0d cycle %0d record %0d: expected %016h (%s), seen %016h (%s)",
                   head,
                   cycle,
                   index,
                   expect_head.list.rec[index],
                   describe(
                       expect_head.list.rec[index]
                   ),
                   tdata,
                   describe(
                       tdata
                   )
                   ));
  endfunction

  // Compares the packet with pixel q, whole or without its ghost records
  local function bit pixel_fits(int head, int q, bit strip_ghosts, bit prefix);
    bsu_tb_head_expect expect_head;
    logic [63:0] rec;
    int count;
    expect_head = heads[head];
    count       = 0;
    for (int i = expect_head.pixel_start[q]; i < expect_head.pixel_start[q+1]; i++) begin
      rec = expect_head.list.rec[i];
      if (strip_ghosts && rec[30]) continue;
      if (count == packet.size()) return prefix;
      if (((packet[count] ^ rec) & 64'h7fff_ffff_ffff_ffff) != 0) return 0;
      count++;
    end
    return count == packet.size();
  endfunction

  local function bit has_ghosts(int head, int q);
    for (int i = heads[head].pixel_start[q]; i < heads[head].pixel_start[q+1]; i++)
    if (heads[head].list.rec[i][30]) return 1;
    return 0;
  endfunction

  // First pixel from the head's next one that the packet can be
  local function int find_pixel(int head, bit prefix);
    for (int q = heads[head].next_pixel; q < heads[head].pixels(); q++) begin
      if (pixel_fits(head, q, 0, prefix)) return q;
      if (has_ghosts(head, q) && pixel_fits(head, q, 1, prefix)) return q;
    end
    return -1;
  endfunction

  local function void close_pixel(longint cycle, int head);
    bsu_tb_head_expect expect_head;
    record_t first;
    int q;
    expect_head = heads[head];
    first       = record_t'(packet[0]);
    if (!drops) begin
      if (expect_head.next_pixel < expect_head.pixels()) begin
        q = expect_head.next_pixel;
        if (packet.size() < expect_head.pixel_start[q+1] - expect_head.pixel_start[q])
          report_error($sformatf(
                       "head %0d cycle %0d: pixel ended after %0d of its %0d records (%s)",
                       head,
                       cycle,
                       packet.size(),
                       expect_head.pixel_start[q+1] - expect_head.pixel_start[q],
                       describe(
                           packet[packet.size()-1]
                       )
                       ));
        expect_head.consume(q, packet.size());
      end
    end else begin
      q = find_pixel(head, 0);
      if (q < 0) begin
        report_error($sformatf(
                     "head %0d cycle %0d: pixel matches no expected pixel from pixel %0d on: seen %016h (%s), next expected %016h",
                     head,
                     cycle,
                     expect_head.next_pixel,
                     packet[0],
                     describe(
                         packet[0]
                     ),
                     expect_head.next_pixel < expect_head.pixels() ?
                expect_head.list.rec[expect_head.pixel_start[expect_head.next_pixel]] : 64'h0
                     ));
        return;
      end
      expect_head.consume(q, packet.size());
    end
    latency.pixel_out(head, int'(first.row), int'(first.col), cycle);
  endfunction

  function void frame_stats(int head, int frame, int admitted, int drop_ghost, int drop_pixel);
    heads[head].frame_stats(frame, admitted, drop_ghost, drop_pixel);
  endfunction

  // Every expected record arrived, or the head may drop
  function bit settled();
    if (open) return 0;
    if (drops) return 1;
    for (int h = 0; h < num_heads; h++) if (heads[h].next_pixel < heads[h].pixels()) return 0;
    return 1;
  endfunction

  // Final checks, giving the records missing per head
  function void finish(output longint missing[MAX_HEADS]);
    bsu_tb_head_expect expect_head;
    if (open)
      report_error($sformatf(
                   "head %0d: pixel without its last record at the end (%0d records, first %016h)",
                   open_head,
                   packet.size(),
                   packet[0]
                   ));
    for (int h = 0; h < num_heads; h++) begin
      expect_head = heads[h];
      missing[h]  = longint'(expect_head.records()) - expect_head.arrived;
      if (!drops && expect_head.next_pixel < expect_head.pixels())
        report_error($sformatf(
                     "head %0d: %0d of %0d records arrived, first missing %016h (%s)",
                     h,
                     expect_head.arrived,
                     expect_head.records(),
                     expect_head.list.rec[expect_head.pixel_start[expect_head.next_pixel]],
                     describe(
                         expect_head.list.rec[expect_head.pixel_start[expect_head.next_pixel]]
                     )
                     ));
      expect_head.close_frames(expect_head.records());
    end
  endfunction

  function string progress(int head);
    return $sformatf(
        "head %0d records %0d of %0d arrived, next expected pixel %0d of %0d",
        head,
        heads[head].arrived,
        heads[head].records(),
        heads[head].next_pixel,
        heads[head].pixels()
    );
  endfunction
endclass
