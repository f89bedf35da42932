module cuwb_fe_delay
  import cuwb_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_arm,
    input  logic                                  i_abort,
    input  smp_t                                  i_smp,
    input  seg_state_t                            i_seg_state,
    output smp_t                                  o_smp,
    output logic       [SEG_MAX-1:0][BLANK_W-1:0] o_blanked
);

  localparam int ADDR_W = $clog2(STS_DELAY);
  localparam int WIDTH = $bits(smp_t);
  localparam int OPEN_W = $clog2(STS_DELAY + 1);
  localparam logic [BLANK_W-1:0] BLANK_MAX = '1;

  // delay ram, read two entries ahead of the write
  // The write data comes from a flop, because a port on a macro pin cannot
  // meet hold, and the read runs one entry further ahead to keep the delay at
  // STS_DELAY. The ports stay off in reset and in the cycle after it, while
  // the addresses are not yet defined. The enable flop is random until the
  // first reset edge, so the reset gates it as well.
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr_r;
  logic ram_en_r;
  logic ram_en;
  logic [WIDTH-1:0] wr_data_r;
  logic [WIDTH-1:0] rd_data;
  smp_t delayed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      rd_addr_r <= ADDR_W'(2);
      ram_en_r  <= 1'b0;
    end else begin
      wr_addr_r <= (wr_addr_r == ADDR_W'(STS_DELAY - 1)) ? '0 : wr_addr_r + 1'b1;
      rd_addr_r <= (rd_addr_r == ADDR_W'(STS_DELAY - 1)) ? '0 : rd_addr_r + 1'b1;
      ram_en_r  <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_data_r <= i_smp;
  end

  assign ram_en = ram_en_r && i_rst_n;

  cuwb_ram_1r1w #(
      .DEPTH(STS_DELAY),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_en),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_data_r),
      .i_rd_en  (ram_en),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(rd_data)
  );

  // entries written before arm or after an abort never leave
  logic [OPEN_W-1:0] open_wait_r;
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_wait_r <= '0;
      run_r       <= 1'b0;
    end else if (i_abort) begin
      open_wait_r <= '0;
      run_r       <= 1'b0;
    end else if (i_arm) begin
      open_wait_r <= OPEN_W'(STS_DELAY);
      run_r       <= 1'b1;
    end else if (open_wait_r != '0) begin
      open_wait_r <= open_wait_r - 1'b1;
    end
  end

  always_comb begin
    delayed = smp_t'(rd_data);
    delayed.valid = delayed.valid && run_r && (open_wait_r == '0);
  end

  assign o_smp = delayed;

  // blanked samples per segment
  logic blank_seen_r;
  logic [SEG_MAX-1:0][BLANK_W-1:0] blanked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_seen_r <= 1'b0;
      blanked_r    <= '0;
    end else if (i_arm) begin
      blank_seen_r <= 1'b0;
      blanked_r    <= '0;
    end else begin
      blank_seen_r <= delayed.valid && delayed.blank;
      if (blank_seen_r && i_seg_state.active) begin
        if (blanked_r[i_seg_state.seg] >= BLANK_MAX - 1'b1) begin
          blanked_r[i_seg_state.seg] <= BLANK_MAX;
        end else begin
          blanked_r[i_seg_state.seg] <= blanked_r[i_seg_state.seg] + BLANK_W'(2);
        end
      end
    end
  end

  assign o_blanked = blanked_r;

`ifndef SYNTHESIS
  // checks
  a_addr_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(rd_addr_r) == (32'(wr_addr_r) + 2) % STS_DELAY);
  a_closed_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_smp.valid);
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_addr_r < ADDR_W'(STS_DELAY));
  a_open_wait_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_wait_r <= OPEN_W'(STS_DELAY) && (open_wait_r == '0 || run_r));
`endif

endmodule
