module cuwb_sfd_despread
  import cuwb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic                   i_flush,
    input  logic  [    SIDX_W-1:0] i_grid,
    input  logic  [       LAG_W:0] i_sym_smp,
    input  logic  [CODE_LEN_W-1:0] i_code_len,
    input  logic  [  SPREAD_W-1:0] i_spread,
    input  tern_t [  CODE_MAX-1:0] i_code,
    // verilator lint_off UNUSEDSIGNAL
    // blanked samples arrive as zero, and the aligner fraction is not needed
    input  smp_t                   i_smp,
    // verilator lint_on UNUSEDSIGNAL
    output sym_t                   o_sym
);

  localparam int ACC_SUM_W = SYMV_W;
  localparam int TERM_W = SMP_W + 1;
  localparam logic [SIDX_W-1:0] START_MARGIN = SIDX_W'(128);

  typedef enum logic [1:0] {
    DS_IDLE,
    DS_SEEK,
    DS_WAIT,
    DS_RUN
  } ds_state_e;

  typedef struct packed {
    logic valid;
    logic reached;
    logic [CHIP_W-1:0] chip;
    smp_cplx_t x;
  } in_stage_t;

  typedef struct packed {
    logic valid;
    logic a_first;
    logic a_last;
    logic b_elem;
    logic b_first;
    logic b_last;
    logic [CODE_LEN_W-1:0] elem;
    smp_cplx_t x;
  } pos_stage_t;

  typedef struct packed {
    logic valid;
    logic a_first;
    logic a_last;
    logic b_elem;
    logic b_first;
    logic b_last;
    logic signed [TERM_W-1:0] term_re;
    logic signed [TERM_W-1:0] term_im;
  } term_stage_t;

  ds_state_e state_r;
  ds_state_e state_nxt;

  logic [SIDX_W-1:0] start_r;
  logic [SIDX_W-1:0] start_nxt;
  logic [SIDX_W-1:0] limit_r;
  logic [CHIP_W-1:0] first_chip;

  in_stage_t in_r;
  pos_stage_t pos_r;
  pos_stage_t pos_nxt;
  term_stage_t term_r;

  logic [CODE_LEN_W-1:0] elem_r;
  logic [CODE_LEN_W-1:0] elem_nxt;
  logic [SPREAD_W-1:0] phase_r;
  logic [SPREAD_W-1:0] phase_nxt;
  logic [1:0] prev_chip_r;
  logic [1:0] prev_chip_nxt;

  logic signed [ACC_SUM_W-1:0] acc_re_r;
  logic signed [ACC_SUM_W-1:0] acc_im_r;

  sym_t sym_r;

  logic emit;

  assign first_chip = start_r[SIDX_W-1:1];
  assign emit = term_r.valid && (term_r.a_last || (term_r.b_elem && term_r.b_last));

  // grid search and symbol start
  always_comb begin
    state_nxt = state_r;
    start_nxt = start_r;

    case (state_r)
      DS_SEEK: begin
        if (start_r >= limit_r) begin
          state_nxt = DS_WAIT;
        end else begin
          start_nxt = start_r + SIDX_W'(i_sym_smp);
        end
      end
      DS_WAIT: begin
        if (in_r.valid && in_r.reached) begin
          state_nxt = DS_RUN;
        end
      end
      default: ;
    endcase

    if (emit) begin
      start_nxt = start_r + SIDX_W'(i_sym_smp);
    end

    if (i_start) begin
      state_nxt = DS_SEEK;
      start_nxt = i_grid;
    end
    if (i_flush) begin
      state_nxt = DS_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DS_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    start_r <= start_nxt;
    if (i_start) begin
      limit_r <= {i_smp.chip, 1'b0} + START_MARGIN;
    end
  end

  // The chip index arrives late from the port and hold repair lengthens it
  // further, so the 24-bit compare is made of two 12-bit halves side by side
  // instead of one carry chain.
  localparam int CHIP_HALF_W = CHIP_W / 2;

  logic chip_reached;

  assign chip_reached =
      (i_smp.chip[CHIP_W-1:CHIP_HALF_W] > first_chip[CHIP_W-1:CHIP_HALF_W]) ||
      ((i_smp.chip[CHIP_W-1:CHIP_HALF_W] == first_chip[CHIP_W-1:CHIP_HALF_W]) &&
       (i_smp.chip[CHIP_HALF_W-1:0] >= first_chip[CHIP_HALF_W-1:0]));

  // input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r.valid <= 1'b0;
    end else begin
      in_r.valid <= i_smp.valid && !i_flush;
    end
    in_r.reached <= chip_reached;
    in_r.chip    <= i_smp.chip;
    in_r.x       <= start_r[0] ? i_smp.s1 : i_smp.s0;
  end

  // element position tracking
  logic [CODE_LEN_W-1:0] elem_last_r;
  logic [  SPREAD_W-1:0] phase_last_r;

  always_ff @(posedge i_clk) begin
    elem_last_r  <= i_code_len - 1'b1;
    phase_last_r <= i_spread - 1'b1;
  end

  function automatic logic [CODE_LEN_W+SPREAD_W-1:0] advance(
      input logic [CODE_LEN_W-1:0] elem, input logic [SPREAD_W-1:0] phase,
      input logic [CODE_LEN_W-1:0] elem_last, input logic [SPREAD_W-1:0] phase_last);
    logic [CODE_LEN_W-1:0] elem_next;
    logic [  SPREAD_W-1:0] phase_next;
    if (phase == phase_last) begin
      phase_next = '0;
      elem_next  = (elem == elem_last) ? '0 : elem + 1'b1;
    end else begin
      phase_next = phase + 1'b1;
      elem_next  = elem;
    end
    advance = {elem_next, phase_next};
  endfunction

  always_comb begin
    logic track;
    logic skip;
    logic [1:0] step;
    logic [CODE_LEN_W-1:0] elem_b;
    logic [SPREAD_W-1:0] phase_b;

    track = in_r.valid && ((state_r == DS_RUN) || ((state_r == DS_WAIT) && in_r.reached));

    // the first element is treated as following a virtual chip just before it
    if (state_r == DS_WAIT) begin
      step    = in_r.chip[1:0] - first_chip[1:0] + 2'd1;
      elem_b  = '0;
      phase_b = '0;
    end else begin
      step    = in_r.chip[1:0] - prev_chip_r;
      elem_b  = elem_r;
      phase_b = phase_r;
    end
    skip = (step == 2'd2);

    pos_nxt.valid = track;
    pos_nxt.a_first = skip && (phase_b == '0) && (elem_b == '0);
    pos_nxt.a_last = skip && (phase_b == '0) && (elem_b == elem_last_r);
    if (skip) begin
      {elem_b, phase_b} = advance(elem_b, phase_b, elem_last_r, phase_last_r);
    end
    pos_nxt.b_elem  = (phase_b == '0);
    pos_nxt.b_first = (elem_b == '0);
    pos_nxt.b_last  = (elem_b == elem_last_r);
    pos_nxt.elem    = elem_b;
    pos_nxt.x       = in_r.x;

    elem_nxt        = elem_r;
    phase_nxt       = phase_r;
    prev_chip_nxt   = prev_chip_r;
    if (track) begin
      {elem_nxt, phase_nxt} = advance(elem_b, phase_b, elem_last_r, phase_last_r);
      prev_chip_nxt = in_r.chip[1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r.valid <= 1'b0;
    end else begin
      pos_r.valid <= pos_nxt.valid && !i_flush;
    end
    pos_r.a_first <= pos_nxt.a_first;
    pos_r.a_last  <= pos_nxt.a_last;
    pos_r.b_elem  <= pos_nxt.b_elem;
    pos_r.b_first <= pos_nxt.b_first;
    pos_r.b_last  <= pos_nxt.b_last;
    pos_r.elem    <= pos_nxt.elem;
    pos_r.x       <= pos_nxt.x;
    elem_r        <= elem_nxt;
    phase_r       <= phase_nxt;
    prev_chip_r   <= prev_chip_nxt;
  end

  // code element and sign
  always_ff @(posedge i_clk) begin
    tern_t code;
    code = i_code[pos_r.elem];
    if (!i_rst_n) begin
      term_r.valid <= 1'b0;
    end else begin
      term_r.valid <= pos_r.valid && !i_flush;
    end
    term_r.a_first <= pos_r.a_first;
    term_r.a_last  <= pos_r.a_last;
    term_r.b_elem  <= pos_r.b_elem;
    term_r.b_first <= pos_r.b_first;
    term_r.b_last  <= pos_r.b_last;
    case (code)
      TERN_PLUS: begin
        term_r.term_re <= TERM_W'(pos_r.x.re);
        term_r.term_im <= TERM_W'(pos_r.x.im);
      end
      TERN_MINUS: begin
        term_r.term_re <= -TERM_W'(pos_r.x.re);
        term_r.term_im <= -TERM_W'(pos_r.x.im);
      end
      default: begin
        term_r.term_re <= '0;
        term_r.term_im <= '0;
      end
    endcase
  end

  // symbol accumulation
  always_ff @(posedge i_clk) begin
    logic signed [ACC_SUM_W-1:0] held_re;
    logic signed [ACC_SUM_W-1:0] held_im;
    logic signed [ACC_SUM_W-1:0] sum_re;
    logic signed [ACC_SUM_W-1:0] sum_im;

    held_re = term_r.a_first ? '0 : acc_re_r;
    held_im = term_r.a_first ? '0 : acc_im_r;
    sum_re  = (term_r.b_first ? '0 : held_re) + ACC_SUM_W'(term_r.term_re);
    sum_im  = (term_r.b_first ? '0 : held_im) + ACC_SUM_W'(term_r.term_im);

    if (term_r.valid) begin
      acc_re_r <= term_r.b_elem ? sum_re : held_re;
      acc_im_r <= term_r.b_elem ? sum_im : held_im;
    end

    if (!i_rst_n) begin
      sym_r.valid <= 1'b0;
    end else begin
      sym_r.valid <= emit && !i_flush;
    end
    sym_r.start  <= start_r;
    sym_r.val.re <= term_r.a_last ? held_re : sum_re;
    sym_r.val.im <= term_r.a_last ? held_im : sum_im;
  end

  assign o_sym = sym_r;

`ifndef SYNTHESIS
  property p_step_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
      (in_r.valid && (state_r == DS_RUN)) |-> ((in_r.chip[1:0] - prev_chip_r) inside {2'd1, 2'd2});
  endproperty
  property p_first_chip_in_time;
    @(posedge i_clk) disable iff (!i_rst_n)
      (in_r.valid && in_r.reached && (state_r == DS_WAIT)) |-> (in_r.chip <= first_chip + 1'b1);
  endproperty
  a_step_legal :
  assert property (p_step_legal);
  a_first_chip_in_time :
  assert property (p_first_chip_in_time);
`endif

endmodule
