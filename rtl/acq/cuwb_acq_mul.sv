module cuwb_acq_mul #(
    parameter  int A_W = 18,
    parameter  int B_W = 19,
    localparam int P_W = A_W + B_W + 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_kill,
    input  logic                  i_start,
    input  logic signed [A_W-1:0] i_a,
    input  logic        [B_W-1:0] i_b,
    output logic                  o_busy,
    output logic                  o_done,
    output logic signed [P_W-1:0] o_prod
);

  localparam int HIGH_W = A_W + 1;
  localparam int COUNT_W = $clog2(B_W + 1);

  logic busy_r;
  logic done_r;
  logic [COUNT_W-1:0] count_r;
  logic signed [A_W-1:0] a_r;
  logic [B_W-1:0] b_r;
  logic signed [HIGH_W-1:0] high_r;
  logic [B_W-1:0] low_r;
  logic signed [HIGH_W:0] sum;

  // one multiplier bit per cycle, lowest first
  assign sum = (HIGH_W + 1)'(high_r) + (b_r[0] ? (HIGH_W + 1)'(a_r) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= COUNT_W'(B_W);
      end else if (busy_r) begin
        count_r <= count_r - 1'b1;
        if (count_r == COUNT_W'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a_r    <= i_a;
      b_r    <= i_b;
      high_r <= '0;
      low_r  <= '0;
    end else if (busy_r) begin
      b_r    <= b_r >> 1;
      high_r <= HIGH_W'(sum >>> 1);
      low_r  <= {sum[0], low_r[B_W-1:1]};
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_prod = {high_r, low_r};

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill) i_start |-> !busy_r);
`endif

endmodule
