#include "cuwb_model.h"

#include "model_top.h"

using namespace cuwb;

namespace {

Model& model() {
  static Model instance;
  return instance;
}

struct UnitState {
  RegFile regs;
  Acq acq;
  BlockResult block;
  Acq acq_stepped;
  int64_t acq_cycle = 0;
  NcoCtrl acq_nco;
  AcqEvt acq_evt;
  BlkBeat acq_blk;
  StsCorr corr;
  ChipRecord corr_record;
  BankReady ready;
  int64_t corr_cycle = 0;
  FirstPath fp;
  FpResult fp_result;
  FpEval fp_eval;
  bool fp_sts = false;
  bool fp_pre_none = false;
  uint32_t fp_pre_pow = 0;
  int fp_pre_n = 0;
  bool fp_noncoh = false;
  StsEnergy fp_energy{};
  StsBlank fp_blank{};
  FirstPath fp_stepped;
  int64_t fp_cycle = 0;
};

UnitState& unit() {
  static UnitState instance;
  return instance;
}

}  // namespace

extern "C" {

int cuwb_model_run(const char* stim_dir, long long t0) { return model().run(stim_dir, t0) ? 0 : 1; }

int cuwb_model_run_abort(const char* stim_dir, long long t0, int abort_cycle) {
  return model().run(stim_dir, t0, abort_cycle) ? 0 : 1;
}

const char* cuwb_model_error(void) { return model().error.c_str(); }

int cuwb_model_warnings(void) { return int(range_warnings().size()); }

const char* cuwb_model_warning(int index) {
  if (index < 0 || index >= int(range_warnings().size())) return "";
  return range_warnings()[index].c_str();
}

unsigned cuwb_model_reg(int addr) { return model().reg(addr); }

unsigned cuwb_model_cir(int mem, int field, int tap) { return model().cir(mem, field, tap); }

int cuwb_model_pre_cir(int tap, int field) { return int(model().cir(0, field, tap)); }

int cuwb_model_sts_cir(int tap, int field) { return int(model().cir(1, field, tap)); }

int cuwb_model_sts_cir_known(void) { return model().comb.mem_valid ? 1 : 0; }

int cuwb_model_pre_cir_known(void) { return model().sfd.mem_valid ? 1 : 0; }

int cuwb_model_events(void) { return int(model().events); }

unsigned cuwb_model_ts_rel_lo(void) { return model().result.valid ? uint32_t(model().result.ts_rel) : 0; }

unsigned cuwb_model_ts_rel_hi(void) {
  return model().result.valid ? uint32_t(uint64_t(model().result.ts_rel) >> 32) & 0xFF : 0;
}

int cuwb_model_trace_count(int kind) {
  const Model& m = model();
  switch (kind) {
    case CUWB_TRACE_FE:
      return int(m.fe.x.size());
    case CUWB_TRACE_STREAM:
      return int(m.stream.size());
    case CUWB_TRACE_BLOCK:
      return int(m.acq.blocks.size());
    case CUWB_TRACE_SYMBOL:
      return int(m.sfd.symbols.size());
    case CUWB_TRACE_PASS:
      return int(m.sfd.pass_blocks.size());
    case CUWB_TRACE_PRE_FP:
      return int(m.fp.pre_results.size());
    case CUWB_TRACE_FREEZE:
      return m.fp.frozen_valid ? 1 : 0;
    case CUWB_TRACE_PULSE:
      return int(m.feed.pulses.size());
    case CUWB_TRACE_SEGMENT:
      return int(m.comb.segments.size());
    case CUWB_TRACE_BANK:
      return int(m.comb.segments.size()) * NTAP;
    case CUWB_TRACE_SCALAR:
      return CUWB_SCALAR_COUNT;
    case CUWB_TRACE_PLACED:
      return int(m.corr.placed.size());
    case CUWB_TRACE_NOTCH:
      return int(m.fe.notch.windows.size());
    default:
      return 0;
  }
}

long long cuwb_model_trace(int kind, int index, int field) {
  const Model& m = model();
  if (index < 0 || index >= cuwb_model_trace_count(kind)) return 0;
  switch (kind) {
    case CUWB_TRACE_FE:
      return field == 0 ? m.fe.x[index].re : m.fe.x[index].im;
    case CUWB_TRACE_STREAM: {
      const Smp& s = m.stream[index];
      const long long values[] = {s.valid, s.chip, s.s0.re, s.s0.im, s.s1.re, s.s1.im, s.blank, s.frac};
      return field >= 0 && field < 8 ? values[field] : 0;
    }
    case CUWB_TRACE_BLOCK: {
      const BlockResult& b = m.acq.blocks[index];
      const long long values[] = {b.block,     b.pass_start, b.peak_lag,  (long long)b.peak_pow,
                                  (long long)b.sum_off, b.det, b.evaluated, b.outcome,
                                  b.sym_count, b.qualified,  b.qual_metric,
                                  b.cand_lag,  b.cand_pass};
      return field >= 0 && field < 13 ? values[field] : 0;
    }
    case CUWB_TRACE_SYMBOL: {
      const SymbolTrace& s = m.sfd.symbols[index];
      const long long values[] = {s.index, s.start, s.val.re, s.val.im, s.cycle,     s.match,
                                  s.lhs,   s.rhs,   s.lost,   s.loss_count, s.run_index};
      return field >= 0 && field < 11 ? values[field] : 0;
    }
    case CUWB_TRACE_PASS:
      return m.sfd.pass_blocks[index];
    case CUWB_TRACE_PRE_FP:
      return field == 0 ? m.fp.pre_results[index].first : (field == 1 ? m.fp.pre_results[index].second : m.fp.pre_ends[index]);
    case CUWB_TRACE_FREEZE: {
      const long long values[] = {m.fp.freeze_cycle, m.fp.frozen, m.fp.frozen_found};
      return field >= 0 && field < 3 ? values[field] : 0;
    }
    case CUWB_TRACE_PULSE: {
      const PulseTrace& p = m.feed.pulses[index];
      const long long values[] = {p.cycle, p.seg, p.n, p.due, p.delivered};
      return field >= 0 && field < 5 ? values[field] : 0;
    }
    case CUWB_TRACE_SEGMENT: {
      const SegmentTrace& s = m.comb.segments[index];
      const long long values[] = {s.seg, s.ready_cycle, s.phase, s.product.re, s.product.im, s.u, s.v, s.reliable};
      return field >= 0 && field < 8 ? values[field] : 0;
    }
    case CUWB_TRACE_BANK: {
      const Cplx& c = m.comb.segments[index / NTAP].bank[index % NTAP];
      return field == 0 ? c.re : c.im;
    }
    case CUWB_TRACE_SCALAR:
      return m.scalar(index);
    case CUWB_TRACE_PLACED:
      return field == 0 ? m.corr.placed[index].first : m.corr.placed[index].second;
    case CUWB_TRACE_NOTCH: {
      const NotchWindow& w = m.fe.notch.windows[index];
      const long long values[] = {w.end_pair, w.power, w.lag1.re, w.lag1.im, w.lag32.re, w.lag32.im, w.detect, w.freq};
      return field >= 0 && field < 8 ? values[field] : 0;
    }
    default:
      return 0;
  }
}

void cuwb_model_cfg_reset(void) { unit().regs = RegFile(); }

void cuwb_model_cfg_write(int addr, unsigned data) { unit().regs.write(addr, data); }

void cuwb_model_acq_start(void) {
  unit().acq.arm(unit().regs.config());
  unit().block = BlockResult();
  unit().acq_stepped.arm(unit().regs.config());
  unit().acq_cycle = 0;
  unit().acq_nco = NcoCtrl();
  unit().acq_evt = AcqEvt();
  unit().acq_blk = BlkBeat();
}

void cuwb_model_acq_cycle(int valid, int chip, int re0, int im0, int re1, int im1, int sym_valid, int sym_start,
                          int sym_re, int sym_im, int match, int timeout, int abort) {
  UnitState& state = unit();
  int64_t t = ++state.acq_cycle;
  Smp smp;
  smp.valid = valid != 0;
  smp.chip = uint32_t(chip);
  smp.s0 = {re0, im0};
  smp.s1 = {re1, im1};
  SymOut sym;
  sym.valid = sym_valid != 0;
  sym.start = uint32_t(sym_start);
  sym.val = {sym_re, sym_im};
  state.acq_nco = state.acq_stepped.nco(t);
  state.acq_evt = state.acq_stepped.evt(t);
  state.acq_blk = state.acq_stepped.blk(t);
  state.acq_stepped.cycle(t, smp, sym, match != 0, timeout != 0, abort != 0);
}

long long cuwb_model_acq_out(int field) {
  const NcoCtrl& nco = unit().acq_nco;
  const AcqEvt& evt = unit().acq_evt;
  const BlkBeat& blk = unit().acq_blk;
  switch (field) {
    case CUWB_ACQ_OUT_NCO_VALID:
      return nco.valid;
    case CUWB_ACQ_OUT_NCO_INC:
      return nco.inc;
    case CUWB_ACQ_OUT_NCO_PHASE:
      return nco.phase;
    case CUWB_ACQ_OUT_NCO_DRIFT:
      return nco.drift;
    case CUWB_ACQ_OUT_FREQ:
      return evt.freq;
    case CUWB_ACQ_OUT_CONFIRM:
      return evt.confirm;
    case CUWB_ACQ_OUT_FALSE_DET:
      return evt.false_det;
    case CUWB_ACQ_OUT_BLK_START:
      return evt.blk_start;
    case CUWB_ACQ_OUT_BLK_VALID:
      return blk.valid;
    case CUWB_ACQ_OUT_BLK_FIRST:
      return blk.first;
    case CUWB_ACQ_OUT_BLK_LAST:
      return blk.last;
    case CUWB_ACQ_OUT_BLK_QUALIFIED:
      return blk.qualified;
    case CUWB_ACQ_OUT_BLK_LAG:
      return blk.lag;
    case CUWB_ACQ_OUT_BLK_RE:
      return blk.val.re;
    case CUWB_ACQ_OUT_BLK_IM:
      return blk.val.im;
    case CUWB_ACQ_OUT_LAG:
      return evt.lag;
    case CUWB_ACQ_OUT_GRID:
      return evt.grid;
    default:
      return 0;
  }
}

void cuwb_model_acq_sample(int chip, int re0, int im0, int re1, int im1) {
  Smp smp;
  smp.valid = true;
  smp.chip = uint32_t(chip);
  smp.s0 = {re0, im0};
  smp.s1 = {re1, im1};
  unit().acq.fold(smp);
}

void cuwb_model_acq_timeout(void) {
  unit().acq.confirmed = false;
  unit().acq.have_candidate = false;
}

void cuwb_model_acq_symbol(int start, int re, int im) {
  if (unit().acq.confirmed) unit().acq.add_symbol(uint32_t(start), {re, im});
}

int cuwb_model_acq_block(int block, int evaluate) {
  Acq& acq = unit().acq;
  BlockResult result = acq.correlate(block);
  if (evaluate && !acq.confirmed) acq.evaluate(result);
  if (acq.confirmed && result.outcome != OUT_CONFIRM) acq.qualify(result);
  unit().block = result;
  return result.det ? 1 : 0;
}

int cuwb_model_acq_lag(int lag, int field) {
  const BlockResult& b = unit().block;
  if (lag < 0 || lag >= int(b.cir.size())) return 0;
  return int(field == 0 ? b.cir[lag].re : b.cir[lag].im);
}

int cuwb_model_acq_key(int rank) {
  const BlockResult& b = unit().block;
  if (rank < 0 || rank >= int(b.key_lag.size())) return -1;
  return b.key_lag[rank];
}

long long cuwb_model_acq_result(int field) {
  const BlockResult& b = unit().block;
  const Acq& acq = unit().acq;
  switch (field) {
    case CUWB_ACQ_PEAK_LAG:
      return b.peak_lag;
    case CUWB_ACQ_PEAK_POW:
      return (long long)b.peak_pow;
    case CUWB_ACQ_SUM_OFF:
      return (long long)b.sum_off;
    case CUWB_ACQ_DET:
      return b.det;
    case CUWB_ACQ_OUTCOME:
      return b.outcome;
    case CUWB_ACQ_CONFIRMED:
      return acq.confirmed;
    case CUWB_ACQ_CANDIDATE:
      return acq.have_candidate ? acq.candidate : -1;
    case CUWB_ACQ_GRID:
      return acq.confirm_grid;
    case CUWB_ACQ_QUALIFIED:
      return b.qualified;
    case CUWB_ACQ_SYM_COUNT:
      return b.sym_count;
    case CUWB_ACQ_METRIC:
      return b.qual_metric;
    case CUWB_ACQ_CAND_LAG:
      return b.cand_lag;
    case CUWB_ACQ_CAND_PASS:
      return b.cand_pass;
    default:
      return 0;
  }
}

void cuwb_model_corr_start(void) {
  UnitState& u = unit();
  u.corr_record.clear();
  u.corr.arm(u.regs.config(), &u.corr_record);
  u.ready = BankReady();
  u.corr_cycle = 1;
}

int cuwb_model_corr_cycle(int valid, int chip, int re0, int im0, int re1, int im1, int blank, int pulse_valid, int pol,
                          int seg, int first, int last, int odd) {
  UnitState& u = unit();
  Smp smp;
  smp.valid = valid != 0;
  smp.blank = blank != 0;
  smp.chip = uint32_t(chip);
  smp.s0 = {re0, im0};
  smp.s1 = {re1, im1};
  if (smp.valid) u.corr_record.put(smp.chip, smp.s0, smp.s1, smp.blank);
  Pulse pulse;
  pulse.valid = pulse_valid != 0;
  pulse.pol = pol != 0;
  pulse.seg = seg;
  pulse.first = first != 0;
  pulse.last = last != 0;
  pulse.odd = odd != 0;
  u.corr.cycle(u.corr_cycle, smp, pulse, false);
  BankReady ready = u.corr.bank(u.corr_cycle);
  ++u.corr_cycle;
  if (ready.ready) u.ready = ready;
  return ready.ready ? 1 : 0;
}

int cuwb_model_corr_bank(int bank, int tap, int field) {
  if (bank < 0 || bank > 1 || tap < 0 || tap >= NTAP) return 0;
  const Cplx& c = unit().corr.banks[bank][tap];
  return int(field == 0 ? c.re : c.im);
}

void cuwb_model_corr_release(int bank) {
  if (bank == 0 || bank == 1) unit().corr.release(bank);
}

int cuwb_model_corr_ready(int field) {
  const BankReady& r = unit().ready;
  return field == 0 ? r.bank : (field == 1 ? r.seg : r.last_seg);
}

unsigned long long cuwb_model_corr_energy(int tap) {
  if (tap < 0 || tap >= STS_E_TAPS) return 0;
  return unit().corr.energy[tap];
}

unsigned long long cuwb_model_corr_energy_out(int tap) {
  if (tap < 0 || tap >= STS_E_TAPS) return 0;
  return unit().corr.energy_out[tap];
}

unsigned cuwb_model_corr_blank(int tap) {
  if (tap < 0 || tap >= STS_E_TAPS) return 0;
  return unit().corr.blank[tap];
}

unsigned cuwb_model_corr_blank_out(int tap) {
  if (tap < 0 || tap >= STS_E_TAPS) return 0;
  return unit().corr.blank_out[tap];
}

void cuwb_model_fp_start(int sts) {
  UnitState& u = unit();
  u.fp.arm(u.regs.config());
  u.fp.begin(sts != 0);
  u.fp_sts = sts != 0;
  u.fp_result = FpResult();
  u.fp_eval = FpEval();
  u.fp_pre_none = false;
  u.fp_pre_pow = 0;
  u.fp_pre_n = 0;
  u.fp_noncoh = false;
}

void cuwb_model_fp_reference(int pre_none, int pre_pow, int pre_n, int noncoh) {
  UnitState& u = unit();
  u.fp_pre_none = pre_none != 0;
  u.fp_pre_pow = uint32_t(pre_pow) & 0xFFFF;
  u.fp_pre_n = pre_n;
  u.fp_noncoh = noncoh != 0;
}

void cuwb_model_fp_energy(int tap, unsigned long long energy) {
  if (tap >= 0 && tap < STS_E_TAPS) unit().fp_energy[tap] = energy;
}

void cuwb_model_fp_blank(int tap, unsigned count) {
  if (tap >= 0 && tap < STS_E_TAPS) unit().fp_blank[tap] = count;
}

void cuwb_model_fp_tap(int addr, unsigned long long pow) { unit().fp.tap(addr, pow); }

void cuwb_model_fp_eval_ts(int win_base, int pre_fp, int slip, unsigned frac_sum, int frac_rmarker) {
  UnitState& u = unit();
  u.fp_eval = u.fp.evaluate();
  if (!u.fp_sts) return;
  u.fp.reference(pre_fp, u.fp_pre_none, u.fp_pre_pow, u.fp_pre_n, u.fp_noncoh);
  u.fp.sts_energy = u.fp_energy;
  u.fp.sts_blank = u.fp_blank;
  u.fp_result = u.fp.sts_result(u.fp_eval, uint32_t(win_base), slip, frac_sum, unsigned(frac_rmarker));
}

void cuwb_model_fp_eval(int win_base, int pre_fp) {
  // a fraction of 128 at every pulse and at the rmarker makes the aligner term zero
  Config cfg = unit().regs.config();
  unsigned pulses = unsigned(cfg.seg_count * cfg.seg_len * 64);
  cuwb_model_fp_eval_ts(win_base, pre_fp, 0, 128 * pulses, 128);
}

long long cuwb_model_fp_result(int field) {
  const UnitState& u = unit();
  const FpResult& r = u.fp_result;
  const FpEval& e = u.fp_eval;
  switch (field) {
    case CUWB_FP_NO_FP:
      return e.no_fp;
    case CUWB_FP_INCONSISTENT:
      return r.inconsistent;
    case CUWB_FP_TS_REL:
      return r.ts_rel;
    case CUWB_FP_TAP:
      return r.fp_tap;
    case CUWB_FP_FRAC:
      return r.fp_frac;
    case CUWB_FP_POW:
      return r.fp_pow;
    case CUWB_FP_PEAK_POW:
      return e.peak_code;
    case CUWB_FP_NOISE:
      return e.noise;
    case CUWB_FP_QUALITY:
      return r.quality;
    case CUWB_FP_THR:
      return e.thr;
    case CUWB_FP_PEAK_INDEX:
      return e.peak_index;
    case CUWB_FP_PRE_TAP:
      return e.no_fp ? -1 : e.span_base + e.fp_index;
    case CUWB_FP_INCOHERENT:
      return r.incoherent;
    case CUWB_FP_ENERGY:
      return (long long)r.energy;
    case CUWB_FP_BLANKED:
      return r.blanked;
    case CUWB_FP_BLANK_FP:
      return r.blank_fp;
    case CUWB_FP_BLANK_MIN:
      return r.blank_min;
    default:
      return 0;
  }
}

void cuwb_model_fp_arm(void) {
  UnitState& u = unit();
  u.fp_stepped.arm(u.regs.config());
  u.fp_cycle = 0;
}

void cuwb_model_fp_cycle(int abort, int valid, int first, int last, int sts, int addr, unsigned long long pow,
                         int blk_start, int confirm, int lag, int match, int timeout, int rmarker, int slip,
                         int win_base, unsigned frac_sum, int frac_rmarker, int noncoh) {
  UnitState& u = unit();
  CirBeat beat;
  beat.valid = valid != 0;
  beat.first = first != 0;
  beat.last = last != 0;
  beat.addr = addr;
  beat.pow = pow;
  CirBeat none;
  AcqEvt acq_evt;
  acq_evt.blk_start = blk_start != 0;
  acq_evt.confirm = confirm != 0;
  acq_evt.lag = lag;
  SfdEvt sfd_evt;
  sfd_evt.match = match != 0;
  sfd_evt.timeout = timeout != 0;
  sfd_evt.rmarker = uint32_t(rmarker);
  u.fp_stepped.cycle(u.fp_cycle, sts ? none : beat, sts ? beat : none, acq_evt, sfd_evt, uint32_t(win_base), slip,
                     frac_sum, unsigned(frac_rmarker), noncoh != 0, u.fp_energy, u.fp_blank, abort != 0);
  ++u.fp_cycle;
}

long long cuwb_model_fp_out(int field) {
  const UnitState& u = unit();
  const FirstPath& fp = u.fp_stepped;
  const FpResult& r = fp.result();
  int64_t t = u.fp_cycle - 1;
  switch (field) {
    case CUWB_FP_OUT_PRE_VALID:
      return fp.pre_fp(t).valid;
    case CUWB_FP_OUT_PRE_TAP:
      return fp.pre_fp(t).tap;
    case CUWB_FP_OUT_DONE:
      return fp.done(t) ? 1 : 0;
    case CUWB_FP_OUT_NO_FP:
      return r.no_fp;
    case CUWB_FP_OUT_INCONSISTENT:
      return r.inconsistent;
    case CUWB_FP_OUT_PRE_NONE:
      return r.pre_none;
    case CUWB_FP_OUT_TS_REL:
      return r.ts_rel;
    case CUWB_FP_OUT_TAP:
      return r.fp_tap;
    case CUWB_FP_OUT_FRAC:
      return r.fp_frac;
    case CUWB_FP_OUT_POW:
      return r.fp_pow;
    case CUWB_FP_OUT_PEAK_POW:
      return r.peak_pow;
    case CUWB_FP_OUT_NOISE:
      return r.noise;
    case CUWB_FP_OUT_QUALITY:
      return r.quality;
    case CUWB_FP_OUT_PRE_FP:
      return r.pre_fp;
    case CUWB_FP_OUT_PRE_POW:
      return r.pre_pow;
    case CUWB_FP_OUT_PRE_N:
      return r.pre_n;
    case CUWB_FP_OUT_LEVEL_PRE:
      return r.level_pre;
    case CUWB_FP_OUT_LEVEL_STS:
      return r.level_sts;
    case CUWB_FP_OUT_SHORT:
      return r.short_sts;
    case CUWB_FP_OUT_OTHER:
      return r.cons_other;
    case CUWB_FP_OUT_INCOHERENT:
      return r.incoherent;
    case CUWB_FP_OUT_ENERGY:
      return (long long)r.energy;
    case CUWB_FP_OUT_INDEX:
      return r.fp_index;
    case CUWB_FP_OUT_BLANKED:
      return r.blanked;
    case CUWB_FP_OUT_BLANK_FP:
      return r.blank_fp;
    case CUWB_FP_OUT_BLANK_MIN:
      return r.blank_min;
    default:
      return 0;
  }
}

}  // extern "C"
