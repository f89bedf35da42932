module cuwb_fp_level
  import cuwb_pkg::*;
#(
    localparam int CODE_W = 16,
    localparam int MANT_W = 10,
    localparam int LG_W = 13,
    localparam int PASS_W = $clog2(PRE_BLK_MAX) + 1,
    localparam int WC_W = CODE_LEN_W + 1,
    localparam int COUNT_W = 17,
    localparam int LEVEL_W = 18,
    localparam int GROUP = 16,
    localparam int GROUPS = CODE_MAX / GROUP,
    localparam int GROUP_W = $clog2(GROUP) + 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the configuration struct is shared by every unit, and the log table
    // reads only the top mantissa bits of a code
    input  cfg_t              i_cfg,
    input  logic [CODE_W-1:0] i_pre_pow,
    input  logic [CODE_W-1:0] i_cons,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [PASS_W-1:0] i_pre_n,
    input  logic              i_noncoh,
    output logic              o_short
);

  typedef enum logic [1:0] {
    COUNT_PRE,
    COUNT_STS,
    COUNT_PULSES,
    COUNT_SEGS
  } count_e;

  logic        [CODE_MAX-1:0]              used;
  logic        [  GROUPS-1:0][GROUP_W-1:0] group_ones;
  logic        [  GROUPS-1:0][GROUP_W-1:0] group_r;
  logic        [    WC_W-1:0]              weight;
  logic        [    WC_W-1:0]              weight_r;
  logic        [ COUNT_W-1:0]              pre_count_r;
  logic        [ COUNT_W-1:0]              sts_count_r;
  logic        [ COUNT_W-1:0]              pulse_count_r;
  logic        [     SEG_W:0]              seg_count_r;

  // shared log of the counts
  count_e                                  count_sel_r;
  logic        [ COUNT_W-1:0]              count;
  logic                                    count_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  CODE_W-1:0]              count_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [         1:0]              count_tag;
  logic        [    LG_W-1:0]              count_lg;
  logic signed [      LG_W:0]              count_lc;
  logic signed [      LG_W:0]              lc_pre_r;
  logic signed [      LG_W:0]              lc_sts_r;
  logic signed [      LG_W:0]              lc_pulses_r;
  logic signed [      LG_W:0]              lc_segs_r;

  // levels per pulse
  logic        [    LG_W-1:0]              lg_pre;
  logic        [    LG_W-1:0]              lg_cons;
  logic        [    LG_W-1:0]              lg_pre_r;
  logic        [    LG_W-1:0]              lg_cons_r;
  logic signed [ LEVEL_W-1:0]              coh_term_r;
  logic signed [ LEVEL_W-1:0]              noncoh_term_r;
  logic signed [ LEVEL_W-1:0]              sts_term_r;
  logic signed [ LEVEL_W-1:0]              pre_level_r;
  logic signed [ LEVEL_W-1:0]              pre_limit_r;
  logic signed [ LEVEL_W-1:0]              sts_level_r;
  logic                                    short_r;

  // code weight, nonzero elements among the first code_len
  always_comb begin
    for (int e = 0; e < CODE_MAX; e++) begin
      used[e] = CODE_LEN_W'(e) < i_cfg.code_len && (i_cfg.code[e] == TERN_PLUS || i_cfg.code[e] == TERN_MINUS);
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_ones[g] = '0;
      for (int e = 0; e < GROUP; e++) begin
        group_ones[g] = group_ones[g] + GROUP_W'(used[g*GROUP+e]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    group_r <= group_ones;
  end

  always_comb begin
    weight = '0;
    for (int g = 0; g < GROUPS; g++) begin
      weight = weight + WC_W'(group_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    weight_r <= weight;
  end

  // pulse counts, 8 * Wc * n for the preamble, S * Np, Np and S for the sts
  always_ff @(posedge i_clk) begin
    pre_count_r   <= (COUNT_W'(weight_r) * COUNT_W'(i_pre_n)) << 3;
    seg_count_r   <= (SEG_W + 1)'(i_cfg.seg_count_m1) + (SEG_W + 1)'(1);
    pulse_count_r <= COUNT_W'({i_cfg.seg_len, 6'd0});
    sts_count_r   <= COUNT_W'(seg_count_r) * pulse_count_r;
  end

  // one count a cycle through a shared pack, each refreshed every four cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_sel_r <= COUNT_PRE;
    end else begin
      count_sel_r <= count_e'(count_sel_r + 2'd1);
    end
  end

  always_comb begin
    case (count_sel_r)
      COUNT_PRE:    count = pre_count_r;
      COUNT_STS:    count = sts_count_r;
      COUNT_PULSES: count = pulse_count_r;
      default:      count = COUNT_W'(seg_count_r);
    endcase
  end

  // LC(x) = LG(pack(1024 * x)) - 64
  cuwb_fp_pack #(
      .IN_W  (COUNT_W + MANT_W),
      .SIDE_W(2)
  ) u_count_pack (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(1'b1),
      .i_value({count, MANT_W'(0)}),
      .i_side (count_sel_r),
      .o_valid(count_valid),
      .o_code (count_code),
      .o_side (count_tag)
  );

  cuwb_fp_log2 u_count_log2 (
      .i_exponent(count_code[CODE_W-1:MANT_W]),
      .i_mant_top(count_code[MANT_W-1:MANT_W-6]),
      .o_log2(count_lg)
  );

  assign count_lc = $signed({1'b0, count_lg}) - $signed((LG_W + 1)'(64));

  always_ff @(posedge i_clk) begin
    if (count_valid) begin
      case (count_e'(count_tag))
        COUNT_PRE:    lc_pre_r <= count_lc;
        COUNT_STS:    lc_sts_r <= count_lc;
        COUNT_PULSES: lc_pulses_r <= count_lc;
        default:      lc_segs_r <= count_lc;
      endcase
    end
  end

  cuwb_fp_log2 u_pre_log2 (
      .i_exponent(i_pre_pow[CODE_W-1:MANT_W]),
      .i_mant_top(i_pre_pow[MANT_W-1:MANT_W-6]),
      .o_log2(lg_pre)
  );

  cuwb_fp_log2 u_cons_log2 (
      .i_exponent(i_cons[CODE_W-1:MANT_W]),
      .i_mant_top(i_cons[MANT_W-1:MANT_W-6]),
      .o_log2(lg_cons)
  );

  // preamble level and its limit
  always_ff @(posedge i_clk) begin
    lg_pre_r    <= lg_pre;
    pre_level_r <= LEVEL_W'(lg_pre_r) - (LEVEL_W'(lc_pre_r) <<< 1);
    pre_limit_r <= pre_level_r - LEVEL_W'({i_cfg.cons_pre, 1'b0});
  end

  // sts level, coherent or non-coherent sum
  always_ff @(posedge i_clk) begin
    coh_term_r    <= LEVEL_W'(lc_sts_r) <<< 1;
    noncoh_term_r <= (LEVEL_W'(lc_pulses_r) <<< 1) + LEVEL_W'(lc_segs_r);
    sts_term_r    <= i_noncoh ? noncoh_term_r : coh_term_r;
    lg_cons_r     <= lg_cons;
    sts_level_r   <= LEVEL_W'(lg_cons_r) - sts_term_r;
    short_r       <= sts_level_r < pre_limit_r;
  end

  assign o_short = short_r;

`ifndef SYNTHESIS
  property p_weight_in_code;
    @(posedge i_clk) disable iff (!i_rst_n)
      $stable(i_cfg.code_len) && $past($stable(i_cfg.code_len)) |-> weight_r <= WC_W'(i_cfg.code_len);
  endproperty
  a_weight_in_code :
  assert property (p_weight_in_code);
`endif

endmodule
