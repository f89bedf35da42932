#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "cuwb_model.h"
#include "model_top.h"

using namespace cuwb;

namespace {

const char* EVENT_NAMES[] = {"DONE",     "RX_TIMEOUT", "SFD_TIMEOUT", "UNDERRUN",    "LENGTH",   "START_ERR",
                             "CFG_ERR",  "ADC_GAP",    "ABORTED",     "PRE_CONFIRM", "SFD_MATCH"};

struct RegName {
  int addr;
  const char* name;
};

const RegName RESULT_REGS[] = {
    {REG_RES_FLAGS, "RES_FLAGS"},   {REG_RES_TS_LO, "RES_TS_LO"},   {REG_RES_TS_HI, "RES_TS_HI"},
    {REG_RES_FP, "RES_FP"},         {REG_RES_POW, "RES_POW"},       {REG_RES_NOISE, "RES_NOISE"},
    {REG_RES_FREQ, "RES_FREQ"},     {REG_RES_GAIN, "RES_GAIN"},     {REG_RES_PHASE0, "RES_PHASE0"},
    {REG_RES_PHASE0 + 4, "RES_PHASE1"}, {REG_RES_PHASE0 + 8, "RES_PHASE2"}, {REG_RES_PHASE0 + 12, "RES_PHASE3"},
    {REG_RES_BLANK0, "RES_BLANK0"}, {REG_RES_BLANK0 + 4, "RES_BLANK1"}, {REG_RES_BLANK0 + 8, "RES_BLANK2"},
    {REG_RES_BLANK0 + 12, "RES_BLANK3"}, {REG_RES_NBI, "RES_NBI"}, {REG_CNT_FALSE_DET, "CNT_FALSE_DET"},
    {REG_CNT_SFD_TO, "CNT_SFD_TO"}, {REG_CNT_PRE_LOSS, "CNT_PRE_LOSS"},
};

void usage() {
  std::fprintf(stderr,
               "usage: cuwb_model STIM_DIR [--t0 N] [--abort CYCLE] [--trace] [--cir] [--check] [--units] [--fe FILE]\n"
               "  --abort  ABORT written with its setup cycle CYCLE cycles after the arm cycle\n"
               "  --trace  print the intermediate values\n"
               "  --cir    print both CIRs as stored\n"
               "  --check  compare against truth.txt and exit non-zero on a miss\n"
               "  --units  replay the unit entry points on the packet and compare\n"
               "  --fe     write the front-end samples before the aligner to FILE, int16 re, im and table index\n");
}

void print_results(const Model& m) {
  std::printf("events 0x%03x", m.events);
  for (int bit = 0; bit < 11; ++bit)
    if (m.events & (1u << bit)) std::printf(" %s", EVENT_NAMES[bit]);
  std::printf("\n");
  for (const RegName& reg : RESULT_REGS) std::printf("%-13s 0x%08x\n", reg.name, m.reg(reg.addr));
  const PacketResult& r = m.result;
  std::printf("ts_rel %lld (%.4f samples)\n", (long long)r.ts_rel, r.ts_rel / 64.0);
  std::printf("fp_tap %d fp_frac %d pre_fp %d fp_pow 0x%04x peak_pow 0x%04x noise 0x%04x quality %d\n", r.fp_tap,
              r.fp_frac, r.pre_fp, r.fp_pow, r.peak_pow, r.noise, r.quality);
  std::printf("no_fp %d inconsistent %d pre_none %d noncoh %d gain %d gain_changed %d slip %d\n", r.no_fp,
              r.inconsistent, r.pre_none, r.noncoh, r.gain, r.gain_changed, r.slip);
}

void print_trace(const Model& m, bool full) {
  std::printf("confirm cycle %lld lag %d grid %u\n", (long long)m.confirm_cycle, m.acq.confirm_lag,
              m.acq.confirm_grid);
  std::printf("match cycle %lld rmarker %u frozen pre_fp %d win_base %u\n", (long long)m.sfd.match_cycle,
              m.sfd.rmarker, m.fp.frozen_valid ? m.fp.frozen : -1, m.feed.win_base());
  std::printf("pulses consumed %lld delivered %lld late %lld frac_sum %llu frac_rmarker %u\n",
              (long long)m.feed.consumed, (long long)m.feed.delivered, (long long)m.feed.late,
              (unsigned long long)m.feed.frac_sum, m.feed.frac_rmarker);
  std::printf("blocks %zu symbols %zu passes %zu sfd timeouts %d preamble losses %d false detections %d\n",
              m.acq.blocks.size(), m.sfd.symbols.size(), m.sfd.pass_blocks.size(), m.sfd.timeouts, m.sfd.losses,
              m.cnt_false_det);
  std::printf("done cycle %lld end cycle %lld\n", (long long)m.done_cycle, (long long)m.end_cycle);
  std::printf("notch windows %zu enabled from pair %lld frequency %lld\n", m.fe.notch.windows.size(),
              (long long)m.fe.notch.enable_pair, (long long)m.fe.notch.freq_detected);
  if (!full) return;

  std::printf("\n# fe output, first 16 pairs\n");
  for (size_t k = 0; k + 1 < m.fe.x.size() && k < 32; k += 2)
    std::printf("pair %zu %lld %lld %lld %lld\n", k / 2, (long long)m.fe.x[k].re, (long long)m.fe.x[k].im,
                (long long)m.fe.x[k + 1].re, (long long)m.fe.x[k + 1].im);

  std::printf(
      "\n# blocks: block pass_start peak_lag peak_pow sum_off det evaluated outcome symbols qualified metric cand_lag "
      "cand_pass keyed\n");
  for (const BlockResult& b : m.acq.blocks) {
    std::printf("block %lld %lld %d %llu %llu %d %d %d %d %d %lld %d %d", (long long)b.block, (long long)b.pass_start,
                b.peak_lag, (unsigned long long)b.peak_pow, (unsigned long long)b.sum_off, b.det, b.evaluated,
                b.outcome, b.sym_count, b.qualified, (long long)b.qual_metric, b.cand_lag, b.cand_pass);
    for (int lag : b.key_lag) std::printf(" %d", lag);
    std::printf("\n");
  }

  std::printf("\n# symbols: number start re im cycle match lhs rhs lost loss_count run_index\n");
  for (const SymbolTrace& s : m.sfd.symbols)
    std::printf("symbol %d %u %lld %lld %lld %d %lld %lld %d %d %d\n", s.index, s.start, (long long)s.val.re,
                (long long)s.val.im, (long long)s.cycle, s.match, (long long)s.lhs, (long long)s.rhs, s.lost,
                s.loss_count, s.run_index);

  std::printf("\n# preamble passes and first paths\n");
  for (int64_t block : m.sfd.pass_blocks) std::printf("pass block %lld\n", (long long)block);
  for (size_t i = 0; i < m.fp.pre_results.size(); ++i)
    std::printf("pre_fp last_tap_cycle %lld tap %d block_end %lld pow 0x%04x pass %d\n",
                (long long)m.fp.pre_results[i].first, m.fp.pre_results[i].second, (long long)m.fp.pre_ends[i],
                m.fp.pre_kept[i].pow, m.fp.pre_kept[i].count);
  if (m.fp.frozen_valid)
    std::printf("frozen cycle %lld tap %d from a pass %d pow 0x%04x pass %d\n", (long long)m.fp.freeze_cycle,
                m.fp.frozen, m.fp.frozen_found, m.fp.frozen_pow, m.fp.frozen_count);

  std::printf("\n# segments: segment ready_cycle phase product_re product_im u v reliable strongest\n");
  for (const SegmentTrace& s : m.comb.segments) {
    std::printf("segment %d %lld %d %lld %lld %lld %lld %d", s.seg, (long long)s.ready_cycle, s.phase,
                (long long)s.product.re, (long long)s.product.im, (long long)s.u, (long long)s.v, s.reliable);
    for (int k : s.strong) std::printf(" %d", k);
    std::printf("\n");
  }
  const FpEval& e = m.fp.last_sts_eval;
  const FpResult& f = m.fp.result();
  std::printf("\n# sts first path: peak_index %d thr 0x%04x run_start %d fp_index %d pos %d window 0x%04x noise_taps %d\n",
              e.peak_index, e.thr, e.run_start, e.fp_index, e.pos, e.window_code, e.noise_taps);
  std::printf("levels per pulse: preamble %d sts %d (noncoh %d), sts short %d, other causes %d\n", f.level_pre,
              f.level_sts, f.noncoh, f.short_sts, f.cons_other);
  std::printf("pulse energy of the first-path tap %llu, incoherent %d\n", (unsigned long long)f.energy,
              f.incoherent);
  std::printf("pulse energy");
  for (uint64_t energy : m.corr.energy) std::printf(" %llu", (unsigned long long)energy);
  std::printf("\n");
  std::printf("blanked samples, largest over the pulse phases %u, blanked %d\n", f.blank_fp, f.blanked);
  std::printf("blanked samples");
  for (uint32_t count : m.corr.blank) std::printf(" %u", count);
  std::printf("\n");
}

void print_cir(const Model& m) {
  std::printf("\n# preamble cir: tap re im\n");
  for (int tap = 0; tap < m.cfg.sym_smp(); ++tap)
    std::printf("pre %d %d %d\n", tap, int(m.cir(0, 0, tap)), int(m.cir(0, 1, tap)));
  std::printf("\n# sts cir: tap re im noncoh\n");
  for (int tap = 0; tap < NTAP; ++tap)
    std::printf("sts %d %d %d %llu\n", tap, int(m.cir(1, 0, tap)), int(m.cir(1, 1, tap)),
                (unsigned long long)m.comb.noncoh[tap]);
}

double truth_value(const Model& m, const char* key, bool& found) {
  auto entry = m.stim.truth.find(key);
  found = entry != m.stim.truth.end();
  return found ? std::atof(entry->second.c_str()) : 0.0;
}

// noiseless-packet guarantees: confirmation, match at the rmarker, first path within 0.3 ns
int check(const Model& m) {
  int failures = 0;
  auto verdict = [&](bool ok, const char* what) {
    std::printf("check %-28s %s\n", what, ok ? "pass" : "FAIL");
    if (!ok) ++failures;
  };
  bool have_fp = false, have_peak = false;
  double fp_sample = truth_value(m, "fp_sample", have_fp);
  double peak_sample = truth_value(m, "peak_sample", have_peak);
  if (!have_fp || !have_peak) {
    std::printf("check truth.txt lacks fp_sample or peak_sample\n");
    return 1;
  }

  bool have_sat = false;
  double saturated = truth_value(m, "sat_chips", have_sat);
  verdict(have_sat && saturated == 0, "stimulus free of saturation");
  verdict((m.events & EV_PRE_CONFIRM) != 0, "preamble confirmed");
  verdict((m.events & EV_SFD_MATCH) != 0, "sfd matched");
  // a wrong match is a whole symbol off, so the rmarker only has to lie on one of the paths
  bool have_chip = false;
  double rmarker_chip = truth_value(m, "rmarker_chip", have_chip);
  double ratio = 1.0 + truth_value(m, "ppm", have_chip) * 1e-6;
  double delay_lo = 1e9, delay_hi = -1e9;
  auto delays = m.stim.truth.find("path_delay");
  if (delays != m.stim.truth.end()) {
    std::string text = delays->second;
    for (size_t pos = 0; pos < text.size();) {
      size_t comma = text.find(',', pos);
      double delay = std::atof(text.substr(pos, comma - pos).c_str());
      delay_lo = std::min(delay_lo, delay);
      delay_hi = std::max(delay_hi, delay);
      pos = comma == std::string::npos ? text.size() : comma + 1;
    }
  }
  double rmarker_delay = double(m.sfd.rmarker) - 2 * rmarker_chip / ratio;
  std::printf("rmarker %u, %.3f samples after the transmitted rmarker, paths at %.3f to %.3f, strongest %.3f\n",
              m.sfd.rmarker, rmarker_delay, delay_lo, delay_hi, peak_sample - 2 * rmarker_chip / ratio);
  verdict(rmarker_delay >= delay_lo - 2.0 && rmarker_delay <= delay_hi + 2.0, "rmarker on a path of the grid");
  verdict((m.events & EV_DONE) != 0 && m.result.valid, "result written");
  verdict(!m.result.no_fp, "first path found");
  double error_ns = (m.result.ts_rel / 64.0 - fp_sample) * 1e9 / (2 * 499.2e6);
  std::printf("first path %.4f samples, truth %.4f, error %.4f ns\n", m.result.ts_rel / 64.0, fp_sample, error_ns);
  verdict(std::fabs(error_ns) <= 0.3, "first path within 0.3 ns");
  std::printf("info inconsistent flag %d, preamble first path %d\n", int(m.result.inconsistent), m.result.pre_fp);
  return failures;
}

// unit entry points replayed on the packet, compared with the packet run
int check_units(const Model& m) {
  int failures = 0;
  auto verdict = [&](bool ok, const char* what) {
    std::printf("units %-28s %s\n", what, ok ? "pass" : "FAIL");
    if (!ok) ++failures;
  };
  cuwb_model_cfg_reset();
  for (const auto& reg : m.stim.regs.regs) cuwb_model_cfg_write(reg.first, reg.second);

  // acquisition blocks up to the confirmation
  cuwb_model_acq_start();
  bool acq_ok = true;
  size_t next = 0;
  for (const BlockResult& block : m.acq.blocks) {
    if (block.evaluated == false) break;
    int64_t last_chip = (block.block + 1) * m.cfg.blk_chips();
    for (; next < m.stream.size(); ++next) {
      const Smp& s = m.stream[next];
      if (!s.valid) continue;
      if (s.chip >= last_chip) break;
      cuwb_model_acq_sample(int(s.chip), int(s.s0.re), int(s.s0.im), int(s.s1.re), int(s.s1.im));
    }
    cuwb_model_acq_block(int(block.block), 1);
    acq_ok &= cuwb_model_acq_result(CUWB_ACQ_PEAK_LAG) == block.peak_lag;
    acq_ok &= cuwb_model_acq_result(CUWB_ACQ_DET) == block.det;
    acq_ok &= cuwb_model_acq_result(CUWB_ACQ_OUTCOME) == block.outcome;
    for (int lag = 0; lag < m.cfg.sym_smp(); ++lag)
      acq_ok &= cuwb_model_acq_lag(lag, 0) == block.cir[lag].re && cuwb_model_acq_lag(lag, 1) == block.cir[lag].im;
  }
  verdict(acq_ok, "acq blocks");

  // correlator on the delayed stream and the delivered pulses
  cuwb_model_corr_start();
  bool corr_ok = true;
  size_t pulse = 0;
  size_t segment = 0;
  for (int64_t t = 1; t < int64_t(m.stream.size()) + STS_DELAY; ++t) {
    Smp s = (t > STS_DELAY && t - STS_DELAY < int64_t(m.stream.size())) ? m.stream[t - STS_DELAY] : Smp();
    while (pulse < m.feed.pulses.size() && m.feed.pulses[pulse].cycle < t) ++pulse;
    bool deliver = pulse < m.feed.pulses.size() && m.feed.pulses[pulse].cycle == t && m.feed.pulses[pulse].delivered;
    int pol = 0, seg = 0, last = 0;
    if (deliver) {
      const PulseTrace& p = m.feed.pulses[pulse];
      int64_t index = int64_t(p.seg) * m.cfg.seg_len * 64 + p.n;
      const StsWord& word = m.stim.sts[size_t(index / 32)];
      pol = (word.data >> (index % 32)) & 1;
      seg = p.seg;
      last = p.n == m.cfg.seg_len * 64 - 1;
    }
    if (cuwb_model_corr_cycle(s.valid, int(s.chip), int(s.s0.re), int(s.s0.im), int(s.s1.re), int(s.s1.im), s.blank,
                              deliver, pol, seg, 0, last, int(m.feed.win_base() & 1))) {
      int bank = cuwb_model_corr_ready(0);
      corr_ok &= segment < m.comb.segments.size();
      for (int k = 0; k < NTAP && corr_ok; ++k)
        corr_ok &= cuwb_model_corr_bank(bank, k, 0) == m.comb.segments[segment].bank[k].re &&
                   cuwb_model_corr_bank(bank, k, 1) == m.comb.segments[segment].bank[k].im;
      cuwb_model_corr_release(bank);
      ++segment;
    }
  }
  verdict(corr_ok && segment == m.comb.segments.size(), "sts_corr banks");
  bool energy_ok = true;
  for (int r = 0; r < STS_E_TAPS; ++r)
    energy_ok &= cuwb_model_corr_energy(r) == m.corr.energy[r] && cuwb_model_corr_energy_out(r) == m.corr.energy[r];
  verdict(energy_ok, "sts_corr pulse energy");
  bool blank_ok = true;
  for (int r = 0; r < STS_E_TAPS; ++r)
    blank_ok &= cuwb_model_corr_blank(r) == m.corr.blank[r] && cuwb_model_corr_blank_out(r) == m.corr.blank[r];
  verdict(blank_ok, "sts_corr blanked samples");

  // first path on the final cir
  cuwb_model_fp_start(1);
  cuwb_model_fp_reference(m.result.pre_none, int(m.fp.frozen_pow), m.fp.frozen_count, m.result.noncoh);
  for (int r = 0; r < STS_E_TAPS; ++r) {
    cuwb_model_fp_energy(r, cuwb_model_corr_energy(r));
    cuwb_model_fp_blank(r, cuwb_model_corr_blank(r));
  }
  for (int k = 0; k < NTAP; ++k) {
    const Cplx& a = m.comb.coh[k];
    unsigned long long power = m.result.noncoh ? m.comb.noncoh[k] : (unsigned long long)(a.re * a.re + a.im * a.im);
    cuwb_model_fp_tap(k, power);
  }
  cuwb_model_fp_eval_ts(int(m.feed.win_base()), m.result.pre_fp, m.fe.slip(m.sfd.match_cycle), unsigned(m.feed.frac_sum),
                        int(m.feed.frac_rmarker));
  const PacketResult& r = m.result;
  bool fp_ok = cuwb_model_fp_result(CUWB_FP_NO_FP) == r.no_fp && cuwb_model_fp_result(CUWB_FP_TS_REL) == r.ts_rel &&
               cuwb_model_fp_result(CUWB_FP_TAP) == r.fp_tap && cuwb_model_fp_result(CUWB_FP_FRAC) == r.fp_frac &&
               cuwb_model_fp_result(CUWB_FP_NOISE) == r.noise && cuwb_model_fp_result(CUWB_FP_QUALITY) == r.quality &&
               cuwb_model_fp_result(CUWB_FP_INCONSISTENT) == r.inconsistent;
  verdict(fp_ok, "fp on the sts cir");
  return failures;
}

bool write_fe(const Model& m, const std::string& path) {
  std::FILE* file = std::fopen(path.c_str(), "wb");
  if (!file) return false;
  std::vector<int16_t> samples;
  samples.reserve(3 * m.fe.x.size());
  for (size_t k = 0; k < m.fe.x.size(); ++k) {
    samples.push_back(int16_t(m.fe.x[k].re));
    samples.push_back(int16_t(m.fe.x[k].im));
    samples.push_back(int16_t(k < m.fe.table_index.size() ? m.fe.table_index[k] : 0));
  }
  bool written = std::fwrite(samples.data(), sizeof(int16_t), samples.size(), file) == samples.size();
  return std::fclose(file) == 0 && written;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    usage();
    return 2;
  }
  std::string dir;
  long long t0 = 0;
  long long abort_cycle = -1;
  bool trace = false, cir = false, checking = false, units = false;
  std::string fe_file;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--t0") && i + 1 < argc) {
      t0 = std::atoll(argv[++i]);
    } else if (!std::strcmp(argv[i], "--abort") && i + 1 < argc) {
      abort_cycle = std::atoll(argv[++i]);
    } else if (!std::strcmp(argv[i], "--trace")) {
      trace = true;
    } else if (!std::strcmp(argv[i], "--cir")) {
      cir = true;
    } else if (!std::strcmp(argv[i], "--check")) {
      checking = true;
    } else if (!std::strcmp(argv[i], "--units")) {
      units = true;
    } else if (!std::strcmp(argv[i], "--fe") && i + 1 < argc) {
      fe_file = argv[++i];
    } else if (argv[i][0] == '-') {
      usage();
      return 2;
    } else {
      dir = argv[i];
    }
  }

  Model m;
  bool ok = m.run(dir, t0, abort_cycle);
  if (!ok) std::printf("model error: %s\n", m.error.c_str());
  for (const std::string& warning : range_warnings()) std::printf("range warning: %s\n", warning.c_str());
  print_results(m);
  print_trace(m, trace);
  if (cir) print_cir(m);
  if (!fe_file.empty() && !write_fe(m, fe_file)) {
    std::printf("model error: cannot write %s\n", fe_file.c_str());
    ok = false;
  }
  int failures = 0;
  if (checking) failures += check(m);
  if (units) failures += check_units(m);
  return failures == 0 && ok ? 0 : 1;
}
