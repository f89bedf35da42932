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
    output coh_cplx_t             o_val  [COUNT],
    output logic      [POW_W-1:0] o_pow  [COUNT]
);

  localparam int KEY_W = POW_W + TAP_W;

  // power above an inverted tap, so equal powers rank the lower tap first
  typedef struct packed {
    logic [KEY_W-1:0] key;
    logic [TAP_W-1:0] tap;
    coh_cplx_t val;
  } entry_t;

  logic input_valid_r;
  entry_t input_r;
  entry_t input_entry;

  logic entry_valid_r[COUNT];
  entry_t entry_r[COUNT];
  logic pass_valid_r[COUNT];
  entry_t pass_r[COUNT];

  logic cand_valid[COUNT];
  entry_t cand[COUNT];
  logic take[COUNT];
  logic take_r[COUNT];

  // above[p][x][y]: the candidate of the next cycle outranks the entry of the
  // next cycle, for take[p-1] = x and take[p] = y in this cycle
  logic above[COUNT][2][2];
  logic above_r[COUNT][2][2];
  logic above_sel[COUNT];

  assign input_entry = '{key: {i_pow, ~i_tap}, tap: i_tap, val: i_val};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      input_valid_r <= 1'b0;
    end else begin
      input_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    input_r <= input_entry;
  end

  always_comb begin
    for (int position = 0; position < COUNT; position++) begin
      if (position == 0) begin
        cand_valid[position] = input_valid_r;
        cand[position]       = input_r;
      end else begin
        cand_valid[position] = pass_valid_r[position-1];
        cand[position]       = pass_r[position-1];
      end
    end
  end

  // The compares for the next cycle run on this cycle's registers for every
  // outcome of the two takes, so the wide compare and the swap sit in
  // different cycles. Position 0 sees its input one cycle late for this.
  always_comb begin
    for (int position = 0; position < COUNT; position++) begin
      if (position == 0) begin
        above[position][0][0] = input_entry.key > entry_r[position].key;
        above[position][0][1] = input_entry.key > cand[position].key;
        above[position][1][0] = above[position][0][0];
        above[position][1][1] = above[position][0][1];
      end else begin
        above[position][0][0] = cand[position-1].key > entry_r[position].key;
        above[position][0][1] = cand[position-1].key > cand[position].key;
        above[position][1][0] = entry_r[position-1].key > entry_r[position].key;
        above[position][1][1] = entry_r[position-1].key > cand[position].key;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    above_r <= above;
  end

  always_comb begin
    for (int position = 0; position < COUNT; position++) begin
      if (position == 0) begin
        above_sel[position] = above_r[position][0][take_r[position]];
      end else begin
        above_sel[position] = above_r[position][take_r[position-1]][take_r[position]];
      end
      take[position] = cand_valid[position] && (!entry_valid_r[position] || above_sel[position]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      entry_valid_r <= '{default: '0};
      pass_valid_r  <= '{default: '0};
      take_r        <= '{default: '0};
    end else begin
      take_r <= take;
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
      o_pow[position]   = entry_r[position].key[KEY_W-1:TAP_W];
    end
  end

`ifndef SYNTHESIS
  logic [COUNT-1:0] above_check;

  always_comb begin
    for (int position = 0; position < COUNT; position++) begin
      above_check[position] = !cand_valid[position] || !entry_valid_r[position]
        || (above_sel[position] == (cand[position].key > entry_r[position].key));
    end
  end

  property p_precomputed_compare;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) &above_check;
  endproperty
  a_precomputed_compare :
  assert property (p_precomputed_compare);
`endif

endmodule
