// the acquisition sends no NCO control while the carrier loop is not built,
// so the aligner is proved with its drift load held low
module fe_align_legal
  import cuwb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_confirm,
    input  logic signed [DRIFT_W-1:0] i_drift,
    input  logic        [       15:0] i_drift_ratio,
    input  logic                      i_valid,
    input  logic                      i_blank,
    input  smp_cplx_t                 i_s0,
    input  smp_cplx_t                 i_s1,
    output smp_t                      o_smp,
    output logic signed [ SLIP_W-1:0] o_slip
);

  cuwb_fe_align dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_confirm    (i_confirm),
      .i_drift_valid(1'b0),
      .i_drift      (i_drift),
      .i_drift_ratio(i_drift_ratio),
      .i_valid      (i_valid),
      .i_blank      (i_blank),
      .i_s0         (i_s0),
      .i_s1         (i_s1),
      .o_smp        (o_smp),
      .o_slip       (o_slip)
  );

endmodule
