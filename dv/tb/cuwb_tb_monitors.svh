class sts_monitor;
  virtual cuwb_axis_if vif;
  virtual cuwb_sys_if sys;
  tb_case tc;
  tb_scoreboard sb;
  sts_driver source;
  int accepted;
  int index;
  bit allow_ready;
  bit tlast_taken;

  function new(virtual cuwb_axis_if vif, virtual cuwb_sys_if sys, tb_case tc, tb_scoreboard sb,
               sts_driver source);
    this.vif = vif;
    this.sys = sys;
    this.tc = tc;
    this.sb = sb;
    this.source = source;
  endfunction

  // The feed is closed from the cycle after TLAST until the next START.
  task run();
    forever begin
      @(posedge vif.clk);
      if (!sys.rst_n && vif.tready !== 1'b0) sb.check_bit("o_sts_tready low in reset", 1'b0, vif.tready);
      if (sys.rst_n && !allow_ready && vif.tready === 1'b1)
        sb.check_bit("o_sts_tready low outside a packet or drain", 1'b0, vif.tready);
      if (sys.rst_n && vif.tvalid && vif.tready) begin
        if (vif.tdata !== source.beat_data(index) || vif.tlast !== source.beat_last(index))
          sb.check($sformatf("polarity beat %0d", index), {source.beat_last(index), source.beat_data(index)},
                   {vif.tlast, vif.tdata});
        accepted++;
        index = vif.tlast ? 0 : index + 1;
        if (vif.tlast) begin
          allow_ready = 0;
          tlast_taken = 1;
        end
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
