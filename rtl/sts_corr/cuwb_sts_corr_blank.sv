module cuwb_sts_corr_blank
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
#(
    localparam int ENTRIES = PULSE_SPACING,
    localparam int ENTRY_W = $clog2(PULSE_SPACING)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_last_ready,
    input  logic       [        1:0] i_en,
    input  logic       [ENTRY_W-1:0] i_entry     [2],
    input  logic       [        1:0] i_blank,
    output sts_blank_t               o_blank
);

  logic hold_r;

  logic [1:0] mark_r;
  logic [ENTRY_W-1:0] mark_entry_r[2];
  logic [1:0] late_mark_r;
  logic [ENTRY_W-1:0] late_entry_r[2];

  logic [STS_E_TAPS-1:0] hit_r;
  logic [STS_B_W-1:0] count_r[STS_E_TAPS];

  // Stop counting after the last hand-off, in the same cycle as the energy,
  // so that both results hold until the next arm or abort.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_r <= 1'b0;
    end else if (i_last_ready) begin
      hold_r <= 1'b1;
    end
  end

  // blanked samples
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mark_r      <= '0;
      late_mark_r <= '0;
    end else begin
      mark_r      <= (i_last_ready || hold_r) ? '0 : i_en & i_blank;
      late_mark_r <= mark_r;
    end
  end

  // The extra stage only delays the marks, so that a count moves in the same
  // cycle as the energy of its sample.
  always_ff @(posedge i_clk) begin
    for (int side = 0; side < 2; side++) begin
      mark_entry_r[side] <= i_entry[side];
      late_entry_r[side] <= mark_entry_r[side];
    end
  end

  // target tap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hit_r <= '0;
    end else begin
      for (int tap = 0; tap < STS_E_TAPS; tap++) begin
        hit_r[tap] <= late_mark_r[tap%2] && (late_entry_r[tap%2] == ENTRY_W'(tap / 2));
      end
    end
  end

  // counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '{default: '0};
    end else begin
      for (int tap = 0; tap < STS_E_TAPS; tap++) begin
        if (hit_r[tap]) begin
          count_r[tap] <= count_r[tap] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int tap = 0; tap < STS_E_TAPS; tap++) begin
      o_blank[tap] = count_r[tap];
    end
  end

  // two lanes of eight entries cover the taps
  if (STS_E_TAPS != 2 * ENTRIES) begin : g_size_check
    $error("cuwb_sts_corr_blank needs %0d taps", 2 * ENTRIES);
  end

`ifndef SYNTHESIS
  logic [STS_E_TAPS-1:0] count_full;

  always_comb begin
    for (int tap = 0; tap < STS_E_TAPS; tap++) begin
      count_full[tap] = &count_r[tap];
    end
  end

  a_count_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hit_r & count_full) == '0);

  // every blanked sample of the packet is counted by the last hand-off
  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      mark_r != '0 |-> !i_last_ready [* 3]);
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) hold_r |=> $stable(o_blank));
`endif

endmodule
