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

`ifdef CUWB_ASAP7_MACROS
  // tiles of 128 x 64 register-file macros
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int LOW_W = $clog2(MACRO_DEPTH);

  logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_data;
  logic [COLS*MACRO_WIDTH-1:0] wr_data_wide;
  logic [ROW_W-1:0] rd_row_r;
  logic [ROW_W-1:0] wr_row;
  logic [ROW_W-1:0] rd_row;

  assign wr_data_wide = (COLS * MACRO_WIDTH)'(i_wr_data);
  assign wr_row = (ROWS > 1) ? ROW_W'(i_wr_addr >> LOW_W) : '0;
  assign rd_row = (ROWS > 1) ? ROW_W'(i_rd_addr >> LOW_W) : '0;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_rd_en && (rd_row == ROW_W'(row))),
        .wen_in   (i_wr_en && (wr_row == ROW_W'(row))),
        .raddr_in (i_rd_addr[LOW_W-1:0]),
        .waddr_in (i_wr_addr[LOW_W-1:0]),
        .wdata_in (wr_data_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in ({MACRO_WIDTH{1'b1}}),
        .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_row_r <= rd_row;
    end
  end

  assign o_rd_data = WIDTH'(row_data[rd_row_r]);
`else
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
`endif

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
