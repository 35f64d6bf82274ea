// Egress ready pattern

class bsu_tb_sink;
  sink_kind_e  kind;
  int          percent;
  int unsigned state;
  longint      stall_from;
  longint      stall_to;

  function new(bsu_tb_scene scene);
    kind       = scene.sink_kind;
    percent    = scene.sink_percent;
    stall_from = scene.stall_from;
    stall_to   = scene.stall_to;
    state      = scene.sink_seed != 0 ? scene.sink_seed : 32'h2545_f491;
  endfunction

  // xorshift32, so both simulators draw the same pattern
  local function int unsigned draw();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function logic ready(longint cycle);
    case (kind)
      SINK_RANDOM: return (draw() % 100) < percent;
      SINK_STALL:  return cycle < stall_from || cycle > stall_to;
      default:     return 1;
    endcase
  endfunction
endclass
