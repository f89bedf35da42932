`timescale 1ns / 1ps

module cuwb_gls_reset;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 400;
  localparam int WAIT_LIMIT = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic agc_hold;
  logic sts_tready;
  int cycle;
  int checks;
  int errors;
  bit in_reset = 1'b1;

  always #1 clk = ~clk;

  cuwb_top dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_adc_valid (1'b1),
    .i_adc_i0    (8'sd0),
    .i_adc_q0    (8'sd0),
    .i_adc_i1    (8'sd0),
    .i_adc_q1    (8'sd0),
    .i_adc_sat   (1'b0),
    .i_adc_gain  (6'd20),
    .o_agc_hold  (agc_hold),
    .i_sts_tvalid(1'b1),
    .o_sts_tready(sts_tready),
    .i_sts_tdata (32'h5A5A_0F0F),
    .i_sts_tlast (1'b0),
    .i_psel      (psel),
    .i_penable   (penable),
    .i_pwrite    (pwrite),
    .i_paddr     (paddr),
    .i_pwdata    (pwdata),
    .i_pstrb     (pstrb),
    .i_pprot     (3'b000),
    .o_prdata    (prdata),
    .o_pready    (pready),
    .o_pslverr   (pslverr),
    .o_irq       (irq)
  );

  // $isunknown of a concatenation is unreliable in Icarus, so X is found by a reduction
  function automatic bit unknown(logic [31:0] value);
    return (^value) === 1'bx;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("MISMATCH cycle %0d: %s", cycle, what);
  endfunction

  // Inputs change 0.2 ns after a rising edge and outputs are sampled on the
  // falling edge, so every sample sees the settled state of its cycle.
  task automatic next_cycle();
    @(posedge clk);
    #0.2;
  endtask

  // control outputs in every cycle after the first edge of reset
  always @(negedge clk) begin
    if (in_reset && cycle > 0) begin
      checks++;
      if (sts_tready !== 1'b0 || pready !== 1'b0 || irq !== 1'b0 || agc_hold !== 1'b0)
        fail($sformatf("in reset tready %b pready %b irq %b agc_hold %b", sts_tready, pready, irq, agc_hold));
    end
    if (!in_reset) begin
      checks++;
      if (unknown({sts_tready, pready, pslverr, irq, agc_hold}))
        fail($sformatf("after reset tready %b pready %b pslverr %b irq %b agc_hold %b", sts_tready, pready,
                       pslverr, irq, agc_hold));
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic apb_read(logic [11:0] addr, logic [31:0] expected, bit expect_err, bit compare);
    int waited = 0;
    bit done = 1'b0;

    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    next_cycle();
    penable = 1'b1;
    while (!done && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
      done = pready === 1'b1;
      if (done) begin
        checks++;
        $display("INFO read 0x%03h = 0x%08h pslverr %b", addr, prdata, pslverr);
        if (unknown(prdata)) fail($sformatf("o_prdata 0x%03h is %b", addr, prdata));
        else if (compare && prdata !== expected)
          fail($sformatf("reset value of 0x%03h is 0x%08h, expected 0x%08h", addr, prdata, expected));
        if (pslverr !== expect_err) fail($sformatf("o_pslverr on 0x%03h is %b", addr, pslverr));
      end
      next_cycle();
    end
    if (!done) fail($sformatf("no o_pready within %0d cycles at 0x%03h", WAIT_LIMIT, addr));
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    // outputs before the first edge, with every flop still at X
    #0.5;
    $display("INFO before the first edge tready %b pready %b pslverr %b irq %b agc_hold %b prdata %b", sts_tready,
             pready, pslverr, irq, agc_hold, prdata);

    repeat (RESET_CYCLES) next_cycle();
    rst_n = 1'b1;
    in_reset = 1'b0;

    // reset values of the interface specification, first access in the first cycle after reset
    apb_read(12'h000, 32'h4355_5742, 1'b0, 1'b1);
    apb_read(12'h004, 32'h0001_0000, 1'b0, 1'b1);
    apb_read(12'h00C, 32'h0000_0020, 1'b0, 1'b1);
    apb_read(12'h010, 32'h0000_0000, 1'b0, 1'b1);
    apb_read(12'h014, 32'h0000_0000, 1'b0, 1'b1);
    apb_read(12'h018, 32'h0000_0000, 1'b0, 1'b0);
    apb_read(12'h01C, 32'h0000_0000, 1'b0, 1'b1);
    apb_read(12'h020, 32'h0000_0000, 1'b0, 1'b1);
    apb_read(12'h024, 32'h0000_0000, 1'b0, 1'b1);
    apb_read(12'h040, 32'h0000_047F, 1'b0, 1'b1);
    apb_read(12'h044, 32'h0000_0280, 1'b0, 1'b1);
    apb_read(12'h050, 32'h0100_8008, 1'b0, 1'b1);
    apb_read(12'h054, 32'h2000_1000, 1'b0, 1'b1);
    apb_read(12'h100, 32'h0000_0000, 1'b0, 1'b1);
    apb_read(12'h104, 32'h0000_0000, 1'b0, 1'b1);
    apb_read(12'h064, 32'h0120_04B0, 1'b0, 1'b1);
    apb_read(12'h200, 32'h0000_0000, 1'b0, 1'b1);
    apb_read(12'h030, 32'h0000_0000, 1'b1, 1'b0);

    while (cycle < RESET_CYCLES + RUN_CYCLES) next_cycle();
    if (errors == 0 && checks > 0) $display("RESULT PASS gls-reset checks %0d", checks);
    else $display("RESULT FAIL gls-reset checks %0d errors %0d", checks, errors);
    $finish;
  end

endmodule
