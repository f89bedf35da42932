module cuwb_sva_seg_comb_sum
  import cuwb_pkg::*;
  import cuwb_seg_comb_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input token_t                  i_token [TOKEN_STAGES],
    input logic                    i_copy,
    input logic signed [ROT_W-1:0] i_rot_re,
    input logic signed [ROT_W-1:0] i_rot_im,
    input acc_cplx_t               i_bank_rd_data,
    input logic                    i_wr_en,
    input logic        [TAP_W-1:0] i_wr_addr,
    input word_t                   i_wr_data
);

  // pulses in the longest segment
  localparam int PULSES = 16384;

  // largest bank part (sts_corr_lane proof) and rotation component
  localparam longint TAP_LIMIT = longint'(SMP_LIMIT) * PULSES;
  localparam longint ROT_LIMIT = 32778;

  // largest derotated part and segment power
  localparam longint COH_STEP = TAP_LIMIT * ROT_LIMIT * 2 >> ROT_SHIFT;
  localparam longint NC_STEP = TAP_LIMIT * TAP_LIMIT * 2;

  localparam int TAPS = 1 << TAP_W;

  // segments summed into every tap of the combined memory
  int count_r[TAPS];
  int count_nxt;

  assign count_nxt = i_copy ? 1 : count_r[i_wr_addr] + 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '{default: 0};
    end else if (i_wr_en) begin
      count_r[i_wr_addr] <= count_nxt;
    end
  end

  function automatic logic in_range(input longint value, input longint limit);
    in_range = value >= -limit && value <= limit;
  endfunction

  a_copy_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en && !i_copy |-> count_r[i_wr_addr] != 0);
  a_segment_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> count_nxt <= SEG_MAX);
  a_coh_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> in_range(longint'(i_wr_data.coh.re), COH_STEP * count_nxt)
      && in_range(longint'(i_wr_data.coh.im), COH_STEP * count_nxt));
  a_nc_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> longint'(i_wr_data.nc) <= NC_STEP * count_nxt);

  // environment of the proof
  a_bank_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token[AT_DATA].valid && !i_token[AT_DATA].list |->
      in_range(longint'(i_bank_rd_data.re), TAP_LIMIT) && in_range(longint'(i_bank_rd_data.im), TAP_LIMIT));
  a_rot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token[AT_DATA-1].valid && !i_token[AT_DATA-1].list |->
      in_range(longint'(i_rot_re), ROT_LIMIT) && in_range(longint'(i_rot_im), ROT_LIMIT));

endmodule
