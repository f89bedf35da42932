module cuwb_ram_1r1w #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 32,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data
);

  // behavioural model; read data one cycle after the address, old data on a same-address write
  logic [WIDTH-1:0] mem [DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= i_wr_data;
    end
    if (i_rd_en) begin
      rd_data_r <= mem[i_rd_addr];
    end
  end

  assign o_rd_data = rd_data_r;

  // checks
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2) else $error("ram depth too small");
  end
  property p_wr_addr_range;
    @(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH);
  endproperty
  property p_rd_addr_range;
    @(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH);
  endproperty
  a_wr_addr_range : assert property (p_wr_addr_range);
  a_rd_addr_range : assert property (p_rd_addr_range);
`endif

endmodule
