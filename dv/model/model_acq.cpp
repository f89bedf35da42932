#include <algorithm>
#include <iterator>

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

int64_t mag(int64_t v) { return v >= 0 ? v : -v - 1; }

std::vector<Cplx> sc12(const std::vector<Cplx>& values) {
  int64_t all = 0;
  for (const Cplx& v : values) all |= mag(v.re) | mag(v.im);
  int shift = 0;
  while ((all >> shift) >= 2048) ++shift;
  std::vector<Cplx> out;
  for (const Cplx& v : values) out.push_back({v.re >> shift, v.im >> shift});
  return out;
}

}  // namespace

int Acq::angle(const Cplx& value) {
  if (value.re == 0 && value.im == 0) return 0;
  Cplx scaled = sc12({value})[0];
  return Notch::angle(scaled.re, scaled.im);
}

Cplx Acq::dot(const std::vector<Cplx>& a, const std::vector<Cplx>& b) {
  std::vector<Cplx> x = sc12(a);
  std::vector<Cplx> y = sc12(b);
  Cplx sum;
  for (size_t i = 0; i < x.size(); ++i) {
    sum.re += x[i].re * y[i].re + x[i].im * y[i].im;
    sum.im += x[i].im * y[i].re - x[i].re * y[i].im;
  }
  check_signed(sum.re, 28, "inner product");
  check_signed(sum.im, 28, "inner product");
  return sum;
}

int64_t Acq::conv(int64_t t, int g) const { return (((t * rcp_) >> (19 + g)) + 1) >> 1; }

int64_t Acq::bin_inc(int j) const {
  int64_t k = (j & 1) ? (j + 1) / 2 : -(j / 2);
  return wrap(cfg_.nco_start + k * int64_t(cfg_.bin_step), NCO_W);
}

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

  // frequency search
  commands.clear();
  estimates.clear();
  loop_errors.clear();
  rcp_ = (int64_t(1) << 24) / (int64_t(config.code_len) * config.spread);
  bin_ = 0;
  dwell_ = 1;
  restart_pending_ = false;
  inc_bin_ = bin_inc(0);
  inc_confirm_ = 0;
  inc_loop_ = 0;
  next_boundary_ = 1;
  next_decision_ = 1;
  qual_restart_cycle_ = -1;
  closed_.clear();
  nco_out_.clear();
  freq_out_.clear();
  clear_search();
  send(2, 0, CMD_SWEEP, cfg_.nco_start, 0);
}

void Acq::clear_search() {
  est_pending_ = false;
  est_boundary_ = 0;
  alias_open_ = false;
  alias_count_ = 0;
  alias_sum_ = Cplx();
  alias_sum2_ = Cplx();
  alias_pairs_.clear();
  est_wait_next_ = false;
  loop_active_ = false;
  loop_ref_set_ = false;
  loop_n_ = 0;
  loop_cmd_.clear();
}

void Acq::send(int64_t t, int64_t m, int kind, int64_t inc, int64_t phase) {
  NcoCommand command;
  command.cycle = t;
  command.boundary = m;
  command.kind = kind;
  command.ctrl.valid = true;
  command.ctrl.inc = wrap(inc, NCO_W);
  command.ctrl.phase = wrap(phase, NCO_W);
  command.ctrl.drift = command.ctrl.inc;
  nco_out_[t] = command.ctrl;
  if (kind != CMD_SWEEP) freq_out_[t] = command.ctrl.inc;
  commands.push_back(command);
}

// K_m: sweep while searching, estimate and loop commands once confirmed
void Acq::boundary(int64_t t, int64_t m) {
  if (match_cycle_ >= 0) return;
  if (!confirmed) {
    if (restart_pending_) {
      restart_pending_ = false;
      bin_ = 0;
    } else if (cfg_.bin_count > 0 && dwell_ >= 2 && !have_candidate) {
      bin_ = bin_ == cfg_.bin_count ? 0 : bin_ + 1;
    } else {
      dwell_ = std::min(dwell_ + 1, 3);
      return;
    }
    dwell_ = 1;
    inc_bin_ = bin_inc(bin_);
    closed_[m - 1] = true;
    send(t, m, CMD_SWEEP, inc_bin_, 0);
    return;
  }

  if (est_pending_ && m == est_boundary_) {
    est_pending_ = false;
    est_wait_next_ = false;
    est_.c1 = 8 * angle(alias_sum_);
    est_.c2 = alias_count_ >= 4 ? 4 * angle(alias_sum2_) : 0;
    est_.c = alias_count_ >= 4 ? est_.c2 + 262144 * ((int64_t(est_.c1) - est_.c2 + 131072) >> 18) : est_.c1;
    est_.k = alias_count_ >= 2 ? int(clamp((est_.c - est_.te + 32768) >> 16, -3, 3)) : 0;
    est_.tf = est_.te + est_.k * 65536;
    check_signed(est_.tf, 19, "frequency estimate");
    est_.symbols = alias_count_;
    estimates.push_back(est_);
    inc_loop_ = wrap(inc_confirm_ + conv(est_.tf, 0), NCO_W);
    send(t, m, CMD_ESTIMATE, inc_loop_, 0);

    // qualification restarts with the new increment
    has_ref_ = false;
    mean_ = 0;
    sym_acc_.clear();
    loop_active_ = true;
    loop_ref_set_ = false;
    loop_n_ = 0;
    return;
  }

  auto found = loop_cmd_.find(m);
  if (found != loop_cmd_.end()) {
    send(t, m, CMD_LOOP, found->second.first, found->second.second);
    loop_cmd_.erase(found);
  }
}

// D_m closes the symbols of the alias check
void Acq::decision(int64_t m) {
  if (alias_open_ && m == est_boundary_) alias_open_ = false;
}

void Acq::alias_symbol(const Cplx& val) {
  if (alias_count_ == 0) {
    alias_shift_ = 0;
    while (((mag(val.re) | mag(val.im)) >> alias_shift_) >= 512) ++alias_shift_;
  }
  Cplx y{clamp(val.re >> alias_shift_, -2048, 2047), clamp(val.im >> alias_shift_, -2048, 2047)};
  if (alias_count_ > 0) {
    alias_sum_.re += y.re * alias_prev_.re + y.im * alias_prev_.im;
    alias_sum_.im += y.im * alias_prev_.re - y.re * alias_prev_.im;
    check_signed(alias_sum_.re, 30, "alias sum");
    check_signed(alias_sum_.im, 30, "alias sum");

    // sums of adjacent symbols, stepped over two
    Cplx z{(alias_prev_.re + y.re) >> 1, (alias_prev_.im + y.im) >> 1};
    alias_pairs_.push_back(z);
    size_t n = alias_pairs_.size() - 1;
    if (n >= 2) {
      const Cplx& back = alias_pairs_[n - 2];
      alias_sum2_.re += z.re * back.re + z.im * back.im;
      alias_sum2_.im += z.im * back.re - z.re * back.im;
      check_signed(alias_sum2_.re, 30, "alias sum");
      check_signed(alias_sum2_.im, 30, "alias sum");
    }
  }
  alias_prev_ = y;
  ++alias_count_;
}

void Acq::loop_block(const BlockResult& result) {
  std::vector<Cplx> w;
  if (!loop_ref_set_) {
    loop_ref_set_ = true;
    loop_lag_ = result.key_lag;
    loop_sum_.clear();
    for (int lag : loop_lag_) loop_sum_.push_back(result.cir[lag]);
    loop_n_ = 0;
    return;
  }
  for (int lag : loop_lag_) w.push_back(result.cir[lag]);
  int e = angle(dot(w, loop_sum_));
  int g = loop_n_ < 4 ? 3 : (loop_n_ < 12 ? 4 : 5);
  inc_loop_ = wrap(inc_loop_ + conv(e, g), NCO_W);
  if (loop_n_ >= 12 && loop_n_ < 75) {
    for (size_t i = 0; i < w.size(); ++i) {
      loop_sum_[i].re += w[i].re;
      loop_sum_[i].im += w[i].im;
      check_signed(loop_sum_[i].re, PRE_W, "loop sum");
      check_signed(loop_sum_[i].im, PRE_W, "loop sum");
    }
  }
  ++loop_n_;
  loop_errors.push_back({result.block, e});
  loop_cmd_[result.block + 2] = {inc_loop_, 128 * int64_t(e)};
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
  result.det_shift = shift;
  result.det_off = s1;

  // strongest lags on 24-bit keys, key high to low then lag low to high
  std::vector<int> keyed(n_);
  for (int lag = 0; lag < n_; ++lag) keyed[lag] = lag;
  std::stable_sort(keyed.begin(), keyed.end(), [&](int a, int b) { return (power[a] >> 15) > (power[b] >> 15); });
  keyed.resize(ACQ_STRONG);
  result.key_lag = keyed;
  return result;
}

// Power at the candidate lag, on the scaling of the block's own detection.
// The confirmed lag looks at least one lag either side, because the path
// drifts by up to a third of a sample per block before confirmation.
void Acq::candidate_test(BlockResult& result, int lag) const {
  result.cand_lag = -1;
  result.cand_pow = 0;
  uint64_t lag_pow = 0;
  for (int l = 0; l < n_; ++l) {
    int d = dist(l, lag);
    if (d > std::max(cfg_.lag_tol, 1)) continue;
    const Cplx& c = result.cir[l];
    uint64_t power = uint64_t(c.re * c.re + c.im * c.im);
    if (d <= cfg_.lag_tol) result.cand_pow = std::max(result.cand_pow, power);
    if (result.cand_lag < 0 || power > lag_pow) {
      lag_pow = power;
      result.cand_lag = l;
    }
  }
  uint64_t c1 = std::min<uint64_t>(result.cand_pow >> result.det_shift, (1u << 24) - 1);
  unsigned __int128 lhs = (unsigned __int128)16 * c1 * uint64_t(n_ - 7);
  unsigned __int128 rhs = (unsigned __int128)cfg_.conf_factor * result.det_off;
  result.cand_pass = lhs > rhs;
}

void Acq::evaluate(BlockResult& result) {
  result.evaluated = true;
  bool det = result.det && !result.closed;
  if (have_candidate) candidate_test(result, candidate);
  bool pass = result.cand_pass && !result.closed;
  if (!have_candidate) {
    if (det) {
      candidate = result.peak_lag;
      have_candidate = true;
      result.outcome = OUT_CANDIDATE;
    } else {
      result.outcome = OUT_NONE;
    }
  } else if (pass) {
    result.outcome = OUT_CONFIRM;
    have_candidate = false;
    confirm_state(result.cand_lag, result.block);
  } else {
    ++false_dets;
    if (det) {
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
    nco_out_.clear();
    freq_out_.erase(freq_out_.upper_bound(t), freq_out_.end());
    freq_out_[t + 1] = 0;
    return;
  }

  // sfd events
  if (match && match_cycle_ < 0) {
    match_cycle_ = t;
    nco_out_.erase(nco_out_.upper_bound(t), nco_out_.end());
    freq_out_.erase(freq_out_.upper_bound(t), freq_out_.end());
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
    clear_search();
    restart_pending_ = true;
  }

  // decision points come before the symbol of the same cycle
  if (smp.valid) {
    while (chip_reached(smp.chip, uint32_t(zext(uint64_t(next_decision_ * b_ - 96), CHIP_W)))) decision(next_decision_++);
  }

  // symbol values, from the restart of the qualification at the confirm pulse on
  if (t == qual_restart_cycle_) {
    has_ref_ = false;
    mean_ = 0;
    sym_acc_.clear();
  }
  if (sym.valid && confirmed) add_symbol(sym.start, sym.val);
  if (sym.valid && alias_open_ && t > alias_from_) alias_symbol(sym.val);

  // fold, block starts, command cycles and pass starts
  if (smp.valid) {
    fold(smp);
    int64_t chip = smp.chip;
    if (chip >= next_blk_start_ * b_) {
      events_[t + 2].blk_start = true;
      ++next_blk_start_;
    }
    while (chip_reached(smp.chip, uint32_t(zext(uint64_t(next_boundary_ * b_ - 15), CHIP_W))))
      boundary(t + 1, next_boundary_++);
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
    result.closed = closed_.count(result.block) != 0;
    if (!confirmed && timeout_cycle_ < t) evaluate(result);
    if (confirmed && result.outcome != OUT_CONFIRM) qualify(result);
    if (result.qualified && loop_active_) loop_block(result);

    // estimate from the confirming block and the next
    if (est_wait_next_ && result.block == confirm_block_.block + 1) {
      est_wait_next_ = false;
      std::vector<Cplx> u, v;
      for (int lag : confirm_block_.key_lag) {
        u.push_back(confirm_block_.cir[lag]);
        v.push_back(result.cir[lag]);
      }
      est_.te = angle(dot(v, u));
    }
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
      inc_confirm_ = inc_bin_;
      freq_out_[outcome_cycle] = inc_confirm_;
      qual_restart_cycle_ = outcome_cycle;

      clear_search();
      est_ = FreqEstimate();
      est_.block = result.block;
      confirm_block_ = result;
      est_wait_next_ = true;
      est_pending_ = true;
      est_boundary_ = result.block + 3;
      alias_open_ = true;
      alias_from_ = outcome_cycle;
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
  AcqEvt evt;
  auto found = events_.find(t);
  if (found != events_.end()) evt = found->second;
  if (match_cycle_ >= 0 && match_cycle_ < t) evt.blk_start = false;
  auto freq = freq_out_.upper_bound(t);
  evt.freq = freq == freq_out_.begin() ? 0 : std::prev(freq)->second;
  return evt;
}

NcoCtrl Acq::nco(int64_t t) const {
  auto found = nco_out_.find(t);
  if (found == nco_out_.end() || (match_cycle_ >= 0 && match_cycle_ < t)) return {};
  return found->second;
}

}  // namespace cuwb
