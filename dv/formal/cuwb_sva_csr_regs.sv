module cuwb_sva_csr_regs
  import cuwb_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_prdata,
    input logic                  i_pready,
    input logic                  i_pslverr,
    input logic                  i_false_det,
    input logic                  i_sfd_timeout,
    input logic                  i_pre_loss,
    input logic [      TS_W-1:0] i_systime
);

  // the unit testbenches compile this checker without the register package
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  localparam int CNT_W = 16;
  localparam addr_t ADDR_SYSTIME_LO = 12'h018;
  localparam addr_t ADDR_SYSTIME_HI = 12'h01C;
  localparam addr_t ADDR_CNT_FALSE_DET = 12'h020;
  localparam addr_t ADDR_CNT_SFD_TO = 12'h024;
  localparam addr_t ADDR_CNT_PRE_LOSS = 12'h028;
  localparam logic [TS_W-1:0] TIME_STEP = TS_W'(128);
  localparam logic [CNT_W-1:0] CNT_FULL = '1;

  // reference time, latch and counters
  logic setup;
  logic access;
  logic running_r;
  logic [TS_W-1:0] time_r;
  logic [7:0] hi_r;
  logic [CNT_W-1:0] false_det_r;
  logic [CNT_W-1:0] sfd_to_r;
  logic [CNT_W-1:0] false_det_nxt;
  logic [CNT_W-1:0] sfd_to_nxt;
  logic [CNT_W-1:0] pre_loss_r;
  logic [CNT_W-1:0] pre_loss_nxt;
  addr_t addr_r;
  logic write_r;
  logic checked_r;
  word_t expect_r;
  logic written;

  assign setup   = i_psel && !i_penable;
  assign access  = i_psel && i_penable;
  assign written = access && i_pready && write_r && !i_pslverr;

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
      running_r   <= 1'b0;
      time_r      <= '0;
      hi_r        <= '0;
      false_det_r <= '0;
      sfd_to_r    <= '0;
      pre_loss_r  <= '0;
      checked_r   <= 1'b0;
    end else begin
      running_r   <= 1'b1;
      time_r      <= time_r + TIME_STEP;
      false_det_r <= false_det_nxt;
      sfd_to_r    <= sfd_to_nxt;
      pre_loss_r  <= pre_loss_nxt;
      if (setup && !i_pwrite && {i_paddr[APB_ADDR_W-1:2], 2'b00} == ADDR_SYSTIME_LO) begin
        hi_r <= time_r[TS_W-1:32];
      end
      if (setup) begin
        addr_r    <= {i_paddr[APB_ADDR_W-1:2], 2'b00};
        write_r   <= i_pwrite;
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
  end

  a_systime :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> i_systime == time_r);
  a_systime_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running_r |=> i_systime == $past(i_systime) + TIME_STEP);
  a_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && i_pready && checked_r |-> i_prdata == expect_r && !i_pslverr);

endmodule
