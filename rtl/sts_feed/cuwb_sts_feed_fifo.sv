module cuwb_sts_feed_fifo #(
    parameter  int WIDTH   = 33,
    parameter  int DEPTH   = 16,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_head,
    output logic [COUNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic push;
  logic pop;

  assign push = i_push && !i_clear;
  assign pop  = i_pop && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else if (i_clear) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_head  = mem_r[rd_ptr_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  // checks
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r != COUNT_W'(DEPTH)));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != '0));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == COUNT_W'(DEPTH)) || (PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r)));

  // every word leaves in the order it came in
  int unsigned seq_mem  [DEPTH];
  int unsigned push_seq;
  int unsigned pop_seq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      push_seq <= 0;
      pop_seq  <= 0;
    end else begin
      if (push) begin
        seq_mem[wr_ptr_r] <= push_seq;
        push_seq <= push_seq + 1;
      end
      if (pop) begin
        pop_seq <= pop_seq + 1;
      end
    end
  end

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (seq_mem[rd_ptr_r] == pop_seq));
`endif

endmodule
