module cuwb_csr_cfg_check
  import cuwb_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // fields without a start check pass through unread
    input  cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic o_valid
);

  localparam int CODE_LEN_MIN = 31;
  localparam int SYM_CHIPS_MIN = 64;
  localparam int SYM_CHIPS_MAX = 512;
  localparam int SFD_LEN_MIN = 4;
  localparam int SFD_LEN_MAX = 64;
  localparam int SEG_LEN_MIN = 16;
  localparam int SEG_LEN_MAX = 256;
  localparam int SYM_CHIPS_W = CODE_LEN_W + SPREAD_W;
  localparam tern_t TERN_ILLEGAL = 2'b10;

  logic [SYM_CHIPS_W-1:0] sym_chips;
  logic code_ok;
  logic sfd_ok;
  logic pre_ok;
  logic sfd_len_ok;
  logic sts_ok;

  // illegal elements within the used length
  always_comb begin
    code_ok = 1'b1;
    for (int e = 0; e < CODE_MAX; e++) begin
      if (CODE_LEN_W'(e) < i_cfg.code_len && i_cfg.code[e] == TERN_ILLEGAL) begin
        code_ok = 1'b0;
      end
    end
  end

  always_comb begin
    sfd_ok = 1'b1;
    for (int e = 0; e < SFD_MAX; e++) begin
      if (SFD_LEN_W'(e) < i_cfg.sfd_len && i_cfg.sfd_pat[e] == TERN_ILLEGAL) begin
        sfd_ok = 1'b0;
      end
    end
  end

  // field ranges; CODE_LEN cannot exceed 127 in seven bits
  assign sym_chips = SYM_CHIPS_W'(i_cfg.code_len) * SYM_CHIPS_W'(i_cfg.spread);

  assign pre_ok = i_cfg.code_len >= CODE_LEN_W'(CODE_LEN_MIN)
      && i_cfg.spread != '0
      && sym_chips >= SYM_CHIPS_W'(SYM_CHIPS_MIN)
      && sym_chips <= SYM_CHIPS_W'(SYM_CHIPS_MAX);

  assign sfd_len_ok = i_cfg.sfd_len >= SFD_LEN_W'(SFD_LEN_MIN)
      && i_cfg.sfd_len <= SFD_LEN_W'(SFD_LEN_MAX);

  assign sts_ok = i_cfg.seg_len >= SEG_LEN_W'(SEG_LEN_MIN)
      && i_cfg.seg_len <= SEG_LEN_W'(SEG_LEN_MAX)
      && i_cfg.gap[$clog2(
      PULSE_SPACING
  )-1:0] == '0;

  assign o_valid = pre_ok && code_ok && sfd_len_ok && sfd_ok && sts_ok && i_cfg.run_len != '0;

endmodule
