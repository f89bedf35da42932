typedef enum int {
  END_RESULT,
  END_NO_FP,
  END_RX_TIMEOUT,
  END_UNDERRUN,
  END_TLAST_EARLY,
  END_TLAST_LATE,
  END_ADC_GAP,
  END_ABORT_ACQ,
  END_ABORT_SFD,
  END_ABORT_STS,
  END_ABORT_RESULT,
  END_RESET_ACQ,
  END_RESET_SFD,
  END_RESET_STS,
  END_RESET_RESULT
} packet_end_e;

// The bins are read from the coverage data file by make coverage, because
// get_coverage() returns zero in Verilator.
class tb_coverage;
  localparam int GAP_MAX = 32'h000F_FFF8;

  int code_len;
  int symbol_chips;
  int seg_len;
  int gap;
  int seg_count;
  int sfd_len;
  packet_end_e packet_end;
  int fp_tap;
  int flag;
  int segment;
  int aligner;
  bit event_seen;

  covergroup cg_config;
    code: coverpoint code_len {
      bins shortest = {31};
      bins longest = {127};
    }
    symbol: coverpoint symbol_chips {
      bins shortest = {64};
      bins longest = {512};
    }
    segment_length: coverpoint seg_len {
      bins shortest = {16};
      bins longest = {256};
    }
    segment_gap: coverpoint gap {
      bins shortest = {0};
      bins longest = {GAP_MAX};
    }
    segments: coverpoint seg_count {
      bins one = {1};
      bins four = {4};
    }
    sfd: coverpoint sfd_len {
      bins shortest = {4};
      bins longest = {64};
    }
  endgroup

  covergroup cg_end;
    ending: coverpoint packet_end {
      bins result = {END_RESULT};
      bins no_first_path = {END_NO_FP};
      bins rx_timeout = {END_RX_TIMEOUT};
      bins underrun = {END_UNDERRUN};
      bins tlast_early = {END_TLAST_EARLY};
      bins tlast_late = {END_TLAST_LATE};
      bins adc_gap = {END_ADC_GAP};
      bins abort_acq = {END_ABORT_ACQ};
      bins abort_sfd = {END_ABORT_SFD};
      bins abort_sts = {END_ABORT_STS};
      bins abort_result = {END_ABORT_RESULT};
      bins reset_acq = {END_RESET_ACQ};
      bins reset_sfd = {END_RESET_SFD};
      bins reset_sts = {END_RESET_STS};
      bins reset_result = {END_RESET_RESULT};
    }
  endgroup

  covergroup cg_first_path;
    tap: coverpoint fp_tap {
      bins first = {0};
      bins last = {255};
    }
  endgroup

  // flags of RES_FLAGS and events that do not end a packet
  covergroup cg_flag;
    seen: coverpoint flag {
      bins inconsistent = {0};
      bins noncoherent = {1};
      bins sfd_timeout = {2};
      bins interferer = {3};
      bins cir_read_busy = {4};
      bins coherence_only = {5};
      bins blanking_only = {6};
    }
  endgroup

  covergroup cg_blank;
    blanked: coverpoint segment {
      bins segment0 = {0};
      bins segment1 = {1};
      bins segment2 = {2};
      bins segment3 = {3};
    }
  endgroup

  covergroup cg_aligner;
    slip: coverpoint aligner {
      bins drop = {0};
      bins insert = {1};
    }
  endgroup

  function new();
    cg_config = new();
    cg_end = new();
    cg_first_path = new();
    cg_flag = new();
    cg_blank = new();
    cg_aligner = new();
  endfunction

  function void configuration(int unsigned pre_cfg, int unsigned sfd_cfg, int unsigned sts_cfg, int unsigned sts_gap);
    code_len = int'(pre_cfg & 32'h7F);
    symbol_chips = code_len * int'((pre_cfg >> 8) & 32'h1F);
    sfd_len = int'(sfd_cfg & 32'h7F);
    seg_count = int'(sts_cfg & 32'h3) + 1;
    seg_len = int'((sts_cfg >> 8) & 32'h1FF);
    gap = int'(sts_gap);
    cg_config.sample();
  endfunction

  function void ended(packet_end_e kind);
    packet_end = kind;
    cg_end.sample();
  endfunction

  function void flagged(int kind);
    flag = kind;
    cg_flag.sample();
  endfunction

  // one packet's result registers, RES_FLAGS first
  function void result(int unsigned values[17]);
    int slip = int'(signed'(8'(values[7] >> 8)));
    int nbi_state = int'((values[16] >> 24) & 32'h3);

    // notching or tracking in RES_NBI
    if (nbi_state >= 2) flagged(3);
    if ((values[0] & 32'h1) == 0) return;
    fp_tap = int'(values[3] & 32'hFF);
    cg_first_path.sample();
    if ((values[0] & 32'h4) != 0) flagged(0);
    if ((values[0] & 32'h8) != 0) flagged(1);
    for (int s = 0; s < 4; s++)
      if ((values[12 + s] & 32'h3_FFFF) != 0) begin
        segment = s;
        cg_blank.sample();
      end
    if (slip != 0) begin
      aligner = slip < 0 ? 0 : 1;
      cg_aligner.sample();
    end
  endfunction
endclass
