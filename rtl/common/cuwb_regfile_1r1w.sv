module cuwb_regfile_1r1w #(
  parameter int DEPTH = 16,
  parameter int WIDTH = 32,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data
);

  // Flops with a combinational read. The read returns the stored word in the
  // same cycle and never the word being written, so a read-modify-write closes
  // in one cycle.
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= i_wr_data;
    end
  end

  assign o_rd_data = mem[i_rd_addr];

  // checks
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2) else $error("register file depth too small");
  end
  property p_wr_addr_range;
    @(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH);
  endproperty
  a_wr_addr_range : assert property (p_wr_addr_range);
`endif

endmodule
