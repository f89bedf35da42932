module cuwb_fe_nbi_acc #(
    parameter int TERM_W = 24,
    parameter int SUM_W  = 35,
    parameter int LOW_W  = 20
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_valid,
    input  logic                     i_first,
    input  logic                     i_last,
    input  logic signed [TERM_W-1:0] i_term,
    output logic                     o_valid,
    output logic signed [ SUM_W-1:0] o_sum
);

  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int TERM_HIGH_W = TERM_W - LOW_W;

  // the sum is split into a low part with a registered carry and a high part one cycle later,
  // so no add is wider than LOW_W + 1 bits

  // low part
  logic step_r;
  logic first_r;
  logic last_r;
  logic [LOW_W-1:0] low_r;
  logic carry_r;
  logic signed [TERM_HIGH_W-1:0] term_high_r;
  logic [LOW_W:0] low_sum;

  assign low_sum = {1'b0, (i_first ? LOW_W'(0) : low_r)} + {1'b0, i_term[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r  <= 1'b0;
      first_r <= 1'b0;
      last_r  <= 1'b0;
    end else if (i_clear) begin
      step_r  <= 1'b0;
      first_r <= 1'b0;
      last_r  <= 1'b0;
    end else begin
      step_r  <= i_valid;
      first_r <= i_valid && i_first;
      last_r  <= i_valid && i_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      low_r       <= low_sum[LOW_W-1:0];
      carry_r     <= low_sum[LOW_W];
      term_high_r <= i_term[TERM_W-1:LOW_W];
    end
  end

  // high part
  logic signed [HIGH_W-1:0] high_r;
  logic signed [HIGH_W-1:0] high_sum;
  logic valid_r;
  logic signed [SUM_W-1:0] sum_r;

  assign high_sum = (first_r ? HIGH_W'(0) : high_r) + HIGH_W'(term_high_r) + HIGH_W'(carry_r);

  always_ff @(posedge i_clk) begin
    if (step_r) begin
      high_r <= high_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= last_r && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (last_r) begin
      sum_r <= {high_sum, low_r};
    end
  end

  assign o_valid = valid_r;
  assign o_sum   = sum_r;

`ifndef SYNTHESIS
  // checks
  a_first_and_last_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_first || i_last) |-> i_valid);
`endif

endmodule
