module cuwb_sts_corr_lane
  import cuwb_pkg::*;
#(
    localparam int ENTRIES = PULSE_SPACING,
    localparam int ENTRY_W = $clog2(PULSE_SPACING)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic      [        1:0] i_release,
    input  logic                    i_en,
    input  logic                    i_bank,
    input  logic                    i_pol,
    input  logic      [ENTRY_W-1:0] i_entry,
    input  smp_cplx_t               i_smp,
    output acc_cplx_t               o_acc    [2][ENTRIES],
    output logic                    o_written[2][ENTRIES],
    output logic                    o_wr_en,
    output logic                    o_wr_bank
);

  localparam int SUM_W = ACC_W + 1;

  acc_cplx_t acc_r[2][ENTRIES];
  logic written_r[2][ENTRIES];

  logic read_en_r;
  logic read_bank_r;
  logic read_pol_r;
  logic [ENTRY_W-1:0] read_entry_r;
  smp_cplx_t read_smp_r;
  acc_cplx_t read_old_r;

  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  acc_cplx_t sum;

  // read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_en_r <= 1'b0;
    end else begin
      read_en_r <= i_en && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    read_bank_r  <= i_bank;
    read_pol_r   <= i_pol;
    read_entry_r <= i_entry;
    read_smp_r   <= i_smp;
    if (written_r[i_bank][i_entry]) begin
      read_old_r <= acc_r[i_bank][i_entry];
    end else begin
      read_old_r <= '0;
    end
  end

  // add or subtract
  always_comb begin
    if (read_pol_r) begin
      sum_re = SUM_W'(read_old_r.re) + SUM_W'(read_smp_r.re);
      sum_im = SUM_W'(read_old_r.im) + SUM_W'(read_smp_r.im);
    end else begin
      sum_re = SUM_W'(read_old_r.re) - SUM_W'(read_smp_r.re);
      sum_im = SUM_W'(read_old_r.im) - SUM_W'(read_smp_r.im);
    end
    sum.re = sum_re[ACC_W-1:0];
    sum.im = sum_im[ACC_W-1:0];
  end

  // write
  always_ff @(posedge i_clk) begin
    if (read_en_r && !i_clear) begin
      acc_r[read_bank_r][read_entry_r] <= sum;
    end
  end

  // written bits, a write wins over a release in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      written_r <= '{default: '0};
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (i_release[bank]) begin
          written_r[bank] <= '{default: '0};
        end
      end
      if (read_en_r) begin
        written_r[read_bank_r][read_entry_r] <= 1'b1;
      end
    end
  end

  assign o_acc = acc_r;
  assign o_written = written_r;
  assign o_wr_en = read_en_r;
  assign o_wr_bank = read_bank_r;

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    read_en_r |-> (sum_re == SUM_W'(sum.re)) && (sum_im == SUM_W'(sum.im));
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);
`endif

endmodule
