// splitmix64, so both simulators draw the same stimulus from one seed
class slb_sch_rand;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'hBF58_476D_1CE4_E5B9 + 64'h94D0_49BB_1331_11EB;
  endfunction

  function longint unsigned next();
    longint unsigned z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // uniform in [low, high]
  function int range(int low, int high);
    longint unsigned span;
    if (high <= low) return low;
    span = longint'(high) - longint'(low) + 1;
    return low + int'((next() >> 8) % span);
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  // uniform in [0, 1)
  function real fraction();
    return real'(next() >> 11) / 9007199254740992.0;
  endfunction

  // packet length: mostly minimum frames, some mid sizes, some up to the field's limit
  function int packet_bytes(int low = 64, int high = 1518);
    case (range(0, 9))
      0, 1, 2, 3: return low;
      4, 5, 6: return range(low, (high < 512) ? high : 512);
      default: return range(low, high);
    endcase
  endfunction

  function slb_sch_rand fork_child();
    slb_sch_rand child = new(next());
    return child;
  endfunction
endclass
