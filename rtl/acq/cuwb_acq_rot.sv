module cuwb_acq_rot
  import cuwb_pkg::*;
#(
    parameter  int WIDTH   = 2 * FOLD_W,
    parameter  int LANES   = ACQ_LANES,
    localparam int SHIFT_W = $clog2(LANES)
) (
    input  logic                          i_clk,
    input  logic [SHIFT_W-1:0]            i_shift,
    input  logic [  LANES-1:0][WIDTH-1:0] i_data,
    output logic [  LANES-1:0][WIDTH-1:0] o_data
);

  localparam int FINE_W = SHIFT_W / 2;

  logic [LANES-1:0][WIDTH-1:0] coarse_r;
  logic [FINE_W-1:0] fine_r;

  // lane i takes input (i + shift) mod LANES, coarse step first
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      coarse_r[i] <= i_data[SHIFT_W'(i)+{i_shift[SHIFT_W-1:FINE_W], FINE_W'(0)}];
    end
    fine_r <= i_shift[FINE_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      o_data[i] <= coarse_r[SHIFT_W'(i)+SHIFT_W'(fine_r)];
    end
  end

endmodule
