module cuwb_seg_comb_strong
  import cuwb_pkg::*;
#(
    parameter int COUNT = ACQ_STRONG
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic                  i_valid,
    input  logic      [POW_W-1:0] i_pow,
    input  logic      [TAP_W-1:0] i_tap,
    input  coh_cplx_t             i_val,
    output logic                  o_valid[COUNT],
    output logic      [TAP_W-1:0] o_tap  [COUNT],
    output coh_cplx_t             o_val  [COUNT]
);

  // equal powers rank the lower tap first
  typedef struct packed {
    logic [POW_W-1:0] pow;
    logic [TAP_W-1:0] rank;
    logic [TAP_W-1:0] tap;
    coh_cplx_t val;
  } entry_t;

  logic entry_valid_r[COUNT];
  entry_t entry_r[COUNT];
  logic pass_valid_r[COUNT];
  entry_t pass_r[COUNT];

  logic cand_valid[COUNT];
  entry_t cand[COUNT];
  logic take[COUNT];

  // one compare and swap per position and cycle
  always_comb begin
    for (int position = 0; position < COUNT; position++) begin
      if (position == 0) begin
        cand_valid[position] = i_valid;
        cand[position].pow   = i_pow;
        cand[position].rank  = ~i_tap;
        cand[position].tap   = i_tap;
        cand[position].val   = i_val;
      end else begin
        cand_valid[position] = pass_valid_r[position-1];
        cand[position]       = pass_r[position-1];
      end
      take[position] = cand_valid[position]
        && (!entry_valid_r[position] || ({cand[position].pow, cand[position].rank} > {entry_r[position].pow, entry_r[position].rank}));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      entry_valid_r <= '{default: '0};
      pass_valid_r  <= '{default: '0};
    end else begin
      for (int position = 0; position < COUNT; position++) begin
        if (take[position]) begin
          entry_valid_r[position] <= 1'b1;
          pass_valid_r[position]  <= entry_valid_r[position];
        end else begin
          pass_valid_r[position] <= cand_valid[position];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int position = 0; position < COUNT; position++) begin
      if (take[position]) begin
        entry_r[position] <= cand[position];
        pass_r[position]  <= entry_r[position];
      end else begin
        pass_r[position] <= cand[position];
      end
    end
  end

  always_comb begin
    for (int position = 0; position < COUNT; position++) begin
      o_valid[position] = entry_valid_r[position];
      o_tap[position]   = entry_r[position].tap;
      o_val[position]   = entry_r[position].val;
    end
  end

endmodule
