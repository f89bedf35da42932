module cuwb_fv_seg_comb_sum
  import cuwb_pkg::*;
  import cuwb_seg_comb_pkg::*;
#(
    localparam int BOUND_W = NC_W + 3
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input token_t                  i_issue,
    input logic                    i_copy,
    input logic signed [ROT_W-1:0] i_rot_re,
    input logic signed [ROT_W-1:0] i_rot_im,
    input acc_cplx_t               i_bank_rd_data,
    input word_t                   i_ram_rd_data,
    input logic        [TAP_W-1:0] i_track_tap
);

  // pulses in the longest segment
  localparam int PULSES = 16384;

  // largest bank part (sts_corr_lane proof) and rotation component
  localparam longint TAP_LIMIT = longint'(SMP_LIMIT) * PULSES;
  localparam longint ROT_LIMIT = 32778;

  // largest derotated part and segment power
  localparam longint COH_STEP = TAP_LIMIT * ROT_LIMIT * 2 >> ROT_SHIFT;
  localparam longint NC_STEP = TAP_LIMIT * TAP_LIMIT * 2;

  localparam int TRACK_FROM = AT_DATA;
  localparam int TRACK_TO = AT_SUM;

  token_t token_r[TOKEN_STAGES];
  logic copy_r[TOKEN_STAGES];

  coh_cplx_t coh_new;
  logic [NC_W-1:0] nc_new;
  logic [POW_W-1:0] pow;
  logic [NC_W-1:0] nc_power;
  logic list_valid[STRONG];
  logic [TAP_W-1:0] list_tap[STRONG];
  logic angle_valid;
  logic [PHASE_W-1:0] angle_phase;
  logic signed [ROT_W-1:0] angle_rot_re;
  logic signed [ROT_W-1:0] angle_rot_im;
  logic rel_valid;
  logic rel_reliable;

  // token pipeline as the sequencer runs it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r <= '{default: '0};
    end else begin
      token_r[0] <= i_issue;
      for (int stage = 1; stage < TOKEN_STAGES; stage++) begin
        token_r[stage] <= token_r[stage-1];
      end
    end
  end

  // copy flag as each token saw it
  always_ff @(posedge i_clk) begin
    copy_r[0] <= 1'b0;
    for (int stage = 1; stage < TOKEN_STAGES; stage++) begin
      copy_r[stage] <= stage == TRACK_FROM + 1 ? i_copy : copy_r[stage-1];
    end
  end

  cuwb_seg_comb_dp dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (1'b0),
      .i_rel_frac    (8'h80),
      .i_token       (token_r),
      .i_copy        (i_copy),
      .i_rot_re      (i_rot_re),
      .i_rot_im      (i_rot_im),
      .i_list_clear  (1'b0),
      .i_bank_rd_data(i_bank_rd_data),
      .i_ram_rd_data (i_ram_rd_data),
      .o_coh_new     (coh_new),
      .o_nc_new      (nc_new),
      .o_pow         (pow),
      .o_nc_power    (nc_power),
      .o_list_valid  (list_valid),
      .o_list_tap    (list_tap),
      .o_angle_valid (angle_valid),
      .o_angle_phase (angle_phase),
      .o_angle_rot_re(angle_rot_re),
      .o_angle_rot_im(angle_rot_im),
      .o_rel_valid   (rel_valid),
      .o_rel_reliable(rel_reliable)
  );

  // one tracked tap of the combined memory, chosen freely in the first cycle
  logic first_r = 1'b1;
  logic [TAP_W-1:0] tap_r;
  word_t word_r;
  logic [2:0] count_r;

  logic data_hit;
  logic sum_hit;
  logic sum_valid;
  logic in_flight;

  assign data_hit  = token_r[TRACK_FROM].valid && token_r[TRACK_FROM].tap == tap_r;
  assign sum_valid = token_r[TRACK_TO].valid;
  assign sum_hit   = sum_valid && token_r[TRACK_TO].tap == tap_r;

  always_comb begin
    in_flight = 1'b0;
    for (int stage = TRACK_FROM + 1; stage <= TRACK_TO; stage++) begin
      in_flight |= token_r[stage].valid && token_r[stage].tap == tap_r;
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (first_r) begin
      tap_r <= i_track_tap;
    end
  end

  // the memory word of the tracked tap and the segments summed into it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (sum_hit) begin
      word_r.coh <= coh_new;
      word_r.nc  <= nc_new;
      count_r    <= copy_r[TRACK_TO] ? 3'd1 : count_r + 3'd1;
    end
  end

  logic signed [BOUND_W-1:0] old_re;
  logic signed [BOUND_W-1:0] old_im;
  logic signed [BOUND_W-1:0] old_nc;
  logic signed [BOUND_W-1:0] word_re;
  logic signed [BOUND_W-1:0] word_im;
  logic signed [BOUND_W-1:0] word_nc;
  logic signed [BOUND_W-1:0] bank_re;
  logic signed [BOUND_W-1:0] bank_im;
  logic signed [BOUND_W-1:0] coh_bound;
  logic signed [BOUND_W-1:0] nc_bound;
  logic signed [BOUND_W-1:0] coh_step;
  logic signed [BOUND_W-1:0] nc_step;

  always_comb begin
    old_re = BOUND_W'(i_ram_rd_data.coh.re);
    old_im = BOUND_W'(i_ram_rd_data.coh.im);
    old_nc = BOUND_W'({1'b0, i_ram_rd_data.nc});
    word_re = BOUND_W'(word_r.coh.re);
    word_im = BOUND_W'(word_r.coh.im);
    word_nc = BOUND_W'({1'b0, word_r.nc});
    bank_re = BOUND_W'(i_bank_rd_data.re);
    bank_im = BOUND_W'(i_bank_rd_data.im);
    coh_step = BOUND_W'(COH_STEP);
    nc_step = BOUND_W'(NC_STEP);
    coh_bound = coh_step * BOUND_W'(count_r);
    nc_bound = nc_step * BOUND_W'(count_r);
  end

  // environment
  always_comb begin
    assume (!first_r || !i_rst_n);
    assume (!i_issue.list);
    assume (bank_re >= -BOUND_W'(TAP_LIMIT) && bank_re <= BOUND_W'(TAP_LIMIT));
    assume (bank_im >= -BOUND_W'(TAP_LIMIT) && bank_im <= BOUND_W'(TAP_LIMIT));
    assume (i_rot_re >= -ROT_W'(ROT_LIMIT) && i_rot_re <= ROT_W'(ROT_LIMIT));
    assume (i_rot_im >= -ROT_W'(ROT_LIMIT) && i_rot_im <= ROT_W'(ROT_LIMIT));

    // the tracked tap is read once per pass and never while its own write is pending
    assume (!data_hit || !in_flight);
    assume (!data_hit || i_copy || i_ram_rd_data == word_r);

    // segment 0 is copied first, at most four segments are summed, and every
    // other tap is read with at most three in it
    assume (!data_hit || i_copy || count_r != '0 && count_r < 3'(SEG_MAX));
    assume (data_hit || old_re >= -3 * coh_step && old_re <= 3 * coh_step);
    assume (data_hit || old_im >= -3 * coh_step && old_im <= 3 * coh_step);
    assume (data_hit || old_nc <= 3 * nc_step);
  end

  // no wrap at the write
  localparam int TERM_W = ACC_W + COH_W + 2;
  localparam int TOP = ROT_SHIFT + COH_W - 1;

  logic [TERM_W-1-TOP:0] top_re;
  logic [TERM_W-1-TOP:0] top_im;

  assign top_re = dut.total_re[TERM_W-1:TOP];
  assign top_im = dut.total_im[TERM_W-1:TOP];

  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (!sum_valid || top_re == '0 || &top_re);
      assert (!sum_valid || top_im == '0 || &top_im);
      assert (!sum_valid || !dut.total_nc[NC_W]);
    end
  end

  // inductive invariant |A| <= count x step, N <= count x step
  always_comb begin
    if (!first_r && i_rst_n) begin
      for (int stage = 0; stage < TOKEN_STAGES; stage++) begin
        assert (!token_r[stage].list);
      end
      assert (count_r <= 3'(SEG_MAX));
      assert (count_r == '0 || word_re >= -coh_bound && word_re <= coh_bound);
      assert (count_r == '0 || word_im >= -coh_bound && word_im <= coh_bound);
      assert (count_r == '0 || word_nc <= nc_bound);
    end
  end

endmodule
