#include <algorithm>

#include "model_units.h"

namespace cuwb {

namespace {

int64_t magnitude(const Cplx& z) {
  int64_t a = std::max(std::llabs(z.re), std::llabs(z.im));
  int64_t b = std::min(std::llabs(z.re), std::llabs(z.im));
  return std::max(a, a - (a >> 3) + (b >> 1));
}

int bit_length(uint64_t value) {
  int bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

int64_t ones(int64_t a) { return a >= 0 ? a : -a - 1; }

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
  values_.clear();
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
}

bool Sfd::decide(int j, SymbolTrace& trace) {
  int k = cfg_.sfd_len;
  Cplx plus, minus, window, total;
  uint64_t mag_sum = 0;
  int64_t n_plus = 0;
  int64_t n_minus = 0;
  for (int i = 0; i < k; ++i) {
    int s = tern_value(cfg_.sfd_pat[i]);
    n_plus += s > 0;
    n_minus += s < 0;
    int index = j - k + 1 + i;
    if (index < 1) continue;
    const Cplx& v = values_[index - 1];
    if (s > 0) {
      plus.re += v.re;
      plus.im += v.im;
    } else if (s < 0) {
      minus.re -= v.re;
      minus.im -= v.im;
    }
    mag_sum += uint64_t(magnitude(v));
    window.re += v.re;
    window.im += v.im;
  }
  for (int index = 1; index <= j; ++index) {
    total.re += values_[index - 1].re;
    total.im += values_[index - 1].im;
  }
  Cplx ref{total.re - window.re, total.im - window.im};

  int sc = std::max(0, bit_length(mag_sum) - 11);
  int64_t mag_scaled = int64_t(mag_sum >> sc);
  Cplx plus_scaled{plus.re >> sc, plus.im >> sc};
  Cplx minus_scaled{minus.re >> sc, minus.im >> sc};
  int sr = std::max(0, bit_length(uint64_t(ones(ref.re) | ones(ref.im))) - 11);
  Cplx r{ref.re >> sr, ref.im >> sr};

  // Correlation test, then each pattern class. A class of three or more
  // elements needs half its share of the threshold, a smaller one only the
  // sign of its projection, because a sum of one or two symbols is too noisy.
  int64_t lhs_plus = plus_scaled.re * r.re + plus_scaled.im * r.im;
  int64_t lhs_minus = minus_scaled.re * r.re + minus_scaled.im * r.im;
  int64_t lhs = lhs_plus + lhs_minus;
  int64_t rhs = int64_t(cfg_.sfd_thr) * mag_scaled * magnitude(r);
  int64_t n = n_plus + n_minus;
  auto class_ok = [&](int64_t count, int64_t projection) {
    if (count == 0) return true;
    if (count <= 2) return projection > 0;
    return 512 * n * projection > count * rhs;
  };
  bool plus_ok = class_ok(n_plus, lhs_plus);
  bool minus_ok = class_ok(n_minus, lhs_minus);
  trace.lhs = lhs;
  trace.rhs = rhs;
  return 256 * lhs > rhs && plus_ok && minus_ok;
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
    values_.push_back(value);
    ++sym_index_;

    SymOut out;
    out.valid = true;
    out.start = uint32_t(zext(uint64_t(next_start_), SIDX_W));
    out.val = value;
    syms_[t + 4] = out;

    SymbolTrace trace;
    trace.index = sym_index_;
    trace.start = out.start;
    trace.val = value;
    trace.cycle = t;
    trace.match = decide(sym_index_, trace);
    symbols.push_back(trace);

    if (trace.match) {
      SfdEvt& evt = events_[t + 58];
      evt.match = true;
      evt.rmarker = uint32_t(zext(uint64_t(next_start_ + n_), SIDX_W));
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

  // match or timeout raised in this cycle
  SfdEvt now = evt(t);
  if (now.match && state_ == SEARCH) {
    state_ = FINISH;
    match_cycle = t;
    rmarker = now.rmarker;
  } else if (now.timeout && state_ == SEARCH) {
    state_ = WAIT;
    ++timeouts;
    values_.clear();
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
    values_.clear();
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
