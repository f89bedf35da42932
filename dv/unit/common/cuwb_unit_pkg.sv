package cuwb_unit_pkg;

  // xorshift32, so that a seed gives the same stimulus on every simulator
  class rng;
    local int unsigned state;

    function new(int unsigned seed);
      state = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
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

  // Mismatch lines are limited per kind (the first nine characters of the
  // message) within a test and over the whole run, so one fault cannot bury
  // the others.
  class scoreboard;
    int passed;
    int failed;
    string test;
    longint cycle;
    int kind_limit = 6;
    int total_limit = 40;

    local int shown_total;
    local string shown_test;
    local int shown[string];

    function void check(bit ok, string what);
      string kind = what.substr(0, 8);
      if (ok) begin
        passed++;
        return;
      end
      failed++;
      if (test != shown_test) shown.delete();
      shown_test = test;
      if (!shown.exists(kind)) shown[kind] = 0;
      if (shown[kind] < kind_limit && shown_total < total_limit) begin
        $display("MISMATCH %s cycle %0d: %s", test, cycle, what);
        shown_total++;
      end
      shown[kind]++;
    endfunction

    function void summary();
      $display("%0d passed, %0d failed", passed, failed);
    endfunction
  endclass

  // Ends a suite that stops making progress. The testbench calls tick() on
  // every clock edge, so a hang that still has a running clock is caught.
  class watchdog;
    local scoreboard sb;
    local string name;
    local longint limit;
    local longint count;

    function new(scoreboard sb, string name, longint limit);
      this.sb = sb;
      this.name = name;
      this.limit = limit;
    endfunction

    function void tick();
      count++;
      if (count == limit) begin
        sb.check(1'b0, $sformatf("watchdog: suite did not finish in %0d cycles", limit));
        sb.summary();
        $fatal(1, "%s hung", name);
      end
    endfunction
  endclass

endpackage
