typedef enum int {
  CHANNEL_LOS,
  CHANNEL_MULTIPATH
} channel_e;

typedef enum int {
  OFFSET_NONE,
  OFFSET_CENTRED,
  OFFSET_SWEEP
} offset_e;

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

  // Offsets up to 40 ppm, as NCO increments of 2^-24 cycle per sample on
  // channel 9. A packet with an offset gets the preamble that the frequency
  // limits of the interface specification ask for, so it is long and drawn
  // less often. Most of those stay within PRE_CHIPS_MAX chips of preamble.
  localparam int PPM_MAX = 40;
  localparam real INC_PER_PPM = 134.217728;
  localparam int FREQ_MAX = 5368;
  localparam int PSR_CENTRED = 184;
  localparam int BLOCKS_AFTER_SWEEP = 28;
  localparam int PRE_CHIPS_MAX = 131072;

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
  rand int unsigned conf_factor;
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
  rand offset_e offset_mode;
  rand int freq_inc;
  rand int nco_start;
  rand int bin_count;
  rand int bin_step;
  rand int bin_offset;
  rand int bin_delta;
  rand int symbol_chips;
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

  // Weights are drawn ahead of the solver, because the solver's own
  // choices lean hard towards a few corners of the allowed space.
  int unsigned draw_seed = 1;
  int unsigned pick_code;
  int unsigned pick_extreme;
  int unsigned pick_size;
  int unsigned pick_gap;
  int unsigned pick_snr;
  int unsigned pick_action;
  int unsigned pick_interferer;
  int unsigned pick_offset;
  int unsigned pick_long;
  int hint_action;
  int hint_action_beat;
  int hint_action_flush;
  int hint_adc_peak;
  int hint_apb_idle_max;
  int hint_blank_hold;
  int hint_channel;
  int hint_code_len;
  int hint_code_negate;
  int hint_code_shift;
  int hint_code_step;
  int hint_cons_pow;
  int hint_cons_taps;
  int hint_cw_db;
  int hint_cw_freq_khz;
  int hint_dc_shift;
  int hint_det_factor;
  int hint_conf_factor;
  int hint_fp_below_db;
  int hint_gap;
  int hint_lag_tol;
  int hint_noise_factor;
  int hint_peak_frac;
  int hint_point;
  int hint_point_offset;
  int hint_point_segment;
  int hint_psr;
  int hint_quantile;
  int hint_rel_frac;
  int hint_run_len;
  int hint_seg_count;
  int hint_seg_len;
  int hint_sfd_len;
  int hint_sfd_thr;
  int hint_sfd_timeout;
  int hint_snr_db;
  int hint_spread;
  int hint_sts_offset;
  int hint_sts_stall_pct;
  int hint_win_pre;
  int hint_freq_inc;
  int hint_nco_start;
  int hint_bin_count;
  int hint_bin_step;
  int hint_bin_offset;
  int hint_bin_delta;
  bit [63:0] hint_bits[4];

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
    symbol_chips == code_len * spread;
    psr inside {[32:496]};
    sfd_len inside {[4:64]};
    sfd_thr inside {[64:192]};
    sfd_timeout inside {[16:1024]};
    det_factor inside {[96:160]};
    conf_factor inside {[96:160]};
    lag_tol inside {[0:4]};
  }

  constraint c_weights {
    (pick_code < 75) == code_ternary;
    (pick_snr < 80) -> snr_db >= 8;
    (pick_action < 45) == (action == ACTION_NONE);
    (pick_interferer < 20) == interferer;
    (pick_offset < 70) == (offset_mode == OFFSET_NONE);
    (pick_offset >= 85) == (offset_mode == OFFSET_SWEEP);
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
    freq_inc inside {[-FREQ_MAX:FREQ_MAX]};
    cw_db inside {[0:25]};
    cw_freq_khz inside {[-200000:200000]};
    adc_peak inside {[64:192]};
  }

  // Sweep bins are at most half a turn per block, 2^22 / (8 * symbol_chips),
  // and the centred draw starts within half a turn of the offset. The sweep
  // puts the offset within half a step of one of its bins, takes the
  // confirmation settings of the wide search and counts two blocks for every
  // other bin ahead of the 28 blocks of the rest of the limit.
  constraint c_offset {
    nco_start inside {[-8192:8192]};
    bin_count inside {[0:15]};
    bin_step inside {[0:8192]};
    bin_offset inside {[-8:8]};
    bin_delta inside {[-4096:4096]};
    bin_step * symbol_chips <= 1 << 19;
    offset_mode == OFFSET_NONE -> freq_inc == 0 && nco_start == 0 && bin_count == 0 && bin_step == 0 && psr <= 64;
    offset_mode == OFFSET_CENTRED -> bin_count == 0 && bin_step == 0 && psr >= PSR_CENTRED && psr <= PSR_CENTRED + 32 &&
                                     (freq_inc - nco_start) * symbol_chips <= 1 << 19 &&
                                     (nco_start - freq_inc) * symbol_chips <= 1 << 19;
    offset_mode == OFFSET_SWEEP -> bin_count >= 1 && bin_step >= 256 && 2 * bin_offset >= -bin_count &&
                                   2 * bin_offset <= bin_count + 1 && 2 * bin_delta >= -bin_step &&
                                   2 * bin_delta <= bin_step && freq_inc == nco_start + bin_offset * bin_step + bin_delta &&
                                   conf_factor == 'h70 && lag_tol == 0 &&
                                   psr >= 8 * (2 * bin_count + BLOCKS_AFTER_SWEEP) &&
                                   psr <= 8 * (2 * bin_count + BLOCKS_AFTER_SWEEP) + 32;
    offset_mode != OFFSET_NONE -> sfd_timeout >= psr + sfd_len + 16 && action == ACTION_NONE &&
                                  seg_count * seg_len <= sts_budget && gap <= 16384;
    (offset_mode != OFFSET_NONE && pick_long >= 20) -> psr * symbol_chips <= PRE_CHIPS_MAX;
  }

  constraint c_timing {
    sts_stall_pct inside {[0:80]};
    apb_idle_max inside {[0:4]};
  }

  // Actions need a packet that reaches its result, so they come with a
  // clean channel and standard codes.
  constraint c_action {
    action != ACTION_NONE -> snr_db >= 8 && code_ternary && sfd_thr <= 160 && det_factor <= 144 && conf_factor <= 144 &&
                             sfd_len >= 8 && !interferer && seg_count * seg_len <= 64 && gap <= 16384;
    point_offset inside {[-4:4]};
    point_segment < seg_count;
    action inside {ACTION_FLUSH, ACTION_START_BUSY, ACTION_ADC_GAP} ->
      point inside {POINT_ACQ, POINT_SFD, POINT_SEGMENT, POINT_CONFIRM, POINT_MATCH};
    action == ACTION_TLAST_EARLY -> action_beat < 2 * seg_len * seg_count - 1;
    action == ACTION_UNDERRUN -> action_beat < 2 * seg_len * seg_count;
    action == ACTION_TLAST_LATE -> action_beat inside {[1:8]};
  }

  constraint c_targets {
    soft code_len == hint_code_len;
    soft spread == hint_spread;
    soft code_shift == hint_code_shift;
    soft code_step == hint_code_step;
    soft code_negate == hint_code_negate;
    soft code_signs_low == hint_bits[0];
    soft code_signs_high == hint_bits[1];
    soft sfd_signs == hint_bits[2];
    soft sfd_zeros == hint_bits[3];
    soft psr == hint_psr;
    soft sfd_len == hint_sfd_len;
    soft sfd_thr == hint_sfd_thr;
    soft sfd_timeout == hint_sfd_timeout;
    soft det_factor == hint_det_factor;
    soft conf_factor == hint_conf_factor;
    soft lag_tol == hint_lag_tol;
    soft seg_count == hint_seg_count;
    soft seg_len == hint_seg_len;
    soft gap == hint_gap;
    soft sts_offset == hint_sts_offset;
    soft win_pre == hint_win_pre;
    soft freq_inc == hint_freq_inc;
    soft nco_start == hint_nco_start;
    soft bin_count == hint_bin_count;
    soft bin_step == hint_bin_step;
    soft bin_offset == hint_bin_offset;
    soft bin_delta == hint_bin_delta;
    soft dc_shift == hint_dc_shift;
    soft blank_hold == hint_blank_hold;
    soft noise_factor == hint_noise_factor;
    soft peak_frac == hint_peak_frac;
    soft quantile == hint_quantile;
    soft run_len == hint_run_len;
    soft cons_taps == hint_cons_taps;
    soft cons_pow == hint_cons_pow;
    soft rel_frac == hint_rel_frac;
    soft int'(channel) == hint_channel;
    soft snr_db == hint_snr_db;
    soft fp_below_db == hint_fp_below_db;
    soft cw_db == hint_cw_db;
    soft cw_freq_khz == hint_cw_freq_khz;
    soft adc_peak == hint_adc_peak;
    soft sts_stall_pct == hint_sts_stall_pct;
    soft apb_idle_max == hint_apb_idle_max;
    soft int'(action) == hint_action;
    soft int'(point) == hint_point;
    soft point_offset == hint_point_offset;
    soft point_segment == hint_point_segment;
    soft action_beat == hint_action_beat;
    soft action_flush == hint_action_flush;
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

  // Soft targets drawn uniformly. The hard constraints still decide, and the
  // solver moves a target only where it breaks one of them.
  function void pre_randomize();
    tb_random picker = new(draw_seed ^ 32'h7C0F_FEE1);
    tb_random offset_picker = new(draw_seed ^ 32'h0FF5_E7A1);
    int ternary_lengths[4] = '{31, 52, 91, 124};
    int length;
    int turn;
    int needed;

    pick_code = picker.range(0, 99);
    pick_extreme = picker.range(0, 99);
    pick_size = picker.range(0, 99);
    pick_gap = picker.range(0, 99);
    pick_snr = picker.range(0, 99);
    pick_action = picker.range(0, 99);
    pick_interferer = picker.range(0, 99);

    // offsets come from a stream of their own, so a packet without offset
    // keeps the draw it had before offsets existed
    pick_offset = offset_picker.range(0, 99);
    pick_long = offset_picker.range(0, 99);

    // keep the weights from contradicting each other
    if (pick_offset >= 70) begin
      pick_action %= 45;
      if (pick_size >= 90) pick_size -= 90;
      if (pick_extreme inside {[24:31], [48:51]}) pick_extreme = 99;
    end
    if (pick_action >= 45) begin
      if (pick_extreme < 40 || pick_extreme inside {[48:51]}) pick_extreme = 99;
      if (pick_code >= 75) pick_code -= 75;
      if (pick_interferer < 20) pick_interferer += 20;
    end
    if (pick_extreme < 24 && pick_code < 75) pick_code += 75;
    if (pick_extreme inside {[48:51]}) pick_gap = 99;

    length = pick_code < 75 ? ternary_lengths[picker.range(0, 3)] : picker.range(31, 127);
    hint_code_len = length;
    hint_spread = picker.range((64 + length - 1) / length, 512 / length);
    hint_code_shift = picker.range(0, length - 1);
    hint_code_step = picker.range(1, 126);
    hint_code_negate = picker.range(0, 1);
    hint_psr = picker.range(32, 64);
    hint_sfd_len = picker.range(4, 64);
    hint_sfd_thr = picker.range(64, 192);
    hint_sfd_timeout = picker.range(16, 400);
    hint_det_factor = picker.range(96, 160);
    hint_lag_tol = picker.range(1, 4);
    hint_seg_count = picker.range(1, 4);
    hint_seg_len = picker.range(16, pick_size < 90 ? 64 : 256);
    hint_gap = 8 * picker.range(0, 2048);
    hint_sts_offset = picker.range(0, 2048);
    hint_win_pre = picker.range(0, 96);
    hint_dc_shift = picker.range(6, 15);
    hint_blank_hold = picker.range(0, 16);
    hint_noise_factor = picker.range(64, 160);
    hint_peak_frac = picker.range(1, 16);
    hint_quantile = picker.range(8, 56);
    hint_run_len = picker.range(1, 4);
    hint_cons_taps = picker.range(2, 16);
    hint_cons_pow = picker.range(16, 128);
    hint_rel_frac = picker.range(0, 192);
    hint_channel = picker.range(0, 1);
    hint_snr_db = pick_snr < 80 ? picker.range(8, 25) : picker.range(-4, 7);
    hint_fp_below_db = picker.range(0, 12);
    hint_cw_db = picker.range(0, 25);
    hint_cw_freq_khz = picker.range(-200000, 200000);
    hint_adc_peak = picker.range(64, 192);
    hint_sts_stall_pct = picker.range(0, 80);
    hint_apb_idle_max = picker.range(0, 4);
    hint_action = picker.range(int'(ACTION_ABORT), int'(ACTION_ADC_GAP));
    hint_point = picker.range(int'(POINT_ACQ), int'(POINT_DONE));
    hint_point_offset = picker.range(-4, 4);
    hint_point_segment = picker.range(0, 3);
    hint_action_beat = picker.range(0, 127);
    hint_action_flush = picker.range(0, 1);
    foreach (hint_bits[i]) hint_bits[i] = {picker.next(), picker.next()};

    // offset, sweep and the preamble they need
    hint_conf_factor = offset_picker.chance(60) ? 'h80 : offset_picker.range(96, 160);
    turn = (1 << 20) / (hint_code_len * hint_spread);
    hint_freq_inc = 0;
    hint_nco_start = 0;
    hint_bin_count = 0;
    hint_bin_step = 0;
    hint_bin_offset = 0;
    hint_bin_delta = 0;
    if (pick_offset >= 70 && pick_offset < 85) begin
      hint_freq_inc = offset_picker.range(-FREQ_MAX, FREQ_MAX);
      hint_nco_start = hint_freq_inc + offset_picker.range(-turn / 2, turn / 2);
      hint_psr = offset_picker.range(PSR_CENTRED, PSR_CENTRED + 32);
    end else if (pick_offset >= 85) begin
      hint_bin_step = offset_picker.chance(70) ? turn / 2 : offset_picker.range(turn / 4, turn / 2);
      hint_nco_start = offset_picker.range(-256, 256);
      hint_bin_offset = offset_picker.range(-7, 8);
      hint_bin_delta = offset_picker.range(-hint_bin_step / 2, hint_bin_step / 2);
      hint_freq_inc = hint_nco_start + hint_bin_offset * hint_bin_step + hint_bin_delta;
      while (hint_freq_inc > FREQ_MAX || hint_freq_inc < -FREQ_MAX) begin
        hint_bin_offset -= hint_bin_offset > 0 ? 1 : -1;
        hint_freq_inc = hint_nco_start + hint_bin_offset * hint_bin_step + hint_bin_delta;
      end
      needed = hint_bin_offset > 0 ? 2 * hint_bin_offset - 1 : -2 * hint_bin_offset;
      hint_bin_count = offset_picker.range(needed > 1 ? needed : 1, needed + 3 < 15 ? needed + 3 : 15);
      hint_psr = 8 * (2 * hint_bin_count + BLOCKS_AFTER_SWEEP) + offset_picker.range(0, 32);
    end
    if (pick_offset >= 70) hint_sfd_timeout = hint_psr + hint_sfd_len + 16 + offset_picker.range(0, 64);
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
    $fdisplay(fd, "conf_factor %0d", conf_factor);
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
    $fdisplay(fd, "ppm %0.6f", real'(freq_inc) / INC_PER_PPM);
    $fdisplay(fd, "nco_start %0d", nco_start);
    $fdisplay(fd, "bin_count %0d", bin_count);
    $fdisplay(fd, "bin_step %0d", bin_step);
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
