package cuwb_dv_pkg;

  // xorshift32, so that a seed gives the same stimulus on every simulator.
  // The constructor takes the starting state rather than a seed, because the
  // unit and top-level testbenches derive it differently and their stored
  // seeds depend on that.
  class dv_random;
    local int unsigned state;

    // zero is the one state that xorshift never leaves
    function new(int unsigned start);
      state = start;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(int lo, int hi);
      return lo + int'(next() % unsigned'(hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return (next() % 100) < unsigned'(percent);
    endfunction

    function bit chance_permille(int permille);
      return (next() % 1000) < unsigned'(permille);
    endfunction

    function bit chance_per_10000(int parts);
      return (next() % 10000) < unsigned'(parts);
    endfunction

    function real uniform();
      return (real'(next()) + 1.0) / 4294967297.0;
    endfunction

    // sum of four uniforms, close enough to a unit normal for channel noise
    function real gauss();
      return (uniform() + uniform() + uniform() + uniform() - 2.0) * 1.732;
    endfunction
  endclass

endpackage
