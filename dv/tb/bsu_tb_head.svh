// Head model replaying one head file

class bsu_tb_head_driver;
  int                     head;
  bsu_tb_beat_list        beats;
  int                     index;
  longint                 next_cycle;
  bit                     valid;
  logic            [31:0] data;
  logic            [ 2:0] user;
  longint                 taken      [$];

  function new(int head);
    this.head = head;
    beats     = new;
    stop();
  endfunction

  function void start(bsu_tb_beat_list beats);
    this.beats = beats;
    index      = 0;
    valid      = 0;
    taken.delete();
    next_cycle = beats.gap.size() != 0 ? longint'(beats.gap[0]) : 0;
  endfunction

  // Drops whatever is left of the list
  function void stop();
    beats = new;
    index = 0;
    valid = 0;
    taken.delete();
  endfunction

  function bit done();
    return index >= beats.gap.size();
  endfunction

  // Returns 1 when the beat offered in this cycle was taken
  function bit monitor(longint cycle, logic ready);
    if (!valid || ready !== 1'b1) return 0;
    taken.push_back(cycle);
    index++;
    if (!done()) next_cycle = cycle + 1 + longint'(beats.gap[index]);
    return 1;
  endfunction

  function void drive(longint cycle);
    valid = !done() && cycle >= next_cycle;
    if (valid) begin
      data = beats.data[index];
      user = beats.user[index];
    end else begin
      data = 'x;
      user = 'x;
    end
  endfunction

  // Cycle in which beat number was accepted, or -1
  function longint taken_at(longint number);
    return number < taken.size() ? taken[number] : -1;
  endfunction

  function string progress();
    return $sformatf("head %0d sent %0d of %0d beats", head, index, beats.gap.size());
  endfunction
endclass
