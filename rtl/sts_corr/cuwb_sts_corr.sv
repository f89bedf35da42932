module cuwb_sts_corr
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
#(
    parameter int LANES = STS_LANES
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // flush, most of the configuration, the high chip bits and the first mark are not needed
    input  ctrl_t       i_ctrl,
    input  cfg_t        i_cfg,
    input  smp_t        i_smp,
    input  pulse_t      i_pulse,
    output bank_t       o_bank,
    // reads have no side effect, so the enable is not needed
    input  bank_rd_t    i_bank_rd,
    // verilator lint_on UNUSEDSIGNAL
    output acc_cplx_t   o_bank_rd_data,
    input  bank_rel_t   i_bank_rel,
    output sts_energy_t o_energy,
    output sts_blank_t  o_blank,
    output logic        o_idle
);

  localparam int SLOTS = LANES / 2;
  localparam int ENTRIES = PULSE_SPACING;
  localparam int ENTRY_W = $clog2(PULSE_SPACING);
  localparam int SLOT_W = $clog2(SLOTS);

  typedef struct packed {
    logic valid;
    logic pol;
    logic [SEG_W-1:0] seg;
    logic last;
  } slot_t;

  typedef struct packed {
    logic valid;
    logic bank;
    logic [SEG_W-1:0] seg;
    logic last_seg;
  } handoff_t;

  logic clear;

  logic in_valid_r;
  logic [ENTRY_W-1:0] in_chip_r;
  smp_cplx_t in_s0_r;
  smp_cplx_t in_s1_r;
  logic in_blank_r;
  logic in_pulse_r;
  logic in_pol_r;
  logic [SEG_W-1:0] in_seg_r;
  logic in_last_r;
  logic in_odd_r;

  logic armed_r;
  logic grid_r;
  logic parity_r;
  logic [ENTRY_W-1:0] phase_r;
  logic [ENTRY_W-1:0] last_pos_r;
  logic [ENTRY_W-1:0] prev_chip_r;
  logic prev_seen_r;
  smp_cplx_t prev_s1_r;
  logic prev_blank_r;
  slot_t pending_r;
  slot_t ring_r[SLOTS];

  logic take;
  logic set_grid;
  logic parity;
  logic [ENTRY_W-1:0] phase;
  logic [ENTRY_W-1:0] pos;
  logic [ENTRY_W-1:0] prev_pos;
  logic step;
  logic open_slot;
  slot_t incoming;
  slot_t slot_in;
  slot_t pending_nxt;
  logic adjacent;
  logic skipped;
  logic [ENTRY_W-1:0] even_entry;
  smp_cplx_t pair[2];
  logic [1:0] pair_blank;

  logic lane_en_r;
  logic [ENTRY_W-1:0] entry_r;
  logic [ENTRY_W-1:0] even_entry_r;
  logic even_back_r;
  slot_t ring_out_r;
  slot_t even_slot[SLOTS];
  smp_cplx_t pair_r[2];
  logic [1:0] pair_blank_r;

  handoff_t handoff;
  logic handoff_late;
  handoff_t handoff_r;
  logic handoff_late_r;
  handoff_t hold_r;
  handoff_t settle;
  handoff_t ready_r;
  logic [1:0] handed_r;
  logic [1:0] last_bank_r;
  logic [1:0] release_bank;

  acc_cplx_t lane_acc[LANES][2][ENTRIES];
  logic lane_written[LANES][2][ENTRIES];
  logic [LANES-1:0] lane_en;
  logic [LANES-1:0] lane_wr_en;
  logic [LANES-1:0] lane_wr_bank;

  logic [SLOT_W+1:0] rd_lane;
  acc_cplx_t rd_acc_r[ENTRIES];
  logic [ENTRIES-1:0] rd_written_r;
  logic [ENTRY_W-1:0] rd_entry_r;
  acc_cplx_t rd_data_r;

  assign clear = i_ctrl.arm || i_ctrl.abort;

  // input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_pulse_r <= 1'b0;
    end else begin
      in_valid_r <= i_smp.valid;
      in_pulse_r <= i_pulse.valid && !clear;
    end
  end

  always_ff @(posedge i_clk) begin
    in_chip_r  <= i_smp.chip[ENTRY_W-1:0];
    in_s0_r    <= i_smp.s0;
    in_s1_r    <= i_smp.s1;
    in_blank_r <= i_smp.blank;
    in_pol_r   <= i_pulse.pol;
    in_seg_r   <= i_pulse.seg;
    in_last_r  <= i_pulse.last;
    in_odd_r   <= i_pulse.odd;
  end

  // slot grid
  always_comb begin
    take      = in_pulse_r && armed_r;
    set_grid  = take && !grid_r;
    parity    = set_grid ? in_odd_r : parity_r;
    phase     = set_grid ? in_chip_r + ENTRY_W'(in_odd_r) : phase_r;
    pos       = in_chip_r - phase;
    prev_pos  = set_grid ? ENTRY_W'(ENTRIES - 1) : last_pos_r;
    step      = in_valid_r && (grid_r || set_grid);
    open_slot = step && (pos < prev_pos);
  end

  // pulse placement, first come per slot
  always_comb begin
    incoming.valid = take;
    incoming.pol = in_pol_r;
    incoming.seg = in_seg_r;
    incoming.last = in_last_r;

    // a second pulse for one slot is dropped, but its last mark stays so the bank is still handed off
    slot_in = pending_r.valid ? pending_r : incoming;
    slot_in.last = slot_in.last || (incoming.valid && incoming.last);

    if (open_slot) begin
      pending_nxt = '0;
    end else begin
      pending_nxt = slot_in;
    end

    handoff.valid    = open_slot && ring_r[SLOTS-1].valid && ring_r[SLOTS-1].last;
    handoff.bank     = ring_r[SLOTS-1].seg[0];
    handoff.seg      = ring_r[SLOTS-1].seg;
    handoff.last_seg = ring_r[SLOTS-1].seg == i_cfg.seg_count_m1;
    handoff_late     = skipped && (pos == '0);
  end

  // sample pair, odd windows take the previous s1
  always_comb begin
    adjacent = prev_seen_r && (in_chip_r - prev_chip_r == ENTRY_W'(1));
    skipped = parity && step && prev_seen_r && (in_chip_r - prev_chip_r == ENTRY_W'(2));
    even_entry = pos;
    if (parity) begin
      pair[0] = (adjacent || skipped) ? prev_s1_r : '0;
      pair[1] = in_s0_r;
      pair_blank = {in_blank_r, (adjacent || skipped) && prev_blank_r};
    end else begin
      pair[0] = in_s0_r;
      pair[1] = in_s1_r;
      pair_blank = {2{in_blank_r}};
    end

    // After an insert with an odd window the even lanes add the previous s1
    // at the skipped chip, one entry back, because s1 of the skipped chip
    // itself is zero. If that entry is 7 the slot has already moved on.
    if (skipped) begin
      even_entry = pos - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      grid_r    <= 1'b0;
      pending_r <= '0;
      ring_r    <= '{default: '0};
      lane_en_r <= 1'b0;
      ring_out_r <= '0;
    end else begin
      if (set_grid) begin
        grid_r <= 1'b1;
      end
      pending_r <= pending_nxt;
      if (open_slot) begin
        ring_out_r <= ring_r[SLOTS-1];
        ring_r[0]  <= slot_in;
        for (int slot = 1; slot < SLOTS; slot++) begin
          ring_r[slot] <= ring_r[slot-1];
        end
      end
      lane_en_r <= step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_seen_r <= 1'b0;
    end else if (in_valid_r) begin
      prev_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r   <= 1'b0;
      phase_r    <= '0;
      last_pos_r <= '0;
    end else begin
      if (set_grid) begin
        parity_r <= in_odd_r;
        phase_r  <= phase;
      end
      if (step) begin
        last_pos_r <= pos;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      prev_chip_r  <= in_chip_r;
      prev_s1_r    <= in_s1_r;
      prev_blank_r <= in_blank_r;
    end
    entry_r      <= pos;
    even_entry_r <= even_entry;
    even_back_r  <= skipped && (pos == '0);
    pair_r       <= pair;
    pair_blank_r <= pair_blank;
  end

  // slot seen by the even lanes, one step back when the skipped chip closed a slot
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!even_back_r) begin
        even_slot[slot] = ring_r[slot];
      end else if (slot == SLOTS - 1) begin
        even_slot[slot] = ring_out_r;
      end else begin
        even_slot[slot] = ring_r[slot+1];
      end
    end
  end

  // lane s * SLOTS + k owns taps 16k + 2i + s
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int SLOT = lane % SLOTS;
    localparam int SIDE = lane / SLOTS;

    logic lane_valid;
    logic lane_bank;
    logic lane_pol;
    logic [ENTRY_W-1:0] lane_entry;

    assign lane_valid = (SIDE == 0) ? even_slot[SLOT].valid : ring_r[SLOT].valid;
    assign lane_bank = (SIDE == 0) ? even_slot[SLOT].seg[0] : ring_r[SLOT].seg[0];
    assign lane_pol = (SIDE == 0) ? even_slot[SLOT].pol : ring_r[SLOT].pol;
    assign lane_entry = (SIDE == 0) ? even_entry_r : entry_r;

    assign lane_en[lane] = lane_en_r && lane_valid;

    cuwb_sts_corr_lane u_lane (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_clear  (clear),
        .i_release(release_bank),
        .i_en     (lane_en[lane]),
        .i_bank   (lane_bank),
        .i_pol    (lane_pol),
        .i_entry  (lane_entry),
        .i_smp    (pair_r[SIDE]),
        .o_acc    (lane_acc[lane]),
        .o_written(lane_written[lane]),
        .o_wr_en  (lane_wr_en[lane]),
        .o_wr_bank(lane_wr_bank[lane])
    );
  end

  // energy of taps 0 to 15, from the first slot of both sides
  cuwb_sts_corr_energy u_energy (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_last_ready(ready_r.valid && ready_r.last_seg),
      .i_en        ({lane_en[SLOTS], lane_en[0]}),
      .i_entry     ('{even_entry_r, entry_r}),
      .i_smp       (pair_r),
      .o_energy    (o_energy)
  );

  // blanked samples of the same taps
  cuwb_sts_corr_blank u_blank (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_last_ready(ready_r.valid && ready_r.last_seg),
      .i_en        ({lane_en[SLOTS], lane_en[0]}),
      .i_entry     ('{even_entry_r, entry_r}),
      .i_blank     (pair_blank_r),
      .o_blank     (o_blank)
  );

  // Hand-off, timed after the last lane write. A late hand-off waits one more
  // cycle for the even-lane write of the skipped chip.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      handoff_r      <= '0;
      handoff_late_r <= 1'b0;
      hold_r         <= '0;
      ready_r        <= '0;
    end else begin
      handoff_r      <= handoff;
      handoff_late_r <= handoff_late;
      hold_r         <= handoff_late_r ? handoff_r : '0;
      ready_r        <= settle;
    end
  end

  assign settle = hold_r.valid ? hold_r : (handoff_late_r ? '0 : handoff_r);

  always_comb begin
    release_bank = '0;
    if (i_bank_rel.release_bank) begin
      release_bank[i_bank_rel.bank] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      handed_r    <= '0;
      last_bank_r <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (release_bank[bank]) begin
          handed_r[bank]    <= 1'b0;
          last_bank_r[bank] <= 1'b0;
        end else if (settle.valid && (settle.bank == 1'(bank))) begin
          handed_r[bank]    <= 1'b1;
          last_bank_r[bank] <= settle.last_seg;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.abort) begin
      armed_r <= 1'b0;
    end else if (i_ctrl.arm) begin
      armed_r <= 1'b1;
    end else if (|(release_bank & last_bank_r)) begin
      armed_r <= 1'b0;
    end
  end

  assign o_bank.ready = ready_r.valid;
  assign o_bank.bank = ready_r.bank;
  assign o_bank.seg = ready_r.seg;
  assign o_bank.last_seg = ready_r.last_seg;
  assign o_idle = !armed_r;

  // bank read, lane and bank first, then the entry
  assign rd_lane = {i_bank_rd.bank, i_bank_rd.tap[0], i_bank_rd.tap[ENTRY_W+SLOT_W:ENTRY_W+1]};

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      rd_acc_r[entry]     <= lane_acc[rd_lane[SLOT_W:0]][rd_lane[SLOT_W+1]][entry];
      rd_written_r[entry] <= lane_written[rd_lane[SLOT_W:0]][rd_lane[SLOT_W+1]][entry];
    end
    rd_entry_r <= i_bank_rd.tap[ENTRY_W:1];
  end

  always_ff @(posedge i_clk) begin
    rd_data_r <= rd_written_r[rd_entry_r] ? rd_acc_r[rd_entry_r] : '0;
  end

  // selection takes two stages, any further latency is plain delay
  if (BANK_RD_LAT < 2) begin : g_latency_check
    $error("cuwb_sts_corr needs BANK_RD_LAT of at least 2");
  end else if (BANK_RD_LAT == 2) begin : g_no_delay
    assign o_bank_rd_data = rd_data_r;
  end else begin : g_delay
    acc_cplx_t delay_r[BANK_RD_LAT-2];

    always_ff @(posedge i_clk) begin
      delay_r[0] <= rd_data_r;
      for (int stage = 1; stage < BANK_RD_LAT - 2; stage++) begin
        delay_r[stage] <= delay_r[stage-1];
      end
    end

    assign o_bank_rd_data = delay_r[BANK_RD_LAT-3];
  end

  // the window is one run of 16-tap slot groups addressed by the tap field
  if (SLOTS < 2 || SLOTS != 2 ** SLOT_W || LANES * ENTRIES > NTAP) begin : g_lanes_check
    $error("cuwb_sts_corr needs a power-of-two LANES from 4 up to %0d", NTAP / ENTRIES);
  end

`ifndef SYNTHESIS
  localparam logic signed [SMP_W-1:0] LIMIT = SMP_W'(SMP_LIMIT);

  logic [LANES-1:0] bad_write;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      bad_write[lane] = lane_wr_en[lane] && handed_r[lane_wr_bank[lane]];
    end
  end

  property p_pulse_on_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pulse.valid |-> i_smp.valid;
  endproperty
  a_pulse_on_valid :
  assert property (p_pulse_on_valid);

  property p_parity_fixed;
    @(posedge i_clk) disable iff (!i_rst_n) take && grid_r |-> in_odd_r == parity_r;
  endproperty
  a_parity_fixed :
  assert property (p_parity_fixed);

  property p_sample_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_smp.valid |-> (i_smp.s0.re >= -LIMIT) && (i_smp.s0.re <= LIMIT)
      && (i_smp.s0.im >= -LIMIT) && (i_smp.s0.im <= LIMIT)
      && (i_smp.s1.re >= -LIMIT) && (i_smp.s1.re <= LIMIT)
      && (i_smp.s1.im >= -LIMIT) && (i_smp.s1.im <= LIMIT);
  endproperty
  a_sample_range :
  assert property (p_sample_range);

  property p_chip_step;
    @(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r && prev_seen_r && grid_r |-> (in_chip_r - prev_chip_r == ENTRY_W'(1))
      || (in_chip_r - prev_chip_r == ENTRY_W'(2));
  endproperty
  a_chip_step :
  assert property (p_chip_step);

  property p_no_write_handed;
    @(posedge i_clk) disable iff (!i_rst_n) bad_write == '0;
  endproperty
  a_no_write_handed :
  assert property (p_no_write_handed);

  property p_release_handed;
    @(posedge i_clk) disable iff (!i_rst_n) i_bank_rel.release_bank |-> handed_r[i_bank_rel.bank];
  endproperty
  a_release_handed :
  assert property (p_release_handed);

  property p_handoff_free;
    @(posedge i_clk) disable iff (!i_rst_n || clear) settle.valid |-> !handed_r[settle.bank];
  endproperty
  a_handoff_free :
  assert property (p_handoff_free);

  property p_late_handoff_alone;
    @(posedge i_clk) disable iff (!i_rst_n || clear) hold_r.valid |-> !handoff_r.valid;
  endproperty
  a_late_handoff_alone :
  assert property (p_late_handoff_alone);

  property p_ready_pulse;
    @(posedge i_clk) disable iff (!i_rst_n || clear) ready_r.valid |=> !ready_r.valid;
  endproperty
  a_ready_pulse :
  assert property (p_ready_pulse);

  property p_abort_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_ctrl.abort |=> o_idle;
  endproperty
  a_abort_idle :
  assert property (p_abort_idle);
`endif

endmodule
