#include "model_units.h"

namespace cuwb {

void StsCorr::arm(const Config& config, const ChipRecord* record) {
  cfg_ = config;
  record_ = record;
  for (auto& bank : banks) bank.assign(NTAP, Cplx());
  energy.fill(0);
  placed.clear();
  discarded = 0;
  grid_set_ = false;
  parity_ = 0;
  phase_ = 0;
  prev_position_ = 7;
  waiting_ = false;
  open_.clear();
  ready_.clear();
}

void StsCorr::release(int bank) { banks[bank].assign(NTAP, Cplx()); }

void StsCorr::close_window(int64_t t, const SlotPulse& pulse) {
  std::vector<Cplx>& bank = banks[pulse.seg % 2];
  int sign = pulse.pol ? 1 : -1;
  for (int k = 0; k < NTAP; ++k) {
    int64_t index = 2 * int64_t(pulse.start) + k - parity_;
    if (!record_->has(index >> 1)) continue;
    Cplx x = record_->sample(index);
    bank[k].re += sign * x.re;
    bank[k].im += sign * x.im;
    check_signed(bank[k].re, ACC_W, "sts accumulator");
    check_signed(bank[k].im, ACC_W, "sts accumulator");
    if (k < STS_E_TAPS) {
      energy[k] += uint64_t(x.re * x.re + x.im * x.im);
      check_unsigned(energy[k], STS_E_W, "sts pulse energy");
    }
  }
  if (pulse.last) {
    // the s1 ahead of a skipped last chip reaches the even taps one cycle late
    bool late = parity_ && !record_->has(int64_t(pulse.start) + 127);
    BankReady& ready = ready_[t + (late ? 4 : 3)];
    ready.ready = true;
    ready.bank = pulse.seg % 2;
    ready.seg = pulse.seg;
    ready.last_seg = pulse.seg == cfg_.seg_count - 1;
  }
}

void StsCorr::add_pulse(const Smp& smp, const Pulse& pulse) {
  if (!grid_set_) {
    grid_set_ = true;
    parity_ = pulse.odd ? 1 : 0;
    phase_ = int((smp.chip + parity_) % 8);
    prev_position_ = 7;
  }
  if (waiting_) {
    waiting_pulse_.last = waiting_pulse_.last || pulse.last;
    ++discarded;
    return;
  }
  waiting_ = true;
  waiting_pulse_.pol = pulse.pol;
  waiting_pulse_.seg = pulse.seg;
  waiting_pulse_.last = pulse.last;
}

void StsCorr::cycle(int64_t t, const Smp& smp, const Pulse& pulse, bool abort) {
  if (abort) {
    arm(cfg_, record_);
    return;
  }
  if (t > 0 && pulse.valid) add_pulse(smp, pulse);
  if (!smp.valid || !grid_set_) return;

  // slot opening
  int position = int((int64_t(smp.chip) - phase_) & 7);
  if (position < prev_position_ && waiting_) {
    waiting_pulse_.start = smp.chip - position;
    open_.push_back(waiting_pulse_);
    placed.emplace_back(t, waiting_pulse_.start);
    waiting_ = false;
  }
  prev_position_ = position;

  // windows that leave lane 15
  while (!open_.empty() && chip_reached(smp.chip, open_.front().start + 128)) {
    close_window(t, open_.front());
    open_.pop_front();
  }
}

BankReady StsCorr::bank(int64_t t) const {
  auto found = ready_.find(t);
  return found == ready_.end() ? BankReady() : found->second;
}

}  // namespace cuwb
