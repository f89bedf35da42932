module cuwb_fv_sts_corr_lane
  import cuwb_pkg::*;
#(
    localparam int ENTRIES = PULSE_SPACING,
    localparam int ENTRY_W = $clog2(PULSE_SPACING),
    localparam int BOUND_W = ACC_W + 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_clear,
    input logic [        1:0] i_release,
    input logic               i_en,
    input logic               i_bank,
    input logic               i_pol,
    input logic [ENTRY_W-1:0] i_entry,
    input smp_cplx_t          i_smp,
    input logic               i_track_bank,
    input logic [ENTRY_W-1:0] i_track_entry
);

  // pulses in the longest segment
  localparam int PULSES = 16384;

  acc_cplx_t o_acc[2][ENTRIES];
  logic o_written[2][ENTRIES];
  logic o_wr_en;
  logic o_wr_bank;

  cuwb_sts_corr_lane dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_clear),
      .i_release(i_release),
      .i_en     (i_en),
      .i_bank   (i_bank),
      .i_pol    (i_pol),
      .i_entry  (i_entry),
      .i_smp    (i_smp),
      .o_acc    (o_acc),
      .o_written(o_written),
      .o_wr_en  (o_wr_en),
      .o_wr_bank(o_wr_bank)
  );

  // one tracked entry, chosen freely in the first cycle
  logic first_r = 1'b1;
  logic bank_r;
  logic [ENTRY_W-1:0] entry_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (first_r) begin
      bank_r  <= i_track_bank;
      entry_r <= i_track_entry;
    end
  end

  // 511 for every add written into the tracked entry since it was last emptied
  logic read_hit;
  logic write_hit;
  logic release_hit;
  logic signed [BOUND_W-1:0] bound_r;

  assign read_hit = i_en && !i_clear && i_bank == bank_r && i_entry == entry_r;
  assign write_hit = dut.read_en_r && dut.read_bank_r == bank_r && dut.read_entry_r == entry_r;
  assign release_hit = i_release[bank_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || release_hit) begin
      bound_r <= '0;
    end else if (write_hit) begin
      bound_r <= bound_r + BOUND_W'(SMP_LIMIT);
    end
  end

  logic signed [BOUND_W-1:0] acc_re;
  logic signed [BOUND_W-1:0] acc_im;
  logic signed [BOUND_W-1:0] old_re;
  logic signed [BOUND_W-1:0] old_im;
  logic signed [BOUND_W-1:0] smp_re;
  logic signed [BOUND_W-1:0] smp_im;
  logic signed [BOUND_W-1:0] limit;
  logic signed [BOUND_W-1:0] full;

  always_comb begin
    acc_re = BOUND_W'(o_acc[bank_r][entry_r].re);
    acc_im = BOUND_W'(o_acc[bank_r][entry_r].im);
    old_re = BOUND_W'(dut.read_old_r.re);
    old_im = BOUND_W'(dut.read_old_r.im);
    smp_re = BOUND_W'(dut.read_smp_r.re);
    smp_im = BOUND_W'(dut.read_smp_r.im);
    limit  = BOUND_W'(SMP_LIMIT);
    full   = BOUND_W'(SMP_LIMIT * PULSES);
  end

  // environment
  always_comb begin
    assume (!first_r || !i_rst_n);
    assume (i_smp.re >= -SMP_LIMIT && i_smp.re <= SMP_LIMIT);
    assume (i_smp.im >= -SMP_LIMIT && i_smp.im <= SMP_LIMIT);

    // a bank is released only after its last write, and holds at most one segment
    assume (!release_hit || !(i_en && i_bank == bank_r) && !(dut.read_en_r && dut.read_bank_r == bank_r));
    assume (!read_hit || bound_r + (write_hit ? limit : '0) + limit <= full);
  end

  // no wrap at the write
  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (!(write_hit && !i_clear) || dut.sum_re == (ACC_W + 1)'(dut.sum.re));
      assert (!(write_hit && !i_clear) || dut.sum_im == (ACC_W + 1)'(dut.sum.im));
    end
  end

  // inductive invariant |acc| <= 511 x adds
  always_comb begin
    if (!first_r) begin
      assert (bound_r >= 0 && bound_r <= full);
      assert (o_written[bank_r][entry_r] == (bound_r != '0));
      assert (!o_written[bank_r][entry_r] || (acc_re >= -bound_r && acc_re <= bound_r));
      assert (!o_written[bank_r][entry_r] || (acc_im >= -bound_r && acc_im <= bound_r));
      assert (!write_hit || bound_r + limit <= full);
      assert (!write_hit || (old_re >= -bound_r && old_re <= bound_r));
      assert (!write_hit || (old_im >= -bound_r && old_im <= bound_r));
      assert (!dut.read_en_r || (smp_re >= -limit && smp_re <= limit));
      assert (!dut.read_en_r || (smp_im >= -limit && smp_im <= limit));
    end
  end

endmodule
