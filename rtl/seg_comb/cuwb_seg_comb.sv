module cuwb_seg_comb
  import cuwb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // flush and the configuration are not needed until the reliability test is built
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
  localparam int MUL_B_W = COH_W + 1;
  localparam int TERM_W = ACC_W + MUL_B_W + 1;
  localparam int IP_W = TERM_W + STRONG_W;
  localparam int ROT_W = 18;
  localparam int ROT_SHIFT = 15;
  localparam int DEROT_W = COH_W;
  localparam int SQ_ACC_W = 2 * ACC_W;
  localparam int SQ_COH_W = 2 * COH_W;
  localparam int COUNT_W = TAP_W + 1;
  localparam int MUL_LAT = 3;
  localparam int AT_DATA = BANK_RD_LAT;
  localparam int AT_TERM = AT_DATA + MUL_LAT;
  localparam int AT_ROUND = AT_TERM + 1;
  localparam int AT_SUM = AT_ROUND + 1;
  localparam int AT_WRITE = AT_SUM + 1;
  localparam int AT_POWER = AT_WRITE + MUL_LAT + 1;
  localparam int TOKEN_STAGES = AT_POWER + 1;
  localparam int COH_DELAY = AT_POWER - AT_WRITE;
  localparam logic signed [ROT_W-1:0] ROT_UNIT = ROT_W'(1 << ROT_SHIFT);
  localparam logic signed [TERM_W-1:0] ROUND_HALF = TERM_W'(1 << (ROT_SHIFT - 1));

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

  token_t issue;
  token_t token_r[TOKEN_STAGES];

  logic list_valid[STRONG];
  logic [TAP_W-1:0] list_tap[STRONG];
  coh_cplx_t list_val[STRONG];

  logic signed [MUL_B_W-1:0] mul_b_re_r;
  logic signed [MUL_B_W-1:0] mul_b_im_r;
  logic signed [TERM_W-2:0] prod_ru;
  logic signed [TERM_W-2:0] prod_iv;
  logic signed [TERM_W-2:0] prod_rv;
  logic signed [TERM_W-2:0] prod_iu;
  // verilator lint_off UNUSEDSIGNAL
  // squares are never negative, so their sign bits are not needed
  logic signed [SQ_ACC_W-1:0] seg_sq_re;
  logic signed [SQ_ACC_W-1:0] seg_sq_im;
  // verilator lint_on UNUSEDSIGNAL

  logic signed [TERM_W-1:0] term_re_r;
  logic signed [TERM_W-1:0] term_im_r;
  logic [SEG_PWR_W-1:0] seg_pow_r;

  logic signed [IP_W-1:0] ip_re_r;
  logic signed [IP_W-1:0] ip_im_r;
  logic ip_valid_r;
  logic angle_valid;
  logic [PHASE_W-1:0] angle_phase;
  logic signed [ROT_W-1:0] angle_rot_re;
  logic signed [ROT_W-1:0] angle_rot_im;

  logic signed [TERM_W-1:0] round_re;
  logic signed [TERM_W-1:0] round_im;
  logic signed [DEROT_W-1:0] derot_re_r;
  logic signed [DEROT_W-1:0] derot_im_r;
  logic [NC_W-1:0] nc_new;
  logic [NC_W-1:0] nc_sum_r;
  logic [NC_W-1:0] nc_new_r;
  coh_cplx_t coh_old_r;
  logic signed [COH_W:0] coh_sum_re;
  logic signed [COH_W:0] coh_sum_im;
  coh_cplx_t coh_new_r;
  coh_cplx_t coh_delay_r[COH_DELAY];
  logic signed [SQ_COH_W-1:0] coh_sq_re;
  logic signed [SQ_COH_W-1:0] coh_sq_im;
  logic [POW_W-1:0] pow_r;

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

  // second operand, conjugated list value or derotation factor
  always_ff @(posedge i_clk) begin
    if (token_r[AT_DATA-1].list) begin
      mul_b_re_r <= MUL_B_W'(list_val[token_r[AT_DATA-1].index].re);
      mul_b_im_r <= -MUL_B_W'(list_val[token_r[AT_DATA-1].index].im);
    end else begin
      mul_b_re_r <= MUL_B_W'(rot_re_r);
      mul_b_im_r <= MUL_B_W'(rot_im_r);
    end
  end

  // complex and square multiplies, three stages
  cuwb_seg_comb_mul #(
      .A_W(ACC_W),
      .B_W(MUL_B_W)
  ) u_mul_ru (
      .i_clk(i_clk),
      .i_a  (i_bank_rd_data.re),
      .i_b  (mul_b_re_r),
      .o_p  (prod_ru)
  );

  cuwb_seg_comb_mul #(
      .A_W(ACC_W),
      .B_W(MUL_B_W)
  ) u_mul_iv (
      .i_clk(i_clk),
      .i_a  (i_bank_rd_data.im),
      .i_b  (mul_b_im_r),
      .o_p  (prod_iv)
  );

  cuwb_seg_comb_mul #(
      .A_W(ACC_W),
      .B_W(MUL_B_W)
  ) u_mul_rv (
      .i_clk(i_clk),
      .i_a  (i_bank_rd_data.re),
      .i_b  (mul_b_im_r),
      .o_p  (prod_rv)
  );

  cuwb_seg_comb_mul #(
      .A_W(ACC_W),
      .B_W(MUL_B_W)
  ) u_mul_iu (
      .i_clk(i_clk),
      .i_a  (i_bank_rd_data.im),
      .i_b  (mul_b_re_r),
      .o_p  (prod_iu)
  );

  cuwb_seg_comb_mul #(
      .A_W(ACC_W),
      .B_W(ACC_W)
  ) u_mul_seg_re (
      .i_clk(i_clk),
      .i_a  (i_bank_rd_data.re),
      .i_b  (i_bank_rd_data.re),
      .o_p  (seg_sq_re)
  );

  cuwb_seg_comb_mul #(
      .A_W(ACC_W),
      .B_W(ACC_W)
  ) u_mul_seg_im (
      .i_clk(i_clk),
      .i_a  (i_bank_rd_data.im),
      .i_b  (i_bank_rd_data.im),
      .o_p  (seg_sq_im)
  );

  // complex product and segment power
  always_ff @(posedge i_clk) begin
    term_re_r <= TERM_W'(prod_ru) - TERM_W'(prod_iv);
    term_im_r <= TERM_W'(prod_rv) + TERM_W'(prod_iu);
    seg_pow_r <= SEG_PWR_W'(seg_sq_re) + SEG_PWR_W'(seg_sq_im);
  end

  // inner product over the list
  always_ff @(posedge i_clk) begin
    if (token_r[AT_ROUND].valid && token_r[AT_ROUND].list) begin
      if (token_r[AT_ROUND].index == '0) begin
        ip_re_r <= IP_W'(term_re_r);
        ip_im_r <= IP_W'(term_im_r);
      end else begin
        ip_re_r <= ip_re_r + IP_W'(term_re_r);
        ip_im_r <= ip_im_r + IP_W'(term_im_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      ip_valid_r <= 1'b0;
    end else begin
      ip_valid_r <= token_r[AT_ROUND].valid && token_r[AT_ROUND].list && token_r[AT_ROUND].last;
    end
  end

  cuwb_seg_comb_cordic #(
      .IN_W (IP_W),
      .ROT_W(ROT_W)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (clear),
      .i_valid (ip_valid_r),
      .i_re    (ip_re_r),
      .i_im    (ip_im_r),
      .o_valid (angle_valid),
      .o_phase (angle_phase),
      .o_rot_re(angle_rot_re),
      .o_rot_im(angle_rot_im)
  );

  // derotate and round half up
  always_comb begin
    round_re = (term_re_r + ROUND_HALF) >>> ROT_SHIFT;
    round_im = (term_im_r + ROUND_HALF) >>> ROT_SHIFT;
    nc_new   = copy_r ? NC_W'(seg_pow_r) : ram_rd_data.nc + NC_W'(seg_pow_r);
  end

  always_ff @(posedge i_clk) begin
    derot_re_r <= DEROT_W'(round_re);
    derot_im_r <= DEROT_W'(round_im);
    nc_sum_r   <= nc_new;
    coh_old_r  <= copy_r ? '0 : ram_rd_data.coh;
  end

  // coherent sum
  always_comb begin
    coh_sum_re = (COH_W + 1)'(coh_old_r.re) + (COH_W + 1)'(derot_re_r);
    coh_sum_im = (COH_W + 1)'(coh_old_r.im) + (COH_W + 1)'(derot_im_r);
  end

  always_ff @(posedge i_clk) begin
    coh_new_r.re <= coh_sum_re[COH_W-1:0];
    coh_new_r.im <= coh_sum_im[COH_W-1:0];
    nc_new_r     <= nc_sum_r;
  end

  // combined cir memory
  always_comb begin
    ram_wr_en = token_r[AT_WRITE].valid && !token_r[AT_WRITE].list;
    ram_wr_addr = token_r[AT_WRITE].tap;
    ram_wr_data.coh = coh_new_r;
    ram_wr_data.nc = nc_new_r;
    readout          = i_cir_rd.en && (i_cir_rd.mem == CIR_MEM_STS) && (state_r == S_IDLE)
      && (i_cir_rd.addr[LAG_W-1:TAP_W] == '0);
    if (token_r[AT_TERM].valid && !token_r[AT_TERM].list) begin
      ram_rd_en   = 1'b1;
      ram_rd_addr = token_r[AT_TERM].tap;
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
  cuwb_seg_comb_mul #(
      .A_W(COH_W),
      .B_W(COH_W)
  ) u_mul_coh_re (
      .i_clk(i_clk),
      .i_a  (coh_new_r.re),
      .i_b  (coh_new_r.re),
      .o_p  (coh_sq_re)
  );

  cuwb_seg_comb_mul #(
      .A_W(COH_W),
      .B_W(COH_W)
  ) u_mul_coh_im (
      .i_clk(i_clk),
      .i_a  (coh_new_r.im),
      .i_b  (coh_new_r.im),
      .o_p  (coh_sq_im)
  );

  always_ff @(posedge i_clk) begin
    pow_r          <= POW_W'(coh_sq_re) + POW_W'(coh_sq_im);
    coh_delay_r[0] <= coh_new_r;
    for (int stage = 1; stage < COH_DELAY; stage++) begin
      coh_delay_r[stage] <= coh_delay_r[stage-1];
    end
  end

  // strongest taps for the next segment
  cuwb_seg_comb_strong u_strong (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear || ((state_r == S_PASS) && (count_r == '0))),
      .i_valid(token_r[AT_POWER].valid && !token_r[AT_POWER].list),
      .i_pow  (pow_r),
      .i_tap  (token_r[AT_POWER].tap),
      .i_val  (coh_delay_r[COH_DELAY-1]),
      .o_valid(list_valid),
      .o_tap  (list_tap),
      .o_val  (list_val)
  );

  // final stream
  always_comb begin
    o_cir.valid = token_r[AT_POWER].valid && !token_r[AT_POWER].list && last_seg_r;
    o_cir.first = token_r[AT_POWER].tap == '0;
    o_cir.last  = token_r[AT_POWER].last;
    o_cir.addr  = LAG_W'(token_r[AT_POWER].tap);
    o_cir.pow   = pow_r;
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
  assign o_res.noncoh   = 1'b0;
  assign o_res.phase    = phase_r;
  assign o_res.reliable = '1;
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

  always_comb begin
    list_full = 1'b1;
    for (int position = 0; position < STRONG; position++) begin
      list_full = list_full && list_valid[position];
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

  property p_coh_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    token_r[AT_SUM].valid && !token_r[AT_SUM].list |->
      (coh_sum_re[COH_W] == coh_sum_re[COH_W-1])
      && (coh_sum_im[COH_W] == coh_sum_im[COH_W-1]);
  endproperty
  a_coh_no_overflow :
  assert property (p_coh_no_overflow);

  property p_nc_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    token_r[AT_ROUND].valid && !token_r[AT_ROUND].list && !copy_r |-> nc_new >= ram_rd_data.nc;
  endproperty
  a_nc_no_overflow :
  assert property (p_nc_no_overflow);

  property p_derot_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    token_r[AT_ROUND].valid && !token_r[AT_ROUND].list |->
      (round_re == TERM_W'(DEROT_W'(round_re))) && (round_im == TERM_W'(DEROT_W'(round_im)));
  endproperty
  a_derot_range :
  assert property (p_derot_range);

  property p_abort_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_ctrl.abort |=> o_res.idle;
  endproperty
  a_abort_idle :
  assert property (p_abort_idle);
`endif

endmodule
