module cuwb_seg_comb
  import cuwb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only arm, abort and rel_frac are used here
    input  ctrl_t                      i_ctrl,
    input  cfg_t                       i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  bank_t                      i_bank,
    output bank_rd_t                   o_bank_rd,
    input  acc_cplx_t                  i_bank_rd_data,
    output bank_rel_t                  o_bank_rel,
    input  cir_rd_t                    i_cir_rd,
    output logic      [APB_DATA_W-1:0] o_cir_rd_data,
    output cir_t                       o_cir,
    output comb_res_t                  o_res
);

  localparam int STRONG = ACQ_STRONG;
  localparam int STRONG_W = $clog2(ACQ_STRONG);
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
  localparam int ROT_W = 18;
  localparam int ROT_SHIFT = 15;
  localparam int COUNT_W = TAP_W + 1;

  // addends: two products, the negation fix-up, rounding and the old sum
  localparam int PRODUCT_TERMS = ACC_DIGITS * OPERAND_DIGITS;
  localparam int TERM_COUNT = 2 * PRODUCT_TERMS + 3;
  localparam int SQUARE_TERMS = ACC_DIGITS * ACC_DIGITS;
  localparam int NC_COUNT = 2 * SQUARE_TERMS + 1;
  localparam int COH_SQUARE_TERMS = COH_DIGITS * COH_DIGITS;
  localparam int POW_COUNT = 2 * COH_SQUARE_TERMS;

  localparam int CSA_STAGES = 2;
  localparam int ADD_STAGES = 3;
  localparam int ACC_STAGES = 3;

  localparam int AT_OLD = BANK_RD_LAT - 1;
  localparam int AT_DATA = BANK_RD_LAT;
  localparam int AT_TERMS = AT_DATA + 1;
  localparam int AT_SUM = AT_TERMS + CSA_STAGES + ADD_STAGES;
  localparam int AT_POWER = AT_SUM + 1 + CSA_STAGES + ADD_STAGES;
  localparam int TOKEN_STAGES = AT_POWER + 1;
  localparam int POWER_DELAY = AT_POWER - AT_SUM;

  localparam logic signed [ROT_W-1:0] ROT_UNIT = ROT_W'(1 << ROT_SHIFT);
  localparam logic [TERM_W-1:0] ROUND_HALF = TERM_W'(1 << (ROT_SHIFT - 1));

  typedef enum logic [2:0] {
    S_IDLE,
    S_WAIT,
    S_LIST,
    S_ANGLE,
    S_PASS,
    S_DRAIN
  } state_t;

  typedef struct packed {
    logic valid;
    logic list;
    logic last;
    logic [STRONG_W-1:0] index;
    logic [TAP_W-1:0] tap;
  } token_t;

  typedef struct packed {
    coh_cplx_t coh;
    logic [NC_W-1:0] nc;
  } word_t;

  logic clear;

  state_t state_r;
  state_t state_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic bank_r;
  logic [SEG_W-1:0] seg_r;
  logic last_seg_r;
  logic copy_r;
  logic signed [ROT_W-1:0] rot_re_r;
  logic signed [ROT_W-1:0] rot_im_r;
  logic [SEG_MAX-1:0][PHASE_W-1:0] phase_r;
  logic [SEG_MAX-1:0] reliable_r;
  logic noncoh_r;

  token_t issue;
  token_t token_r[TOKEN_STAGES];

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

  logic ram_wr_en;
  logic [TAP_W-1:0] ram_wr_addr;
  word_t ram_wr_data;
  logic ram_rd_en;
  logic [TAP_W-1:0] ram_rd_addr;
  word_t ram_rd_data;

  logic readout;
  logic readout_r;
  logic [1:0] readout_field_r;
  logic [APB_DATA_W-1:0] readout_data_r;

  bank_rel_t release_r;
  logic done_r;

  if (AT_OLD < 0) begin : g_latency_check
    $error("cuwb_seg_comb needs BANK_RD_LAT of at least 1");
  end

  assign clear = i_ctrl.arm || i_ctrl.abort;

  // sequencer
  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    issue     = '0;

    unique case (state_r)
      S_IDLE: begin
      end

      S_WAIT: begin
        count_nxt = '0;
        if (i_bank.ready) begin
          state_nxt = (i_bank.seg == '0) ? S_PASS : S_LIST;
        end
      end

      S_LIST: begin
        issue.valid = 1'b1;
        issue.list  = 1'b1;
        issue.index = count_r[STRONG_W-1:0];
        issue.tap   = list_tap[count_r[STRONG_W-1:0]];
        issue.last  = count_r == COUNT_W'(STRONG - 1);
        count_nxt   = count_r + 1'b1;
        if (issue.last) begin
          state_nxt = S_ANGLE;
        end
      end

      S_ANGLE: begin
        count_nxt = '0;
        if (angle_valid) begin
          state_nxt = S_PASS;
        end
      end

      S_PASS: begin
        issue.valid = 1'b1;
        issue.tap   = count_r[TAP_W-1:0];
        issue.last  = count_r == COUNT_W'(NTAP - 1);
        count_nxt   = count_r + 1'b1;
        if (issue.last) begin
          state_nxt = S_DRAIN;
        end
      end

      S_DRAIN: begin
        if (token_r[AT_POWER].valid && !token_r[AT_POWER].list && token_r[AT_POWER].last) begin
          state_nxt = last_seg_r ? S_IDLE : S_WAIT;
        end
      end

      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.abort) begin
      state_r <= S_IDLE;
      count_r <= '0;
    end else if (i_ctrl.arm) begin
      state_r <= S_WAIT;
      count_r <= '0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      phase_r <= '0;
    end else if ((state_r == S_ANGLE) && angle_valid) begin
      phase_r[seg_r] <= angle_phase;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r     <= 1'b0;
      seg_r      <= '0;
      last_seg_r <= 1'b0;
      copy_r     <= 1'b0;
    end else if ((state_r == S_WAIT) && i_bank.ready) begin
      bank_r     <= i_bank.bank;
      seg_r      <= i_bank.seg;
      last_seg_r <= i_bank.last_seg;
      copy_r     <= i_bank.seg == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == S_WAIT) && i_bank.ready) begin
      rot_re_r <= ROT_UNIT;
      rot_im_r <= '0;
    end else if ((state_r == S_ANGLE) && angle_valid) begin
      rot_re_r <= angle_rot_re;
      rot_im_r <= angle_rot_im;
    end
  end

  // token pipeline, stage 0 is the bank read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      token_r <= '{default: '0};
    end else begin
      token_r[0] <= issue;
      for (int stage = 1; stage < TOKEN_STAGES; stage++) begin
        token_r[stage] <= token_r[stage-1];
      end
    end
  end

  assign o_bank_rd.en   = token_r[0].valid;
  assign o_bank_rd.bank = bank_r;
  assign o_bank_rd.tap  = token_r[0].tap;

  // second operands
  always_ff @(posedge i_clk) begin
    if (token_r[AT_DATA-1].list) begin
      re_a_r <= OPERAND_W'(list_val[token_r[AT_DATA-1].index].re);
      re_b_r <= OPERAND_W'(list_val[token_r[AT_DATA-1].index].im);
      im_a_r <= ~OPERAND_W'(list_val[token_r[AT_DATA-1].index].im);
      im_b_r <= OPERAND_W'(list_val[token_r[AT_DATA-1].index].re);
    end else begin
      re_a_r <= OPERAND_W'(rot_re_r);
      re_b_r <= ~OPERAND_W'(rot_im_r);
      im_a_r <= OPERAND_W'(rot_im_r);
      im_b_r <= OPERAND_W'(rot_re_r);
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
  assign pass_data = !token_r[AT_DATA].list;
  assign old_data  = pass_data && !copy_r;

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
    term_re_r[2*PRODUCT_TERMS+2] <= old_data ? TERM_W'(ram_rd_data.coh.re) << ROT_SHIFT : '0;
    term_im_r[2*PRODUCT_TERMS+2] <= old_data ? TERM_W'(ram_rd_data.coh.im) << ROT_SHIFT : '0;

    for (int term = 0; term < SQUARE_TERMS; term++) begin
      nc_term_r[term]              <= pp_nc_re[term];
      nc_term_r[SQUARE_TERMS+term] <= pp_nc_im[term];
    end
    nc_term_r[2*SQUARE_TERMS] <= old_data ? NC_SUM_W'(ram_rd_data.nc) : '0;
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

  // combined cir memory
  always_comb begin
    ram_wr_en = token_r[AT_SUM].valid && !token_r[AT_SUM].list;
    ram_wr_addr = token_r[AT_SUM].tap;
    ram_wr_data.coh = coh_new;
    ram_wr_data.nc = nc_new;
    readout          = i_cir_rd.en && (i_cir_rd.mem == CIR_MEM_STS) && (state_r == S_IDLE)
      && (i_cir_rd.addr[LAG_W-1:TAP_W] == '0);
    if (token_r[AT_OLD].valid && !token_r[AT_OLD].list) begin
      ram_rd_en   = 1'b1;
      ram_rd_addr = token_r[AT_OLD].tap;
    end else begin
      ram_rd_en   = readout;
      ram_rd_addr = i_cir_rd.addr[TAP_W-1:0];
    end
  end

  cuwb_ram_1r1w #(
      .DEPTH(NTAP),
      .WIDTH($bits(word_t))
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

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
      .i_clear(clear || ((state_r == S_PASS) && (count_r == '0))),
      .i_valid(token_r[AT_POWER].valid && !token_r[AT_POWER].list),
      .i_pow  (pow),
      .i_tap  (token_r[AT_POWER].tap),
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
      .i_clear(clear),
      .i_valid(token_r[AT_SUM].valid && token_r[AT_SUM].list),
      .i_first(token_r[AT_SUM].index == '0),
      .i_last (token_r[AT_SUM].last),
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
      .i_clear(clear),
      .i_valid(token_r[AT_SUM].valid && token_r[AT_SUM].list),
      .i_first(token_r[AT_SUM].index == '0),
      .i_last (token_r[AT_SUM].last),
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
      .i_clear(clear),
      .i_valid(token_r[AT_SUM].valid && token_r[AT_SUM].list),
      .i_first(token_r[AT_SUM].index == '0),
      .i_last (token_r[AT_SUM].last),
      .i_term (SEG_ENERGY_W'(total_nc)),
      .o_valid(seg_energy_valid),
      .o_sum  (seg_energy)
  );

  always_ff @(posedge i_clk) begin
    sum_energy_term_r <= list_pow[token_r[0].index];
  end

  cuwb_seg_comb_acc #(
      .W     (SUM_ENERGY_W),
      .STAGES(ACC_STAGES)
  ) u_acc_sum_energy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_valid(token_r[1].valid && token_r[1].list),
      .i_first(token_r[1].index == '0),
      .i_last (token_r[1].last),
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
      .i_clear (clear),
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
      .i_clear     (clear),
      .i_valid     (ip_valid),
      .i_ip_re     (ip_re),
      .i_ip_im     (ip_im),
      .i_seg_energy(seg_energy),
      .i_sum_energy(sum_energy),
      .i_rel_frac  (i_cfg.rel_frac),
      .o_valid     (rel_valid),
      .o_reliable  (rel_reliable)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      reliable_r <= '0;
      noncoh_r   <= 1'b0;
    end else if ((state_r == S_WAIT) && i_bank.ready && (i_bank.seg == '0)) begin
      reliable_r[0] <= 1'b1;
    end else if (rel_valid) begin
      reliable_r[seg_r] <= rel_reliable;
      noncoh_r          <= noncoh_r || !rel_reliable;
    end
  end

  // final stream
  always_comb begin
    o_cir.valid = token_r[AT_POWER].valid && !token_r[AT_POWER].list && last_seg_r;
    o_cir.first = token_r[AT_POWER].tap == '0;
    o_cir.last  = token_r[AT_POWER].last;
    o_cir.addr  = LAG_W'(token_r[AT_POWER].tap);
    o_cir.pow   = noncoh_r ? POW_W'(nc_delay_r[POWER_DELAY-1]) : pow;
  end

  // release and result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      release_r <= '0;
      done_r    <= 1'b0;
    end else begin
      release_r.release_bank <= token_r[AT_DATA].valid && !token_r[AT_DATA].list && token_r[AT_DATA].last;
      release_r.bank <= bank_r;
      done_r <= o_cir.valid && o_cir.last;
    end
  end

  assign o_bank_rel     = release_r;

  assign o_res.done     = done_r;
  assign o_res.noncoh   = noncoh_r;
  assign o_res.phase    = phase_r;
  assign o_res.reliable = reliable_r;
  assign o_res.idle     = state_r == S_IDLE;

  // readout
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_r <= 1'b0;
    end else begin
      readout_r <= readout;
    end
  end

  always_ff @(posedge i_clk) begin
    readout_field_r <= i_cir_rd.field;
    if (!readout_r) begin
      readout_data_r <= '0;
    end else begin
      unique case (readout_field_r)
        2'd0: readout_data_r <= APB_DATA_W'(ram_rd_data.coh.re);
        2'd1: readout_data_r <= APB_DATA_W'(ram_rd_data.coh.im);
        2'd2: readout_data_r <= ram_rd_data.nc[APB_DATA_W-1:0];
        default: readout_data_r <= APB_DATA_W'(ram_rd_data.nc[NC_W-1:APB_DATA_W]);
      endcase
    end
  end

  assign o_cir_rd_data = readout_data_r;

`ifndef SYNTHESIS
  logic list_full;
  logic rel_pending_r;

  always_comb begin
    list_full = 1'b1;
    for (int position = 0; position < STRONG; position++) begin
      list_full = list_full && list_valid[position];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      rel_pending_r <= 1'b0;
    end else if (ip_valid) begin
      rel_pending_r <= 1'b1;
    end else if (rel_valid) begin
      rel_pending_r <= 1'b0;
    end
  end

  property p_ready_when_waiting;
    @(posedge i_clk) disable iff (!i_rst_n || clear) i_bank.ready |-> state_r == S_WAIT;
  endproperty
  a_ready_when_waiting :
  assert property (p_ready_when_waiting);

  property p_list_full;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == S_LIST |-> list_full;
  endproperty
  a_list_full :
  assert property (p_list_full);

  property p_reliability_first;
    @(posedge i_clk) disable iff (!i_rst_n || clear) angle_valid |-> !rel_pending_r && !rel_valid;
  endproperty
  a_reliability_first :
  assert property (p_reliability_first);

  property p_energies_ready;
    @(posedge i_clk) disable iff (!i_rst_n || clear) ip_valid |-> ip_im_valid && seg_energy_valid;
  endproperty
  a_energies_ready :
  assert property (p_energies_ready);

  property p_coh_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    token_r[AT_SUM].valid && !token_r[AT_SUM].list |->
      ($signed(
        total_re
    ) >>> (ROT_SHIFT + COH_W - 1)) inside {'0, '1} && ($signed(
        total_im
    ) >>> (ROT_SHIFT + COH_W - 1)) inside {'0, '1};
  endproperty
  a_coh_no_overflow :
  assert property (p_coh_no_overflow);

  property p_nc_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    token_r[AT_SUM].valid && !token_r[AT_SUM].list |-> !total_nc[NC_W];
  endproperty
  a_nc_no_overflow :
  assert property (p_nc_no_overflow);

  property p_abort_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_ctrl.abort |=> o_res.idle;
  endproperty
  a_abort_idle :
  assert property (p_abort_idle);
`endif

endmodule
