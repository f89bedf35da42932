module cuwb_fe_nbi
  import cuwb_pkg::*;
#(
    parameter int Y_W = 11,
    parameter int TRIG_W = 12
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_valid,
    input  logic                        i_blank,
    input  logic                        i_enable,
    input  logic        [NBI_THR_W-1:0] i_threshold,
    input  logic        [ NBI_MU_W-1:0] i_weight_shift,
    input  logic signed [      Y_W-1:0] i_s0_re,
    input  logic signed [      Y_W-1:0] i_s0_im,
    input  logic signed [      Y_W-1:0] i_s1_re,
    input  logic signed [      Y_W-1:0] i_s1_im,
    input  logic signed [   TRIG_W-1:0] i_cos0,
    input  logic signed [   TRIG_W-1:0] i_sin0,
    input  logic signed [   TRIG_W-1:0] i_cos1,
    input  logic signed [   TRIG_W-1:0] i_sin1,
    output logic                        o_valid,
    output logic                        o_blank,
    output logic signed [      Y_W-1:0] o_s0_re,
    output logic signed [      Y_W-1:0] o_s0_im,
    output logic signed [      Y_W-1:0] o_s1_re,
    output logic signed [      Y_W-1:0] o_s1_im,
    output logic signed [   TRIG_W-1:0] o_cos0,
    output logic signed [   TRIG_W-1:0] o_sin0,
    output logic signed [   TRIG_W-1:0] o_cos1,
    output logic signed [   TRIG_W-1:0] o_sin1,
    output nbi_state_t                  o_state,
    output logic signed [    NCO_W-1:0] o_freq
);

  localparam int LATENCY = 4;

  // detector
  logic start;
  logic signed [NCO_W-1:0] freq;

  cuwb_fe_nbi_det #(
      .Y_W(Y_W)
  ) u_det (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(i_valid),
      .i_blank(i_blank),
      .i_enable(i_enable),
      .i_threshold(i_threshold),
      .i_s0_re(i_s0_re),
      .i_s0_im(i_s0_im),
      .i_s1_re(i_s1_re),
      .i_s1_im(i_s1_im),
      .o_start(start),
      .o_freq(freq)
  );

  // canceller
  logic active;
  logic tracking;

  cuwb_fe_nbi_cancel #(
      .Y_W(Y_W)
  ) u_cancel (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(i_valid),
      .i_blank(i_blank),
      .i_s0_re(i_s0_re),
      .i_s0_im(i_s0_im),
      .i_s1_re(i_s1_re),
      .i_s1_im(i_s1_im),
      .i_start(start),
      .i_freq(freq),
      .i_weight_shift(i_weight_shift),
      .o_valid(o_valid),
      .o_blank(o_blank),
      .o_s0_re(o_s0_re),
      .o_s0_im(o_s0_im),
      .o_s1_re(o_s1_re),
      .o_s1_im(o_s1_im),
      .o_active(active),
      .o_tracking(tracking),
      .o_found(o_freq)
  );

  always_comb begin
    if (!i_enable) begin
      o_state = NBI_OFF;
    end else if (tracking) begin
      o_state = NBI_TRACKING;
    end else if (active) begin
      o_state = NBI_NOTCHING;
    end else begin
      o_state = NBI_SEARCHING;
    end
  end

  // derotation table values follow their pair through the stage
  logic signed [TRIG_W-1:0] trig_r[LATENCY][4];

  always_ff @(posedge i_clk) begin
    trig_r[0] <= '{i_cos0, i_sin0, i_cos1, i_sin1};
    for (int s = 1; s < LATENCY; s++) begin
      trig_r[s] <= trig_r[s-1];
    end
  end

  assign o_cos0 = trig_r[LATENCY-1][0];
  assign o_sin0 = trig_r[LATENCY-1][1];
  assign o_cos1 = trig_r[LATENCY-1][2];
  assign o_sin1 = trig_r[LATENCY-1][3];

`ifndef SYNTHESIS
  // checks
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_valid |-> $past(
      i_valid, LATENCY
  ));
`endif

endmodule
