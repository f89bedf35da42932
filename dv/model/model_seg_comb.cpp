#include <algorithm>

#include "model_units.h"

namespace cuwb {

namespace {

constexpr int CORDIC_ANGLE[15] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1};

int64_t ones(int64_t a) { return a >= 0 ? a : -a - 1; }

unsigned __int128 tap_power(const Cplx& a) {
  return (unsigned __int128)(a.re * a.re) + (unsigned __int128)(a.im * a.im);
}

}  // namespace

void SegComb::arm(const Config& config) {
  cfg_ = config;
  strong_.clear();
  strong_value_.clear();
  strong_power_.clear();
  cirs_.clear();
  releases_.clear();
  done_cycle_ = -1;
  busy_until_ = -1;
  result_ = CombResult();
  segments.clear();
}

void SegComb::cordic(const Cplx& product, int& theta, int64_t& u, int64_t& v) {
  if (product.re == 0 && product.im == 0) {
    theta = 0;
    u = 32768;
    v = 0;
    return;
  }
  int64_t w = ones(product.re) | ones(product.im);
  int top = -1;
  for (int bit = 63; bit >= 0; --bit)
    if ((w >> bit) & 1) {
      top = bit;
      break;
    }
  int shift = std::max(0, top - 19);
  int64_t x = product.re >> shift;
  int64_t y = product.im >> shift;
  int64_t z;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 32768;
    u = -19898;
  } else {
    z = 0;
    u = 19898;
  }
  v = 0;
  for (int i = 0; i < 15; ++i) {
    int64_t nx, ny, nu, nv;
    if (y < 0) {
      nx = x - (y >> i);
      ny = y + (x >> i);
      z -= CORDIC_ANGLE[i];
      nu = u - (v >> i);
      nv = v + (u >> i);
    } else {
      nx = x + (y >> i);
      ny = y - (x >> i);
      z += CORDIC_ANGLE[i];
      nu = u + (v >> i);
      nv = v - (u >> i);
    }
    x = nx;
    y = ny;
    u = nu;
    v = nv;
  }
  theta = int(((z % 65536) + 65536) % 65536);
}

bool SegComb::reliable(int seg, const std::vector<Cplx>& bank, const Cplx& product) const {
  if (seg == 0) return true;

  // energies over the listed taps, each scaled by an even shift to 11 bits
  unsigned __int128 segment_energy = 0;
  unsigned __int128 sum_energy = 0;
  for (size_t rank = 0; rank < strong_.size(); ++rank) {
    segment_energy += tap_power(bank[strong_[rank]]);
    sum_energy += strong_power_[rank];
  }
  auto scale = [](unsigned __int128 energy, int& shift) {
    shift = 0;
    while (energy >= ((unsigned __int128)1 << (shift + 11))) shift += 2;
    return int64_t(energy >> shift);
  };
  int es, ea;
  int64_t ms = scale(segment_energy, es);
  int64_t ma = scale(sum_energy, ea);
  int shift = (es + ea) / 2;
  int64_t pr = product.re >> shift;
  int64_t pi = product.im >> shift;
  int64_t q = pr * pr + pi * pi;
  int64_t r = (int64_t(cfg_.rel_frac) * ms) * (int64_t(cfg_.rel_frac) * ma);
  return q * 65536 >= r;
}

void SegComb::combine(int seg, const std::vector<Cplx>& bank) {
  SegmentTrace trace;
  trace.seg = seg;
  trace.bank = bank;

  // phase against the strongest taps of the running sum
  int64_t u = 32768;
  int64_t v = 0;
  int theta = 0;
  if (seg == 0) {
    std::fill(coh.begin(), coh.end(), Cplx());
    std::fill(noncoh.begin(), noncoh.end(), 0);
  } else {
    Cplx product;
    for (size_t rank = 0; rank < strong_.size(); ++rank) {
      const Cplx& c = bank[strong_[rank]];
      const Cplx& a = strong_value_[rank];
      product.re += c.re * a.re + c.im * a.im;
      product.im += c.im * a.re - c.re * a.im;
    }
    trace.product = product;
    cordic(product, theta, u, v);
    trace.reliable = reliable(seg, bank, product);
  }
  trace.phase = theta;
  trace.u = u;
  trace.v = v;
  trace.strong = strong_;
  if (seg < SEG_MAX) {
    result_.phase[seg] = theta;
    if (trace.reliable) result_.reliable |= 1 << seg;
  }
  if (!trace.reliable) result_.noncoh = true;

  // derotate and add
  for (int k = 0; k < NTAP; ++k) {
    const Cplx& c = bank[k];
    int64_t tr = c.re * u - c.im * v;
    int64_t ti = c.re * v + c.im * u;
    coh[k].re += (tr + (1 << 14)) >> 15;
    coh[k].im += (ti + (1 << 14)) >> 15;
    noncoh[k] += uint64_t(c.re * c.re + c.im * c.im);
    check_signed(coh[k].re, COH_W, "coherent sum");
    check_signed(coh[k].im, COH_W, "coherent sum");
    check_unsigned(noncoh[k], NC_W, "non-coherent sum");
  }

  // strongest taps of the new sum, power high to low then tap low to high
  std::vector<int> order(NTAP);
  for (int k = 0; k < NTAP; ++k) order[k] = k;
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) { return tap_power(coh[a]) > tap_power(coh[b]); });
  order.resize(ACQ_STRONG);
  strong_ = order;
  strong_value_.clear();
  strong_power_.clear();
  for (int k : order) {
    strong_value_.push_back(coh[k]);
    strong_power_.push_back(tap_power(coh[k]));
  }

  segments.push_back(trace);
  mem_valid = true;
}

void SegComb::cycle(int64_t t, const BankReady& bank, StsCorr& corr, bool abort) {
  if (abort) {
    // the write cycle of each sum is not known here, so a pass cut short leaves the memory unknown
    if (t <= busy_until_) mem_valid = false;
    cirs_.clear();
    releases_.clear();
    done_cycle_ = -1;
    return;
  }

  // releases
  auto release = releases_.find(t);
  if (release != releases_.end()) {
    corr.release(release->second);
    releases_.erase(release);
  }

  if (!bank.ready) return;
  combine(bank.seg, corr.banks[bank.bank]);
  segments.back().ready_cycle = t;
  bool first = bank.seg == 0;
  releases_[t + (first ? 260 : 298)] = bank.bank;
  busy_until_ = t + (first ? 272 : 310);
  if (!bank.last_seg) return;

  // final cir, non-coherent when any segment failed the test
  int64_t first_out = t + (first ? 16 : 54);
  for (int k = 0; k < NTAP; ++k) {
    CirBeat beat;
    beat.valid = true;
    beat.first = k == 0;
    beat.last = k == NTAP - 1;
    beat.addr = k;
    beat.pow = result_.noncoh ? noncoh[k] : uint64_t(tap_power(coh[k]));
    cirs_[first_out + k] = beat;
  }
  done_cycle_ = first_out + NTAP;
}

CirBeat SegComb::cir(int64_t t) const {
  auto found = cirs_.find(t);
  return found == cirs_.end() ? CirBeat() : found->second;
}

}  // namespace cuwb
