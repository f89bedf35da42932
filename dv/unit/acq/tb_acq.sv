// driven and sampled through the virtual interface
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

package tb_acq_strong_pkg;
  import cuwb_pkg::*;

  localparam int STRONG_KEY_W = 24;
  localparam int STRONG_KEY_SHIFT = 15;

  // entry of the list in cuwb_acq_strong, in the same bit order
  typedef struct packed {
    logic                    valid;
    logic [STRONG_KEY_W-1:0] key;
    logic [LAG_W-1:0]        lag;
    blk_cplx_t               val;
  } strong_entry_t;
endpackage

interface acq_if (
  input logic clk
);
  import cuwb_pkg::*;

  logic      rst_n;
  ctrl_t     ctrl;
  cfg_t      cfg;
  smp_t      smp;
  sym_t      sym;
  sfd_evt_t  sfd_evt;
  nco_ctrl_t nco;
  blk_t      blk;
  acq_evt_t  evt;

  // keyed strongest-lag list of the estimate and the loop, sampled for its check
  tb_acq_strong_pkg::strong_entry_t [ACQ_STRONG-1:0] strong_list;
endinterface

package tb_acq_pkg;
  import cuwb_pkg::*;
  import cuwb_unit_pkg::*;
  import tb_acq_strong_pkg::*;

  import "DPI-C" function void cuwb_model_cfg_reset();
  import "DPI-C" function void cuwb_model_cfg_write(input int addr, input int unsigned data);
  import "DPI-C" function void cuwb_model_acq_start();
  import "DPI-C" function void cuwb_model_acq_sample(input int chip, input int re0, input int im0, input int re1,
                                                     input int im1);
  import "DPI-C" function void cuwb_model_acq_timeout();
  import "DPI-C" function void cuwb_model_acq_symbol(input int start, input int re, input int im);
  import "DPI-C" function int cuwb_model_acq_block(input int block, input int evaluate);
  import "DPI-C" function int cuwb_model_acq_lag(input int lag, input int field);
  import "DPI-C" function longint cuwb_model_acq_result(input int field);
  import "DPI-C" function int cuwb_model_acq_key(input int rank);
  import "DPI-C" function void cuwb_model_acq_cycle(input int valid, input int chip, input int re0, input int im0,
                                                     input int re1, input int im1, input int sym_valid,
                                                     input int sym_start, input int sym_re, input int sym_im,
                                                     input int match, input int timeout, input int abort_in);
  import "DPI-C" function longint cuwb_model_acq_out(input int field);

  localparam int REG_PRE_CFG = 'h040;
  localparam int REG_ACQ_CFG = 'h044;
  localparam int REG_PRE_CODE0 = 'h080;

  localparam int ACQ_OUTCOME = 4;
  localparam int ACQ_CONFIRMED = 5;
  localparam int ACQ_QUALIFIED = 8;
  localparam int ACQ_CAND_LAG = 11;

  // outputs of the cycle-level model
  localparam int OUT_NCO_VALID = 0;
  localparam int OUT_NCO_INC = 1;
  localparam int OUT_NCO_PHASE = 2;
  localparam int OUT_NCO_DRIFT = 3;
  localparam int OUT_FREQ = 4;
  localparam int OUT_CONFIRM_CYCLE = 5;
  localparam int OUT_FALSE_DET_CYCLE = 6;
  localparam int OUT_BLK_QUALIFIED = 11;
  localparam int OUT_LAG = 15;
  localparam int OUT_GRID = 16;

  localparam int OUT_CONFIRM = 2;
  localparam int OUT_FALSE = 3;
  localparam int OUT_FALSE_CANDIDATE = 4;

  // symbol value after the last element sample reaches the stream, as cuwb_sfd delivers it
  localparam int SYM_DELAY = 4;

  class acq_packet;
    int code_len = 31;
    int spread = 4;
    int code[CODE_MAX];
    int det_factor = 'h80;
    int conf_factor = 'h80;
    int lag_tol = 2;

    // channel
    int pre_start = 0;
    int delay = 0;
    real amplitude = 60.0;
    real phase = 0.0;
    real echo = 0.0;
    int echo_lag = 7;
    real sigma = 30.0;
    int drop_permille = 0;
    int insert_permille = 0;

    // packet control
    int blocks = 10;
    int cut = -1;
    int sfd_after = 3;
    bit sfd_timeout = 1'b0;
    int abort_at = -1;
    int rearm_at = -1;
    int reset_at = -1;
    int arm_at = 2;
    int flip_percent = 10;
    bit search_timeouts = 1'b0;
    int miss_percent = 3;

    function int n();
      return 2 * code_len * spread;
    endfunction

    function int b();
      return 8 * code_len * spread;
    endfunction

    function void random_code(rng random, int zero_percent);
      foreach (code[e]) code[e] = 0;
      for (int e = 0; e < code_len; e++) code[e] = random.chance_permille(10 * zero_percent) ? 0 : (random.chance_permille(500) ? 1 : 3);
      code[0] = 1;
    endfunction

    function void write_model();
      cuwb_model_cfg_reset();
      cuwb_model_cfg_write(REG_PRE_CFG, code_len | (spread << 8));
      cuwb_model_cfg_write(REG_ACQ_CFG, det_factor | (lag_tol << 8) | (conf_factor << 16));
      for (int w = 0; w < 8; w++) begin
        int unsigned word = 0;
        for (int j = 0; j < 16; j++) word |= int'(code[16 * w + j] & 3) << (2 * j);
        cuwb_model_cfg_write(REG_PRE_CODE0 + 4 * w, word);
      end
    endfunction

    function cfg_t make_cfg();
      cfg_t cfg = '0;
      cfg.code_len = CODE_LEN_W'(code_len);
      cfg.spread = SPREAD_W'(spread);
      for (int e = 0; e < CODE_MAX; e++) cfg.code[e] = tern_t'(code[e]);
      cfg.det_factor = 8'(det_factor);
      cfg.conf_factor = 8'(conf_factor);
      cfg.lag_tol = 4'(lag_tol);
      cfg.sfd_len = 7'd8;
      cfg.sfd_thr = 8'h80;
      cfg.sfd_timeout = 12'd256;
      cfg.seg_len = 9'd16;
      cfg.win_pre = 8'd32;
      cfg.dc_shift = 4'd10;
      cfg.blank_hold = 8'd4;
      cfg.drift_ratio = 16'h2000;
      cfg.rel_frac = 8'h80;
      cfg.noise_factor = 8'h60;
      cfg.peak_frac = 8'h04;
      cfg.quantile = 6'd32;
      cfg.run_len = 3'd2;
      cfg.cons_taps = 8'd8;
      cfg.cons_pow = 8'h40;
      return cfg;
    endfunction
  endclass

  typedef struct {
    bit valid;
    int unsigned chip;
    int re0;
    int im0;
    int re1;
    int im1;
  } stream_t;

  typedef struct {
    int start;
    int re;
    int im;
  } symbol_t;

  typedef struct {
    int block;
    int lag[ACQ_STRONG];
    longint key[ACQ_STRONG];
    int re[ACQ_STRONG];
    int im[ACQ_STRONG];
  } strong_t;

  class acq_env;
    virtual acq_if vif;
    scoreboard sb;
    rng random;
    acq_packet pkt;

    stream_t stream[$];
    int blk_start_at[$];
    int pass_start_at[$];

    // expected outputs by cycle
    blk_t expected_blk[int];
    blk_t expected_beats[$];
    int expected_event[int];
    int expected_blk_start[int];
    int event_lag[int];
    int event_grid[int];
    symbol_t symbol_due[int];
    strong_t strong_due[int];

    int unsigned stream_chip;
    int held_lag;
    int held_grid;
    int blocks_seen;
    int confirms;
    int false_dets;
    int qualified_blocks;
    int beats;
    int strong_lists;

    function new(virtual acq_if vif, scoreboard sb);
      this.vif = vif;
      this.sb = sb;
    endfunction

    function void clear_inputs();
      vif.ctrl = '0;
      vif.smp = '0;
      vif.sym = '0;
      vif.sfd_evt = '0;
    endfunction

    task automatic reset_dut(int cycles);
      vif.rst_n = 1'b0;
      clear_inputs();
      repeat (cycles) @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
    endtask

    function int clamp(real value);
      int v = int'(value);
      return v > SMP_LIMIT ? SMP_LIMIT : (v < -SMP_LIMIT ? -SMP_LIMIT : v);
    endfunction

    // code element value of symbol position k, one pulse at the start of each element
    function real pulse(int k);
      int element = pkt.code[k / (2 * pkt.spread)];
      int offset = k % (2 * pkt.spread);
      real sign = (element == 1) ? 1.0 : ((element == 3) ? -1.0 : 0.0);
      return offset == 0 ? sign : (offset == 1 ? 0.5 * sign : 0.0);
    endfunction

    // received sample x of the packet: the code, an echo and noise
    function void sample(int x, output int re, output int im);
      int n = pkt.n();
      real direct = 0.0;
      real delayed = 0.0;
      if (x >= 2 * pkt.pre_start) begin
        direct = pulse(((x - pkt.delay) % n + n) % n);
        delayed = pulse(((x - pkt.delay - pkt.echo_lag) % n + n) % n);
      end
      re = clamp(pkt.amplitude * direct * $cos(pkt.phase) + pkt.echo * delayed + pkt.sigma * random.gauss());
      im = clamp(pkt.amplitude * direct * $sin(pkt.phase) + pkt.sigma * random.gauss());
    endfunction

    // stream from the cycle after arm, with block starts and pass starts
    function void plan_stream(int cycles);
      int unsigned chip = 0;
      int unsigned held = 0;
      int qofs = pkt.code_len * pkt.spread + 64;
      int next_blk = 0;
      int next_pass = 0;
      bit first = 1'b1;
      stream.delete();
      blk_start_at.delete();
      pass_start_at.delete();
      for (int t = 0; t < cycles; t++) begin
        stream_t s;
        s.valid = first ? 1'b1 : !random.chance_permille(pkt.drop_permille);
        if (s.valid && !first && random.chance_permille(pkt.insert_permille)) chip++;
        s.chip = s.valid ? chip : held;
        sample(2 * int'(chip), s.re0, s.im0);
        sample(2 * int'(chip) + 1, s.re1, s.im1);
        if (s.valid) begin
          if (chip >= unsigned'(next_blk * pkt.b())) begin
            blk_start_at.push_back(t + 2);
            next_blk++;
          end
          if (chip >= unsigned'((next_pass + 1) * pkt.b() + qofs)) begin
            pass_start_at.push_back(t + 2);
            next_pass++;
          end
          held = chip;
          chip++;
          first = 1'b0;
        end
        stream.push_back(s);
      end
    endfunction

    // model result of one block at its pass start, with its expected stream and events
    function void pass(int block, int start, bit match_before_first_lag);
      int n = pkt.n();
      int period = pkt.code_len > 64 ? pkt.code_len : 64;
      int batches = (n + 63) / 64;
      int first_lag = start + pkt.code_len + 8;
      int outcome;
      bit qualified;
      void'(cuwb_model_acq_block(block, 1));
      outcome = int'(cuwb_model_acq_result(ACQ_OUTCOME));
      qualified = cuwb_model_acq_result(ACQ_QUALIFIED) != 0 && !match_before_first_lag;
      if (qualified) qualified_blocks++;
      for (int l = 0; l < n; l++) begin
        blk_t beat = '0;
        beat.valid = 1'b1;
        beat.first = l == 0;
        beat.last = l == n - 1;
        beat.qualified = qualified;
        beat.lag = LAG_W'(l);
        beat.val.re = BLK_W'(cuwb_model_acq_lag(l, 0));
        beat.val.im = BLK_W'(cuwb_model_acq_lag(l, 1));
        expected_blk[first_lag + (l / 64) * period + l % 64] = beat;
        expected_beats.push_back(beat);
      end
      begin
        strong_t list;
        list.block = block;
        for (int k = 0; k < ACQ_STRONG; k++) begin
          longint re;
          longint im;
          list.lag[k] = cuwb_model_acq_key(k);
          list.re[k] = cuwb_model_acq_lag(list.lag[k], 0);
          list.im[k] = cuwb_model_acq_lag(list.lag[k], 1);
          re = list.re[k];
          im = list.im[k];
          list.key[k] = (re * re + im * im) >> STRONG_KEY_SHIFT;
        end
        strong_due[outcome_cycle(start)] = list;
      end
      if (outcome == OUT_CONFIRM || outcome == OUT_FALSE || outcome == OUT_FALSE_CANDIDATE) begin
        int at = outcome_cycle(start);
        expected_event[at] = outcome;
        if (outcome == OUT_CONFIRM) begin
          event_lag[at] = int'(cuwb_model_acq_result(ACQ_CAND_LAG));
          event_grid[at] = (2 * block * pkt.b() + event_lag[at]) % (1 << SIDX_W);
        end
      end
      blocks_seen++;
    endfunction

    function int outcome_cycle(int start);
      int n = pkt.n();
      int period = pkt.code_len > 64 ? pkt.code_len : 64;
      int batches = (n + 63) / 64;
      return start + pkt.code_len + 39 + (batches - 1) * period + (n - 64 * (batches - 1));
    endfunction

    task automatic run(acq_packet packet, int unsigned seed);
      int cycles;
      int arm_cycle;
      int match_at = -1;
      int timeout_at = -1;
      int search_timeout_at = -1;
      int quiet_from = -1;
      int next_block = 0;
      int confirm_block = -1;
      int sym_next = -1;
      int c_ref;
      int base_cycle;
      bit stopped = 1'b0;
      bit matched = 1'b0;
      bit in_reset = 1'b0;
      bit idle_known;
      int idle_expected;
      pkt = packet;
      random = new(seed);
      pkt.write_model();
      vif.cfg = pkt.make_cfg();
      cycles = pkt.blocks * pkt.b() * (1000 + 2 * pkt.drop_permille) / 1000 + 3000;
      arm_cycle = pkt.arm_at;
      base_cycle = arm_cycle + 1;
      plan_stream(cycles);
      if (pkt.cut > 0) cycles = pkt.cut;
      expected_blk.delete();
      expected_beats.delete();
      expected_event.delete();
      event_lag.delete();
      event_grid.delete();
      symbol_due.delete();
      strong_due.delete();
      expected_blk_start.delete();
      foreach (blk_start_at[k]) expected_blk_start[base_cycle + blk_start_at[k]] = 1;
      held_lag = 0;
      held_grid = 0;
      blocks_seen = 0;
      confirms = 0;
      false_dets = 0;
      qualified_blocks = 0;
      beats = 0;
      strong_lists = 0;

      for (int t = 0; t < base_cycle + cycles; t++) begin
        int s = t - base_cycle;
        smp_t smp = '0;
        sym_t sym = '0;
        ctrl_t ctrl = '0;
        sfd_evt_t sfd = '0;
        bit skip = 1'b0;
        sb.cycle++;

        // stream: before arm it continues the previous packet with noise
        if (s < 0) begin
          stream_chip++;
          smp.valid = 1'b1;
          smp.chip = CHIP_W'(stream_chip);
          smp.s0.re = SMP_W'(random.range(-40, 40));
          smp.s1.im = SMP_W'(random.range(-40, 40));
        end else begin
          smp.valid = stream[s].valid;
          smp.chip = CHIP_W'(stream[s].chip);
          smp.frac = FRAC_W'(random.next());
          smp.s0.re = SMP_W'(stream[s].re0);
          smp.s0.im = SMP_W'(stream[s].im0);
          smp.s1.re = SMP_W'(stream[s].re1);
          smp.s1.im = SMP_W'(stream[s].im1);
          stream_chip = stream[s].chip;
        end

        // control
        if (t == arm_cycle) begin
          ctrl.arm = 1'b1;
          cuwb_model_acq_start();
          skip = 1'b1;
        end
        if (pkt.abort_at >= 0 && t == base_cycle + pkt.abort_at) begin
          ctrl.abort = 1'b1;
          held_lag = 0;
          held_grid = 0;
          stopped = 1'b1;
          expected_beats.delete();
          if (pkt.rearm_at == pkt.abort_at) ctrl.arm = 1'b1;
          skip = 1'b1;
        end

        if (s >= 0 && !stopped) begin
          // model fold
          if (stream[s].valid) begin
            cuwb_model_acq_sample(int'(stream[s].chip), stream[s].re0, stream[s].im0, stream[s].re1,
                                  stream[s].im1);
          end

          // sfd events
          if (t == match_at) begin
            sfd.match = 1'b1;
            sfd.rmarker = SIDX_W'(random.next());
            matched = 1'b1;
            symbol_due.delete();
            sym_next = -1;
          end
          if (t == timeout_at) begin
            sfd.timeout = 1'b1;
            cuwb_model_acq_timeout();
            symbol_due.delete();
            sym_next = -1;
            confirm_block = -1;
          end

          // a timeout while searching has no effect
          if (t == search_timeout_at) sfd.timeout = 1'b1;

          // symbols of the confirmed grid
          if (symbol_due.exists(t)) begin
            sym.valid = 1'b1;
            sym.start = SIDX_W'(symbol_due[t].start);
            sym.val.re = SYMV_W'(symbol_due[t].re);
            sym.val.im = SYMV_W'(symbol_due[t].im);
            cuwb_model_acq_symbol(symbol_due[t].start, symbol_due[t].re, symbol_due[t].im);
          end
          if (sym_next >= 0 && stream[s].valid &&
              stream[s].chip >= unsigned'(sym_next / 2 + pkt.spread * (pkt.code_len - 1))) begin
            if (!random.chance_permille(10 * pkt.miss_percent)) begin
              symbol_t value;
              real magnitude = 2000.0 + 20000.0 * random.uniform();
              real angle = 0.6 + 0.3 * random.gauss() + (random.chance_permille(10 * pkt.flip_percent) ? 3.14159 : 0.0);
              value.start = sym_next % (1 << SIDX_W);
              value.re = int'(magnitude * $cos(angle));
              value.im = int'(magnitude * $sin(angle));
              symbol_due[t + SYM_DELAY] = value;
            end
            sym_next += pkt.n();
          end

          // pass start of the next block
          if (!(matched && match_at < t) && next_block < pass_start_at.size() &&
              t == base_cycle + pass_start_at[next_block]) begin
            pass(next_block, t, 1'b0);
            if (pkt.search_timeouts && cuwb_model_acq_result(ACQ_CONFIRMED) == 0) search_timeout_at = outcome_cycle(t) + 5;
            if (expected_event.exists(outcome_cycle(t)) && expected_event[outcome_cycle(t)] == OUT_CONFIRM)
              confirm_block = next_block;
            next_block++;
          end
        end

        // symbols from the confirmed grid, then the match or a timeout
        if (!stopped && expected_event.exists(t) && expected_event[t] == OUT_CONFIRM && s >= 0) begin
          int grid = event_grid[t];
          int target;
          c_ref = int'(stream[s].chip);
          sym_next = grid;
          while (sym_next < 2 * c_ref + 128) sym_next += pkt.n();
          target = confirm_block + 2 + pkt.sfd_after;
          if (target < pass_start_at.size()) begin
            int a = base_cycle + pass_start_at[target];
            int choice = random.range(0, 2);
            int at = choice == 0 ? a - random.range(1, 200) :
                     choice == 1 ? a + random.range(0, pkt.code_len + 7) : a + random.range(pkt.code_len + 8, 400);
            if (pkt.sfd_timeout && timeout_at < 0) timeout_at = at;
            else match_at = at;
          end
        end
        if (t == match_at && next_block == 0) quiet_from = t + 2;
        if (t == match_at && next_block > 0) begin
          // a match between the pass start and the first lag clears the flag of the pass in progress
          int a = base_cycle + pass_start_at[next_block - 1];
          int outcome = outcome_cycle(a);
          if (t >= a && t < a + pkt.code_len + 8) begin
            int first_lag = a + pkt.code_len + 8;
            if (expected_blk.exists(first_lag) && expected_blk[first_lag].qualified) qualified_blocks--;
            foreach (expected_blk[c]) if (c >= first_lag) expected_blk[c].qualified = 1'b0;
            foreach (expected_beats[k]) expected_beats[k].qualified = 1'b0;
          end
          quiet_from = (outcome > t ? outcome : t) + 2;
        end

        // the cycle-level model sees the same inputs from the cycle after arm
        if (t > arm_cycle && !in_reset)
          cuwb_model_acq_cycle(int'(smp.valid), int'(smp.chip), int'(smp.s0.re), int'(smp.s0.im), int'(smp.s1.re),
                               int'(smp.s1.im), int'(sym.valid), int'(sym.start), int'(sym.val.re),
                               int'(sym.val.im), int'(sfd.match), int'(sfd.timeout), int'(ctrl.abort));

        // drive
        vif.ctrl = ctrl;
        vif.smp = smp;
        vif.sym = sym;
        vif.sfd_evt = sfd;
        if (pkt.reset_at >= 0 && t == base_cycle + pkt.reset_at) begin
          vif.rst_n = 1'b0;
          in_reset = 1'b1;
          stopped = 1'b1;
          expected_beats.delete();
        end
        #3;

        // outputs of this cycle
        if (!in_reset && !skip) begin
          blk_t got = vif.blk;
          acq_evt_t evt = vif.evt;
          // the sweep closes a bin at a restart, which only the cycle-level model follows
          bit want_confirm = cuwb_model_acq_out(OUT_CONFIRM_CYCLE) != 0;
          bit want_false = cuwb_model_acq_out(OUT_FALSE_DET_CYCLE) != 0;
          bit blk_start_expected = !stopped && expected_blk_start.exists(t) && !(matched && t > match_at);

          // lag timing, then lag content in order of arrival
          sb.check(got.valid == (!stopped && expected_blk.exists(t)),
                   $sformatf("blk timing: valid %0d, lag %0d due %0d", got.valid, got.lag,
                             expected_blk.exists(t) ? int'(expected_blk[t].lag) : -1));
          if (!got.valid)
            sb.check(!got.first && !got.last && !got.qualified, "blk flags set while valid is low");
          if (got.valid) begin
            if (expected_beats.size() == 0) begin
              sb.check(1'b0, $sformatf("blk content: lag %0d with no lag expected", got.lag));
            end else begin
              blk_t want = expected_beats.pop_front();
              // the estimate command restarts the qualification, which only the cycle-level model follows
              want.qualified = cuwb_model_acq_out(OUT_BLK_QUALIFIED) != 0;
              sb.check(got == want,
                       $sformatf("blk content: got first %0d last %0d qual %0d lag %0d (%0d,%0d), model %0d %0d %0d %0d (%0d,%0d)",
                                 got.first, got.last, got.qualified, got.lag, int'(got.val.re), int'(got.val.im),
                                 want.first, want.last, want.qualified, want.lag, int'(want.val.re),
                                 int'(want.val.im)));
              beats++;
            end
          end
          sb.check(evt.blk_start == blk_start_expected,
                   $sformatf("blk_start %0d, expected %0d", evt.blk_start, blk_start_expected));
          sb.check(evt.confirm == want_confirm, $sformatf("confirm %0d, expected %0d", evt.confirm, want_confirm));
          sb.check(evt.false_det == want_false,
                   $sformatf("false_det %0d, expected %0d", evt.false_det, want_false));
          if (want_confirm) begin
            held_lag = int'(cuwb_model_acq_out(OUT_LAG));
            held_grid = int'(cuwb_model_acq_out(OUT_GRID));
            confirms++;
          end
          if (want_false) false_dets++;
          if (t > arm_cycle)
            sb.check(int'(evt.lag) == held_lag && int'(evt.grid) == held_grid,
                     $sformatf("lag %0d grid %0d, expected %0d %0d", evt.lag, evt.grid, held_lag, held_grid));
          sb.check(vif.nco.valid == (cuwb_model_acq_out(OUT_NCO_VALID) != 0) &&
                       longint'(vif.nco.inc) == cuwb_model_acq_out(OUT_NCO_INC) &&
                       longint'(vif.nco.phase) == cuwb_model_acq_out(OUT_NCO_PHASE) &&
                       longint'(vif.nco.drift) == cuwb_model_acq_out(OUT_NCO_DRIFT),
                   $sformatf("nco: valid %0d inc %0d phase %0d drift %0d, model %0d %0d %0d %0d", vif.nco.valid,
                             vif.nco.inc, vif.nco.phase, vif.nco.drift, cuwb_model_acq_out(OUT_NCO_VALID),
                             cuwb_model_acq_out(OUT_NCO_INC), cuwb_model_acq_out(OUT_NCO_PHASE),
                             cuwb_model_acq_out(OUT_NCO_DRIFT)));
          sb.check(longint'(evt.freq) == cuwb_model_acq_out(OUT_FREQ),
                   $sformatf("freq %0d, model %0d", evt.freq, cuwb_model_acq_out(OUT_FREQ)));

          // keyed strongest lags of the block against the model, in rank order
          if (!stopped && strong_due.exists(t)) begin
            strong_t want = strong_due[t];
            for (int k = 0; k < ACQ_STRONG; k++) begin
              strong_entry_t got_entry = vif.strong_list[k];
              sb.check(got_entry.valid && int'(got_entry.lag) == want.lag[k] &&
                           longint'(got_entry.key) == want.key[k] && int'(got_entry.val.re) == want.re[k] &&
                           int'(got_entry.val.im) == want.im[k],
                       $sformatf("strong list: block %0d rank %0d valid %0d lag %0d key %0d (%0d,%0d), model lag %0d key %0d (%0d,%0d)",
                                 want.block, k, got_entry.valid, got_entry.lag, got_entry.key,
                                 int'(got_entry.val.re), int'(got_entry.val.im), want.lag[k], want.key[k],
                                 want.re[k], want.im[k]));
            end
            strong_lists++;
          end

          // idle
          idle_known = 1'b1;
          if (stopped) idle_expected = 1;
          else if (t <= arm_cycle) idle_known = 1'b0;
          else if (!matched || t < quiet_from) idle_expected = 0;
          else idle_expected = 1;
          if (idle_known) sb.check(vif.evt.idle == idle_expected[0], $sformatf("idle %0d", vif.evt.idle));
        end

        @(posedge vif.clk);
        #1;
        if (in_reset) begin
          repeat (3) @(posedge vif.clk);
          #1;
          vif.rst_n = 1'b1;
          vif.ctrl = '0;
          #3;
          sb.check(vif.evt.idle && !vif.blk.valid && !vif.evt.confirm && !vif.evt.blk_start,
                   "outputs in the first cycle after reset");
          return;
        end
        if (stopped && t > base_cycle + pkt.abort_at + 200) return;
      end
    endtask
  endclass

endpackage

module tb_acq;
  import cuwb_pkg::*;
  import cuwb_unit_pkg::*;
  import tb_acq_pkg::*;

  `include "cuwb_unit_bench.svh"

  acq_if bus (.clk(clk));

  assign bus.strong_list = dut.u_strong.list_r;

  // the list is read as raw bits, so a change of the entry layout must stop the run
  initial begin
    if ($bits(dut.u_strong.list_r) != $bits(bus.strong_list))
      $fatal(1, "strong list is %0d bits, testbench expects %0d", $bits(dut.u_strong.list_r), $bits(bus.strong_list));
  end

  cuwb_acq dut (
    .i_clk    (clk),
    .i_rst_n  (bus.rst_n),
    .i_ctrl   (bus.ctrl),
    .i_cfg    (bus.cfg),
    .i_smp    (bus.smp),
    .i_sym    (bus.sym),
    .i_sfd_evt(bus.sfd_evt),
    .o_nco    (bus.nco),
    .o_blk    (bus.blk),
    .o_evt    (bus.evt)
  );

  acq_env env;

  // short symbol lengths, L and D
  int shapes[6][2] = '{'{31, 4}, '{64, 1}, '{31, 3}, '{32, 2}, '{127, 1}, '{40, 2}};

  function automatic acq_packet make(int unsigned seed, int shape);
    acq_packet pkt = new();
    rng random = new(seed);
    pkt.code_len = shapes[shape][0];
    pkt.spread = shapes[shape][1];
    pkt.random_code(random, random.range(0, 25));
    pkt.det_factor = random.chance_permille(600) ? 'h80 : random.range('h20, 'hFF);
    pkt.conf_factor = random.chance_permille(600) ? 'h80 : random.range('h20, 'hFF);
    pkt.lag_tol = random.chance_permille(600) ? 2 : random.range(0, 6);
    pkt.pre_start = random.chance_permille(500) ? 0 : random.range(0, 3 * pkt.b());
    pkt.delay = random.range(0, pkt.n() - 1);
    pkt.amplitude = 10.0 + 60.0 * random.uniform();
    pkt.phase = 6.2832 * random.uniform();
    pkt.echo = random.chance_permille(300) ? pkt.amplitude * (0.5 + 0.5 * random.uniform()) : 0.0;
    pkt.echo_lag = random.range(1, 40);
    pkt.sigma = 10.0 + 60.0 * random.uniform();
    pkt.drop_permille = random.chance_permille(500) ? 0 : random.range(0, 8);
    pkt.insert_permille = random.chance_permille(500) ? 0 : random.range(0, 8);
    pkt.blocks = random.range(8, 12);
    pkt.sfd_after = random.range(1, 3);
    pkt.arm_at = random.range(0, 6);
    return pkt;
  endfunction

  task automatic run(string name, int unsigned seed, acq_packet pkt);
    sb.begin_test(name);
    env.run(pkt, seed);
    $display("%-16s L %0d D %0d: %0d blocks, %0d lags, %0d lists, %0d confirms, %0d false, %0d qualified: %0d checks, %0d failed",
             name, pkt.code_len, pkt.spread, env.blocks_seen, env.beats, env.strong_lists, env.confirms,
             env.false_dets, env.qualified_blocks, sb.test_checks(), sb.test_failures());
  endtask

  // the longest symbols, noise but no echo, at the default factors
  function automatic acq_packet make_long(int unsigned seed, int code_len, int spread, rng code_random);
    acq_packet pkt = make(seed, 0);
    pkt.code_len = code_len;
    pkt.spread = spread;
    pkt.random_code(code_random, 10);
    pkt.pre_start = 0;
    pkt.amplitude = 60.0;
    pkt.sigma = 30.0;
    pkt.echo = 0.0;
    pkt.det_factor = 'h80;
    pkt.conf_factor = 'h80;
    pkt.lag_tol = 2;
    pkt.blocks = 6;
    pkt.sfd_after = 1;
    return pkt;
  endfunction

  initial begin
    acq_packet pkt;
    rng code_random;
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    sb = new();
    dog = new(sb, "acq unit test", 2_000_000);
    env = new(bus, sb);
    bus.cfg = '0;
    env.reset_dut(4);

    // strong preamble from chip 0, clean stream
    pkt = make(seed + 1, 0);
    pkt.pre_start = 0;
    pkt.amplitude = 80.0;
    pkt.sigma = 20.0;
    pkt.drop_permille = 0;
    pkt.insert_permille = 0;
    run("clean_31x4", seed + 1, pkt);
    pkt = make(seed + 2, 1);
    pkt.pre_start = 0;
    pkt.amplitude = 80.0;
    pkt.sigma = 20.0;
    run("clean_64x1", seed + 2, pkt);

    // noise only, false detections
    pkt = make(seed + 3, 1);
    pkt.amplitude = 0.0;
    pkt.echo = 0.0;
    pkt.det_factor = 'h40;
    pkt.conf_factor = 'h40;
    pkt.lag_tol = 6;
    pkt.search_timeouts = 1'b1;
    run("noise_only", seed + 3, pkt);

    // equal keys in the strongest-lag list: silence, then a noiseless preamble
    pkt = make(seed + 15, 1);
    pkt.amplitude = 0.0;
    pkt.echo = 0.0;
    pkt.sigma = 0.0;
    pkt.blocks = 4;
    run("silent", seed + 15, pkt);
    pkt = make(seed + 16, 3);
    pkt.pre_start = 0;
    pkt.amplitude = 40.0;
    pkt.phase = 0.0;
    pkt.echo = 0.0;
    pkt.sigma = 0.0;
    pkt.drop_permille = 0;
    pkt.insert_permille = 0;
    run("noiseless", seed + 16, pkt);

    // preamble starting inside a block, with drops and inserts
    pkt = make(seed + 4, 2);
    pkt.pre_start = pkt.b() + pkt.b() / 3;
    pkt.amplitude = 60.0;
    pkt.drop_permille = 6;
    pkt.insert_permille = 6;
    run("late_preamble", seed + 4, pkt);

    // sfd timeout, then a new confirmation
    pkt = make(seed + 5, 0);
    pkt.pre_start = 0;
    pkt.amplitude = 80.0;
    pkt.sfd_timeout = 1'b1;
    pkt.blocks = 14;
    run("sfd_timeout", seed + 5, pkt);

    // abort, abort with arm, reset, each followed by a packet
    pkt = make(seed + 6, 1);
    pkt.abort_at = 3 * pkt.b() + 100;
    run("abort", seed + 6, pkt);
    pkt = make(seed + 7, 1);
    pkt.abort_at = 2 * pkt.b() + 7;
    pkt.rearm_at = pkt.abort_at;
    run("abort_with_arm", seed + 7, pkt);
    pkt = make(seed + 8, 0);
    pkt.pre_start = 0;
    run("after_abort", seed + 8, pkt);
    pkt = make(seed + 9, 3);
    pkt.reset_at = 4 * pkt.b() + 33;
    run("reset", seed + 9, pkt);
    pkt = make(seed + 10, 3);
    pkt.arm_at = 0;
    run("after_reset", seed + 10, pkt);

    // a packet cut inside a pass, then re-armed
    pkt = make(seed + 11, 5);
    pkt.pre_start = 0;
    pkt.amplitude = 80.0;
    pkt.cut = 3 * pkt.b() + pkt.code_len * pkt.spread + 64 + pkt.code_len + 40;
    run("cut_in_pass", seed + 11, pkt);
    pkt = make(seed + 12, 5);
    pkt.arm_at = 0;
    run("rearm", seed + 12, pkt);

    // the longest symbols, with and without a partial last batch
    code_random = new(seed + 13);
    run("long_127x4", seed + 13, make_long(seed + 13, 127, 4, code_random));
    run("long_64x8", seed + 14, make_long(seed + 14, 64, 8, code_random));

    // random packets
    for (int k = 0; k < 8; k++) begin
      pkt = make(seed + 100 + k, k % 6);
      run($sformatf("random_%0d", k), seed + 100 + k, pkt);
    end

    sb.end_run("acq unit test");
  end

endmodule
