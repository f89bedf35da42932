#pragma once

#include <string>

#include "model_units.h"

namespace cuwb {

struct PacketResult {
  bool valid = false;
  bool no_fp = false;
  bool inconsistent = false;
  bool noncoh = false;
  bool gain_changed = false;
  int reliable = 0;
  int64_t ts_rel = 0;
  int fp_tap = 0;
  int fp_frac = 0;
  int pre_fp = 0;
  bool pre_none = false;
  int fp_pow = 0;
  int peak_pow = 0;
  int noise = 0;
  int quality = 0;
  int64_t freq = 0;
  int gain = 0;
  int slip = 0;
  std::array<int, SEG_MAX> phase{};
  std::array<uint32_t, SEG_MAX> blank{};
  uint32_t nbi = 0;
};

class Model {
 public:
  // abort_request is the setup cycle of an ABORT write, counted from the arm cycle, or -1
  bool run(const std::string& dir, int64_t t0, int64_t abort_request = -1);
  bool run(const Stimulus& stimulus, int64_t t0, int64_t abort_request = -1);
  uint32_t reg(int addr) const;
  uint32_t cir(int mem, int field, int tap) const;
  int64_t scalar(int index) const;

  Stimulus stim;
  Config cfg;
  FrontEnd fe;
  Acq acq;
  Sfd sfd;
  FirstPath fp;
  StsFeed feed;
  StsCorr corr;
  SegComb comb;

  PacketResult result;
  uint32_t events = 0;
  int cnt_false_det = 0;
  int cnt_sfd_to = 0;
  int cnt_pre_loss = 0;
  int phase = 0;
  int64_t t0 = 0;
  int64_t confirm_cycle = -1;
  int64_t done_cycle = -1;
  int64_t end_cycle = -1;
  std::string error;
  std::vector<Smp> stream;

 private:
  void reset_units();
};

}  // namespace cuwb
