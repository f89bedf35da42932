#include <algorithm>
#include <cmath>

#include "model_units.h"

namespace cuwb {

namespace {

const std::array<int, 64>& log_table() {
  static const std::array<int, 64> table = [] {
    std::array<int, 64> t{};
    for (int n = 0; n < 64; ++n) t[n] = int(std::floor(64.0 * std::log2(1.0 + (2.0 * n + 1.0) / 128.0) + 0.5));
    return t;
  }();
  return table;
}

int log_code(uint32_t code) { return 64 * int(code >> 10) + log_table()[(code & 1023) >> 4]; }

int64_t mantissa(uint32_t code) { return (code >> 10) == 0 ? int64_t(code) : int64_t(1024 + (code & 1023)); }

int shift(uint32_t code) { return (code >> 10) == 0 ? 0 : int((code >> 10) - 1); }

// log2 of a count in the units of log_code, for the per-pulse levels
int64_t log_count(int64_t count) { return log_code(pack_power((unsigned __int128)count * 1024)) - 64; }

uint32_t pair_code(uint32_t first, uint32_t second) {
  uint32_t hi = std::max(first, second);
  uint32_t lo = std::min(first, second);
  int64_t sum = mantissa(hi) + (mantissa(lo) >> (shift(hi) - shift(lo)));
  uint32_t code = pack_power((unsigned __int128)sum << shift(hi));
  return (code >> 10) > 63 ? 0xFFFF : code;
}

}  // namespace

uint32_t pack_power(unsigned __int128 power) {
  if (power < 1024) return uint32_t(power);
  int e = 0;
  for (unsigned __int128 v = power; v > 1; v >>= 1) ++e;
  uint32_t mantissa = uint32_t(power >> (e - 10)) - 1024;
  return uint32_t((e - 9) << 10) | mantissa;
}

unsigned __int128 lin_power(uint32_t code) {
  uint32_t exponent = code >> 10;
  uint32_t mantissa = code & 1023;
  if (exponent == 0) return mantissa;
  return (unsigned __int128)(1024 + mantissa) << (exponent - 1);
}

void FirstPath::arm(const Config& config) {
  cfg_ = config;
  sts_ = false;
  frozen = 0;
  frozen_valid = false;
  frozen_found = false;
  frozen_pow = 0;
  frozen_count = 0;
  noncoh = false;
  sts_energy.fill(0);
  sts_blank.fill(0);
  freeze_cycle = -1;
  pre_results.clear();
  pre_ends.clear();
  pre_kept.clear();
  last_sts_eval = FpEval();
  kept_.clear();
  incoming_cycle_ = -1;
  pass_end_ = 0;
  pass_epoch_ = 0;
  passes_ = 0;
  pass_count_ = 0;
  receiving_ = false;
  epoch_ = 0;
  block_starts_ = 0;
  confirm_lag_ = 0;
  matched_ = false;
  slip_ = 0;
  done_cycle_ = -1;
  result_ = FpResult();
}

void FirstPath::begin(bool sts) {
  sts_ = sts;
  span_.fill(0);
  hist_.fill(0);
  peak_index_ = 0;
  peak_code_ = 0;
  peak_seen_ = false;
  window_code_ = 0;
  noise_taps_ = 0;
}

void FirstPath::geometry(int& base, int& length, int& noise_lo, int& noise_hi) const {
  if (sts_) {
    base = 0;
    length = NTAP;
    noise_lo = std::min(224, std::max(192, cfg_.win_pre + 160));
    noise_hi = NTAP - 1;
    return;
  }
  int n = cfg_.sym_smp();
  int quarter = n / 4;
  int p = cfg_.peak_tap();
  int h = p / 4;
  base = std::max(0, p + h - NTAP);
  length = p + h - base;
  noise_lo = p + quarter;
  noise_hi = p + 3 * quarter - 1;
}

void FirstPath::tap(int addr, uint64_t pow) {
  int base, length, noise_lo, noise_hi;
  geometry(base, length, noise_lo, noise_hi);
  uint32_t code = pack_power(pow);

  int index = addr - base;
  if (index >= 0 && index < length) {
    span_[index] = code;
    if (!peak_seen_ || code > peak_code_ || (code == peak_code_ && index < peak_index_)) {
      peak_code_ = code;
      peak_index_ = index;
      peak_seen_ = true;
    }
  }
  if (addr >= noise_lo && addr <= noise_hi) {
    ++hist_[std::min<uint32_t>(63, code / 512)];
    ++noise_taps_;
  }
  if (sts_ && addr >= cfg_.win_pre - 1 && addr <= cfg_.win_pre + 1 && code > window_code_) window_code_ = code;
}

FpEval FirstPath::evaluate() {
  FpEval eval;
  int base, length, noise_lo, noise_hi;
  geometry(base, length, noise_lo, noise_hi);
  eval.span_base = base;
  eval.span_len = length;
  eval.peak_index = peak_index_;
  eval.peak_code = int(peak_code_);
  eval.window_code = int(window_code_);
  eval.noise_taps = noise_taps_;

  // noise quantile
  std::array<uint32_t, 64> cumulative{};
  uint32_t running = 0;
  for (int b = 0; b < 64; ++b) {
    running += hist_[b];
    cumulative[b] = running;
  }
  uint32_t total = cumulative[63];
  if (total != 0) {
    uint32_t rank = total * uint32_t(cfg_.quantile) / 64;
    int bin = 0;
    while (cumulative[bin] <= rank) ++bin;
    uint32_t below = bin == 0 ? 0 : cumulative[bin - 1];
    uint32_t count = cumulative[bin] - below;
    uint32_t offset = rank - below;
    eval.noise = int(512 * bin + (2 * offset + 1) * 256 / count);
  }

  // threshold
  uint32_t noise_thr = pack_power(lin_power(eval.noise) * cfg_.noise_factor / 8);
  uint32_t peak_thr = pack_power(lin_power(peak_code_) * cfg_.peak_frac / 256);
  uint32_t thr = std::max(noise_thr, peak_thr);
  eval.thr = int(thr);

  // tap pairs, the neighbour past the span counting as zero
  std::array<uint32_t, NTAP> pair{};
  for (int i = 0; i < length && i < NTAP; ++i)
    pair[i] = pair_code(span_[i], i + 1 < length && i + 1 < NTAP ? span_[i + 1] : 0);

  // search back from the peak
  auto above = [&](int i) { return i < length && i < NTAP && pair[i] >= thr; };
  int start = -1;
  for (int i = 0; i <= peak_index_ && start < 0; ++i) {
    bool run = true;
    for (int r = 0; r < cfg_.run_len && run; ++r) run = above(i + r);
    if (run) start = i;
  }
  eval.no_fp = peak_code_ < thr || start < 0;
  eval.run_start = start;
  if (eval.no_fp) return eval;

  int j = start;
  while (!(j == length - 1 || span_[j + 1] <= span_[j])) ++j;
  eval.fp_index = j;

  // sub-tap interpolation on the logarithms
  // A neighbour missing at the span edge is set so that the parabola has the
  // curvature of the pulse for a path on the tap, which makes den EDGE_CURV there.
  const int64_t pulse_curvature = cfg_.edge_curv;
  int64_t lb = log_code(span_[j]);
  int64_t la = j == 0 ? 0 : log_code(span_[j - 1]);
  int64_t lc = j == length - 1 ? 0 : log_code(span_[j + 1]);
  if (j == 0) la = 2 * lb - lc - pulse_curvature;
  if (j == length - 1) lc = 2 * lb - la - pulse_curvature;
  int64_t q;
  if (la > lb || lc > lb) {
    q = 32;
  } else {
    int64_t den = 2 * lb - la - lc;
    int64_t mag = std::llabs(lc - la);
    q = den == 0 ? 0 : (64 * mag + den) / (2 * den);
  }
  eval.pos = int(lc >= la ? 64 * j + q : std::max<int64_t>(0, 64 * j - q));
  return eval;
}

void FirstPath::reference(int pre_fp, bool pre_none, uint32_t pre_pow, int pre_n, bool noncoh_sum) {
  frozen_valid = true;
  frozen_found = !pre_none;
  frozen = pre_fp;
  frozen_pow = pre_none ? 0 : pre_pow;
  frozen_count = pre_none ? 0 : pre_n;
  noncoh = noncoh_sum;
}

FpResult FirstPath::sts_result(const FpEval& eval, uint32_t win_base, int slip, uint64_t frac_sum,
                               unsigned frac_rmarker) {
  FpResult res;
  res.no_fp = eval.no_fp;
  res.peak_pow = eval.peak_code;
  res.noise = eval.noise;
  res.pre_fp = frozen_valid ? frozen : 0;
  res.pre_none = frozen_valid && !frozen_found;
  res.pre_pow = int(frozen_pow);
  res.pre_n = frozen_count;
  res.noncoh = noncoh;
  res.thr = eval.thr;
  res.peak_index = eval.peak_index;
  res.span_first = eval.run_start;

  int64_t pos = eval.no_fp ? 0 : eval.pos;
  res.pos = int(pos);
  uint32_t fp_code = eval.no_fp ? 0 : span_[eval.fp_index];

  // consistency against the preamble first path
  bool far = std::llabs(pos - 64 * int64_t(cfg_.win_pre)) > 64 * int64_t(cfg_.cons_taps);
  uint32_t floor_code = pack_power(lin_power(fp_code) * cfg_.cons_pow / 256);

  // power per pulse at the preamble first path, preamble against STS
  int64_t nonzero = 0;
  for (int e = 0; e < cfg_.code_len; ++e) nonzero += cfg_.code[e] == 1 || cfg_.code[e] == 3;
  int64_t segments = cfg_.seg_count;
  int64_t pulses = 64 * int64_t(cfg_.seg_len);
  int64_t window_log = log_code(uint32_t(eval.window_code));
  res.level_pre = int(log_code(frozen_pow) - 2 * log_count(8 * nonzero * frozen_count));
  res.level_sts = int(noncoh ? window_log - 2 * log_count(pulses) - log_count(segments)
                             : window_log - 2 * log_count(segments * pulses));
  res.short_sts = res.level_sts + 2 * int64_t(cfg_.cons_pre) < res.level_pre;

  // coherence, the first-path power against the energy of its tap
  res.fp_index = eval.no_fp ? 0 : eval.fp_index;
  res.energy = sts_energy[res.fp_index % STS_E_TAPS];
  res.incoherent = log_code(fp_code) < log_code(pack_power(res.energy)) + COH_MIN;

  // blanking of every pulse phase, against all pulses: the taps that place the first path and
  // the peak and noise region that set the threshold can lie at any phase
  res.blank_fp = *std::max_element(sts_blank.begin(), sts_blank.end());
  res.blanked = BLANK_SHARE * int64_t(res.blank_fp) > segments * pulses;

  res.cons_other = eval.no_fp || res.pre_none || far || uint32_t(eval.window_code) < floor_code;
  res.inconsistent = res.cons_other || res.short_sts || res.incoherent || res.blanked;

  if (eval.no_fp) return res;
  res.fp_tap = int(pos / 64);
  res.fp_frac = int(pos % 64);
  res.fp_pow = int(fp_code);
  int64_t delta = log_code(fp_code) - log_code(uint32_t(eval.noise));
  res.quality = int(std::max<int64_t>(0, (771 * delta + 2048) >> 12));
  int64_t units = int64_t(cfg_.seg_count) * cfg_.seg_len;
  res.frac_term = int64_t((frac_rmarker + 2) / 4) - int64_t((frac_sum + 128 * uint64_t(units)) / (256 * uint64_t(units)));
  int64_t sample = int64_t(win_base) - 2 * int64_t(cfg_.sts_offset) + res.fp_tap + slip;
  res.ts_rel = wrap(64 * sample + res.fp_frac + res.frac_term, TS_W);
  return res;
}

void FirstPath::cycle(int64_t t, const CirBeat& pre, const CirBeat& sts, const AcqEvt& acq_evt,
                      const SfdEvt& sfd_evt, uint32_t win_base, int slip, uint64_t frac_sum, unsigned frac_rmarker,
                      bool noncoh_sum, const StsEnergy& energy, const StsBlank& blank, bool abort) {
  if (abort) {
    receiving_ = false;
    kept_.clear();
    incoming_cycle_ = -1;
    ++epoch_;
    passes_ = 0;
    matched_ = false;
    frozen_valid = false;
    frozen_found = false;
    freeze_cycle = -1;
    done_cycle_ = -1;
    return;
  }

  // block count and confirmed lag place each pass
  if (acq_evt.blk_start) ++block_starts_;
  if (acq_evt.confirm) confirm_lag_ = acq_evt.lag;

  // results from cycle 37 of their pass, the nine latest kept
  if (incoming_cycle_ == t) {
    incoming_cycle_ = -1;
    if (incoming_epoch_ == epoch_) {
      kept_.push_back(incoming_);
      if (int(kept_.size()) > KEPT) kept_.pop_front();
    }
  }

  // passes, taps after an abort without a new first tap ignored
  const CirBeat& beat = pre.valid ? pre : sts;
  if (beat.valid && (beat.first || receiving_)) {
    receiving_ = !beat.last;
    if (beat.first) {
      begin(sts.valid);
      if (sts.valid) {
        noncoh = noncoh_sum;
      } else {
        pass_end_ = 8 * int64_t(cfg_.sym_smp()) * std::max<int64_t>(block_starts_ - 1, 0) + confirm_lag_;
        pass_epoch_ = epoch_;
        pass_count_ = ++passes_;
      }
    }
    tap(beat.addr, beat.pow);
    if (beat.last) {
      FpEval eval = evaluate();
      if (!sts_) {
        int result = eval.no_fp ? -1 : eval.span_base + eval.fp_index;
        uint32_t power = eval.no_fp ? 0 : span_[eval.fp_index];
        pre_results.emplace_back(t, result);
        pre_ends.push_back(pass_end_);
        pre_kept.push_back({result, pass_end_, power, pass_count_});
        if (!eval.no_fp) {
          incoming_cycle_ = t + 37;
          incoming_ = {result, pass_end_, power, pass_count_};
          incoming_epoch_ = pass_epoch_;
        }
      } else {
        last_sts_eval = eval;
        sts_energy = energy;
        sts_blank = blank;
        result_ = sts_result(eval, win_base, slip_, frac_sum, frac_rmarker);
        done_cycle_ = t + 58;
      }
    }
  }

  // A timeout drops the kept results and every pass still in progress.
  if (sfd_evt.timeout) {
    kept_.clear();
    ++epoch_;
    passes_ = 0;
  }

  // freeze from the latest pass whose block ends before the SFD
  if (sfd_evt.match && !matched_) {
    matched_ = true;
    slip_ = slip;
    int64_t sfd_start = int64_t(sfd_evt.rmarker) - int64_t(cfg_.sfd_len) * cfg_.sym_smp();
    frozen_found = false;
    frozen_pow = 0;
    frozen_count = 0;
    for (auto it = kept_.rbegin(); it != kept_.rend(); ++it) {
      if (it->end <= sfd_start) {
        frozen_found = true;
        frozen = it->tap;
        frozen_pow = it->pow;
        frozen_count = it->count;
        break;
      }
    }
    if (!frozen_found) frozen = cfg_.peak_tap();
    frozen_valid = true;
    freeze_cycle = t + 1;
  }
}

PreFp FirstPath::pre_fp(int64_t t) const {
  PreFp out;
  out.valid = frozen_valid && t > freeze_cycle;
  out.tap = out.valid ? frozen : 0;
  return out;
}

}  // namespace cuwb
