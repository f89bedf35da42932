// driven and sampled through the virtual interface
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

interface fp_if (
  input logic clk
);
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;

  logic      rst_n;
  ctrl_t     ctrl;
  cfg_t      cfg;
  cir_t      pre_cir;
  cir_t      sts_cir;
  acq_evt_t  acq_evt;
  sfd_evt_t  sfd_evt;
  feed_evt_t feed_evt;
  fe_evt_t   fe_evt;
  logic      noncoh;
  sts_energy_t sts_energy;
  sts_blank_t sts_blank;
  pre_fp_t   pre_fp;
  fp_res_t   res;
endinterface

package tb_fp_pkg;
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
  import cuwb_unit_pkg::*;

  import "DPI-C" function void cuwb_model_cfg_reset();
  import "DPI-C" function void cuwb_model_cfg_write(input int addr, input int unsigned data);
  import "DPI-C" function void cuwb_model_fp_start(input int sts);
  import "DPI-C" function void cuwb_model_fp_tap(input int addr, input longint unsigned pow);
  import "DPI-C" function void cuwb_model_fp_eval(input int win_base, input int pre_fp);
  import "DPI-C" function longint cuwb_model_fp_result(input int field);
  import "DPI-C" function void cuwb_model_fp_arm();
  import "DPI-C" function void cuwb_model_fp_cycle(
      input int abort_req, input int valid, input int first, input int last, input int sts, input int addr,
      input longint unsigned pow, input int blk_start, input int confirm, input int lag, input int match,
      input int timeout, input int rmarker, input int slip, input int win_base, input int unsigned frac_sum,
      input int frac_rmarker, input int noncoh);
  import "DPI-C" function longint cuwb_model_fp_out(input int field);
  import "DPI-C" function void cuwb_model_fp_energy(input int tap, input longint unsigned energy);
  import "DPI-C" function void cuwb_model_fp_blank(input int tap, input int unsigned count);

  localparam int REG_PRE_CFG = 'h040;
  localparam int REG_PRE_CODE0 = 'h080;
  localparam int REG_SFD_CFG = 'h050;
  localparam int REG_STS_CFG = 'h054;
  localparam int REG_STS_OFFSET = 'h05C;
  localparam int REG_FP_CFG = 'h064;
  localparam int REG_FP_CONS = 'h068;
  localparam int REG_FP_EDGE = 'h078;

  localparam int FP_NO_FP = 0;
  localparam int FP_INCONSISTENT = 1;
  localparam int FP_TS_REL = 2;
  localparam int FP_TAP = 3;
  localparam int FP_FRAC = 4;
  localparam int FP_POW = 5;
  localparam int FP_PEAK_POW = 6;
  localparam int FP_NOISE = 7;
  localparam int FP_QUALITY = 8;
  localparam int FP_PRE_TAP = 11;

  localparam int OUT_PRE_VALID = 0;
  localparam int OUT_PRE_TAP = 1;
  localparam int OUT_DONE = 2;
  localparam int OUT_NO_FP = 3;
  localparam int OUT_INCONSISTENT = 4;
  localparam int OUT_PRE_NONE = 5;
  localparam int OUT_TS_REL = 6;
  localparam int OUT_TAP = 7;
  localparam int OUT_FRAC = 8;
  localparam int OUT_POW = 9;
  localparam int OUT_PEAK_POW = 10;
  localparam int OUT_NOISE = 11;
  localparam int OUT_QUALITY = 12;
  localparam int OUT_PRE_FP = 13;
  localparam int OUT_PRE_POW = 14;
  localparam int OUT_PRE_N = 15;
  localparam int OUT_LEVEL_PRE = 16;
  localparam int OUT_LEVEL_STS = 17;
  localparam int OUT_SHORT = 18;
  localparam int OUT_OTHER = 19;
  localparam int OUT_INCOHERENT = 20;
  localparam int OUT_ENERGY = 21;
  localparam int OUT_INDEX = 22;
  localparam int OUT_BLANKED = 23;
  localparam int OUT_BLANK_FP = 24;

  localparam int COH_MIN = 192;
  localparam longint unsigned ENERGY_MAX = (64'd1 << STS_E_W) - 1;

  // how the energy of the first-path tap is drawn against lin(fp_pow) / 8
  localparam int COH_ANY = -2;
  localparam int COH_CLEAR = -1;
  localparam int COH_FAR_CLEAR = 0;
  localparam int COH_FAR_SET = 1;
  localparam int COH_EDGE_CLEAR = 2;
  localparam int COH_EDGE_SET = 3;

  localparam int BLANK_SHARE = 64;
  localparam int BLANK_MAX = (1 << STS_B_W) - 1;

  // how the blanked samples are drawn against the limit S * Np / BLANK_SHARE
  localparam int BLANK_ANY = -2;
  localparam int BLANK_RANDOM = -1;
  localparam int BLANK_FAR_CLEAR = 0;
  localparam int BLANK_FAR_SET = 1;
  localparam int BLANK_EDGE_CLEAR = 2;
  localparam int BLANK_EDGE_SET = 3;
  localparam int BLANK_AWAY = 4;

  // first-path taps whose neighbours wrap around the 16 elements
  localparam int BLANK_TAPS[4] = '{0, 15, 16, 255};

  // segment count and length for the limit cases, S * Np from 64 to 65,536
  localparam int BLANK_SEGMENTS[5] = '{1, 4, 1, 3, 2};
  localparam int BLANK_SEG_LEN[5] = '{1, 256, 16, 77, 200};

  // fixed latencies after the last tap of a pass
  localparam int PRE_DONE = 36;
  localparam int PRE_READY = 37;
  localparam int STS_DONE = 58;

  localparam longint unsigned POW_MAX = (64'd1 << POW_W) - 1;

  typedef longint unsigned energy_t[STS_E_TAPS];
  typedef int unsigned blank_t[STS_E_TAPS];

  // LG of pack(x)
  function automatic int log_code(longint unsigned x);
    int top = 0;
    int exponent = 0;
    int mantissa = int'(x);
    int index;
    if (x >= 1024) begin
      while ((x >> (top + 1)) != 0) top++;
      exponent = top - 9;
      mantissa = int'(x >> (top - 10)) - 1024;
    end
    index = mantissa >> 4;
    return 64 * exponent + int'($floor(64.0 * $ln(1.0 + (2.0 * index + 1.0) / 128.0) / $ln(2.0) + 0.5));
  endfunction

  function automatic longint unsigned lin_code(int code);
    int exponent = code >> 10;
    longint unsigned mantissa = longint'(code & 1023);
    return exponent == 0 ? mantissa : (1024 + mantissa) << (exponent - 1);
  endfunction

  // spread over the octaves of the width
  function automatic longint unsigned any_energy(rng random);
    longint unsigned value = {random.next(), random.next()} & ENERGY_MAX;
    return value >> random.range(0, STS_E_W - 1);
  endfunction

  // the sixth condition of the consistency flag
  function automatic bit incoherent(int fp_pow, longint unsigned energy);
    return log_code(lin_code(fp_pow)) < log_code(energy) + COH_MIN;
  endfunction

  function automatic int unsigned any_blank(rng random);
    return (random.next() & BLANK_MAX) >> random.range(0, STS_B_W - 1);
  endfunction

  // Bf, the largest count over the 16 pulse phases, and the seventh condition
  function automatic bit blanked(blank_t counts, int unsigned pulses, output int unsigned fp_count);
    fp_count = 0;
    foreach (counts[r]) if (counts[r] > fp_count) fp_count = counts[r];
    return BLANK_SHARE * longint'(fp_count) > longint'(pulses);
  endfunction

  // configuration of one packet, kept as register fields
  class fp_config;
    int code_len = 127;
    int spread = 4;
    int seg_count = 1;
    int seg_len = 16;
    int win_pre = 32;
    int sts_offset = 0;
    int sfd_len = 8;
    int noise_factor = 'hB0;
    int peak_frac = 'h04;
    int quantile = 32;
    int run_len = 1;
    int cons_taps = 8;
    int cons_pow = 'h40;
    int cons_pre = 'h80;
    int rel_frac = 'h80;
    int edge_curv = 223;
    int code[CODE_MAX];

    // ternary elements, also past CODE_LEN where they must be ignored
    function void draw_code(rng random);
      foreach (code[e]) begin
        int pick = random.range(0, 3);
        code[e] = pick == 2 ? 0 : pick;
      end
    endfunction

    function int nonzero();
      int count = 0;
      for (int e = 0; e < code_len; e++) count += code[e] != 0;
      return count;
    endfunction

    function int sym_smp();
      return 2 * code_len * spread;
    endfunction

    function int peak_tap();
      return sym_smp() >= 4 * PRE_SPAN ? PRE_SPAN : sym_smp() / 4;
    endfunction

    function void randomize_fields(rng random);
      int pairs[5][2] = '{'{31, 4}, '{64, 1}, '{127, 4}, '{64, 8}, '{127, 2}};
      int pick = random.range(0, 4);
      code_len = pairs[pick][0];
      spread = pairs[pick][1];
      seg_count = random.range(1, 4);
      seg_len = random.chance(50) ? 16 : random.range(16, 256);
      win_pre = random.chance(50) ? 32 : random.range(0, 255);
      sfd_len = random.chance(50) ? 8 : random.range(4, 64);
      sts_offset = random.range(0, 1 << 19);
      noise_factor = random.chance(50) ? 'hB0 : random.range(8, 255);
      peak_frac = random.chance(50) ? 'h04 : random.range(0, 255);
      quantile = random.chance(50) ? 32 : random.range(0, 63);
      run_len = random.chance(50) ? 1 : random.range(1, 7);
      cons_taps = random.chance(50) ? 8 : random.range(0, 255);
      cons_pow = random.chance(50) ? 'h40 : random.range(0, 255);
      cons_pre = random.chance(50) ? 'h80 : random.range(0, 255);
    endfunction

    function void write_model();
      cuwb_model_cfg_reset();
      cuwb_model_cfg_write(REG_PRE_CFG, code_len | (spread << 8));
      for (int word = 0; word < CODE_MAX / 16; word++) begin
        int unsigned data = 0;
        for (int k = 0; k < 16; k++) data |= int'(code[16 * word + k]) << (2 * k);
        cuwb_model_cfg_write(REG_PRE_CODE0 + 4 * word, data);
      end
      cuwb_model_cfg_write(REG_SFD_CFG, sfd_len | ('h80 << 8) | (256 << 16));
      cuwb_model_cfg_write(REG_STS_CFG, (seg_count - 1) | (seg_len << 8) | (win_pre << 24));
      cuwb_model_cfg_write(REG_STS_OFFSET, sts_offset);
      cuwb_model_cfg_write(REG_FP_CFG, noise_factor | (peak_frac << 8) | (quantile << 16) | (run_len << 24));
      cuwb_model_cfg_write(REG_FP_CONS, cons_taps | (cons_pow << 8) | (rel_frac << 16) | (cons_pre << 24));
      cuwb_model_cfg_write(REG_FP_EDGE, edge_curv);
    endfunction

    function cfg_t make_cfg();
      cfg_t cfg = '0;
      cfg.code_len = CODE_LEN_W'(code_len);
      cfg.spread = SPREAD_W'(spread);
      foreach (code[e]) cfg.code[e] = tern_t'(code[e]);
      cfg.det_factor = 8'h80;
      cfg.lag_tol = 4'd2;
      cfg.sfd_len = 7'(sfd_len);
      cfg.sfd_thr = 8'h80;
      cfg.sfd_timeout = 12'd256;
      cfg.seg_count_m1 = SEG_W'(seg_count - 1);
      cfg.seg_len = SEG_LEN_W'(seg_len);
      cfg.sts_offset = OFS_W'(sts_offset);
      cfg.win_pre = 8'(win_pre);
      cfg.dc_shift = 4'd10;
      cfg.blank_hold = 8'd4;
      cfg.drift_ratio = 16'h2000;
      cfg.rel_frac = 8'(rel_frac);
      cfg.noise_factor = 8'(noise_factor);
      cfg.peak_frac = 8'(peak_frac);
      cfg.quantile = 6'(quantile);
      cfg.run_len = 3'(run_len);
      cfg.cons_taps = 8'(cons_taps);
      cfg.cons_pow = 8'(cons_pow);
      cfg.cons_pre = 8'(cons_pre);
      cfg.edge_curv = EDGE_CURV_W'(edge_curv);
      return cfg;
    endfunction
  endclass

  // tap powers of one pass
  class cir_shape;
    longint unsigned pow[];
    real mean;

    function new(int taps);
      pow = new[taps];
      foreach (pow[k]) pow[k] = 0;
    endfunction

    function void add(int tap, real value);
      real total;
      if (tap < 0 || tap >= pow.size()) return;
      total = real'(pow[tap]) + value;
      pow[tap] = total >= real'(POW_MAX) ? POW_MAX : longint'(total);
    endfunction

    function void noise(rng random, real mean);
      this.mean = mean;
      foreach (pow[k]) add(k, -mean * $ln(random.uniform()));
    endfunction

    // a path with its pulse spread over the neighbouring taps
    function void path(rng random, int tap, real power);
      real side = 0.05 + 0.5 * random.uniform();
      real lead = side * (0.3 + 1.4 * random.uniform());
      add(tap, power);
      add(tap - 1, power * lead);
      add(tap + 1, power * side);
      add(tap - 2, power * lead * lead * 0.5);
      add(tap + 2, power * side * side * 0.5);
    endfunction
  endclass

  typedef struct {
    bit valid;
    bit first;
    bit last;
    bit sts;
    int addr;
    longint unsigned pow;
  } beat_t;

  // cycle-by-cycle stimulus of one packet
  class fp_schedule;
    beat_t beat[$];
    bit blk_start[$];
    bit match[$];
    int slip[$];
    int rmarker[$];
    bit confirm[$];
    int lag[$];
    bit timeout[$];
    bit abort[$];
    int reset_at = -1;

    // i_sts_energy and i_sts_blank, held around the STS pass and random elsewhere
    energy_t energy;
    blank_t blank;
    int energy_from = -1;
    int energy_until = -1;

    // first-path tap of the STS pass, as the model finds it before the run
    int fp_index = -1;

    function void idle(int cycles);
      repeat (cycles) begin
        beat_t none = '{default: 0};
        beat.push_back(none);
        blk_start.push_back(1'b0);
        match.push_back(1'b0);
        slip.push_back(0);
        rmarker.push_back(0);
        confirm.push_back(1'b0);
        lag.push_back(0);
        timeout.push_back(1'b0);
        abort.push_back(1'b0);
      end
    endfunction

    function int now();
      return beat.size();
    endfunction

    // taps in order with random idle cycles, returning the cycle of the last tap
    function int pass(rng random, cir_shape shape, int order[$], bit sts, int gap_percent);
      foreach (order[k]) begin
        beat_t b;
        while (random.chance(gap_percent)) idle(1);
        b.valid = 1'b1;
        b.first = k == 0;
        b.last = k == order.size() - 1;
        b.sts = sts;
        b.addr = order[k];
        b.pow = shape.pow[order[k]];
        idle(1);
        beat[$] = b;
      end
      return now() - 1;
    endfunction

    function void mark_blk_start(int cycle);
      if (cycle >= now()) idle(cycle - now() + 1);
      blk_start[cycle] = 1'b1;
    endfunction

    function void mark_match(int cycle, int slip_value, int rmarker_value = 0);
      if (cycle >= now()) idle(cycle - now() + 1);
      match[cycle] = 1'b1;
      slip[cycle] = slip_value;
      rmarker[cycle] = rmarker_value;
    endfunction

    function void mark_confirm(int cycle, int lag_value);
      if (cycle >= now()) idle(cycle - now() + 1);
      confirm[cycle] = 1'b1;
      lag[cycle] = lag_value;
    endfunction

    function void mark_timeout(int cycle);
      if (cycle >= now()) idle(cycle - now() + 1);
      timeout[cycle] = 1'b1;
    endfunction

    function void mark_abort(int cycle);
      if (cycle >= now()) idle(cycle - now() + 1);
      abort[cycle] = 1'b1;
    endfunction
  endclass

  typedef struct {
    bit no_fp;
    bit inconsistent;
    bit pre_none;
    longint ts_rel;
    int fp_tap;
    int fp_frac;
    int fp_pow;
    int peak_pow;
    int noise;
    int quality;
    int pre_fp;
  } result_t;

  class fp_env;
    virtual fp_if vif;
    scoreboard sb;
    rng random;
    rng extra;
    rng junk;
    rng blanks;
    fp_config cfg;

    // combining mode of the STS pass, random in every other cycle
    bit noncoh;

    // results whose flag the STS power per pulse decided, set and clear
    int level_short;
    int level_kept;

    // results whose flag the coherence test decided, set and clear, and
    // those decided by one LG step
    energy_t sts_energy;
    int coh_set;
    int coh_clear;
    int coh_edge_set;
    int coh_edge_clear;

    // results whose flag the blanking test decided, in all and at the limit,
    // at the limit by the pulse phase that alone holds Bf, by first-path tap
    // and the element of Bf among j - 1, j and j + 1, with Bf on a wrapped
    // element, at the smallest and largest S * Np, and with the elements
    // j - 1, j and j + 1 at most at the limit while another phase is above
    // it, in all and by one count
    blank_t sts_blank;
    int blank_set;
    int blank_clear;
    int blank_edge_set;
    int blank_edge_clear;
    int blank_phase_set[STS_E_TAPS];
    int blank_phase_clear[STS_E_TAPS];
    int blank_tap_set[4][3];
    int blank_tap_clear[4][3];
    int blank_wrap_set;
    int blank_wrap_clear;
    int blank_small_set;
    int blank_small_clear;
    int blank_large_set;
    int blank_large_clear;
    int blank_away_set;
    int blank_away_edge_set;

    // feed values held through the packet
    int unsigned win_base;
    int unsigned frac_sum;
    int unsigned frac_rmarker;

    // expected state
    int block_starts;
    int confirm_lag;
    int kept_tap[$];
    longint kept_end[$];
    longint pass_end;
    int pass_epoch;
    int epoch;
    int incoming_epoch;
    longint incoming_end;
    bit matched;
    bit frozen;
    bit frozen_found;
    int frozen_tap;
    int slip_latched;
    bit in_pass;
    bit sts_seen;
    int frozen_at;
    int busy_from;
    int busy_until;
    int done_at;
    bit result_valid;
    result_t expected;
    int incoming_tap;
    int incoming_at;
    int passes;
    int results;

    function new(virtual fp_if vif, scoreboard sb);
      this.vif = vif;
      this.sb = sb;
    endfunction

    function void clear_inputs();
      vif.ctrl = '0;
      vif.pre_cir = '0;
      vif.sts_cir = '0;
      vif.acq_evt = '0;
      vif.sfd_evt = '0;
      vif.feed_evt = '0;
      vif.fe_evt = '0;
      vif.noncoh = 1'b0;
      vif.sts_energy = '0;
      vif.sts_blank = '0;
    endfunction

    function void clear_expected();
      block_starts = 0;
      confirm_lag = 0;
      kept_tap.delete();
      kept_end.delete();
      pass_end = 0;
      epoch = 0;
      matched = 1'b0;
      frozen = 1'b0;
      frozen_found = 1'b0;
      slip_latched = 0;
      in_pass = 1'b0;
      sts_seen = 1'b0;
      busy_from = -1;
      busy_until = -1;
      done_at = -1;
      result_valid = 1'b0;
      expected = '{default: 0};
      incoming_at = -1;
    endfunction

    task automatic reset_dut(int cycles);
      vif.rst_n = 1'b0;
      clear_inputs();
      repeat (cycles) @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
      clear_expected();
    endtask

    function result_t sts_expected();
      result_t r;
      longint unsigned units = longint'(cfg.seg_count) * cfg.seg_len;
      longint ft;
      longint sample;
      longint formula;
      bit short_sts = cuwb_model_fp_out(OUT_SHORT) != 0;
      bit other = cuwb_model_fp_out(OUT_OTHER) != 0;
      bit coh = cuwb_model_fp_out(OUT_INCOHERENT) != 0;
      bit blank_flag = cuwb_model_fp_out(OUT_BLANKED) != 0;
      longint unsigned ef = longint'(cuwb_model_fp_out(OUT_ENERGY));
      r.no_fp = cuwb_model_fp_out(OUT_NO_FP) != 0;
      r.inconsistent = cuwb_model_fp_out(OUT_INCONSISTENT) != 0;
      r.pre_none = cuwb_model_fp_out(OUT_PRE_NONE) != 0;
      r.fp_tap = int'(cuwb_model_fp_out(OUT_TAP));
      r.fp_frac = int'(cuwb_model_fp_out(OUT_FRAC));
      r.fp_pow = int'(cuwb_model_fp_out(OUT_POW));
      r.peak_pow = int'(cuwb_model_fp_out(OUT_PEAK_POW));
      r.noise = int'(cuwb_model_fp_out(OUT_NOISE));
      r.quality = int'(cuwb_model_fp_out(OUT_QUALITY));
      r.pre_fp = int'(cuwb_model_fp_out(OUT_PRE_FP));
      r.ts_rel = cuwb_model_fp_out(OUT_TS_REL);
      if (!other && short_sts && !coh && !blank_flag) level_short++;
      if (!other && !short_sts && !coh && !blank_flag) level_kept++;

      // the coherence test again, on the element this testbench drove
      if (!r.no_fp) begin
        int fp_index = int'(cuwb_model_fp_out(OUT_INDEX));
        longint unsigned driven = sts_energy[fp_index % STS_E_TAPS];
        bit rule = incoherent(r.fp_pow, driven);
        int margin = log_code(driven) + COH_MIN - log_code(lin_code(r.fp_pow));
        sb.check(ef == driven && coh == rule,
                 $sformatf("model Ef %0d incoherent %0d, testbench E[%0d] %0d incoherent %0d", ef, coh,
                           fp_index % STS_E_TAPS, driven, rule));
        if (!other && !short_sts && !blank_flag) begin
          if (rule) coh_set++;
          else coh_clear++;
          if (margin == 1) coh_edge_set++;
          if (margin == 0) coh_edge_clear++;
        end
      end

      // The blanking test again, on the elements this testbench drove. Bf
      // does not depend on the first path, so it is checked without one too.
      begin
        int j = int'(cuwb_model_fp_out(OUT_INDEX));
        int unsigned pulses = cfg.seg_count * 64 * cfg.seg_len;
        int unsigned fp_count;
        int unsigned near_count = 0;
        int most_phase = -1;
        int most_at = -2;
        int most_ties = 0;
        bit rule = blanked(sts_blank, pulses, fp_count);
        longint excess = BLANK_SHARE * longint'(fp_count) - longint'(pulses);
        sb.check(blank_flag == rule && cuwb_model_fp_out(OUT_BLANK_FP) == longint'(fp_count),
                 $sformatf("model Bf %0d blanked %0d, testbench Bf %0d blanked %0d, S*Np %0d",
                           cuwb_model_fp_out(OUT_BLANK_FP), blank_flag, fp_count, rule, pulses));
        foreach (sts_blank[k])
          if (sts_blank[k] == fp_count) begin
            most_phase = k;
            most_ties++;
          end
        for (int d = -1; d <= 1; d++) begin
          int k = (j + STS_E_TAPS + d) % STS_E_TAPS;
          if (sts_blank[k] > near_count) near_count = sts_blank[k];
          if (k == most_phase) most_at = d;
        end
        if (!other && !short_sts && !coh) begin
          if (rule) blank_set++;
          else blank_clear++;
          if (excess == BLANK_SHARE) blank_edge_set++;
          if (excess == 0) blank_edge_clear++;
          if (most_ties == 1 && excess == BLANK_SHARE) blank_phase_set[most_phase]++;
          if (most_ties == 1 && excess == 0) blank_phase_clear[most_phase]++;
          foreach (BLANK_TAPS[k])
            if (j == BLANK_TAPS[k] && most_ties == 1 && most_at > -2 && excess == BLANK_SHARE)
              blank_tap_set[k][most_at + 1]++;
            else if (j == BLANK_TAPS[k] && most_ties == 1 && most_at > -2 && excess == 0)
              blank_tap_clear[k][most_at + 1]++;
          if (most_ties == 1 && (j % STS_E_TAPS == 0 && most_at == -1 || j % STS_E_TAPS == 15 && most_at == 1)) begin
            if (excess == BLANK_SHARE) blank_wrap_set++;
            if (excess == 0) blank_wrap_clear++;
          end
          if (pulses == 64 && excess == BLANK_SHARE) blank_small_set++;
          if (pulses == 64 && excess == 0) blank_small_clear++;
          if (pulses == 65536 && excess == BLANK_SHARE) blank_large_set++;
          if (pulses == 65536 && excess == 0) blank_large_clear++;
          if (rule && BLANK_SHARE * longint'(near_count) <= longint'(pulses)) begin
            blank_away_set++;
            if (excess == BLANK_SHARE) blank_away_edge_set++;
          end
        end
      end

      // the freeze as this testbench follows it, as a check on the model
      sb.check(r.pre_fp == (frozen ? frozen_tap : 0) && r.pre_none == (frozen && !frozen_found),
               $sformatf("model pre_fp %0d pre_none %0d, testbench %0d %0d", r.pre_fp, r.pre_none,
                         frozen ? frozen_tap : 0, frozen && !frozen_found));

      // the timestamp formula again, as a check on the model
      ft = longint'((frac_rmarker + 2) / 4) - longint'((longint'(frac_sum) + 128 * units) / (256 * units));
      sample = longint'(win_base) - 2 * longint'(cfg.sts_offset) + r.fp_tap + slip_latched;
      formula = r.no_fp ? 0 : 64 * sample + r.fp_frac + ft;
      formula = longint'(signed'(formula[TS_W-1:0]));
      sb.check(formula == r.ts_rel, $sformatf("model ts_rel %0d, chapter formula %0d", r.ts_rel, formula));
      return r;
    endfunction

    function void check_result(result_t r, string when);
      fp_res_t o = vif.res;
      sb.check(o.no_fp == r.no_fp && o.inconsistent == r.inconsistent && o.pre_none == r.pre_none &&
               longint'(o.ts_rel) == r.ts_rel &&
               int'(o.fp_tap) == r.fp_tap && int'(o.fp_frac) == r.fp_frac && int'(o.fp_pow) == r.fp_pow &&
               int'(o.peak_pow) == r.peak_pow && int'(o.noise) == r.noise && int'(o.quality) == r.quality &&
               int'(o.pre_fp) == r.pre_fp,
               $sformatf({"%s: no_fp %0d incons %0d pre_none %0d ts %0d tap %0d frac %0d fp_pow %0h peak %0h ",
                          "noise %0h quality %0d pre_fp %0d; expected %0d %0d %0d %0d %0d %0d %0h %0h %0h %0d %0d"},
                         when, o.no_fp, o.inconsistent, o.pre_none, o.ts_rel, o.fp_tap, o.fp_frac, o.fp_pow,
                         o.peak_pow, o.noise, o.quality, o.pre_fp, r.no_fp, r.inconsistent, r.pre_none, r.ts_rel,
                         r.fp_tap, r.fp_frac, r.fp_pow, r.peak_pow, r.noise, r.quality, r.pre_fp));
    endfunction

    // Runs a schedule. The arm is in cycle 0, after a reset or an earlier packet.
    task automatic run(fp_schedule plan);
      int last = plan.now() + STS_DONE + 20;
      bit skip_check;
      plan.idle(STS_DONE + 21);
      sts_energy = plan.energy;
      sts_blank = plan.blank;
      for (int t = 0; t <= last; t++) begin
        beat_t b = plan.beat[t];
        cir_t cir = '0;
        ctrl_t ctrl = '0;
        bit noncoh_in;
        sts_energy_t energy_in;
        sts_blank_t blank_in;
        int lag_in;
        int rmarker_in;
        int slip_in;
        sb.cycle++;
        skip_check = 1'b0;

        if (t == 0) begin
          ctrl.arm = 1'b1;
          clear_expected();
          skip_check = 1'b1;
          cuwb_model_fp_arm();
        end
        if (plan.abort[t]) begin
          ctrl.abort = 1'b1;
          kept_tap.delete();
          kept_end.delete();
          epoch++;
          matched = 1'b0;
          frozen = 1'b0;
          frozen_found = 1'b0;
          in_pass = 1'b0;
          busy_until = -1;
          done_at = -1;
          incoming_at = -1;
          skip_check = 1'b1;
          sts_seen = 1'b1;
        end

        // inputs
        vif.ctrl = ctrl;
        vif.acq_evt = '0;
        vif.acq_evt.blk_start = plan.blk_start[t];
        vif.acq_evt.confirm = plan.confirm[t];
        lag_in = plan.confirm[t] ? plan.lag[t] : random.range(0, 1023);
        rmarker_in = plan.match[t] ? plan.rmarker[t] : random.range(0, (1 << 25) - 1);
        slip_in = plan.match[t] ? plan.slip[t] : random.range(-128, 127);
        noncoh_in = b.valid && b.sts && b.first ? noncoh : extra.chance(50);
        vif.acq_evt.lag = LAG_W'(lag_in);
        vif.sfd_evt = '0;
        vif.sfd_evt.match = plan.match[t];
        vif.sfd_evt.timeout = plan.timeout[t];
        vif.sfd_evt.rmarker = SIDX_W'(rmarker_in);
        vif.fe_evt = '0;
        vif.fe_evt.slip = SLIP_W'(slip_in);
        vif.noncoh = noncoh_in;
        foreach (energy_in[r]) begin
          longint unsigned value = t >= plan.energy_from && t <= plan.energy_until ? plan.energy[r] :
              any_energy(junk);
          energy_in[r] = STS_E_W'(value);
          cuwb_model_fp_energy(r, value);
        end
        vif.sts_energy = energy_in;
        foreach (blank_in[r]) begin
          int unsigned value = t >= plan.energy_from && t <= plan.energy_until ? plan.blank[r] : any_blank(blanks);
          blank_in[r] = STS_B_W'(value);
          cuwb_model_fp_blank(r, value);
        end
        vif.sts_blank = blank_in;
        vif.feed_evt = '0;
        vif.feed_evt.win_base = SIDX_W'(win_base);
        vif.feed_evt.frac_sum = frac_sum;
        vif.feed_evt.frac_rmarker = FRAC_W'(frac_rmarker);
        cir.valid = b.valid;
        cir.first = b.first;
        cir.last = b.last;
        cir.addr = LAG_W'(b.addr);
        cir.pow = POW_W'(b.pow);
        vif.pre_cir = b.valid && !b.sts ? cir : '0;
        vif.sts_cir = b.valid && b.sts ? cir : '0;
        if (t == plan.reset_at) vif.rst_n = 1'b0;
        cuwb_model_fp_cycle(plan.abort[t], b.valid, b.first, b.last, b.sts, b.addr, b.pow, plan.blk_start[t],
                            plan.confirm[t], lag_in, plan.match[t], plan.timeout[t], rmarker_in, slip_in,
                            int'(win_base), frac_sum, int'(frac_rmarker), noncoh_in);

        // block count, confirmed lag and the results ready in this cycle
        if (!plan.abort[t]) begin
          if (plan.blk_start[t]) block_starts++;
          if (plan.confirm[t]) confirm_lag = plan.lag[t];
          if (incoming_at == t && incoming_epoch == epoch) begin
            kept_tap.push_back(incoming_tap);
            kept_end.push_back(incoming_end);
            if (kept_tap.size() > 9) begin
              void'(kept_tap.pop_front());
              void'(kept_end.pop_front());
            end
          end
          if (incoming_at == t) incoming_at = -1;
          if (b.valid && b.first && !b.sts) begin
            pass_end = 8 * longint'(cfg.sym_smp()) * (block_starts > 1 ? block_starts - 1 : 0) + confirm_lag;
            pass_epoch = epoch;
          end
        end
        // model, tap by tap
        if (b.valid && !plan.abort[t] && (b.first || in_pass)) begin
          if (b.first) begin
            cuwb_model_fp_start(b.sts);
            in_pass = 1'b1;
            busy_from = t + 1;
            busy_until = 1 << 30;
            if (b.sts) begin
              result_valid = 1'b0;
              sts_seen = 1'b1;
            end
          end
          cuwb_model_fp_tap(b.addr, b.pow);
          if (b.last) begin
            in_pass = 1'b0;
            passes++;
            if (b.sts) begin
              busy_until = t + STS_DONE;
              done_at = t + STS_DONE;
            end else begin
              cuwb_model_fp_eval(0, 0);
              busy_until = t + PRE_DONE;
              if (cuwb_model_fp_result(FP_NO_FP) == 0) begin
                incoming_tap = int'(cuwb_model_fp_result(FP_PRE_TAP));
                incoming_end = pass_end;
                incoming_epoch = pass_epoch;
                incoming_at = t + PRE_READY;
              end
            end
          end
        end
        if (t == done_at) begin
          expected = sts_expected();
          result_valid = 1'b1;
        end

        // a timeout drops the kept results and the passes in progress, then
        // the first match fixes F from the latest block ending before the SFD
        if (plan.timeout[t] && !plan.abort[t]) begin
          kept_tap.delete();
          kept_end.delete();
          epoch++;
        end
        if (plan.match[t] && !matched && !plan.abort[t]) begin
          longint sfd_start = longint'(plan.rmarker[t]) - longint'(cfg.sfd_len) * cfg.sym_smp();
          matched = 1'b1;
          slip_latched = plan.slip[t];
          frozen = 1'b1;
          frozen_at = t + 1;
          frozen_found = 1'b0;
          frozen_tap = cfg.peak_tap();
          for (int i = kept_tap.size() - 1; i >= 0 && !frozen_found; i--)
            if (kept_end[i] <= sfd_start) begin
              frozen_found = 1'b1;
              frozen_tap = kept_tap[i];
            end
        end

        #3;

        // outputs of this cycle
        if (vif.rst_n && !skip_check) begin
          bit idle_expected = !(t >= busy_from && t < busy_until);
          sb.check(vif.res.idle == idle_expected, $sformatf("idle %0d, expected %0d", vif.res.idle, idle_expected));
          sb.check(vif.pre_fp.valid == (frozen && t > frozen_at),
                   $sformatf("pre_fp valid %0d, frozen %0d since %0d", vif.pre_fp.valid, frozen, frozen_at));
          if (vif.pre_fp.valid && frozen)
            sb.check(int'(vif.pre_fp.tap) == frozen_tap,
                     $sformatf("pre_fp tap %0d, expected %0d", vif.pre_fp.tap, frozen_tap));
          if (!sts_seen) begin
            fp_res_t cleared = vif.res;
            cleared.idle = 1'b0;
            cleared.pre_fp = '0;
            cleared.pre_none = 1'b0;
            sb.check(cleared == '0, "result fields not cleared after arm");
          end
          sb.check(vif.res.done == (t == done_at), $sformatf("done %0d at %0d", vif.res.done, done_at));
          sb.check(cuwb_model_fp_out(OUT_DONE) == longint'(t == done_at) &&
                   cuwb_model_fp_out(OUT_PRE_VALID) == longint'(frozen && t > frozen_at) &&
                   (!frozen || t <= frozen_at || cuwb_model_fp_out(OUT_PRE_TAP) == longint'(frozen_tap)),
                   $sformatf("model done %0d pre_fp %0d/%0d, testbench done at %0d, frozen %0d since %0d tap %0d",
                             cuwb_model_fp_out(OUT_DONE), cuwb_model_fp_out(OUT_PRE_VALID),
                             cuwb_model_fp_out(OUT_PRE_TAP), done_at, frozen, frozen_at, frozen_tap));
          if (result_valid) begin
            check_result(expected, t == done_at ? "result" : "held result");
            if (t == done_at) results++;
          end
        end

        @(posedge vif.clk);
        #1;
        if (t == plan.reset_at) begin
          repeat (3) @(posedge vif.clk);
          #1;
          vif.rst_n = 1'b1;
          clear_expected();
          #3;
          sb.check(vif.res.idle && !vif.pre_fp.valid && !vif.res.done, "outputs in the first cycle after reset");
          return;
        end
      end
    endtask
  endclass

endpackage

module tb_fp;
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
  import cuwb_unit_pkg::*;
  import tb_fp_pkg::*;

  `include "cuwb_unit_bench.svh"

  fp_if bus (.clk(clk));

  cuwb_fp dut (
    .i_clk     (clk),
    .i_rst_n   (bus.rst_n),
    .i_ctrl    (bus.ctrl),
    .i_cfg     (bus.cfg),
    .i_pre_cir (bus.pre_cir),
    .i_sts_cir (bus.sts_cir),
    .i_acq_evt (bus.acq_evt),
    .i_sfd_evt (bus.sfd_evt),
    .i_feed_evt(bus.feed_evt),
    .i_fe_evt  (bus.fe_evt),
    .i_noncoh  (bus.noncoh),
    .i_sts_energy(bus.sts_energy),
    .i_sts_blank(bus.sts_blank),
    .o_pre_fp  (bus.pre_fp),
    .o_res     (bus.res)
  );

  fp_env env;
  rng random;

  function automatic void order_ascending(int count, ref int order[$]);
    order.delete();
    for (int k = 0; k < count; k++) order.push_back(k);
  endfunction

  // preamble pass around the peak tap, with an optional earlier path
  function automatic cir_shape preamble_cir(fp_config cfg, int early);
    cir_shape shape = new(cfg.sym_smp());
    real mean = 2.0 ** random.range(2, 36);
    int peak = cfg.peak_tap() + random.range(-2, 2);
    shape.noise(random, mean);
    shape.path(random, peak, mean * (10.0 ** (random.range(15, 40) / 10.0)));
    if (early > 0) shape.path(random, peak - early, mean * (10.0 ** (random.range(8, 30) / 10.0)));
    return shape;
  endfunction

  function automatic cir_shape sts_cir(fp_config cfg, int first, int peak, real first_db, real snr_db);
    cir_shape shape = new(NTAP);
    real mean = 2.0 ** random.range(0, 32);
    shape.noise(random, mean);
    if (peak >= 0) shape.path(random, peak, mean * (10.0 ** (snr_db / 10.0)));
    if (first >= 0 && first != peak) shape.path(random, first, mean * (10.0 ** ((snr_db - first_db) / 10.0)));
    return shape;
  endfunction

  function automatic void add_pre_pass(fp_schedule plan, fp_config cfg, int gap_percent);
    int order[$];
    order_ascending(cfg.sym_smp(), order);
    order.shuffle();
    void'(plan.pass(random, preamble_cir(cfg, random.chance(50) ? random.range(3, 40) : 0), order, 1'b0,
                    gap_percent));
  endfunction

  // preamble pass with one path at the peak tap and a given noise level
  function automatic void add_level_pass(fp_schedule plan, fp_config cfg, real mean, real power);
    cir_shape shape = new(cfg.sym_smp());
    int order[$];
    shape.noise(random, mean);
    shape.path(random, cfg.peak_tap() + random.range(-2, 2), power);
    order_ascending(cfg.sym_smp(), order);
    order.shuffle();
    void'(plan.pass(random, shape, order, 1'b0, random.range(0, 30)));
  endfunction

  function automatic int add_sts_pass(fp_schedule plan, cir_shape shape, int gap_percent, int coh_mode = COH_ANY,
                                      int blank_mode = BLANK_ANY, int blank_side = -2, int blank_phase = -1);
    int order[$];
    int first = plan.now();
    int last;
    order_ascending(NTAP, order);
    last = plan.pass(random, shape, order, 1'b1, gap_percent);
    while (!plan.beat[first].valid) first++;
    draw_energy(plan, shape, coh_mode);
    draw_blank(plan, env.cfg, blank_mode, blank_side, blank_phase);
    plan.energy_from = first - random.range(1, 8);
    if (plan.energy_from < 1) plan.energy_from = 1;
    plan.energy_until = last + STS_DONE + 2;
    return last;
  endfunction

  // Energies for the STS pass of a shape. The first-path tap takes its
  // element from the mode, near lin(fp_pow) / 8 (one LG step either side of
  // the limit) or far from it, and the other elements fall on the other side
  // of the limit or anywhere.
  function automatic void draw_energy(fp_schedule plan, cir_shape shape, int mode);
    int fp_pow;
    int fp_index;
    int target;
    longint unsigned clear_max;
    longint unsigned low;
    longint unsigned high;
    bit can_clear;
    bit can_set;

    // first path of the shape, which the freeze does not change
    cuwb_model_fp_start(1);
    foreach (shape.pow[k]) cuwb_model_fp_tap(k, shape.pow[k]);
    cuwb_model_fp_eval(0, 0);
    fp_pow = int'(cuwb_model_fp_result(FP_POW));
    fp_index = int'(cuwb_model_fp_result(FP_PRE_TAP));
    target = fp_index % STS_E_TAPS;
    plan.fp_index = fp_index;

    // largest energy that keeps the test passed
    can_clear = !incoherent(fp_pow, 0);
    low = 0;
    high = ENERGY_MAX;
    while (can_clear && low < high) begin
      longint unsigned middle = low + (high - low + 1) / 2;
      if (incoherent(fp_pow, middle)) high = middle - 1;
      else low = middle;
    end
    clear_max = low;
    can_set = !can_clear || clear_max < ENERGY_MAX;

    if (mode == COH_ANY) mode = random.range(COH_FAR_CLEAR, COH_EDGE_SET);
    if (mode == COH_CLEAR) mode = random.chance(50) ? COH_FAR_CLEAR : COH_EDGE_CLEAR;
    if (!can_set && (mode == COH_FAR_SET || mode == COH_EDGE_SET)) mode = COH_EDGE_CLEAR;
    if (!can_clear && (mode == COH_FAR_CLEAR || mode == COH_EDGE_CLEAR)) mode = COH_EDGE_SET;
    foreach (plan.energy[r]) begin
      longint unsigned value = any_energy(random);
      bit set = mode == COH_FAR_SET || mode == COH_EDGE_SET;
      bit near = mode == COH_EDGE_CLEAR || mode == COH_EDGE_SET;
      if (r != target && random.chance(50)) begin
        set = !set;
        near = random.chance(30);
      end else if (r != target) begin
        plan.energy[r] = value;
        continue;
      end
      if (set && !can_set || !set && !can_clear) begin
        plan.energy[r] = value;
      end else if (set) begin
        int shift = near ? 0 : random.range(1, 8);
        plan.energy[r] = clear_max + 1;
        while (shift > 0 && plan.energy[r] <= ENERGY_MAX >> 1) begin
          plan.energy[r] = plan.energy[r] << 1;
          shift--;
        end
      end else begin
        plan.energy[r] = near ? clear_max : random.chance(10) ? 0 : clear_max >> random.range(1, 12);
      end
    end
  endfunction

  // Blanked samples for the STS pass. Bf goes on the element at the given
  // offset from the first-path tap j (-1 to 14, drawn when below -1), or on
  // the given pulse phase when that is not negative, with a count drawn from
  // the mode, exactly at the limit S * Np / BLANK_SHARE or one above it, or
  // far from it. At the limit and far below it the other 15 elements stay
  // below the limit, and one above it they stay at most at the limit. Far
  // above it they take any count. In BLANK_AWAY, Bf goes on a phase away from
  // j - 1, j and j + 1, at one above the limit or anywhere above it, while
  // those three stay at most at the limit, so that only that phase sets the
  // flag. The offset then lies in 2 to 14, and a given phase is used when it
  // is away.
  function automatic void draw_blank(fp_schedule plan, fp_config cfg, int mode, int side, int phase = -1);
    rng draw = env.blanks;
    int j = plan.fp_index < 0 ? 0 : plan.fp_index;
    int taps[3] = '{(j + 15) % STS_E_TAPS, j % STS_E_TAPS, (j + 1) % STS_E_TAPS};
    int limit = cfg.seg_count * cfg.seg_len;
    int top;
    int at;

    if (mode == BLANK_ANY) mode = draw.range(BLANK_RANDOM, BLANK_AWAY);
    if (mode == BLANK_RANDOM) begin
      foreach (plan.blank[r]) plan.blank[r] = any_blank(draw);
      return;
    end
    if (mode == BLANK_AWAY) begin
      if (phase >= 0 && !(phase inside {taps})) at = phase;
      else at = (j + (side >= 2 ? side : draw.range(2, 14))) % STS_E_TAPS;
    end else if (phase >= 0) begin
      at = phase % STS_E_TAPS;
    end else begin
      if (side < -1) side = draw.range(-1, 1);
      at = (j + STS_E_TAPS + side) % STS_E_TAPS;
    end

    case (mode)
      BLANK_EDGE_CLEAR: top = limit;
      BLANK_EDGE_SET: top = limit + 1;
      BLANK_AWAY: top = draw.chance(50) ? limit + 1 : draw.range(limit + 2, BLANK_MAX);
      BLANK_FAR_CLEAR: top = draw.chance(20) ? 0 : draw.range(0, limit - 1);
      default: top = draw.chance(30) ? draw.range(limit + 2, BLANK_MAX) : draw.range(limit + 2, 4 * limit + 2);
    endcase

    foreach (plan.blank[r]) begin
      bit near = r inside {taps};
      case (mode)
        BLANK_FAR_CLEAR: plan.blank[r] = draw.chance(10) || top == 0 ? top : draw.range(0, top - 1);
        BLANK_EDGE_CLEAR: plan.blank[r] = draw.chance(10) ? 0 : draw.range(0, limit - 1);
        BLANK_EDGE_SET: plan.blank[r] = draw.chance(30) ? limit : draw.range(0, limit);
        BLANK_AWAY:
          if (near || top == limit + 1 || draw.chance(50)) plan.blank[r] = draw.chance(30) ? limit : draw.range(0, limit);
          else plan.blank[r] = draw.chance(50) ? any_blank(draw) : draw.range(0, BLANK_MAX);
        default: plan.blank[r] = draw.chance(50) ? any_blank(draw) : draw.range(0, BLANK_MAX);
      endcase
    end
    // one of the first-path elements exactly at the limit in half the away cases
    if (mode == BLANK_AWAY && draw.chance(50)) plan.blank[taps[draw.range(0, 2)]] = limit;
    plan.blank[at] = top;
  endfunction

  task automatic start(string name, int unsigned seed, fp_config cfg);
    sb.begin_test(name);
    random = new(seed);
    env.random = random;
    env.extra = new(seed ^ 32'h3C3C_A5A5);
    env.junk = new(seed ^ 32'h5A5A_0F0F);
    env.blanks = new(seed ^ 32'h0B1A_4C5D);
    env.noncoh = env.extra.chance(50);
    env.cfg = cfg;
    cfg.draw_code(env.extra);
    cfg.write_model();
    bus.cfg = cfg.make_cfg();
    env.win_base = random.range(0, (1 << 25) - 1);
    env.frac_rmarker = random.range(0, 255);
    env.frac_sum = random.range(0, 255) * 64 * cfg.seg_count * cfg.seg_len + random.range(0, 4000);
    env.passes = 0;
    env.results = 0;
  endtask

  task automatic finish(string name);
    string outcome = $sformatf("no_fp %0d, inconsistent %0d, tap %0d.%0d, pre_fp %0d", env.expected.no_fp,
                               env.expected.inconsistent, env.expected.fp_tap, env.expected.fp_frac,
                               env.expected.pre_fp);
    $display("%-18s %0d passes, %0d results (%s): %0d checks, %0d failed", name, env.passes, env.results, outcome,
             sb.test_checks(), sb.test_failures());
  endtask

  // preamble passes with block starts, the match, then the STS pass
  task automatic packet(string name, int unsigned seed, fp_config cfg, int kind, int lead = 8);
    fp_schedule plan = new();
    int match_at;
    int lag;
    int starts;
    longint last_end;
    longint sfd;
    cir_shape shape;
    start(name, seed, cfg);
    plan.idle(lead + (lead > 4 ? random.range(0, 4) : 0));

    // preamble passes after the confirmation, each after one or two block starts
    lag = random.range(0, cfg.sym_smp() - 1);
    plan.mark_confirm(plan.now(), lag);
    starts = 0;
    if (lead < 8) begin
      add_pre_pass(plan, cfg, 0);
      plan.idle(PRE_DONE + 1);
    end
    last_end = block_end(cfg, starts, lag);
    repeat (random.range(0, 3)) begin
      repeat (random.range(1, 2)) begin
        plan.mark_blk_start(plan.now());
        starts++;
      end
      add_pre_pass(plan, cfg, random.range(0, 30));
      last_end = block_end(cfg, starts, lag);
      plan.idle(random.range(PRE_DONE + 1, 80));
    end

    // the SFD starts around the end of the last block
    sfd = longint'(cfg.sfd_len) * cfg.sym_smp();
    match_at = plan.now() + random.range(0, 20);
    plan.mark_match(match_at, random.range(-128, 127), int'(last_end + sfd + random.range(-2, 2) * cfg.sym_smp()));
    if (random.chance(30))
      plan.mark_match(match_at + random.range(1, 10), random.range(-128, 127), random.range(0, (1 << 25) - 1));
    plan.idle(random.range(0, 30));

    // sts pass
    case (kind)
      0: shape = sts_cir(cfg, random.range(0, 255), random.range(0, 255), random.range(0, 15), random.range(8, 40));
      1: begin
        real first_pow;
        shape = sts_cir(cfg, -1, random.range(5, 40), 0, random.range(30, 40));
        first_pow = shape.mean * (10.0 ** (random.range(20, 28) / 10.0));
        shape.add(0, first_pow);
        shape.add(1, first_pow * 0.6);
      end
      2: shape = sts_cir(cfg, 255, 255, 0, random.range(15, 40));
      3: begin
        int peak = random.range(60, 250);
        shape = sts_cir(cfg, peak - 30, peak, random.range(6, 12), random.range(25, 40));
      end
      4: shape = sts_cir(cfg, -1, -1, 0, 0);
      5: begin
        shape = sts_cir(cfg, -1, random.range(0, 255), 0, 0);
        foreach (shape.pow[k]) if (random.chance(20)) shape.pow[k] = POW_MAX - random.range(0, 1000);
      end
      default: shape = sts_cir(cfg, -1, 0, 0, 20);
    endcase
    void'(add_sts_pass(plan, shape, kind == 0 ? random.range(0, 20) : 0));
    env.run(plan);
    finish(name);
  endtask

  // end sample of the block of a pass that comes after the given block starts
  function automatic longint block_end(fp_config cfg, int starts, int lag);
    return 8 * longint'(cfg.sym_smp()) * (starts > 1 ? starts - 1 : 0) + lag;
  endfunction

  // freeze rules on preamble passes, with a short STS pass to read pre_fp
  task automatic freeze_case(string name, int unsigned seed, int variant);
    fp_schedule plan = new();
    fp_config cfg = new();
    cir_shape quiet;
    int order[$];
    int last;
    int lag;
    longint first_end;
    longint second_end;
    longint sfd;
    cfg.code_len = 31;
    cfg.spread = 4;
    start(name, seed, cfg);
    sfd = longint'(cfg.sfd_len) * cfg.sym_smp();
    quiet = new(cfg.sym_smp());
    quiet.noise(random, 1000.0);
    order_ascending(cfg.sym_smp(), order);

    // confirmation, two block starts and the first pass
    plan.idle(4);
    lag = random.range(0, cfg.sym_smp() - 1);
    plan.mark_confirm(plan.now(), lag);
    plan.mark_blk_start(plan.now() + 2);
    plan.mark_blk_start(plan.now() + 5);
    add_pre_pass(plan, cfg, 0);
    last = plan.now() - 1;
    first_end = block_end(cfg, 2, lag);
    second_end = block_end(cfg, 3, lag);
    case (variant)
      // result ready one cycle after the match, so not used
      0: plan.mark_match(last + PRE_READY - 1, 3, int'(first_end + sfd));

      // result ready in the match cycle, block ending exactly at the SFD start
      1: plan.mark_match(last + PRE_READY, -3, int'(first_end + sfd));

      // a second block reaches into the SFD, so F comes from the first
      2, 3: begin
        plan.idle(PRE_DONE + 2);
        plan.mark_blk_start(plan.now());
        add_pre_pass(plan, cfg, 5);
        last = plan.now() - 1;
        plan.mark_match(last + PRE_READY + 10, 1, int'(second_end + sfd - (variant == 2 ? 1 : 0)));
      end

      // a timeout drops the first result, and a pass after it sets F
      4: begin
        plan.mark_timeout(last + PRE_READY + 5);
        plan.mark_blk_start(plan.now() + 20);
        add_pre_pass(plan, cfg, 5);
        last = plan.now() - 1;
        plan.mark_match(last + PRE_READY + 3, 0, int'(second_end + sfd + cfg.sym_smp()));
      end

      // a timeout while the pass is evaluated drops its result
      5: plan.mark_timeout(last + PRE_READY - 1);

      // a pass without a first path keeps the earlier result
      6: begin
        plan.idle(PRE_DONE + 2);
        plan.mark_blk_start(plan.now());
        void'(plan.pass(random, quiet, order, 1'b0, 0));
        last = plan.now() - 1;
        plan.mark_match(last + PRE_READY + 20, 2, int'(second_end + sfd));
      end

      // an abort after the freeze, then the next match fixes F again
      7: begin
        plan.mark_match(last + PRE_READY + 10, 5, int'(first_end + sfd));
        plan.mark_abort(last + PRE_READY + 30);
        plan.mark_match(last + PRE_READY + 40, 6, int'(first_end + sfd));
      end

      // no pass with a first path, so F is the peak tap
      default: begin
        plan = new();
        plan.idle(4);
        plan.mark_confirm(plan.now(), lag);
        plan.mark_blk_start(plan.now() + 2);
        void'(plan.pass(random, quiet, order, 1'b0, 0));
        last = plan.now() - 1;
        plan.mark_match(last + 80, -7, int'(first_end + sfd));
      end
    endcase
    if (variant == 5) plan.mark_match(last + PRE_READY + 10, 4, int'(first_end + sfd));
    plan.mark_blk_start(plan.now() + 3);
    plan.idle(PRE_READY + 20);

    // no pass may follow an abort before the next arm
    if (variant != 7)
      void'(add_sts_pass(plan, sts_cir(cfg, random.range(0, 255), random.range(0, 255), 3, 30), 0));
    env.run(plan);
    finish(name);
  endtask

  // abort during a pass or its evaluation, then a new packet
  task automatic abort_case(string name, int unsigned seed, int at);
    fp_schedule plan = new();
    fp_config cfg = new();
    int first;
    cfg.code_len = 64;
    cfg.spread = 1;
    start(name, seed, cfg);
    plan.idle(4);
    add_pre_pass(plan, cfg, 0);
    plan.mark_blk_start(plan.now() + PRE_READY);
    plan.mark_match(plan.now() + 2, 5);
    plan.idle(4);
    first = plan.now();
    void'(add_sts_pass(plan, sts_cir(cfg, 40, 60, 6, 30), 0));
    plan.mark_abort(first + at);
    plan.idle(20);
    // stray taps after the abort, without a first tap
    for (int k = 0; k < 8; k++) plan.beat[first + at + 1 + k] = '{1, 0, k == 7, 1, 100 + k, 64'd12345};
    env.run(plan);
    finish(name);
  endtask

  // One path in every preamble pass and one STS path at WIN_PRE, their powers
  // set so that the STS power per pulse falls short of the preamble's by
  // CONS_PRE plus a drawn margin of up to the given octaves around the shift.
  // The position and window conditions hold, so the margin decides the flag,
  // or the coherence test when the shift keeps the level well clear. Some
  // packets time out after one or two passes first, which restarts the pass
  // count.
  task automatic level_case(string name, int unsigned seed, real margin_max, real margin_shift = 0.0,
                            int coh_mode = COH_CLEAR, int blank_mode = BLANK_FAR_CLEAR, int fp_tap = -1,
                            int blank_side = -2, int seg_count = 0, int seg_len = 0, int blank_phase = -1);
    fp_schedule plan = new();
    fp_config cfg = new();
    cir_shape shape;
    int lag;
    int starts = 0;
    int passes;
    int weight;
    longint last_end;
    real segments;
    real pulses;
    real ratio;
    real low;
    real high;
    real sts_log;
    real pre_pow;
    real sts_pow;
    real pre_mean;
    real sts_mean;

    random = new(seed);
    cfg.randomize_fields(random);
    cfg.noise_factor = 'hB0;
    cfg.peak_frac = 'h04;
    cfg.quantile = 32;
    cfg.run_len = 1;
    cfg.win_pre = random.range(1, 180);
    if (fp_tap >= 0) cfg.win_pre = fp_tap;
    cfg.cons_taps = random.chance(50) ? 8 : random.range(1, 255);

    // The energy can only exceed lin(fp_pow) / 8 for a first path below
    // about 2^38, so a coherence case keeps the STS short and its power low.
    if (coh_mode != COH_CLEAR) begin
      cfg.seg_count = 1;
      cfg.seg_len = 16;
    end
    if (seg_count > 0) cfg.seg_count = seg_count;
    if (seg_len > 0) cfg.seg_len = seg_len;
    start(name, seed, cfg);
    passes = random.range(1, 4);

    // pre_pow / sts_pow in octaves, from the levels per pulse of the chapter
    weight = cfg.nonzero() > 0 ? cfg.nonzero() : 1;
    segments = real'(cfg.seg_count);
    pulses = 64.0 * cfg.seg_len;
    ratio = 2.0 * $ln(8.0 * weight * passes) / $ln(2.0) + cfg.cons_pre / 32.0 +
            (random.uniform() * 2.0 - 1.0) * margin_max + margin_shift;
    ratio -= env.noncoh ? (2.0 * $ln(pulses) + $ln(segments)) / $ln(2.0) : 2.0 * $ln(segments * pulses) / $ln(2.0);
    low = ratio > 0.0 ? 20.0 : 20.0 - ratio;
    high = ratio > 0.0 ? 50.0 - ratio : 50.0;
    if (coh_mode != COH_CLEAR && high > 34.0) high = 34.0;
    sts_log = low > high ? (low + high) / 2.0 : low + random.uniform() * (high - low);
    sts_pow = 2.0 ** sts_log;
    pre_pow = 2.0 ** (sts_log + ratio);
    pre_mean = pre_pow / (10.0 ** (random.range(30, 40) / 10.0));
    sts_mean = sts_pow / (10.0 ** (random.range(25, 40) / 10.0));

    // passes cleared by a timeout, then a new confirmation
    plan.idle(8);
    lag = random.range(0, cfg.sym_smp() - 1);
    plan.mark_confirm(plan.now(), lag);
    if (random.chance(40)) begin
      repeat (random.range(1, 2)) begin
        plan.mark_blk_start(plan.now());
        starts++;
        add_level_pass(plan, cfg, pre_mean, pre_pow);
        plan.idle(PRE_DONE + 1);
      end
      plan.mark_timeout(plan.now() + random.range(0, 5));
      plan.idle(10);
      lag = random.range(0, cfg.sym_smp() - 1);
      plan.mark_confirm(plan.now(), lag);
    end

    // the last pass ends where the SFD starts, so it sets F with pass count passes
    repeat (passes) begin
      repeat (random.range(1, 2)) begin
        plan.mark_blk_start(plan.now());
        starts++;
      end
      add_level_pass(plan, cfg, pre_mean, pre_pow);
      last_end = block_end(cfg, starts, lag);
      plan.idle(random.range(PRE_DONE + 1, 80));
    end
    plan.mark_match(plan.now() + random.range(0, 20), random.range(-128, 127),
                    int'(last_end + longint'(cfg.sfd_len) * cfg.sym_smp()));
    plan.idle(random.range(0, 30));

    shape = new(NTAP);
    shape.noise(random, sts_mean);
    shape.path(random, cfg.win_pre, sts_pow);
    void'(add_sts_pass(plan, shape, random.range(0, 20), coh_mode, blank_mode, blank_side, blank_phase));
    env.run(plan);
    sb.check(cuwb_model_fp_out(OUT_PRE_N) == passes && cuwb_model_fp_out(OUT_PRE_NONE) == 0,
             $sformatf("model pass count %0d, passes since the confirmation %0d", cuwb_model_fp_out(OUT_PRE_N),
                       passes));
    $display("%-18s levels per pulse %0d and %0d, F from pass %0d with power 0x%04h, CONS_PRE %0d, noncoh %0d", name,
             cuwb_model_fp_out(OUT_LEVEL_PRE), cuwb_model_fp_out(OUT_LEVEL_STS), cuwb_model_fp_out(OUT_PRE_N),
             cuwb_model_fp_out(OUT_PRE_POW), cfg.cons_pre, env.noncoh);
    finish(name);
  endtask

  task automatic reset_case(string name, int unsigned seed);
    fp_schedule plan = new();
    fp_config cfg = new();
    start(name, seed, cfg);
    cfg.code_len = 31;
    plan.idle(4);
    add_pre_pass(plan, cfg, 0);
    plan.reset_at = plan.now() - 100;
    env.run(plan);
    finish(name);
  endtask

  // With CODE_LEN * SPREAD odd, N = 4*Q + 2 and tap P + 3*Q exists just past
  // the noise region. Counted, it would move the quantile to the other power
  // level, and a path at taps 20 and 21 between the levels shows which was used.
  task automatic noise_edge(string name, int unsigned seed, int code_len, int spread, bit loud_outside);
    fp_schedule plan = new();
    fp_config cfg = new();
    cir_shape shape;
    int order[$];
    int slots[$];
    int n;
    int q;
    int p;
    int count;
    int rank;
    int quiet;
    int expected_tap;
    real quiet_pow = 2.0 ** 20;
    real loud_pow = 2.0 ** 40;
    cfg.code_len = code_len;
    cfg.spread = spread;
    cfg.noise_factor = 8;
    cfg.peak_frac = 0;
    cfg.run_len = 2;
    n = cfg.sym_smp();
    q = n / 4;
    p = cfg.peak_tap();
    count = 2 * q;

    // quantile rank on the boundary between the levels
    cfg.quantile = 63;
    while (cfg.quantile > 1 &&
           ((count + 1) * cfg.quantile / 64 == count * cfg.quantile / 64) == loud_outside)
      cfg.quantile--;
    rank = count * cfg.quantile / 64;
    quiet = loud_outside ? rank + 1 : rank;
    start(name, seed, cfg);
    sb.check(n % 4 == 2 && p == q && p + p / 4 <= PRE_SPAN && quiet < count &&
             ((count + 1) * cfg.quantile / 64 == rank + loud_outside),
             $sformatf("noise edge setup: N %0d quantile %0d rank %0d quiet %0d", n, cfg.quantile, rank, quiet));

    shape = new(n);
    foreach (shape.pow[k]) shape.pow[k] = 100;
    for (int k = p + q; k < p + 3 * q; k++) slots.push_back(k);
    slots.shuffle();
    foreach (slots[k])
      shape.pow[slots[k]] = longint'((k < quiet ? quiet_pow : loud_pow) * (1.0 + 0.3 * random.uniform()));
    shape.pow[p + 3 * q] = longint'((loud_outside ? loud_pow : quiet_pow) * (1.0 + 0.3 * random.uniform()));

    // early path between the levels, strongest path at P
    shape.pow[20] = longint'(2.0 ** 30);
    shape.pow[21] = longint'(0.9 * 2.0 ** 30);
    shape.pow[p] = longint'(2.0 ** 50);
    shape.pow[p + 1] = longint'(2.0 ** 49);

    // the quiet level sets the threshold when the quantile falls among the quiet taps
    expected_tap = loud_outside ? 20 : p;
    plan.idle(4);
    order_ascending(n, order);
    order.shuffle();
    void'(plan.pass(random, shape, order, 1'b0, 10));
    plan.mark_blk_start(plan.now() - 1 + PRE_READY);
    plan.mark_match(plan.now() - 1 + PRE_READY + 3, 0, cfg.sfd_len * n);
    plan.idle(10);
    void'(add_sts_pass(plan, sts_cir(cfg, random.range(0, 255), random.range(0, 255), 3, 30), 0));
    env.run(plan);
    sb.check(env.frozen && env.frozen_tap == expected_tap,
             $sformatf("preamble first path %0d from the model, %0d from the noise region rule", env.frozen_tap,
                       expected_tap));
    finish(name);
  endtask

  // position in 1/64 tap of a first path on edge tap 0 or 255
  function automatic int edge_position(cir_shape shape, int tap, int curvature, output bit clamped, output int offset);
    int la;
    int lb = log_code(shape.pow[tap]);
    int lc;
    int den;
    int mag;
    if (tap == 0) begin
      lc = log_code(shape.pow[1]);
      la = 2 * lb - lc - curvature;
    end else begin
      la = log_code(shape.pow[tap - 1]);
      lc = 2 * lb - la - curvature;
    end
    clamped = la > lb || lc > lb;
    den = 2 * lb - la - lc;
    mag = lc > la ? lc - la : la - lc;
    offset = clamped ? 32 : den == 0 ? 0 : (64 * mag + den) / (2 * den);
    if (lc >= la) return 64 * tap + offset;
    return 64 * tap - offset < 0 ? 0 : 64 * tap - offset;
  endfunction

  // A strong path on an edge tap with its inner neighbour 1/ratio of it. A
  // ratio of 5 puts the missing neighbour between the two taps, 40 puts it
  // above the edge tap.
  task automatic edge_case(string name, int unsigned seed, int tap, int ratio, bit expect_clamp,
                           int curvature = 223);
    fp_schedule plan = new();
    fp_config cfg = new();
    cir_shape shape;
    int inner = tap == 0 ? 1 : tap - 1;
    int position;
    int offset;
    bit clamped;
    cfg.edge_curv = curvature;
    start(name, seed, cfg);

    shape = new(NTAP);
    shape.noise(random, 2.0 ** random.range(8, 30));
    shape.pow[tap] = longint'(shape.mean * 1.0e4 * (1.0 + 0.2 * random.uniform()));
    shape.pow[inner] = shape.pow[tap] / ratio;
    position = edge_position(shape, tap, cfg.edge_curv, clamped, offset);
    sb.check(clamped == expect_clamp && offset > 0 && (tap == 0) == (position == 0),
             $sformatf("edge setup: tap %0d clamped %0d offset %0d position %0d", tap, clamped, offset, position));

    plan.idle(8);
    plan.mark_confirm(plan.now(), random.range(0, cfg.sym_smp() - 1));
    plan.mark_match(plan.now() + 4, random.range(-128, 127), random.range(0, (1 << 25) - 1));
    plan.idle(10);
    void'(add_sts_pass(plan, shape, 0));
    env.run(plan);
    sb.check(!env.expected.no_fp && 64 * env.expected.fp_tap + env.expected.fp_frac == position,
             $sformatf("model first path %0d.%0d, edge rule %0d.%0d", env.expected.fp_tap, env.expected.fp_frac,
                       position / 64, position % 64));
    finish(name);
  endtask

  initial begin
    fp_config cfg;
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    sb = new();
    dog = new(sb, "fp unit test", 2_000_000);
    env = new(bus, sb);
    random = new(seed);
    bus.cfg = '0;
    env.reset_dut(4);

    // directed STS cases at reset configuration
    cfg = new();
    packet("fp_on_tap0", seed + 1, cfg, 1);
    packet("fp_on_tap255", seed + 2, cfg, 2);
    packet("weak_30_ahead", seed + 3, cfg, 3);
    packet("weak_30_ahead_b", seed + 4, cfg, 3);
    for (int k = 0; k < 4; k++) packet($sformatf("noise_only_%0d", k), seed + 5 + k, cfg, 4);
    packet("full_scale", seed + 10, cfg, 5);

    // edge taps of the interpolation, at the limit of tap 0 and at the clamp
    edge_case("edge_limit_tap0", seed + 11, 0, 5, 1'b0);
    edge_case("edge_clamp_tap0", seed + 12, 0, 40, 1'b1);
    edge_case("edge_inside_tap255", seed + 13, NTAP - 1, 5, 1'b0);
    edge_case("edge_clamp_tap255", seed + 14, NTAP - 1, 40, 1'b1);

    // the same with the curvature of a roll-off of 0.5
    edge_case("edge_curv_tap0", seed + 15, 0, 5, 1'b0, 189);
    edge_case("edge_curv_tap255", seed + 16, NTAP - 1, 5, 1'b0, 189);

    // freeze at the match and the wait for a pass
    for (int k = 0; k < 9; k++) freeze_case($sformatf("freeze_%0d", k), seed + 20 + k, k);

    // abort during the STS pass, during its evaluation, then a packet
    abort_case("abort_in_pass", seed + 30, 100);
    abort_case("abort_in_eval", seed + 31, 256 + 20);
    cfg = new();
    packet("after_abort", seed + 32, cfg, 0);
    reset_case("reset", seed + 33);
    cfg = new();
    packet("after_reset", seed + 34, cfg, 0);

    // tap just past the preamble noise region, loud and quiet
    noise_edge("noise_edge_loud_31x3", seed + 35, 31, 3, 1'b1);
    noise_edge("noise_edge_quiet_31x3", seed + 36, 31, 3, 1'b0);
    noise_edge("noise_edge_loud_127x3", seed + 37, 127, 3, 1'b1);
    noise_edge("noise_edge_quiet_127x1", seed + 38, 127, 1, 1'b0);

    // a preamble pass four cycles after arm, after a packet of another symbol length
    cfg = new();
    cfg.code_len = 64;
    cfg.spread = 8;
    packet("pass_soon_after_arm_a", seed + 40, cfg, 0);
    cfg = new();
    cfg.code_len = 127;
    cfg.spread = 2;
    packet("pass_soon_after_arm_b", seed + 41, cfg, 0, 4);
    packet("pass_soon_after_arm_c", seed + 42, cfg, 0, 4);

    // STS power per pulse against the preamble's, over the range and at the limit
    for (int k = 0; k < 24; k++) level_case($sformatf("level_%0d", k), seed + 50 + k, 2.0);
    for (int k = 0; k < 12; k++) level_case($sformatf("level_limit_%0d", k), seed + 75 + k, 0.1);

    // the level well clear, so that the coherence test decides, far and by one step
    for (int k = 0; k < 24; k++)
      level_case($sformatf("coherence_%0d", k), seed + 200 + k, 1.0, -3.0, COH_FAR_CLEAR + k % 4);

    // The level and the coherence clear, so that the blanking test decides, at
    // its limit on the first-path taps whose neighbours wrap, with Bf on each
    // of the three elements in turn and S * Np from 64 to 65,536.
    for (int k = 0; k < 24; k++)
      level_case($sformatf("blank_limit_%0d", k), seed + 300 + k, 1.0, -3.0, COH_CLEAR,
                 k % 2 == 0 ? BLANK_EDGE_CLEAR : BLANK_EDGE_SET, BLANK_TAPS[k / 6], (k / 2) % 3 - 1,
                 BLANK_SEGMENTS[(k / 2) % 5], BLANK_SEG_LEN[(k / 2) % 5]);

    // the same limit with drawn segment counts, lengths and first-path taps
    for (int k = 0; k < 8; k++)
      level_case($sformatf("blank_limit_any_%0d", k), seed + 330 + k, 1.0, -3.0, COH_CLEAR,
                 k % 2 == 0 ? BLANK_EDGE_CLEAR : BLANK_EDGE_SET);

    // A phase away from the first-path taps above the limit while those
    // three stay at most at it, which must set the flag, on the wrapping
    // first-path taps and drawn ones, at offsets 2 to 14 from the first-path
    // tap and S * Np from 64 to 65,536.
    for (int k = 0; k < 16; k++)
      level_case($sformatf("blank_away_%0d", k), seed + 440 + k, 1.0, -3.0, COH_CLEAR, BLANK_AWAY,
                 k < 4 ? BLANK_TAPS[k] : -1, 2 + k % 13, k < 5 ? BLANK_SEGMENTS[k] : 0, k < 5 ? BLANK_SEG_LEN[k] : 0);

    // Bf at the limit and one above it on each pulse phase alone, so that
    // every element of the reduction decides the flag both ways
    for (int k = 0; k < 2 * STS_E_TAPS; k++)
      level_case($sformatf("blank_phase_%0d", k), seed + 400 + k, 1.0, -3.0, COH_CLEAR,
                 k % 2 == 0 ? BLANK_EDGE_CLEAR : BLANK_EDGE_SET, -1, -2, BLANK_SEGMENTS[(k / 2) % 5],
                 BLANK_SEG_LEN[(k / 2) % 5], k / 2);

    // far from the limit
    for (int k = 0; k < 16; k++)
      level_case($sformatf("blanking_%0d", k), seed + 350 + k, 1.0, -3.0, COH_CLEAR,
                 k % 2 == 0 ? BLANK_FAR_CLEAR : BLANK_FAR_SET);

    // random configurations and CIRs
    for (int k = 0; k < 30; k++) begin
      cfg = new();
      random = new(seed + 100 + k);
      cfg.randomize_fields(random);
      packet($sformatf("random_%0d", k), seed + 100 + k, cfg, k % 4 == 3 ? 3 : 0);
    end

    // the STS power per pulse must have decided the flag both ways
    sb.begin_test("level_coverage");
    sb.check(env.level_short > 0 && env.level_kept > 0,
             $sformatf("flag decided by the STS power per pulse: set in %0d results, clear in %0d", env.level_short,
                       env.level_kept));
    $display("level_coverage     flag decided by the STS power per pulse: set in %0d results, clear in %0d",
             env.level_short, env.level_kept);
    sb.begin_test("coherence_coverage");
    sb.check(env.coh_set > 0 && env.coh_clear > 0 && env.coh_edge_set > 0 && env.coh_edge_clear > 0,
             $sformatf("flag decided by the coherence test: set in %0d results, %0d by one step, clear in %0d, %0d by one step",
                       env.coh_set, env.coh_edge_set, env.coh_clear, env.coh_edge_clear));
    $display("coherence_coverage flag decided by the coherence test: set in %0d results, %0d by one step, clear in %0d, %0d by one step",
             env.coh_set, env.coh_edge_set, env.coh_clear, env.coh_edge_clear);
    sb.begin_test("blank_coverage");
    begin
      bit covered;
      string taps = "";
      string phases = "";
      string summary;
      covered = env.blank_set > 0 && env.blank_clear > 0 && env.blank_edge_set > 0 && env.blank_edge_clear > 0 &&
                env.blank_wrap_set > 0 && env.blank_wrap_clear > 0 && env.blank_small_set > 0 &&
                env.blank_small_clear > 0 && env.blank_large_set > 0 && env.blank_large_clear > 0 &&
                env.blank_away_set > 0 && env.blank_away_edge_set > 0;
      foreach (BLANK_TAPS[k]) begin
        taps = {taps, $sformatf(" %0d:", BLANK_TAPS[k])};
        for (int d = 0; d < 3; d++) begin
          covered &= env.blank_tap_set[k][d] > 0 && env.blank_tap_clear[k][d] > 0;
          taps = {taps, $sformatf("%s%0d/%0d", d == 0 ? "" : ",", env.blank_tap_set[k][d], env.blank_tap_clear[k][d])};
        end
      end
      for (int r = 0; r < STS_E_TAPS; r++) begin
        covered &= env.blank_phase_set[r] > 0 && env.blank_phase_clear[r] > 0;
        phases = {phases, $sformatf(" %0d:%0d/%0d", r, env.blank_phase_set[r], env.blank_phase_clear[r])};
      end
      summary = $sformatf({"flag decided by the blanking test: set in %0d results, clear in %0d, ",
                           "at the limit set %0d clear %0d, wrapped set %0d clear %0d, S*Np 64 set %0d clear %0d, ",
                           "S*Np 65536 set %0d clear %0d, set away from the first path %0d, by one count %0d, ",
                           "tap:set/clear by element%s, phase:set/clear at the limit%s"},
                          env.blank_set, env.blank_clear, env.blank_edge_set, env.blank_edge_clear,
                          env.blank_wrap_set, env.blank_wrap_clear, env.blank_small_set, env.blank_small_clear,
                          env.blank_large_set, env.blank_large_clear, env.blank_away_set,
                          env.blank_away_edge_set, taps, phases);
      sb.check(covered, summary);
      $display("blank_coverage     %s", summary);
    end
    sb.end_run("fp unit test");
  end

endmodule
