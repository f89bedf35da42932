#include <cmath>

#include "model_units.h"

namespace cuwb {

namespace {

struct SineTable {
  std::array<int, 1024> sin_value{};
  std::array<int, 1024> cos_value{};

  SineTable() {
    const double pi = std::acos(-1.0);
    for (int p = 0; p < 1024; ++p) {
      double angle = 2.0 * pi * (p + 0.5) / 1024.0;
      sin_value[p] = int(std::lround(2047.0 * std::sin(angle)));
      cos_value[p] = int(std::lround(2047.0 * std::cos(angle)));
    }
  }
};

const SineTable& sine_table() {
  static const SineTable table;
  return table;
}

constexpr int64_t NCO_MOD = int64_t(1) << NCO_W;
constexpr int64_t ALIGN_MOD = int64_t(1) << DRIFT_W;

Cplx derotate(int64_t yr, int64_t yi, int64_t phi) {
  int p = int((phi >> 14) & 1023);
  int64_t c = sine_table().cos_value[p];
  int64_t s = sine_table().sin_value[p];
  int64_t zr = yr * c + yi * s;
  int64_t zi = yi * c - yr * s;
  return {clamp((zr + 1024) >> 11, -SMP_LIMIT, SMP_LIMIT), clamp((zi + 1024) >> 11, -SMP_LIMIT, SMP_LIMIT)};
}

constexpr int NBI_PAIRS = 2048;
constexpr int NBI_LAG = 32;
constexpr int NBI_WAIT = 64;
constexpr int NBI_BLOCK = 64;
constexpr int NBI_HOLD = 16;
constexpr int NBI_FLL = 4;
constexpr int NBI_ANGLE[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

int64_t wrap16(int64_t v) { return sext(uint64_t(v), 16); }

int64_t ones(int64_t v) { return v >= 0 ? v : -v - 1; }

}  // namespace

int Notch::angle(int64_t x, int64_t y) {
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 1 << 15;
  }
  for (int i = 0; i < 14; ++i) {
    int64_t nx, ny;
    if (y >= 0) {
      nx = x + (y >> i);
      ny = y - (x >> i);
      z += NBI_ANGLE[i];
    } else {
      nx = x - (y >> i);
      ny = y + (x >> i);
      z -= NBI_ANGLE[i];
    }
    x = nx;
    y = ny;
  }
  return int(wrap16(z));
}

void Notch::arm(const Config& config) {
  detect_on_ = config.nbi_en;
  threshold_ = config.nbi_thr;
  step_shift_ = config.nbi_mu;
  enabled = false;
  enable_pair = -1;
  freq_detected = 0;
  windows.clear();
  history_.fill(Cplx());
  sample_ = 0;
  power_ = 0;
  lag1_ = Cplx();
  lag32_ = Cplx();
  count_ = 0;
  weight_ = Cplx();
  gradient_.clear();
  freq_ = 0;
  phase_ = 0;
  theta_prev_ = 0;
}

void Notch::detect(bool blank, const Cplx& y0, const Cplx& y1, int64_t m) {
  for (const Cplx* y : {&y0, &y1}) {
    const Cplx& previous = history_[(sample_ - 1) & 63];
    const Cplx& distant = history_[(sample_ - NBI_LAG) & 63];
    if (!blank) {
      power_ += y->re * y->re + y->im * y->im;
      lag1_.re += y->re * previous.re + y->im * previous.im;
      lag1_.im += y->im * previous.re - y->re * previous.im;
      lag32_.re += y->re * distant.re + y->im * distant.im;
      lag32_.im += y->im * distant.re - y->re * distant.im;
    }
    history_[sample_ & 63] = *y;
    ++sample_;
  }
  if (blank || ++count_ < NBI_PAIRS) return;

  // window end, scaled to 12 bits
  NotchWindow window;
  window.end_pair = m;
  int64_t all = power_ | ones(lag1_.re) | ones(lag1_.im) | ones(lag32_.re) | ones(lag32_.im);
  int shift = 0;
  while ((all >> shift) >= 2048) ++shift;
  int64_t pn = power_ >> shift;
  Cplx r1{lag1_.re >> shift, lag1_.im >> shift};
  Cplx rd{lag32_.re >> shift, lag32_.im >> shift};
  int64_t threshold = (pn * threshold_) >> 8;
  window.power = pn;
  window.lag1 = r1;
  window.lag32 = rd;
  window.detect = detect_on_ && rd.re * rd.re + rd.im * rd.im > threshold * threshold;
  int64_t a1 = angle(r1.re, r1.im);
  int64_t ad = angle(rd.re, rd.im);
  int64_t f = zext(uint64_t(NBI_LAG * a1 + wrap16(ad - NBI_LAG * a1)), 21);
  window.freq = sext(uint64_t(8 * f), NCO_W);
  windows.push_back(window);
  if (window.detect && !enabled) {
    enabled = true;
    enable_pair = m + NBI_WAIT;
    freq_detected = window.freq;
  }
  power_ = 0;
  lag1_ = Cplx();
  lag32_ = Cplx();
  count_ = 0;
}

void Notch::start_block(int64_t block) {
  if (block >= 2) {
    const Cplx& g = gradient_[block - 2];
    weight_.re = sat(weight_.re + (g.re >> step_shift_), 24);
    weight_.im = sat(weight_.im + (g.im >> step_shift_), 24);
    gradient_.erase(block - 2);
  }
  gradient_[block] = Cplx();
  int theta = angle(weight_.re >> 8, weight_.im >> 8);
  if (block < NBI_HOLD)
    freq_ = zext(uint64_t(freq_detected), NCO_W);
  else
    freq_ = zext(uint64_t(freq_ + ((wrap16(theta - theta_prev_) + 8) >> NBI_FLL)), NCO_W);
  theta_prev_ = theta;
}

Cplx Notch::cancel(const Cplx& y, Cplx& gradient) {
  int p = int((phase_ >> 14) & 1023);
  int64_t c = sine_table().cos_value[p];
  int64_t s = sine_table().sin_value[p];
  Cplx w{weight_.re >> 12, weight_.im >> 12};
  Cplx u{w.re * c - w.im * s, w.re * s + w.im * c};
  Cplx e{clamp(y.re - ((u.re + 1024) >> 11), -1023, 1023), clamp(y.im - ((u.im + 1024) >> 11), -1023, 1023)};
  gradient.re += e.re * c + e.im * s;
  gradient.im += e.im * c - e.re * s;
  return e;
}

void Notch::pair(int64_t m, bool blank, Cplx& y0, Cplx& y1) {
  detect(blank, y0, y1, m);
  if (!enabled || m < enable_pair) return;

  // canceller block of 64 pairs
  int64_t offset = m - enable_pair;
  int64_t block = offset / NBI_BLOCK;
  if (offset % NBI_BLOCK == 0) start_block(block);
  Cplx g0, g1;
  Cplx e0 = cancel(y0, g0);
  phase_ = zext(uint64_t(phase_ + freq_), NCO_W);
  Cplx e1 = cancel(y1, g1);
  phase_ = zext(uint64_t(phase_ + freq_), NCO_W);
  if (blank) {
    y0 = Cplx();
    y1 = Cplx();
    return;
  }
  y0 = e0;
  y1 = e1;
  Cplx& gradient = gradient_[block];
  gradient.re += (g0.re + g1.re) >> 8;
  gradient.im += (g0.im + g1.im) >> 8;
  check_signed(gradient.re, 22, "notch gradient");
  check_signed(gradient.im, 22, "notch gradient");
}

uint32_t Notch::status(int64_t taken) const {
  if (!detect_on_) return 0;
  if (enable_pair < 0 || taken <= enable_pair) return 1u << 24;
  uint32_t state = taken > enable_pair + NBI_BLOCK * NBI_HOLD ? 3 : 2;
  return (state << 24) | uint32_t(zext(uint64_t(freq_detected), NCO_W));
}

void ChipRecord::put(uint32_t chip, const Cplx& a, const Cplx& b, bool blanked) {
  if (chip >= present.size()) {
    size_t size = std::max<size_t>(chip + 1, present.size() * 2);
    s0.resize(size);
    s1.resize(size);
    present.resize(size, 0);
    blank.resize(size, 0);
  }
  s0[chip] = a;
  s1[chip] = b;
  present[chip] = 1;
  blank[chip] = blanked ? 1 : 0;
}

Cplx ChipRecord::sample(int64_t index) const {
  if (index < 0) return {};
  uint64_t chip = uint64_t(index) >> 1;
  if (chip >= present.size() || !present[chip]) return {};
  return (index & 1) ? s1[chip] : s0[chip];
}

void FrontEnd::arm(const Config& config, const std::vector<AdcChip>* adc) {
  cfg_ = config;
  adc_ = adc;
  x.clear();
  table_index.clear();
  notch.arm(config);
  blank_.clear();
  out_.clear();
  out_slip_.clear();
  record_.clear();
  evt_ = FeEvt();
  hold_ = 0;
  dc_acc_re_ = 0;
  dc_acc_im_ = 0;
  phi_last_ = 0;
  inc_ = wrap(config.nco_start, NCO_W);
  nco_pair_ = -1;
  align_acc_ = int64_t(1) << 23;
  excursion_ = 0;
  whole_ = 0;
  rate_ = 0;
  rate_cycle_ = -1;
  confirm_cycle_ = -1;
  gain_changed_cycle_ = -1;
  last_chip_ = 0;
  end_ = INT64_MAX;
  taken_ = 0;
}

AdcChip FrontEnd::pair(int64_t m) const {
  if (m >= 0 && m < int64_t(adc_->size())) return (*adc_)[m];
  AdcChip idle;
  if (!adc_->empty()) idle.gain = adc_->back().gain;
  return idle;
}

void FrontEnd::take_pair(int64_t m) {
  AdcChip in = pair(m);

  // saturation blanking
  bool blank;
  if (in.sat) {
    hold_ = cfg_.blank_hold;
    blank = true;
  } else {
    blank = hold_ != 0;
    if (hold_ != 0) --hold_;
  }

  // dc removal
  int64_t est_re = dc_acc_re_ >> cfg_.dc_shift;
  int64_t est_im = dc_acc_im_ >> cfg_.dc_shift;
  int64_t y0r = 0, y0i = 0, y1r = 0, y1i = 0;
  if (!blank) {
    y0r = 4 * in.i0 - est_re;
    y1r = 4 * in.i1 - est_re;
    y0i = 4 * in.q0 - est_im;
    y1i = 4 * in.q1 - est_im;
    dc_acc_re_ += 2 * (in.i0 + in.i1) - est_re;
    dc_acc_im_ += 2 * (in.q0 + in.q1) - est_im;
    check_signed(dc_acc_re_, 25, "dc accumulator");
    check_signed(dc_acc_im_, 25, "dc accumulator");
  }

  // interferer notch
  Cplx y0{y0r, y0i};
  Cplx y1{y1r, y1i};
  notch.pair(m, blank, y0, y1);
  y0r = y0.re;
  y0i = y0.im;
  y1r = y1.re;
  y1i = y1.im;

  // nco phase of both samples
  int64_t phi0 = 0;
  bool change = nco_pair_ == m;
  if (m > 0) phi0 = phi_last_ + inc_ + (change ? nco_pending_.phase : 0);
  phi0 = zext(uint64_t(phi0), NCO_W);
  if (change) {
    inc_ = wrap(nco_pending_.inc, NCO_W);
    nco_pair_ = -1;
  }
  int64_t phi1 = zext(uint64_t(phi0 + inc_), NCO_W);
  phi_last_ = phi1;

  // derotation and clamp
  x.push_back(derotate(y0r, y0i, phi0));
  x.push_back(derotate(y1r, y1i, phi1));
  table_index.push_back(uint16_t((phi0 >> 14) & 1023));
  table_index.push_back(uint16_t((phi1 >> 14) & 1023));
  blank_.push_back(blank ? 1 : 0);
  taken_ = m + 1;
}

void FrontEnd::step_pair(int64_t t, int64_t m) {
  bool drop = false;
  if (confirm_cycle_ >= 0 && t >= confirm_cycle_ + 1) {
    int64_t next = align_acc_ - rate_;
    if (next < 0) {
      align_acc_ = next + ALIGN_MOD;
      if (excursion_ == -1) {
        excursion_ = 0;
        --whole_;
      } else {
        --excursion_;
      }
    } else if (next >= ALIGN_MOD) {
      align_acc_ = next - ALIGN_MOD;
      if (excursion_ == 1) {
        excursion_ = 0;
        ++whole_;
        drop = true;
      } else {
        ++excursion_;
      }
    } else {
      align_acc_ = next;
    }
  }

  auto sample = [this](int64_t k) { return (k < 0 || k >= int64_t(x.size())) ? Cplx() : x[k]; };
  auto blanked = [this](int64_t p) { return p >= 0 && p < int64_t(blank_.size()) && blank_[p]; };

  Smp out;
  out.valid = !drop;
  out.s0 = sample(2 * m + excursion_);
  out.s1 = sample(2 * m + 1 + excursion_);
  out.blank = blanked(m) || (excursion_ == -1 && blanked(m - 1)) || (excursion_ == 1 && blanked(m + 1));
  out.chip = uint32_t(zext(uint64_t(m - whole_), CHIP_W));
  if (drop) out.chip = last_chip_;
  out.frac = unsigned(align_acc_ >> 16);
  last_chip_ = out.chip;
  evt_.slip = int(clamp(2 * whole_ + excursion_, -128, 127));

  int64_t cycle = t + 2;
  if (int64_t(out_.size()) <= cycle) {
    out_.resize(cycle + 1);
    out_slip_.resize(cycle + 1, evt_.slip);
  }
  out_[cycle] = out;
  out_slip_[cycle] = evt_.slip;
  if (out.valid) record_.put(out.chip, out.s0, out.s1, out.blank);
}

void FrontEnd::cycle(int64_t t, const NcoCtrl& nco, bool confirm, bool feed_done, bool abort) {
  // window end
  if (feed_done && t + 160 < end_) end_ = t + 160;
  if (abort && t < end_) end_ = t;

  // pair intake
  if (t >= 1 && t <= end_) take_pair(t - 1);

  // gain hold
  if (confirm_cycle_ >= 0 && t > confirm_cycle_ && t <= end_ && gain_changed_cycle_ < 0 &&
      pair(t - 1).gain != evt_.gain)
    gain_changed_cycle_ = t + 1;

  // drift rate
  if (rate_cycle_ >= 0 && t == rate_cycle_) {
    rate_ = rate_pending_;
    rate_cycle_ = -1;
  }

  // aligner step
  int64_t m = t - 11;
  if (m >= 0 && m < taken_) step_pair(t, m);

  // controls taken in this cycle
  if (confirm && confirm_cycle_ < 0) {
    confirm_cycle_ = t;
    evt_.gain = pair(t - 1).gain;
  }
  if (nco.valid) {
    nco_pair_ = t + 1;
    nco_pending_ = nco;
    int64_t drift = wrap(nco.drift, DRIFT_W);
    rate_pending_ = sat((drift * cfg_.drift_ratio) >> 15, 24);
    rate_cycle_ = t + 18;
  }
}

int FrontEnd::slip(int64_t t) const {
  if (out_slip_.empty() || t < 0) return 0;
  return out_slip_[std::min<int64_t>(t, int64_t(out_slip_.size()) - 1)];
}

bool FrontEnd::gain_changed(int64_t t) const { return gain_changed_cycle_ >= 0 && t >= gain_changed_cycle_; }

void FrontEnd::count_blank(int64_t t, const SegState& next_state) {
  Smp delayed = smp_sts(t);
  if (!delayed.valid || !delayed.blank || !next_state.active) return;
  uint32_t& count = evt_.blanked[next_state.seg];
  count = uint32_t(std::min<uint64_t>(count + 2, (1u << BLANK_W) - 1));
}

Smp FrontEnd::smp(int64_t t) const {
  if (t < 0 || t >= int64_t(out_.size())) return {};
  return out_[t];
}

Smp FrontEnd::smp_sts(int64_t t) const {
  if (t <= STS_DELAY) return {};
  return smp(t - STS_DELAY);
}

}  // namespace cuwb
