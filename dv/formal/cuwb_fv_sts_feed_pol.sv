module cuwb_fv_sts_feed_pol
  import cuwb_pkg::*;
#(
    localparam int PULSE_W = 10,
    localparam int WORD_W  = PULSE_W - 5
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_arm,
    input logic                     i_abort,
    input logic                     i_flush,
    input logic                     i_tvalid,
    input logic       [ AXIS_W-1:0] i_tdata,
    input logic                     i_tlast,
    input smp_t                     i_smp,
    input sfd_evt_t                 i_sfd_evt,
    input pre_fp_t                  i_pre_fp,
    input logic       [  SEG_W-1:0] i_seg_count_m1,
    input logic       [        1:0] i_seg_len,
    input logic       [PULSE_W-1:0] i_track
);

  // small packets, up to three 512-chip units per segment so that the fifo wraps
  logic [SEG_W-1:0] seg_count_m1_r;
  logic [1:0] seg_len_r;
  logic [PULSE_W-1:0] track_r;
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (first_r) begin
      seg_count_m1_r <= i_seg_count_m1;
      seg_len_r      <= i_seg_len;
      track_r        <= i_track;
    end
  end

  cfg_t cfg;
  ctrl_t ctrl;

  always_comb begin
    cfg              = '0;
    cfg.code_len     = 7'd31;
    cfg.spread       = 5'd4;
    cfg.seg_count_m1 = seg_count_m1_r;
    cfg.seg_len      = SEG_LEN_W'(seg_len_r);
    ctrl.arm         = i_arm;
    ctrl.abort       = i_abort;
    ctrl.flush       = i_flush;
  end

  logic o_tready;
  pulse_t o_pulse;
  seg_state_t o_seg_state;
  feed_evt_t o_evt;

  cuwb_sts_feed dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ctrl     (ctrl),
      .i_cfg      (cfg),
      .i_tvalid   (i_tvalid),
      .o_tready   (o_tready),
      .i_tdata    (i_tdata),
      .i_tlast    (i_tlast),
      .i_smp      (i_smp),
      .i_sfd_evt  (i_sfd_evt),
      .i_pre_fp   (i_pre_fp),
      .o_pulse    (o_pulse),
      .o_seg_state(o_seg_state),
      .o_evt      (o_evt)
  );

  // scoreboard
  logic push;
  logic consume;
  logic [PULSE_W-1:0] pulses;
  logic [WORD_W-1:0] words;
  logic [WORD_W-1:0] pushed_r;
  logic [PULSE_W-1:0] used_r;
  logic mark_r;
  logic abort_r;

  assign push    = dut.push;
  assign consume = dut.consume;
  assign pulses  = PULSE_W'((seg_count_m1_r + 1) * seg_len_r * 64);
  assign words   = WORD_W'((seg_count_m1_r + 1) * seg_len_r * 2);

  always_ff @(posedge i_clk) begin
    abort_r <= i_abort && i_rst_n;
    if (!i_rst_n || i_arm || i_abort) begin
      pushed_r <= '0;
      used_r   <= '0;
    end else begin
      if (push) begin
        pushed_r <= pushed_r + 1'b1;
      end
      if (consume) begin
        used_r <= used_r + 1'b1;
      end
    end
    if (!i_rst_n || i_arm || i_abort) begin
      mark_r <= 1'b0;
    end else if (push && pushed_r == track_r[PULSE_W-1:5]) begin
      mark_r <= i_tdata[track_r[4:0]];
    end
  end

  // environment
  always_comb begin
    assume (!first_r || !i_rst_n);
    assume (seg_len_r != '0);
    assume (track_r < pulses);
    assume (!(i_arm && i_abort));
    assume (!i_arm || o_evt.idle);
    assume (!i_arm || i_flush || (!o_evt.flush_req && !o_evt.draining));

    // one marked polarity per packet, every other bit zero
    assume (!push || (pushed_r == track_r[PULSE_W-1:5] ?
        (i_tdata & ~(AXIS_W'(1) << track_r[4:0])) == '0 : i_tdata == '0));
  end

  // properties
  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (!consume || o_pulse.pol == (used_r == track_r && mark_r));
      assert (!consume || used_r < pulses);
      assert (!o_evt.done || used_r == pulses || abort_r);
      assert (pushed_r <= words);
      assert (!o_pulse.valid || consume);
    end
  end

  // induction strengthening
  localparam int DEPTH = 16;

  // The feed's state values are repeated here, because read_slang cannot
  // reach enum members through the hierarchy. They must follow state_t.
  localparam logic [2:0] WAIT_MATCH = 3'd1;
  localparam logic [2:0] WAIT_FP = 3'd2;
  localparam logic [2:0] BASE = 3'd3;
  localparam logic [2:0] RUN = 3'd4;
  localparam logic [2:0] TAIL = 3'd5;
  localparam logic [2:0] HALT = 3'd6;

  logic run;
  logic [WORD_W-1:0] popped;
  logic [3:0] slot;
  logic [WORD_W-1:0] word;
  logic [AXIS_W-1:0] expect_data;

  assign run = 3'(dut.state_r) == RUN || 3'(dut.state_r) == TAIL;
  assign popped = WORD_W'(used_r >> 5);

  always_comb begin
    if (!first_r) begin
      assert (3'(dut.state_r) <= HALT);
      assert (dut.u_fifo.count_r <= DEPTH);
      assert (4'(dut.u_fifo.wr_ptr_r - dut.u_fifo.rd_ptr_r) == 4'(dut.u_fifo.count_r));
      assert (5'(dut.u_fifo.count_r) == 5'(pushed_r - popped));
      assert (popped <= pushed_r);
      assert (used_r <= pulses);
      assert (!dut.open_r || dut.words_left_r == 13'(words) - 13'(pushed_r));
      assert (!(3'(dut.state_r) inside {WAIT_MATCH, WAIT_FP, BASE}) || used_r == '0);
      assert (!run || dut.bit_r == used_r[4:0]);
      assert (3'(dut.state_r) != RUN || dut.seg_r <= seg_count_m1_r);
      assert (3'(dut.state_r) != RUN || dut.left_r < 15'(seg_len_r * 64));
      assert (3'(dut.state_r) != RUN
          || used_r == PULSE_W'(dut.seg_r * seg_len_r * 64 + seg_len_r * 64 - 1 - dut.left_r));
      assert (3'(dut.state_r) != TAIL || used_r == pulses);
      assert (3'(dut.state_r) != RUN || used_r < pulses);
      assert (!mark_r || pushed_r > track_r[PULSE_W-1:5]);
      for (int entry = 0; entry < DEPTH; entry++) begin
        slot = 4'(entry) - dut.u_fifo.rd_ptr_r;
        word = popped + WORD_W'(slot);
        expect_data = (word == track_r[PULSE_W-1:5] && mark_r) ? AXIS_W'(1) << track_r[4:0] : '0;
        assert (5'(slot) >= 5'(dut.u_fifo.count_r) || dut.u_fifo.mem_r[entry][AXIS_W-1:0] == expect_data);
      end
    end
  end

endmodule
