// Own generator so that both simulators draw the same traffic from one seed.
class wf_tb_rand;

  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h2545_F491_4F6C_DD1D;
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'((next() >> 32) % longint'(n));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

endclass
