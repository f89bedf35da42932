module cuwb_fp_div #(
    parameter  int NUM_W  = 18,
    parameter  int DEN_W  = 13,
    parameter  int QUO_W  = 9,
    localparam int STEP_W = $clog2(QUO_W + 1),
    localparam int REM_W  = DEN_W + QUO_W
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    output logic             o_valid,
    output logic [QUO_W-1:0] o_quo
);

  logic              busy_r;
  logic [STEP_W-1:0] step_r;
  logic              done_r;
  logic [ REM_W-1:0] rem_r;
  logic [ REM_W-1:0] divisor_r;
  logic [ QUO_W-1:0] quo_r;
  logic              fits;

  assign fits = rem_r >= divisor_r;

  // iteration control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= 1'b0;
      step_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= busy_r && step_r == STEP_W'(1);
      if (i_start) begin
        busy_r <= 1'b1;
        step_r <= STEP_W'(QUO_W);
      end else if (busy_r) begin
        busy_r <= step_r != STEP_W'(1);
        step_r <= step_r - STEP_W'(1);
      end
    end
  end

  // restoring division, one quotient bit per cycle
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rem_r     <= REM_W'(i_num);
      divisor_r <= REM_W'(i_den) << (QUO_W - 1);
      quo_r     <= '0;
    end else if (busy_r) begin
      if (fits) begin
        rem_r <= rem_r - divisor_r;
      end
      divisor_r <= divisor_r >> 1;
      quo_r     <= {quo_r[QUO_W-2:0], fits};
    end
  end

  assign o_valid = done_r;
  assign o_quo   = quo_r;

`ifndef SYNTHESIS
  property p_no_restart;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !i_start;
  endproperty
  property p_den_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_den != '0;
  endproperty
  property p_quotient_fits;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (REM_W + 1)'(i_num) < ((REM_W + 1)'(i_den) << QUO_W);
  endproperty
  a_no_restart :
  assert property (p_no_restart);
  a_den_nonzero :
  assert property (p_den_nonzero);
  a_quotient_fits :
  assert property (p_quotient_fits);
`endif

endmodule
