module cuwb_acq
  import cuwb_pkg::*;
#(
    parameter  int LANES = ACQ_LANES,
    parameter  int SYMBOL_MAX = SYM_SMP_MAX,
    parameter  int STRONG = ACQ_STRONG,
    localparam int ENTRY_W = LAG_W + 1,
    localparam int PORTS = 4,
    localparam int ACQ_POW_W = 2 * (BLK_W - 1) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctrl_t i_ctrl,
    // verilator lint_off UNUSEDSIGNAL
    // only the acquisition fields of the configuration are used
    input cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input smp_t i_smp,
    input sym_t i_sym,
    input sfd_evt_t i_sfd_evt,

    output nco_ctrl_t o_nco,
    output blk_t o_blk,
    output acq_evt_t o_evt
);

  logic kill;
  logic [ENTRY_W-1:0] sym_smp;

  logic wr_buf;
  logic [PORTS-1:0] wr_en;
  logic [PORTS-1:0] wr_load;
  logic [PORTS-1:0][LAG_W-1:0] wr_pos;
  smp_cplx_t [PORTS-1:0] wr_data;

  logic fold_par;
  logic [SIDX_W-1:0] fold_base;
  logic blk_adv;
  logic pass_start;
  logic pass_buf;
  logic pass_confirmed;
  logic confirm;

  logic rd_en;
  logic rd_buf;
  logic [ENTRY_W-1:0] rd_start;
  logic [LANES-1:0][2*FOLD_W-1:0] rd_data;
  logic mir_en;
  logic mir_buf;
  logic [LANES-1:0][2*FOLD_W-1:0] mir_data;
  logic corr_busy;

  logic qual_valid;
  logic qual;

  logic pow_valid;
  logic pow_first;
  logic pow_last;
  logic [LAG_W-1:0] pow_lag;
  blk_cplx_t pow_val;
  logic [ACQ_POW_W-1:0] pow;

  logic res_valid;
  logic res_det;
  logic [LAG_W-1:0] res_lag;
  logic res_conf;
  logic [LAG_W-1:0] res_conf_lag;
  logic [LAG_W-1:0] cand_lag;

  logic close;
  logic searching;
  logic cand;
  logic qual_restart;
  acq_evt_t evt;
  logic signed [NCO_W-1:0] freq;

  logic pass_qual_r;
  logic strong_done;
  logic use_ref;
  logic ref_load;
  logic q_add;
  blk_cplx_t [STRONG-1:0] cap;
  pre_cplx_t [STRONG-1:0] base;
  logic dot_start;
  logic dot_busy;
  logic dot_done;
  logic signed [15:0] dot_angle;

  cuwb_acq_ctl u_ctl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctrl          (i_ctrl),
      .i_code_len      (i_cfg.code_len),
      .i_spread        (i_cfg.spread),
      .i_smp           (i_smp),
      .i_sfd_evt       (i_sfd_evt),
      .o_kill          (kill),
      .o_sym_smp       (sym_smp),
      .o_wr_buf        (wr_buf),
      .o_wr_en         (wr_en),
      .o_wr_load       (wr_load),
      .o_wr_pos        (wr_pos),
      .o_wr_data       (wr_data),
      .o_fold_par      (fold_par),
      .o_fold_base     (fold_base),
      .o_blk_adv       (blk_adv),
      .o_pass_start    (pass_start),
      .o_pass_buf      (pass_buf),
      .o_pass_confirmed(pass_confirmed),
      .o_confirm       (confirm),
      .i_res_valid     (res_valid),
      .i_res_det       (res_det),
      .i_res_lag       (res_lag),
      .i_res_conf      (res_conf),
      .i_res_conf_lag  (res_conf_lag),
      .i_close         (close),
      .o_searching     (searching),
      .o_cand          (cand),
      .o_cand_lag      (cand_lag),
      .o_evt           (evt)
  );

  always_comb begin
    o_evt = evt;
    o_evt.freq = freq;
  end

  cuwb_acq_fold #(
      .BANKS     (LANES),
      .SYMBOL_MAX(SYMBOL_MAX)
  ) u_fold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_sym_smp (sym_smp),
      .i_wr_buf  (wr_buf),
      .i_wr_en   (wr_en),
      .i_wr_load (wr_load),
      .i_wr_pos  (wr_pos),
      .i_wr_data (wr_data),
      .i_rd_en   (rd_en),
      .i_rd_buf  (rd_buf),
      .i_rd_start(rd_start),
      .o_rd_data (rd_data),
      .i_mir_en  (mir_en),
      .i_mir_buf (mir_buf),
      .i_mir_data(mir_data)
  );

  cuwb_acq_corr #(
      .LANES(LANES)
  ) u_corr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (kill),
      .i_code_len  (i_cfg.code_len),
      .i_spread    (i_cfg.spread),
      .i_sym_smp   (sym_smp),
      .i_code      (i_cfg.code),
      .i_start     (pass_start),
      .i_buf       (pass_buf),
      .i_qual_valid(qual_valid),
      .i_qual      (qual),
      .i_match     (i_sfd_evt.match),
      .o_rd_en     (rd_en),
      .o_rd_buf    (rd_buf),
      .o_rd_start  (rd_start),
      .i_rd_data   (rd_data),
      .o_mir_en    (mir_en),
      .o_mir_buf   (mir_buf),
      .o_mir_data  (mir_data),
      .o_blk       (o_blk),
      .o_busy      (corr_busy)
  );

  cuwb_acq_qual u_qual (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (kill),
      .i_sym       (i_sym),
      .i_fold_par  (fold_par),
      .i_fold_base (fold_base),
      .i_blk_start (blk_adv),
      .i_confirm   (confirm || qual_restart),
      .i_pass_start(pass_start),
      .i_pass_par  (pass_buf),
      .i_pass_en   (pass_confirmed),
      .o_qual_valid(qual_valid),
      .o_qual      (qual)
  );

  cuwb_acq_pow u_pow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_kill (kill),
      .i_blk  (o_blk),
      .o_valid(pow_valid),
      .o_first(pow_first),
      .o_last (pow_last),
      .o_lag  (pow_lag),
      .o_val  (pow_val),
      .o_pow  (pow)
  );

  cuwb_acq_peak u_peak (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_kill       (kill),
      .i_sym_smp    (sym_smp),
      .i_det_factor (i_cfg.det_factor),
      .i_conf_factor(i_cfg.conf_factor),
      .i_lag_tol    (i_cfg.lag_tol),
      .i_cand_lag   (cand_lag),
      .i_valid      (pow_valid),
      .i_first      (pow_first),
      .i_last       (pow_last),
      .i_lag        (pow_lag),
      .i_pow        (pow),
      .o_res_valid  (res_valid),
      .o_det        (res_det),
      .o_lag        (res_lag),
      .o_conf       (res_conf),
      .o_conf_lag   (res_conf_lag)
  );

  // frequency estimate and carrier loop
  always_ff @(posedge i_clk) begin
    if (o_blk.valid && o_blk.first) begin
      pass_qual_r <= o_blk.qualified;
    end
  end

  cuwb_acq_strong #(
      .COUNT(STRONG)
  ) u_strong (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_kill    (kill),
      .i_valid   (pow_valid),
      .i_first   (pow_first),
      .i_last    (pow_last),
      .i_lag     (pow_lag),
      .i_val     (pow_val),
      .i_pow     (pow),
      .i_use_ref (use_ref),
      .i_ref_load(ref_load),
      .i_q_add   (q_add),
      .o_done    (strong_done),
      .o_cap     (cap),
      .o_base    (base)
  );

  cuwb_acq_dot #(
      .COUNT(STRONG)
  ) u_dot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_kill (kill),
      .i_start(dot_start),
      .i_a    (cap),
      .i_b    (base),
      .o_busy (dot_busy),
      .o_done (dot_done),
      .o_angle(dot_angle)
  );

  cuwb_acq_nco u_nco (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctrl        (i_ctrl),
      .i_code_len    (i_cfg.code_len),
      .i_spread      (i_cfg.spread),
      .i_nco_start   (i_cfg.nco_start),
      .i_bin_step    (i_cfg.bin_step),
      .i_bin_count   (i_cfg.bin_count),
      .i_smp         (i_smp),
      .i_sym         (i_sym),
      .i_sfd_evt     (i_sfd_evt),
      .i_searching   (searching),
      .i_cand        (cand),
      .i_confirm     (confirm),
      .o_close       (close),
      .o_qual_restart(qual_restart),
      .i_pass_done   (strong_done),
      .i_pass_qual   (pass_qual_r),
      .o_use_ref     (use_ref),
      .o_ref_load    (ref_load),
      .o_q_add       (q_add),
      .o_dot_start   (dot_start),
      .i_dot_busy    (dot_busy),
      .i_dot_done    (dot_done),
      .i_dot_angle   (dot_angle),
      .o_nco         (o_nco),
      .o_freq        (freq)
  );

  // the rotator shifts in two steps and the fold rows hold whole lane runs
  if (LANES < 4 || LANES != 2 ** $clog2(LANES) || SYMBOL_MAX % LANES != 0 || SYMBOL_MAX > SYM_SMP_MAX) begin : g_size_check
    $error("cuwb_acq needs a power-of-two LANES of at least 4 and SYMBOL_MAX a multiple of it up to %0d", SYM_SMP_MAX);
  end

  if (STRONG < 2 || STRONG > ACQ_STRONG) begin : g_strong_check
    $error("cuwb_acq needs STRONG from 2 to %0d", ACQ_STRONG);
  end

`ifndef SYNTHESIS
  property p_pass_when_corr_idle;
    @(posedge i_clk) disable iff (!i_rst_n) pass_start |-> !corr_busy;
  endproperty
  a_pass_when_corr_idle :
  assert property (p_pass_when_corr_idle);
`endif

endmodule
