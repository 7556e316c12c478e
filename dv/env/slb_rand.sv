// xorshift64* so both simulators draw the same stimulus from one seed
class slb_rand;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    repeat (8) void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // uniform in [low, high]
  function int range(int low, int high);
    longint unsigned span;
    if (high <= low) return low;
    span = longint'(high) - longint'(low) + 1;
    return low + int'((next() >> 11) % span);
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  function slb_rand fork_child();
    slb_rand child = new(next());
    return child;
  endfunction
endclass
