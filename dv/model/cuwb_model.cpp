#include "model_top.h"

#include "cuwb_model.h"

namespace cuwb {

namespace {

constexpr uint32_t ID_VALUE = 0x43555742;
constexpr uint32_t VERSION_VALUE = 0x00010000;

enum Phase { PHASE_IDLE = 0, PHASE_ACQ = 1, PHASE_SFD = 2, PHASE_STS = 3, PHASE_RESULT = 4 };

}  // namespace

std::vector<std::string>& range_warnings() {
  static std::vector<std::string> warnings;
  return warnings;
}

bool Model::run(const std::string& dir, int64_t start_time, int64_t abort_request) {
  Stimulus loaded;
  if (!loaded.load(dir)) {
    error = loaded.error;
    return false;
  }
  return run(loaded, start_time, abort_request);
}

void Model::reset_units() {
  fe.arm(cfg, &stim.adc);
  acq.arm(cfg);
  sfd.arm(cfg, &fe.record());
  fp.arm(cfg);
  feed.arm(cfg, &stim.sts);
  corr.arm(cfg, &fe.record());
  comb.arm(cfg);
}

bool Model::run(const Stimulus& stimulus, int64_t start_time, int64_t abort_request) {
  stim = stimulus;
  t0 = start_time;
  error.clear();
  result = PacketResult();
  events = 0;
  cnt_false_det = 0;
  cnt_sfd_to = 0;
  cnt_pre_loss = 0;
  confirm_cycle = -1;
  done_cycle = -1;
  end_cycle = -1;
  stream.clear();
  range_warnings().clear();
  cfg = stim.regs.config();

  // start judgement
  if (!stim.regs.config_valid()) {
    events = EV_CFG_ERR;
    phase = PHASE_IDLE;
    return true;
  }
  reset_units();
  phase = PHASE_ACQ;

  // cycle 0 is the arm cycle, chip c is presented in cycle c + 1
  int64_t rx_end = cfg.rx_timeout ? 2 + 256 * int64_t(cfg.rx_timeout) : -1;
  int64_t limit = int64_t(stim.adc.size()) + 65536;
  int64_t abort_cycle = -1;
  PacketResult captured;

  for (int64_t t = 0; t < limit; ++t) {
    // registered outputs of this cycle
    Smp smp = fe.smp(t);
    Smp smp_sts = fe.smp_sts(t);
    AcqEvt acq_evt = acq.evt(t);
    BlkBeat blk = acq.blk(t);
    SymOut sym = sfd.sym(t);
    SfdEvt sfd_evt = sfd.evt(t);
    CirBeat pre_cir = sfd.cir(t);
    FeedEvt feed_evt = feed.evt(t);
    PreFp pre_fp = fp.pre_fp(t);
    BankReady bank = corr.bank(t);
    StsEnergy sts_energy = corr.energy;
    StsBlank sts_blank = corr.blank;
    CirBeat sts_cir = comb.cir(t);
    bool comb_noncoh = comb.result().noncoh;
    bool comb_done = comb.done(t);
    bool fp_done = fp.done(t);
    bool abort = t == abort_cycle;
    if (int64_t(stream.size()) <= t) stream.resize(t + 1);
    stream[t] = smp;

    // units
    Pulse pulse = feed.cycle(t, smp_sts, sfd_evt, pre_fp, abort);
    fe.count_blank(t, feed.seg_state());
    fe.cycle(t, acq.nco(t), acq_evt.confirm, feed_evt.done, abort);
    acq.cycle(t, smp, sym, sfd_evt.match, sfd_evt.timeout, abort);
    sfd.cycle(t, smp, blk, acq_evt, abort);
    fp.cycle(t, pre_cir, sts_cir, acq_evt, sfd_evt, feed.win_base(), fe.slip(t), feed.frac_sum, feed.frac_rmarker,
             comb_noncoh, sts_energy, sts_blank, abort);
    corr.cycle(t, smp_sts, pulse, abort);
    comb.cycle(t, bank, corr, abort);

    if (abort) {
      events |= EV_ABORTED;
      phase = PHASE_IDLE;
      end_cycle = t;
      feed.finish_drain();
      return true;
    }

    // events while running
    if (acq_evt.confirm) {
      events |= EV_PRE_CONFIRM;
      if (confirm_cycle < 0) confirm_cycle = t;
    }
    if (acq_evt.false_det) cnt_false_det = std::min(cnt_false_det + 1, 65535);
    if (sfd_evt.match && !(events & EV_SFD_MATCH)) captured.freq = acq_evt.freq;
    if (sfd_evt.match) events |= EV_SFD_MATCH;
    if (sfd_evt.timeout && sfd_evt.loss) {
      events |= EV_PRE_LOSS;
      cnt_pre_loss = std::min(cnt_pre_loss + 1, 65535);
    } else if (sfd_evt.timeout) {
      events |= EV_SFD_TIMEOUT;
      cnt_sfd_to = std::min(cnt_sfd_to + 1, 65535);
    }
    if (feed_evt.underrun) events |= EV_UNDERRUN;
    if (feed_evt.length_err) events |= EV_LENGTH;
    bool rx_expired = t == rx_end && (phase == PHASE_ACQ || phase == PHASE_SFD) && !sfd_evt.match;
    if (rx_expired) events |= EV_RX_TIMEOUT;

    // result capture and commit
    if (comb_done && phase == PHASE_STS) {
      const CombResult& comb_res = comb.result();
      captured.phase = comb_res.phase;
      captured.reliable = comb_res.reliable;
      captured.noncoh = comb_res.noncoh;
    }
    if (fp_done && phase == PHASE_RESULT) {
      const FpResult& fp_res = fp.result();
      captured.valid = true;
      captured.no_fp = fp_res.no_fp;
      captured.inconsistent = fp_res.inconsistent;
      captured.pre_none = fp_res.pre_none;
      captured.ts_rel = fp_res.ts_rel;
      captured.fp_tap = fp_res.fp_tap;
      captured.fp_frac = fp_res.fp_frac;
      captured.pre_fp = fp_res.pre_fp;
      captured.fp_pow = fp_res.fp_pow;
      captured.peak_pow = fp_res.peak_pow;
      captured.noise = fp_res.noise;
      captured.quality = fp_res.quality;
      captured.gain_changed = fe.gain_changed(t);
      captured.gain = fe.evt().gain;
      captured.slip = fe.slip(t);
      captured.blank = fe.evt().blanked;
      captured.nbi = fe.nbi_status();
      result = captured;
      events |= EV_DONE;
      done_cycle = t;
      end_cycle = t + 2;
      phase = PHASE_IDLE;
      feed.finish_drain();
      return true;
    }

    // abort requests
    if (feed_evt.underrun || rx_expired || t == abort_request) {
      abort_cycle = t + 1;
      continue;
    }

    // phase moves
    if (phase == PHASE_ACQ && acq_evt.confirm) {
      phase = PHASE_SFD;
    } else if (phase == PHASE_SFD && sfd_evt.match) {
      phase = PHASE_STS;
    } else if (phase == PHASE_SFD && sfd_evt.timeout) {
      phase = PHASE_ACQ;
    } else if (phase == PHASE_STS && comb_done) {
      phase = PHASE_RESULT;
    }
  }
  error = "packet did not end within " + std::to_string(limit) + " cycles";
  end_cycle = limit;
  return false;
}

uint32_t Model::reg(int addr) const {
  addr &= 0xFFC;
  const PacketResult& r = result;
  bool valid = r.valid;
  switch (addr) {
    case REG_ID:
      return ID_VALUE;
    case REG_VERSION:
      return VERSION_VALUE;
    case REG_CTRL:
      return 0;
    case REG_STATUS:
      return (uint32_t(phase) << 1) | (phase != 0 ? 1u : 0u) | (feed.drain ? 1u << 4 : 0u) | (valid ? 1u << 6 : 0u);
    case REG_EVENTS:
      return events;
    case REG_CNT_FALSE_DET:
      return uint32_t(cnt_false_det);
    case REG_CNT_SFD_TO:
      return uint32_t(cnt_sfd_to);
    case REG_CNT_PRE_LOSS:
      return uint32_t(cnt_pre_loss);
    default:
      break;
  }
  if (addr >= REG_RES_FLAGS && addr <= REG_RES_NBI) {
    if (!valid) return 0;
    int64_t ts = zext(uint64_t(t0 + r.ts_rel), TS_W);
    switch (addr) {
      case REG_RES_FLAGS:
        return 1u | (r.no_fp << 1) | (r.inconsistent << 2) | (r.noncoh << 3) | (r.gain_changed << 4) | (r.pre_none << 5) |
               (uint32_t(r.reliable & 0xF) << 8);
      case REG_RES_TS_LO:
        return uint32_t(ts);
      case REG_RES_TS_HI:
        return uint32_t(ts >> 32) & 0xFF;
      case REG_RES_FP:
        return uint32_t(r.fp_tap & 0xFF) | (uint32_t(r.fp_frac & 0x3F) << 8) | (uint32_t(r.pre_fp & 0x3FF) << 16);
      case REG_RES_POW:
        return uint32_t(r.fp_pow & 0xFFFF) | (uint32_t(r.peak_pow & 0xFFFF) << 16);
      case REG_RES_NOISE:
        return uint32_t(r.noise & 0xFFFF) | (uint32_t(r.quality & 0xFFFF) << 16);
      case REG_RES_FREQ:
        return uint32_t(r.freq) & 0xFFFFFF;
      case REG_RES_GAIN:
        return uint32_t(r.gain & 0x3F) | (uint32_t(r.slip & 0xFF) << 8);
      default:
        break;
    }
    if (addr >= REG_RES_PHASE0 && addr < REG_RES_PHASE0 + 16) return uint32_t(r.phase[(addr - REG_RES_PHASE0) / 4]) & 0xFFFF;
    if (addr == REG_RES_NBI) return r.nbi;
    if (addr >= REG_RES_BLANK0 && addr < REG_RES_BLANK0 + 16) return r.blank[(addr - REG_RES_BLANK0) / 4] & 0x3FFFF;
    return 0;
  }
  auto found = stim.regs.regs.find(addr);
  return found == stim.regs.regs.end() ? 0 : found->second;
}

uint32_t Model::cir(int mem, int field, int tap) const {
  if (mem == 0) {
    if (tap < 0 || tap >= SYM_SMP_MAX) return 0;
    return uint32_t(sfd.cir_read(tap, field));
  }
  if (tap < 0 || tap >= NTAP || !comb.mem_valid) return 0;
  switch (field) {
    case 0:
      return uint32_t(comb.coh[tap].re);
    case 1:
      return uint32_t(comb.coh[tap].im);
    case 2:
      return uint32_t(comb.noncoh[tap]);
    case 3:
      return uint32_t(comb.noncoh[tap] >> 32) & 0x1FFFF;
    default:
      return 0;
  }
}

int64_t Model::scalar(int index) const {
  switch (index) {
    case CUWB_SCALAR_CONFIRM_CYCLE:
      return confirm_cycle;
    case CUWB_SCALAR_CONFIRM_LAG:
      return acq.confirm_lag;
    case CUWB_SCALAR_GRID:
      return acq.confirm_grid;
    case CUWB_SCALAR_MATCH_CYCLE:
      return sfd.match_cycle;
    case CUWB_SCALAR_RMARKER:
      return sfd.rmarker;
    case CUWB_SCALAR_PRE_FP:
      return fp.frozen_valid ? fp.frozen : -1;
    case CUWB_SCALAR_WIN_BASE:
      return feed.win_base();
    case CUWB_SCALAR_FRAC_SUM:
      return int64_t(feed.frac_sum);
    case CUWB_SCALAR_FRAC_RMARKER:
      return feed.frac_rmarker;
    case CUWB_SCALAR_DONE_CYCLE:
      return done_cycle;
    case CUWB_SCALAR_END_CYCLE:
      return end_cycle;
    case CUWB_SCALAR_LATE_PULSES:
      return feed.late;
    case CUWB_SCALAR_SFD_TIMEOUTS:
      return sfd.timeouts;
    case CUWB_SCALAR_PRE_LOSSES:
      return sfd.losses;
    case CUWB_SCALAR_FALSE_DETS:
      return cnt_false_det;
    case CUWB_SCALAR_NOTCH_PAIR:
      return fe.notch.enable_pair;
    case CUWB_SCALAR_NOTCH_FREQ:
      return fe.notch.freq_detected;
    case CUWB_SCALAR_CONS_CAUSES: {
      const FpResult& r = fp.result();
      if (!result.valid) return 0;
      return (r.cons_other ? 1 : 0) | (r.short_sts ? 2 : 0) | (r.incoherent ? 4 : 0) | (r.blanked ? 8 : 0);
    }
    default:
      return 0;
  }
}

}  // namespace cuwb
