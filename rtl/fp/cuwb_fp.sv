module cuwb_fp
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
#(
    parameter int SPAN = NTAP,
    parameter int BINS = 64
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // event structs are shared, and only some of their fields are used here
    input  ctrl_t       i_ctrl,
    input  cfg_t        i_cfg,
    input  cir_t        i_pre_cir,
    input  cir_t        i_sts_cir,
    input  acq_evt_t    i_acq_evt,
    input  sfd_evt_t    i_sfd_evt,
    input  feed_evt_t   i_feed_evt,
    input  fe_evt_t     i_fe_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_noncoh,
    input  sts_energy_t i_sts_energy,
    input  sts_blank_t  i_sts_blank,
    output pre_fp_t     o_pre_fp,
    output fp_res_t     o_res
);

  localparam int CODE_W = 16;
  localparam int BIN_W = $clog2(BINS);
  localparam int CNT_W = 10;
  localparam int IDX_W = $clog2(SPAN);
  localparam int SPAN_W = IDX_W + 1;
  localparam int BIN_SHIFT = 9;
  localparam int STS_NOISE_MIN = 192;
  localparam int STS_NOISE_MAX = 224;
  localparam int STS_NOISE_GAP = 160;
  localparam int HIST = 9;
  localparam int KEY_W = SIDX_W + 1;
  localparam int SFD_SPAN_W = LAG_W + 1 + SFD_LEN_W;
  localparam int PASS_W = $clog2(PRE_BLK_MAX) + 1;

  typedef struct packed {
    logic             first;
    logic             last;
    logic             sts;
    logic [IDX_W-1:0] idx;
    logic             in_span;
    logic             in_noise;
    logic             in_cons;
  } tap_info_t;

  logic                                    flush;

  // pass geometry
  logic        [      LAG_W:0]             sym_r;
  logic        [    LAG_W-1:0]             quarter_r;
  logic        [    LAG_W-1:0]             peak_tap_r;
  logic        [      LAG_W:0]             head_r;
  logic        [      LAG_W:0]             noise_lo_r;
  logic        [      LAG_W:0]             triple_r;
  logic        [      LAG_W:0]             noise_hi_r;
  logic        [    LAG_W-1:0]             span_base_r;
  logic        [   SPAN_W-1:0]             span_len_r;
  logic        [    TAP_W-1:0]             sts_noise_lo_r;

  // sfd length in samples
  logic        [SFD_SPAN_W-1:0]            sfd_span_r;

  // input stage
  cir_t                                    tap;
  logic                                    take;
  logic                                    open_r;
  logic                                    flight_r;
  logic                                    in_valid_r;
  logic                                    in_first_r;
  logic                                    in_last_r;
  logic        [    LAG_W-1:0]             in_addr_r;
  logic        [    POW_W-1:0]             in_pow_r;
  logic                                    in_sts_r;
  tap_info_t                               in_info;

  // stream state
  logic                                    code_valid;
  logic        [   CODE_W-1:0]             code;
  tap_info_t                               code_info;
  logic        [    BIN_W-1:0]             bin;
  logic        [     SPAN-1:0][CODE_W-1:0] span_r;
  logic        [     BINS-1:0][ CNT_W-1:0] cum_r;
  logic        [   CODE_W-1:0]             peak_base;
  logic        [    IDX_W-1:0]             peak_idx_base;
  logic        [   CODE_W-1:0]             peak_r;
  logic        [    IDX_W-1:0]             peak_idx_r;
  logic        [   CODE_W-1:0]             cons_base;
  logic        [   CODE_W-1:0]             cons_r;
  logic                                    pass_end_r;
  logic                                    pass_sts_r;
  logic                                    noncoh_r;

  // evaluation
  logic                                    eval_busy;
  logic                                    eval_pre_valid;
  logic                                    eval_pre_found;
  logic        [    LAG_W-1:0]             eval_pre_tap;
  logic        [   CODE_W-1:0]             eval_pre_pow;
  fp_res_t                                 eval_res;

  // timestamp base
  logic signed [   SLIP_W-1:0]             slip_r;
  logic        [   SIDX_W-1:0]             win_base_r;
  logic        [    OFS_W-1:0]             sts_offset_r;
  logic signed [     SIDX_W:0]             ts_offset_r;
  logic signed [     SIDX_W:0]             ts_base_r;

  // aligner fraction, mean over the sts pulses minus the rmarker value
  logic        [SEG_LEN_W+1:0]             pulse_units_r;
  logic        [         17:0]             mean_num_r;
  logic        [         12:0]             mean_den_r;
  logic                                    mean_start;
  logic                                    mean_valid;
  logic        [          6:0]             mean_quo;
  logic        [   SUBTAP_W:0]             mean_r;
  logic signed [ SUBTAP_W+1:0]             frac_term_r;

  // block of each preamble pass
  logic                                    blk_seen_r;
  logic        [     KEY_W-1:0]            blk_base_r;
  logic        [     KEY_W-1:0]            blk_base_nxt;
  logic        [     LAG_W-1:0]            grid_lag_r;
  logic        [     LAG_W-1:0]            grid_lag_nxt;
  logic        [     KEY_W-1:0]            pass_base_r;
  logic        [     LAG_W-1:0]            pass_lag_r;
  logic        [     KEY_W-1:0]            blk_end_r;
  logic        [     KEY_W-1:0]            pass_key_r;
  logic        [    PASS_W-1:0]            pass_count_r;
  logic        [    PASS_W-1:0]            pass_n_r;

  // preamble results and first path
  logic                                    pre_start;
  logic                                    pre_busy_r;
  logic                                    pre_stale_r;
  logic                                    push;
  logic        [      HIST-1:0]            hist_valid_r;
  logic        [      HIST-1:0][LAG_W-1:0] hist_tap_r;
  logic        [      HIST-1:0][KEY_W-1:0] hist_key_r;
  logic        [      HIST-1:0][CODE_W-1:0] hist_pow_r;
  logic        [      HIST-1:0][PASS_W-1:0] hist_n_r;
  logic                                    match_first;
  logic                                    matched_r;
  logic                                    select_r;
  logic        [      HIST-1:0]            eligible_r;
  logic                                    found;
  logic        [     LAG_W-1:0]            found_tap;
  logic        [    CODE_W-1:0]            found_pow;
  logic        [    PASS_W-1:0]            found_n;
  logic                                    frozen_r;
  logic                                    frozen_found_r;
  logic        [     LAG_W-1:0]            frozen_tap_r;
  logic        [    CODE_W-1:0]            frozen_pow_r;
  logic        [    PASS_W-1:0]            frozen_n_r;
  logic                                    pre_none;
  logic                                    level_short;

  assign flush = i_ctrl.abort || i_ctrl.arm;

  // geometry from the active configuration, settled long before the first pass
  always_ff @(posedge i_clk) begin
    sym_r <= sym_samples(i_cfg.code_len, i_cfg.spread);
    quarter_r <= LAG_W'(sym_r >> 2);
    peak_tap_r <= pre_peak_tap(sym_r);
    head_r <= (LAG_W + 1)'(peak_tap_r) + (LAG_W + 1)'(peak_tap_r >> 2);
    noise_lo_r <= (LAG_W + 1)'(peak_tap_r) + (LAG_W + 1)'(quarter_r);
    triple_r <= (LAG_W + 1)'(quarter_r) + (LAG_W + 1)'({quarter_r, 1'b0});
    noise_hi_r <= (LAG_W + 1)'(peak_tap_r) + triple_r;
    span_base_r <= (head_r > (LAG_W + 1)'(SPAN)) ? LAG_W'(head_r - (LAG_W + 1)'(SPAN)) : '0;
    span_len_r <= SPAN_W'(head_r - (LAG_W + 1)'(span_base_r));
    sts_noise_lo_r <= (i_cfg.win_pre > 8'(STS_NOISE_MAX - STS_NOISE_GAP)) ? TAP_W'(STS_NOISE_MAX) :
                      (i_cfg.win_pre < 8'(STS_NOISE_MIN - STS_NOISE_GAP)) ? TAP_W'(STS_NOISE_MIN) :
                      i_cfg.win_pre + TAP_W'(STS_NOISE_GAP);
  end

  always_ff @(posedge i_clk) begin
    sfd_span_r <= SFD_SPAN_W'(sym_r) * SFD_SPAN_W'(i_cfg.sfd_len);
  end

  // input select, a pass is taken from its first tap
  assign tap  = i_sts_cir.valid ? i_sts_cir : i_pre_cir;
  assign take = tap.valid && (tap.first || open_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      open_r     <= 1'b0;
      flight_r   <= 1'b0;
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= take;
      if (take) begin
        open_r <= !tap.last;
      end
      if (take && tap.first) begin
        flight_r <= 1'b1;
      end else if (pass_end_r) begin
        flight_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      in_first_r <= tap.first;
      in_last_r  <= tap.last;
      in_addr_r  <= tap.addr;
      in_pow_r   <= tap.pow;
      in_sts_r   <= i_sts_cir.valid;
    end
  end

  // region of each tap
  always_comb begin
    in_info.first = in_first_r;
    in_info.last  = in_last_r;
    in_info.sts   = in_sts_r;
    if (in_sts_r) begin
      in_info.idx = in_addr_r[IDX_W-1:0];
      in_info.in_span = in_addr_r < LAG_W'(SPAN);
      in_info.in_noise = in_addr_r[TAP_W-1:0] >= sts_noise_lo_r;
      in_info.in_cons  = (LAG_W + 1)'(in_addr_r) + (LAG_W + 1)'(1) >= (LAG_W + 1)'(i_cfg.win_pre) &&
                         in_addr_r <= LAG_W'(i_cfg.win_pre) + LAG_W'(1);
    end else begin
      in_info.idx = IDX_W'(in_addr_r - span_base_r);
      in_info.in_span  = in_addr_r >= span_base_r &&
                         SPAN_W'(in_addr_r - span_base_r) < span_len_r &&
                         in_addr_r - span_base_r < LAG_W'(SPAN);
      in_info.in_noise = (LAG_W + 1)'(in_addr_r) >= noise_lo_r &&
                         (LAG_W + 1)'(in_addr_r) < noise_hi_r;
      in_info.in_cons = 1'b0;
    end
  end

  cuwb_fp_pack #(
      .IN_W  (POW_W),
      .SIDE_W($bits(tap_info_t))
  ) u_pack (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_valid(in_valid_r),
      .i_value(in_pow_r),
      .i_side (in_info),
      .o_valid(code_valid),
      .o_code (code),
      .o_side (code_info)
  );

  // span array, cumulative histogram, peak and consistency window
  assign bin = (code[CODE_W-1:BIN_SHIFT] >= (CODE_W - BIN_SHIFT)'(BINS - 1)) ? BIN_W'(BINS - 1) :
               code[BIN_SHIFT+BIN_W-1:BIN_SHIFT];

  always_ff @(posedge i_clk) begin
    if (code_valid && code_info.in_span) begin
      span_r[code_info.idx] <= code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (code_valid) begin
      for (int b = 0; b < BINS; b++) begin
        cum_r[b] <= (code_info.first ? '0 : cum_r[b]) +
                    CNT_W'(code_info.in_noise && bin <= BIN_W'(b));
      end
    end
  end

  assign peak_base     = code_info.first ? '0 : peak_r;
  assign peak_idx_base = code_info.first ? '1 : peak_idx_r;
  assign cons_base     = code_info.first ? '0 : cons_r;

  always_ff @(posedge i_clk) begin
    if (code_valid) begin
      if (code_info.in_span &&
          (code > peak_base || (code == peak_base && code_info.idx < peak_idx_base))) begin
        peak_r     <= code;
        peak_idx_r <= code_info.idx;
      end else begin
        peak_r     <= peak_base;
        peak_idx_r <= peak_idx_base;
      end
      cons_r <= (code_info.in_cons && code > cons_base) ? code : cons_base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      pass_end_r <= 1'b0;
    end else begin
      pass_end_r <= code_valid && code_info.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (code_valid && code_info.last) begin
      pass_sts_r <= code_info.sts;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mean_start) begin
      noncoh_r <= i_noncoh;
    end
  end

  cuwb_fp_eval #(
      .SPAN(SPAN),
      .BINS(BINS)
  ) u_eval (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_clear     (i_ctrl.arm),
      .i_cfg       (i_cfg),
      .i_start     (pass_end_r),
      .i_sts       (pass_sts_r),
      .i_span      (span_r),
      .i_span_len  (pass_sts_r ? SPAN_W'(SPAN) : span_len_r),
      .i_span_base (pass_sts_r ? '0 : span_base_r),
      .i_cum       (cum_r),
      .i_peak      (peak_r),
      .i_peak_idx  (peak_idx_r),
      .i_cons      (cons_r),
      .i_ts_base   (ts_base_r),
      .i_frac_term (frac_term_r),
      .i_pre_none  (pre_none),
      .i_short     (level_short),
      .i_sts_energy(i_sts_energy),
      .i_sts_blank (i_sts_blank),
      .o_busy      (eval_busy),
      .o_pre_valid (eval_pre_valid),
      .o_pre_found (eval_pre_found),
      .o_pre_tap   (eval_pre_tap),
      .o_pre_pow   (eval_pre_pow),
      .o_res       (eval_res)
  );

  // block end of a preamble pass, 8*N*(k-1) + p after k block starts
  assign blk_base_nxt = !i_acq_evt.blk_start ? blk_base_r :
                        blk_seen_r ? blk_base_r + KEY_W'({sym_r, 3'b000}) : '0;
  assign grid_lag_nxt = i_acq_evt.confirm ? i_acq_evt.lag : grid_lag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.arm) begin
      blk_seen_r <= 1'b0;
      blk_base_r <= '0;
      grid_lag_r <= '0;
    end else begin
      if (i_acq_evt.blk_start) begin
        blk_seen_r <= 1'b1;
      end
      blk_base_r <= blk_base_nxt;
      grid_lag_r <= grid_lag_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pre_start) begin
      pass_base_r <= blk_base_nxt;
      pass_lag_r  <= grid_lag_nxt;
    end
    blk_end_r  <= pass_base_r + KEY_W'(pass_lag_r);
    pass_key_r <= blk_end_r + KEY_W'(sfd_span_r);
  end

  // passes since arm, abort or timeout, a pass that starts with the timeout is dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || i_sfd_evt.timeout) begin
      pass_count_r <= '0;
    end else if (pre_start) begin
      pass_count_r <= pass_count_r + PASS_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pre_start) begin
      pass_n_r <= pass_count_r + PASS_W'(1);
    end
  end

  // kept results, newest first, none taken from the match on
  assign pre_start   = take && tap.first && !i_sts_cir.valid;
  assign match_first = i_sfd_evt.match && !matched_r;
  assign push        = eval_pre_valid && eval_pre_found && !pre_stale_r && !matched_r && !match_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      pre_busy_r   <= 1'b0;
      pre_stale_r  <= 1'b0;
      hist_valid_r <= '0;
    end else begin
      if (pre_start) begin
        pre_busy_r <= 1'b1;
      end else if (eval_pre_valid) begin
        pre_busy_r <= 1'b0;
      end

      // a timeout starts a new preamble cir, so older results are dropped
      if (i_sfd_evt.timeout) begin
        pre_stale_r  <= (pre_busy_r && !eval_pre_valid) || pre_start;
        hist_valid_r <= '0;
      end else begin
        if (eval_pre_valid) begin
          pre_stale_r <= 1'b0;
        end
        if (push) begin
          hist_valid_r <= {hist_valid_r[HIST-2:0], 1'b1};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      hist_tap_r <= {hist_tap_r[HIST-2:0], eval_pre_tap};
      hist_key_r <= {hist_key_r[HIST-2:0], pass_key_r};
      hist_pow_r <= {hist_pow_r[HIST-2:0], eval_pre_pow};
      hist_n_r   <= {hist_n_r[HIST-2:0], pass_n_r};
    end
  end

  // at the match, results of blocks that end before the sfd start at rmarker - sfd_len*n
  always_ff @(posedge i_clk) begin
    if (match_first) begin
      for (int i = 0; i < HIST; i++) begin
        eligible_r[i] <= hist_valid_r[i] && hist_key_r[i] <= KEY_W'(i_sfd_evt.rmarker);
      end
    end
  end

  always_comb begin
    found     = 1'b0;
    found_tap = peak_tap_r;
    found_pow = '0;
    found_n   = '0;
    for (int i = HIST - 1; i >= 0; i--) begin
      if (eligible_r[i]) begin
        found     = 1'b1;
        found_tap = hist_tap_r[i];
        found_pow = hist_pow_r[i];
        found_n   = hist_n_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      matched_r      <= 1'b0;
      select_r       <= 1'b0;
      frozen_r       <= 1'b0;
      frozen_found_r <= 1'b0;
      frozen_pow_r   <= '0;
      frozen_n_r     <= '0;
    end else begin
      if (match_first) begin
        matched_r <= 1'b1;
      end
      select_r <= match_first;
      if (select_r) begin
        frozen_r       <= 1'b1;
        frozen_found_r <= found;
        frozen_pow_r   <= found_pow;
        frozen_n_r     <= found_n;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_r) begin
      frozen_tap_r <= found_tap;
    end
  end

  assign pre_none = frozen_r && !frozen_found_r;

  // sts power per pulse at the preamble first path against the preamble
  cuwb_fp_level u_level (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_pre_pow(frozen_pow_r),
      .i_pre_n  (frozen_n_r),
      .i_cons   (cons_r),
      .i_noncoh (noncoh_r),
      .o_short  (level_short)
  );

  // slip and window base are static long before the sts pass ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.arm) begin
      slip_r <= '0;
    end else if (match_first) begin
      slip_r <= i_fe_evt.slip;
    end
  end

  // Both operands of the subtract are registered, because a port arrives late
  // in the cycle and hold repair lengthens it further.
  always_ff @(posedge i_clk) begin
    win_base_r   <= i_feed_evt.win_base;
    sts_offset_r <= i_cfg.sts_offset;
    ts_offset_r  <= $signed(
        {1'b0, win_base_r}
    ) - $signed(
        (SIDX_W + 1)'({sts_offset_r, 1'b0})
    );
    ts_base_r <= ts_offset_r + (SIDX_W + 1)'(slip_r);
  end

  // frac_sum is complete before the first sts tap, so the division runs during the pass
  always_ff @(posedge i_clk) begin
    pulse_units_r <= ((SEG_LEN_W + 2)'(i_cfg.seg_count_m1) + (SEG_LEN_W + 2)'(1)) * (SEG_LEN_W + 2)'(i_cfg.seg_len);
    mean_num_r <= 18'((i_feed_evt.frac_sum + FRAC_SUM_W'({pulse_units_r, 7'd0})) >> 8);
    mean_den_r <= (pulse_units_r == '0) ? 13'd1 : 13'(pulse_units_r);
    if (mean_valid) begin
      mean_r <= (SUBTAP_W + 1)'(mean_quo);
    end
    frac_term_r <= $signed(
        (SUBTAP_W + 2)'(((FRAC_W + 1)'(i_feed_evt.frac_rmarker) + (FRAC_W + 1)'(2)) >> 2)
    ) - $signed(
        {1'b0, mean_r}
    );
  end

  assign mean_start = take && tap.first && i_sts_cir.valid;

  cuwb_fp_div #(
      .NUM_W(18),
      .DEN_W(13),
      .QUO_W(7)
  ) u_mean_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_start(mean_start),
      .i_num  (mean_num_r),
      .i_den  (mean_den_r),
      .o_valid(mean_valid),
      .o_quo  (mean_quo)
  );

  assign o_pre_fp.valid = frozen_r;
  assign o_pre_fp.tap   = frozen_tap_r;

  always_comb begin
    o_res          = eval_res;
    o_res.pre_fp   = frozen_r ? frozen_tap_r : '0;
    o_res.pre_none = pre_none;
    o_res.idle     = !flight_r && !eval_busy;
  end

`ifndef SYNTHESIS
  localparam int LEVEL_SETTLE = 11;

  logic [SPAN_W:0] span_count_r;
  logic [     3:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (code_valid) begin
      span_count_r <= (code_info.first ? '0 : span_count_r) + (SPAN_W + 1)'(code_info.in_span);
    end
  end

  // cycles since the freeze, for the levels of the consistency rule
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || select_r) begin
      settle_r <= '0;
    end else if (settle_r != '1) begin
      settle_r <= settle_r + 4'd1;
    end
  end

  property p_one_stream;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_pre_cir.valid && i_sts_cir.valid);
  endproperty
  property p_pass_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) take && tap.first |-> !flight_r && !eval_busy;
  endproperty
  property p_sts_addr;
    @(posedge i_clk) disable iff (!i_rst_n) i_sts_cir.valid |-> 32'(i_sts_cir.addr) < NTAP;
  endproperty
  property p_pre_addr;
    @(posedge i_clk) disable iff (!i_rst_n) i_pre_cir.valid |-> (LAG_W + 1)'(i_pre_cir.addr) < sym_r;
  endproperty
  property p_span_complete;
    @(posedge i_clk) disable iff (!i_rst_n)
      pass_end_r |-> span_count_r == (pass_sts_r ? (SPAN_W + 1)'(SPAN) : (SPAN_W + 1)'(span_len_r));
  endproperty
  property p_abort_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_ctrl.abort |=> o_res.idle;
  endproperty
  property p_done_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_res.done |=> !o_res.done;
  endproperty
  property p_freeze_after_match;
    @(posedge i_clk) disable iff (!i_rst_n) match_first && !flush ##1 !flush |=> frozen_r;
  endproperty
  property p_match_before_freeze;
    @(posedge i_clk) disable iff (!i_rst_n) frozen_r |-> matched_r;
  endproperty
  property p_hist_prefix;
    @(posedge i_clk) disable iff (!i_rst_n) (hist_valid_r[HIST-1:1] & ~hist_valid_r[HIST-2:0]) == '0;
  endproperty
  property p_hist_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      hist_valid_r[1] |-> hist_key_r[1] <= hist_key_r[0];
  endproperty
  property p_stale_in_pass;
    @(posedge i_clk) disable iff (!i_rst_n) pre_stale_r |-> pre_busy_r;
  endproperty
  property p_frozen_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      frozen_r && !flush |=> frozen_r && $stable(frozen_tap_r) && $stable(frozen_found_r);
  endproperty
  property p_frozen_above_base;
    @(posedge i_clk) disable iff (!i_rst_n) frozen_r |-> frozen_tap_r >= span_base_r;
  endproperty
  property p_pre_busy_preamble;
    @(posedge i_clk) disable iff (!i_rst_n) take && tap.first && i_sts_cir.valid |-> !pre_busy_r;
  endproperty
  a_one_stream :
  assert property (p_one_stream);
  a_pass_when_idle :
  assert property (p_pass_when_idle);
  a_sts_addr :
  assert property (p_sts_addr);
  a_pre_addr :
  assert property (p_pre_addr);
  a_span_complete :
  assert property (p_span_complete);
  a_abort_idle :
  assert property (p_abort_idle);
  a_done_pulse :
  assert property (p_done_pulse);
  a_freeze_after_match :
  assert property (p_freeze_after_match);
  a_match_before_freeze :
  assert property (p_match_before_freeze);
  a_hist_prefix :
  assert property (p_hist_prefix);
  a_hist_order :
  assert property (p_hist_order);
  a_stale_in_pass :
  assert property (p_stale_in_pass);
  a_frozen_held :
  assert property (p_frozen_held);
  a_frozen_above_base :
  assert property (p_frozen_above_base);
  property p_pass_limit;
    @(posedge i_clk) disable iff (!i_rst_n)
      pre_start && !flush && !i_sfd_evt.timeout |-> pass_count_r < PASS_W'(PRE_BLK_MAX);
  endproperty
  property p_push_count;
    @(posedge i_clk) disable iff (!i_rst_n)
      push |-> pass_n_r >= PASS_W'(1) && pass_n_r <= PASS_W'(PRE_BLK_MAX);
  endproperty
  property p_hist_count_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      hist_valid_r[1] |-> hist_n_r[1] < hist_n_r[0];
  endproperty
  property p_pre_pow_held;
    @(posedge i_clk) disable iff (!i_rst_n) eval_pre_valid |-> !$past(code_valid);
  endproperty
  property p_level_settled;
    @(posedge i_clk) disable iff (!i_rst_n) o_res.done |-> settle_r >= 4'(LEVEL_SETTLE);
  endproperty
  property p_frozen_count;
    @(posedge i_clk) disable iff (!i_rst_n)
      frozen_r |-> (frozen_found_r ? frozen_n_r >= PASS_W'(1) && frozen_n_r <= PASS_W'(PRE_BLK_MAX)
                                    : frozen_n_r == '0 && frozen_pow_r == '0);
  endproperty
  a_pre_busy_preamble :
  assert property (p_pre_busy_preamble);
  a_pass_limit :
  assert property (p_pass_limit);
  a_push_count :
  assert property (p_push_count);
  a_hist_count_order :
  assert property (p_hist_count_order);
  a_pre_pow_held :
  assert property (p_pre_pow_held);
  a_level_settled :
  assert property (p_level_settled);
  a_frozen_count :
  assert property (p_frozen_count);
`endif

endmodule
