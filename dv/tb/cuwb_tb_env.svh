class tb_env;
  tb_case tc;
  virtual cuwb_sys_if sys;
  virtual cuwb_apb_if apb_vif;
  virtual cuwb_axis_if axis_vif;
  tb_scoreboard sb;
  apb_driver apb;
  adc_driver adc;
  sts_driver sts;
  sts_monitor sts_mon;
  irq_monitor irq_mon;
  cuwb_ref model;
  tb_coverage cov;

  // packet timeline from the model, in cycles after cycle A
  longint confirm_at = -1;
  longint match_at = -1;
  longint done_at = -1;
  longint segment_first[4];
  longint segment_last[4];
  bit flush_with_start;
  logic [23:0] res_freq;

  function new(tb_case tc, virtual cuwb_sys_if sys, virtual cuwb_apb_if apb_vif, virtual cuwb_adc_if adc_vif,
               virtual cuwb_axis_if axis_vif);
    this.tc = tc;
    this.sys = sys;
    this.apb_vif = apb_vif;
    this.axis_vif = axis_vif;
    sb = new(tc, sys);
    apb = new(apb_vif, sys, sb);
    adc = new(adc_vif, apb_vif, sys, tc);
    sts = new(axis_vif, tc);
    sts_mon = new(axis_vif, sys, tc, sb, sts);
    irq_mon = new(apb_vif, adc_vif, sys, sb);
    model = new(tc, sb);
    cov = new();
    apb.rng = new(tc.seed ^ 32'hA9B0_1D1E);
    apb.idle_max = tc.apb_idle_max;
  endfunction

  function longint arm_cycle();
    return adc.chip0_cycle - 1;
  endfunction

  function longint t0();
    return 128 * adc.chip0_cycle;
  endfunction

  // Monitors are cleared at the end, because the edge that starts the reset
  // still shows the outputs of the packet that was running. With
  // keep_stream the key unit is not reset and goes on offering its words.
  task reset(int cycles, bit keep_stream = 0);
    apb.idle();
    enter_reset(keep_stream);
    repeat (cycles) @(posedge sys.clk);
    leave_reset(keep_stream);
  endtask

  function void enter_reset(bit keep_stream);
    adc.stop();
    adc.arm_expected = 0;
    if (!keep_stream) sts.restart();
    sys.rst_n <= 1'b0;
  endfunction

  function void leave_reset(bit keep_stream);
    sts_mon.accepted = 0;
    if (!keep_stream) sts_mon.index = 0;
    sts_mon.allow_ready = 0;
    irq_mon.packet_running = 0;
    irq_mon.irq_cycle = -1;
    irq_mon.hold_seen = 0;
    irq_mon.hold_before_start = 0;
    sys.rst_n <= 1'b1;
  endfunction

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

  // the key unit starts again from the first word of a packet
  task key_unit_reset();
    sts.restart();
    repeat (2) @(posedge sys.clk);
    sts_mon.accepted = 0;
    sts_mon.index = 0;
  endtask

  task program_and_start(bit first = 0);
    logic [31:0] data;
    bit window_err;

    foreach (tc.reg_addr[i]) apb.write(tc.reg_addr[i][11:0], tc.reg_data[i]);
    if (first && tc.first_packet == "rx_timeout") apb.write(REG_RX_TIMEOUT, tc.error_rx_timeout);
    if (first && tc.first_packet == "underrun") sts.beat_limit = tc.error_beats;

    // A drain goes on until the FLUSH that comes with this START takes
    // effect in cycle A+1, so the key unit starts only after the write.
    sts.enabled = !flush_with_start;
    sts_mon.allow_ready = 1;
    sts_mon.tlast_taken = 0;
    sts_mon.accepted = 0;
    irq_mon.packet_running = 1;
    irq_mon.irq_cycle = -1;
    irq_mon.hold_seen = 0;
    adc.arm_expected = 1;
    apb.write(REG_CTRL, flush_with_start ? CTRL_FLUSH | CTRL_START : CTRL_START);
    sts.enabled = 1;
    flush_with_start = 0;

    // busy, the old result cleared, and the window refused
    apb.read(REG_STATUS, data);
    sb.check("STATUS BUSY and PHASE after START", 32'h3, data & 32'hF);
    apb.read(REG_RES_FLAGS, data);
    sb.check("RES_FLAGS after START", 0, data);
    apb.transfer(1'b0, REG_CIR_WIN, 32'h0, data, window_err);

    // A TLAST on one of the first beats can end the packet before this
    // read, and then the window answers as for an idle block.
    if (window_err || !sts_mon.tlast_taken) begin
      sb.check_bit("pslverr on read of the CIR window while busy", 1'b1, window_err);
      sb.check("CIR window data while busy", 0, data);
      sb.check("CIR window read while busy completes without wait state", 1, apb.last_waited);
    end else begin
      apb.read(REG_STATUS, data);
      sb.check("STATUS BUSY after an early TLAST and a window read without PSLVERR", 0, data[STATUS_BUSY]);
    end
    if (window_err) cov.flagged(4);
    cov.configuration(tc.programmed(REG_PRE_CFG, 32'h047F), tc.programmed(REG_SFD_CFG, 32'h0100_8008),
                      tc.programmed(REG_STS_CFG, 32'h2000_1000), tc.programmed(REG_STS_GAP, 0));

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
             events & ~(EV_PRE_CONFIRM | EV_SFD_MATCH | EV_SFD_TIMEOUT | EV_PRE_LOSS));
    apb.read(REG_STATUS, status);
    sb.check("STATUS BUSY, PHASE and RESULT_VALID after the error", 0, status & 32'h4F);
    if (tc.first_packet == "underrun") cov.ended(END_UNDERRUN);
    if (tc.first_packet == "rx_timeout") cov.ended(END_RX_TIMEOUT);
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
    sts.beat_limit = -1;
    key_unit_reset();
    irq_mon.packet_running = 0;
    adc.stop();
    apb.write(REG_CTRL, CTRL_FLUSH);
    @(posedge sys.clk);
    sts_mon.allow_ready = 0;
    apb.read(REG_STATUS, status);
    sb.check("STATUS after flush", 0, status);

    apb.write(REG_CNT_FALSE_DET, 0);
    apb.write(REG_CNT_SFD_TO, 0);
    apb.write(REG_CNT_PRE_LOSS, 0);
    program_and_start();
  endtask

  // An error event comes before the abort has finished, and every unit
  // must be idle within 16 cycles of the abort.
  task wait_packet_end();
    longint irq_cycle;
    logic [31:0] status;

    // a clear that has just completed shows on o_irq one cycle later
    @(posedge sys.clk);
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
    int unsigned values[17];

    for (int addr = REG_RES_FLAGS; addr <= REG_RES_LAST; addr += 4) begin
      apb.read(12'(addr), data);
      values[(addr - REG_RES_FLAGS) / 4] = data;
      sb.check($sformatf("result register 0x%03h", addr), model.reg_value(addr), data);
      $display("INFO case %s register 0x%03h = 0x%08h", tc.name, addr, data);
      if (addr == REG_RES_FLAGS) res_flags = data;
      if (addr == REG_RES_TS_LO) res_ts[31:0] = data;
      if (addr == REG_RES_TS_HI) res_ts[63:32] = data;
      if (addr == REG_RES_FREQ) res_freq = data[23:0];
    end
    apb.read(REG_CNT_FALSE_DET, data);
    sb.check("CNT_FALSE_DET", model.reg_value(REG_CNT_FALSE_DET), data);
    apb.read(REG_CNT_PRE_LOSS, data);
    sb.check("CNT_PRE_LOSS", model.reg_value(REG_CNT_PRE_LOSS), data);
    apb.read(REG_CNT_SFD_TO, data);
    sb.check("CNT_SFD_TO", model.reg_value(REG_CNT_SFD_TO), data);
    cov.result(values);
    if (data != 0) cov.flagged(2);
    // the model names the conditions, and the flag itself is checked above
    if (model.scalar(SCALAR_CONS_CAUSES) == 4) cov.flagged(5);
    if (model.scalar(SCALAR_CONS_CAUSES) == 8) cov.flagged(6);
  endtask

  // packet end for the cover points
  function void cover_outcome(logic [31:0] events, logic [31:0] res_flags);
    if ((events & EV_SFD_TIMEOUT) != 0) cov.flagged(2);
    if ((events & EV_RX_TIMEOUT) != 0) cov.ended(END_RX_TIMEOUT);
    else if ((events & EV_ADC_GAP) != 0) cov.ended(END_ADC_GAP);
    else if ((events & EV_DONE) != 0) cov.ended(res_flags[RES_NO_FP] ? END_NO_FP : END_RESULT);
  endfunction

  // A random packet may end in any way, so the model decides the events,
  // the status and whether there is a CIR to compare.
  task random_end();
    logic [31:0] events;
    logic [31:0] status;
    logic [63:0] res_ts;
    logic [31:0] res_flags;
    int unsigned words[4][];

    apb.read(REG_EVENTS, events);
    apb.read(REG_STATUS, status);
    model.evaluate(t0());
    if (!model.ok) return;
    sb.check("EVENTS against the model", model.events(), events);
    sb.check("STATUS BUSY, PHASE and RESULT_VALID", model.reg_value(REG_STATUS) & 32'h4F, status & 32'h4F);
    compare_results(res_ts, res_flags);
    if ((events & EV_DONE) != 0) begin
      sb.check("polarity beats accepted", tc.sts_data.size(), sts_mon.accepted);
      compare_cir(0, 0, CIR_PRE_TAPS, words[0]);
      compare_cir(0, 1, CIR_PRE_TAPS, words[0]);
      sb.check_bit("model knows the STS CIR", 1'b1, model.sts_cir_known());
      if (model.sts_cir_known())
        for (int field = 0; field < 4; field++) compare_cir(1, field, CIR_STS_TAPS, words[field]);
      if (res_flags[RES_VALID] && !res_flags[RES_NO_FP])
        $display("INFO case %s first path %.3f samples, measured %.3f", tc.name, tc.truth_real("fp_sample"),
                 real'(longint'(res_ts[39:0]) - (t0() & 40'hFF_FFFF_FFFF)) / 64.0);
    end
    cover_outcome(events, res_flags);
    $display("INFO case %s ended with EVENTS 0x%03h RES_FLAGS 0x%08h", tc.name, events, res_flags);
  endtask

  // A packet that must not confirm ends at the receive timeout. The model
  // gives the counters and the preamble CIR that it leaves.
  task no_confirm_end();
    logic [31:0] events;
    logic [31:0] status;
    logic [63:0] res_ts;
    logic [31:0] res_flags;
    int unsigned words[];

    apb.read(REG_EVENTS, events);
    apb.read(REG_STATUS, status);
    sb.check("EVENTS PRE_CONFIRM", 0, events & EV_PRE_CONFIRM);
    sb.check("EVENTS DONE", 0, events & EV_DONE);
    sb.check("EVENTS RX_TIMEOUT and ABORTED", EV_RX_TIMEOUT | EV_ABORTED, events & (EV_RX_TIMEOUT | EV_ABORTED));
    model.evaluate(t0());
    if (!model.ok) return;
    sb.check("EVENTS against the model", model.events(), events);
    sb.check("STATUS BUSY, PHASE and RESULT_VALID", model.reg_value(REG_STATUS) & 32'h4F, status & 32'h4F);
    compare_results(res_ts, res_flags);
    compare_cir(0, 0, CIR_PRE_TAPS, words);
    compare_cir(0, 1, CIR_PRE_TAPS, words);
    cover_outcome(events, res_flags);
    $display("INFO case %s ended with EVENTS 0x%03h", tc.name, events);
  endtask

  task compare_cir(bit mem, int field, int taps, ref int unsigned words[]);
    string memory = mem ? "STS" : "preamble";
    logic [31:0] data;
    int mismatches;
    int nonzero;

    words = new[taps];
    for (int page = 0; page * CIR_PAGE_TAPS < taps; page++) begin
      apb.write(REG_CIR_SEL, 32'(mem) | (32'(page) << 2) | (32'(field) << 4));
      for (int k = 0; k < CIR_PAGE_TAPS && page * CIR_PAGE_TAPS + k < taps; k++) begin
        int tap = page * CIR_PAGE_TAPS + k;
        apb.read(12'(REG_CIR_WIN + 4 * k), data);
        words[tap] = data;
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

  // the STS taps as read from the design, for the CIR bound of the accuracy runs
  function void dump_sts_cir(int unsigned words[4][]);
    int fd;
    if (tc.cir_dump == "") return;
    fd = $fopen(tc.cir_dump, "w");
    if (fd == 0) begin
      sb.fail("CIR dump", $sformatf("%s opened", tc.cir_dump), "open failed");
      return;
    end
    for (int tap = 0; tap < CIR_STS_TAPS; tap++)
      $fdisplay(fd, "sts %0d %0d %0d %0d %0d", tap, int'(words[0][tap]), int'(words[1][tap]), words[2][tap],
                words[3][tap]);
    $fclose(fd);
  endfunction

  function void compare_truth(logic [63:0] res_ts, logic [31:0] res_flags);
    longint t0 = 128 * adc.chip0_cycle;
    longint rel = longint'(res_ts[39:0]) - (t0 & 40'hFF_FFFF_FFFF);
    real fp_sample = tc.truth_real("fp_sample");
    real tolerance = 64.0 * FP_TOL_NS / TAP_NS;
    longint last_chip_cycle;

    if (rel >= (longint'(1) << 39)) rel -= longint'(1) << 40;
    if (rel < -(longint'(1) << 39)) rel += longint'(1) << 40;
    sb.check_bit("RES_FLAGS VALID", 1'b1, res_flags[RES_VALID]);
    sb.check_bit("RES_FLAGS NO_FP", tc.expect_no_fp != 0, res_flags[RES_NO_FP]);
    sb.check_bit("RES_FLAGS INCONSISTENT", tc.expect_inconsistent != 0, res_flags[RES_INCONSISTENT]);
    if (tc.expect_pre_none >= 0)
      sb.check_bit("RES_FLAGS PRE_NONE", tc.expect_pre_none != 0, res_flags[RES_PRE_NONE]);
    if (tc.fp_check != 0 && tc.expect_no_fp == 0)
      sb.check_near("first path at the RMARKER in 1/64 sample", 64.0 * fp_sample, real'(rel), tolerance);
    $display("INFO case %s seed %0d first path %.3f samples, measured %.3f, error %.3f ns", tc.name, tc.seed,
             fp_sample, real'(rel) / 64.0, (real'(rel) / 64.0 - fp_sample) * TAP_NS);

    // frequency against the channel, where the preamble meets the stated limit
    if (tc.truth.exists("freq_tol")) begin
      sb.check_near("RES_FREQ against the true offset", tc.truth_real("freq_inc"), real'(signed'(res_freq)),
                    tc.truth_real("freq_tol"));
      $display("INFO case %s seed %0d RES_FREQ %0d, true offset %.2f", tc.name, tc.seed, signed'(res_freq),
               tc.truth_real("freq_inc"));
    end

    // latency from the arrival of the last STS chip
    last_chip_cycle = adc.chip0_cycle + tc.truth_int("last_sts_chip") + longint'(fp_sample / 2.0) -
                      tc.truth_int("rmarker_chip");
    sb.check_at_most("cycles from the last STS chip to DONE", RESULT_LATENCY_MAX,
                     irq_mon.irq_cycle - last_chip_cycle);
    $display("INFO case %s result latency %0d cycles", tc.name, irq_mon.irq_cycle - last_chip_cycle);
  endfunction

  // Phase boundaries of the packet, from the model with the testbench's
  // own stimulus. A timeline that is not known fails every step using it.
  function void timeline();
    int count;

    model.evaluate(0);
    if (!model.ok) return;
    confirm_at = model.scalar(SCALAR_CONFIRM_CYCLE);
    match_at = model.scalar(SCALAR_MATCH_CYCLE);
    done_at = model.scalar(SCALAR_DONE_CYCLE);
    foreach (segment_first[s]) begin
      segment_first[s] = -1;
      segment_last[s] = -1;
    end
    count = model.pulse_count();
    for (int i = 0; i < count; i++) begin
      longint cycle = model.pulse(i, 0);
      int s = int'(model.pulse(i, 1));
      if (s < 0 || s > 3) continue;
      if (segment_first[s] < 0) segment_first[s] = cycle;
      segment_last[s] = cycle;
    end
    $display("INFO case %s timeline confirm %0d match %0d segment 0 %0d to %0d done %0d", tc.name, confirm_at,
             match_at, segment_first[0], segment_last[0], done_at);
  endfunction

  // A point is a phase name or a model event with an optional offset
  // (seg1, done-1), or a plain cycle count after cycle A.
  function longint point_cycle(string point, output int phase);
    string name = point;
    longint offset = 0;
    longint base = -1;

    phase = -1;
    for (int i = 1; i < point.len(); i++)
      if (point.substr(i, i) == "+" || point.substr(i, i) == "-") begin
        name = point.substr(0, i - 1);
        offset = point.substr(i + 1, point.len() - 1).atoi();
        if (point.substr(i, i) == "-") offset = -offset;
        break;
      end
    case (name)
      "acq": begin
        base = confirm_at / 2;
        phase = PHASE_ACQ;
      end
      "sfd": begin
        base = (confirm_at + match_at) / 2;
        phase = PHASE_SFD;
      end
      "seg0", "seg1", "seg2", "seg3": begin
        int s = name.substr(3, 3).atoi();
        if (segment_first[s] >= 0) base = (segment_first[s] + segment_last[s]) / 2;
        phase = PHASE_STS;
      end
      "result": begin
        base = done_at - 8;
        phase = PHASE_RESULT;
      end
      "confirm": base = confirm_at;
      "match": base = match_at;
      "done": base = done_at;
      default: base = name.atoi();
    endcase
    if (offset != 0) phase = -1;
    if (base < 0 || confirm_at < 0 || done_at < 0) begin
      sb.fail($sformatf("point %s", point), "a known cycle", "no timeline");
      return -1;
    end
    return base + offset;
  endfunction

  // check the phase a few cycles ahead of the action, then wait for it
  task reach(longint cycle, int phase);
    logic [31:0] status;
    if (phase > 0) begin
      while (sys.cycle + 1 < arm_cycle() + cycle - 3) @(posedge sys.clk);
      apb.timed = 1;
      apb.read(REG_STATUS, status);
      apb.timed = 0;
      sb.check("STATUS PHASE ahead of the action", phase, status[3:1]);
    end
  endtask

  // BUSY must clear at the latest 17 cycles after the abort pulse, which
  // follows the setup cycle of the request by one.
  task wait_abort_end(longint request);
    logic [31:0] status;
    do begin
      apb.read(REG_STATUS, status);
      if (status[STATUS_BUSY] && apb.last_setup >= request + ABORT_BUSY_MAX)
        sb.fail("STATUS BUSY after the abort", $sformatf("clear from cycle %0d", request + ABORT_BUSY_MAX),
                $sformatf("set in cycle %0d", apb.last_setup));
    end while (status[STATUS_BUSY] && apb.last_setup < request + 64);
  endtask

  // stale words of the old packet are discarded up to its TLAST
  task wait_drain_end();
    logic [31:0] status;
    longint limit = sys.cycle + 64 * longint'(tc.sts_data.size()) + 1000;
    do apb.read(REG_STATUS, status); while (status[STATUS_DRAIN] && sys.cycle < limit);
    sb.check("STATUS DRAIN after the stale words", 0, status[STATUS_DRAIN]);
    sb.check_bit("TLAST of the stale words taken", 1'b1, sts_mon.tlast_taken);
  endtask

  // the model counts from zero in every packet
  task end_of_step();
    apb.write(REG_EVENTS, EV_ALL);
    apb.write(REG_CNT_FALSE_DET, 0);
    apb.write(REG_CNT_SFD_TO, 0);
    apb.write(REG_CNT_PRE_LOSS, 0);
    adc.stop();
    irq_mon.packet_running = 0;
    sb.step = "";
  endtask

  // results and events of a packet that ran to DONE, against the model
  task finish_packet(int unsigned extra_events, int unsigned cleared_events, int beats);
    logic [31:0] events;
    logic [31:0] status;
    logic [63:0] res_ts;
    logic [31:0] res_flags;

    wait_packet_end();
    apb.read(REG_EVENTS, events);
    apb.read(REG_STATUS, status);
    model.evaluate(t0());
    if (!model.ok) return;
    sb.check("EVENTS against the model", (model.events() | extra_events) & ~cleared_events, events);
    sb.check("STATUS after DONE", 32'h1 << STATUS_RESULT_VALID, status);

    // DONE is set at the end of commit, one cycle after the first-path result
    sb.check("o_irq from DONE, cycles after A", model.scalar(SCALAR_DONE_CYCLE) + 2, irq_mon.irq_cycle - arm_cycle());
    sb.check("polarity beats accepted", beats, sts_mon.accepted);
    compare_results(res_ts, res_flags);
    cover_outcome(events, res_flags);
  endtask

  // An abort request in the given cycle. The model runs the same packet
  // with ABORT written in that cycle, so it decides whether the result
  // completes first.
  task abort_step(string point, bit with_start, string recovery);
    logic [31:0] events;
    logic [31:0] status;
    logic [63:0] res_ts;
    logic [31:0] res_flags;
    longint cycle;
    longint request;
    bit draining;
    int phase;

    program_and_start();
    cycle = point_cycle(point, phase);
    if (cycle < 0) return;
    reach(cycle, phase);
    apb.write_at(arm_cycle() + cycle, REG_CTRL, with_start ? CTRL_START | CTRL_ABORT : CTRL_ABORT);
    request = apb.last_setup;
    wait_abort_end(request);

    // the drain ends in the cycle after TLAST is taken
    apb.read(REG_EVENTS, events);
    draining = !sts_mon.tlast_taken;
    apb.read(REG_STATUS, status);
    model.evaluate_abort(t0(), int'(request - arm_cycle()));
    if (!model.ok) return;
    $display("INFO case %s ABORT in cycle A+%0d, EVENTS 0x%03h", tc.name, request - arm_cycle(), events);
    sb.check("EVENTS against the model", model.events(), events);
    sb.check("STATUS BUSY, PHASE and RESULT_VALID", model.reg_value(REG_STATUS) & 32'h4F, status & 32'h4F);
    sb.check("STATUS DRAIN", draining, status[STATUS_DRAIN]);
    compare_results(res_ts, res_flags);
    sb.check_bit("o_agc_hold low after the abort", 1'b0, adc.vif.agc_hold);
    if (phase > 0 && (events & EV_ABORTED) != 0) cov.ended(packet_end_e'(END_ABORT_ACQ + phase - 1));

    if (recovery == "flush") begin
      key_unit_reset();
      apb.write(REG_CTRL, CTRL_FLUSH);
      @(posedge sys.clk);
      sts_mon.allow_ready = 0;
      apb.read(REG_STATUS, status);
      sb.check("STATUS after FLUSH", status & 32'h40, status);
    end else if (draining) wait_drain_end();
    end_of_step();
  endtask

  // Reset in mid-packet while the key unit goes on offering the old
  // packet's words, including in the first cycle after reset. A point past
  // DONE resets an idle block once the packet has been checked.
  task reset_step(string point, string recovery, int width);
    logic [31:0] data;
    longint cycle;
    int phase;

    program_and_start();
    cycle = point_cycle(point, phase);
    if (cycle < 0) return;
    reach(cycle, phase);
    if (cycle > done_at + 2) begin
      finish_packet(0, 0, tc.sts_data.size());
      if (sys.cycle + 1 > arm_cycle() + cycle)
        sb.fail("reset scheduled", $sformatf("cycle A+%0d", cycle),
                $sformatf("bus busy until A+%0d", sys.cycle + 1 - arm_cycle()));
    end
    while (sys.cycle + 1 < arm_cycle() + cycle) @(posedge sys.clk);
    $display("INFO case %s reset from the clock edge at %0t, width %0d", tc.name, $time, width);
    reset(width, 1);
    if (phase > 0) cov.ended(packet_end_e'(END_RESET_ACQ + phase - 1));

    apb.read(REG_ID, data);
    sb.check("ID in the first cycle after reset", ID_VALUE, data);
    sb.check("ID read in the first cycle after reset without wait state", 1, apb.last_waited);
    sb.check_bit("key unit offering a beat after reset", 1'b1, axis_vif.tvalid);
    apb.read(REG_STATUS, data);
    sb.check("STATUS after reset", 32'h1 << STATUS_FLUSH_REQ, data);
    apb.read(REG_EVENTS, data);
    sb.check("EVENTS after reset", 0, data);
    apb.read(REG_RES_FLAGS, data);
    sb.check("RES_FLAGS after reset", 0, data);

    // START refused until FLUSH
    apb.write(REG_CTRL, CTRL_START);
    apb.read(REG_EVENTS, data);
    sb.check("EVENTS after START with FLUSH_REQ set", EV_START_ERR, data);
    apb.read(REG_STATUS, data);
    sb.check("STATUS after the refused START", 32'h1 << STATUS_FLUSH_REQ, data);
    apb.write(REG_EVENTS, EV_ALL);
    sb.check("polarity beats accepted after reset", 0, sts_mon.accepted);

    key_unit_reset();
    if (recovery == "flushstart") flush_with_start = 1;
    else begin
      apb.write(REG_CTRL, CTRL_FLUSH);
      apb.read(REG_STATUS, data);
      sb.check("STATUS after FLUSH", 0, data);
    end
    sb.step = "";
  endtask

  // Errors of the polarity stream, each ending a packet. The stale words
  // that follow are discarded by the feed, so the next packet starts
  // without FLUSH unless the firmware had to reset the key unit.
  task stream_step(string action, string arg);
    logic [31:0] events;
    logic [31:0] status;
    bit draining;
    int value = arg.atoi();

    case (action)
      "tlastearly": sts.tlast_beat = value;
      "underrun": sts.beat_limit = value;
      "tlastlate": sts.tlast_beat = tc.sts_data.size() - 1 + value;
      default: ;
    endcase
    if (action == "rxtimeout") begin
      tc.reg_data.push_back(value);
      tc.reg_addr.push_back(REG_RX_TIMEOUT);
      program_and_start();
      void'(tc.reg_data.pop_back());
      void'(tc.reg_addr.pop_back());
    end else program_and_start();
    if (action == "adcgap") begin
      int phase;
      longint cycle = point_cycle(arg, phase);
      adc.gap_at_chip = int'(cycle) - 1;
    end

    // a late TLAST completes the packet
    if (action == "tlastlate") begin
      finish_packet(EV_LENGTH, 0, tc.sts_data.size() + value);
      cov.ended(END_TLAST_LATE);
      sts.tlast_beat = -1;
      end_of_step();
      return;
    end

    wait_packet_end();
    apb.read(REG_EVENTS, events);
    draining = !sts_mon.tlast_taken;
    apb.read(REG_STATUS, status);
    case (action)
      "tlastearly", "underrun": sb.check("EVENTS UNDERRUN, ABORTED, DONE", EV_UNDERRUN | EV_ABORTED,
                                         events & (EV_UNDERRUN | EV_ABORTED | EV_DONE));
      "rxtimeout": begin
        sb.check("EVENTS RX_TIMEOUT, ABORTED, DONE", EV_RX_TIMEOUT | EV_ABORTED,
                 events & (EV_RX_TIMEOUT | EV_ABORTED | EV_DONE));
        sb.check("o_irq from RX_TIMEOUT, cycles after A", 3 + 256 * value, irq_mon.irq_cycle - arm_cycle());
      end
      "adcgap": sb.check("EVENTS ADC_GAP, ABORTED, DONE", EV_ADC_GAP | EV_ABORTED,
                         events & (EV_ADC_GAP | EV_ABORTED | EV_DONE));
      default: sb.fail("stream step", "tlastearly, tlastlate, underrun, rxtimeout or adcgap", action);
    endcase
    sb.check("EVENTS other errors", 0, events & EV_PACKET_ERRORS & ~(EV_UNDERRUN | EV_ABORTED | EV_RX_TIMEOUT |
                                                                        EV_ADC_GAP | EV_SFD_TIMEOUT));
    sb.check("STATUS BUSY, PHASE and RESULT_VALID", 0, status & 32'h4F);
    sb.check("STATUS DRAIN", draining, status[STATUS_DRAIN]);
    apb.write(REG_EVENTS, EV_ALL);
    case (action)
      "tlastearly": cov.ended(END_TLAST_EARLY);
      "underrun": cov.ended(END_UNDERRUN);
      "rxtimeout": cov.ended(END_RX_TIMEOUT);
      default: cov.ended(END_ADC_GAP);
    endcase

    if (action == "tlastearly") begin
      sts.tlast_beat = -1;
      sb.check("polarity beats accepted", value + 1, sts_mon.accepted);
    end else if (action == "underrun") begin
      // the key unit holds back, so the drain needs the firmware
      apb.write(REG_CTRL, CTRL_START);
      apb.read(REG_EVENTS, events);
      sb.check("EVENTS after START while draining", EV_START_ERR, events);
      apb.read(REG_STATUS, status);
      sb.check("STATUS after the refused START", 32'h1 << STATUS_DRAIN, status);
      sts.beat_limit = -1;
      key_unit_reset();
      flush_with_start = 1;
    end else wait_drain_end();
    end_of_step();
  endtask

  // Requests that meet in the packet controller.
  task request_step(string action, string arg);
    logic [31:0] data;
    longint cycle;
    int phase;

    case (action)
      // START while busy is refused and the packet goes on
      "startbusy": begin
        program_and_start();
        cycle = point_cycle(arg, phase);
        if (cycle < 0) return;
        reach(cycle, phase);
        apb.write_at(arm_cycle() + cycle, REG_CTRL, CTRL_START);
        apb.read(REG_EVENTS, data);
        sb.check("EVENTS START_ERR, CFG_ERR, ABORTED", EV_START_ERR, data & (EV_START_ERR | EV_CFG_ERR | EV_ABORTED));
        apb.read(REG_STATUS, data);
        sb.check("STATUS BUSY after START while busy", 1, data[STATUS_BUSY]);
        apb.write(REG_EVENTS, EV_START_ERR);
        @(posedge sys.clk);
        irq_mon.irq_cycle = -1;
        finish_packet(0, EV_START_ERR, tc.sts_data.size());
      end

      // FLUSH only ends a drain, so the packet goes on untouched
      "flushbusy": begin
        program_and_start();
        cycle = point_cycle(arg, phase);
        if (cycle < 0) return;
        reach(cycle, phase);
        apb.write_at(arm_cycle() + cycle, REG_CTRL, CTRL_FLUSH);
        finish_packet(0, 0, tc.sts_data.size());
      end

      // an invalid configuration written during a packet meets the next START
      "cfgnext": begin
        int unsigned sts_cfg = tc.programmed(REG_STS_CFG, 32'h2000_1000);
        program_and_start();
        cycle = point_cycle(arg, phase);
        if (cycle < 0) return;
        reach(cycle, phase);
        apb.write_at(arm_cycle() + cycle, REG_STS_CFG, sts_cfg & ~32'h0001_FF00);
        apb.write(REG_STS_GAP, 32'h4);
        finish_packet(0, 0, tc.sts_data.size());
        apb.write(REG_EVENTS, EV_ALL);
        apb.write(REG_CTRL, CTRL_START);
        apb.read(REG_EVENTS, data);
        sb.check("EVENTS after START with the configuration written during the packet", EV_CFG_ERR, data);
        apb.read(REG_STATUS, data);
        sb.check("STATUS BUSY after CFG_ERR", 0, data[STATUS_BUSY]);
      end

      // START and ABORT, ABORT and FLUSH while idle change nothing
      "idle": begin
        apb.write(REG_CTRL, CTRL_START | CTRL_ABORT);
        apb.read(REG_EVENTS, data);
        sb.check("EVENTS after START with ABORT while idle", 0, data);
        apb.read(REG_STATUS, data);
        sb.check("STATUS BUSY after START with ABORT while idle", 0, data[STATUS_BUSY]);
        apb.write(REG_CTRL, CTRL_ABORT);
        apb.write(REG_CTRL, CTRL_FLUSH);
        apb.read(REG_EVENTS, data);
        sb.check("EVENTS after ABORT and FLUSH while idle", 0, data);
        apb.read(REG_STATUS, data);
        sb.check("STATUS BUSY, PHASE, DRAIN, FLUSH_REQ while idle", 0, data & 32'h3F);
        apb.read(REG_CTRL, data);
        sb.check("CTRL reads zero", 0, data);
      end

      default: sb.fail("request step", "startbusy, flushbusy, cfgnext or idle", action);
    endcase
    end_of_step();
  endtask

  // Every configuration check of START on its own, then a packet whose
  // tables hold the invalid element just past their lengths.
  task config_step();
    int unsigned pre_cfg = tc.programmed(REG_PRE_CFG, 32'h047F);
    int unsigned sfd_cfg = tc.programmed(REG_SFD_CFG, 32'h0100_8008);
    int unsigned sts_cfg = tc.programmed(REG_STS_CFG, 32'h2000_1000);
    int unsigned fp_cfg = tc.programmed(REG_FP_CFG, 32'h0120_04B0);
    int code_len = int'(pre_cfg & 32'h7F);
    int sfd_len = int'(sfd_cfg & 32'h7F);
    logic [11:0] code_word = 12'(REG_PRE_CODE0 + 4 * ((code_len - 1) / 16));
    logic [11:0] sfd_word = 12'(REG_SFD_PAT0 + 4 * ((sfd_len - 1) / 16));
    logic [11:0] addr[$];
    int unsigned data[$];
    string what[$];
    logic [31:0] events;
    logic [31:0] status;

    addr = '{REG_PRE_CFG, REG_PRE_CFG, REG_PRE_CFG, REG_PRE_CFG, REG_PRE_CFG, REG_PRE_CODE0, code_word, sfd_word,
             REG_SFD_CFG, REG_SFD_CFG, REG_STS_CFG, REG_STS_CFG, REG_STS_CFG, REG_STS_GAP, REG_STS_GAP, REG_FP_CFG};
    data = '{(pre_cfg & ~32'h7F) | 30, pre_cfg & ~32'h7F, pre_cfg & ~32'h1F00, 32'h0000_021F, 32'h0000_057F,
             (tc.programmed(REG_PRE_CODE0, 0) & ~32'h3) | 32'h2,
             (tc.programmed(code_word, 0) & ~(32'h3 << (2 * ((code_len - 1) % 16)))) |
                 (32'h2 << (2 * ((code_len - 1) % 16))),
             (tc.programmed(sfd_word, 0) & ~(32'h3 << (2 * ((sfd_len - 1) % 16)))) |
                 (32'h2 << (2 * ((sfd_len - 1) % 16))),
             (sfd_cfg & ~32'h7F) | 3, (sfd_cfg & ~32'h7F) | 65, (sts_cfg & ~32'h0001_FF00) | (15 << 8),
             (sts_cfg & ~32'h0001_FF00) | (257 << 8), sts_cfg & ~32'h0001_FF00, 32'h4, 32'h1, fp_cfg & ~32'h0700_0000};
    what = '{"CODE_LEN 30", "CODE_LEN 0", "SPREAD 0", "CODE_LEN 31 SPREAD 2", "CODE_LEN 127 SPREAD 5",
             "code element 0 is 2'b10", "last code element is 2'b10", "last SFD element is 2'b10", "SFD_LEN 3",
             "SFD_LEN 65", "SEG_LEN 15", "SEG_LEN 257", "SEG_LEN 0", "STS_GAP 4", "STS_GAP 1", "RUN_LEN 0"};

    foreach (tc.reg_addr[i]) apb.write(tc.reg_addr[i][11:0], tc.reg_data[i]);
    foreach (addr[i]) begin
      apb.write(addr[i], data[i]);
      apb.write(REG_CTRL, CTRL_START);
      apb.read(REG_EVENTS, events);
      sb.check($sformatf("EVENTS after START with %s", what[i]), EV_CFG_ERR, events);
      apb.read(REG_STATUS, status);
      sb.check($sformatf("STATUS after START with %s", what[i]), 0, status & 32'h4F);
      apb.write(REG_EVENTS, EV_ALL);
      apb.write(addr[i], tc.programmed(addr[i], 0));
      if (addr[i] == REG_FP_CFG) apb.write(addr[i], fp_cfg);
    end

    // elements past CODE_LEN and SFD_LEN are not checked
    code_word = 12'(REG_PRE_CODE0 + 4 * (code_len / 16));
    sfd_word = 12'(REG_SFD_PAT0 + 4 * (sfd_len / 16));
    data = '{tc.programmed(code_word, 0) | (32'h2 << (2 * (code_len % 16))),
             tc.programmed(sfd_word, 0) | (32'h2 << (2 * (sfd_len % 16)))};
    tc.reg_addr.push_back(code_word);
    tc.reg_data.push_back(data[0]);
    tc.reg_addr.push_back(sfd_word);
    tc.reg_data.push_back(data[1]);
    program_and_start();
    finish_packet(0, 0, tc.sts_data.size());
    repeat (2) begin
      void'(tc.reg_addr.pop_back());
      void'(tc.reg_data.pop_back());
    end
    end_of_step();
  endtask

  // EVENTS clears that meet an event in the same cycle. The write takes
  // effect at the end of S+1, the cycle in which the event is set.
  task events_step();
    logic [31:0] events;

    program_and_start();
    if (confirm_at < 0 || match_at < 0 || done_at < 0) begin
      sb.fail("events step", "a timeline", "none");
      return;
    end
    apb.write_at(arm_cycle() + confirm_at - 1, REG_EVENTS, EV_PRE_CONFIRM);
    apb.read(REG_EVENTS, events);
    sb.check("PRE_CONFIRM cleared in its own cycle", EV_PRE_CONFIRM, events & EV_PRE_CONFIRM);
    apb.write_at(arm_cycle() + match_at - 1, REG_EVENTS, EV_PRE_CONFIRM | EV_SFD_MATCH);
    apb.read(REG_EVENTS, events);
    sb.check("PRE_CONFIRM and SFD_MATCH cleared in the SFD_MATCH cycle", EV_SFD_MATCH,
             events & (EV_PRE_CONFIRM | EV_SFD_MATCH));
    apb.write_at(arm_cycle() + done_at, REG_EVENTS, EV_DONE);
    finish_packet(0, EV_PRE_CONFIRM, tc.sts_data.size());

    // byte strobes on the clear
    apb.write(REG_EVENTS, EV_ALL, 0, 4'b0010);
    apb.read(REG_EVENTS, events);
    sb.check("EVENTS after a clear of byte 1", EV_DONE, events);
    apb.write(REG_EVENTS, EV_ALL, 0, 4'b1110);
    apb.read(REG_EVENTS, events);
    sb.check("EVENTS after a clear without byte 0", EV_DONE, events);
    apb.write(REG_EVENTS, EV_DONE, 0, 4'b0001);
    apb.read(REG_EVENTS, events);
    sb.check("EVENTS after a clear of byte 0", 0, events);
    end_of_step();
  endtask

  // A clear of CNT_SFD_TO or CNT_PRE_LOSS in the cycle of its event leaves
  // 1. The cycle is the earliest ABORT after which the model still counts
  // it, and the counter is the one of the first search that ends.
  task counter_step();
    longint low = 0;
    longint high = done_at;
    logic [11:0] counter = REG_CNT_SFD_TO;

    if (done_at < 0) begin
      sb.fail("counter step", "a timeline", "none");
      return;
    end
    void'(cuwb_model_run_abort(tc.stim_dir, 0, int'(high)));
    if (cuwb_model_reg(REG_CNT_SFD_TO) == 0 && cuwb_model_reg(REG_CNT_PRE_LOSS) == 0) begin
      sb.fail("counter step", "an SFD timeout or a preamble loss in the packet", "none in the model");
      return;
    end
    while (high - low > 1) begin
      longint middle = (low + high) / 2;
      void'(cuwb_model_run_abort(tc.stim_dir, 0, int'(middle)));
      if (cuwb_model_reg(REG_CNT_SFD_TO) != 0 || cuwb_model_reg(REG_CNT_PRE_LOSS) != 0) high = middle;
      else low = middle;
    end
    void'(cuwb_model_run_abort(tc.stim_dir, 0, int'(high)));
    if (cuwb_model_reg(REG_CNT_PRE_LOSS) != 0) counter = REG_CNT_PRE_LOSS;
    $display("INFO case %s %s in cycle A+%0d", tc.name,
             counter == REG_CNT_PRE_LOSS ? "preamble loss" : "SFD timeout", high);

    program_and_start();
    apb.write_at(arm_cycle() + high - 1, counter, 32'h0);
    finish_packet(0, 0, tc.sts_data.size());
    end_of_step();
  endtask

  // An APB transfer held across a reset. The requester is not reset with
  // the block, so it keeps PSEL and PENABLE high until PREADY. Cycles are
  // counted from the setup cycle, and the reset covers cycles first to
  // first + width - 1.
  task bus_reset_step(string transfer, int width);
    bit write = 0;
    logic [11:0] addr;
    logic [31:0] wdata = 0;
    int first;
    int last;
    int completed;
    bit ready = 0;
    bit err;
    logic [31:0] rdata;
    logic [31:0] data;

    case (transfer)
      "status": begin
        addr = REG_STATUS;
        first = 1;
      end
      "cir": begin
        addr = REG_CIR_WIN;
        first = 2;
      end
      "statussetup": begin
        addr = REG_STATUS;
        first = 1 - width;
      end
      "irqen": begin
        write = 1;
        addr = REG_IRQ_EN;
        wdata = EV_ALL;
        first = 1;
      end
      "flushsetup": begin
        write = 1;
        addr = REG_CTRL;
        wdata = CTRL_FLUSH;
        first = 1 - width;
      end
      default: begin
        sb.fail("bus reset step", "status, cir, statussetup, irqen or flushsetup", transfer);
        return;
      end
    endcase
    if (width < 1) begin
      sb.fail("bus reset step", "a reset width of at least one cycle", $sformatf("%0d", width));
      return;
    end
    last = first + width - 1;

    // One cycle per pass, driven after the edge that starts it. APB4 has no
    // way to abandon the transfer, so a bus that hangs is left to the
    // watchdog.
    @(posedge sys.clk);
    for (int k = first < 0 ? first : 0; !ready; k++) begin
      if (k == first) enter_reset(0);
      if (k == last + 1) leave_reset(0);
      if (k >= 0) begin
        apb.vif.psel <= 1'b1;
        apb.vif.penable <= k >= 1;
        apb.vif.pwrite <= write;
        apb.vif.paddr <= addr;
        apb.vif.pwdata <= wdata;
        apb.vif.pstrb <= write ? 4'hF : 4'h0;
        apb.vif.pprot <= 3'h0;
      end
      @(posedge sys.clk);
      if (k >= first && k <= last) begin
        sb.check_bit($sformatf("o_pready low in reset cycle %0d of %0d", k - first + 1, width), 1'b0,
                     apb_vif.pready);
        continue;
      end
      if (k >= 1 && apb_vif.pready === 1'b1) begin
        ready = 1;
        completed = k;
        err = apb_vif.pslverr;
        rdata = apb_vif.prdata;
      end
      if (k == last + 4096)
        sb.fail("PREADY of the transfer held across reset", $sformatf("%0d cycles after the last reset cycle",
                APB_RESET_READY), "none within 4096 cycles");
    end
    $display("INFO case %s held %s, reset in cycles S%0d to S%0d, PREADY in cycle S%0d", tc.name, transfer, first,
             last, completed);
    apb.idle();
    if (completed < first) begin
      sb.fail("transfer held across reset", "PREADY after reset", $sformatf("PREADY in cycle S%0d", completed));
    end else begin
      sb.check("cycles from the last reset cycle to PREADY of the held transfer", APB_RESET_READY,
               completed - last);
      sb.check_bit("PSLVERR of the transfer held across reset", 1'b1, err);
      if (!write) sb.check("read data of the transfer held across reset", 0, rdata);
    end

    // the next access is an ordinary one
    apb.read(REG_ID, data);
    sb.check("ID after the held transfer", ID_VALUE, data);
    sb.check("ID read after the held transfer without wait state", 1, apb.last_waited);

    // the held transfer had no effect
    apb.read(REG_STATUS, data);
    sb.check("STATUS after the held transfer", 32'h1 << STATUS_FLUSH_REQ, data);
    apb.read(REG_EVENTS, data);
    sb.check("EVENTS after the held transfer", 0, data);
    apb.read(REG_IRQ_EN, data);
    sb.check("IRQ_EN after the held transfer", 0, data);
    sb.check_bit("o_irq after the held transfer", 1'b0, apb_vif.irq);

    // firmware recovery
    key_unit_reset();
    apb.write(REG_CTRL, CTRL_FLUSH);
    apb.read(REG_STATUS, data);
    sb.check("STATUS after FLUSH", 0, data);
  endtask

  // A packet of seg_count segments whose polarity stream is longer than the
  // case's own, run to DONE, so that the case's packet follows it without a
  // reset. Its stimulus is the case's with SEG_COUNT raised and filler words
  // after the case's polarities, and the model runs on that copy.
  task longer_step(int seg_count);
    string dir = {tc.stim_dir, "/longer"};
    string case_dir = tc.stim_dir;
    int unsigned sts_cfg = tc.programmed(REG_STS_CFG, 32'h2000_1000);
    int seg_len = int'((sts_cfg >> 8) & 32'h1FF);
    int words = seg_count * seg_len * 2;
    logic [31:0] events;
    int unsigned cir_words[];
    int fd;

    if (seg_count < 1 || seg_count > 4 || words <= tc.sts_data.size()) begin
      sb.fail("longer step", $sformatf("more than the case's %0d words", tc.sts_data.size()),
              $sformatf("%0d segments of %0d words", seg_count, seg_len * 2));
      return;
    end
    if ($system($sformatf("mkdir -p %s && cp %s/adc.txt %s/truth.txt %s/", dir, case_dir, case_dir, dir)) != 0) begin
      sb.fail("longer step", $sformatf("stimulus copied to %s", dir), "copy failed");
      return;
    end
    if ($system($sformatf("cp %s/regs.txt %s/regs.txt", case_dir, dir)) != 0) begin
      sb.fail("longer step", $sformatf("registers copied to %s", dir), "copy failed");
      return;
    end
    fd = $fopen({dir, "/regs.txt"}, "a");
    if (fd == 0) begin
      sb.fail("longer step", $sformatf("%s/regs.txt opened", dir), "open failed");
      return;
    end
    $fdisplay(fd, "%03h %08h", REG_STS_CFG, (sts_cfg & ~32'h3) | 32'(seg_count - 1));
    $fclose(fd);
    sts.tlast_beat = words - 1;
    fd = $fopen({dir, "/sts.txt"}, "w");
    if (fd == 0) begin
      sb.fail("longer step", $sformatf("%s/sts.txt opened", dir), "open failed");
      sts.tlast_beat = -1;
      return;
    end
    for (int i = 0; i < words; i++) $fdisplay(fd, "%08h %0d", sts.beat_data(i), sts.beat_last(i));
    $fclose(fd);

    tc.reg_addr.push_back(REG_STS_CFG);
    tc.reg_data.push_back((sts_cfg & ~32'h3) | 32'(seg_count - 1));
    tc.stim_dir = dir;
    program_and_start();
    finish_packet(0, 0, words);
    apb.read(REG_EVENTS, events);
    sb.check("EVENTS DONE of the longer packet", EV_DONE, events & EV_DONE);
    if (model.ok && model.sts_cir_known())
      for (int field = 0; field < 4; field++) compare_cir(1, field, CIR_STS_TAPS, cir_words);
    tc.stim_dir = case_dir;
    void'(tc.reg_addr.pop_back());
    void'(tc.reg_data.pop_back());
    sts.tlast_beat = -1;
    end_of_step();
  endtask

  task run_step(string step);
    string parts[$];

    split(step, ":", parts);
    while (parts.size() < 3) parts.push_back("");
    sb.step = step;
    $display("INFO case %s step %s from cycle %0d", tc.name, step, sys.cycle);
    case (parts[0])
      "reset": reset_step(parts[1], parts[2], parts.size() > 3 ? parts[3].atoi() : 4);
      "busreset": bus_reset_step(parts[1], parts[2].atoi());
      "longer": longer_step(parts[1].atoi());
      "abort": abort_step(parts[1], 0, parts[2]);
      "startabort": abort_step(parts[1], 1, parts[2]);
      "tlastearly", "tlastlate", "underrun", "rxtimeout", "adcgap": stream_step(parts[0], parts[1]);
      "startbusy", "flushbusy", "cfgnext", "idle": request_step(parts[0], parts[1]);
      "cfgerr": config_step();
      "events": events_step();
      "counter": counter_step();
      default: sb.fail("step", "a known step", step);
    endcase

    // the recovery must leave the next packet exact
    if (parts[0] inside {"reset", "abort", "startabort", "tlastearly", "underrun", "rxtimeout", "adcgap"}) begin
      sb.step = {step, " then a packet"};
      program_and_start();
      finish_packet(0, 0, tc.sts_data.size());
      end_of_step();
    end
    sb.step = "";
  endtask

  // o_irq follows EVENTS & IRQ_EN from the cycle after the write completes
  task check_irq(string what, bit expected);
    @(negedge sys.clk);
    sb.check_bit(what, expected, apb_vif.irq);
    @(posedge sys.clk);
  endtask

  // Register periphery from a fresh reset, with FLUSH_REQ still set.
  task register_checks();
    reg_spec_t regs[$];
    logic [31:0] data;
    logic [31:0] reset_value[logic [11:0]];
    logic [31:0] write_mask[logic [11:0]];
    int fd;

    spec_registers(regs);
    reset(4);
    sb.step = "registers";

    // reset values, the first read in the first cycle after reset
    foreach (regs[i]) begin
      apb.read(regs[i].addr, data);
      sb.check($sformatf("%s reads without wait state", regs[i].name), 1, apb.last_waited);
      reset_value[regs[i].addr] = data;
      if (regs[i].reset_known) sb.check($sformatf("%s reset value", regs[i].name), regs[i].reset, data);
    end

    // read masks, strobes and the reset value written back
    foreach (regs[i]) begin
      logic [11:0] addr = regs[i].addr;
      string name = regs[i].name;
      case (regs[i].access)
        ACCESS_RW: begin
          apb.write(addr, 32'hFFFF_FFFF);
          apb.read(addr, data);
          write_mask[addr] = data;
          sb.check($sformatf("%s all ones", name), regs[i].mask, data);
          apb.write(addr, 32'h0);
          apb.read(addr, data);
          sb.check($sformatf("%s all zeros", name), 0, data);
          for (int b = 0; b < 4; b++) begin
            apb.write(addr, 32'hFFFF_FFFF, 0, 4'(1 << b));
            apb.read(addr, data);
            sb.check($sformatf("%s byte %0d alone", name, b), regs[i].mask & (32'hFF << (8 * b)), data);
            apb.write(addr, 32'h0, 0, 4'(1 << b));
          end
          apb.write(addr, 32'hA5C3_5A3C);
          apb.write(addr, 32'h0000_0000, 0, 4'b0000);
          apb.read(addr, data);
          sb.check($sformatf("%s after a write without strobes", name), regs[i].mask & 32'hA5C3_5A3C, data);
          apb.write(addr, reset_value[addr]);
        end
        ACCESS_CLEAR: begin
          apb.write(addr, 32'hFFFF_FFFF);
          apb.read(addr, data);
          write_mask[addr] = data;
          sb.check($sformatf("%s after a write", name), 0, data);
        end
        ACCESS_RO: begin
          apb.write(addr, 32'hFFFF_FFFF, 1);
          sb.check($sformatf("%s write error without wait state", name), 1, apb.last_waited);
          apb.read(addr, data);
          sb.check($sformatf("%s unchanged by the refused write", name), reset_value[addr], data);
        end
        default: ;
      endcase
    end
    apb.write(REG_CIR_WIN, 32'hFFFF_FFFF, 1);

    // CTRL commands act only with strobe 0 and reserved bits do nothing
    apb.write(REG_CTRL, CTRL_FLUSH | CTRL_START, 0, 4'b1110);
    apb.write(REG_CTRL, 32'hFFFF_FFF8);
    apb.read(REG_STATUS, data);
    sb.check("STATUS after CTRL writes without command", 32'h1 << STATUS_FLUSH_REQ, data);
    apb.read(REG_EVENTS, data);
    sb.check("EVENTS after CTRL writes without command", 0, data);

    // START_ERR before CFG_ERR
    apb.write(REG_PRE_CFG, 32'h0);
    apb.write(REG_CTRL, CTRL_START);
    apb.read(REG_EVENTS, data);
    sb.check("EVENTS after an invalid START with FLUSH_REQ set", EV_START_ERR, data);
    apb.write(REG_CTRL, CTRL_FLUSH);
    apb.write(REG_CTRL, CTRL_START);
    apb.read(REG_EVENTS, data);
    sb.check("EVENTS after an invalid START", EV_START_ERR | EV_CFG_ERR, data);
    apb.write(REG_PRE_CFG, reset_value[REG_PRE_CFG]);

    // interrupt enables one at a time
    for (int b = 0; b < 12; b++) begin
      apb.write(REG_IRQ_EN, 32'h1 << b);
      check_irq($sformatf("o_irq with IRQ_EN bit %0d", b), b == 5 || b == 6);
    end
    apb.write(REG_IRQ_EN, EV_CFG_ERR);
    apb.write(REG_EVENTS, EV_CFG_ERR, 0, 4'b1110);
    check_irq("o_irq after a clear without byte 0", 1'b1);
    apb.write(REG_EVENTS, EV_START_ERR);
    check_irq("o_irq after clearing another bit", 1'b1);
    apb.read(REG_EVENTS, data);
    sb.check("EVENTS after clearing START_ERR", EV_CFG_ERR, data);
    apb.write(REG_EVENTS, EV_CFG_ERR);
    check_irq("o_irq after the clear", 1'b0);
    apb.write(REG_IRQ_EN, 32'h0);

    // the CIR window while idle, two wait states, zero where no data is held
    apb.write(REG_CIR_SEL, 32'h0000_0020);
    apb.read(REG_CIR_WIN, data);
    sb.check("preamble FIELD 2 reads zero", 0, data);
    sb.check("CIR window wait states", 3, apb.last_waited);
    apb.write(REG_CIR_SEL, 32'h0000_0005);
    apb.read(12'(REG_CIR_WIN + 12'h3FC), data);
    sb.check("STS page 1 reads zero", 0, data);
    sb.check("CIR window wait states", 3, apb.last_waited);
    apb.write(REG_CIR_SEL, 32'h0);

    // address bits 1:0 are ignored
    for (int low = 1; low < 4; low++) begin
      apb.read(12'(REG_ID + low), data);
      sb.check($sformatf("ID read at byte %0d", low), ID_VALUE, data);
    end
    apb.write(12'(REG_IRQ_EN + 3), 32'h0000_0155);
    apb.read(REG_IRQ_EN, data);
    sb.check("IRQ_EN written at byte 3", 32'h0000_0155, data);
    apb.read(12'(REG_IRQ_EN + 2), data);
    sb.check("IRQ_EN read at byte 2", 32'h0000_0155, data);
    apb.write(12'(REG_IRQ_EN + 1), reset_value[REG_IRQ_EN]);

    // unmapped words, read and written
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (mapped(12'(addr))) continue;
      apb.read(12'(addr), data, 1);
      sb.check($sformatf("unmapped 0x%03h reads zero", addr), 0, data);
      sb.check($sformatf("unmapped 0x%03h without wait state", addr), 1, apb.last_waited);
      apb.write(12'(addr), 32'hFFFF_FFFF, 1);
    end

    // nothing moved
    foreach (regs[i]) begin
      if (regs[i].access == ACCESS_CLEAR) continue;
      apb.read(regs[i].addr, data);
      sb.check($sformatf("%s after the periphery checks", regs[i].name), reset_value[regs[i].addr] &
               ~(regs[i].addr == REG_STATUS ? 32'h1 << STATUS_FLUSH_REQ : 0), data);
    end

    // readback for the register header check
    if (tc.reg_dump != "") begin
      fd = $fopen(tc.reg_dump, "w");
      if (fd == 0) sb.fail("register dump", $sformatf("%s opened", tc.reg_dump), "open failed");
      else begin
        foreach (regs[i])
          if (write_mask.exists(regs[i].addr))
            $fdisplay(fd, "%03h %s %08h %08h", regs[i].addr, regs[i].name, reset_value[regs[i].addr],
                      write_mask[regs[i].addr]);
          else $fdisplay(fd, "%03h %s %08h -", regs[i].addr, regs[i].name, reset_value[regs[i].addr]);
        $fclose(fd);
      end
    end
    sb.step = "";
  endtask

  task run();
    logic [63:0] res_ts;
    logic [31:0] res_flags;
    logic [31:0] events;
    logic [31:0] data;
    int unsigned sts_words[4][];

    fork
      adc.run();
      sts.run();
      sts_mon.run();
      irq_mon.run();
    join_none

    reset(8);
    after_reset();
    if (tc.reg_check != 0) register_checks();
    if (tc.steps.size() > 0) timeline();
    if (tc.random != 0 && tc.steps.size() > 0 && (confirm_at < 0 || match_at < 0 || done_at < 0)) begin
      $display("INFO case %s steps left out, the model finds no result for this packet", tc.name);
      tc.steps.delete();
    end
    foreach (tc.steps[i]) run_step(tc.steps[i]);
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
    if (tc.random != 0) begin
      random_end();
      return;
    end
    if (tc.expect_confirm == 0) begin
      no_confirm_end();
      return;
    end
    check_end_of_packet(events);

    model.evaluate(128 * adc.chip0_cycle);
    if (!model.ok) return;
    sb.check("EVENTS against the model", model.events(), events);
    compare_results(res_ts, res_flags);
    compare_cir(0, 0, CIR_PRE_TAPS, sts_words[0]);
    compare_cir(0, 1, CIR_PRE_TAPS, sts_words[0]);
    sb.check_bit("model knows the STS CIR", 1'b1, model.sts_cir_known());
    if (model.sts_cir_known()) begin
      for (int field = 0; field < 4; field++) compare_cir(1, field, CIR_STS_TAPS, sts_words[field]);
      dump_sts_cir(sts_words);
    end
    if ((events & EV_DONE) != 0) compare_truth(res_ts, res_flags);
    cover_outcome(events, res_flags);

    // searches ended by preamble loss, apart from the model
    if (tc.expect_pre_loss >= 0) begin
      apb.read(REG_CNT_PRE_LOSS, data);
      sb.check("CNT_PRE_LOSS expected by the case", tc.expect_pre_loss, data);
      sb.check_bit("EVENTS PRE_LOSS expected by the case", tc.expect_pre_loss != 0, (events & EV_PRE_LOSS) != 0);
    end

    // counters clear on any write, even without strobes
    apb.write(REG_CNT_FALSE_DET, 32'hFFFF_FFFF, 0, 4'b0000);
    apb.write(REG_CNT_SFD_TO, 32'h0, 0, 4'b0000);
    apb.write(REG_CNT_PRE_LOSS, 32'h0, 0, 4'b0000);
    apb.read(REG_CNT_FALSE_DET, data);
    sb.check("CNT_FALSE_DET after a write", 0, data);
    apb.read(REG_CNT_SFD_TO, data);
    sb.check("CNT_SFD_TO after a write", 0, data);
    apb.read(REG_CNT_PRE_LOSS, data);
    sb.check("CNT_PRE_LOSS after a write", 0, data);
  endtask
endclass
