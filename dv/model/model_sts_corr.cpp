#include "model_units.h"

namespace cuwb {

namespace {

// lane 0 adds appear at o_energy and o_blank from the sixth cycle on
constexpr int64_t LANE_ZERO_LATENCY = 6;

}  // namespace

void StsCorr::arm(const Config& config, const ChipRecord* record) {
  cfg_ = config;
  record_ = record;
  for (auto& bank : banks) bank.assign(NTAP, Cplx());
  energy.fill(0);
  blank.fill(0);
  energy_out.fill(0);
  blank_out.fill(0);
  placed.clear();
  discarded = 0;
  grid_set_ = false;
  parity_ = 0;
  phase_ = 0;
  prev_position_ = 7;
  waiting_ = false;
  open_.clear();
  ready_.clear();
  have_prev_ = false;
  prev_chip_ = 0;
  last_handoff_ = -1;
  pending_.clear();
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
  }
  if (pulse.last) {
    // the s1 ahead of a skipped last chip reaches the even taps one cycle late
    bool late = parity_ && !record_->has(int64_t(pulse.start) + 127);
    int64_t cycle = t + (late ? 4 : 3);
    BankReady& ready = ready_[cycle];
    ready.ready = true;
    ready.bank = pulse.seg % 2;
    ready.seg = pulse.seg;
    ready.last_seg = pulse.seg == cfg_.seg_count - 1;
    if (ready.last_seg && last_handoff_ < 0) last_handoff_ = cycle;
  }
}

void StsCorr::add_sample(int64_t t, int tap, int64_t index) {
  if (!record_->has(index >> 1)) return;
  Cplx x = record_->sample(index);
  uint64_t power = uint64_t(x.re * x.re + x.im * x.im);
  uint32_t blanked = record_->blanked(index >> 1) ? 1 : 0;
  energy[tap] += power;
  blank[tap] += blanked;
  check_unsigned(energy[tap], STS_E_W, "sts pulse energy");
  check_unsigned(blank[tap], STS_B_W, "sts blanked samples");
  pending_.push_back({t, tap, power, blanked});
}

// lanes (0, 0) and (1, 0), which own taps 0 to 15
void StsCorr::lane_zero(int64_t t, uint32_t chip) {
  if (last_handoff_ >= 0 && t > last_handoff_) return;
  for (const SlotPulse& pulse : open_) {
    int64_t offset = sext(uint64_t(chip) - pulse.start, CHIP_W);
    int64_t base = 2 * int64_t(pulse.start);
    if (parity_ == 0) {
      if (offset < 0 || offset > 7) continue;
      add_sample(t, int(2 * offset), base + 2 * offset);
      add_sample(t, int(2 * offset + 1), base + 2 * offset + 1);
      continue;
    }
    if (offset >= 0 && offset <= 7) add_sample(t, int(2 * offset + 1), base + 2 * offset);
    // The even taps take the s1 of the chip before, so after an insert the
    // s1 ahead of the skipped chip is added in this cycle.
    int64_t from = have_prev_ ? sext(uint64_t(prev_chip_) + 1 - pulse.start, CHIP_W) : offset;
    for (int64_t k = std::max<int64_t>(from, 0); k <= std::min<int64_t>(offset, 7); ++k)
      add_sample(t, int(2 * k), base + 2 * k - 1);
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
  if (smp.valid && grid_set_) {
    // slot opening
    int position = int((int64_t(smp.chip) - phase_) & 7);
    if (position < prev_position_ && waiting_) {
      waiting_pulse_.start = smp.chip - position;
      open_.push_back(waiting_pulse_);
      placed.emplace_back(t, waiting_pulse_.start);
      waiting_ = false;
    }
    prev_position_ = position;

    lane_zero(t, smp.chip);

    // windows that leave lane 15
    while (!open_.empty() && chip_reached(smp.chip, open_.front().start + 128)) {
      close_window(t, open_.front());
      open_.pop_front();
    }
  }
  if (smp.valid) {
    have_prev_ = true;
    prev_chip_ = smp.chip;
  }

  // output view
  while (!pending_.empty() && pending_.front().cycle + LANE_ZERO_LATENCY <= t) {
    energy_out[pending_.front().tap] += pending_.front().energy;
    blank_out[pending_.front().tap] += pending_.front().blanked;
    pending_.pop_front();
  }
}

BankReady StsCorr::bank(int64_t t) const {
  auto found = ready_.find(t);
  return found == ready_.end() ? BankReady() : found->second;
}

}  // namespace cuwb
