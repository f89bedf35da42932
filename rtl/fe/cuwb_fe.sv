module cuwb_fe
  import cuwb_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // shared structs, only some of their fields are read here
    input  ctrl_t      i_ctrl,
    input  cfg_t       i_cfg,
    input  adc_t       i_adc,
    input  nco_ctrl_t  i_nco,
    input  acq_evt_t   i_acq_evt,
    input  sfd_evt_t   i_sfd_evt,
    input  seg_state_t i_seg_state,
    input  feed_evt_t  i_feed_evt,
    // verilator lint_on UNUSEDSIGNAL
    output smp_t       o_smp,
    output smp_t       o_smp_sts,
    output logic       o_agc_hold,
    output fe_evt_t    o_evt
);

  localparam int Y_W = 11;
  localparam int TRIG_W = 12;
  localparam int STREAM_TAIL = 160;
  localparam int TAIL_W = $clog2(STREAM_TAIL + 1);
  localparam int NBI_LATENCY = 4;
  localparam int IDLE_WAIT = STS_DELAY + 8 + NBI_LATENCY;
  localparam int IDLE_W = $clog2(IDLE_WAIT + 1);

  logic clear;

  assign clear = i_ctrl.arm || i_ctrl.abort;

  // input window
  logic window_r;
  logic done_seen_r;
  logic [TAIL_W-1:0] tail_r;
  logic gap;
  logic window_end;
  logic gap_r;

  assign gap = window_r && !i_adc.valid;
  assign window_end = window_r && (gap || (tail_r == TAIL_W'(1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r    <= 1'b0;
      done_seen_r <= 1'b0;
      tail_r      <= '0;
      gap_r       <= 1'b0;
    end else if (i_ctrl.abort) begin
      window_r    <= 1'b0;
      done_seen_r <= 1'b0;
      tail_r      <= '0;
      gap_r       <= 1'b0;
    end else if (i_ctrl.arm) begin
      window_r    <= 1'b1;
      done_seen_r <= 1'b0;
      tail_r      <= '0;
      gap_r       <= 1'b0;
    end else begin
      gap_r <= gap;
      if (window_end) begin
        window_r <= 1'b0;
        tail_r   <= '0;
      end else if (window_r && i_feed_evt.done && !done_seen_r) begin
        done_seen_r <= 1'b1;
        tail_r      <= TAIL_W'(STREAM_TAIL);
      end else if (tail_r != '0) begin
        tail_r <= tail_r - 1'b1;
      end
    end
  end

  // busy until the delayed stream has left
  logic busy_r;
  logic [IDLE_W-1:0] idle_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      idle_wait_r <= '0;
    end else if (i_ctrl.abort) begin
      busy_r      <= 1'b0;
      idle_wait_r <= '0;
    end else if (i_ctrl.arm) begin
      busy_r      <= 1'b1;
      idle_wait_r <= '0;
    end else if (window_end) begin
      idle_wait_r <= IDLE_W'(IDLE_WAIT);
    end else if (idle_wait_r != '0) begin
      idle_wait_r <= idle_wait_r - 1'b1;
      if (idle_wait_r == IDLE_W'(1)) begin
        busy_r <= 1'b0;
      end
    end
  end

  // input register
  logic in_valid_r;
  logic in_sat_r;
  adc_cplx_t in_s0_r;
  adc_cplx_t in_s1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= window_r && i_adc.valid && !clear;
    end
  end

  always_ff @(posedge i_clk) begin
    in_sat_r <= i_adc.sat;
    in_s0_r  <= i_adc.s0;
    in_s1_r  <= i_adc.s1;
  end

  // blanking and dc removal
  logic dc_valid;
  logic dc_blank;
  logic signed [Y_W-1:0] dc_s0_re;
  logic signed [Y_W-1:0] dc_s0_im;
  logic signed [Y_W-1:0] dc_s1_re;
  logic signed [Y_W-1:0] dc_s1_im;

  cuwb_fe_blank_dc #(
      .Y_W(Y_W)
  ) u_blank_dc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_dc_shift  (i_cfg.dc_shift),
      .i_blank_hold(i_cfg.blank_hold),
      .i_valid     (in_valid_r),
      .i_sat       (in_sat_r),
      .i_s0        (in_s0_r),
      .i_s1        (in_s1_r),
      .o_valid     (dc_valid),
      .o_blank     (dc_blank),
      .o_s0_re     (dc_s0_re),
      .o_s0_im     (dc_s0_im),
      .o_s1_re     (dc_s1_re),
      .o_s1_im     (dc_s1_im)
  );

  // nco and table
  logic signed [TRIG_W-1:0] nco_cos0;
  logic signed [TRIG_W-1:0] nco_sin0;
  logic signed [TRIG_W-1:0] nco_cos1;
  logic signed [TRIG_W-1:0] nco_sin1;

  cuwb_fe_nco #(
      .TRIG_W(TRIG_W)
  ) u_nco (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_arm      (i_ctrl.arm),
      .i_abort    (i_ctrl.abort),
      .i_nco_start(i_cfg.nco_start),
      .i_load     (i_nco.valid && busy_r),
      .i_inc      (i_nco.inc),
      .i_step     (i_nco.phase),
      .i_advance  (in_valid_r),
      .o_cos0     (nco_cos0),
      .o_sin0     (nco_sin0),
      .o_cos1     (nco_cos1),
      .o_sin1     (nco_sin1)
  );

  // interferer detection and notch
  logic nbi_valid;
  logic nbi_blank;
  logic signed [Y_W-1:0] nbi_s0_re;
  logic signed [Y_W-1:0] nbi_s0_im;
  logic signed [Y_W-1:0] nbi_s1_re;
  logic signed [Y_W-1:0] nbi_s1_im;
  logic signed [TRIG_W-1:0] cos0;
  logic signed [TRIG_W-1:0] sin0;
  logic signed [TRIG_W-1:0] cos1;
  logic signed [TRIG_W-1:0] sin1;
  nbi_state_t nbi_state;
  logic signed [NCO_W-1:0] nbi_freq;

  cuwb_fe_nbi #(
      .Y_W   (Y_W),
      .TRIG_W(TRIG_W)
  ) u_nbi (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_valid(dc_valid),
      .i_blank(dc_blank),
      .i_enable(i_cfg.nbi_en),
      .i_threshold(i_cfg.nbi_thr),
      .i_weight_shift(i_cfg.nbi_mu),
      .i_s0_re(dc_s0_re),
      .i_s0_im(dc_s0_im),
      .i_s1_re(dc_s1_re),
      .i_s1_im(dc_s1_im),
      .i_cos0(nco_cos0),
      .i_sin0(nco_sin0),
      .i_cos1(nco_cos1),
      .i_sin1(nco_sin1),
      .o_valid(nbi_valid),
      .o_blank(nbi_blank),
      .o_s0_re(nbi_s0_re),
      .o_s0_im(nbi_s0_im),
      .o_s1_re(nbi_s1_re),
      .o_s1_im(nbi_s1_im),
      .o_cos0(cos0),
      .o_sin0(sin0),
      .o_cos1(cos1),
      .o_sin1(sin1),
      .o_state(nbi_state),
      .o_freq(nbi_freq)
  );

  // derotation and clamp
  logic rot_valid;
  logic rot_blank;
  smp_cplx_t rot_s0;
  smp_cplx_t rot_s1;

  cuwb_fe_derot #(
      .Y_W   (Y_W),
      .TRIG_W(TRIG_W)
  ) u_derot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_valid(nbi_valid),
      .i_blank(nbi_blank),
      .i_s0_re(nbi_s0_re),
      .i_s0_im(nbi_s0_im),
      .i_s1_re(nbi_s1_re),
      .i_s1_im(nbi_s1_im),
      .i_cos0 (cos0),
      .i_sin0 (sin0),
      .i_cos1 (cos1),
      .i_sin1 (sin1),
      .o_valid(rot_valid),
      .o_blank(rot_blank),
      .o_s0   (rot_s0),
      .o_s1   (rot_s1)
  );

  // drift aligner
  logic signed [SLIP_W-1:0] slip;

  cuwb_fe_align u_align (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_confirm    (i_acq_evt.confirm && busy_r),
      .i_drift_valid(i_nco.valid && busy_r),
      .i_drift      (i_nco.drift),
      .i_drift_ratio(i_cfg.drift_ratio),
      .i_valid      (rot_valid),
      .i_blank      (rot_blank),
      .i_s0         (rot_s0),
      .i_s1         (rot_s1),
      .o_smp        (o_smp),
      .o_slip       (slip)
  );

  // sts delay and blanked counts
  logic [SEG_MAX-1:0][BLANK_W-1:0] blanked;

  cuwb_fe_delay u_delay (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_arm      (i_ctrl.arm),
      .i_abort    (i_ctrl.abort),
      .i_smp      (o_smp),
      .i_seg_state(i_seg_state),
      .o_smp      (o_smp_sts),
      .o_blanked  (blanked)
  );

  // agc hold and gain
  logic confirmed_r;
  logic agc_hold_r;
  logic [GAIN_W-1:0] gain_r;
  logic gain_changed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      confirmed_r    <= 1'b0;
      agc_hold_r     <= 1'b0;
      gain_r         <= '0;
      gain_changed_r <= 1'b0;
    end else if (i_ctrl.abort) begin
      agc_hold_r <= 1'b0;
    end else if (i_ctrl.arm) begin
      confirmed_r    <= 1'b0;
      agc_hold_r     <= 1'b0;
      gain_r         <= '0;
      gain_changed_r <= 1'b0;
    end else if (window_r) begin
      if (i_acq_evt.confirm && !confirmed_r) begin
        confirmed_r <= 1'b1;
        agc_hold_r  <= 1'b1;
        gain_r      <= i_adc.gain;
      end
      if (agc_hold_r && (i_adc.gain != gain_r)) begin
        gain_changed_r <= 1'b1;
      end
      if (window_end) begin
        agc_hold_r <= 1'b0;
      end
    end
  end

  assign o_agc_hold = agc_hold_r && i_rst_n;

  // events
  assign o_evt.adc_gap = gap_r;
  assign o_evt.gain_changed = gain_changed_r;
  assign o_evt.gain = gain_r;
  assign o_evt.blanked = blanked;
  assign o_evt.slip = slip;
  assign o_evt.nbi_state = nbi_state;
  assign o_evt.nbi_freq = nbi_freq;
  assign o_evt.idle = !busy_r;

`ifndef SYNTHESIS
  // checks
  a_gap_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_r |-> !window_r);
  a_idle_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctrl.abort |=> o_evt.idle && !o_smp.valid && !o_smp_sts.valid && !o_agc_hold);
  a_hold_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_agc_hold |-> busy_r);
  a_chip_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) o_smp.valid && $past(
      o_smp.valid
  ) |-> (o_smp.chip - $past(
      o_smp.chip
  )) inside {CHIP_W'(1), CHIP_W'(2)});
`endif

endmodule
