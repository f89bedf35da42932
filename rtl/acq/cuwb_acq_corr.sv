module cuwb_acq_corr
  import cuwb_pkg::*;
#(
    parameter  int LANES   = ACQ_LANES,
    localparam int SHIFT_W = $clog2(LANES),
    localparam int ENTRY_W = LAG_W + 1,
    localparam int BATCH_W = ENTRY_W - SHIFT_W,
    localparam int SLOT_W  = CODE_LEN_W + 1,
    localparam int ROT_LAT = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    input logic [CODE_LEN_W-1:0] i_code_len,
    input logic [SPREAD_W-1:0] i_spread,
    input logic [ENTRY_W-1:0] i_sym_smp,
    input tern_t [CODE_MAX-1:0] i_code,

    input logic i_start,
    input logic i_buf,
    input logic i_qual_valid,
    input logic i_qual,
    input logic i_match,

    output logic o_rd_en,
    output logic o_rd_buf,
    output logic [ENTRY_W-1:0] o_rd_start,
    input logic [LANES-1:0][2*FOLD_W-1:0] i_rd_data,
    output logic o_mir_en,
    output logic o_mir_buf,
    output logic [LANES-1:0][2*FOLD_W-1:0] o_mir_data,

    output blk_t o_blk,
    output logic o_busy
);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_MIRROR,
    SEQ_RUN
  } seq_state_e;

  typedef struct packed {
    logic valid;
    logic mirror;
    tern_t code;
    logic first;
    logic last;
    logic [BATCH_W-1:0] batch;
  } req_t;

  localparam int MIRROR_WAIT = 3;

  seq_state_e seq_state_r, seq_state_nxt;
  logic [1:0] wait_r, wait_nxt;
  logic [BATCH_W-1:0] batch_r, batch_nxt;
  logic [SLOT_W-1:0] slot_r, slot_nxt;
  logic [ENTRY_W-1:0] addr_r, addr_nxt;
  logic [ENTRY_W-1:0] base_r, base_nxt;

  logic [SLOT_W-1:0] period;
  logic [BATCH_W-1:0] last_batch;
  logic [ENTRY_W:0] addr_step;

  req_t req_nxt;
  req_t [ROT_LAT+1:0] req_r;
  logic rd_en_nxt;
  logic [ENTRY_W-1:0] rd_start_nxt;
  logic [SHIFT_W-1:0] shift_nxt, shift_r;
  logic [LANES-1:0][2*FOLD_W-1:0] lane_data;
  req_t lane_req;
  logic minus;
  logic zero;

  blk_cplx_t [LANES-1:0] acc_r;
  blk_cplx_t [LANES-1:0] acc_new;
  blk_cplx_t [LANES-1:0] drain_r;
  logic [SHIFT_W:0] drain_cnt_r;
  logic [LAG_W-1:0] drain_lag_r;

  logic pass_qual_r;
  logic qual_kill_r;
  logic lag_left_r;
  logic blk_qual_r;

  // batch period and last batch
  assign period = (i_code_len > CODE_LEN_W'(LANES - 1)) ? SLOT_W'(i_code_len) : SLOT_W'(LANES);
  assign last_batch = BATCH_W'((i_sym_smp + ENTRY_W'(LANES - 1)) >> SHIFT_W) - 1'b1;
  assign addr_step = (ENTRY_W + 1)'(addr_r) + (ENTRY_W + 1)'({i_spread, 1'b0});

  // sequencer
  always_comb begin
    seq_state_nxt = seq_state_r;
    wait_nxt = wait_r;
    batch_nxt = batch_r;
    slot_nxt = slot_r;
    addr_nxt = addr_r;
    base_nxt = base_r;
    req_nxt = '0;
    rd_en_nxt = 1'b0;
    rd_start_nxt = addr_r;
    shift_nxt = addr_r[SHIFT_W-1:0];

    case (seq_state_r)
      SEQ_IDLE: begin
        // the fold never writes the mirror, so row 0 is copied past N through the rotator
        // before the first element is read
        if (i_start) begin
          req_nxt.valid = 1'b1;
          req_nxt.mirror = 1'b1;
          rd_en_nxt = 1'b1;
          rd_start_nxt = '0;
          shift_nxt = SHIFT_W'(0) - i_sym_smp[SHIFT_W-1:0];
          wait_nxt = 2'(MIRROR_WAIT - 1);
          seq_state_nxt = SEQ_MIRROR;
        end
      end

      SEQ_MIRROR: begin
        wait_nxt = wait_r - 1'b1;
        if (wait_r == '0) begin
          batch_nxt = '0;
          slot_nxt = '0;
          addr_nxt = '0;
          base_nxt = '0;
          seq_state_nxt = SEQ_RUN;
        end
      end

      SEQ_RUN: begin
        if (slot_r < SLOT_W'(i_code_len)) begin
          req_nxt.valid = 1'b1;
          req_nxt.code = i_code[slot_r[CODE_LEN_W-1:0]];
          req_nxt.first = (slot_r == '0);
          req_nxt.last = (slot_r == SLOT_W'(i_code_len) - 1'b1);
          req_nxt.batch = batch_r;
          rd_en_nxt = 1'b1;
          addr_nxt = (addr_step >= (ENTRY_W + 1)'(i_sym_smp)) ?
              ENTRY_W'(addr_step - (ENTRY_W + 1)'(i_sym_smp)) : ENTRY_W'(addr_step);
        end
        slot_nxt = slot_r + 1'b1;
        if (batch_r == last_batch && req_nxt.last) begin
          seq_state_nxt = SEQ_IDLE;
        end else if (slot_r == period - 1'b1) begin
          batch_nxt = batch_r + 1'b1;
          slot_nxt  = '0;
          base_nxt  = base_r + ENTRY_W'(LANES);
          addr_nxt  = base_r + ENTRY_W'(LANES);
        end
      end

      default: seq_state_nxt = SEQ_IDLE;
    endcase

    if (i_kill) begin
      seq_state_nxt = SEQ_IDLE;
      req_nxt = '0;
      rd_en_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_state_r <= SEQ_IDLE;
    end else begin
      seq_state_r <= seq_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wait_r <= wait_nxt;
    batch_r <= batch_nxt;
    slot_r <= slot_nxt;
    addr_r <= addr_nxt;
    base_r <= base_nxt;
    o_rd_start <= rd_start_nxt;
    shift_r <= shift_nxt;
    o_rd_buf <= i_buf;
    o_mir_buf <= i_buf;
  end

  // request side band, aligned with the rotator output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_en <= 1'b0;
      req_r   <= '0;
    end else begin
      o_rd_en  <= rd_en_nxt;
      req_r[0] <= req_nxt;
      for (int s = 1; s <= ROT_LAT + 1; s++) begin
        req_r[s] <= i_kill ? '0 : req_r[s-1];
      end
      if (i_kill) begin
        req_r[0] <= '0;
      end
    end
  end

  logic [SHIFT_W-1:0] rot_shift_r;

  always_ff @(posedge i_clk) begin
    rot_shift_r <= shift_r;
  end

  cuwb_acq_rot #(
      .LANES(LANES)
  ) u_rot (
      .i_clk  (i_clk),
      .i_shift(rot_shift_r),
      .i_data (i_rd_data),
      .o_data (lane_data)
  );

  assign lane_req = req_r[ROT_LAT+1];

  // mirror write back
  assign o_mir_en = lane_req.valid && lane_req.mirror;
  assign o_mir_data = lane_data;

  // lanes, one adder each with the subtraction folded into the carry
  assign minus = (lane_req.code == TERN_MINUS);
  assign zero = (lane_req.code != TERN_PLUS) && !minus;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [BLK_W-1:0] re;
      logic [BLK_W-1:0] im;
      re = zero ? '0 : BLK_W'($signed(lane_data[i][2*FOLD_W-1:FOLD_W]));
      im = zero ? '0 : BLK_W'($signed(lane_data[i][FOLD_W-1:0]));
      if (minus) begin
        re = ~re;
        im = ~im;
      end
      acc_new[i].re = (lane_req.first ? '0 : acc_r[i].re) + re + BLK_W'(minus);
      acc_new[i].im = (lane_req.first ? '0 : acc_r[i].im) + im + BLK_W'(minus);
    end
  end

  always_ff @(posedge i_clk) begin
    if (lane_req.valid && !lane_req.mirror) begin
      acc_r <= acc_new;
    end
  end

  // drain, one lag per cycle
  always_ff @(posedge i_clk) begin
    if (lane_req.valid && !lane_req.mirror && lane_req.last) begin
      drain_r <= acc_new;
    end else if (drain_cnt_r != '0) begin
      for (int i = 0; i < LANES - 1; i++) begin
        drain_r[i] <= drain_r[i+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      drain_cnt_r <= '0;
    end else if (lane_req.valid && !lane_req.mirror && lane_req.last) begin
      drain_cnt_r <= (lane_req.batch == last_batch) ?
          (SHIFT_W + 1)'(i_sym_smp - {lane_req.batch, SHIFT_W'(0)}) : (SHIFT_W + 1)'(LANES);
    end else if (drain_cnt_r != '0) begin
      drain_cnt_r <= drain_cnt_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lane_req.valid && !lane_req.mirror && lane_req.last) begin
      drain_lag_r <= LAG_W'({lane_req.batch, SHIFT_W'(0)});
    end else if (drain_cnt_r != '0) begin
      drain_lag_r <= drain_lag_r + 1'b1;
    end
  end

  // qualified flag, fixed before the first lag leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      pass_qual_r <= 1'b0;
      qual_kill_r <= 1'b0;
      lag_left_r  <= 1'b0;
      blk_qual_r  <= 1'b0;
    end else if (i_start) begin
      pass_qual_r <= 1'b0;
      qual_kill_r <= i_match;
      lag_left_r  <= 1'b0;
    end else begin
      if (i_qual_valid) begin
        pass_qual_r <= i_qual;
      end
      if (i_match && !lag_left_r) begin
        qual_kill_r <= 1'b1;
      end
      if (lane_req.valid && !lane_req.mirror && lane_req.last && lane_req.batch == '0) begin
        lag_left_r <= 1'b1;
        blk_qual_r <= pass_qual_r && !qual_kill_r && !i_match;
      end
    end
  end

  always_comb begin
    o_blk = '0;
    o_blk.valid = (drain_cnt_r != '0);
    o_blk.first = o_blk.valid && (drain_lag_r == '0);
    o_blk.last = o_blk.valid && ((LAG_W + 1)'(drain_lag_r) == i_sym_smp - 1'b1);
    o_blk.qualified = o_blk.valid && blk_qual_r;
    o_blk.lag = drain_lag_r;
    o_blk.val = drain_r[0];
  end

  assign o_busy = (seq_state_r != SEQ_IDLE) || (req_r != '0) || (drain_cnt_r != '0);

`ifndef SYNTHESIS
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy;
  endproperty
  property p_drain_done_before_load;
    @(posedge i_clk) disable iff (!i_rst_n)
        (lane_req.valid && !lane_req.mirror && lane_req.last) |-> (drain_cnt_r <= (SHIFT_W + 1)'(1));
  endproperty
  property p_lag_range;
    @(posedge i_clk) disable iff (!i_rst_n) o_blk.valid |-> ((LAG_W + 1)'(o_blk.lag) < i_sym_smp);
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);
  a_drain_done_before_load :
  assert property (p_drain_done_before_load);
  a_lag_range :
  assert property (p_lag_range);
`endif

endmodule
