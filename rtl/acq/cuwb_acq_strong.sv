module cuwb_acq_strong
  import cuwb_pkg::*;
#(
    parameter  int COUNT = ACQ_STRONG,
    localparam int ACQ_POW_W = 2 * (BLK_W - 1) + 1,
    localparam int KEY_SHIFT = 15,
    localparam int KEY_W = ACQ_POW_W - KEY_SHIFT
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    input logic i_valid,
    input logic i_first,
    input logic i_last,
    input logic [LAG_W-1:0] i_lag,
    input blk_cplx_t i_val,
    // verilator lint_off UNUSEDSIGNAL
    // the key drops the low bits of the power
    input logic [ACQ_POW_W-1:0] i_pow,
    // verilator lint_on UNUSEDSIGNAL

    input logic i_use_ref,
    input logic i_ref_load,
    input logic i_q_add,

    output logic o_done,
    output blk_cplx_t [COUNT-1:0] o_cap,
    output pre_cplx_t [COUNT-1:0] o_base
);

  typedef struct packed {
    logic valid;
    logic [KEY_W-1:0] key;
    logic [LAG_W-1:0] lag;
    blk_cplx_t val;
  } entry_t;

  entry_t [COUNT-1:0] list_r;
  entry_t [COUNT-1:0] list_nxt;
  logic [COUNT-1:0][LAG_W-1:0] prev_lag_r;
  blk_cplx_t [COUNT-1:0] prev_val_r;
  logic [COUNT-1:0][LAG_W-1:0] ref_lag_r;
  pre_cplx_t [COUNT-1:0] sum_r;
  logic [COUNT-1:0][LAG_W-1:0] cap_lag_r;
  blk_cplx_t [COUNT-1:0] cap_r;
  logic done_r;
  entry_t fresh;
  logic [COUNT-1:0] above;

  // sorted insert, a later lag passes only a strictly lower key
  assign fresh.valid = 1'b1;
  assign fresh.key = i_pow[ACQ_POW_W-1:KEY_SHIFT];
  assign fresh.lag = i_lag;
  assign fresh.val = i_val;

  always_comb begin
    for (int i = 0; i < COUNT; i++) begin
      above[i] = i_first || !list_r[i].valid || (fresh.key > list_r[i].key);
    end
    list_nxt = list_r;
    for (int i = 0; i < COUNT; i++) begin
      if (i_first) begin
        list_nxt[i] = (i == 0) ? fresh : '0;
      end else if (above[i]) begin
        list_nxt[i] = (i == 0 || !above[i-1]) ? fresh : list_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      list_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= i_valid && i_last;
      if (i_valid) begin
        list_r <= list_nxt;
      end
    end
  end

  // values at the capture lags, fixed for the pass from its first lag
  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) begin
      cap_lag_r <= i_use_ref ? ref_lag_r : prev_lag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < COUNT; i++) begin
      if (i_valid && i_lag == (i_first ? (i_use_ref ? ref_lag_r[i] : prev_lag_r[i]) : cap_lag_r[i])) begin
        cap_r[i] <= i_val;
      end
    end
  end

  // previous list, reference lags and running sums
  always_ff @(posedge i_clk) begin
    if (done_r) begin
      for (int i = 0; i < COUNT; i++) begin
        prev_lag_r[i] <= list_r[i].lag;
        prev_val_r[i] <= list_r[i].val;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < COUNT; i++) begin
      if (i_ref_load) begin
        ref_lag_r[i] <= list_r[i].lag;
        sum_r[i].re  <= PRE_W'(list_r[i].val.re);
        sum_r[i].im  <= PRE_W'(list_r[i].val.im);
      end else if (i_q_add) begin
        sum_r[i].re <= sum_r[i].re + PRE_W'(cap_r[i].re);
        sum_r[i].im <= sum_r[i].im + PRE_W'(cap_r[i].im);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < COUNT; i++) begin
      o_base[i].re = i_use_ref ? sum_r[i].re : PRE_W'(prev_val_r[i].re);
      o_base[i].im = i_use_ref ? sum_r[i].im : PRE_W'(prev_val_r[i].im);
    end
  end

  assign o_done = done_r;
  assign o_cap  = cap_r;

`ifndef SYNTHESIS
  a_list_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill)
      done_r |-> list_r[COUNT-1].valid && list_r[0].key >= list_r[COUNT-1].key);
  a_load_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill) (i_ref_load || i_q_add) |-> done_r);
`endif

endmodule
