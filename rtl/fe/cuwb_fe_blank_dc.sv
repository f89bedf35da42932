module cuwb_fe_blank_dc
  import cuwb_pkg::*;
#(
    parameter int Y_W = 11,
    parameter int DC_ACC_W = 25
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic        [    3:0] i_dc_shift,
    input  logic        [    7:0] i_blank_hold,
    input  logic                  i_valid,
    input  logic                  i_sat,
    input  adc_cplx_t             i_s0,
    input  adc_cplx_t             i_s1,
    output logic                  o_valid,
    output logic                  o_blank,
    output logic signed [Y_W-1:0] o_s0_re,
    output logic signed [Y_W-1:0] o_s0_im,
    output logic signed [Y_W-1:0] o_s1_re,
    output logic signed [Y_W-1:0] o_s1_im
);

  localparam int RE = 0;
  localparam int IM = 1;

  // blanking
  logic [7:0] hold_r;
  logic [7:0] hold_nxt;
  logic blank;
  logic blank_valid_r;
  logic blank_r;
  logic signed [ADC_W-1:0] x0_r[2];
  logic signed [ADC_W-1:0] x1_r[2];

  assign blank = i_sat || (hold_r != '0);

  always_comb begin
    hold_nxt = hold_r;
    if (i_clear) begin
      hold_nxt = '0;
    end else if (i_valid) begin
      if (i_sat) begin
        hold_nxt = i_blank_hold;
      end else if (hold_r != '0) begin
        hold_nxt = hold_r - 8'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r        <= '0;
      blank_valid_r <= 1'b0;
    end else begin
      hold_r        <= hold_nxt;
      blank_valid_r <= i_valid && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    blank_r  <= blank;
    x0_r[RE] <= blank ? '0 : i_s0.re;
    x0_r[IM] <= blank ? '0 : i_s0.im;
    x1_r[RE] <= blank ? '0 : i_s1.re;
    x1_r[IM] <= blank ? '0 : i_s1.im;
  end

  // dc removal
  logic [3:0] dc_shift_r;
  logic signed [DC_ACC_W-1:0] acc_r[2];
  logic signed [DC_ACC_W-1:0] acc_nxt[2];
  logic signed [DC_ACC_W-1:0] est[2];
  logic signed [Y_W-1:0] y0_nxt[2];
  logic signed [Y_W-1:0] y1_nxt[2];
  logic dc_valid_r;
  logic dc_blank_r;
  logic signed [Y_W-1:0] y0_r[2];
  logic signed [Y_W-1:0] y1_r[2];

  for (genvar c = 0; c < 2; c++) begin : g_component
    logic signed [DC_ACC_W-1:0] acc_sum;

    assign est[c] = acc_r[c] >>> dc_shift_r;

    assign y0_nxt[c] = Y_W'(4 * Y_W'(x0_r[c]) - Y_W'(est[c]));
    assign y1_nxt[c] = Y_W'(4 * Y_W'(x1_r[c]) - Y_W'(est[c]));

    assign acc_sum = acc_r[c] + DC_ACC_W'(x0_r[c]) * 2 + DC_ACC_W'(x1_r[c]) * 2 - est[c];

    always_comb begin
      acc_nxt[c] = acc_r[c];
      if (i_clear) begin
        acc_nxt[c] = '0;
      end else if (blank_valid_r && !blank_r) begin
        acc_nxt[c] = acc_sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_valid_r <= 1'b0;
    end else begin
      dc_valid_r <= blank_valid_r && !i_clear;
    end
  end

  // The shift comes from a register, one cycle behind the configuration, to
  // keep the configuration port out of the accumulator loop. The active set
  // changes only with arm, which clears the accumulator and the valid.
  always_ff @(posedge i_clk) begin
    dc_shift_r <= i_dc_shift;
  end

  always_ff @(posedge i_clk) begin
    acc_r      <= acc_nxt;
    dc_blank_r <= blank_r;
    for (int c = 0; c < 2; c++) begin
      y0_r[c] <= blank_r ? '0 : y0_nxt[c];
      y1_r[c] <= blank_r ? '0 : y1_nxt[c];
    end
  end

  assign o_valid = dc_valid_r;
  assign o_blank = dc_blank_r;
  assign o_s0_re = y0_r[RE];
  assign o_s0_im = y0_r[IM];
  assign o_s1_re = y1_r[RE];
  assign o_s1_im = y1_r[IM];

`ifndef SYNTHESIS
  // checks
  a_dc_shift_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blank_valid_r |-> dc_shift_r == i_dc_shift);

  for (genvar c = 0; c < 2; c++) begin : g_check
    a_est_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blank_valid_r |-> (est[c] >= -512) && (est[c] <= 509));
    a_y_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dc_valid_r |-> (y0_r[c] >= -1021) && (y0_r[c] <= 1020) && (y1_r[c] >= -1021)
        && (y1_r[c] <= 1020));
  end
`endif

endmodule
