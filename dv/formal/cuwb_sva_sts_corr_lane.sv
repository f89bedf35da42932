module cuwb_sva_sts_corr_lane
  import cuwb_pkg::*;
#(
    localparam int ENTRIES = PULSE_SPACING,
    localparam int ENTRY_W = $clog2(PULSE_SPACING)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_clear,
    input logic      [        1:0] i_release,
    input logic                    i_en,
    input logic                    i_bank,
    input logic      [ENTRY_W-1:0] i_entry,
    input smp_cplx_t               i_smp,
    input acc_cplx_t               i_acc      [2][ENTRIES],
    input logic                    i_written  [2][ENTRIES],
    input logic                    i_wr_en,
    input logic                    i_wr_bank,
    input logic      [ENTRY_W-1:0] i_wr_entry
);

  // pulses in the longest segment
  localparam int PULSES = 16384;
  localparam int FULL = SMP_LIMIT * PULSES;

  // 511 for every add written into an entry since it was last emptied
  int bound_r[2][ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bound_r <= '{default: 0};
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (i_release[bank]) begin
          bound_r[bank] <= '{default: 0};
        end
      end
      if (i_wr_en) begin
        bound_r[i_wr_bank][i_wr_entry] <= bound_r[i_wr_bank][i_wr_entry] + SMP_LIMIT;
      end
    end
  end

  function automatic logic in_range(input int value, input int limit);
    in_range = value >= -limit && value <= limit;
  endfunction

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      a_acc_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_written[bank][entry] |-> in_range(int'(i_acc[bank][entry].re), bound_r[bank][entry])
          && in_range(int'(i_acc[bank][entry].im), bound_r[bank][entry]));
    end
    a_release_after_writes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_release[bank] |-> !(i_en && i_bank == 1'(bank)) && !(i_wr_en && i_wr_bank == 1'(bank)));
  end

  // environment of the proof
  a_sample_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en |-> in_range(int'(i_smp.re), SMP_LIMIT) && in_range(int'(i_smp.im), SMP_LIMIT));
  a_segment_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && !i_clear |-> bound_r[i_bank][i_entry] + SMP_LIMIT
      * (1 + int'(i_wr_en && i_wr_bank == i_bank && i_wr_entry == i_entry)) <= FULL);

endmodule
