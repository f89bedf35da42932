module cuwb_fp_prienc #(
    parameter  int WIDTH  = 256,
    parameter  int GROUP  = 16,
    localparam int GROUPS = WIDTH / GROUP,
    localparam int LOW_W  = $clog2(GROUP),
    localparam int HIGH_W = $clog2(GROUPS),
    localparam int IDX_W  = LOW_W + HIGH_W
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_bits,
    output logic             o_valid,
    output logic             o_found,
    output logic [IDX_W-1:0] o_index
);

  logic                         group_valid_r;
  logic [GROUPS-1:0]            group_any_nxt;
  logic [GROUPS-1:0][LOW_W-1:0] group_low_nxt;
  logic [GROUPS-1:0]            group_any_r;
  logic [GROUPS-1:0][LOW_W-1:0] group_low_r;
  logic                         valid_r;
  logic                         found_r;
  logic [ IDX_W-1:0]            index_r;
  logic                         found_nxt;
  logic [ IDX_W-1:0]            index_nxt;

  // lowest set bit per group
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any_nxt[g] = |i_bits[g*GROUP+:GROUP];
      group_low_nxt[g] = '0;
      for (int b = GROUP - 1; b >= 0; b--) begin
        if (i_bits[g*GROUP+b]) begin
          group_low_nxt[g] = LOW_W'(b);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      group_valid_r <= 1'b0;
      valid_r       <= 1'b0;
    end else begin
      group_valid_r <= i_valid;
      valid_r       <= group_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      group_any_r <= group_any_nxt;
      group_low_r <= group_low_nxt;
    end
  end

  // lowest group with a set bit
  always_comb begin
    found_nxt = |group_any_r;
    index_nxt = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any_r[g]) begin
        index_nxt = {HIGH_W'(g), group_low_r[g]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_valid_r) begin
      found_r <= found_nxt;
      index_r <= index_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_found = found_r;
  assign o_index = index_r;

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH == GROUP * GROUPS && GROUP == (1 << LOW_W) && GROUPS == (1 << HIGH_W))
    else $error("priority encoder widths must be powers of two");
  end
`endif

endmodule
