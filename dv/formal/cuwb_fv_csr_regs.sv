module cuwb_fv_csr_regs
  import cuwb_pkg::*;
  import cuwb_csr_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_psel,
    input logic              i_penable,
    input logic              i_pwrite,
    input addr_t             i_paddr,
    input word_t             i_pwdata,
    input logic       [ 3:0] i_pstrb,
    input logic              i_busy,
    input logic       [ 2:0] i_phase,
    input logic              i_false_det,
    input logic              i_sfd_timeout,
    input logic              i_pre_loss
);

  localparam logic [TS_W-1:0] TIME_STEP = TS_W'(128);
  localparam logic [CNT_W-1:0] CNT_FULL = '1;

  word_t prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic cmd_start;
  logic cmd_abort;
  logic cmd_flush;
  cfg_t prog;
  logic [TS_W-1:0] systime;
  cir_rd_t cir_rd;

  cuwb_csr_regs dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_irq         (irq),
      .o_cmd_start   (cmd_start),
      .o_cmd_abort   (cmd_abort),
      .o_cmd_flush   (cmd_flush),
      .o_prog        (prog),
      .o_systime     (systime),
      .i_busy        (i_busy),
      .i_phase       (phase_t'(i_phase)),
      .i_draining    (1'b0),
      .i_flush_req   (1'b0),
      .i_result_valid(1'b0),
      .i_evt_set     ('0),
      .i_false_det   (i_false_det),
      .i_sfd_timeout (i_sfd_timeout),
      .i_pre_loss    (i_pre_loss),
      .i_res         ('0),
      .o_cir_rd      (cir_rd),
      .i_pre_cir_data('0),
      .i_sts_cir_data('0)
  );

  // apb transfer
  logic first_r = 1'b1;
  logic setup;
  logic access;
  logic hold_r;
  addr_t addr_r;
  logic write_r;
  word_t wdata_r;
  logic [3:0] strb_r;

  assign setup  = i_psel && !i_penable;
  assign access = i_psel && i_penable;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= setup || (access && !pready);
    end
    if (setup) begin
      addr_r  <= {i_paddr[APB_ADDR_W-1:2], 2'b00};
      write_r <= i_pwrite;
      wdata_r <= i_pwdata;
      strb_r  <= i_pstrb;
    end
  end

  // reference time, latch and counters
  logic [TS_W-1:0] time_r;
  logic [7:0] hi_r;
  logic [CNT_W-1:0] false_det_r;
  logic [CNT_W-1:0] false_det_nxt;
  logic [CNT_W-1:0] sfd_to_r;
  logic [CNT_W-1:0] sfd_to_nxt;
  logic [CNT_W-1:0] pre_loss_r;
  logic [CNT_W-1:0] pre_loss_nxt;
  logic written;
  word_t expect_r;
  logic checked_r;

  assign written = access && pready && write_r && !pslverr;

  always_comb begin
    false_det_nxt = written && addr_r == ADDR_CNT_FALSE_DET ? '0 : false_det_r;
    if (i_false_det && false_det_nxt != CNT_FULL) begin
      false_det_nxt = false_det_nxt + 1'b1;
    end
    sfd_to_nxt = written && addr_r == ADDR_CNT_SFD_TO ? '0 : sfd_to_r;
    if (i_sfd_timeout && !i_pre_loss && sfd_to_nxt != CNT_FULL) begin
      sfd_to_nxt = sfd_to_nxt + 1'b1;
    end
    pre_loss_nxt = written && addr_r == ADDR_CNT_PRE_LOSS ? '0 : pre_loss_r;
    if (i_sfd_timeout && i_pre_loss && pre_loss_nxt != CNT_FULL) begin
      pre_loss_nxt = pre_loss_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r      <= '0;
      hi_r        <= '0;
      false_det_r <= '0;
      sfd_to_r    <= '0;
      pre_loss_r  <= '0;
    end else begin
      time_r      <= time_r + TIME_STEP;
      false_det_r <= false_det_nxt;
      sfd_to_r    <= sfd_to_nxt;
      pre_loss_r  <= pre_loss_nxt;
      if (setup && !i_pwrite && i_paddr[APB_ADDR_W-1:2] == ADDR_SYSTIME_LO[APB_ADDR_W-1:2]) begin
        hi_r <= time_r[TS_W-1:32];
      end
    end
  end

  // expected read data, taken in the setup cycle
  always_ff @(posedge i_clk) begin
    if (setup) begin
      checked_r <= !i_pwrite;
      case ({i_paddr[APB_ADDR_W-1:2], 2'b00})
        ADDR_SYSTIME_LO:    expect_r <= time_r[31:0];
        ADDR_SYSTIME_HI:    expect_r <= word_t'(hi_r);
        ADDR_CNT_FALSE_DET: expect_r <= word_t'(false_det_r);
        ADDR_CNT_SFD_TO:    expect_r <= word_t'(sfd_to_r);
        ADDR_CNT_PRE_LOSS:  expect_r <= word_t'(pre_loss_r);
        default:            checked_r <= 1'b0;
      endcase
    end
  end

  // environment
  always_comb begin
    assume (!first_r || !i_rst_n);
    assume (i_rst_n || !i_psel);
    assume (!i_penable || i_psel);
    assume (hold_r || !access);
    assume (!hold_r || (access && i_paddr == addr_r && i_pwrite == write_r && i_pwdata == wdata_r
        && i_pstrb == strb_r));
  end

  // properties
  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (systime == time_r);
      assert (!(access && pready && checked_r) || (prdata == expect_r && !pslverr));
    end
  end

  // induction strengthening
  always_comb begin
    if (!first_r) begin
      assert (dut.tick_lo_full_r == (dut.tick_lo_r == '1));
      assert (dut.systime_hi_r == hi_r);
      assert (dut.cnt_false_det_r == false_det_r);
      assert (dut.cnt_sfd_to_r == sfd_to_r);
      assert (dut.cnt_pre_loss_r == pre_loss_r);
      assert (!dut.pready_r || hold_r);
      assert (!dut.write_r || hold_r);
      assert (dut.wait_r == '0 || hold_r);
      assert (!hold_r || dut.write_addr_r == addr_r);
      assert (!hold_r || dut.write_r == (write_r && !dut.pslverr_r) || dut.wait_r != '0);
      assert (!(hold_r && dut.pready_r && checked_r) || dut.prdata_r == expect_r);
    end
  end

endmodule
