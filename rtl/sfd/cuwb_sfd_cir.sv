module cuwb_sfd_cir
  import cuwb_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_kill,
    input  logic                     i_restart,
    input  logic                     i_confirm,
    input  logic    [     LAG_W-1:0] i_peak_lag,
    input  logic                     i_open,
    input  logic                     i_idle,
    input  logic    [       LAG_W:0] i_sym_smp,
    input  blk_t                     i_blk,
    input  cir_rd_t                  i_cir_rd,
    output logic    [APB_DATA_W-1:0] o_cir_rd_data,
    output cir_t                     o_cir,
    output logic                     o_busy
);

  localparam int DEPTH = 1024;
  localparam int WORD_W = 2 * PRE_W;
  localparam int PASS_COUNT_W = $clog2(PRE_BLK_MAX) + 1;
  localparam int OFS_SUM_W = LAG_W + 1;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic write;
    logic [OFS_SUM_W-1:0] addr;
    blk_cplx_t val;
  } beat_t;

  typedef struct packed {
    logic valid;
    logic [LAG_W-1:0] addr;
    pre_cplx_t data;
  } wr_t;

  logic [LAG_W-1:0] peak_tap;
  logic signed [OFS_SUM_W:0] diff_r;
  logic [OFS_SUM_W-1:0] offset_r;
  logic [OFS_SUM_W-1:0] pass_offset_r;

  logic in_pass_r;
  logic write_r;
  logic [PASS_COUNT_W-1:0] pass_count_r;
  logic written_r;
  logic start;
  logic take;

  beat_t s0_r;
  beat_t s1_r;
  beat_t s2_r;
  beat_t s3_r;
  beat_t s4_r;
  logic [2:0] s4_fwd_r;
  pre_cplx_t s4_old_r;
  wr_t s5_r;
  wr_t s6_r;
  pre_cplx_t s7_data_r;
  logic s5_first_r;
  logic s5_last_r;

  logic ram_rd_en;
  logic [LAG_W-1:0] ram_rd_addr;
  logic [WORD_W-1:0] ram_rd_data;

  // tap offset from the confirmed peak lag
  assign peak_tap = pre_peak_tap(i_sym_smp);

  logic [OFS_SUM_W-1:0] diff_wrapped;
  assign diff_wrapped = OFS_SUM_W'(diff_r + $signed({1'b0, i_sym_smp}));

  always_ff @(posedge i_clk) begin
    if (i_confirm) begin
      diff_r <= $signed({2'b00, peak_tap}) - $signed({2'b00, i_peak_lag});
    end
    offset_r <= diff_r[OFS_SUM_W] ? diff_wrapped : OFS_SUM_W'(diff_r);
  end

  // pass admission
  assign start = i_blk.valid && i_blk.first && i_blk.qualified && i_open && !in_pass_r &&
      (pass_count_r < PASS_COUNT_W'(PRE_BLK_MAX));
  assign take = i_blk.valid && (start || in_pass_r) && !i_kill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      in_pass_r <= 1'b0;
    end else if (take) begin
      in_pass_r <= !i_blk.last;
    end
    if (start) begin
      write_r       <= (pass_count_r == '0);
      pass_offset_r <= offset_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_restart) begin
      pass_count_r <= '0;
    end else if (start) begin
      pass_count_r <= pass_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      written_r <= 1'b0;
    end else if (start && !i_kill) begin
      written_r <= 1'b1;
    end
  end

  // address mapping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      s0_r.valid <= 1'b0;
      s1_r.valid <= 1'b0;
      s2_r.valid <= 1'b0;
      s3_r.valid <= 1'b0;
    end else begin
      s0_r.valid <= take;
      s1_r.valid <= s0_r.valid;
      s2_r.valid <= s1_r.valid;
      s3_r.valid <= s2_r.valid;
    end

    s0_r.first <= i_blk.first;
    s0_r.last  <= i_blk.last;
    s0_r.write <= start ? (pass_count_r == '0) : write_r;
    s0_r.addr  <= OFS_SUM_W'(i_blk.lag);
    s0_r.val   <= i_blk.val;

    s1_r.first <= s0_r.first;
    s1_r.last  <= s0_r.last;
    s1_r.write <= s0_r.write;
    s1_r.addr  <= s0_r.addr + pass_offset_r;
    s1_r.val   <= s0_r.val;

    s2_r.first <= s1_r.first;
    s2_r.last  <= s1_r.last;
    s2_r.write <= s1_r.write;
    s2_r.addr  <= (s1_r.addr >= i_sym_smp) ? s1_r.addr - i_sym_smp : s1_r.addr;
    s2_r.val   <= s1_r.val;

    s3_r.first <= s2_r.first;
    s3_r.last  <= s2_r.last;
    s3_r.write <= s2_r.write;
    s3_r.addr  <= s2_r.addr;
    s3_r.val   <= s2_r.val;
  end

  // read port, shared with the readout while idle
  logic rd_req;
  assign rd_req      = i_cir_rd.en && (i_cir_rd.mem == CIR_MEM_PRE) && i_idle;
  assign ram_rd_en   = s2_r.valid || rd_req;
  assign ram_rd_addr = s2_r.valid ? s2_r.addr[LAG_W-1:0] : i_cir_rd.addr;

  // the read misses the writes of the three lags ahead of it, so their sums are forwarded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      s4_r.valid <= 1'b0;
    end else begin
      s4_r.valid <= s3_r.valid;
    end
    s4_r.first  <= s3_r.first;
    s4_r.last   <= s3_r.last;
    s4_r.write  <= s3_r.write;
    s4_r.addr   <= s3_r.addr;
    s4_r.val    <= s3_r.val;
    s4_fwd_r[0] <= s4_r.valid && (s4_r.addr == s3_r.addr);
    s4_fwd_r[1] <= s5_r.valid && (s5_r.addr == s3_r.addr[LAG_W-1:0]);
    s4_fwd_r[2] <= s6_r.valid && (s6_r.addr == s3_r.addr[LAG_W-1:0]);
    s4_old_r    <= ram_rd_data;
  end

  // add or write
  always_ff @(posedge i_clk) begin
    pre_cplx_t old;
    if (s4_fwd_r[0]) begin
      old = s5_r.data;
    end else if (s4_fwd_r[1]) begin
      old = s6_r.data;
    end else if (s4_fwd_r[2]) begin
      old = s7_data_r;
    end else begin
      old = s4_old_r;
    end

    if (!i_rst_n || i_kill) begin
      s5_r.valid <= 1'b0;
      s6_r.valid <= 1'b0;
    end else begin
      s5_r.valid <= s4_r.valid;
      s6_r.valid <= s5_r.valid;
    end
    s5_r.addr <= s4_r.addr[LAG_W-1:0];
    if (s4_r.write) begin
      s5_r.data.re <= PRE_W'(s4_r.val.re);
      s5_r.data.im <= PRE_W'(s4_r.val.im);
    end else begin
      s5_r.data.re <= old.re + PRE_W'(s4_r.val.re);
      s5_r.data.im <= old.im + PRE_W'(s4_r.val.im);
    end
    s5_first_r <= s4_r.first;
    s5_last_r  <= s4_r.last;
    s6_r.addr  <= s5_r.addr;
    s6_r.data  <= s5_r.data;
    s7_data_r  <= s6_r.data;
  end

  cuwb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s5_r.valid),
      .i_wr_addr(s5_r.addr),
      .i_wr_data(s5_r.data),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // power stream
  logic pow_busy;

  cuwb_sfd_pow u_pow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_kill),
      .i_valid(s5_r.valid),
      .i_first(s5_first_r),
      .i_last (s5_last_r),
      .i_addr (s5_r.addr),
      .i_val  (s5_r.data),
      .o_cir  (o_cir),
      .o_busy (pow_busy)
  );

  // readout
  logic rd_ok_r;
  logic rd_imag_r;
  logic [APB_DATA_W-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    pre_cplx_t word;
    if (!i_rst_n) begin
      rd_ok_r <= 1'b0;
    end else begin
      rd_ok_r <= rd_req && written_r && !i_cir_rd.field[1] && ({1'b0, i_cir_rd.addr} < i_sym_smp);
    end
    rd_imag_r <= i_cir_rd.field[0];

    word = ram_rd_data;
    if (!rd_ok_r) begin
      rd_data_r <= '0;
    end else if (rd_imag_r) begin
      rd_data_r <= APB_DATA_W'(word.im);
    end else begin
      rd_data_r <= APB_DATA_W'(word.re);
    end
  end

  assign o_cir_rd_data = rd_data_r;

  assign o_busy = in_pass_r || s0_r.valid || s1_r.valid || s2_r.valid || s3_r.valid ||
      s4_r.valid || s5_r.valid || pow_busy;

`ifndef SYNTHESIS
  property p_no_first_in_pass;
    @(posedge i_clk) disable iff (!i_rst_n) (i_blk.valid && in_pass_r) |-> !i_blk.first;
  endproperty
  property p_lag_in_symbol;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> ({1'b0, i_blk.lag} < i_sym_smp);
  endproperty
  property p_write_in_symbol;
    @(posedge i_clk) disable iff (!i_rst_n) s5_r.valid |-> ({1'b0, s5_r.addr} < i_sym_smp);
  endproperty
  property p_readout_port_free;
    @(posedge i_clk) disable iff (!i_rst_n) rd_req |-> !s2_r.valid;
  endproperty
  property p_pass_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) pass_count_r <= PASS_COUNT_W'(PRE_BLK_MAX);
  endproperty
  a_no_first_in_pass :
  assert property (p_no_first_in_pass);
  a_lag_in_symbol :
  assert property (p_lag_in_symbol);
  a_write_in_symbol :
  assert property (p_write_in_symbol);
  a_readout_port_free :
  assert property (p_readout_port_free);
  a_pass_count_bound :
  assert property (p_pass_count_bound);
`endif

endmodule
