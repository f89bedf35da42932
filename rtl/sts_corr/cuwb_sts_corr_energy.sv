module cuwb_sts_corr_energy
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
#(
    localparam int ENTRIES = PULSE_SPACING,
    localparam int ENTRY_W = $clog2(PULSE_SPACING)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_last_ready,
    input  logic        [        1:0] i_en,
    input  logic        [ENTRY_W-1:0] i_entry     [2],
    input  smp_cplx_t                 i_smp       [2],
    output sts_energy_t               o_energy
);

  localparam int PROD_W = 2 * SMP_W;
  localparam int SQ_W = 2 * (SMP_W - 1);
  localparam int POWER_W = SQ_W + 1;
  localparam int LOW_W = 24;
  localparam int HIGH_W = STS_E_W - LOW_W;

  logic hold_r;

  logic signed [PROD_W-1:0] re_prod[2];
  logic signed [PROD_W-1:0] im_prod[2];

  logic [1:0] sq_en_r;
  logic [ENTRY_W-1:0] sq_entry_r[2];
  logic [SQ_W-1:0] sq_re_r[2];
  logic [SQ_W-1:0] sq_im_r[2];

  logic [STS_E_TAPS-1:0] hit_r;
  logic [POWER_W-1:0] power_r[2];

  logic [LOW_W-1:0] low_r[STS_E_TAPS];
  logic [STS_E_TAPS-1:0] carry_r;
  logic [LOW_W-1:0] low_out_r[STS_E_TAPS];
  logic [HIGH_W-1:0] high_r[STS_E_TAPS];

  // Stop taking samples after the last hand-off, so that the result holds
  // until the next arm or abort even if a stray pulse is placed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_r <= 1'b0;
    end else if (i_last_ready) begin
      hold_r <= 1'b1;
    end
  end

  // squares
  always_comb begin
    for (int side = 0; side < 2; side++) begin
      re_prod[side] = i_smp[side].re * i_smp[side].re;
      im_prod[side] = i_smp[side].im * i_smp[side].im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sq_en_r <= '0;
    end else begin
      sq_en_r <= (i_last_ready || hold_r) ? '0 : i_en;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int side = 0; side < 2; side++) begin
      sq_entry_r[side] <= i_entry[side];
      sq_re_r[side]    <= SQ_W'(re_prod[side]);
      sq_im_r[side]    <= SQ_W'(im_prod[side]);
    end
  end

  // sample power and target tap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hit_r <= '0;
    end else begin
      for (int tap = 0; tap < STS_E_TAPS; tap++) begin
        hit_r[tap] <= sq_en_r[tap%2] && (sq_entry_r[tap%2] == ENTRY_W'(tap / 2));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int side = 0; side < 2; side++) begin
      power_r[side] <= POWER_W'(sq_re_r[side]) + POWER_W'(sq_im_r[side]);
    end
  end

  // low part and carry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      low_r   <= '{default: '0};
      carry_r <= '0;
    end else begin
      for (int tap = 0; tap < STS_E_TAPS; tap++) begin
        if (hit_r[tap]) begin
          {carry_r[tap], low_r[tap]} <= (LOW_W + 1)'(low_r[tap]) + (LOW_W + 1)'(power_r[tap%2]);
        end else begin
          carry_r[tap] <= 1'b0;
        end
      end
    end
  end

  // High part. The low part is delayed with it, so that the output is an
  // exact partial sum also in the cycle after a carry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      high_r    <= '{default: '0};
      low_out_r <= '{default: '0};
    end else begin
      for (int tap = 0; tap < STS_E_TAPS; tap++) begin
        high_r[tap]    <= high_r[tap] + HIGH_W'(carry_r[tap]);
        low_out_r[tap] <= low_r[tap];
      end
    end
  end

  always_comb begin
    for (int tap = 0; tap < STS_E_TAPS; tap++) begin
      o_energy[tap] = {high_r[tap], low_out_r[tap]};
    end
  end

  // two lanes of eight entries cover the taps, and the sample power fits the low part
  if (STS_E_TAPS != 2 * ENTRIES || HIGH_W < 1 || POWER_W >= LOW_W) begin : g_size_check
    $error("cuwb_sts_corr_energy needs %0d taps and more than %0d energy bits", 2 * ENTRIES, LOW_W);
  end

`ifndef SYNTHESIS
  localparam logic signed [PROD_W-1:0] SQ_MAX = PROD_W'((1 << SQ_W) - 1);

  logic [1:0] square_fits;
  logic [STS_E_TAPS-1:0] high_full;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      square_fits[side] = (re_prod[side] <= SQ_MAX) && (im_prod[side] <= SQ_MAX);
    end
    for (int tap = 0; tap < STS_E_TAPS; tap++) begin
      high_full[tap] = &high_r[tap];
    end
  end

  a_square_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_en & ~square_fits) == '0);
  a_high_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (carry_r & high_full) == '0);

  // every sample of the packet is summed by the last hand-off
  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      sq_en_r != '0 |-> !i_last_ready [* 3]);
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) hold_r |=> $stable(o_energy));
`endif

endmodule
