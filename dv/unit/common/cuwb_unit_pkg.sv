package cuwb_unit_pkg;

  import cuwb_dv_pkg::*;

  class rng extends dv_random;
    function new(int unsigned seed);
      super.new(seed * 32'h9E37_79B9 + 32'h7F4A_7C15);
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
    local int test_passed;
    local int test_failed;

    function void begin_test(string name);
      test = name;
      test_passed = passed;
      test_failed = failed;
    endfunction

    function int test_checks();
      return passed + failed - test_passed - test_failed;
    endfunction

    function int test_failures();
      return failed - test_failed;
    endfunction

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

    function void end_run(string suite);
      summary();
      if (failed != 0 || passed == 0) $fatal(1, "%s failed", suite);
      $finish;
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
