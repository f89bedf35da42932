// Releases reach the unit only for a bank it has handed and not yet taken
// back, as cuwb_seg_comb issues them, so the proof covers legal traffic.
// o_bank leaves through one register so that the filter can read the unit's
// own hand-off without making it a cut point of the proof.
module sts_corr_legal
  import cuwb_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_rst_n,
  input  ctrl_t     i_ctrl,
  input  cfg_t      i_cfg,
  input  smp_t      i_smp,
  input  pulse_t    i_pulse,
  output bank_t     o_bank,
  input  bank_rd_t  i_bank_rd,
  output acc_cplx_t o_bank_rd_data,
  input  bank_rel_t i_bank_rel,
  output logic      o_idle
);
  logic [1:0] legal_r;
  logic [1:0] legal;
  bank_rel_t  bank_rel;
  bank_t      bank;

  always_comb begin
    legal = legal_r;
    if (bank.ready) legal[bank.bank] = 1'b1;
    bank_rel = i_bank_rel;
    bank_rel.release_bank = i_bank_rel.release_bank && legal[i_bank_rel.bank];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.arm || i_ctrl.abort) begin
      legal_r <= '0;
    end else begin
      legal_r <= legal;
      if (bank_rel.release_bank) legal_r[bank_rel.bank] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) o_bank <= bank;

  cuwb_sts_corr dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_ctrl        (i_ctrl),
    .i_cfg         (i_cfg),
    .i_smp         (i_smp),
    .i_pulse       (i_pulse),
    .o_bank        (bank),
    .i_bank_rd     (i_bank_rd),
    .o_bank_rd_data(o_bank_rd_data),
    .i_bank_rel    (bank_rel),
    .o_idle        (o_idle)
  );
endmodule
