module cuwb_seg_comb_dp
  import cuwb_pkg::*;
  import cuwb_seg_comb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic        [      7:0] i_rel_frac,
    input  token_t                  i_token       [TOKEN_STAGES],
    input  logic                    i_copy,
    input  logic signed [ROT_W-1:0] i_rot_re,
    input  logic signed [ROT_W-1:0] i_rot_im,
    input  logic                    i_list_clear,
    input  acc_cplx_t               i_bank_rd_data,
    input  word_t                   i_ram_rd_data,
    output coh_cplx_t               o_coh_new,
    output logic        [ NC_W-1:0] o_nc_new,
    output logic        [POW_W-1:0] o_pow,
    output logic        [ NC_W-1:0] o_nc_power,
    output logic                    o_list_valid  [STRONG],
    output logic        [TAP_W-1:0] o_list_tap    [STRONG],
    output logic                    o_angle_valid,
    output logic      [PHASE_W-1:0] o_angle_phase,
    output logic signed [ROT_W-1:0] o_angle_rot_re,
    output logic signed [ROT_W-1:0] o_angle_rot_im,
    output logic                    o_rel_valid,
    output logic                    o_rel_reliable
);

  localparam int DIGIT_W = 12;
  localparam int ACC_DIGITS = (ACC_W + DIGIT_W - 1) / DIGIT_W;
  localparam int OPERAND_W = COH_W + 1;
  localparam int OPERAND_DIGITS = (OPERAND_W + DIGIT_W - 1) / DIGIT_W;
  localparam int COH_DIGITS = (COH_W + DIGIT_W - 1) / DIGIT_W;
  localparam int TERM_W = ACC_W + OPERAND_W + 1;
  localparam int IP_W = TERM_W + STRONG_W;
  localparam int NC_SUM_W = NC_W + 1;
  localparam int SEG_ENERGY_W = SEG_PWR_W + STRONG_W;
  localparam int SUM_ENERGY_W = POW_W + STRONG_W;

  // addends: two products, the negation fix-up, rounding and the old sum
  localparam int PRODUCT_TERMS = ACC_DIGITS * OPERAND_DIGITS;
  localparam int TERM_COUNT = 2 * PRODUCT_TERMS + 3;
  localparam int SQUARE_TERMS = ACC_DIGITS * ACC_DIGITS;
  localparam int NC_COUNT = 2 * SQUARE_TERMS + 1;
  localparam int COH_SQUARE_TERMS = COH_DIGITS * COH_DIGITS;
  localparam int POW_COUNT = 2 * COH_SQUARE_TERMS;

  localparam int ACC_STAGES = 3;

  localparam logic [TERM_W-1:0] ROUND_HALF = TERM_W'(1 << (ROT_SHIFT - 1));

  logic list_valid[STRONG];
  logic [TAP_W-1:0] list_tap[STRONG];
  coh_cplx_t list_val[STRONG];
  logic [POW_W-1:0] list_pow[STRONG];

  logic signed [OPERAND_W-1:0] re_a_r;
  logic signed [OPERAND_W-1:0] re_b_r;
  logic signed [OPERAND_W-1:0] im_a_r;
  logic signed [OPERAND_W-1:0] im_b_r;

  logic pass_data;
  logic old_data;
  logic [TERM_W-1:0] pp_re_a[PRODUCT_TERMS];
  logic [TERM_W-1:0] pp_re_b[PRODUCT_TERMS];
  logic [TERM_W-1:0] pp_im_a[PRODUCT_TERMS];
  logic [TERM_W-1:0] pp_im_b[PRODUCT_TERMS];
  logic [NC_SUM_W-1:0] pp_nc_re[SQUARE_TERMS];
  logic [NC_SUM_W-1:0] pp_nc_im[SQUARE_TERMS];
  logic [TERM_W-1:0] term_re_r[TERM_COUNT];
  logic [TERM_W-1:0] term_im_r[TERM_COUNT];
  logic [NC_SUM_W-1:0] nc_term_r[NC_COUNT];

  logic [TERM_W-1:0] term_re_sum;
  logic [TERM_W-1:0] term_re_carry;
  logic [TERM_W-1:0] term_im_sum;
  logic [TERM_W-1:0] term_im_carry;
  logic [NC_SUM_W-1:0] nc_sum;
  logic [NC_SUM_W-1:0] nc_carry;
  logic [TERM_W-1:0] total_re;
  logic [TERM_W-1:0] total_im;
  logic [NC_SUM_W-1:0] total_nc;
  coh_cplx_t coh_new;
  logic [NC_W-1:0] nc_new;

  logic [POW_W-1:0] pp_pow_re[COH_SQUARE_TERMS];
  logic [POW_W-1:0] pp_pow_im[COH_SQUARE_TERMS];
  logic [POW_W-1:0] pow_term_r[POW_COUNT];
  logic [POW_W-1:0] pow_sum;
  logic [POW_W-1:0] pow_carry;
  logic [POW_W-1:0] pow;
  coh_cplx_t coh_delay_r[POWER_DELAY];
  logic [NC_W-1:0] nc_delay_r[POWER_DELAY];

  logic [POW_W-1:0] sum_energy_term_r;
  logic ip_valid;
  logic [IP_W-1:0] ip_re;
  logic [IP_W-1:0] ip_im;
  // verilator lint_off UNUSEDSIGNAL
  // both energy sums finish with or before the inner product
  logic ip_im_valid;
  logic seg_energy_valid;
  logic sum_energy_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic [SEG_ENERGY_W-1:0] seg_energy;
  logic [SUM_ENERGY_W-1:0] sum_energy;
  logic rel_valid;
  logic rel_reliable;

  logic angle_valid;
  logic [PHASE_W-1:0] angle_phase;
  logic signed [ROT_W-1:0] angle_rot_re;
  logic signed [ROT_W-1:0] angle_rot_im;

  // second operands
  always_ff @(posedge i_clk) begin
    if (i_token[AT_DATA-1].list) begin
      re_a_r <= OPERAND_W'(list_val[i_token[AT_DATA-1].index].re);
      re_b_r <= OPERAND_W'(list_val[i_token[AT_DATA-1].index].im);
      im_a_r <= ~OPERAND_W'(list_val[i_token[AT_DATA-1].index].im);
      im_b_r <= OPERAND_W'(list_val[i_token[AT_DATA-1].index].re);
    end else begin
      re_a_r <= OPERAND_W'(i_rot_re);
      re_b_r <= ~OPERAND_W'(i_rot_im);
      im_a_r <= OPERAND_W'(i_rot_im);
      im_b_r <= OPERAND_W'(i_rot_re);
    end
  end

  // partial products
  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(OPERAND_W),
      .P_W(TERM_W)
  ) u_pp_re_a (
      .i_a (i_bank_rd_data.re),
      .i_b (re_a_r),
      .o_pp(pp_re_a)
  );

  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(OPERAND_W),
      .P_W(TERM_W)
  ) u_pp_re_b (
      .i_a (i_bank_rd_data.im),
      .i_b (re_b_r),
      .o_pp(pp_re_b)
  );

  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(OPERAND_W),
      .P_W(TERM_W)
  ) u_pp_im_a (
      .i_a (i_bank_rd_data.re),
      .i_b (im_a_r),
      .o_pp(pp_im_a)
  );

  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(OPERAND_W),
      .P_W(TERM_W)
  ) u_pp_im_b (
      .i_a (i_bank_rd_data.im),
      .i_b (im_b_r),
      .o_pp(pp_im_b)
  );

  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(ACC_W),
      .P_W(NC_SUM_W)
  ) u_pp_nc_re (
      .i_a (i_bank_rd_data.re),
      .i_b (i_bank_rd_data.re),
      .o_pp(pp_nc_re)
  );

  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(ACC_W),
      .P_W(NC_SUM_W)
  ) u_pp_nc_im (
      .i_a (i_bank_rd_data.im),
      .i_b (i_bank_rd_data.im),
      .o_pp(pp_nc_im)
  );

  // An inverted operand stands for its negation, so the other factor is added
  // once more: c * ~b + c = -c * b. The old sums enter shifted to the scale of
  // the unrounded product, so one carry-propagate add gives the new value.
  assign pass_data = !i_token[AT_DATA].list;
  assign old_data  = pass_data && !i_copy;

  always_ff @(posedge i_clk) begin
    for (int term = 0; term < PRODUCT_TERMS; term++) begin
      term_re_r[term]               <= pp_re_a[term];
      term_re_r[PRODUCT_TERMS+term] <= pp_re_b[term];
      term_im_r[term]               <= pp_im_a[term];
      term_im_r[PRODUCT_TERMS+term] <= pp_im_b[term];
    end
    term_re_r[2*PRODUCT_TERMS]   <= pass_data ? TERM_W'(i_bank_rd_data.im) : '0;
    term_im_r[2*PRODUCT_TERMS]   <= pass_data ? '0 : TERM_W'(i_bank_rd_data.re);
    term_re_r[2*PRODUCT_TERMS+1] <= pass_data ? ROUND_HALF : '0;
    term_im_r[2*PRODUCT_TERMS+1] <= pass_data ? ROUND_HALF : '0;
    term_re_r[2*PRODUCT_TERMS+2] <= old_data ? TERM_W'(i_ram_rd_data.coh.re) << ROT_SHIFT : '0;
    term_im_r[2*PRODUCT_TERMS+2] <= old_data ? TERM_W'(i_ram_rd_data.coh.im) << ROT_SHIFT : '0;

    for (int term = 0; term < SQUARE_TERMS; term++) begin
      nc_term_r[term]              <= pp_nc_re[term];
      nc_term_r[SQUARE_TERMS+term] <= pp_nc_im[term];
    end
    nc_term_r[2*SQUARE_TERMS] <= old_data ? NC_SUM_W'(i_ram_rd_data.nc) : '0;
  end

  // derotated sums and segment power
  cuwb_seg_comb_csa #(
      .COUNT (TERM_COUNT),
      .W     (TERM_W),
      .STAGES(CSA_STAGES)
  ) u_csa_re (
      .i_clk  (i_clk),
      .i_term (term_re_r),
      .o_sum  (term_re_sum),
      .o_carry(term_re_carry)
  );

  cuwb_seg_comb_csa #(
      .COUNT (TERM_COUNT),
      .W     (TERM_W),
      .STAGES(CSA_STAGES)
  ) u_csa_im (
      .i_clk  (i_clk),
      .i_term (term_im_r),
      .o_sum  (term_im_sum),
      .o_carry(term_im_carry)
  );

  cuwb_seg_comb_csa #(
      .COUNT (NC_COUNT),
      .W     (NC_SUM_W),
      .STAGES(CSA_STAGES)
  ) u_csa_nc (
      .i_clk  (i_clk),
      .i_term (nc_term_r),
      .o_sum  (nc_sum),
      .o_carry(nc_carry)
  );

  cuwb_seg_comb_add #(
      .W     (TERM_W),
      .STAGES(ADD_STAGES)
  ) u_add_re (
      .i_clk(i_clk),
      .i_a  (term_re_sum),
      .i_b  (term_re_carry),
      .o_sum(total_re)
  );

  cuwb_seg_comb_add #(
      .W     (TERM_W),
      .STAGES(ADD_STAGES)
  ) u_add_im (
      .i_clk(i_clk),
      .i_a  (term_im_sum),
      .i_b  (term_im_carry),
      .o_sum(total_im)
  );

  cuwb_seg_comb_add #(
      .W     (NC_SUM_W),
      .STAGES(ADD_STAGES)
  ) u_add_nc (
      .i_clk(i_clk),
      .i_a  (nc_sum),
      .i_b  (nc_carry),
      .o_sum(total_nc)
  );

  assign coh_new.re = total_re[ROT_SHIFT+:COH_W];
  assign coh_new.im = total_im[ROT_SHIFT+:COH_W];
  assign nc_new     = total_nc[NC_W-1:0];

  // power of the new sum
  cuwb_seg_comb_pp #(
      .A_W(COH_W),
      .B_W(COH_W),
      .P_W(POW_W)
  ) u_pp_pow_re (
      .i_a (coh_new.re),
      .i_b (coh_new.re),
      .o_pp(pp_pow_re)
  );

  cuwb_seg_comb_pp #(
      .A_W(COH_W),
      .B_W(COH_W),
      .P_W(POW_W)
  ) u_pp_pow_im (
      .i_a (coh_new.im),
      .i_b (coh_new.im),
      .o_pp(pp_pow_im)
  );

  always_ff @(posedge i_clk) begin
    for (int term = 0; term < COH_SQUARE_TERMS; term++) begin
      pow_term_r[term]                  <= pp_pow_re[term];
      pow_term_r[COH_SQUARE_TERMS+term] <= pp_pow_im[term];
    end
  end

  cuwb_seg_comb_csa #(
      .COUNT (POW_COUNT),
      .W     (POW_W),
      .STAGES(CSA_STAGES)
  ) u_csa_pow (
      .i_clk  (i_clk),
      .i_term (pow_term_r),
      .o_sum  (pow_sum),
      .o_carry(pow_carry)
  );

  cuwb_seg_comb_add #(
      .W     (POW_W),
      .STAGES(ADD_STAGES)
  ) u_add_pow (
      .i_clk(i_clk),
      .i_a  (pow_sum),
      .i_b  (pow_carry),
      .o_sum(pow)
  );

  always_ff @(posedge i_clk) begin
    coh_delay_r[0] <= coh_new;
    nc_delay_r[0]  <= nc_new;
    for (int stage = 1; stage < POWER_DELAY; stage++) begin
      coh_delay_r[stage] <= coh_delay_r[stage-1];
      nc_delay_r[stage]  <= nc_delay_r[stage-1];
    end
  end

  // strongest taps for the next segment
  cuwb_seg_comb_strong u_strong (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear || i_list_clear),
      .i_valid(i_token[AT_POWER].valid && !i_token[AT_POWER].list),
      .i_pow  (pow),
      .i_tap  (i_token[AT_POWER].tap),
      .i_val  (coh_delay_r[POWER_DELAY-1]),
      .o_valid(list_valid),
      .o_tap  (list_tap),
      .o_val  (list_val),
      .o_pow  (list_pow)
  );

  // inner product and energies over the list
  cuwb_seg_comb_acc #(
      .W     (IP_W),
      .STAGES(ACC_STAGES)
  ) u_acc_ip_re (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(i_token[AT_SUM].valid && i_token[AT_SUM].list),
      .i_first(i_token[AT_SUM].index == '0),
      .i_last (i_token[AT_SUM].last),
      .i_term (IP_W'($signed(total_re))),
      .o_valid(ip_valid),
      .o_sum  (ip_re)
  );

  cuwb_seg_comb_acc #(
      .W     (IP_W),
      .STAGES(ACC_STAGES)
  ) u_acc_ip_im (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(i_token[AT_SUM].valid && i_token[AT_SUM].list),
      .i_first(i_token[AT_SUM].index == '0),
      .i_last (i_token[AT_SUM].last),
      .i_term (IP_W'($signed(total_im))),
      .o_valid(ip_im_valid),
      .o_sum  (ip_im)
  );

  cuwb_seg_comb_acc #(
      .W     (SEG_ENERGY_W),
      .STAGES(ACC_STAGES)
  ) u_acc_seg_energy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(i_token[AT_SUM].valid && i_token[AT_SUM].list),
      .i_first(i_token[AT_SUM].index == '0),
      .i_last (i_token[AT_SUM].last),
      .i_term (SEG_ENERGY_W'(total_nc)),
      .o_valid(seg_energy_valid),
      .o_sum  (seg_energy)
  );

  always_ff @(posedge i_clk) begin
    sum_energy_term_r <= list_pow[i_token[0].index];
  end

  cuwb_seg_comb_acc #(
      .W     (SUM_ENERGY_W),
      .STAGES(ACC_STAGES)
  ) u_acc_sum_energy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(i_token[1].valid && i_token[1].list),
      .i_first(i_token[1].index == '0),
      .i_last (i_token[1].last),
      .i_term (SUM_ENERGY_W'(sum_energy_term_r)),
      .o_valid(sum_energy_valid),
      .o_sum  (sum_energy)
  );

  // phase and reliability run side by side
  cuwb_seg_comb_cordic #(
      .IN_W (IP_W),
      .ROT_W(ROT_W)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_valid (ip_valid),
      .i_re    (ip_re),
      .i_im    (ip_im),
      .o_valid (angle_valid),
      .o_phase (angle_phase),
      .o_rot_re(angle_rot_re),
      .o_rot_im(angle_rot_im)
  );

  cuwb_seg_comb_rel #(
      .IP_W (IP_W),
      .SEG_W(SEG_ENERGY_W),
      .SUM_W(SUM_ENERGY_W)
  ) u_rel (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_valid     (ip_valid),
      .i_ip_re     (ip_re),
      .i_ip_im     (ip_im),
      .i_seg_energy(seg_energy),
      .i_sum_energy(sum_energy),
      .i_rel_frac  (i_rel_frac),
      .o_valid     (rel_valid),
      .o_reliable  (rel_reliable)
  );

  assign o_coh_new      = coh_new;
  assign o_nc_new       = nc_new;
  assign o_pow          = pow;
  assign o_nc_power     = nc_delay_r[POWER_DELAY-1];
  assign o_list_valid   = list_valid;
  assign o_list_tap     = list_tap;
  assign o_angle_valid  = angle_valid;
  assign o_angle_phase  = angle_phase;
  assign o_angle_rot_re = angle_rot_re;
  assign o_angle_rot_im = angle_rot_im;
  assign o_rel_valid    = rel_valid;
  assign o_rel_reliable = rel_reliable;

`ifndef SYNTHESIS
  logic rel_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rel_pending_r <= 1'b0;
    end else if (ip_valid) begin
      rel_pending_r <= 1'b1;
    end else if (rel_valid) begin
      rel_pending_r <= 1'b0;
    end
  end

  property p_reliability_first;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) angle_valid |-> !rel_pending_r && !rel_valid;
  endproperty
  a_reliability_first :
  assert property (p_reliability_first);

  property p_energies_ready;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) ip_valid |-> ip_im_valid && seg_energy_valid;
  endproperty
  a_energies_ready :
  assert property (p_energies_ready);

  logic coh_re_fits;
  logic coh_im_fits;
  assign coh_re_fits = fits_signed($signed(total_re), ROT_SHIFT + COH_W);
  assign coh_im_fits = fits_signed($signed(total_im), ROT_SHIFT + COH_W);

  property p_coh_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_token[AT_SUM].valid && !i_token[AT_SUM].list |-> coh_re_fits && coh_im_fits;
  endproperty
  a_coh_no_overflow :
  assert property (p_coh_no_overflow);

  property p_nc_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_token[AT_SUM].valid && !i_token[AT_SUM].list |-> !total_nc[NC_W];
  endproperty
  a_nc_no_overflow :
  assert property (p_nc_no_overflow);

`endif

endmodule
