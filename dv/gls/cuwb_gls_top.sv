`timescale 1ns / 1ps

module cuwb_gls_top;
  localparam int MAX_CHIPS = 1 << 20;
  localparam int MAX_BEATS = 1 << 14;
  localparam int MAX_REGS = 64;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_EVENTS = 12'h010;
  localparam logic [11:0] REG_CIR_SEL = 12'h200;
  localparam logic [11:0] REG_CIR_WIN = 12'h800;
  localparam logic [31:0] CTRL_START = 32'h1;
  localparam logic [31:0] CTRL_FLUSH = 32'h4;

`include "cuwb_gls_dut.svh"

  // stimulus folder of the channel model, one ADC pair as {sat, gain, i0, q0, i1, q1}
  logic [38:0] adc_pair [MAX_CHIPS];
  logic [32:0] beat_word [MAX_BEATS];
  logic [11:0] reg_addr [MAX_REGS];
  logic [31:0] reg_data [MAX_REGS];
  int chips;
  int beats;
  int regs;

  string stim;
  string dump;
  int dump_fd;
  int cir;
  longint cycle;
  longint chip0_cycle = -1;
  longint max_cycles;
  int chip;
  int beat;
  bit playing;
  bit start_seen;
  bit beat_taken;
  bit stream_on;
  int errors;

  function automatic bit load();
    int fd;
    int i0, q0, i1, q1, sat, gain;
    int unsigned addr, data;
    int last;

    fd = $fopen({stim, "/regs.txt"}, "r");
    if (fd == 0) return 0;
    while (regs < MAX_REGS && $fscanf(fd, "%h %h\n", addr, data) == 2) begin
      reg_addr[regs] = addr[11:0];
      reg_data[regs] = data;
      regs++;
    end
    $fclose(fd);

    fd = $fopen({stim, "/adc.txt"}, "r");
    if (fd == 0) return 0;
    while (chips < MAX_CHIPS && $fscanf(fd, "%d %d %d %d %d %d\n", i0, q0, i1, q1, sat, gain) == 6) begin
      adc_pair[chips] = {sat != 0, gain[5:0], i0[7:0], q0[7:0], i1[7:0], q1[7:0]};
      chips++;
    end
    $fclose(fd);

    fd = $fopen({stim, "/sts.txt"}, "r");
    if (fd == 0) return 0;
    while (beats < MAX_BEATS && $fscanf(fd, "%h %d\n", data, last) == 2) begin
      beat_word[beats] = {last != 0, data};
      beats++;
    end
    $fclose(fd);
    return regs > 0 && chips > 0 && beats > 0;
  endfunction

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // Outputs are sampled on the falling edge. The edge that ends cycle A
  // shows the completed START write, and the pair driven after it is chip 0.
  always @(negedge clk) begin
    beat_taken = sts_tvalid && sts_tready === 1'b1;
    if (!playing && psel && penable && pwrite && pready === 1'b1 && paddr == REG_CTRL && pwdata[0]) begin
      start_seen = 1'b1;
      chip0_cycle = cycle + 1;
    end
  end

  // Inputs change 0.2 ns after the rising edge. Pairs past the end of the
  // file are zero with the last gain code, as the model assumes, and the key
  // unit offers a beat in every cycle.
  always @(posedge clk) begin
    #0.2;
    if (start_seen) begin
      start_seen = 1'b0;
      playing = 1'b1;
    end
    if (playing) begin
      {adc_sat, adc_gain, adc_i0, adc_q0, adc_i1, adc_q1} <= chip < chips ? adc_pair[chip] :
        {1'b0, adc_pair[chips-1][37:32], 32'h0};
      chip++;
    end else begin
      {adc_sat, adc_gain, adc_i0, adc_q0, adc_i1, adc_q1} <= {1'b0, adc_pair[0][37:32], 32'h0};
    end
    if (beat_taken) beat++;
    sts_tvalid <= stream_on && beat < beats;
    {sts_tlast, sts_tdata} <= beat < beats ? beat_word[beat] : 33'h0;
  end

  task automatic apb(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata);
    logic slverr;
    bit done;

    apb_transfer(write, addr, wdata, rdata, slverr, done);
    if (!done) begin
      errors++;
      $display("MISMATCH no o_pready within %0d cycles at 0x%03h", WAIT_LIMIT, addr);
    end else if (slverr !== 1'b0) begin
      errors++;
      $display("MISMATCH o_pslverr %b at 0x%03h", slverr, addr);
    end
  endtask

  task automatic dump_reg(logic [11:0] addr, logic [31:0] mask);
    logic [31:0] data;
    apb(1'b0, addr, 32'h0, data);
    $fdisplay(dump_fd, "reg %h %h %h", addr, mask, data);
  endtask

  initial begin
    logic [31:0] data;

    if (!$value$plusargs("stim=%s", stim) || !$value$plusargs("dump=%s", dump)) begin
      $display("RESULT FAIL missing +stim= or +dump=");
      $finish;
    end
    if (!$value$plusargs("cir=%d", cir)) cir = 0;
    if (!load()) begin
      $display("RESULT FAIL stimulus not loaded from %s", stim);
      $finish;
    end
    dump_fd = $fopen(dump, "w");
    max_cycles = longint'(chips) + 40000;
    $display("INFO %0d pairs, %0d beats, %0d register writes", chips, beats, regs);

    repeat (RESET_CYCLES) next_cycle();
    rst_n = 1'b1;

    // the key unit is idle, so the flush can follow at once
    apb(1'b1, REG_CTRL, CTRL_FLUSH, data);
    for (int i = 0; i < regs; i++) apb(1'b1, reg_addr[i], reg_data[i], data);
    stream_on = 1'b1;
    apb(1'b1, REG_CTRL, CTRL_START, data);
    $display("INFO chip 0 in cycle %0d", chip0_cycle);

    while (irq !== 1'b1 && cycle < max_cycles) begin
      next_cycle();
      if (cycle % 1000 == 0) begin
        $display("INFO cycle %0d chip %0d beat %0d", cycle, chip, beat);
        $fflush;
      end
    end
    if (irq !== 1'b1) begin
      $display("RESULT FAIL no interrupt within %0d cycles, o_irq %b", max_cycles, irq);
      $finish;
    end
    $display("INFO interrupt in cycle %0d", cycle);
    do apb(1'b0, REG_STATUS, 32'h0, data); while (data[0] !== 1'b0 && cycle < max_cycles);

    // results as the model reads them after the packet
    $fdisplay(dump_fd, "t0 %0d", 128 * chip0_cycle);
    $fdisplay(dump_fd, "beats %0d %0d", beats, beat);
    dump_reg(REG_EVENTS, 32'hFFFF_FFFF);
    dump_reg(REG_STATUS, 32'h0000_004F);

    // Every transfer takes two cycles, so the result block is read a second
    // time one cycle later. A result flop that toggles while it should hold
    // then shows in one of the two passes.
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) next_cycle();
      for (int addr = 'h100; addr <= 'h140; addr += 4) dump_reg(12'(addr), 32'hFFFF_FFFF);
    end
    dump_reg(12'h020, 32'hFFFF_FFFF);
    dump_reg(12'h024, 32'hFFFF_FFFF);
    if (cir != 0)
      for (int field = 0; field < 4; field++) begin
        apb(1'b1, REG_CIR_SEL, 32'h1 | (field << 4), data);
        for (int tap = 0; tap < 256; tap++) begin
          apb(1'b0, 12'(REG_CIR_WIN + 4 * tap), 32'h0, data);
          $fdisplay(dump_fd, "cir 1 %0d %0d %h", field, tap, data);
        end
      end
    $fdisplay(dump_fd, "errors %0d", errors);
    $fclose(dump_fd);
    $display("INFO results written to %s in cycle %0d", dump, cycle);
    $finish;
  end

endmodule
