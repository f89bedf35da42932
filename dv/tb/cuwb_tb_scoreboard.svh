class tb_scoreboard;
  tb_case tc;
  virtual cuwb_sys_if sys;
  int checks;
  int errors;
  string step = "";

  function new(tb_case tc, virtual cuwb_sys_if sys);
    this.tc = tc;
    this.sys = sys;
  endfunction

  function void fail(string what, string expected, string got);
    errors++;
    if (step != "") what = {"[", step, "] ", what};
    $display("MISMATCH case %s seed %0d cycle %0d %s: expected %s, got %s", tc.name, tc.seed, sys.cycle, what,
             expected, got);
  endfunction

  function void check(string what, longint unsigned expected, longint unsigned got);
    checks++;
    if (expected != got) fail(what, $sformatf("0x%0h", expected), $sformatf("0x%0h", got));
  endfunction

  function void check_bit(string what, bit expected, bit got);
    checks++;
    if (expected != got) fail(what, $sformatf("%0d", expected), $sformatf("%0d", got));
  endfunction

  function void check_near(string what, real expected, real got, real tolerance);
    checks++;
    if (got - expected > tolerance || expected - got > tolerance)
      fail(what, $sformatf("%.3f +- %.3f", expected, tolerance), $sformatf("%.3f", got));
  endfunction

  function void check_at_most(string what, longint limit, longint got);
    checks++;
    if (got > limit) fail(what, $sformatf("<= %0d", limit), $sformatf("%0d", got));
  endfunction
endclass
