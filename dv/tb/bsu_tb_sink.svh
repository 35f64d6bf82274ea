// Egress ready pattern

class bsu_tb_sink;
  bsu_tb_scene        scene;
  bsu_tb_sink_pattern pattern;
  int unsigned        state;

  function new(bsu_tb_scene scene);
    this.scene = scene;
    select(0);
  endfunction

  // A scene with one pattern keeps it, and its random draws, for every epoch
  function void select(int epoch);
    bsu_tb_sink_pattern next;
    next = scene.sink(epoch);
    if (next == pattern) return;
    pattern = next;
    state   = pattern.seed != 0 ? pattern.seed : 32'h2545_f491;
  endfunction

  // xorshift32, so both simulators draw the same pattern
  local function int unsigned draw();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function logic ready(longint cycle);
    case (pattern.kind)
      SINK_RANDOM: return (draw() % 100) < pattern.percent;
      SINK_STALL:  return cycle < pattern.stall_from || cycle > pattern.stall_to;
      default:     return 1;
    endcase
  endfunction
endclass
