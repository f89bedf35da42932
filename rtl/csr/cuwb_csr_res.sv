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
  logic                                     match_r;
  logic                                     comb_done_r;
  logic                                     fp_done_r;
  // verilator lint_off UNUSEDSIGNAL
  // only the result fields are read, and synthesis drops the other flops
  fe_evt_t                                  fe_evt_r;
  acq_evt_t                                 acq_evt_r;
  comb_res_t                                comb_res_r;
  fp_res_t                                  fp_res_r;
  // verilator lint_on UNUSEDSIGNAL
  logic        [     TS_W-1:0]              t0_r;
  logic        [    TS_HALF:0]              ts_lo_sum;
  logic        [  TS_HALF-1:0]              ts_hi_sum;
  logic        [  TS_HALF-1:0]              ts_hi_sum_carry;
  logic        [  TS_HALF-1:0]              ts_lo_r;
  logic        [  TS_HALF-1:0]              ts_hi_r;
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

  // result inputs
  // Every result input and capture strobe is registered first, because a port
  // that lands straight in the result flops needs more hold buffers than the
  // layout can place. The captures follow a cycle later, together with the
  // commit, so the results appear with o_valid as before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r     <= 1'b0;
      comb_done_r <= 1'b0;
      fp_done_r   <= 1'b0;
    end else begin
      match_r     <= i_match;
      comb_done_r <= i_comb_done;
      fp_done_r   <= i_fp_done;
    end
  end

  always_ff @(posedge i_clk) begin
    fe_evt_r   <= i_fe_evt;
    acq_evt_r  <= i_acq_evt;
    comb_res_r <= i_comb_res;
    fp_res_r   <= i_fp_res;
  end

  // start time of chip 0
  always_ff @(posedge i_clk) begin
    if (arm_d_r) begin
      t0_r <= i_systime;
    end
  end

  // first-path time, the high half by carry select
  assign ts_lo_sum = (TS_HALF + 1)'(t0_r[TS_HALF-1:0]) + (TS_HALF + 1)'(fp_res_r.ts_rel[TS_HALF-1:0]);
  assign ts_hi_sum = t0_r[TS_W-1:TS_HALF] + fp_res_r.ts_rel[TS_W-1:TS_HALF];
  assign ts_hi_sum_carry = t0_r[TS_W-1:TS_HALF] + fp_res_r.ts_rel[TS_W-1:TS_HALF] + 1'b1;

  // captures
  always_ff @(posedge i_clk) begin
    if (match_r) begin
      freq_r <= acq_evt_r.freq;
    end

    if (comb_done_r) begin
      noncoh_r    <= comb_res_r.noncoh;
      reliable_r  <= comb_res_r.reliable;
      seg_phase_r <= comb_res_r.phase;
    end

    if (fp_done_r) begin
      ts_lo_r <= ts_lo_sum[TS_HALF-1:0];
      ts_hi_r <= ts_lo_sum[TS_HALF] ? ts_hi_sum_carry : ts_hi_sum;
      no_fp_r <= fp_res_r.no_fp;
      inconsistent_r <= fp_res_r.inconsistent;
      pre_none_r <= fp_res_r.pre_none;
      fp_tap_r <= fp_res_r.fp_tap;
      fp_frac_r <= fp_res_r.fp_frac;
      pre_fp_r <= fp_res_r.pre_fp;
      fp_pow_r <= fp_res_r.fp_pow;
      peak_pow_r <= fp_res_r.peak_pow;
      noise_r <= fp_res_r.noise;
      quality_r <= fp_res_r.quality;
      gain_changed_r <= fe_evt_r.gain_changed;
      gain_r <= fe_evt_r.gain;
      slip_r <= fe_evt_r.slip;
      blanked_r <= fe_evt_r.blanked;
      nbi_state_r <= fe_evt_r.nbi_state;
      nbi_freq_r <= fe_evt_r.nbi_freq;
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> fp_done_r);
`endif

endmodule
