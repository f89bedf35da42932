module cuwb_tb;
  import cuwb_tb_pkg::*;

  logic clk;
  longint max_cycles;
  tb_case tc;
  tb_env env;
  bit finished;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  cuwb_sys_if sys (.clk(clk));
  cuwb_apb_if apb (.clk(clk));
  cuwb_adc_if adc (.clk(clk));
  cuwb_axis_if axis (.clk(clk));

  cuwb_top dut (
    .i_clk       (clk),
    .i_rst_n     (sys.rst_n),
    .i_adc_valid (adc.valid),
    .i_adc_i0    (adc.i0),
    .i_adc_q0    (adc.q0),
    .i_adc_i1    (adc.i1),
    .i_adc_q1    (adc.q1),
    .i_adc_sat   (adc.sat),
    .i_adc_gain  (adc.gain),
    .o_agc_hold  (adc.agc_hold),
    .i_sts_tvalid(axis.tvalid),
    .o_sts_tready(axis.tready),
    .i_sts_tdata (axis.tdata),
    .i_sts_tlast (axis.tlast),
    .i_psel      (apb.psel),
    .i_penable   (apb.penable),
    .i_pwrite    (apb.pwrite),
    .i_paddr     (apb.paddr),
    .i_pwdata    (apb.pwdata),
    .i_pstrb     (apb.pstrb),
    .i_pprot     (apb.pprot),
    .o_prdata    (apb.prdata),
    .o_pready    (apb.pready),
    .o_pslverr   (apb.pslverr),
    .o_irq       (apb.irq)
  );

  // cycle 0 is the first cycle after reset, where the system time is zero
  always @(posedge clk) begin
    if (!sys.rst_n) sys.cycle <= 0;
    else sys.cycle <= sys.cycle + 1;
  end

  function automatic void report();
    if (finished) return;
    finished = 1;
    if (env.sb.checks == 0) $display("ERROR case %s seed %0d: no checks ran", tc.name, tc.seed);
    if (env.sb.errors == 0 && env.sb.checks > 0)
      $display("RESULT PASS %s seed %0d checks %0d", tc.name, tc.seed, env.sb.checks);
    else
      $display("RESULT FAIL %s seed %0d checks %0d errors %0d", tc.name, tc.seed, env.sb.checks, env.sb.errors);
  endfunction

  // draw one random packet into a case file and stop
  function automatic void draw(string path);
    tb_packet packet = new();
    int unsigned seed = 1;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sts_budget=%d", packet.sts_budget));
    packet.srandom(seed);
    packet.draw_seed = seed;
    if (!packet.randomize()) begin
      $display("RESULT FAIL draw seed %0d: randomize failed", seed);
      return;
    end
    if (packet.code_ternary && !packet.periodic_ideal()) begin
      $display("RESULT FAIL draw seed %0d: ternary code of length %0d is not ideal", seed, packet.code_len);
      return;
    end
    if (!packet.write(path, seed)) begin
      $display("RESULT FAIL draw seed %0d: cannot write %s", seed, path);
      return;
    end
    $display("RESULT PASS draw seed %0d", seed);
  endfunction

  initial begin
    string draw_path;

    sys.rst_n = 1'b0;
    if ($value$plusargs("draw=%s", draw_path)) begin
      draw(draw_path);
      $finish;
    end else begin
      tc = new();
      if (!$value$plusargs("case=%s", tc.case_file) || !$value$plusargs("stim=%s", tc.stim_dir)) begin
        $display("RESULT FAIL missing +case= or +stim=");
        $finish;
      end
      if (!$value$plusargs("seed=%d", tc.seed)) tc.seed = 1;
      if (!$value$plusargs("name=%s", tc.name)) tc.name = tc.case_file;
      void'($value$plusargs("cir_dump=%s", tc.cir_dump));
      void'($value$plusargs("reg_dump=%s", tc.reg_dump));
      if (!tc.load()) begin
        $display("RESULT FAIL %s seed %0d: stimulus not loaded", tc.name, tc.seed);
        $finish;
      end

      max_cycles = longint'(tc.adc_i0.size()) + 40000 + (2 * longint'(tc.adc_i0.size()) + 40000) *
                   (tc.steps.size() + (tc.first_packet != "" ? 1 : 0)) + (tc.reg_check != 0 ? 50000 : 0);
      void'($value$plusargs("max_cycles=%d", max_cycles));
      env = new(tc, sys, apb, adc, axis);
      env.run();
      report();
      $finish;
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (sys.rst_n && sys.cycle > max_cycles && !finished) begin
      env.sb.fail("watchdog", $sformatf("end within %0d cycles", max_cycles), "still running");
      report();
      $finish;
    end
  end

endmodule
