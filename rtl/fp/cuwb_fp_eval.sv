module cuwb_fp_eval
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
#(
    localparam int CODE_W = 16,
    localparam int MANT_W = 10,
    parameter  int SPAN = NTAP,
    parameter  int BINS = 64,
    localparam int BIN_W = $clog2(BINS),
    localparam int CNT_W = 10,
    localparam int IDX_W = $clog2(SPAN),
    localparam int SPAN_W = IDX_W + 1,
    localparam int POS_W = TAP_W + SUBTAP_W,
    localparam int LG_W = 13,
    localparam int BASE_W = SIDX_W + 1,
    localparam int RUN_MAX = 7
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_flush,
    input  logic                                   i_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // the configuration struct is shared by every unit
    input  cfg_t                                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   i_start,
    input  logic                                   i_sts,
    input  logic        [    SPAN-1:0][CODE_W-1:0] i_span,
    input  logic        [  SPAN_W-1:0]             i_span_len,
    input  logic        [   LAG_W-1:0]             i_span_base,
    input  logic        [    BINS-1:0][ CNT_W-1:0] i_cum,
    input  logic        [  CODE_W-1:0]             i_peak,
    input  logic        [   IDX_W-1:0]             i_peak_idx,
    input  logic        [  CODE_W-1:0]             i_cons,
    input  logic signed [  BASE_W-1:0]             i_ts_base,
    input  logic signed [SUBTAP_W+1:0]             i_frac_term,
    input  logic                                   i_pre_none,
    input  logic                                   i_short,
    input  sts_energy_t                            i_sts_energy,
    input  sts_blank_t                             i_sts_blank,
    output logic                                   o_busy,
    output logic                                   o_pre_valid,
    output logic                                   o_pre_found,
    output logic        [   LAG_W-1:0]             o_pre_tap,
    output logic        [  CODE_W-1:0]             o_pre_pow,
    output fp_res_t                                o_res
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_RANK,
    ST_BIN_CMP,
    ST_BIN_PICK,
    ST_BIN_READ,
    ST_BIN_DIFF,
    ST_NOISE_DIV,
    ST_NOISE_WAIT,
    ST_NOISE,
    ST_THR_WAIT,
    ST_THR,
    ST_ABOVE,
    ST_RUN,
    ST_RUN_ENC,
    ST_RUN_WAIT,
    ST_MASK,
    ST_MAX_ENC,
    ST_MAX_WAIT,
    ST_READ,
    ST_NORM,
    ST_SUMS,
    ST_DEN,
    ST_FRAC_DIV,
    ST_FRAC_WAIT,
    ST_POS,
    ST_CONS,
    ST_CONS_WAIT,
    ST_FINISH
  } state_e;

  typedef enum logic [1:0] {
    TAG_PEAK,
    TAG_NOISE,
    TAG_CONS
  } tag_e;

  localparam int QUALITY_SCALE = 771;
  localparam int HALF_TAP = 32;
  localparam int COH_SEL_W = $clog2(STS_E_TAPS);

  state_e                                 state_r;
  state_e                                 state_nxt;
  logic                                   sts_r;
  logic                                   done_r;
  logic                                   pre_valid_r;
  logic                                   pre_found_r;
  logic        [   LAG_W-1:0]             pre_tap_r;

  // quantile
  logic        [   CNT_W-1:0]             rank_r;
  logic        [    BINS-1:0]             above_rank_r;
  logic        [   BIN_W-1:0]             bin_nxt;
  logic        [   BIN_W-1:0]             bin_r;
  logic        [   CNT_W-1:0]             bin_hi_r;
  logic        [   CNT_W-1:0]             bin_lo_r;
  logic        [   CNT_W-1:0]             bin_cnt_r;
  logic        [   CNT_W-1:0]             bin_rank_r;
  logic        [  CODE_W-1:0]             noise_r;

  // threshold and search
  logic        [  CODE_W-1:0]             thr_peak_r;
  logic        [  CODE_W-1:0]             thr_noise_r;
  logic        [  CODE_W-1:0]             thr_r;
  logic        [    SPAN-1:0]             desc_r;
  logic        [    SPAN-1:0]             above_r;
  logic        [    SPAN-1:0]             run_nxt;
  logic        [    SPAN-1:0]             run_r;
  logic        [    SPAN-1:0]             cand_r;
  logic                                   peak_below_r;
  logic                                   found_r;
  logic        [   IDX_W-1:0]             run_idx_r;
  logic        [   IDX_W-1:0]             fp_idx_r;
  logic                                   no_fp;

  // tap pairs
  logic        [    SPAN-1:0][CODE_W-1:0] pair;

  // interpolation
  // the log table reads only the top mantissa bits of the neighbours
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  CODE_W-1:0]             left_r;
  logic        [  CODE_W-1:0]             right_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  CODE_W-1:0]             mid_r;
  logic                                   first_r;
  logic                                   last_r;
  logic        [    LG_W-1:0]             lg_left;
  logic        [    LG_W-1:0]             lg_right;
  logic        [    LG_W-1:0]             left_lg_r;
  logic        [    LG_W-1:0]             mid_lg_r;
  logic        [    LG_W-1:0]             right_lg_r;
  logic signed [      LG_W:0]             near_r;
  logic signed [      LG_W:0]             curvature;
  logic signed [    LG_W+1:0]             outer_sum_r;
  logic signed [    LG_W+1:0]             slope_r;
  logic                                   clamp_r;
  logic signed [    LG_W+1:0]             den_r;
  logic        [    LG_W-1:0]             mag_r;
  logic                                   rising_r;
  logic        [SUBTAP_W-1:0]             step;
  logic        [   POS_W-1:0]             pos_r;

  // result terms
  logic signed [  BASE_W-1:0]             ts_base_r;
  logic signed [  BASE_W-1:0]             ts_sample_r;
  logic signed [SUBTAP_W+2:0]             ts_frac_r;
  logic signed [  BASE_W-1:0]             ts_whole_r;
  logic signed [     POS_W:0]             cons_dist_r;
  logic        [   POS_W-1:0]             cons_mag_r;
  logic        [    LG_W-1:0]             lg_fp;
  logic        [    LG_W-1:0]             lg_noise;
  logic        [    LG_W-1:0]             lg_fp_r;
  logic        [    LG_W-1:0]             lg_noise_r;
  logic signed [      LG_W:0]             lg_diff_r;
  logic signed [   LG_W+11:0]             quality_prod_r;
  logic signed [   LG_W+11:0]             quality_round;
  logic        [        15:0]             quality_r;
  logic        [  CODE_W-1:0]             cons_thr_r;
  logic                                   coh_valid;
  logic                                   coh_incoherent;
  logic                                   blanked;
  fp_res_t                                res_r;

  // shared units
  logic                                   scale_valid;
  logic        [  CODE_W-1:0]             scale_code;
  logic        [         7:0]             scale_factor;
  logic                                   scale_fine;
  tag_e                                   scale_tag;
  logic                                   scale_out_valid;
  logic        [  CODE_W-1:0]             scale_out_code;
  logic        [         1:0]             scale_out_tag;
  logic                                   div_start;
  logic        [        18:0]             div_num;
  logic        [        14:0]             div_den;
  logic                                   div_valid;
  logic        [         8:0]             div_quo;
  logic                                   enc_valid;
  logic        [    SPAN-1:0]             enc_bits;
  logic                                   enc_out_valid;
  logic                                   enc_found;
  logic        [   IDX_W-1:0]             enc_index;

  assign no_fp = peak_below_r || !found_r;
  assign curvature = $signed((LG_W + 1)'(i_cfg.edge_curv));
  assign step  = clamp_r ? SUBTAP_W'(HALF_TAP) : SUBTAP_W'(div_quo);

  // sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:       if (i_start) state_nxt = ST_RANK;
      ST_RANK:       state_nxt = ST_BIN_CMP;
      ST_BIN_CMP:    state_nxt = ST_BIN_PICK;
      ST_BIN_PICK:   state_nxt = ST_BIN_READ;
      ST_BIN_READ:   state_nxt = ST_BIN_DIFF;
      ST_BIN_DIFF:   state_nxt = ST_NOISE_DIV;
      ST_NOISE_DIV:  state_nxt = ST_NOISE_WAIT;
      ST_NOISE_WAIT: if (div_valid) state_nxt = ST_NOISE;
      ST_NOISE:      state_nxt = ST_THR_WAIT;
      ST_THR_WAIT:   if (scale_out_valid && scale_out_tag == TAG_NOISE) state_nxt = ST_THR;
      ST_THR:        state_nxt = ST_ABOVE;
      ST_ABOVE:      state_nxt = ST_RUN;
      ST_RUN:        state_nxt = ST_RUN_ENC;
      ST_RUN_ENC:    state_nxt = ST_RUN_WAIT;
      ST_RUN_WAIT:   if (enc_out_valid) state_nxt = ST_MASK;
      ST_MASK:       state_nxt = ST_MAX_ENC;
      ST_MAX_ENC:    state_nxt = ST_MAX_WAIT;
      ST_MAX_WAIT:   if (enc_out_valid) state_nxt = sts_r ? ST_READ : ST_IDLE;
      ST_READ:       state_nxt = ST_NORM;
      ST_NORM:       state_nxt = ST_SUMS;
      ST_SUMS:       state_nxt = ST_DEN;
      ST_DEN:        state_nxt = ST_FRAC_DIV;
      ST_FRAC_DIV:   state_nxt = ST_FRAC_WAIT;
      ST_FRAC_WAIT:  if (div_valid) state_nxt = ST_POS;
      ST_POS:        state_nxt = ST_CONS;
      ST_CONS:       state_nxt = ST_CONS_WAIT;
      ST_CONS_WAIT:  if (scale_out_valid && scale_out_tag == TAG_CONS) state_nxt = ST_FINISH;
      ST_FINISH:     state_nxt = ST_IDLE;
      default:       state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      sts_r <= i_sts;
    end
  end

  // noise quantile
  always_comb begin
    bin_nxt = '0;
    for (int b = BINS - 1; b >= 0; b--) begin
      if (above_rank_r[b]) begin
        bin_nxt = BIN_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_RANK: begin
        rank_r <= CNT_W'((16'(i_cum[BINS-1]) * 16'(i_cfg.quantile)) >> 6);
      end
      ST_BIN_CMP: begin
        for (int b = 0; b < BINS; b++) begin
          above_rank_r[b] <= i_cum[b] > rank_r;
        end
      end
      ST_BIN_PICK: begin
        bin_r <= bin_nxt;
      end
      ST_BIN_READ: begin
        bin_hi_r <= i_cum[bin_r];
        bin_lo_r <= (bin_r == '0) ? '0 : i_cum[bin_r-BIN_W'(1)];
      end
      ST_BIN_DIFF: begin
        bin_cnt_r  <= bin_hi_r - bin_lo_r;
        bin_rank_r <= rank_r - bin_lo_r;
      end
      ST_NOISE_WAIT: begin
        noise_r <= (bin_cnt_r == '0) ? '0 : CODE_W'({bin_r, div_quo});
      end
      default: ;
    endcase
  end

  // runs of run_len pairs at or above the threshold, starting at or before the peak
  always_comb begin
    for (int i = 0; i < SPAN; i++) begin
      run_nxt[i] = IDX_W'(i) <= i_peak_idx;
      for (int k = 0; k < RUN_MAX; k++) begin
        if (k < int'(i_cfg.run_len)) begin
          run_nxt[i] = run_nxt[i] && (i + k < SPAN) && above_r[(i+k)%SPAN];
        end
      end
    end
  end

  // local maximum candidates, from the finished span
  always_ff @(posedge i_clk) begin
    if (state_r == ST_RANK) begin
      for (int i = 0; i < SPAN; i++) begin
        if (i == SPAN - 1 || SPAN_W'(i + 1) == i_span_len) begin
          desc_r[i] <= 1'b1;
        end else begin
          desc_r[i] <= i_span[i+1] <= i_span[i];
        end
      end
    end
  end

  // threshold, run mask and search
  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_THR: begin
        thr_r <= (thr_noise_r > thr_peak_r) ? thr_noise_r : thr_peak_r;
      end
      ST_ABOVE: begin
        for (int i = 0; i < SPAN; i++) begin
          above_r[i] <= SPAN_W'(i) < i_span_len && pair[i] >= thr_r;
        end
        peak_below_r <= i_peak < thr_r;
      end
      ST_RUN: begin
        run_r <= run_nxt;
      end
      ST_RUN_WAIT: begin
        if (enc_out_valid) begin
          found_r   <= enc_found;
          run_idx_r <= enc_index;
        end
      end
      ST_MASK: begin
        for (int i = 0; i < SPAN; i++) begin
          cand_r[i] <= desc_r[i] && IDX_W'(i) >= run_idx_r;
        end
      end
      ST_MAX_WAIT: begin
        if (enc_out_valid) begin
          fp_idx_r <= enc_index;
        end
      end
      default: ;
    endcase
  end

  // tap-pair powers, built while the noise floor is found
  cuwb_fp_pair #(
      .SPAN(SPAN)
  ) u_pair (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_order   (state_r == ST_RANK),
      .i_add     (state_r == ST_BIN_CMP),
      .i_span    (i_span),
      .i_span_len(i_span_len),
      .o_pair    (pair)
  );

  // parabola through the log powers of the neighbours
  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_READ: begin
        left_r  <= (fp_idx_r == '0) ? '0 : i_span[fp_idx_r-IDX_W'(1)];
        mid_r   <= i_span[fp_idx_r];
        right_r <= (fp_idx_r == '1) ? '0 : i_span[fp_idx_r+IDX_W'(1)];
        first_r <= fp_idx_r == '0;
        last_r  <= SPAN_W'(fp_idx_r) + SPAN_W'(1) == i_span_len;
      end
      ST_NORM: begin
        left_lg_r  <= lg_left;
        mid_lg_r   <= lg_fp;
        right_lg_r <= lg_right;
        near_r     <= first_r ? $signed({1'b0, lg_right}) - $signed({1'b0, lg_fp})
                              : $signed({1'b0, lg_fp}) - $signed({1'b0, lg_left});
      end

      // an edge tap takes the curvature of the pulse for its missing neighbour
      ST_SUMS: begin
        if (first_r) begin
          outer_sum_r <= $signed({1'b0, mid_lg_r, 1'b0}) - (LG_W + 2)'(curvature);
          slope_r     <= $signed({near_r, 1'b0}) + (LG_W + 2)'(curvature);
          clamp_r     <= near_r < -curvature || near_r > 0;
        end else if (last_r) begin
          outer_sum_r <= $signed({1'b0, mid_lg_r, 1'b0}) - (LG_W + 2)'(curvature);
          slope_r     <= $signed({near_r, 1'b0}) - (LG_W + 2)'(curvature);
          clamp_r     <= near_r < 0 || near_r > curvature;
        end else begin
          outer_sum_r <= (LG_W + 2)'(left_lg_r) + (LG_W + 2)'(right_lg_r);
          slope_r     <= $signed({2'b0, right_lg_r}) - $signed({2'b0, left_lg_r});
          clamp_r     <= left_lg_r > mid_lg_r || right_lg_r > mid_lg_r;
        end
      end

      ST_DEN: begin
        den_r    <= $signed({1'b0, mid_lg_r, 1'b0}) - outer_sum_r;
        mag_r    <= slope_r[LG_W+1] ? LG_W'(-slope_r) : LG_W'(slope_r);
        rising_r <= !slope_r[LG_W+1];
      end
      ST_POS: begin
        if (no_fp || (first_r && !rising_r)) begin
          pos_r <= POS_W'({fp_idx_r, SUBTAP_W'(0)});
        end else if (rising_r) begin
          pos_r <= POS_W'({fp_idx_r, SUBTAP_W'(0)}) + POS_W'(step);
        end else begin
          pos_r <= POS_W'({fp_idx_r, SUBTAP_W'(0)}) - POS_W'(step);
        end
      end
      default: ;
    endcase
  end

  // timestamp, consistency and quality terms
  always_ff @(posedge i_clk) begin
    if (state_r == ST_CONS) begin
      ts_base_r   <= i_ts_base;
      cons_dist_r <= $signed({1'b0, pos_r}) - $signed((POS_W + 1)'({i_cfg.win_pre, 6'd0}));
      lg_fp_r     <= lg_fp;
      lg_noise_r  <= lg_noise;
    end
  end

  assign quality_round = quality_prod_r + $signed((LG_W + 12)'(2048));

  always_ff @(posedge i_clk) begin
    ts_sample_r    <= ts_base_r + $signed(BASE_W'(pos_r[POS_W-1:SUBTAP_W]));
    ts_frac_r      <= $signed((SUBTAP_W + 3)'(pos_r[SUBTAP_W-1:0])) + (SUBTAP_W + 3)'(i_frac_term);
    ts_whole_r     <= ts_sample_r + BASE_W'(ts_frac_r >>> SUBTAP_W);
    cons_mag_r     <= cons_dist_r[POS_W] ? POS_W'(-cons_dist_r) : POS_W'(cons_dist_r);
    lg_diff_r      <= $signed({1'b0, lg_fp_r}) - $signed({1'b0, lg_noise_r});
    quality_prod_r <= lg_diff_r * $signed((LG_W + 12)'(QUALITY_SCALE));
    quality_r      <= quality_round[LG_W+11] ? '0 : 16'(quality_round >>> 12);
  end

  cuwb_fp_log2 u_log2_fp (
      .i_exponent(mid_r[CODE_W-1:MANT_W]),
      .i_mant_top(mid_r[MANT_W-1:MANT_W-6]),
      .o_log2(lg_fp)
  );

  cuwb_fp_log2 u_log2_left (
      .i_exponent(left_r[CODE_W-1:MANT_W]),
      .i_mant_top(left_r[MANT_W-1:MANT_W-6]),
      .o_log2(lg_left)
  );

  cuwb_fp_log2 u_log2_right (
      .i_exponent(right_r[CODE_W-1:MANT_W]),
      .i_mant_top(right_r[MANT_W-1:MANT_W-6]),
      .o_log2(lg_right)
  );

  cuwb_fp_log2 u_log2_noise (
      .i_exponent(noise_r[CODE_W-1:MANT_W]),
      .i_mant_top(noise_r[MANT_W-1:MANT_W-6]),
      .o_log2(lg_noise)
  );

  // first-path power against the energy of its tap
  cuwb_fp_coh u_coh (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_valid     (state_r == ST_CONS),
      .i_energy    (i_sts_energy),
      .i_tap       (fp_idx_r[COH_SEL_W-1:0]),
      .i_lg_fp     (lg_fp),
      .o_valid     (coh_valid),
      .o_incoherent(coh_incoherent)
  );

  // blanked share of the most blanked pulse phase
  cuwb_fp_blank u_blank (
      .i_clk         (i_clk),
      .i_blank       (i_sts_blank),
      .i_seg_count_m1(i_cfg.seg_count_m1),
      .i_seg_len     (i_cfg.seg_len),
      .o_blanked     (blanked)
  );

  // shared scale unit
  always_comb begin
    scale_valid  = 1'b0;
    scale_code   = i_peak;
    scale_factor = i_cfg.peak_frac;
    scale_fine   = 1'b1;
    scale_tag    = TAG_PEAK;
    case (state_r)
      ST_RANK: begin
        scale_valid = 1'b1;
      end
      ST_NOISE: begin
        scale_valid  = 1'b1;
        scale_code   = noise_r;
        scale_factor = i_cfg.noise_factor;
        scale_fine   = 1'b0;
        scale_tag    = TAG_NOISE;
      end
      ST_CONS: begin
        scale_valid  = 1'b1;
        scale_code   = no_fp ? '0 : mid_r;
        scale_factor = i_cfg.cons_pow;
        scale_tag    = TAG_CONS;
      end
      default: ;
    endcase
  end

  cuwb_fp_scale #(
      .TAG_W(2)
  ) u_scale (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (scale_valid),
      .i_code  (scale_code),
      .i_factor(scale_factor),
      .i_fine  (scale_fine),
      .i_tag   (scale_tag),
      .o_valid (scale_out_valid),
      .o_code  (scale_out_code),
      .o_tag   (scale_out_tag)
  );

  always_ff @(posedge i_clk) begin
    if (scale_out_valid) begin
      case (scale_out_tag)
        TAG_PEAK:  thr_peak_r <= scale_out_code;
        TAG_NOISE: thr_noise_r <= scale_out_code;
        default:   cons_thr_r <= scale_out_code;
      endcase
    end
  end

  // shared divider, operands forced harmless when the quotient is not used
  always_comb begin
    div_start = 1'b0;
    div_num   = '0;
    div_den   = 15'd1;
    if (state_r == ST_NOISE_DIV) begin
      div_start = 1'b1;
      if (bin_cnt_r != '0) begin
        div_num = 19'({bin_rank_r, 1'b1}) << 8;
        div_den = 15'(bin_cnt_r);
      end
    end else if (state_r == ST_FRAC_DIV) begin
      div_start = 1'b1;
      if (!no_fp && !clamp_r && den_r != '0) begin
        div_num = {mag_r, 6'd0} + 19'(den_r[LG_W:0]);
        div_den = {den_r[LG_W:0], 1'b0};
      end
    end
  end

  cuwb_fp_div #(
      .NUM_W(19),
      .DEN_W(15),
      .QUO_W(9)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_start(div_start),
      .i_num  (div_num),
      .i_den  (div_den),
      .o_valid(div_valid),
      .o_quo  (div_quo)
  );

  // shared priority encoder
  assign enc_valid = state_r == ST_RUN_ENC || state_r == ST_MAX_ENC;
  assign enc_bits  = (state_r == ST_RUN_ENC) ? run_r : cand_r;

  cuwb_fp_prienc #(
      .WIDTH(SPAN),
      .GROUP(16)
  ) u_prienc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(enc_valid),
      .i_bits (enc_bits),
      .o_valid(enc_out_valid),
      .o_found(enc_found),
      .o_index(enc_index)
  );

  // the encoder takes whole groups of 16 taps and the edge tests need a power of two
  if (SPAN < 32 || SPAN > NTAP || SPAN != 2 ** IDX_W || BINS < 2 || BINS > 64 || BINS != 2 ** BIN_W) begin : g_size_check
    $error("cuwb_fp_eval needs a power-of-two SPAN from 32 to %0d and BINS from 2 to 64", NTAP);
  end

  // results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      res_r <= '0;
    end else if (state_r == ST_FINISH) begin
      res_r.no_fp        <= no_fp;
      res_r.inconsistent <= no_fp || i_pre_none || cons_mag_r > {i_cfg.cons_taps, 6'd0} ||
                            i_cons < cons_thr_r || i_short || coh_incoherent || blanked;
      res_r.ts_rel       <= no_fp ? '0 : {(TS_W - SUBTAP_W)'(ts_whole_r), ts_frac_r[SUBTAP_W-1:0]};
      res_r.fp_tap       <= no_fp ? '0 : pos_r[POS_W-1:SUBTAP_W];
      res_r.fp_frac      <= no_fp ? '0 : pos_r[SUBTAP_W-1:0];
      res_r.fp_pow       <= no_fp ? '0 : mid_r;
      res_r.peak_pow     <= i_peak;
      res_r.noise        <= noise_r;
      res_r.quality      <= no_fp ? '0 : quality_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done_r      <= 1'b0;
      pre_valid_r <= 1'b0;
    end else begin
      done_r      <= state_r == ST_FINISH;
      pre_valid_r <= state_r == ST_MAX_WAIT && enc_out_valid && !sts_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_MAX_WAIT && enc_out_valid) begin
      pre_found_r <= !no_fp;
      pre_tap_r   <= i_span_base + LAG_W'(enc_index);
    end
  end

  assign o_busy      = state_r != ST_IDLE;
  assign o_pre_valid = pre_valid_r;
  assign o_pre_found = pre_found_r;
  assign o_pre_tap   = pre_tap_r;

  // the span is not written again before the result is taken
  assign o_pre_pow   = i_span[fp_idx_r];

  always_comb begin
    o_res      = res_r;
    o_res.done = done_r;
  end

`ifndef SYNTHESIS
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE;
  endproperty
  property p_fp_before_peak;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == ST_READ && !no_fp |-> fp_idx_r <= i_peak_idx;
  endproperty
  property p_den_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_FRAC_DIV && !no_fp && !clamp_r
      |-> !den_r[LG_W+1] && (LG_W + 1)'(mag_r) <= den_r[LG_W:0];
  endproperty
  property p_coh_ready;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == ST_FINISH |-> coh_valid;
  endproperty
  property p_noise_in_bin;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_NOISE_DIV |-> bin_rank_r < bin_cnt_r || bin_cnt_r == '0;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);
  a_fp_before_peak :
  assert property (p_fp_before_peak);
  a_den_in_range :
  assert property (p_den_in_range);
  a_noise_in_bin :
  assert property (p_noise_in_bin);
  a_coh_ready :
  assert property (p_coh_ready);
`endif

endmodule
