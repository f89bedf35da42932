// driven and sampled through the virtual interface
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

interface sts_corr_if (
  input logic clk
);
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;

  logic      rst_n;
  ctrl_t     ctrl;
  cfg_t      cfg;
  smp_t      smp;
  pulse_t    pulse;
  bank_t     bank;
  bank_rd_t  bank_rd;
  acc_cplx_t bank_rd_data;
  bank_rel_t bank_rel;
  sts_energy_t energy;
  sts_blank_t blank;
  logic      idle;
endinterface

package tb_sts_corr_pkg;
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
  import cuwb_unit_pkg::*;

  import "DPI-C" function void cuwb_model_cfg_reset();
  import "DPI-C" function void cuwb_model_cfg_write(input int addr, input int unsigned data);
  import "DPI-C" function void cuwb_model_corr_start();
  import "DPI-C" function int cuwb_model_corr_cycle(
    input int valid, input int chip, input int re0, input int im0, input int re1, input int im1, input int blank,
    input int pulse_valid, input int pol, input int seg, input int first, input int last, input int odd);
  import "DPI-C" function int cuwb_model_corr_bank(input int bank, input int tap, input int field);
  import "DPI-C" function void cuwb_model_corr_release(input int bank);
  import "DPI-C" function int cuwb_model_corr_ready(input int field);
  import "DPI-C" function longint unsigned cuwb_model_corr_energy(input int tap);
  import "DPI-C" function longint unsigned cuwb_model_corr_energy_out(input int tap);
  import "DPI-C" function int unsigned cuwb_model_corr_blank(input int tap);
  import "DPI-C" function int unsigned cuwb_model_corr_blank_out(input int tap);

  localparam int REG_STS_CFG = 'h054;

  typedef longint unsigned energy_t[STS_E_TAPS];
  typedef int unsigned blank_t[STS_E_TAPS];

  // how i_smp.blank is drawn
  typedef enum int {
    BLANK_NONE,
    BLANK_RUNS,
    BLANK_LOCKED,
    BLANK_ALL
  } blank_mode_e;

  // states of o_energy and o_blank, cleared after arm, abort and reset,
  // partial sums up to the hand-off of the last segment, then final
  typedef enum int {
    ENERGY_CLEARED,
    ENERGY_ARMED,
    ENERGY_PARTIAL,
    ENERGY_FINAL
  } energy_state_e;

  // packet geometry, stream irregularities and the cycle of an abort or reset
  class corr_packet;
    int unsigned seg_count = 1;
    int unsigned seg_units = 16;
    int unsigned gap;
    int unsigned win_base;
    int unsigned start_chip;
    int unsigned drop_rate;
    int unsigned insert_rate;
    int unsigned head_insert_rate;
    int unsigned full_scale;
    int abort_at = -1;
    int reset_at = -1;
    int cut_at = -1;
    int extra_rate = 0;
    int arm_at = -1;
    bit stray_after_end = 1'b0;
    int arm_pulse = 0;
    int stop_after_last = -1;
    bit stop_by_reset = 1'b0;
    bit skip_chip[int unsigned];
    blank_mode_e blank_mode = BLANK_NONE;
    int unsigned blank_rate;
    int unsigned blank_run = 1;
    bit blank_chip[int unsigned];

    function void steady_stream();
      drop_rate = 0;
      insert_rate = 0;
      head_insert_rate = 0;
    endfunction

    function int unsigned gap_chips();
      return 8 * gap;
    endfunction

    function int unsigned seg_chips();
      return SEG_UNIT * seg_units;
    endfunction

    function int unsigned seg_pulses();
      return seg_chips() / PULSE_SPACING;
    endfunction

    // start chip b of pulse n of segment g, so that W' = 2*b - odd
    function int unsigned window_chip(int unsigned g, int unsigned n);
      int unsigned w = win_base + 2 * (g * (seg_chips() + gap_chips()) + 8 * n);
      return (w + 1) / 2;
    endfunction
  endclass

  class corr_env;
    virtual sts_corr_if vif;
    scoreboard sb;
    rng random;

    // stream plan, one entry per cycle from the first stream cycle
    bit stream_valid[$];
    int unsigned stream_chip[$];
    int stream_re0[$];
    int stream_im0[$];
    int stream_re1[$];
    int stream_im1[$];
    bit stream_blank[$];

    // feed emulation
    int unsigned total_pulses;
    int unsigned next_pulse;
    bit any_delivered;
    bit seg_first_done[SEG_MAX];
    bit have_prev_chip;
    int unsigned prev_chip;
    bit polarity[$];
    bit extra_pending;

    // bank reader
    typedef struct {
      int bank;
      int seg;
      bit last_seg;
      int re[NTAP];
      int im[NTAP];
    } handed_t;
    handed_t handed[$];
    int read_order[$];
    int release_wait;
    bit hold_last;
    bit pipe_en[3];
    int pipe_bank[3];
    int pipe_tap[3];
    int pipe_re[3];
    int pipe_im[3];

    bit expect_idle;
    int last_seg_released;
    int banks_handed;
    int taps_nonzero;

    // pulse energy
    energy_state_e energy_state;
    energy_t energy_final;
    energy_t energy_seen;
    int unsigned window_starts[$];
    int chip_cycle[int unsigned];
    int stream_inserts;
    int stream_drops;
    int energy_finals;
    int energy_odd_inserts;
    int energy_even_inserts;
    int energy_drops;

    // blanked samples
    blank_t blank_final;
    blank_t blank_seen;
    int blank_finals;
    int blank_odd_inserts;
    int blank_even_inserts;
    int blank_drops;
    int blank_uneven;

    function new(virtual sts_corr_if vif, scoreboard sb, int unsigned seed);
      this.vif = vif;
      this.sb = sb;
      random = new(seed);
    endfunction

    function void clear_inputs();
      vif.ctrl = '0;
      vif.smp = '0;
      vif.pulse = '0;
      vif.bank_rd = '0;
      vif.bank_rel = '0;
    endfunction

    function cfg_t make_cfg(corr_packet pkt);
      cfg_t cfg;
      cfg = '0;
      cfg.code_len = 7'd127;
      cfg.spread = 5'd4;
      cfg.seg_count_m1 = SEG_W'(pkt.seg_count - 1);
      cfg.seg_len = SEG_LEN_W'(pkt.seg_units);
      cfg.gap = GAP_W'(pkt.gap_chips());
      cfg.win_pre = 8'd32;
      cfg.run_len = 3'd2;
      return cfg;
    endfunction

    function int unsigned due_chip(corr_packet pkt, int unsigned index);
      int unsigned seg = index / pkt.seg_pulses();
      int unsigned n = index % pkt.seg_pulses();
      return (pkt.win_base >> 1) + seg * (pkt.seg_chips() + pkt.gap_chips()) + 8 * n;
    endfunction

    function int sample(corr_packet pkt);
      if (pkt.full_scale == 2) return random.chance_per_10000(5000) ? SMP_LIMIT : -SMP_LIMIT;
      if (pkt.full_scale != 0 && random.chance_per_10000(3000)) return random.chance_per_10000(5000) ? SMP_LIMIT : -SMP_LIMIT;
      return random.range(-SMP_LIMIT, SMP_LIMIT);
    endfunction

    // Runs may start on any cycle, so some cover drops, and the locked mode
    // blanks the same chip phases of every pulse period.
    function bit draw_blank(corr_packet pkt, int unsigned chip, ref int run_left);
      if (pkt.blank_chip.exists(chip)) return 1'b1;
      case (pkt.blank_mode)
        BLANK_ALL: return 1'b1;
        BLANK_NONE: return 1'b0;
        BLANK_LOCKED: begin
          if (run_left == 0 && chip % PULSE_SPACING == pkt.blank_rate % PULSE_SPACING && random.chance_per_10000(9000))
            run_left = random.range(1, int'(pkt.blank_run));
        end
        default: begin
          if (run_left == 0 && random.chance_per_10000(int'(pkt.blank_rate)))
            run_left = random.range(1, int'(pkt.blank_run));
        end
      endcase
      if (run_left == 0) return random.chance_per_10000(100);
      run_left--;
      return 1'b1;
    endfunction

    // Inserts are made dense near every segment head so that the first
    // pulse of a segment meets skipped chips.
    function void plan_stream(corr_packet pkt, int cycles);
      int unsigned chip = pkt.start_chip;
      int unsigned last_due = due_chip(pkt, pkt.seg_count * pkt.seg_pulses() - 1);
      int last_valid = -1;
      int unsigned held_chip = chip;
      int run_left = 0;
      stream_valid.delete();
      stream_chip.delete();
      stream_re0.delete();
      stream_im0.delete();
      stream_re1.delete();
      stream_im1.delete();
      stream_blank.delete();
      chip_cycle.delete();
      stream_inserts = 0;
      stream_drops = 0;
      for (int t = 0; t < cycles; t++) begin
        bit valid = !random.chance_per_10000(int'(pkt.drop_rate));
        bit in_windows = chip >= (pkt.win_base >> 1) && chip < last_due + 128;
        int unsigned planned = chip;
        if (valid && last_valid >= 0 && pkt.skip_chip.exists(chip)) chip++;
        if (valid && last_valid >= 0) begin
          int unsigned offset = chip - (pkt.win_base >> 1);
          int rate = int'(pkt.insert_rate);
          if (chip >= (pkt.win_base >> 1) && offset % (pkt.seg_chips() + pkt.gap_chips()) < 200) rate += int'(pkt.head_insert_rate);
          if (chip < last_due + 64 && random.chance_per_10000(rate)) chip++;
        end
        if (in_windows && valid && chip != planned) stream_inserts++;
        if (in_windows && !valid) stream_drops++;
        if (valid) chip_cycle[chip] = t;
        stream_valid.push_back(valid);
        stream_chip.push_back(valid ? chip : held_chip);
        stream_re0.push_back(sample(pkt));
        stream_im0.push_back(sample(pkt));
        stream_re1.push_back(sample(pkt));
        stream_im1.push_back(sample(pkt));
        stream_blank.push_back(draw_blank(pkt, chip, run_left));
        if (valid) begin
          last_valid = t;
          held_chip = chip;
          chip++;
        end
      end
    endfunction

    // forgets the handed banks and the reads in flight
    function void drop_banks();
      handed.delete();
      read_order.delete();
      pipe_en = '{default: 0};
    endfunction

    task automatic reset_dut(int cycles);
      vif.rst_n = 1'b0;
      clear_inputs();
      repeat (cycles) @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
      drop_banks();
      expect_idle = 1'b1;
      have_prev_chip = 1'b0;
      energy_state = ENERGY_CLEARED;
      blank_seen = '{default: 0};
    endtask

    function void start_packet(corr_packet pkt);
      total_pulses = pkt.seg_count * pkt.seg_pulses();
      next_pulse = 0;
      any_delivered = 1'b0;
      extra_pending = 1'b0;
      seg_first_done = '{default: 0};
      polarity.delete();
      window_starts.delete();
      for (int j = 0; j < int'(total_pulses); j++) polarity.push_back(random.next() % 2 == 1);
      drop_banks();
      last_seg_released = 0;
      cuwb_model_cfg_reset();
      cuwb_model_cfg_write(REG_STS_CFG, ((pkt.seg_count - 1) & 3) | (pkt.seg_units << 8) | (32 << 24));
      cuwb_model_corr_start();
    endfunction

    // feed delivery rules, evaluated in the cycle before prev_chip moves
    function pulse_t feed_pulse(corr_packet pkt, bit valid, int unsigned chip);
      pulse_t pulse = '0;

      // An extra pulse right after a delivered one is discarded when q = 1.
      // When q = 0 it takes the next slot, so the next pulse is discarded and
      // its last mark must move onto the extra one.
      if (extra_pending && valid) begin
        extra_pending = 1'b0;
        pulse.valid = 1'b1;
        pulse.pol = random.next() % 2 == 1;
        pulse.seg = SEG_W'(next_pulse / pkt.seg_pulses());
        pulse.odd = pkt.win_base[0];
        return pulse;
      end

      if (next_pulse < total_pulses) begin
        int unsigned due = due_chip(pkt, next_pulse);
        int unsigned seg = next_pulse / pkt.seg_pulses();
        if (have_prev_chip && prev_chip >= due) begin
          next_pulse++;
        end else if (valid && chip >= due) begin
          if (any_delivered || chip == due) begin
            pulse.valid = 1'b1;
            pulse.pol = polarity[next_pulse];
            pulse.seg = SEG_W'(seg);
            pulse.first = !seg_first_done[seg];
            pulse.last = (next_pulse % pkt.seg_pulses()) == pkt.seg_pulses() - 1;
            pulse.odd = pkt.win_base[0];
            seg_first_done[seg] = 1'b1;
            any_delivered = 1'b1;
            window_starts.push_back(2 * due + pkt.win_base[0]);
            extra_pending = next_pulse + 1 < total_pulses && due_chip(pkt, next_pulse + 1) == due + 8 &&
                            (random.chance_per_10000(pkt.extra_rate) ||
                             pkt.extra_rate > 0 && (next_pulse + 1) % pkt.seg_pulses() == pkt.seg_pulses() - 1);
          end
          next_pulse++;
        end
      end
      return pulse;
    endfunction

    // reads every tap of a handed bank in random order, then releases it
    function void drive_reader(output bank_rd_t rd, output bank_rel_t rel);
      rd = '0;
      rel = '0;
      for (int k = 2; k > 0; k--) begin
        pipe_en[k] = pipe_en[k-1];
        pipe_bank[k] = pipe_bank[k-1];
        pipe_tap[k] = pipe_tap[k-1];
        pipe_re[k] = pipe_re[k-1];
        pipe_im[k] = pipe_im[k-1];
      end
      pipe_en[0] = 1'b0;
      if (handed.size() == 0) begin
        if (random.chance_per_10000(500)) begin
          rd.en = 1'b1;
          rd.bank = random.next() % 2 == 1;
          rd.tap = TAP_W'(random.next());
        end
        return;
      end
      if (read_order.size() == 0 && release_wait < 0) begin
        for (int k = 0; k < NTAP; k++) read_order.push_back(k);
        read_order.shuffle();
        release_wait = random.range(3, 60);
      end
      if (read_order.size() > 0) begin
        if (random.chance_per_10000(7000)) begin
          int tap = read_order.pop_front();
          rd.en = 1'b1;
          rd.bank = handed[0].bank[0];
          rd.tap = TAP_W'(tap);
          pipe_en[0] = 1'b1;
          pipe_bank[0] = handed[0].bank;
          pipe_tap[0] = tap;
          pipe_re[0] = handed[0].re[tap];
          pipe_im[0] = handed[0].im[tap];
        end
      end else if (release_wait > 0) begin
        release_wait--;
      end else if (!(hold_last && handed[0].last_seg)) begin
        rel.release_bank = 1'b1;
        rel.bank = handed[0].bank[0];
        cuwb_model_corr_release(handed[0].bank);
        if (handed[0].last_seg) last_seg_released = 1;
        void'(handed.pop_front());
        release_wait = -1;
      end
    endfunction

    function void take_ready();
      handed_t entry;
      entry.bank = cuwb_model_corr_ready(0);
      entry.seg = cuwb_model_corr_ready(1);
      entry.last_seg = cuwb_model_corr_ready(2) != 0;
      for (int k = 0; k < NTAP; k++) begin
        entry.re[k] = cuwb_model_corr_bank(entry.bank, k, 0);
        entry.im[k] = cuwb_model_corr_bank(entry.bank, k, 1);
      end
      handed.push_back(entry);
      banks_handed++;
      foreach (entry.re[k]) if (entry.re[k] != 0 || entry.im[k] != 0) taps_nonzero++;
    endfunction

    // E[r] as the chapter sums it over the windows of the delivered pulses.
    // Every delivered pulse is on time, so W' = W, and an extra pulse takes
    // or loses the slot of a delivered one without moving a window.
    function energy_t chapter_energy();
      energy_t sum = '{default: 0};
      foreach (window_starts[p])
        for (int r = 0; r < STS_E_TAPS; r++) begin
          int unsigned index = window_starts[p] + r;
          if (chip_cycle.exists(index >> 1)) begin
            int t = chip_cycle[index >> 1];
            longint re = index[0] ? stream_re1[t] : stream_re0[t];
            longint im = index[0] ? stream_im1[t] : stream_im0[t];
            sum[r] += longint'(re * re + im * im);
          end
        end
      return sum;
    endfunction

    // B[r] counted the same way, from the blank bit of the cycle that carried the chip
    function blank_t chapter_blank();
      blank_t count = '{default: 0};
      foreach (window_starts[p])
        for (int r = 0; r < STS_E_TAPS; r++) begin
          int unsigned index = window_starts[p] + r;
          if (chip_cycle.exists(index >> 1) && stream_blank[chip_cycle[index >> 1]]) count[r]++;
        end
      return count;
    endfunction

    function void take_energy(corr_packet pkt);
      energy_t chapter = chapter_energy();
      blank_t counted = chapter_blank();
      int differ = 0;
      int differ_blank = 0;
      bit same = 1'b1;
      bit same_blank = 1'b1;
      bit uneven = 1'b0;
      bit any_blank = 1'b0;
      foreach (energy_final[r]) begin
        energy_final[r] = cuwb_model_corr_energy(r);
        blank_final[r] = cuwb_model_corr_blank(r);
        if (energy_final[r] != chapter[r]) begin
          differ = r;
          same = 1'b0;
        end
        if (blank_final[r] != counted[r]) begin
          differ_blank = r;
          same_blank = 1'b0;
        end
        if (blank_final[r] != blank_final[0]) uneven = 1'b1;
        if (blank_final[r] != 0) any_blank = 1'b1;
      end
      sb.check(same, $sformatf("model energy E[%0d] %0d, chapter sum %0d", differ, energy_final[differ],
                               chapter[differ]));
      sb.check(same_blank, $sformatf("model blanked samples B[%0d] %0d, chapter count %0d", differ_blank,
                                     blank_final[differ_blank], counted[differ_blank]));
      energy_state = ENERGY_FINAL;
      energy_finals++;
      if (stream_inserts > 0 && pkt.win_base[0]) energy_odd_inserts++;
      if (stream_inserts > 0 && !pkt.win_base[0]) energy_even_inserts++;
      if (stream_drops > 0) energy_drops++;
      if (any_blank) begin
        blank_finals++;
        if (stream_inserts > 0 && pkt.win_base[0]) blank_odd_inserts++;
        if (stream_inserts > 0 && !pkt.win_base[0]) blank_even_inserts++;
        if (stream_drops > 0) blank_drops++;
        if (uneven) blank_uneven++;
      end
    endfunction

    // In a cycle that the model stepped, both outputs must equal its view of
    // them. The other cycles are the arm, abort and reset cycles and those
    // after the last release.
    function void check_energy(bit stepped);
      sts_energy_t got = vif.energy;
      sts_blank_t got_blank = vif.blank;
      int wrong = -1;
      int wrong_blank = -1;
      string expected;
      string expected_blank;
      for (int r = STS_E_TAPS - 1; r >= 0; r--) begin
        longint unsigned value = longint'(got[r]);
        int unsigned count = int'(got_blank[r]);
        if (energy_state inside {ENERGY_CLEARED, ENERGY_ARMED} && value != 0) begin
          wrong = r;
          expected = "zero";
        end else if (energy_state inside {ENERGY_PARTIAL, ENERGY_FINAL} && value < energy_seen[r]) begin
          wrong = r;
          expected = $sformatf("at least the earlier %0d", energy_seen[r]);
        end else if (energy_state == ENERGY_FINAL && value != energy_final[r]) begin
          wrong = r;
          expected = $sformatf("model %0d", energy_final[r]);
        end else if (stepped && value != cuwb_model_corr_energy_out(r)) begin
          wrong = r;
          expected = $sformatf("model %0d in this cycle", cuwb_model_corr_energy_out(r));
        end
        if (energy_state inside {ENERGY_CLEARED, ENERGY_ARMED} && count != 0) begin
          wrong_blank = r;
          expected_blank = "zero";
        end else if (energy_state inside {ENERGY_PARTIAL, ENERGY_FINAL} && count < blank_seen[r]) begin
          wrong_blank = r;
          expected_blank = $sformatf("at least the earlier %0d", blank_seen[r]);
        end else if (energy_state == ENERGY_FINAL && count != blank_final[r]) begin
          wrong_blank = r;
          expected_blank = $sformatf("model %0d", blank_final[r]);
        end else if (stepped && count != cuwb_model_corr_blank_out(r)) begin
          wrong_blank = r;
          expected_blank = $sformatf("model %0d in this cycle", cuwb_model_corr_blank_out(r));
        end
      end
      sb.check(wrong < 0, $sformatf("energy E[%0d] %0d, expected %s", wrong, wrong < 0 ? 0 : got[wrong], expected));
      sb.check(wrong_blank < 0, $sformatf("blanked samples B[%0d] %0d, expected %s", wrong_blank,
                                          wrong_blank < 0 ? 0 : got_blank[wrong_blank], expected_blank));
      foreach (energy_seen[r]) energy_seen[r] = longint'(got[r]);
      foreach (blank_seen[r]) blank_seen[r] = int'(got_blank[r]);
    endfunction

    // Runs one packet from reset release to the release of its last bank.
    task automatic run_packet(corr_packet pkt, int watchdog);
      int arm_cycle = pkt.arm_at >= 0 ? pkt.arm_at : random.chance_per_10000(3000) ? 0 : random.range(1, 12);
      int cycles = arm_cycle + int'(pkt.start_chip) + int'(pkt.win_base) +
                   int'(pkt.seg_count) * int'(pkt.seg_chips() + pkt.gap_chips()) + 4000;
      bit armed = 1'b0;
      bit stopped = 1'b0;
      int done_cycle = -1;
      plan_stream(pkt, cycles);
      release_wait = -1;
      hold_last = pkt.stop_after_last >= 0;

      for (int t = 0; t < cycles && t < watchdog; t++) begin
        smp_t smp = '0;
        pulse_t pulse = '0;
        ctrl_t ctrl = '0;
        bank_rd_t rd;
        bank_rel_t rel;
        int ready = 0;
        bit stepped = 1'b0;
        sb.cycle++;

        // stream
        smp.valid = stream_valid[t];
        smp.chip = CHIP_W'(stream_chip[t]);
        smp.frac = FRAC_W'(random.next());
        smp.blank = stream_blank[t];
        smp.s0.re = SMP_W'(stream_re0[t]);
        smp.s0.im = SMP_W'(stream_im0[t]);
        smp.s1.re = SMP_W'(stream_re1[t]);
        smp.s1.im = SMP_W'(stream_im1[t]);

        // control
        if (t == arm_cycle) begin
          ctrl.arm = 1'b1;
          start_packet(pkt);
          armed = 1'b1;
          if (pkt.arm_pulse != 0 && smp.valid) begin
            pulse.valid = 1'b1;
            pulse.pol = 1'b1;
            pulse.odd = !pkt.win_base[0];
          end
        end
        // an abort takes back every handed bank
        if (t == pkt.abort_at) begin
          ctrl.abort = 1'b1;
          stopped = 1'b1;
          handed.delete();
          read_order.delete();
        end

        // pulses and model
        if (armed && !stopped && t > arm_cycle && done_cycle < 0) begin
          pulse = feed_pulse(pkt, smp.valid, smp.chip);
          ready = cuwb_model_corr_cycle(smp.valid, int'(smp.chip), stream_re0[t], stream_im0[t],
                                        stream_re1[t], stream_im1[t], smp.blank, pulse.valid, pulse.pol,
                                        int'(pulse.seg), pulse.first, pulse.last, pulse.odd);
          stepped = 1'b1;
        end
        if (pkt.stray_after_end && done_cycle >= 0 && t >= done_cycle + 5 && t < done_cycle + 40 && smp.valid &&
            stream_chip[t] % 8 == 0) begin
          pulse.valid = 1'b1;
          pulse.last = 1'b1;
          pulse.pol = 1'b1;
          pulse.odd = pkt.win_base[0];
        end
        if (smp.valid) begin
          prev_chip = stream_chip[t];
          have_prev_chip = 1'b1;
        end

        // bank reads and releases
        if (!stopped) drive_reader(rd, rel);
        else begin
          rd = '0;
          rel = '0;
          pipe_en = '{default: 0};
        end

        vif.smp = smp;
        vif.pulse = pulse;
        vif.ctrl = ctrl;
        vif.bank_rd = rd;
        vif.bank_rel = rel;
        if (t == pkt.reset_at) vif.rst_n = 1'b0;
        #3;

        // outputs of this cycle
        if (vif.rst_n) begin
          sb.check(vif.bank.ready == (ready != 0), $sformatf("bank ready %0d, model %0d", vif.bank.ready, ready));
          if (ready != 0) begin
            take_ready();
            if (handed[$].last_seg) take_energy(pkt);
            // abort or reset with the last bank still handed
            if (handed[$].last_seg && pkt.stop_after_last >= 0) begin
              if (pkt.stop_by_reset) pkt.reset_at = t + pkt.stop_after_last;
              else pkt.abort_at = t + pkt.stop_after_last;
            end
            sb.check(vif.bank.bank == 1'(handed[$].bank) && vif.bank.seg == SEG_W'(handed[$].seg) &&
                     vif.bank.last_seg == handed[$].last_seg,
                     $sformatf("bank %0d seg %0d last %0d, model %0d %0d %0d", vif.bank.bank, vif.bank.seg,
                               vif.bank.last_seg, handed[$].bank, handed[$].seg, handed[$].last_seg));
          end
          if (pipe_en[2]) begin
            sb.check(int'(vif.bank_rd_data.re) == pipe_re[2] && int'(vif.bank_rd_data.im) == pipe_im[2],
                     $sformatf("bank %0d tap %0d read (%0d,%0d), model (%0d,%0d)", pipe_bank[2], pipe_tap[2],
                               vif.bank_rd_data.re, vif.bank_rd_data.im, pipe_re[2], pipe_im[2]));
          end
          sb.check(vif.idle == expect_idle, $sformatf("idle %0d, expected %0d", vif.idle, expect_idle));
          check_energy(stepped);
        end

        @(posedge vif.clk);
        #1;

        // idle and energy from the next cycle
        if (ctrl.arm && !ctrl.abort) expect_idle = 1'b0;
        if (ctrl.abort) expect_idle = 1'b1;
        if (ctrl.abort) energy_state = ENERGY_CLEARED;
        else if (ctrl.arm) energy_state = ENERGY_ARMED;
        else if (energy_state == ENERGY_ARMED) energy_state = ENERGY_PARTIAL;
        if (rel.release_bank && last_seg_released == 1) begin
          expect_idle = 1'b1;
          last_seg_released = 2;
          done_cycle = t;
        end
        if (t == pkt.reset_at) begin
          energy_state = ENERGY_CLEARED;
          repeat (3) begin
            #3;
            sb.check(!vif.bank.ready, "bank ready during reset");
            check_energy(1'b0);
            @(posedge vif.clk);
            #1;
          end
          vif.rst_n = 1'b1;
          expect_idle = 1'b1;
          drop_banks();
          sb.check(vif.idle == 1'b1, "idle in the first cycle after reset");
          check_energy(1'b0);
          return;
        end
        if (done_cycle >= 0 && t >= done_cycle + (pkt.stray_after_end ? 300 : 40)) return;
        if (t == pkt.cut_at) return;
        if (stopped && t >= pkt.abort_at + 40) return;
      end
      sb.check(1'b0, $sformatf("watchdog: packet did not finish, %0d of %0d pulses consumed", next_pulse, total_pulses));
    endtask
  endclass

endpackage

module tb_sts_corr;
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
  import cuwb_unit_pkg::*;
  import tb_sts_corr_pkg::*;

  `include "cuwb_unit_bench.svh"

  sts_corr_if bus (.clk(clk));

  cuwb_sts_corr dut (
    .i_clk         (clk),
    .i_rst_n       (bus.rst_n),
    .i_ctrl        (bus.ctrl),
    .i_cfg         (bus.cfg),
    .i_smp         (bus.smp),
    .i_pulse       (bus.pulse),
    .o_bank        (bus.bank),
    .i_bank_rd     (bus.bank_rd),
    .o_bank_rd_data(bus.bank_rd_data),
    .i_bank_rel    (bus.bank_rel),
    .o_energy      (bus.energy),
    .o_blank       (bus.blank),
    .o_idle        (bus.idle)
  );

  corr_env env;

  task automatic run(string name, int unsigned seed, corr_packet pkt, bit keep_state = 1'b0);
    bit complete = pkt.abort_at < 0 && pkt.reset_at < 0 && pkt.cut_at < 0;
    int finals = env.energy_finals;
    sb.begin_test(name);
    env.random = new(seed);
    bus.cfg = env.make_cfg(pkt);
    // A packet that follows without reset keeps the chip index running,
    // because the one before may still be open.
    if (keep_state) begin
      pkt.start_chip = env.prev_chip + 1;
      pkt.win_base += 2 * pkt.start_chip;
    end else begin
      env.reset_dut(4);
    end
    env.banks_handed = 0;
    env.taps_nonzero = 0;
    env.run_packet(pkt, 80000 + int'(pkt.seg_count * (pkt.seg_chips() + pkt.gap_chips())));
    if (complete)
      sb.check(env.energy_finals == finals + 1, "energy of a whole packet not compared at its last hand-off");
    $display("%s", $sformatf({"%-16s seed %0d segs %0d gap %0d base %0d: %0d banks, %0d non-zero taps, ",
                              "%0d inserts, %0d drops, E[0] %0d, B[0] %0d, %0d checks, %0d failed"}, name, seed,
                             pkt.seg_count, pkt.gap_chips(), pkt.win_base, env.banks_handed, env.taps_nonzero,
                             env.stream_inserts, env.stream_drops, env.energy_seen[0], env.blank_seen[0],
                             sb.test_checks(), sb.test_failures()));
  endtask

  function automatic int unsigned random_base(int unsigned seed);
    rng random = new(seed);
    return random.range(0, 1400);
  endfunction

  function automatic corr_packet make(int unsigned seed);
    corr_packet pkt = new();
    rng random = new(seed);
    pkt.seg_count = 1 + random.next() % 2;
    pkt.gap = random.next() % 64;
    pkt.win_base = random.range(0, 1400);
    pkt.start_chip = random.range(0, 600);
    pkt.drop_rate = random.range(0, 60);
    pkt.insert_rate = random.range(0, 60);
    pkt.head_insert_rate = random.chance_per_10000(5000) ? random.range(100, 1500) : 0;
    pkt.full_scale = random.next() % 2;
    pkt.blank_mode = blank_mode_e'(random.range(0, 2));
    pkt.blank_rate = random.range(10, 400);
    pkt.blank_run = random.range(1, 40);
    return pkt;
  endfunction

  initial begin
    corr_packet pkt;
    bit stop_kind[4] = '{1'b0, 1'b0, 1'b1, 1'b1};
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    sb = new();
    dog = new(sb, "sts_corr unit test", 2_000_000);
    env = new(bus, sb, seed);
    bus.rst_n = 1'b0;
    env.clear_inputs();
    bus.cfg = '0;

    // even window, clean stream
    pkt = make(seed + 1);
    pkt.seg_count = 1;
    pkt.win_base = 600;
    pkt.steady_stream();
    run("even_clean", seed + 1, pkt);

    // odd window, two segments overlapping with no gap
    pkt = make(seed + 2);
    pkt.seg_count = 2;
    pkt.gap = 0;
    pkt.win_base = 601;
    pkt.steady_stream();
    pkt.blank_mode = BLANK_LOCKED;
    run("odd_overlap", seed + 2, pkt);

    // inserts and drops inside the first pulse of every segment
    pkt = make(seed + 3);
    pkt.seg_count = 3;
    pkt.gap = 1;
    pkt.win_base = 777;
    pkt.head_insert_rate = 1500;
    pkt.drop_rate = 200;
    pkt.blank_mode = BLANK_RUNS;
    run("head_insert_odd", seed + 3, pkt);
    pkt = make(seed + 4);
    pkt.seg_count = 2;
    pkt.win_base = 500;
    pkt.head_insert_rate = 1500;
    pkt.drop_rate = 200;
    pkt.blank_mode = BLANK_LOCKED;
    run("head_insert_even", seed + 4, pkt);

    // Single inserts with an odd window, one at every chip position of a
    // window, then one that skips the last chip of a segment before its
    // hand-off. The chips on both sides of a skipped chip are blanked, so
    // the s1 ahead of it carries a blank into the late add of the even taps.
    pkt = make(seed + 17);
    pkt.seg_count = 2;
    pkt.gap = 3;
    pkt.win_base = 603;
    pkt.start_chip = 0;
    pkt.steady_stream();
    pkt.blank_mode = BLANK_NONE;
    for (int j = 0; j < 8; j++) begin
      int unsigned skipped;
      skipped = pkt.window_chip(0, 40 + 3 * j) + 9 * j;
      pkt.skip_chip[skipped] = 1'b1;
      pkt.blank_chip[skipped - 1] = 1'b1;
      pkt.blank_chip[skipped + 1] = 1'b1;
    end
    pkt.skip_chip[pkt.window_chip(0, pkt.seg_pulses() - 1) + 127] = 1'b1;
    pkt.skip_chip[pkt.window_chip(1, 100) + 7] = 1'b1;
    pkt.blank_chip[pkt.window_chip(1, 100) + 6] = 1'b1;
    run("insert_odd", seed + 17, pkt);

    // the same with an even window, where a skipped chip leaves no late add
    pkt = make(seed + 50);
    pkt.seg_count = 1;
    pkt.win_base = 604;
    pkt.start_chip = 0;
    pkt.steady_stream();
    pkt.blank_mode = BLANK_NONE;
    for (int j = 0; j < 8; j++) begin
      int unsigned skipped;
      skipped = pkt.window_chip(0, 40 + 3 * j) + j;
      pkt.skip_chip[skipped] = 1'b1;
      pkt.blank_chip[skipped - 1] = 1'b1;
      pkt.blank_chip[skipped + 1] = 1'b1;
    end
    run("insert_even", seed + 50, pkt);

    // blanking locked to the pulses with inserts and drops, odd and even
    pkt = make(seed + 51);
    pkt.seg_count = 2;
    pkt.win_base = 901;
    pkt.insert_rate = 300;
    pkt.drop_rate = 300;
    pkt.blank_mode = BLANK_LOCKED;
    pkt.blank_rate = 3;
    pkt.blank_run = 2;
    run("blank_locked_odd", seed + 51, pkt);
    pkt = make(seed + 52);
    pkt.seg_count = 2;
    pkt.win_base = 900;
    pkt.insert_rate = 300;
    pkt.drop_rate = 300;
    pkt.blank_mode = BLANK_LOCKED;
    pkt.blank_rate = 6;
    pkt.blank_run = 3;
    run("blank_locked_even", seed + 52, pkt);

    // long runs of blanked chips over inserts at the segment heads
    pkt = make(seed + 53);
    pkt.seg_count = 3;
    pkt.win_base = 333;
    pkt.head_insert_rate = 1000;
    pkt.blank_mode = BLANK_RUNS;
    pkt.blank_rate = 300;
    pkt.blank_run = 200;
    run("blank_runs_odd", seed + 53, pkt);

    // window base already passed when the stream starts
    pkt = make(seed + 5);
    pkt.seg_count = 1;
    pkt.win_base = 41;
    pkt.start_chip = 400;
    run("late_base", seed + 5, pkt);

    // four segments, full scale, ends at the release of bank 1
    pkt = make(seed + 6);
    pkt.seg_count = 4;
    pkt.gap = 0;
    pkt.full_scale = 1;
    run("four_segments", seed + 6, pkt);

    // stray pulse in the arm cycle
    pkt = make(seed + 7);
    pkt.seg_count = 1;
    pkt.arm_pulse = 1;
    run("arm_cycle_pulse", seed + 7, pkt);

    // abort in mid-segment, then a full packet
    pkt = make(seed + 8);
    pkt.seg_count = 2;
    pkt.abort_at = 5000;
    run("abort", seed + 8, pkt);
    pkt = make(seed + 9);
    pkt.seg_count = 1;
    run("after_abort", seed + 9, pkt);

    // reset in mid-traffic, then a full packet
    pkt = make(seed + 10);
    pkt.seg_count = 2;
    pkt.reset_at = 9000;
    run("reset", seed + 10, pkt);
    pkt = make(seed + 11);
    pkt.arm_at = 0;
    run("after_reset", seed + 11, pkt, 1'b1);

    // a packet cut with its first bank handed and unreleased, then armed again
    pkt = make(seed + 12);
    pkt.seg_count = 2;
    pkt.win_base = 300;
    pkt.start_chip = 0;
    pkt.cut_at = pkt.seg_chips() + 600;
    run("cut", seed + 12, pkt);
    pkt = make(seed + 13);
    pkt.seg_count = 1;
    run("rearm", seed + 13, pkt, 1'b1);

    // Abort or reset while the bank of the last segment is handed, then a
    // longer packet. The last bank of the first packet is bank 0 or bank 1,
    // and the next packet hands that bank for a segment that is not its last.
    foreach (stop_kind[k]) begin
      pkt = make(seed + 40 + 2 * k);
      pkt.seg_count = 1 + k % 2;
      pkt.stop_after_last = k < 2 ? 500 : 60;
      pkt.stop_by_reset = stop_kind[k];
      run($sformatf("%s_last_bank%0d", stop_kind[k] ? "reset" : "abort", k % 2), seed + 40 + 2 * k, pkt);
      pkt = make(seed + 41 + 2 * k);
      pkt.seg_count = 2 + k % 2;
      if (stop_kind[k]) pkt.arm_at = 0;
      run($sformatf("after_%s_bank%0d", stop_kind[k] ? "reset" : "abort", k % 2), seed + 41 + 2 * k, pkt, 1'b1);
    end

    // extra pulses inside a slot, odd and even
    pkt = make(seed + 14);
    pkt.seg_count = 2;
    pkt.gap = 0;
    pkt.win_base = 411;
    pkt.extra_rate = 2000;
    pkt.blank_mode = BLANK_RUNS;
    run("extra_odd", seed + 14, pkt);
    pkt = make(seed + 15);
    pkt.seg_count = 2;
    pkt.win_base = 410;
    pkt.extra_rate = 2000;
    run("extra_even", seed + 15, pkt);

    // pulses after the last bank is released are not taken
    pkt = make(seed + 16);
    pkt.seg_count = 1;
    pkt.stray_after_end = 1'b1;
    run("stray_after_end", seed + 16, pkt);

    // energy held past the end of a packet until the next arm
    pkt = make(seed + 18);
    pkt.seg_count = 2;
    run("hold_energy", seed + 18, pkt);
    pkt = make(seed + 19);
    pkt.seg_count = 1;
    pkt.arm_at = 30;
    run("after_hold", seed + 19, pkt, 1'b1);

    // four of the longest segments at full scale, the largest energy the width must hold
    pkt = make(seed + 30);
    pkt.seg_count = 4;
    pkt.seg_units = 256;
    pkt.gap = 0;
    pkt.win_base = 100 + random_base(seed + 30);
    pkt.start_chip = 0;
    pkt.arm_at = 0;
    pkt.full_scale = 2;
    pkt.steady_stream();
    pkt.blank_mode = BLANK_ALL;
    run("energy_max", seed + 30, pkt);
    foreach (env.energy_seen[r])
      sb.check(env.energy_seen[r] == 64'd65536 * 2 * SMP_LIMIT * SMP_LIMIT,
               $sformatf("largest energy E[%0d] %0d, expected %0d", r, env.energy_seen[r],
                         64'd65536 * 2 * SMP_LIMIT * SMP_LIMIT));
    foreach (env.blank_seen[r])
      sb.check(env.blank_seen[r] == 65536,
               $sformatf("largest count B[%0d] %0d, expected 65536", r, env.blank_seen[r]));

    // random packets
    for (int k = 0; k < 4; k++) begin
      pkt = make(seed + 20 + k);
      run($sformatf("random_%0d", k), seed + 20 + k, pkt);
    end

    // energy compared with inserts at both parities and with drops
    sb.begin_test("energy_coverage");
    sb.check(env.energy_odd_inserts > 0 && env.energy_even_inserts > 0 && env.energy_drops > 0,
             $sformatf("energy compared in %0d packets, with inserts odd %0d even %0d, with drops %0d",
                       env.energy_finals, env.energy_odd_inserts, env.energy_even_inserts, env.energy_drops));
    $display("energy_coverage  energy compared in %0d packets, with inserts odd %0d even %0d, with drops %0d",
             env.energy_finals, env.energy_odd_inserts, env.energy_even_inserts, env.energy_drops);

    // blanked samples compared in the same ways, and with phases that differ
    sb.begin_test("blank_coverage");
    sb.check(env.blank_odd_inserts > 0 && env.blank_even_inserts > 0 && env.blank_drops > 0 && env.blank_uneven > 0,
             $sformatf("blanks compared in %0d packets, with inserts odd %0d even %0d, with drops %0d, uneven %0d",
                       env.blank_finals, env.blank_odd_inserts, env.blank_even_inserts, env.blank_drops,
                       env.blank_uneven));
    $display("blank_coverage   blanks compared in %0d packets, with inserts odd %0d even %0d, with drops %0d, uneven %0d",
             env.blank_finals, env.blank_odd_inserts, env.blank_even_inserts, env.blank_drops, env.blank_uneven);
    sb.end_run("sts_corr unit test");
  end

endmodule
