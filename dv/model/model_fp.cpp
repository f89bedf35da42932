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
  freeze_cycle = -1;
  pre_results.clear();
  last_sts_eval = FpEval();
  available_valid_ = false;
  incoming_cycle_ = -1;
  pre_receiving_ = false;
  pre_ready_cycle_ = -1;
  wait_until_ = -1;
  wait_ready_ = -1;
  match_cycle_ = -1;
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
  // curvature of the pulse for a path on the tap, which makes den 223 there.
  const int64_t pulse_curvature = 223;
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

int FirstPath::wait_limit() const {
  int peak = cfg_.peak_tap();
  int base = std::max(0, peak + peak / 4 - NTAP);
  int64_t spare = (int64_t(base) - peak - cfg_.win_pre) >> 1;
  return int(std::min<int64_t>(4095, 249 + cfg_.spread + int64_t(cfg_.sts_offset) + spare));
}

FpResult FirstPath::sts_result(const FpEval& eval, uint32_t win_base, int pre_fp, bool pre_found, int slip,
                               uint64_t frac_sum, unsigned frac_rmarker) {
  FpResult res;
  res.no_fp = eval.no_fp;
  res.peak_pow = eval.peak_code;
  res.noise = eval.noise;
  res.pre_fp = pre_fp;
  res.thr = eval.thr;
  res.peak_index = eval.peak_index;
  res.span_first = eval.run_start;

  int64_t pos = eval.no_fp ? 0 : eval.pos;
  res.pos = int(pos);
  uint32_t fp_code = eval.no_fp ? 0 : span_[eval.fp_index];

  // consistency against the preamble first path
  bool far = std::llabs(pos - 64 * int64_t(cfg_.win_pre)) > 64 * int64_t(cfg_.cons_taps);
  uint32_t floor_code = pack_power(lin_power(fp_code) * cfg_.cons_pow / 256);
  res.inconsistent = eval.no_fp || !pre_found || far || uint32_t(eval.window_code) < floor_code;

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

void FirstPath::cycle(int64_t t, const CirBeat& pre, const CirBeat& sts, bool match, uint32_t win_base, int slip,
                      uint64_t frac_sum, unsigned frac_rmarker, bool abort) {
  if (abort) {
    available_valid_ = false;
    incoming_cycle_ = -1;
    pre_receiving_ = false;
    pre_ready_cycle_ = -1;
    wait_until_ = -1;
    wait_ready_ = -1;
    frozen_valid = false;
    frozen_found = false;
    freeze_cycle = -1;
    done_cycle_ = -1;
    return;
  }

  // latest preamble result
  if (incoming_cycle_ == t) {
    available_valid_ = true;
    available_tap_ = incoming_tap_;
    incoming_cycle_ = -1;
  }

  // A pass whose first tap comes in the match cycle is in progress, so the
  // first tap is seen before the freeze is decided.
  const CirBeat& beat = pre.valid ? pre : sts;
  if (beat.valid && beat.first && !sts.valid) {
    pre_receiving_ = true;
    pre_ready_cycle_ = -1;
  }

  // freeze at the match, or wait for the pass in progress
  auto freeze = [&]() {
    frozen_found = available_valid_;
    frozen = available_valid_ ? available_tap_ : cfg_.peak_tap();
    frozen_valid = true;
    freeze_cycle = t;
    wait_until_ = -1;
    wait_ready_ = -1;
  };
  if (match && match_cycle_ < 0) {
    match_cycle_ = t;
    slip_ = slip;
    bool in_progress = pre_receiving_ || pre_ready_cycle_ > t;
    if (in_progress) {
      wait_until_ = t + wait_limit();
      wait_ready_ = pre_receiving_ ? -1 : pre_ready_cycle_;
    } else {
      freeze();
    }
  } else if (wait_until_ >= 0 && (t == wait_until_ || t == wait_ready_)) {
    freeze();
  }

  // passes
  if (beat.valid) {
    if (beat.first) begin(sts.valid);
    tap(beat.addr, beat.pow);
    if (beat.last) {
      FpEval eval = evaluate();
      if (!sts_) {
        int result = eval.no_fp ? -1 : eval.span_base + eval.fp_index;
        pre_results.emplace_back(t, result);
        pre_receiving_ = false;
        pre_ready_cycle_ = t + 37;
        if (wait_until_ >= 0 && wait_ready_ < 0) wait_ready_ = std::min(pre_ready_cycle_, wait_until_);
        if (!eval.no_fp) {
          incoming_cycle_ = t + 37;
          incoming_tap_ = result;
        }
      } else {
        last_sts_eval = eval;
        result_ = sts_result(eval, win_base, frozen_valid ? frozen : 0, frozen_valid && frozen_found, slip_, frac_sum,
                             frac_rmarker);
        done_cycle_ = t + 58;
      }
    }
  }
}

PreFp FirstPath::pre_fp(int64_t t) const {
  PreFp out;
  out.valid = frozen_valid && t > freeze_cycle;
  out.tap = out.valid ? frozen : 0;
  return out;
}

}  // namespace cuwb
