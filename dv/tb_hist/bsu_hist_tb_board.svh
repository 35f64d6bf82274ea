// Echo beats against the model's lists, and the group-end latency

function automatic string describe_beat(logic [31:0] data, logic [2:0] user);
  out_beat_t beat;
  out_user_t markers;
  beat    = out_beat_t'(data);
  markers = out_user_t'(user);
  return $sformatf(
      "%08h %1h (valid %0d range %0d amp %0d width %0d pileup %0d, pixel end %0d line end %0d frame start %0d)",
      data,
      user,
      beat.valid,
      beat.range,
      beat.amp,
      beat.width,
      beat.pileup,
      markers.pixel_end,
      markers.line_end,
      markers.frame_start
  );
endfunction

class bsu_hist_tb_head_board;
  int                            head;
  int                            group;
  string                         scene;
  int                            epoch;
  bsu_hist_tb_expect_list        list;
  int                            next;
  int                            pixels;

  // Stream protocol
  bit                            holding;
  logic                   [31:0] held_data;
  logic                   [ 2:0] held_user;
  bit                            unknown_reported;

  // Group ends accepted since the epoch's first frame start
  bit                            latency;
  longint                        limit;
  bit                            framed;
  longint                        group_end        [$];
  int                            measured;
  longint                        worst;

  function new(int head, int group, string scene);
    this.head  = head;
    this.group = group;
    this.scene = scene;
    list       = new;
  endfunction

  function void start(int epoch, bsu_hist_tb_expect_list list, bit latency, longint limit);
    this.epoch   = epoch;
    this.list    = list;
    this.latency = latency;
    this.limit   = limit;
    next         = 0;
    pixels       = 0;
    holding      = 0;
    framed       = 0;
    measured     = 0;
    worst        = 0;
    group_end.delete();
  endfunction

  function string where(longint cycle);
    return $sformatf(
        "scene %s head %0d beat %0d cycle %0d%s",
        scene,
        head,
        next,
        cycle,
        epoch != 0 ? $sformatf(
            " of epoch %0d", epoch
        ) : ""
    );
  endfunction

  function void input_beat(longint cycle, logic [3:0] markers);
    in_user_t user;
    user = in_user_t'(markers);
    if (user.frame_start) framed = 1;
    else if (framed && user.group_end) group_end.push_back(cycle);
  endfunction

  function void monitor(longint cycle, logic tvalid, logic tready, logic [31:0] tdata,
                        logic [2:0] tuser);
    if ($isunknown(tvalid) && !unknown_reported) begin
      unknown_reported = 1;
      report_error($sformatf("%s: m_axis_tvalid_o[%0d] unknown", where(cycle), head));
    end
    if (holding && (tvalid !== 1'b1 || tdata !== held_data || tuser !== held_user))
      report_error($sformatf(
                   "%s: beat %s changed or withdrawn before it was accepted",
                   where(
                       cycle
                   ),
                   describe_beat(
                       held_data, held_user
                   )
                   ));
    holding   = tvalid === 1'b1 && tready !== 1'b1;
    held_data = tdata;
    held_user = tuser;
    if (tvalid === 1'b1 && tready === 1'b1) take(cycle, tdata, tuser);
  endfunction

  local function void take(longint cycle, logic [31:0] tdata, logic [2:0] tuser);
    if (trace)
      $display("[%0d] head %0d beat %0d %s", cycle, head, next, describe_beat(tdata, tuser));
    if ($isunknown({tdata, tuser})) begin
      report_error($sformatf("%s: beat with unknown bits %h %h", where(cycle), tdata, tuser));
    end else if (next >= list.size()) begin
      report_error($sformatf(
                   "%s: expected no more beats, seen %s", where(cycle), describe_beat(tdata, tuser)
                   ));
    end else if (tdata !== list.data[next] || tuser !== list.user[next]) begin
      report_error($sformatf(
                   "%s: expected %s, seen %s",
                   where(
                       cycle
                   ),
                   describe_beat(
                       list.data[next], list.user[next]
                   ),
                   describe_beat(
                       tdata, tuser
                   )
                   ));
    end
    if (tuser[0] === 1'b1) pixel_left(cycle);
    next++;
  endfunction

  // The pixel's group is found by count, because every sent group has
  // exactly GROUP pixels and groups leave in seal order.
  local function void pixel_left(longint cycle);
    int sent_group;
    longint delay;
    sent_group = pixels / group;
    pixels++;
    if (!latency) return;
    if (sent_group >= group_end.size()) begin
      report_error($sformatf(
                   "%s: pixel %0d of group %0d left before that group's end was accepted",
                   where(
                       cycle
                   ),
                   pixels - 1,
                   sent_group
                   ));
      return;
    end
    delay = cycle - group_end[sent_group];
    measured++;
    if (delay > worst) worst = delay;
    if (delay > limit)
      report_error($sformatf(
                   "%s: pixel %0d left %0d cycles after its group end (cycle %0d), limit %0d",
                   where(
                       cycle
                   ),
                   pixels - 1,
                   delay,
                   group_end[sent_group],
                   limit
                   ));
  endfunction

  function bit settled();
    return next >= list.size() && !holding;
  endfunction

  // Checks of the last epoch, whose lists must be complete
  function void finish(longint cycle);
    int expected_pixels;
    if (next < list.size())
      report_error($sformatf(
                   "scene %s head %0d: %0d of %0d expected beats arrived by cycle %0d, next expected %s",
                   scene,
                   head,
                   next,
                   list.size(),
                   cycle,
                   describe_beat(
                       list.data[next], list.user[next]
                   )
                   ));
    if (!latency) return;
    expected_pixels = 0;
    foreach (list.user[i]) if (list.user[i][0]) expected_pixels++;
    if (group_end.size() * group != expected_pixels)
      report_error($sformatf(
                   "scene %s head %0d: latency check needs one sent group per group end, but %0d group ends were accepted for %0d expected pixels",
                   scene,
                   head,
                   group_end.size(),
                   expected_pixels
                   ));
  endfunction

  function string progress();
    return $sformatf("head %0d beats %0d of %0d", head, next, list.size());
  endfunction

  function string summary();
    if (!latency) return $sformatf("head %0d: %0d beats, %0d pixels", head, next, pixels);
    return $sformatf(
        "head %0d: %0d beats, %0d pixels, worst latency %0d cycles over %0d pixels (limit %0d)",
        head,
        next,
        pixels,
        worst,
        measured,
        limit
    );
  endfunction
endclass

class bsu_hist_tb_board;
  int                    num_heads;
  bsu_hist_tb_head_board heads       [MAX_HEADS];
  int                    idle_cycles;

  function new(int num_heads, int group, string scene);
    this.num_heads = num_heads;
    for (int h = 0; h < MAX_HEADS; h++) heads[h] = new(h, group, scene);
  endfunction

  function void start(int epoch, bsu_hist_tb_epoch lists, bit latency, longint limit);
    for (int h = 0; h < num_heads; h++) heads[h].start(epoch, lists.expected[h], latency, limit);
    idle_cycles = 0;
  endfunction

  // Reset ends the epoch. Beats compare in order, so what arrived is already
  // known to be a prefix of each list.
  function void cut();
    for (int h = 0; h < num_heads; h++) heads[h].holding = 0;
  endfunction

  function void monitor(longint cycle, logic [MAX_HEADS-1:0] tvalid, logic [MAX_HEADS-1:0] tready,
                        logic [MAX_HEADS-1:0][31:0] tdata, logic [MAX_HEADS-1:0][2:0] tuser);
    bit busy;
    busy = 0;
    for (int h = 0; h < num_heads; h++) begin
      heads[h].monitor(cycle, tvalid[h], tready[h], tdata[h], tuser[h]);
      if (tvalid[h] !== 1'b0) busy = 1;
    end
    if (busy) idle_cycles = 0;
    else idle_cycles++;
  endfunction

  function bit settled();
    for (int h = 0; h < num_heads; h++) if (!heads[h].settled()) return 0;
    return 1;
  endfunction

  function void finish(longint cycle);
    for (int h = 0; h < num_heads; h++) heads[h].finish(cycle);
  endfunction
endclass
