module cuwb_seg_comb
  import cuwb_pkg::*;
  import cuwb_seg_comb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only arm, abort and rel_frac are used here
    input  ctrl_t                      i_ctrl,
    input  cfg_t                       i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  bank_t                      i_bank,
    output bank_rd_t                   o_bank_rd,
    input  acc_cplx_t                  i_bank_rd_data,
    output bank_rel_t                  o_bank_rel,
    input  cir_rd_t                    i_cir_rd,
    output logic      [APB_DATA_W-1:0] o_cir_rd_data,
    output cir_t                       o_cir,
    output comb_res_t                  o_res
);

  localparam int COUNT_W = TAP_W + 1;

  localparam logic signed [ROT_W-1:0] ROT_UNIT = ROT_W'(1 << ROT_SHIFT);

  typedef enum logic [2:0] {
    S_IDLE,
    S_WAIT,
    S_LIST,
    S_ANGLE,
    S_PASS,
    S_DRAIN
  } state_t;

  logic clear;

  state_t state_r;
  state_t state_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic bank_r;
  logic [SEG_W-1:0] seg_r;
  logic last_seg_r;
  logic copy_r;
  logic signed [ROT_W-1:0] rot_re_r;
  logic signed [ROT_W-1:0] rot_im_r;
  logic [SEG_MAX-1:0][PHASE_W-1:0] phase_r;
  logic [SEG_MAX-1:0] reliable_r;
  logic noncoh_r;

  token_t issue;
  token_t token_r[TOKEN_STAGES];

  logic list_valid[STRONG];
  logic [TAP_W-1:0] list_tap[STRONG];

  coh_cplx_t coh_new;
  logic [NC_W-1:0] nc_new;
  logic [POW_W-1:0] pow;
  logic [NC_W-1:0] nc_power;

  logic rel_valid;
  logic rel_reliable;

  logic angle_valid;
  logic [PHASE_W-1:0] angle_phase;
  logic signed [ROT_W-1:0] angle_rot_re;
  logic signed [ROT_W-1:0] angle_rot_im;

  logic ram_wr_en;
  logic [TAP_W-1:0] ram_wr_addr;
  word_t ram_wr_data;
  logic ram_rd_en;
  logic [TAP_W-1:0] ram_rd_addr;
  word_t ram_rd_data;

  logic readout;
  logic readout_r;
  logic [1:0] readout_field_r;
  logic [APB_DATA_W-1:0] readout_data_r;

  bank_rel_t release_r;
  logic done_r;

  if (AT_OLD < 0) begin : g_latency_check
    $error("cuwb_seg_comb needs BANK_RD_LAT of at least 1");
  end

  assign clear = i_ctrl.arm || i_ctrl.abort;

  // sequencer
  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    issue     = '0;

    unique case (state_r)
      S_IDLE: begin
      end

      S_WAIT: begin
        count_nxt = '0;
        if (i_bank.ready) begin
          state_nxt = (i_bank.seg == '0) ? S_PASS : S_LIST;
        end
      end

      S_LIST: begin
        issue.valid = 1'b1;
        issue.list  = 1'b1;
        issue.index = count_r[STRONG_W-1:0];
        issue.tap   = list_tap[count_r[STRONG_W-1:0]];
        issue.last  = count_r == COUNT_W'(STRONG - 1);
        count_nxt   = count_r + 1'b1;
        if (issue.last) begin
          state_nxt = S_ANGLE;
        end
      end

      S_ANGLE: begin
        count_nxt = '0;
        if (angle_valid) begin
          state_nxt = S_PASS;
        end
      end

      S_PASS: begin
        issue.valid = 1'b1;
        issue.tap   = count_r[TAP_W-1:0];
        issue.last  = count_r == COUNT_W'(NTAP - 1);
        count_nxt   = count_r + 1'b1;
        if (issue.last) begin
          state_nxt = S_DRAIN;
        end
      end

      S_DRAIN: begin
        if (token_r[AT_POWER].valid && !token_r[AT_POWER].list && token_r[AT_POWER].last) begin
          state_nxt = last_seg_r ? S_IDLE : S_WAIT;
        end
      end

      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.abort) begin
      state_r <= S_IDLE;
      count_r <= '0;
    end else if (i_ctrl.arm) begin
      state_r <= S_WAIT;
      count_r <= '0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      phase_r <= '0;
    end else if ((state_r == S_ANGLE) && angle_valid) begin
      phase_r[seg_r] <= angle_phase;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r     <= 1'b0;
      seg_r      <= '0;
      last_seg_r <= 1'b0;
      copy_r     <= 1'b0;
    end else if ((state_r == S_WAIT) && i_bank.ready) begin
      bank_r     <= i_bank.bank;
      seg_r      <= i_bank.seg;
      last_seg_r <= i_bank.last_seg;
      copy_r     <= i_bank.seg == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == S_WAIT) && i_bank.ready) begin
      rot_re_r <= ROT_UNIT;
      rot_im_r <= '0;
    end else if ((state_r == S_ANGLE) && angle_valid) begin
      rot_re_r <= angle_rot_re;
      rot_im_r <= angle_rot_im;
    end
  end

  // token pipeline, stage 0 is the bank read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      token_r <= '{default: '0};
    end else begin
      token_r[0] <= issue;
      for (int stage = 1; stage < TOKEN_STAGES; stage++) begin
        token_r[stage] <= token_r[stage-1];
      end
    end
  end

  assign o_bank_rd.en   = token_r[0].valid;
  assign o_bank_rd.bank = bank_r;
  assign o_bank_rd.tap  = token_r[0].tap;

  // products, sums, powers, list, phase and reliability
  cuwb_seg_comb_dp u_dp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (clear),
      .i_rel_frac    (i_cfg.rel_frac),
      .i_token       (token_r),
      .i_copy        (copy_r),
      .i_rot_re      (rot_re_r),
      .i_rot_im      (rot_im_r),
      .i_list_clear  ((state_r == S_PASS) && (count_r == '0)),
      .i_bank_rd_data(i_bank_rd_data),
      .i_ram_rd_data (ram_rd_data),
      .o_coh_new     (coh_new),
      .o_nc_new      (nc_new),
      .o_pow         (pow),
      .o_nc_power    (nc_power),
      .o_list_valid  (list_valid),
      .o_list_tap    (list_tap),
      .o_angle_valid (angle_valid),
      .o_angle_phase (angle_phase),
      .o_angle_rot_re(angle_rot_re),
      .o_angle_rot_im(angle_rot_im),
      .o_rel_valid   (rel_valid),
      .o_rel_reliable(rel_reliable)
  );

  // combined cir memory
  always_comb begin
    ram_wr_en = token_r[AT_SUM].valid && !token_r[AT_SUM].list;
    ram_wr_addr = token_r[AT_SUM].tap;
    ram_wr_data.coh = coh_new;
    ram_wr_data.nc = nc_new;
    readout          = i_cir_rd.en && (i_cir_rd.mem == CIR_MEM_STS) && (state_r == S_IDLE)
      && (i_cir_rd.addr[LAG_W-1:TAP_W] == '0);
    if (token_r[AT_OLD].valid && !token_r[AT_OLD].list) begin
      ram_rd_en   = 1'b1;
      ram_rd_addr = token_r[AT_OLD].tap;
    end else begin
      ram_rd_en   = readout;
      ram_rd_addr = i_cir_rd.addr[TAP_W-1:0];
    end
  end

  cuwb_ram_1r1w #(
      .DEPTH(NTAP),
      .WIDTH($bits(word_t))
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      reliable_r <= '0;
      noncoh_r   <= 1'b0;
    end else if ((state_r == S_WAIT) && i_bank.ready && (i_bank.seg == '0)) begin
      reliable_r[0] <= 1'b1;
    end else if (rel_valid) begin
      reliable_r[seg_r] <= rel_reliable;
      noncoh_r          <= noncoh_r || !rel_reliable;
    end
  end

  // final stream
  always_comb begin
    o_cir.valid = token_r[AT_POWER].valid && !token_r[AT_POWER].list && last_seg_r;
    o_cir.first = token_r[AT_POWER].tap == '0;
    o_cir.last  = token_r[AT_POWER].last;
    o_cir.addr  = LAG_W'(token_r[AT_POWER].tap);
    o_cir.pow   = noncoh_r ? POW_W'(nc_power) : pow;
  end

  // release and result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      release_r <= '0;
      done_r    <= 1'b0;
    end else begin
      release_r.release_bank <= token_r[AT_DATA].valid && !token_r[AT_DATA].list && token_r[AT_DATA].last;
      release_r.bank <= bank_r;
      done_r <= o_cir.valid && o_cir.last;
    end
  end

  assign o_bank_rel     = release_r;

  assign o_res.done     = done_r;
  assign o_res.noncoh   = noncoh_r;
  assign o_res.phase    = phase_r;
  assign o_res.reliable = reliable_r;
  assign o_res.idle     = state_r == S_IDLE;

  // readout
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_r <= 1'b0;
    end else begin
      readout_r <= readout;
    end
  end

  always_ff @(posedge i_clk) begin
    readout_field_r <= i_cir_rd.field;
    if (!readout_r) begin
      readout_data_r <= '0;
    end else begin
      unique case (readout_field_r)
        2'd0: readout_data_r <= APB_DATA_W'(ram_rd_data.coh.re);
        2'd1: readout_data_r <= APB_DATA_W'(ram_rd_data.coh.im);
        2'd2: readout_data_r <= ram_rd_data.nc[APB_DATA_W-1:0];
        default: readout_data_r <= APB_DATA_W'(ram_rd_data.nc[NC_W-1:APB_DATA_W]);
      endcase
    end
  end

  assign o_cir_rd_data = readout_data_r;

`ifndef SYNTHESIS
  logic list_full;

  always_comb begin
    list_full = 1'b1;
    for (int position = 0; position < STRONG; position++) begin
      list_full = list_full && list_valid[position];
    end
  end

  property p_ready_when_waiting;
    @(posedge i_clk) disable iff (!i_rst_n || clear) i_bank.ready |-> state_r == S_WAIT;
  endproperty
  a_ready_when_waiting :
  assert property (p_ready_when_waiting);

  property p_list_full;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == S_LIST |-> list_full;
  endproperty
  a_list_full :
  assert property (p_list_full);

  property p_read_in_pass;
    @(posedge i_clk) disable iff (!i_rst_n || clear) o_bank_rd.en |-> (state_r != S_IDLE) && (state_r != S_WAIT);
  endproperty
  a_read_in_pass :
  assert property (p_read_in_pass);

  property p_release_once;
    @(posedge i_clk) disable iff (!i_rst_n || clear) o_bank_rel.release_bank |=> !o_bank_rel.release_bank;
  endproperty
  a_release_once :
  assert property (p_release_once);

  property p_abort_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_ctrl.abort |=> o_res.idle;
  endproperty
  a_abort_idle :
  assert property (p_abort_idle);
`endif

endmodule
