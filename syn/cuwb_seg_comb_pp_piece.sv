module cuwb_seg_comb_pp_piece
  import cuwb_pkg::*;
#(
    localparam int DIGIT_W = 12,
    localparam int OPERAND_W = COH_W + 1,
    localparam int TERM_W = ACC_W + OPERAND_W + 1,
    localparam int NC_SUM_W = NC_W + 1,
    localparam int ACC_DIGITS = (ACC_W + DIGIT_W - 1) / DIGIT_W,
    localparam int OPERAND_DIGITS = (OPERAND_W + DIGIT_W - 1) / DIGIT_W,
    localparam int COH_DIGITS = (COH_W + DIGIT_W - 1) / DIGIT_W,
    localparam int PRODUCT_TERMS = ACC_DIGITS * OPERAND_DIGITS,
    localparam int SQUARE_TERMS = ACC_DIGITS * ACC_DIGITS,
    localparam int COH_SQUARE_TERMS = COH_DIGITS * COH_DIGITS,
    localparam int PARITY_W = 4 * PRODUCT_TERMS + 2 * SQUARE_TERMS + 2 * COH_SQUARE_TERMS
) (
    input  logic                        i_clk,
    input  logic signed [    ACC_W-1:0] i_bank_re,
    input  logic signed [    ACC_W-1:0] i_bank_im,
    input  logic signed [OPERAND_W-1:0] i_re_a,
    input  logic signed [OPERAND_W-1:0] i_re_b,
    input  logic signed [OPERAND_W-1:0] i_im_a,
    input  logic signed [OPERAND_W-1:0] i_im_b,
    input  logic signed [    COH_W-1:0] i_coh_re,
    input  logic signed [    COH_W-1:0] i_coh_im,
    output logic        [ PARITY_W-1:0] o_parity
);

  logic signed [ACC_W-1:0] bank_re_r;
  logic signed [ACC_W-1:0] bank_im_r;
  logic signed [OPERAND_W-1:0] re_a_r;
  logic signed [OPERAND_W-1:0] re_b_r;
  logic signed [OPERAND_W-1:0] im_a_r;
  logic signed [OPERAND_W-1:0] im_b_r;
  logic signed [COH_W-1:0] coh_re_r;
  logic signed [COH_W-1:0] coh_im_r;
  logic [TERM_W-1:0] pp_re_a[PRODUCT_TERMS];
  logic [TERM_W-1:0] pp_re_b[PRODUCT_TERMS];
  logic [TERM_W-1:0] pp_im_a[PRODUCT_TERMS];
  logic [TERM_W-1:0] pp_im_b[PRODUCT_TERMS];
  logic [NC_SUM_W-1:0] pp_nc_re[SQUARE_TERMS];
  logic [NC_SUM_W-1:0] pp_nc_im[SQUARE_TERMS];
  logic [POW_W-1:0] pp_pow_re[COH_SQUARE_TERMS];
  logic [POW_W-1:0] pp_pow_im[COH_SQUARE_TERMS];
  logic [TERM_W-1:0] term_r[4*PRODUCT_TERMS];
  logic [NC_SUM_W-1:0] nc_term_r[2*SQUARE_TERMS];
  logic [POW_W-1:0] pow_term_r[2*COH_SQUARE_TERMS];
  logic [PARITY_W-1:0] parity_r;

  // operands
  // Operands and terms are registered, so each block has the whole cycle that
  // it has in cuwb_seg_comb_dp.
  always_ff @(posedge i_clk) begin
    bank_re_r <= i_bank_re;
    bank_im_r <= i_bank_im;
    re_a_r    <= i_re_a;
    re_b_r    <= i_re_b;
    im_a_r    <= i_im_a;
    im_b_r    <= i_im_b;
    coh_re_r  <= i_coh_re;
    coh_im_r  <= i_coh_im;
  end

  // partial products, connected as in the datapath
  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(OPERAND_W),
      .P_W(TERM_W)
  ) u_pp_re_a (
      .i_a (bank_re_r),
      .i_b (re_a_r),
      .o_pp(pp_re_a)
  );

  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(OPERAND_W),
      .P_W(TERM_W)
  ) u_pp_re_b (
      .i_a (bank_im_r),
      .i_b (re_b_r),
      .o_pp(pp_re_b)
  );

  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(OPERAND_W),
      .P_W(TERM_W)
  ) u_pp_im_a (
      .i_a (bank_re_r),
      .i_b (im_a_r),
      .o_pp(pp_im_a)
  );

  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(OPERAND_W),
      .P_W(TERM_W)
  ) u_pp_im_b (
      .i_a (bank_im_r),
      .i_b (im_b_r),
      .o_pp(pp_im_b)
  );

  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(ACC_W),
      .P_W(NC_SUM_W)
  ) u_pp_nc_re (
      .i_a (bank_re_r),
      .i_b (bank_re_r),
      .o_pp(pp_nc_re)
  );

  cuwb_seg_comb_pp #(
      .A_W(ACC_W),
      .B_W(ACC_W),
      .P_W(NC_SUM_W)
  ) u_pp_nc_im (
      .i_a (bank_im_r),
      .i_b (bank_im_r),
      .o_pp(pp_nc_im)
  );

  cuwb_seg_comb_pp #(
      .A_W(COH_W),
      .B_W(COH_W),
      .P_W(POW_W)
  ) u_pp_pow_re (
      .i_a (coh_re_r),
      .i_b (coh_re_r),
      .o_pp(pp_pow_re)
  );

  cuwb_seg_comb_pp #(
      .A_W(COH_W),
      .B_W(COH_W),
      .P_W(POW_W)
  ) u_pp_pow_im (
      .i_a (coh_im_r),
      .i_b (coh_im_r),
      .o_pp(pp_pow_im)
  );

  // term registers
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PRODUCT_TERMS; i++) begin
      term_r[i]                 <= pp_re_a[i];
      term_r[PRODUCT_TERMS+i]   <= pp_re_b[i];
      term_r[2*PRODUCT_TERMS+i] <= pp_im_a[i];
      term_r[3*PRODUCT_TERMS+i] <= pp_im_b[i];
    end
    for (int i = 0; i < SQUARE_TERMS; i++) begin
      nc_term_r[i]              <= pp_nc_re[i];
      nc_term_r[SQUARE_TERMS+i] <= pp_nc_im[i];
    end
    for (int i = 0; i < COH_SQUARE_TERMS; i++) begin
      pow_term_r[i]                  <= pp_pow_re[i];
      pow_term_r[COH_SQUARE_TERMS+i] <= pp_pow_im[i];
    end
  end

  // one parity bit per term
  // The parity stage exists only in this piece and keeps its port count
  // placeable.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 4 * PRODUCT_TERMS; i++) begin
      parity_r[i] <= ^term_r[i];
    end
    for (int i = 0; i < 2 * SQUARE_TERMS; i++) begin
      parity_r[4*PRODUCT_TERMS+i] <= ^nc_term_r[i];
    end
    for (int i = 0; i < 2 * COH_SQUARE_TERMS; i++) begin
      parity_r[4*PRODUCT_TERMS+2*SQUARE_TERMS+i] <= ^pow_term_r[i];
    end
  end

  assign o_parity = parity_r;

endmodule
