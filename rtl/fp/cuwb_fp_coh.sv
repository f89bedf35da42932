module cuwb_fp_coh
  import cuwb_sts_corr_pkg::*;
#(
    parameter  int COH_MIN = 192,
    localparam int CODE_W  = 16,
    localparam int MANT_W  = 10,
    localparam int LG_W    = 13,
    localparam int SEL_W   = $clog2(STS_E_TAPS)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_valid,
    input  sts_energy_t             i_energy,
    input  logic        [SEL_W-1:0] i_tap,
    input  logic        [ LG_W-1:0] i_lg_fp,
    output logic                    o_valid,
    output logic                    o_incoherent
);

  logic               energy_valid_r;
  logic [STS_E_W-1:0] energy_r;
  logic [   LG_W-1:0] fp_lg_r;
  logic               code_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the log table reads only the top mantissa bits
  logic [ CODE_W-1:0] code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   LG_W-1:0] code_fp_lg;
  logic [   LG_W-1:0] lg_energy;
  logic               limit_valid_r;
  logic [     LG_W:0] limit_r;
  logic [   LG_W-1:0] limit_fp_lg_r;
  logic               result_valid_r;
  logic               incoherent_r;

  // energy of the first-path tap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      energy_valid_r <= 1'b0;
    end else begin
      energy_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      energy_r <= i_energy[i_tap];
      fp_lg_r  <= i_lg_fp;
    end
  end

  cuwb_fp_pack #(
      .IN_W  (STS_E_W),
      .SIDE_W(LG_W)
  ) u_pack (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(energy_valid_r),
      .i_value(energy_r),
      .i_side (fp_lg_r),
      .o_valid(code_valid),
      .o_code (code),
      .o_side (code_fp_lg)
  );

  cuwb_fp_log2 u_log2 (
      .i_exponent(code[CODE_W-1:MANT_W]),
      .i_mant_top(code[MANT_W-1:MANT_W-6]),
      .o_log2    (lg_energy)
  );

  // first-path level against the energy level plus the margin
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      limit_valid_r  <= 1'b0;
      result_valid_r <= 1'b0;
    end else begin
      limit_valid_r  <= code_valid;
      result_valid_r <= limit_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (code_valid) begin
      limit_r       <= (LG_W + 1)'(lg_energy) + (LG_W + 1)'(COH_MIN);
      limit_fp_lg_r <= code_fp_lg;
    end
    if (limit_valid_r) begin
      incoherent_r <= (LG_W + 1)'(limit_fp_lg_r) < limit_r;
    end
  end

  assign o_valid = result_valid_r;
  assign o_incoherent = incoherent_r;

`ifndef SYNTHESIS
  initial begin
    assert (COH_MIN >= 0 && COH_MIN < (1 << LG_W))
    else $error("COH_MIN out of range");
  end
  property p_one_at_a_time;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> !energy_valid_r && !code_valid && !limit_valid_r;
  endproperty
  property p_energy_exponent;
    @(posedge i_clk) disable iff (!i_rst_n)
      code_valid |-> 32'(code[CODE_W-1:MANT_W]) <= STS_E_W - MANT_W;
  endproperty
  a_one_at_a_time :
  assert property (p_one_at_a_time);
  a_energy_exponent :
  assert property (p_energy_exponent);
`endif

endmodule
