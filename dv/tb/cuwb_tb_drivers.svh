class apb_driver;
  virtual cuwb_apb_if vif;
  virtual cuwb_sys_if sys;
  tb_scoreboard sb;
  int wait_limit = 64;
  longint last_setup;
  int last_waited;
  bit last_err;
  int idle_max;
  bit timed;
  tb_random rng;

  function new(virtual cuwb_apb_if vif, virtual cuwb_sys_if sys, tb_scoreboard sb);
    this.vif = vif;
    this.sys = sys;
    this.sb = sb;
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // Called right after a clock edge. The setup phase is driven in the
  // current cycle, so a transfer issued at the edge that ends reset starts
  // in the first cycle after reset.
  task transfer(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata, output bit err,
                input logic [3:0] strobe = 4'hF);
    int waited;

    // idle cycles between accesses, never ahead of a timed one
    if (idle_max > 0 && !timed) repeat (rng.range(0, idle_max)) @(posedge vif.clk);

    last_setup = sys.cycle + 1;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : 32'h0;
    vif.pstrb <= write ? strobe : 4'h0;
    vif.pprot <= 3'(sys.cycle);
    @(posedge vif.clk);
    vif.penable <= 1'b1;

    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!vif.pready && waited < wait_limit);
    sb.check_bit($sformatf("pready within %0d cycles at 0x%03h", wait_limit, addr), 1'b1, vif.pready);
    rdata = vif.prdata;
    err = vif.pslverr;
    last_waited = waited;
    last_err = err;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task write(logic [11:0] addr, logic [31:0] data, bit expect_err = 0, logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    bit err;
    transfer(1'b1, addr, data, unused, err, strobe);
    sb.check_bit($sformatf("pslverr on write 0x%03h", addr), expect_err, err);
  endtask

  // Waits for the edge before the setup cycle, so that the transfer is
  // decided in exactly that cycle.
  task write_at(longint setup, logic [11:0] addr, logic [31:0] data);
    if (sys.cycle + 1 > setup) begin
      sb.fail($sformatf("write to 0x%03h scheduled", addr), $sformatf("setup cycle %0d", setup),
              $sformatf("bus busy until %0d", sys.cycle + 1));
      return;
    end
    while (sys.cycle + 1 < setup) @(posedge vif.clk);
    timed = 1;
    write(addr, data);
    timed = 0;
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    transfer(1'b0, addr, 32'h0, data, err);
    sb.check_bit($sformatf("pslverr on read 0x%03h", addr), expect_err, err);
  endtask
endclass

class adc_driver;
  virtual cuwb_adc_if vif;
  virtual cuwb_apb_if apb;
  virtual cuwb_sys_if sys;
  tb_case tc;
  tb_random rng;
  bit playing;
  bit arm_expected;
  int chip;
  int gap_at_chip = -1;
  longint chip0_cycle = -1;

  function new(virtual cuwb_adc_if vif, virtual cuwb_apb_if apb, virtual cuwb_sys_if sys, tb_case tc);
    this.vif = vif;
    this.apb = apb;
    this.sys = sys;
    this.tc = tc;
    rng = new(tc.seed ^ 32'hADC0_0ADC);
  endfunction

  function bit start_written();
    return apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr[11:2] == REG_CTRL[11:2] &&
           apb.pstrb[0] && apb.pwdata[0] && !apb.pwdata[1];
  endfunction

  function void drive_idle();
    int amplitude = tc.idle_noise;
    vif.valid <= 1'b1;
    vif.i0 <= 8'(rng.range(-amplitude, amplitude));
    vif.q0 <= 8'(rng.range(-amplitude, amplitude));
    vif.i1 <= 8'(rng.range(-amplitude, amplitude));
    vif.q1 <= 8'(rng.range(-amplitude, amplitude));
    vif.sat <= 1'b0;
    vif.gain <= tc.adc_gain[0][5:0];
  endfunction

  // Past the end of the file the pairs are zero, as the model assumes.
  function void drive_chip();
    if (chip < tc.adc_i0.size()) begin
      vif.valid <= 1'b1;
      vif.i0 <= tc.adc_i0[chip];
      vif.q0 <= tc.adc_q0[chip];
      vif.i1 <= tc.adc_i1[chip];
      vif.q1 <= tc.adc_q1[chip];
      vif.sat <= tc.adc_sat[chip];
      vif.gain <= tc.adc_gain[chip][5:0];
    end else begin
      vif.valid <= 1'b1;
      vif.i0 <= '0;
      vif.q0 <= '0;
      vif.i1 <= '0;
      vif.q1 <= '0;
      vif.sat <= 1'b0;
      vif.gain <= tc.adc_gain[tc.adc_gain.size()-1][5:0];
    end
    chip++;
  endfunction

  // The edge that ends cycle A shows the completed START write, and the
  // pair driven right after it is chip 0.
  task run();
    vif.valid <= 1'b0;
    vif.i0 <= '0;
    vif.q0 <= '0;
    vif.i1 <= '0;
    vif.q1 <= '0;
    vif.sat <= 1'b0;
    vif.gain <= '0;
    wait (sys.rst_n === 1'b1);
    forever begin
      @(posedge vif.clk);
      if (!playing && arm_expected && sys.rst_n && start_written()) begin
        playing = 1;
        arm_expected = 0;
        chip = 0;
        chip0_cycle = sys.cycle + 1;
        $display("INFO case %s START accepted in cycle %0d, chip 0 in cycle %0d", tc.name, sys.cycle, chip0_cycle);
      end
      if (playing && chip == gap_at_chip) begin
        gap_at_chip = -1;
        vif.valid <= 1'b0;
      end else if (playing) drive_chip();
      else drive_idle();
    end
  endtask

  function void stop();
    playing = 0;
  endfunction
endclass

class sts_driver;
  virtual cuwb_axis_if vif;
  tb_case tc;
  tb_random rng;
  int beat;
  bit enabled;
  bit restart_pending;
  int beat_limit = -1;
  int tlast_beat = -1;

  function new(virtual cuwb_axis_if vif, tb_case tc);
    this.vif = vif;
    this.tc = tc;
    rng = new(tc.seed ^ 32'h5757_0001);
  endfunction

  // The key unit may put TLAST early or late. Words past the packet's own
  // are filler that the feed must discard.
  function int last_beat();
    return tlast_beat >= 0 ? tlast_beat : tc.sts_data.size() - 1;
  endfunction

  function logic [31:0] beat_data(int index);
    return index < tc.sts_data.size() ? tc.sts_data[index] : 32'hC0DE_0000 | 32'(index);
  endfunction

  function bit beat_last(int index);
    return index == last_beat();
  endfunction

  // TVALID stays high until the beat is taken, so only the start of a beat
  // is random. After TLAST the key unit goes on with the next packet.
  task run();
    vif.tvalid <= 1'b0;
    vif.tdata <= '0;
    vif.tlast <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (restart_pending) begin
        restart_pending = 0;
        beat = 0;
        vif.tvalid <= 1'b0;
        vif.tlast <= 1'b0;
        continue;
      end
      if (vif.tvalid && vif.tready) beat = vif.tlast ? 0 : beat + 1;
      if (vif.tvalid && !vif.tready) continue;
      if (enabled && beat <= last_beat() && (beat_limit < 0 || beat < beat_limit) &&
          !rng.chance(tc.sts_stall_pct)) begin
        vif.tvalid <= 1'b1;
        vif.tdata <= beat_data(beat);
        vif.tlast <= beat_last(beat);
      end else begin
        vif.tvalid <= 1'b0;
        vif.tdata <= 32'(rng.next());
        vif.tlast <= 1'b0;
      end
    end
  endtask

  // the key unit starts its stream again, as firmware does after a block reset
  function void restart();
    enabled = 0;
    restart_pending = 1;
  endfunction
endclass
