package cuwb_tb_pkg;

  // register values widen into the 64-bit scoreboard compares
  /* verilator lint_off WIDTHEXPAND */

  // register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_EVENTS = 12'h010;
  localparam logic [11:0] REG_IRQ_EN = 12'h014;
  localparam logic [11:0] REG_SYSTIME_LO = 12'h018;
  localparam logic [11:0] REG_SYSTIME_HI = 12'h01C;
  localparam logic [11:0] REG_RX_TIMEOUT = 12'h06C;
  localparam logic [11:0] REG_CNT_FALSE_DET = 12'h020;
  localparam logic [11:0] REG_CNT_SFD_TO = 12'h024;
  localparam logic [11:0] REG_RES_FLAGS = 12'h100;
  localparam logic [11:0] REG_RES_TS_LO = 12'h104;
  localparam logic [11:0] REG_RES_TS_HI = 12'h108;
  localparam logic [11:0] REG_RES_LAST = 12'h13C;
  localparam logic [11:0] REG_CIR_SEL = 12'h200;
  localparam logic [11:0] REG_CIR_WIN = 12'h800;
  localparam logic [11:0] REG_UNMAPPED = 12'h030;

  localparam int unsigned ID_VALUE = 32'h4355_5742;
  localparam int unsigned VERSION_VALUE = 32'h0001_0000;

  localparam int unsigned CTRL_START = 32'h1;
  localparam int unsigned CTRL_ABORT = 32'h2;
  localparam int unsigned CTRL_FLUSH = 32'h4;

  localparam int STATUS_BUSY = 0;
  localparam int STATUS_DRAIN = 4;
  localparam int STATUS_FLUSH_REQ = 5;
  localparam int STATUS_RESULT_VALID = 6;

  localparam int unsigned EV_DONE = 32'h001;
  localparam int unsigned EV_RX_TIMEOUT = 32'h002;
  localparam int unsigned EV_SFD_TIMEOUT = 32'h004;
  localparam int unsigned EV_UNDERRUN = 32'h008;
  localparam int unsigned EV_START_ERR = 32'h020;
  localparam int unsigned EV_ABORTED = 32'h100;
  localparam int unsigned EV_PRE_CONFIRM = 32'h200;
  localparam int unsigned EV_SFD_MATCH = 32'h400;
  localparam int unsigned EV_ALL = 32'h7FF;
  localparam int unsigned EV_PACKET_ERRORS = 32'h1FA;

  localparam int RES_VALID = 0;
  localparam int RES_NO_FP = 1;
  localparam int RES_INCONSISTENT = 2;

  localparam int CIR_PRE_TAPS = 1024;
  localparam int CIR_STS_TAPS = 256;
  localparam int CIR_PAGE_TAPS = 256;

  // accuracy and latency targets
  localparam real TAP_NS = 1.0016;
  localparam real FP_TOL_NS = 0.3;
  localparam int RESULT_LATENCY_MAX = 1024;

  class tb_random;
    local int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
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
  endclass

  class tb_case;
    string name;
    string case_file;
    string stim_dir;
    int unsigned seed;

    // testbench knobs from the case file
    int sts_stall_pct = 30;
    int idle_noise = 3;
    int fp_check = 1;
    int reset_at_chip = 0;
    string first_packet = "";
    int error_at_chip = 0;
    int error_beats = 0;
    int error_rx_timeout = 0;
    int write_during_packet = 0;

    int unsigned reg_addr[$];
    int unsigned reg_data[$];
    byte adc_i0[$];
    byte adc_q0[$];
    byte adc_i1[$];
    byte adc_q1[$];
    bit adc_sat[$];
    byte unsigned adc_gain[$];
    int unsigned sts_data[$];
    bit sts_last[$];
    string truth[string];

    function bit load();
      int fd;
      string line;
      string key;
      string value;
      int unsigned addr;
      int unsigned data;
      int i0, q0, i1, q1, sat, gain;

      // knobs
      fd = $fopen(case_file, "r");
      if (fd == 0) begin
        $display("ERROR cannot open case file %s", case_file);
        return 0;
      end
      while ($fgets(line, fd) != 0) begin
        if ($sscanf(line, "%s %s", key, value) != 2) continue;
        if (key == "sts_stall_pct") sts_stall_pct = value.atoi();
        if (key == "idle_noise") idle_noise = value.atoi();
        if (key == "fp_check") fp_check = value.atoi();
        if (key == "reset_at_chip") reset_at_chip = value.atoi();
        if (key == "first_packet") first_packet = value;
        if (key == "error_at_chip") error_at_chip = value.atoi();
        if (key == "error_beats") error_beats = value.atoi();
        if (key == "error_rx_timeout") error_rx_timeout = value.atoi();
        if (key == "write_during_packet") write_during_packet = value.atoi();
      end
      $fclose(fd);

      // register writes
      fd = $fopen({stim_dir, "/regs.txt"}, "r");
      if (fd == 0) begin
        $display("ERROR cannot open %s/regs.txt", stim_dir);
        return 0;
      end
      while ($fgets(line, fd) != 0) begin
        if ($sscanf(line, "%h %h", addr, data) != 2) continue;
        reg_addr.push_back(addr);
        reg_data.push_back(data);
      end
      $fclose(fd);

      // adc pairs
      fd = $fopen({stim_dir, "/adc.txt"}, "r");
      if (fd == 0) begin
        $display("ERROR cannot open %s/adc.txt", stim_dir);
        return 0;
      end
      while ($fgets(line, fd) != 0) begin
        if ($sscanf(line, "%d %d %d %d %d %d", i0, q0, i1, q1, sat, gain) != 6) continue;
        adc_i0.push_back(byte'(i0));
        adc_q0.push_back(byte'(q0));
        adc_i1.push_back(byte'(i1));
        adc_q1.push_back(byte'(q1));
        adc_sat.push_back(sat != 0);
        adc_gain.push_back(byte'(gain));
      end
      $fclose(fd);

      // polarity beats
      fd = $fopen({stim_dir, "/sts.txt"}, "r");
      if (fd == 0) begin
        $display("ERROR cannot open %s/sts.txt", stim_dir);
        return 0;
      end
      while ($fgets(line, fd) != 0) begin
        if ($sscanf(line, "%h %d", data, i0) != 2) continue;
        sts_data.push_back(data);
        sts_last.push_back(i0 != 0);
      end
      $fclose(fd);

      // truth
      fd = $fopen({stim_dir, "/truth.txt"}, "r");
      if (fd == 0) begin
        $display("ERROR cannot open %s/truth.txt", stim_dir);
        return 0;
      end
      while ($fgets(line, fd) != 0) begin
        if ($sscanf(line, "%s %s", key, value) == 2) truth[key] = value;
      end
      $fclose(fd);

      if (adc_i0.size() == 0 || sts_data.size() == 0 || reg_addr.size() == 0) begin
        $display("ERROR empty stimulus in %s", stim_dir);
        return 0;
      end
      return 1;
    endfunction

    function real truth_real(string key);
      if (!truth.exists(key)) return 0.0;
      return truth[key].atoreal();
    endfunction

    function longint truth_int(string key);
      if (!truth.exists(key)) return 0;
      return longint'(truth[key].atoi());
    endfunction
  endclass

  class tb_scoreboard;
    tb_case tc;
    virtual cuwb_sys_if sys;
    int checks;
    int errors;

    function new(tb_case tc, virtual cuwb_sys_if sys);
      this.tc = tc;
      this.sys = sys;
    endfunction

    function void fail(string what, string expected, string got);
      errors++;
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

  `include "cuwb_tb_model.svh"

  class apb_driver;
    virtual cuwb_apb_if vif;
    virtual cuwb_sys_if sys;
    tb_scoreboard sb;
    int wait_limit = 64;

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
    task transfer(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata, output bit err);
      int waited;

      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? 4'hF : 4'h0;
      vif.pprot <= 3'b000;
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
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(logic [11:0] addr, logic [31:0] data, bit expect_err = 0);
      logic [31:0] unused;
      bit err;
      transfer(1'b1, addr, data, unused, err);
      sb.check_bit($sformatf("pslverr on write 0x%03h", addr), expect_err, err);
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
    int chip;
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
        if (!playing && sys.rst_n && start_written()) begin
          playing = 1;
          chip = 0;
          chip0_cycle = sys.cycle + 1;
          $display("INFO case %s START accepted in cycle %0d, chip 0 in cycle %0d", tc.name, sys.cycle, chip0_cycle);
        end
        if (playing) drive_chip();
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

    function new(virtual cuwb_axis_if vif, tb_case tc);
      this.vif = vif;
      this.tc = tc;
      rng = new(tc.seed ^ 32'h5757_0001);
    endfunction

    // TVALID stays high until the beat is taken, so only the start of a beat is random.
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
        if (vif.tvalid && vif.tready) beat++;
        if (vif.tvalid && !vif.tready) continue;
        if (enabled && beat < tc.sts_data.size() && (beat_limit < 0 || beat < beat_limit) &&
            !rng.chance(tc.sts_stall_pct)) begin
          vif.tvalid <= 1'b1;
          vif.tdata <= tc.sts_data[beat];
          vif.tlast <= tc.sts_last[beat];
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

  class sts_monitor;
    virtual cuwb_axis_if vif;
    virtual cuwb_sys_if sys;
    tb_case tc;
    tb_scoreboard sb;
    int accepted;
    bit allow_ready;

    function new(virtual cuwb_axis_if vif, virtual cuwb_sys_if sys, tb_case tc, tb_scoreboard sb);
      this.vif = vif;
      this.sys = sys;
      this.tc = tc;
      this.sb = sb;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!sys.rst_n && vif.tready !== 1'b0) sb.check_bit("o_sts_tready low in reset", 1'b0, vif.tready);
        if (sys.rst_n && !allow_ready && vif.tready === 1'b1)
          sb.check_bit("o_sts_tready low before START", 1'b0, vif.tready);
        if (sys.rst_n && vif.tvalid && vif.tready) begin
          if (accepted < tc.sts_data.size()) begin
            if (vif.tdata !== tc.sts_data[accepted] || vif.tlast !== tc.sts_last[accepted])
              sb.check($sformatf("polarity beat %0d", accepted), {tc.sts_last[accepted], tc.sts_data[accepted]},
                       {vif.tlast, vif.tdata});
          end
          accepted++;
        end
      end
    endtask
  endclass

  class irq_monitor;
    virtual cuwb_apb_if apb;
    virtual cuwb_adc_if adc;
    virtual cuwb_sys_if sys;
    tb_scoreboard sb;
    longint irq_cycle = -1;
    bit hold_seen;
    bit hold_before_start;
    bit packet_running;

    function new(virtual cuwb_apb_if apb, virtual cuwb_adc_if adc, virtual cuwb_sys_if sys, tb_scoreboard sb);
      this.apb = apb;
      this.adc = adc;
      this.sys = sys;
      this.sb = sb;
    endfunction

    task run();
      forever begin
        @(posedge apb.clk);
        if (!sys.rst_n) begin
          if (apb.pready !== 1'b0) sb.check_bit("o_pready low in reset", 1'b0, apb.pready);
          if (apb.irq !== 1'b0) sb.check_bit("o_irq low in reset", 1'b0, apb.irq);
          if (adc.agc_hold !== 1'b0) sb.check_bit("o_agc_hold low in reset", 1'b0, adc.agc_hold);
          continue;
        end
        if (apb.irq === 1'b1 && irq_cycle < 0 && packet_running) irq_cycle = sys.cycle;
        if (adc.agc_hold === 1'b1) begin
          if (packet_running) hold_seen = 1;
          else hold_before_start = 1;
        end
      end
    endtask
  endclass

  class tb_env;
    tb_case tc;
    virtual cuwb_sys_if sys;
    virtual cuwb_apb_if apb_vif;
    tb_scoreboard sb;
    apb_driver apb;
    adc_driver adc;
    sts_driver sts;
    sts_monitor sts_mon;
    irq_monitor irq_mon;
    cuwb_ref model;

    function new(tb_case tc, virtual cuwb_sys_if sys, virtual cuwb_apb_if apb_vif, virtual cuwb_adc_if adc_vif,
                 virtual cuwb_axis_if axis_vif);
      this.tc = tc;
      this.sys = sys;
      this.apb_vif = apb_vif;
      sb = new(tc, sys);
      apb = new(apb_vif, sys, sb);
      adc = new(adc_vif, apb_vif, sys, tc);
      sts = new(axis_vif, tc);
      sts_mon = new(axis_vif, sys, tc, sb);
      irq_mon = new(apb_vif, adc_vif, sys, sb);
      model = new(tc, sb);
    endfunction

    // Monitors are cleared at the end, because the edge that starts the reset
    // still shows the outputs of the packet that was running.
    task reset(int cycles);
      adc.stop();
      sts.restart();
      apb.idle();
      sys.rst_n <= 1'b0;
      repeat (cycles) @(posedge sys.clk);
      sts_mon.accepted = 0;
      sts_mon.allow_ready = 0;
      irq_mon.packet_running = 0;
      irq_mon.irq_cycle = -1;
      irq_mon.hold_seen = 0;
      irq_mon.hold_before_start = 0;
      sys.rst_n <= 1'b1;
    endtask

    task after_reset();
      logic [31:0] data;

      // identity, read from the first cycle after reset
      apb.read(REG_ID, data);
      sb.check("ID", ID_VALUE, data);
      apb.read(REG_VERSION, data);
      sb.check("VERSION", VERSION_VALUE, data);

      apb.read(REG_STATUS, data);
      sb.check("STATUS after reset", 32'h1 << STATUS_FLUSH_REQ, data);
      apb.read(REG_EVENTS, data);
      sb.check("EVENTS after reset", 0, data);

      // errors leave state alone
      apb.read(REG_UNMAPPED, data, 1);
      apb.write(REG_ID, 32'hFFFF_FFFF, 1);
      apb.read(REG_ID, data);
      sb.check("ID after write", ID_VALUE, data);

      // system time of the setup cycle, 128 per cycle from zero after reset
      apb.read(REG_SYSTIME_LO, data);
      sb.check("SYSTIME_LO", 128 * (sys.cycle - 1), data);
      apb.read(REG_SYSTIME_HI, data);
      sb.check("SYSTIME_HI", 0, data);

      // flush the key unit stream
      apb.write(REG_CTRL, CTRL_FLUSH);
      apb.read(REG_STATUS, data);
      sb.check("STATUS after flush", 0, data);
    endtask

    task program_and_start(bit first = 0);
      logic [31:0] data;

      foreach (tc.reg_addr[i]) apb.write(tc.reg_addr[i][11:0], tc.reg_data[i]);
      if (first && tc.first_packet == "rx_timeout") apb.write(REG_RX_TIMEOUT, tc.error_rx_timeout);
      if (first && tc.first_packet == "underrun") sts.beat_limit = tc.error_beats;
      sts.enabled = 1;
      sts_mon.allow_ready = 1;
      irq_mon.packet_running = 1;
      apb.write(REG_CTRL, CTRL_START);

      // busy, and the window refused
      apb.read(REG_STATUS, data);
      sb.check("STATUS BUSY and PHASE after START", 32'h3, data & 32'hF);
      apb.read(REG_CIR_WIN, data, 1);
      sb.check("CIR window data while busy", 0, data);

      // only the programmed set changes, so the packet must not see these
      if (tc.write_during_packet != 0)
        foreach (tc.reg_addr[i])
          if (tc.reg_addr[i] != REG_IRQ_EN) apb.write(tc.reg_addr[i][11:0], ~tc.reg_data[i]);
    endtask

    // A first packet that ends in an error, then the firmware recovery that
    // must leave the next packet exact.
    task error_packet();
      logic [31:0] events;
      logic [31:0] status;
      logic [31:0] expected;

      case (tc.first_packet)
        "abort": begin
          while (adc.chip < tc.error_at_chip) @(posedge sys.clk);
          apb.write(REG_CTRL, CTRL_ABORT);
          expected = EV_ABORTED;
        end
        "underrun": expected = EV_UNDERRUN | EV_ABORTED;
        "rx_timeout": expected = EV_RX_TIMEOUT | EV_ABORTED;
        default: begin
          sb.fail("first_packet knob", "abort, underrun or rx_timeout", tc.first_packet);
          return;
        end
      endcase
      wait_packet_end();
      $display("INFO case %s first packet ended at chip %0d", tc.name, adc.chip);

      apb.read(REG_EVENTS, events);
      sb.check($sformatf("EVENTS after %s", tc.first_packet), expected,
               events & ~(EV_PRE_CONFIRM | EV_SFD_MATCH | EV_SFD_TIMEOUT));
      apb.read(REG_STATUS, status);
      sb.check("STATUS BUSY, PHASE and RESULT_VALID after the error", 0, status & 32'h4F);
      apb.write(REG_EVENTS, EV_ALL);

      // the feed drains while the key unit holds back
      if (tc.first_packet == "underrun") begin
        sb.check("STATUS DRAIN after underrun", 1, status[STATUS_DRAIN]);
        apb.write(REG_CTRL, CTRL_START);
        apb.read(REG_EVENTS, events);
        sb.check("EVENTS after START while draining", EV_START_ERR, events);
        apb.read(REG_STATUS, status);
        sb.check("STATUS BUSY after refused START", 0, status[STATUS_BUSY]);
        apb.write(REG_EVENTS, EV_ALL);
      end

      // key unit reset, then flush
      sts.restart();
      sts.beat_limit = -1;
      repeat (2) @(posedge sys.clk);
      sts_mon.accepted = 0;
      irq_mon.packet_running = 0;
      adc.stop();
      apb.write(REG_CTRL, CTRL_FLUSH);
      @(posedge sys.clk);
      sts_mon.allow_ready = 0;
      apb.read(REG_STATUS, status);
      sb.check("STATUS after flush", 0, status);

      apb.write(REG_CNT_FALSE_DET, 0);
      apb.write(REG_CNT_SFD_TO, 0);
      irq_mon.irq_cycle = -1;
      irq_mon.hold_seen = 0;
      program_and_start();
    endtask

    // An error event comes before the abort has finished, and every unit
    // must be idle within 16 cycles of the abort.
    task wait_packet_end();
      longint irq_cycle;
      logic [31:0] status;

      while (apb_vif.irq !== 1'b1) @(posedge sys.clk);
      irq_cycle = sys.cycle;
      do apb.read(REG_STATUS, status); while (status[STATUS_BUSY] && sys.cycle < irq_cycle + 64);
      sb.check_at_most("cycles from the interrupt to BUSY clear", 32, sys.cycle - irq_cycle);
    endtask

    task check_end_of_packet(output logic [31:0] events);
      logic [31:0] status;

      apb.read(REG_EVENTS, events);
      sb.check("EVENTS DONE", EV_DONE, events & EV_DONE);
      sb.check("EVENTS PRE_CONFIRM", EV_PRE_CONFIRM, events & EV_PRE_CONFIRM);
      sb.check("EVENTS SFD_MATCH", EV_SFD_MATCH, events & EV_SFD_MATCH);
      sb.check("EVENTS errors", 0, events & EV_PACKET_ERRORS);

      apb.write(REG_EVENTS, EV_ALL);
      @(posedge sys.clk);
      sb.check_bit("o_irq after EVENTS clear", 1'b0, apb_vif.irq);
      apb.read(REG_EVENTS, status);
      sb.check("EVENTS after clear", 0, status);

      apb.read(REG_STATUS, status);
      sb.check("STATUS BUSY", 0, status[STATUS_BUSY]);
      sb.check("STATUS PHASE", 0, status[3:1]);
      sb.check("STATUS DRAIN", 0, status[STATUS_DRAIN]);
      sb.check("STATUS RESULT_VALID", 1, status[STATUS_RESULT_VALID]);
      sb.check("polarity beats accepted", tc.sts_data.size(), sts_mon.accepted);
      sb.check_bit("o_agc_hold high during the packet", 1'b1, irq_mon.hold_seen);
      sb.check_bit("o_agc_hold low before START", 1'b0, irq_mon.hold_before_start);
      sb.check_bit("o_agc_hold low after DONE", 1'b0, adc.vif.agc_hold);
    endtask

    task compare_results(output logic [63:0] res_ts, output logic [31:0] res_flags);
      logic [31:0] data;

      for (int addr = REG_RES_FLAGS; addr <= REG_RES_LAST; addr += 4) begin
        apb.read(12'(addr), data);
        sb.check($sformatf("result register 0x%03h", addr), model.reg_value(addr), data);
        $display("INFO case %s register 0x%03h = 0x%08h", tc.name, addr, data);
        if (addr == REG_RES_FLAGS) res_flags = data;
        if (addr == REG_RES_TS_LO) res_ts[31:0] = data;
        if (addr == REG_RES_TS_HI) res_ts[63:32] = data;
      end
      apb.read(REG_CNT_FALSE_DET, data);
      sb.check("CNT_FALSE_DET", model.reg_value(REG_CNT_FALSE_DET), data);
      apb.read(REG_CNT_SFD_TO, data);
      sb.check("CNT_SFD_TO", model.reg_value(REG_CNT_SFD_TO), data);
    endtask

    task compare_cir(bit mem, int field, int taps);
      string memory = mem ? "STS" : "preamble";
      logic [31:0] data;
      int mismatches;
      int nonzero;

      for (int page = 0; page * CIR_PAGE_TAPS < taps; page++) begin
        apb.write(REG_CIR_SEL, 32'(mem) | (32'(page) << 2) | (32'(field) << 4));
        for (int k = 0; k < CIR_PAGE_TAPS && page * CIR_PAGE_TAPS + k < taps; k++) begin
          int tap = page * CIR_PAGE_TAPS + k;
          apb.read(12'(REG_CIR_WIN + 4 * k), data);
          if (data != 0) nonzero++;
          sb.checks++;
          if (data !== model.cir_word(mem, field, tap)) begin
            mismatches++;
            if (mismatches <= 8)
              sb.fail($sformatf("%s CIR field %0d tap %0d", memory, field, tap),
                      $sformatf("0x%08h", model.cir_word(mem, field, tap)), $sformatf("0x%08h", data));
            else sb.errors++;
          end
        end
      end
      if (mismatches > 8)
        $display("MISMATCH case %s seed %0d %s CIR field %0d: %0d taps differ in all", tc.name, tc.seed, memory,
                 field, mismatches);
      $display("INFO case %s %s CIR field %0d: %0d of %0d words non-zero", tc.name, memory, field, nonzero, taps);
    endtask

    function void compare_truth(logic [63:0] res_ts, logic [31:0] res_flags);
      longint t0 = 128 * adc.chip0_cycle;
      longint rel = longint'(res_ts[39:0]) - (t0 & 40'hFF_FFFF_FFFF);
      real fp_sample = tc.truth_real("fp_sample");
      real tolerance = 64.0 * FP_TOL_NS / TAP_NS;
      longint last_chip_cycle;

      if (rel >= (longint'(1) << 39)) rel -= longint'(1) << 40;
      if (rel < -(longint'(1) << 39)) rel += longint'(1) << 40;
      sb.check_bit("RES_FLAGS VALID", 1'b1, res_flags[RES_VALID]);
      sb.check_bit("RES_FLAGS NO_FP", 1'b0, res_flags[RES_NO_FP]);
      sb.check_bit("RES_FLAGS INCONSISTENT", 1'b0, res_flags[RES_INCONSISTENT]);
      if (tc.fp_check != 0)
        sb.check_near("first path at the RMARKER in 1/64 sample", 64.0 * fp_sample, real'(rel), tolerance);
      $display("INFO case %s seed %0d first path %.3f samples, measured %.3f, error %.3f ns", tc.name, tc.seed,
               fp_sample, real'(rel) / 64.0, (real'(rel) / 64.0 - fp_sample) * TAP_NS);

      // latency from the arrival of the last STS chip
      last_chip_cycle = adc.chip0_cycle + tc.truth_int("last_sts_chip") + longint'(fp_sample / 2.0) -
                        tc.truth_int("rmarker_chip");
      sb.check_at_most("cycles from the last STS chip to DONE", RESULT_LATENCY_MAX,
                       irq_mon.irq_cycle - last_chip_cycle);
      $display("INFO case %s result latency %0d cycles", tc.name, irq_mon.irq_cycle - last_chip_cycle);
    endfunction

    task run();
      logic [63:0] res_ts;
      logic [31:0] res_flags;
      logic [31:0] events;

      fork
        adc.run();
        sts.run();
        sts_mon.run();
        irq_mon.run();
      join_none

      reset(8);
      after_reset();
      program_and_start(1);
      if (tc.first_packet != "") error_packet();

      // reset in mid-packet, then run the packet again
      if (tc.reset_at_chip > 0) begin
        while (adc.chip < tc.reset_at_chip) @(posedge sys.clk);
        $display("INFO case %s reset at chip %0d", tc.name, adc.chip);
        reset(8);
        after_reset();
        program_and_start();
      end

      wait_packet_end();
      check_end_of_packet(events);

      model.evaluate(128 * adc.chip0_cycle);
      if (!model.ok) return;
      sb.check("EVENTS against the model", model.events(), events);
      compare_results(res_ts, res_flags);
      compare_cir(0, 0, CIR_PRE_TAPS);
      compare_cir(0, 1, CIR_PRE_TAPS);
      sb.check_bit("model knows the STS CIR", 1'b1, model.sts_cir_known());
      if (model.sts_cir_known())
        for (int field = 0; field < 4; field++) compare_cir(1, field, CIR_STS_TAPS);
      if ((events & EV_DONE) != 0) compare_truth(res_ts, res_flags);
    endtask
  endclass

endpackage
