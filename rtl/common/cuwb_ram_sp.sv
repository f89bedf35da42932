module cuwb_ram_sp #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 32,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_wr,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  output logic [WIDTH-1:0]  o_rd_data
);

  // behavioural model; read data one cycle after the address, no read during a write
  logic [WIDTH-1:0] mem [DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_wr) begin
        mem[i_addr] <= i_wr_data;
      end else begin
        rd_data_r <= mem[i_addr];
      end
    end
  end

  assign o_rd_data = rd_data_r;

  // checks
`ifndef SYNTHESIS
  property p_addr_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_range : assert property (p_addr_range);
`endif

endmodule
