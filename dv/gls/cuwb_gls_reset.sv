`timescale 1ns / 1ps

module cuwb_gls_reset;
  localparam int RUN_CYCLES = 400;

`include "cuwb_gls_dut.svh"

  int cycle;
  int checks;
  int errors;
  bit in_reset = 1'b1;

  // $isunknown of a concatenation is unreliable in Icarus, so X is found by a reduction
  function automatic bit unknown(logic [31:0] value);
    return (^value) === 1'bx;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("MISMATCH cycle %0d: %s", cycle, what);
  endfunction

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
    logic [31:0] data;
    logic slverr;
    bit done;

    apb_transfer(1'b0, addr, 32'h0, data, slverr, done);
    if (!done) begin
      fail($sformatf("no o_pready within %0d cycles at 0x%03h", WAIT_LIMIT, addr));
      return;
    end
    checks++;
    $display("INFO read 0x%03h = 0x%08h pslverr %b", addr, data, slverr);
    if (unknown(data)) fail($sformatf("o_prdata 0x%03h is %b", addr, data));
    else if (compare && data !== expected)
      fail($sformatf("reset value of 0x%03h is 0x%08h, expected 0x%08h", addr, data, expected));
    if (slverr !== expect_err) fail($sformatf("o_pslverr on 0x%03h is %b", addr, slverr));
  endtask

  // inputs held for the whole run
  initial begin
    adc_gain = 6'd20;
    sts_tvalid = 1'b1;
    sts_tdata = 32'h5A5A_0F0F;
  end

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
    apb_read(12'h044, 32'h0080_0280, 1'b0, 1'b1);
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
