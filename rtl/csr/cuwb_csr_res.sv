module cuwb_csr_res
  import cuwb_pkg::*;
  import cuwb_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_arm,
    input logic [TS_W-1:0] i_systime,

    // capture strobes
    input logic i_start,
    input logic i_match,
    input logic i_comb_done,
    input logic i_fp_done,
    input logic i_commit,

    // verilator lint_off UNUSEDSIGNAL
    // only the result fields are used here
    input fe_evt_t   i_fe_evt,
    input acq_evt_t  i_acq_evt,
    input comb_res_t i_comb_res,
    input fp_res_t   i_fp_res,
    // verilator lint_on UNUSEDSIGNAL

    output logic                  o_valid,
    output word_t [RES_WORDS-1:0] o_res
);

  localparam int TS_HALF = TS_W / 2;

  localparam int RES_FLAGS = 0;
  localparam int RES_TS_LO = 1;
  localparam int RES_TS_HI = 2;
  localparam int RES_FP = 3;
  localparam int RES_POW = 4;
  localparam int RES_NOISE = 5;
  localparam int RES_FREQ = 6;
  localparam int RES_GAIN = 7;
  localparam int RES_PHASE0 = 8;
  localparam int RES_BLANK0 = 12;
  localparam int RES_NBI = 16;

  logic                                     arm_d_r;
  logic                                     valid_r;
  logic        [     TS_W-1:0]              t0_r;
  logic        [  TS_HALF-1:0]              ts_lo_r;
  logic        [  TS_HALF-1:0]              ts_hi_r;
  logic                                     ts_carry_r;
  logic signed [    NCO_W-1:0]              freq_r;
  logic                                     noncoh_r;
  logic        [  SEG_MAX-1:0]              reliable_r;
  logic        [  SEG_MAX-1:0][PHASE_W-1:0] seg_phase_r;
  logic                                     no_fp_r;
  logic                                     inconsistent_r;
  logic                                     pre_none_r;
  logic        [    TAP_W-1:0]              fp_tap_r;
  logic        [ SUBTAP_W-1:0]              fp_frac_r;
  logic        [    LAG_W-1:0]              pre_fp_r;
  logic        [         15:0]              fp_pow_r;
  logic        [         15:0]              peak_pow_r;
  logic        [         15:0]              noise_r;
  logic        [         15:0]              quality_r;
  logic                                     gain_changed_r;
  logic        [   GAIN_W-1:0]              gain_r;
  logic signed [   SLIP_W-1:0]              slip_r;
  logic        [  SEG_MAX-1:0][BLANK_W-1:0] blanked_r;
  nbi_state_t                               nbi_state_r;
  logic signed [    NCO_W-1:0]              nbi_freq_r;
  word_t       [RES_WORDS-1:0]              words;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_d_r <= 1'b0;
      valid_r <= 1'b0;
    end else begin
      arm_d_r <= i_arm;
      if (i_start) begin
        valid_r <= 1'b0;
      end else if (i_commit) begin
        valid_r <= 1'b1;
      end
    end
  end

  // start time of chip 0
  always_ff @(posedge i_clk) begin
    if (arm_d_r) begin
      t0_r <= i_systime;
    end
  end

  // captures
  always_ff @(posedge i_clk) begin
    if (i_match) begin
      freq_r <= i_acq_evt.freq;
    end

    if (i_comb_done) begin
      noncoh_r    <= i_comb_res.noncoh;
      reliable_r  <= i_comb_res.reliable;
      seg_phase_r <= i_comb_res.phase;
    end

    if (i_fp_done) begin
      {ts_carry_r, ts_lo_r} <= (TS_HALF + 1)'(t0_r[TS_HALF-1:0]) + (TS_HALF + 1)'(i_fp_res.ts_rel[TS_HALF-1:0]);
      ts_hi_r <= i_fp_res.ts_rel[TS_W-1:TS_HALF];
      no_fp_r <= i_fp_res.no_fp;
      inconsistent_r <= i_fp_res.inconsistent;
      pre_none_r <= i_fp_res.pre_none;
      fp_tap_r <= i_fp_res.fp_tap;
      fp_frac_r <= i_fp_res.fp_frac;
      pre_fp_r <= i_fp_res.pre_fp;
      fp_pow_r <= i_fp_res.fp_pow;
      peak_pow_r <= i_fp_res.peak_pow;
      noise_r <= i_fp_res.noise;
      quality_r <= i_fp_res.quality;
      gain_changed_r <= i_fe_evt.gain_changed;
      gain_r <= i_fe_evt.gain;
      slip_r <= i_fe_evt.slip;
      blanked_r <= i_fe_evt.blanked;
      nbi_state_r <= i_fe_evt.nbi_state;
      nbi_freq_r <= i_fe_evt.nbi_freq;
    end else if (i_commit) begin
      ts_hi_r <= ts_hi_r + t0_r[TS_W-1:TS_HALF] + TS_HALF'(ts_carry_r);
    end
  end

  // register images
  always_comb begin
    words                    = '0;

    words[RES_FLAGS][0]      = 1'b1;
    words[RES_FLAGS][1]      = no_fp_r;
    words[RES_FLAGS][2]      = inconsistent_r;
    words[RES_FLAGS][3]      = noncoh_r;
    words[RES_FLAGS][4]      = gain_changed_r;
    words[RES_FLAGS][5]      = pre_none_r;
    words[RES_FLAGS][11:8]   = reliable_r;

    words[RES_TS_LO]         = {ts_hi_r[31-TS_HALF:0], ts_lo_r};
    words[RES_TS_HI][7:0]    = ts_hi_r[TS_HALF-1:32-TS_HALF];

    words[RES_FP][TAP_W-1:0] = fp_tap_r;
    words[RES_FP][13:8]      = fp_frac_r;
    words[RES_FP][25:16]     = pre_fp_r;
    words[RES_POW]           = {peak_pow_r, fp_pow_r};
    words[RES_NOISE]         = {quality_r, noise_r};
    words[RES_FREQ][23:0]    = freq_r;
    words[RES_GAIN][5:0]     = gain_r;
    words[RES_GAIN][15:8]    = slip_r;
    words[RES_NBI][23:0]     = nbi_freq_r;
    words[RES_NBI][25:24]    = nbi_state_r;

    for (int s = 0; s < SEG_MAX; s++) begin
      words[RES_PHASE0+s][PHASE_W-1:0] = seg_phase_r[s];
      words[RES_BLANK0+s][BLANK_W-1:0] = blanked_r[s];
    end
  end

  // results read as zero until the commit
  always_comb begin
    for (int w = 0; w < RES_WORDS; w++) begin
      o_res[w] = valid_r ? words[w] : '0;
    end
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> $past(i_fp_done));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && i_commit));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(valid_r) |-> $past(i_commit));
`endif

endmodule
