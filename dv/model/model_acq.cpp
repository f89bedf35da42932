#include <algorithm>

#include "model_units.h"

namespace cuwb {

namespace {

int bit_length(unsigned __int128 value) {
  int bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

}  // namespace

void Acq::arm(const Config& config) {
  cfg_ = config;
  n_ = config.sym_smp();
  b_ = config.blk_chips();
  period_ = std::max(config.code_len, 64);
  batches_ = (n_ + 63) / 64;
  blocks.clear();
  confirmed = false;
  have_candidate = false;
  candidate = 0;
  confirm_lag = 0;
  confirm_grid = 0;
  false_dets = 0;
  folds_.clear();
  sym_acc_.clear();
  beats_.clear();
  events_.clear();
  first_lag_cycle_.clear();
  next_pass_ = 0;
  pending_start_ = -1;
  pending_block_ = 0;
  next_blk_start_ = 0;
  timeout_cycle_ = -1;
  match_cycle_ = -1;
  has_ref_ = false;
  ref1_ = Cplx();
  mean_ = 0;
  stopped_ = false;
}

int Acq::dist(int a, int b) const {
  int d = std::abs(a - b);
  return std::min(d, n_ - d);
}

void Acq::fold(const Smp& smp) {
  int64_t chip = smp.chip;
  int64_t block = chip / b_;
  int64_t offset = chip - block * b_;
  auto& buffer = folds_[block];
  if (buffer.empty()) buffer.assign(n_, Cplx());
  int pos0 = int((2 * offset) % n_);
  int pos1 = int((2 * offset + 1) % n_);
  buffer[pos0].re += smp.s0.re;
  buffer[pos0].im += smp.s0.im;
  buffer[pos1].re += smp.s1.re;
  buffer[pos1].im += smp.s1.im;
}

BlockResult Acq::correlate(int64_t block) {
  BlockResult result;
  result.block = block;
  std::vector<Cplx> buffer(n_);
  auto found = folds_.find(block);
  if (found != folds_.end()) buffer = found->second;

  for (const Cplx& f : buffer) {
    check_signed(f.re, FOLD_W, "fold");
    check_signed(f.im, FOLD_W, "fold");
  }

  // circular ternary correlation
  result.cir.assign(n_, Cplx());
  for (int lag = 0; lag < n_; ++lag) {
    Cplx sum;
    for (int e = 0; e < cfg_.code_len; ++e) {
      int sign = tern_value(cfg_.code[e]);
      if (sign == 0) continue;
      const Cplx& f = buffer[(lag + 2 * cfg_.spread * e) % n_];
      sum.re += sign * f.re;
      sum.im += sign * f.im;
    }
    check_signed(sum.re, BLK_W, "block cir");
    check_signed(sum.im, BLK_W, "block cir");
    result.cir[lag] = sum;
  }

  // lag power, peak and off-peak sum
  std::vector<uint64_t> power(n_);
  unsigned __int128 sum_all = 0;
  int peak = 0;
  for (int lag = 0; lag < n_; ++lag) {
    const Cplx& c = result.cir[lag];
    power[lag] = uint64_t(c.re * c.re + c.im * c.im);
    sum_all += power[lag];
    if (power[lag] > power[peak]) peak = lag;
  }
  uint64_t sum_window = 0;
  for (int d = -3; d <= 3; ++d) sum_window += power[((peak + d) % n_ + n_) % n_];
  result.peak_lag = peak;
  result.peak_pow = power[peak];
  result.sum_all = sum_all;
  result.sum_off = uint64_t(sum_all - sum_window);

  // detection on 24-bit scaled operands
  int shift = std::max(0, bit_length(result.sum_off) - 24);
  uint64_t s1 = result.sum_off >> shift;
  uint64_t p1 = std::min<uint64_t>(result.peak_pow >> shift, (1u << 24) - 1);
  unsigned __int128 lhs = (unsigned __int128)16 * p1 * uint64_t(n_ - 7);
  unsigned __int128 rhs = (unsigned __int128)cfg_.det_factor * s1;
  result.det = lhs > rhs;

  // strongest lags, power high to low then lag low to high
  std::vector<int> order(n_);
  for (int lag = 0; lag < n_; ++lag) order[lag] = lag;
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) { return power[a] > power[b]; });
  order.resize(ACQ_STRONG);
  result.strong_lag = order;
  return result;
}

void Acq::evaluate(BlockResult& result) {
  result.evaluated = true;
  if (!have_candidate) {
    if (result.det) {
      candidate = result.peak_lag;
      have_candidate = true;
      result.outcome = OUT_CANDIDATE;
    } else {
      result.outcome = OUT_NONE;
    }
  } else if (result.det && dist(result.peak_lag, candidate) <= cfg_.lag_tol) {
    result.outcome = OUT_CONFIRM;
    have_candidate = false;
    confirm_state(result.peak_lag, result.block);
  } else {
    ++false_dets;
    if (result.det) {
      candidate = result.peak_lag;
      result.outcome = OUT_FALSE_CANDIDATE;
    } else {
      have_candidate = false;
      result.outcome = OUT_FALSE;
    }
  }
}

void Acq::confirm_state(int lag, int64_t block) {
  confirmed = true;
  confirm_lag = lag;
  confirm_grid = uint32_t(zext(uint64_t(2 * block * b_ + lag), SIDX_W));
  has_ref_ = false;
  mean_ = 0;
  sym_acc_.clear();
}

void Acq::add_symbol(uint32_t start, const Cplx& val) {
  int64_t rel = int64_t(start) - confirm_lag;
  if (rel < 0) return;
  int64_t block = rel / (2 * b_);
  auto& entry = sym_acc_[block];
  ++entry.first;
  entry.second.re += val.re;
  entry.second.im += val.im;
}

void Acq::qualify(BlockResult& result) {
  auto found = sym_acc_.find(result.block);
  if (found != sym_acc_.end()) {
    result.sym_count = found->second.first;
    result.sym_sum = found->second.second;
  }
  if (result.sym_count != 8) return;
  const Cplx& sum = result.sym_sum;
  if (!has_ref_) {
    int shift = 0;
    while ((sum.re >> shift) < -2048 || (sum.re >> shift) > 2047 || (sum.im >> shift) < -2048 ||
           (sum.im >> shift) > 2047)
      ++shift;
    ref1_ = {sum.re >> shift, sum.im >> shift};
    result.qual_metric = sum.re * ref1_.re + sum.im * ref1_.im;
    mean_ = result.qual_metric;
    has_ref_ = true;
    result.qualified = true;
    return;
  }
  int64_t v = sum.re * ref1_.re + sum.im * ref1_.im;
  result.qual_metric = v;
  if (2 * v >= mean_) {
    result.qualified = true;
    mean_ += (v - mean_) >> 3;
  }
}

void Acq::cycle(int64_t t, const Smp& smp, const SymOut& sym, bool match, bool timeout, bool abort) {
  if (stopped_) return;
  if (abort) {
    stopped_ = true;
    beats_.clear();
    events_.clear();
    return;
  }

  // sfd events
  if (match && match_cycle_ < 0) {
    match_cycle_ = t;
    for (auto& block : blocks) {
      auto first = first_lag_cycle_.find(block.block);
      if (first == first_lag_cycle_.end() || block.pass_start > t || t >= first->second || !block.qualified) continue;
      block.qualified = false;
      for (auto& beat : beats_)
        if (beat.second.block == block.block) beat.second.qualified = false;
    }
  }
  if (timeout && confirmed) {
    confirmed = false;
    have_candidate = false;
    timeout_cycle_ = t;
  }

  // symbol values
  if (sym.valid && confirmed) add_symbol(sym.start, sym.val);

  // fold, block starts and pass starts
  if (smp.valid) {
    fold(smp);
    int64_t chip = smp.chip;
    if (chip >= next_blk_start_ * b_) {
      events_[t + 2].blk_start = true;
      ++next_blk_start_;
    }
    int64_t qofs = int64_t(cfg_.code_len) * cfg_.spread + 64;
    if (pending_start_ < 0 && chip >= (next_pass_ + 1) * b_ + qofs) {
      pending_start_ = t + 2;
      pending_block_ = next_pass_++;
    }
  }

  // pass of one block
  if (t == pending_start_) {
    pending_start_ = -1;
    if (match_cycle_ >= 0 && match_cycle_ < t) return;
    BlockResult result = correlate(pending_block_);
    folds_.erase(pending_block_);
    result.pass_start = t;
    if (!confirmed && timeout_cycle_ < t) evaluate(result);
    if (confirmed && result.outcome != OUT_CONFIRM) qualify(result);
    if (match_cycle_ == t) result.qualified = false;

    int64_t first_lag = t + cfg_.code_len + 8;
    first_lag_cycle_[result.block] = first_lag;
    for (int lag = 0; lag < n_; ++lag) {
      BlkBeat beat;
      beat.valid = true;
      beat.first = lag == 0;
      beat.last = lag == n_ - 1;
      beat.qualified = result.qualified;
      beat.lag = lag;
      beat.val = result.cir[lag];
      beat.block = result.block;
      beats_[first_lag + int64_t(lag / 64) * period_ + lag % 64] = beat;
    }
    int64_t outcome_cycle = t + cfg_.code_len + 39 + int64_t(batches_ - 1) * period_ + (n_ - 64 * (batches_ - 1));
    if (result.outcome == OUT_CONFIRM) {
      AcqEvt& evt = events_[outcome_cycle];
      evt.confirm = true;
      evt.lag = confirm_lag;
      evt.grid = confirm_grid;
    } else if (result.outcome == OUT_FALSE || result.outcome == OUT_FALSE_CANDIDATE) {
      events_[outcome_cycle].false_det = true;
    }
    blocks.push_back(result);
  }
}

BlkBeat Acq::blk(int64_t t) const {
  auto found = beats_.find(t);
  return found == beats_.end() ? BlkBeat() : found->second;
}

AcqEvt Acq::evt(int64_t t) const {
  auto found = events_.find(t);
  if (found == events_.end()) return {};
  AcqEvt evt = found->second;
  if (match_cycle_ >= 0 && match_cycle_ < t) evt.blk_start = false;
  return evt;
}

}  // namespace cuwb
