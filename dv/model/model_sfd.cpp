#include <algorithm>

#include "model_units.h"

namespace cuwb {

namespace {

int bit_length(uint64_t value) {
  int bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

int64_t ones(int64_t a) { return a >= 0 ? a : -a - 1; }

int64_t magnitude(const Cplx& z) {
  int64_t x = std::max(std::llabs(z.re), std::llabs(z.im));
  int64_t y = std::min(std::llabs(z.re), std::llabs(z.im));
  return std::max(x, x - (x >> 3) + (y >> 1));
}

}  // namespace

void Sfd::arm(const Config& config, const ChipRecord* record) {
  cfg_ = config;
  record_ = record;
  state_ = WAIT;
  n_ = config.sym_smp();
  peak_tap_ = config.peak_tap();
  p_ = 0;
  confirm_cycle_ = -1;
  next_start_ = 0;
  sym_index_ = 0;
  start_run();
  run_pending_ = false;
  last_freq_ = 0;
  decided_ = false;
  passes_ = 0;
  in_pass_ = false;
  pass_first_write_ = false;
  end_cycle_ = -1;
  syms_.clear();
  events_.clear();
  cirs_.clear();
  writes_.clear();
  mem_valid = true;
  symbols.clear();
  pass_blocks.clear();
  match_cycle = -1;
  rmarker = 0;
  timeouts = 0;
  losses = 0;
}

void Sfd::start_run() {
  values_.clear();
  ref_ = Cplx();
  step_sum_ = 0;
  loss_count_ = 0;
  kept_ = 0;
  entered_ = false;
}

bool Sfd::settled() const { return kept_ >= (1 << (std::max(1, cfg_.ref_shift) + 1)); }

// The symbol that has just left the window is tested against the reference
// before it may enter it, so the SFD never counts towards a loss while the
// window is aligned with it.
void Sfd::update_reference(const Cplx& u, SymbolTrace& trace) {
  int s = std::max(1, cfg_.ref_shift);
  int w = std::max(0, bit_length(uint64_t(ones(ref_.re) | ones(ref_.im))) - 11);
  Cplx r{ref_.re >> w, ref_.im >> w};
  Cplx y{clamp(u.re >> w, -2048, 2047), clamp(u.im >> w, -2048, 2047)};
  int64_t projection = y.re * r.re + y.im * r.im;
  int64_t energy = r.re * r.re + r.im * r.im;
  bool lost = settled() && (int64_t(1) << (8 + s)) * projection < int64_t(cfg_.loss_frac) * energy;
  trace.lost = lost;

  // step floor, from every entering symbol
  int64_t step = entered_ ? magnitude(Cplx{u.re - previous_.re, u.im - previous_.im}) : 0;
  step_sum_ = step_sum_ - (step_sum_ >> s) + step;
  check_unsigned(uint64_t(step_sum_), 21, "reference step floor");
  previous_ = u;
  entered_ = true;

  if (lost) {
    loss_count_ = std::min(loss_count_ + 1, 255);
    return;
  }
  loss_count_ = std::max(loss_count_ - 1, 0);
  kept_ = std::min(kept_ + 1, 16);
  ref_.re = ref_.re - (ref_.re >> s) + u.re;
  ref_.im = ref_.im - (ref_.im >> s) + u.im;
  check_signed(ref_.re, 20, "preamble reference");
  check_signed(ref_.im, 20, "preamble reference");
}

bool Sfd::decide(int j, SymbolTrace& trace) {
  int k = cfg_.sfd_len;
  int s = std::max(1, cfg_.ref_shift);
  Cplx plus, minus, zero;
  int64_t n_plus = 0;
  int64_t n_minus = 0;
  for (int i = 0; i < k; ++i) {
    int element = tern_value(cfg_.sfd_pat[i]);
    n_plus += element > 0;
    n_minus += element < 0;
    int index = j - k + 1 + i;
    if (index < 1) continue;
    const Cplx& v = values_[index - 1];
    Cplx& sum = element > 0 ? plus : (element < 0 ? minus : zero);
    sum.re += v.re;
    sum.im += v.im;
  }
  minus.re = -minus.re;
  minus.im = -minus.im;
  Cplx corr{plus.re + minus.re - zero.re, plus.im + minus.im - zero.im};

  // one scale for the reference and the three window sums
  uint64_t bits = 0;
  for (const Cplx* z : {&ref_, &corr, &plus, &minus}) bits |= uint64_t(ones(z->re)) | uint64_t(ones(z->im));
  int t = std::max(0, bit_length(bits) - 11);
  Cplx r{ref_.re >> t, ref_.im >> t};
  Cplx c{corr.re >> t, corr.im >> t};
  Cplx a{plus.re >> t, plus.im >> t};
  Cplx b{minus.re >> t, minus.im >> t};

  int64_t lhs = c.re * r.re + c.im * r.im;
  int64_t lhs_plus = a.re * r.re + a.im * r.im;
  int64_t lhs_minus = b.re * r.re + b.im * r.im;
  int64_t energy = r.re * r.re + r.im * r.im;
  int64_t n = n_plus + n_minus;
  int64_t thr = cfg_.sfd_thr;

  // A class of one or two elements only needs the sign of its projection,
  // because a sum of so few symbols is too noisy for a share.
  auto class_ok = [&](int64_t count, int64_t projection) {
    if (count == 0) return true;
    if (count <= 2) return projection > 0;
    return (int64_t(1) << (9 + s)) * projection > thr * count * energy;
  };
  bool corr_ok = (int64_t(1) << (8 + s)) * lhs > thr * n * energy;
  trace.lhs = (int64_t(1) << (8 + s)) * lhs;
  trace.rhs = thr * n * energy;
  bool reference_ok = settled() && magnitude(ref_) >= step_sum_;
  return n > 0 && reference_ok && corr_ok && class_ok(n_plus, lhs_plus) && class_ok(n_minus, lhs_minus);
}

void Sfd::despread(int64_t t, uint32_t chip) {
  while (!decided_) {
    int64_t first_chip = next_start_ >> 1;
    int parity = int(next_start_ & 1);
    int64_t last_chip = first_chip + int64_t(cfg_.spread) * (cfg_.code_len - 1);
    if (int64_t(chip) < last_chip) return;

    Cplx value;
    for (int e = 0; e < cfg_.code_len; ++e) {
      int sign = tern_value(cfg_.code[e]);
      if (sign == 0) continue;
      Cplx x = record_->sample(2 * (first_chip + int64_t(cfg_.spread) * e) + parity);
      value.re += sign * x.re;
      value.im += sign * x.im;
    }
    check_signed(value.re, SYMV_W, "symbol value");
    check_signed(value.im, SYMV_W, "symbol value");
    if (run_pending_) {
      start_run();
      run_pending_ = false;
    }

    // clip to two to four times the settled preamble amplitude, so that one
    // strong symbol cannot carry a window or turn the reference
    Cplx clipped = value;
    if (settled()) {
      int s = std::max(1, cfg_.ref_shift);
      int bound_bits = std::max(0, bit_length(uint64_t(ones(ref_.re) | ones(ref_.im))) - s + 1);
      int64_t bound = int64_t(1) << bound_bits;
      clipped = Cplx{clamp(value.re, -bound, bound), clamp(value.im, -bound, bound)};
    }
    values_.push_back(clipped);
    ++sym_index_;
    int run_index = int(values_.size());

    SymOut out;
    out.valid = true;
    out.start = uint32_t(zext(uint64_t(next_start_), SIDX_W));
    out.val = value;
    syms_[t + 4] = out;

    SymbolTrace trace;
    trace.index = sym_index_;
    trace.run_index = run_index;
    trace.start = out.start;
    trace.val = value;
    trace.cycle = t;
    if (run_index > cfg_.sfd_len) update_reference(values_[run_index - cfg_.sfd_len - 1], trace);
    trace.loss_count = loss_count_;
    trace.match = decide(run_index, trace);
    symbols.push_back(trace);

    if (trace.match) {
      SfdEvt& evt = events_[t + 58];
      evt.match = true;
      evt.rmarker = uint32_t(zext(uint64_t(next_start_ + n_), SIDX_W));
      decided_ = true;
    } else if (cfg_.loss_count != 0 && loss_count_ >= cfg_.loss_count) {
      events_[t + 58].timeout = true;
      events_[t + 58].loss = true;
      decided_ = true;
    } else if (sym_index_ >= cfg_.sfd_timeout) {
      events_[t + 58].timeout = true;
      decided_ = true;
    }
    next_start_ += n_;
  }
}

void Sfd::cycle(int64_t t, const Smp& smp, const BlkBeat& blk, const AcqEvt& acq_evt, bool abort) {
  // lags still in the read-add-write pipeline never reach the memory
  while (!writes_.empty() && writes_.front().cycle <= t) writes_.pop_front();
  if (abort) {
    if (in_pass_ && pass_first_write_) mem_valid = false;
    for (auto write = writes_.rbegin(); write != writes_.rend(); ++write) {
      mem[write->tap] = write->old_value;
      if (write->first_pass) mem_valid = false;
    }
    writes_.clear();
    state_ = IDLE;
    in_pass_ = false;
    for (auto* queue : {&syms_}) queue->erase(queue->upper_bound(t), queue->end());
    events_.erase(events_.upper_bound(t), events_.end());
    cirs_.erase(cirs_.upper_bound(t), cirs_.end());
    return;
  }
  if (state_ == IDLE) return;

  // A carrier step of 1/32 turn per symbol or more starts a new run at the
  // first symbol whose output comes 4 cycles after the step or later.
  int64_t freq_step = std::llabs(acq_evt.freq - last_freq_);
  last_freq_ = acq_evt.freq;
  if (state_ == SEARCH && t > confirm_cycle_ && !decided_ && freq_step * n_ >= (int64_t(1) << 19))
    run_pending_ = true;

  // match or timeout raised in this cycle
  SfdEvt now = evt(t);
  if (now.match && state_ == SEARCH) {
    state_ = FINISH;
    match_cycle = t;
    rmarker = now.rmarker;
  } else if (now.timeout && state_ == SEARCH) {
    state_ = WAIT;
    if (now.loss) {
      ++losses;
    } else {
      ++timeouts;
    }
    start_run();
    run_pending_ = false;
    sym_index_ = 0;
    passes_ = 0;
    decided_ = false;
  }

  // confirmation
  if (acq_evt.confirm && state_ == WAIT) {
    confirm_cycle_ = t;
    p_ = acq_evt.lag;
    int64_t start = acq_evt.grid;
    int64_t limit = 2 * int64_t(smp.chip) + 128;
    while (start < limit) start += n_;
    next_start_ = start;
    sym_index_ = 0;
    start_run();
    run_pending_ = false;
    decided_ = false;
    state_ = SEARCH;
  } else if (state_ == SEARCH && t > confirm_cycle_ && smp.valid) {
    despread(t, smp.chip);
  }

  // preamble cir accumulation
  if (blk.valid) {
    if (blk.first) {
      in_pass_ = blk.qualified && state_ == SEARCH && t > confirm_cycle_ && passes_ < PRE_BLK_MAX;
      if (in_pass_) {
        pass_lag_ = p_;
        pass_first_write_ = passes_ == 0;
        ++passes_;
        pass_blocks.push_back(blk.block);
      }
    }
    if (in_pass_) {
      int tap = ((blk.lag - pass_lag_ + peak_tap_) % n_ + n_) % n_;
      Cplx& stored = mem[tap];
      writes_.push_back({t + 6, tap, stored, pass_first_write_});
      if (pass_first_write_) {
        stored = blk.val;
      } else {
        stored.re += blk.val.re;
        stored.im += blk.val.im;
      }
      check_signed(stored.re, PRE_W, "preamble cir");
      check_signed(stored.im, PRE_W, "preamble cir");
      CirBeat beat;
      beat.valid = true;
      beat.first = blk.first;
      beat.last = blk.last;
      beat.addr = tap;
      beat.pow = uint64_t(stored.re * stored.re + stored.im * stored.im);
      cirs_[t + 12] = beat;
      if (blk.last) {
        in_pass_ = false;
        end_cycle_ = t + 12;
      }
    }
  }

  // finish
  if (state_ == FINISH && !in_pass_ && t >= end_cycle_) state_ = IDLE;
}

SymOut Sfd::sym(int64_t t) const {
  auto found = syms_.find(t);
  return found == syms_.end() ? SymOut() : found->second;
}

SfdEvt Sfd::evt(int64_t t) const {
  auto found = events_.find(t);
  return found == events_.end() ? SfdEvt() : found->second;
}

CirBeat Sfd::cir(int64_t t) const {
  auto found = cirs_.find(t);
  return found == cirs_.end() ? CirBeat() : found->second;
}

int64_t Sfd::cir_read(int tap, int field) const {
  if (passes_ == 0 || tap < 0 || tap >= n_ || field > 1) return 0;
  return field == 0 ? mem[tap].re : mem[tap].im;
}

}  // namespace cuwb
