// Pixel pacing against the PIXEL_GAP of each frame

// The testbench follows CTRL, ARM and OUTPUT from the bus itself, so it knows
// which PIXEL_GAP each accepted frame start commits. It maps output frames to
// accepted frame starts by count, which only holds in an epoch without errors
// or aborted frames, so the check runs in such a last epoch alone.
class bsu_hist_tb_pacing;
  int            num_heads;
  string         scene;
  bit            active;

  // Head registers as the block holds them
  bit            enable        [MAX_HEADS];
  bit            armed         [MAX_HEADS];
  int            shadow_gap    [MAX_HEADS];
  int            committed_gap [MAX_HEADS];
  longint        start_cycle   [MAX_HEADS] [$];
  int            frame_gap     [MAX_HEADS] [$];

  // Output side
  bit            ready_dropped [MAX_HEADS];
  bit            in_pixel      [MAX_HEADS];
  int            out_frames    [MAX_HEADS];
  bit            have_previous [MAX_HEADS];
  longint        previous_start[MAX_HEADS];
  int            checked       [MAX_HEADS];
  longint        closest       [MAX_HEADS];

  // Write in its access phase, judged when it completes
  bit            write_open;
  logic   [11:0] write_addr;
  logic   [31:0] write_data;

  function new(int num_heads, string scene);
    this.num_heads = num_heads;
    this.scene     = scene;
  endfunction

  function void start(bit active);
    this.active = active;
    write_open  = 0;
    for (int h = 0; h < MAX_HEADS; h++) begin
      enable[h]        = 0;
      armed[h]         = 0;
      shadow_gap[h]    = 0;
      committed_gap[h] = 0;
      ready_dropped[h] = 0;
      in_pixel[h]      = 0;
      out_frames[h]    = 0;
      have_previous[h] = 0;
      checked[h]       = 0;
      closest[h]       = -1;
      start_cycle[h].delete();
      frame_gap[h].delete();
    end
  endfunction

  // A write acts in its first access-phase cycle and completes in the next,
  // so a completion seen now changed the registers at the end of the last
  // cycle. That is early enough for a frame start taken in the last cycle.
  function void bus(logic psel, logic penable, logic pwrite, logic [11:0] paddr,
                    logic [31:0] pwdata, logic pready, logic pslverr);
    int head;
    if (psel !== 1'b1 || penable !== 1'b1 || pwrite !== 1'b1) begin
      write_open = 0;
      return;
    end
    if (pready !== 1'b1) begin
      write_open = 1;
      write_addr = paddr;
      write_data = pwdata;
      return;
    end
    if (!write_open || pslverr !== 1'b0) return;
    write_open = 0;
    head = int'(write_addr[11:8]) - 1;
    if (head < 0 || head >= num_heads) return;
    case (write_addr[7:2])
      6'h00:   enable[head] = write_data[0];
      6'h01:   if (write_data[0]) armed[head] = 1;
      6'h09:   shadow_gap[head] = int'(write_data[15:8]);
      default: ;
    endcase
  endfunction

  function void frame_start(int head, longint cycle);
    start_cycle[head].push_back(cycle);
  endfunction

  // Frame starts taken in the last cycle meet their check cycle now
  function void check_cycle(longint cycle);
    for (int h = 0; h < num_heads; h++) begin
      while (start_cycle[h].size() != 0 && start_cycle[h][0] < cycle) begin
        void'(start_cycle[h].pop_front());
        if (!enable[h]) continue;
        if (armed[h]) begin
          committed_gap[h] = shadow_gap[h];
          armed[h]         = 0;
        end
        frame_gap[h].push_back(committed_gap[h]);
      end
    end
  endfunction

  function void output_beat(int head, longint cycle, logic tvalid, logic tready, logic [2:0] tuser);
    out_user_t markers;
    if (!active) return;
    if (tready !== 1'b1) ready_dropped[head] = 1;
    if (tvalid !== 1'b1 || tready !== 1'b1) return;
    markers = out_user_t'(tuser);
    if (!in_pixel[head]) pixel_start(head, cycle, markers.frame_start);
    in_pixel[head] = markers.pixel_end !== 1'b1;
  endfunction

  local function void pixel_start(int head, longint cycle, logic frame_start);
    longint distance;
    int gap;
    if (frame_start === 1'b1) out_frames[head]++;
    if (out_frames[head] == 0) return;
    if (out_frames[head] > frame_gap[head].size()) begin
      report_error($sformatf(
                   "scene %s head %0d cycle %0d: output frame %0d starts, but only %0d frame starts were accepted",
                   scene,
                   head,
                   cycle,
                   out_frames[head] - 1,
                   frame_gap[head].size()
                   ));
      active = 0;
      return;
    end
    gap = frame_gap[head][out_frames[head]-1];
    distance = cycle - previous_start[head];
    if (have_previous[head] && !ready_dropped[head] && gap > 1) begin
      checked[head]++;
      if (closest[head] < 0 || distance < closest[head]) closest[head] = distance;
      if (distance < longint'(gap))
        report_error($sformatf(
                     "scene %s head %0d cycle %0d: pixel starts %0d cycles after the previous one, PIXEL_GAP of output frame %0d is %0d",
                     scene,
                     head,
                     cycle,
                     distance,
                     out_frames[head] - 1,
                     gap
                     ));
    end
    have_previous[head]  = 1;
    previous_start[head] = cycle;
  endfunction

  function void finish();
    if (!active) return;
    for (int h = 0; h < num_heads; h++)
    if (out_frames[h] != frame_gap[h].size())
      report_error($sformatf(
                   "scene %s head %0d: %0d frame starts were accepted, %0d frames were sent",
                   scene,
                   h,
                   frame_gap[h].size(),
                   out_frames[h]
                   ));
  endfunction

  function string summary(int head);
    if (!active) return $sformatf("head %0d pacing: not checked in this scene", head);
    return $sformatf(
        "head %0d pacing: %0d pixel starts checked, closest %0d cycles apart",
        head,
        checked[head],
        closest[head]
    );
  endfunction
endclass
