typedef enum int {
  CHANNEL_LOS,
  CHANNEL_MULTIPATH
} channel_e;

typedef enum int {
  ACTION_NONE,
  ACTION_ABORT,
  ACTION_RESET,
  ACTION_FLUSH,
  ACTION_START_BUSY,
  ACTION_TLAST_EARLY,
  ACTION_TLAST_LATE,
  ACTION_UNDERRUN,
  ACTION_ADC_GAP
} action_e;

typedef enum int {
  POINT_ACQ,
  POINT_SFD,
  POINT_SEGMENT,
  POINT_RESULT,
  POINT_CONFIRM,
  POINT_MATCH,
  POINT_DONE
} point_e;

// A packet as firmware, the key unit and the channel may present it. The
// class writes a case file that the channel model renders and the
// testbench then runs like a directed case.
class tb_packet;
  localparam int CODE_MAX = 128;
  localparam int SFD_MAX = 64;
  localparam int GAP_MAX = 32'h000F_FFF8;

  // Carrier and sample-clock offsets stay at zero until the frequency sweep
  // and carrier loop exist, because NCO_START alone cannot follow the sample
  // clock and the aligner would have to move.
  localparam int PPM_MAX = 0;

  // simulation budget per packet in 512-chip units of STS
  int unsigned sts_budget = 64;

  rand int unsigned chan_seed;

  // preamble and SFD
  rand bit code_ternary;
  rand int unsigned code_len;
  rand int unsigned spread;
  rand int unsigned code_shift;
  rand int unsigned code_step;
  rand bit code_negate;
  rand bit [63:0] code_signs_low;
  rand bit [63:0] code_signs_high;
  rand int unsigned psr;
  rand int unsigned sfd_len;
  rand bit [63:0] sfd_signs;
  rand bit [63:0] sfd_zeros;
  rand int unsigned sfd_thr;
  rand int unsigned sfd_timeout;
  rand int unsigned det_factor;
  rand int unsigned lag_tol;

  // STS layout
  rand int unsigned seg_count;
  rand int unsigned seg_len;
  rand int unsigned gap;
  rand int unsigned sts_offset;
  rand int unsigned win_pre;

  // front end and first path
  rand int unsigned dc_shift;
  rand int unsigned blank_hold;
  rand int unsigned noise_factor;
  rand int unsigned peak_frac;
  rand int unsigned quantile;
  rand int unsigned run_len;
  rand int unsigned cons_taps;
  rand int unsigned cons_pow;
  rand int unsigned rel_frac;

  // channel
  rand channel_e channel;
  rand int snr_db;
  rand int unsigned fp_below_db;
  rand int ppm;
  rand int nco_start;
  rand bit interferer;
  rand int unsigned cw_db;
  rand int cw_freq_khz;
  rand int unsigned adc_peak;

  // stream and bus timing
  rand int unsigned sts_stall_pct;
  rand int unsigned apb_idle_max;

  // one firmware or key-unit action ahead of the checked packet
  rand action_e action;
  rand point_e point;
  rand int point_offset;
  rand int unsigned point_segment;
  rand int unsigned action_beat;
  rand bit action_flush;

  // weights, since the solver leans towards the ends of a range
  rand int unsigned pick_code;
  rand int unsigned pick_extreme;
  rand int unsigned pick_size;
  rand int unsigned pick_gap;
  rand int unsigned pick_snr;
  rand int unsigned pick_action;
  rand int unsigned pick_interferer;

  // filled after randomize
  int code[CODE_MAX];
  int sfd[SFD_MAX];
  string step;

  constraint c_preamble {
    chan_seed inside {[1:32'h7FFF_FFFF]};
    code_len inside {[31:127]};
    spread inside {[1:31]};
    code_len * spread inside {[64:512]};
    code_ternary -> code_len inside {31, 52, 91, 124};
    code_shift < code_len;
    code_step inside {[1:126]};
    psr inside {[32:64]};
    sfd_len inside {[4:64]};
    sfd_thr inside {[64:192]};
    sfd_timeout inside {[16:400]};
    det_factor inside {[96:160]};
    lag_tol inside {[1:4]};
  }

  constraint c_weights {
    pick_code < 100;
    pick_extreme < 100;
    pick_size < 100;
    pick_gap < 100;
    pick_snr < 100;
    pick_action < 100;
    pick_interferer < 100;
    (pick_code < 75) == code_ternary;
    (pick_snr < 80) -> snr_db >= 8;
    (pick_action < 45) == (action == ACTION_NONE);
    (pick_interferer < 20) == interferer;
    (pick_gap < 40) -> gap == 0;
    (pick_gap >= 40 && pick_gap < 50) -> gap == 8;
    (pick_size < 90 && !(pick_extreme inside {[24:31]})) -> seg_count * seg_len <= sts_budget;
  }

  // limits of the configuration checks, each drawn now and then
  constraint c_extremes {
    (pick_extreme < 8) -> code_len == 127;
    (pick_extreme inside {[8:15]}) -> code_len * spread == 64;
    (pick_extreme inside {[16:23]}) -> code_len * spread == 512;
    (pick_extreme inside {[24:31]}) -> seg_len == 256 && seg_count == 1;
    (pick_extreme inside {[32:39]}) -> sfd_len == 4;
    (pick_extreme inside {[40:47]}) -> sfd_len == 64;
    (pick_extreme inside {[48:51]}) -> gap == GAP_MAX && seg_count == 2 && seg_len == 16;
    (pick_extreme inside {[52:59]}) -> seg_count == 4 && seg_len == 16;
    !(pick_extreme inside {[48:51]}) -> gap <= 16384;
  }

  constraint c_sts {
    seg_count inside {[1:4]};
    seg_len inside {[16:256]};
    seg_count * seg_len <= 256;
    gap % 8 == 0;
    gap <= GAP_MAX;
    sts_offset inside {[0:2048]};
    win_pre inside {[0:96]};
  }

  constraint c_front_end {
    dc_shift inside {[6:15]};
    blank_hold inside {[0:16]};
    noise_factor inside {[64:160]};
    peak_frac inside {[1:16]};
    quantile inside {[8:56]};
    run_len inside {[1:4]};
    cons_taps inside {[2:16]};
    cons_pow inside {[16:128]};
    rel_frac inside {[0:192]};
  }

  constraint c_channel {
    snr_db inside {[-4:25]};
    fp_below_db inside {[0:12]};
    ppm inside {[-PPM_MAX:PPM_MAX]};
    nco_start == 0;
    cw_db inside {[0:25]};
    cw_freq_khz inside {[-200000:200000]};
    adc_peak inside {[64:192]};
  }

  constraint c_timing {
    sts_stall_pct inside {[0:80]};
    apb_idle_max inside {[0:4]};
  }

  // Actions need a packet that reaches its result, so they come with a
  // clean channel and standard codes.
  constraint c_action {
    action != ACTION_NONE -> snr_db >= 8 && code_ternary && sfd_thr <= 160 && det_factor <= 144 &&
                             sfd_len >= 8 && !interferer && seg_count * seg_len <= 64 && gap <= 16384;
    point_offset inside {[-4:4]};
    point_segment < seg_count;
    action inside {ACTION_FLUSH, ACTION_START_BUSY, ACTION_ADC_GAP} ->
      point inside {POINT_ACQ, POINT_SFD, POINT_SEGMENT, POINT_CONFIRM, POINT_MATCH};
    action == ACTION_TLAST_EARLY -> action_beat < 2 * seg_len * seg_count - 1;
    action == ACTION_UNDERRUN -> action_beat < 2 * seg_len * seg_count;
    action == ACTION_TLAST_LATE -> action_beat inside {[1:8]};
  }

  function string point_name();
    case (point)
      POINT_ACQ: return "acq";
      POINT_SFD: return "sfd";
      POINT_SEGMENT: return $sformatf("seg%0d", point_segment);
      POINT_RESULT: return "result";
      POINT_CONFIRM: return point_offset < 0 ? $sformatf("confirm%0d", point_offset) : $sformatf("confirm+%0d", point_offset);
      POINT_MATCH: return point_offset < 0 ? $sformatf("match%0d", point_offset) : $sformatf("match+%0d", point_offset);
      default: return point_offset < 0 ? $sformatf("done%0d", point_offset) : $sformatf("done+%0d", point_offset);
    endcase
  endfunction

  function int gcd(int a, int b);
    while (b != 0) begin
      int r = a % b;
      a = b;
      b = r;
    end
    return a;
  endfunction

  // Perfect ternary bases. The length-31 code is code index 1 of the
  // length-31 ternary codes of IEEE Std 802.15.4-2011, clause 14.2.5.1 (SHR
  // preamble). A product of perfect sequences of coprime lengths is perfect,
  // which gives 52 = 4*13, 91 = 7*13 and 124 = 4*31.
  function void perfect_base(int length, ref int base[CODE_MAX]);
    int p4[4] = '{1, 1, 1, -1};
    int p7[7] = '{-1, -1, 0, -1, 0, 0, 1};
    int p13[13] = '{-1, -1, -1, -1, 0, 1, -1, 1, 0, 0, -1, 0, 1};
    string p31 = "-0000+0-0+++0+-000+-+++00-+0-00";
    int p31v[31];

    foreach (p31v[i]) p31v[i] = p31.substr(i, i) == "+" ? 1 : p31.substr(i, i) == "-" ? -1 : 0;
    for (int t = 0; t < length; t++)
      case (length)
        31: base[t] = p31v[t];
        52: base[t] = p4[t % 4] * p13[t % 13];
        91: base[t] = p7[t % 7] * p13[t % 13];
        default: base[t] = p4[t % 4] * p31v[t % 31];
      endcase
  endfunction

  function bit periodic_ideal();
    for (int lag = 1; lag < code_len; lag++) begin
      int sum = 0;
      for (int t = 0; t < code_len; t++) sum += code[t] * code[(t + lag) % code_len];
      if (sum != 0) return 0;
    end
    return 1;
  endfunction

  // Decimation by a unit and a cyclic shift both keep the autocorrelation
  // ideal, so every drawn ternary code is checked afterwards all the same.
  function void fill_code();
    int base[CODE_MAX];
    int step_size = int'(code_step % code_len);

    foreach (code[i]) code[i] = 0;
    if (!code_ternary) begin
      for (int t = 0; t < code_len; t++)
        code[t] = (t < 64 ? code_signs_low[t] : code_signs_high[t - 64]) ? -1 : 1;
      return;
    end
    perfect_base(code_len, base);
    if (step_size == 0) step_size = 1;
    while (gcd(step_size, code_len) != 1) step_size++;
    for (int t = 0; t < code_len; t++) begin
      code[t] = base[(step_size * (t + code_shift)) % code_len];
      if (code_negate) code[t] = -code[t];
    end
  endfunction

  // about one element in four is zero, and the last one never
  function void fill_sfd();
    foreach (sfd[i]) sfd[i] = 0;
    for (int i = 0; i < sfd_len; i++) begin
      sfd[i] = sfd_signs[i] ? -1 : 1;
      if (sfd_zeros[i] && sfd_zeros[(i + 17) % 64] && i != sfd_len - 1) sfd[i] = 0;
    end
  endfunction

  function void post_randomize();
    fill_code();
    fill_sfd();
    case (action)
      ACTION_ABORT: step = {"abort:", point_name(), action_flush ? ":flush" : ""};
      ACTION_RESET: step = {"reset:", point_name(), action_flush ? ":flushstart" : ""};
      ACTION_FLUSH: step = {"flushbusy:", point_name()};
      ACTION_START_BUSY: step = {"startbusy:", point_name()};
      ACTION_TLAST_EARLY: step = $sformatf("tlastearly:%0d", action_beat);
      ACTION_TLAST_LATE: step = $sformatf("tlastlate:%0d", action_beat);
      ACTION_UNDERRUN: step = $sformatf("underrun:%0d", action_beat);
      ACTION_ADC_GAP: step = {"adcgap:", point_name()};
      default: step = "";
    endcase
  endfunction

  function string code_text();
    string text = "";
    for (int i = 0; i < code_len; i++) text = {text, code[i] > 0 ? "+" : code[i] < 0 ? "-" : "0"};
    return text;
  endfunction

  function string sfd_text();
    string text = "";
    for (int i = 0; i < sfd_len; i++) text = {text, sfd[i] > 0 ? "+" : sfd[i] < 0 ? "-" : "0"};
    return text;
  endfunction

  function bit write(string path, int unsigned seed);
    int fd = $fopen(path, "w");

    if (fd == 0) return 0;
    $fdisplay(fd, "random_seed %0d", seed);
    $fdisplay(fd, "seed %0d", chan_seed);
    $fdisplay(fd, "code_len %0d", code_len);
    $fdisplay(fd, "spread %0d", spread);
    $fdisplay(fd, "code_table %s", code_text());
    $fdisplay(fd, "code_ternary %0d", code_ternary);
    $fdisplay(fd, "psr %0d", psr);
    $fdisplay(fd, "sfd_len %0d", sfd_len);
    $fdisplay(fd, "sfd_table %s", sfd_text());
    $fdisplay(fd, "sfd_thr %0d", sfd_thr);
    $fdisplay(fd, "sfd_timeout %0d", sfd_timeout);
    $fdisplay(fd, "det_factor %0d", det_factor);
    $fdisplay(fd, "lag_tol %0d", lag_tol);
    $fdisplay(fd, "seg_count %0d", seg_count);
    $fdisplay(fd, "seg_len %0d", seg_len);
    $fdisplay(fd, "gap %0d", gap);
    $fdisplay(fd, "sts_offset %0d", sts_offset);
    $fdisplay(fd, "win_pre %0d", win_pre);
    $fdisplay(fd, "dc_shift %0d", dc_shift);
    $fdisplay(fd, "blank_hold %0d", blank_hold);
    $fdisplay(fd, "noise_factor %0d", noise_factor);
    $fdisplay(fd, "peak_frac %0d", peak_frac);
    $fdisplay(fd, "quantile %0d", quantile);
    $fdisplay(fd, "run_len %0d", run_len);
    $fdisplay(fd, "cons_taps %0d", cons_taps);
    $fdisplay(fd, "cons_pow %0d", cons_pow);
    $fdisplay(fd, "rel_frac %0d", rel_frac);
    if (channel == CHANNEL_LOS) $fdisplay(fd, "channel los");
    else $fdisplay(fd, "channel multipath");
    $fdisplay(fd, "snr_db %0d", snr_db);
    $fdisplay(fd, "fp_below_db_max %0d", fp_below_db);
    $fdisplay(fd, "ppm %0d", ppm);
    $fdisplay(fd, "nco_start %0d", nco_start);
    if (interferer) begin
      $fdisplay(fd, "cw_db %0d", cw_db);
      $fdisplay(fd, "cw_freq_mhz %0.3f", real'(cw_freq_khz) / 1000.0);
    end
    $fdisplay(fd, "adc_peak %0d", adc_peak);
    $fdisplay(fd, "sts_stall_pct %0d", sts_stall_pct);
    $fdisplay(fd, "apb_idle_max %0d", apb_idle_max);
    $fdisplay(fd, "fp_check 0");
    $fdisplay(fd, "random 1");
    if (step != "") $fdisplay(fd, "steps %s", step);
    $fclose(fd);
    return 1;
  endfunction
endclass
