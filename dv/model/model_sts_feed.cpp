#include "model_units.h"

namespace cuwb {

void StsFeed::arm(const Config& config, const std::vector<StsWord>* words) {
  cfg_ = config;
  words_ = words;
  fifo_.clear();
  next_word_ = 0;
  open_ = true;
  stopped_ = false;
  drain = false;
  match_cycle_ = -1;
  rmarker_ = 0;
  ready_cycle_ = -1;
  win_base_ = 0;
  any_delivered_ = false;
  last_first_seg_ = -1;
  have_prev_chip_ = false;
  prev_chip_ = 0;
  seg_state_ = SegState();
  end_pending_ = false;
  end_chip_ = 0;
  total_ = int64_t(config.seg_count) * config.seg_len * 64;
  frac_sum = 0;
  frac_rmarker = 0;
  frac_rmarker_seen = false;
  consumed = 0;
  delivered = 0;
  late = 0;
  words_accepted = 0;
  pulses.clear();
  events_.clear();
}

void StsFeed::accept(int64_t t, size_t held) {
  int64_t needed = 2 * int64_t(cfg_.seg_count) * cfg_.seg_len;
  bool ready = drain || (open_ && words_accepted < needed && held < 16);
  if (!ready || next_word_ >= words_->size()) return;
  StsWord beat = (*words_)[next_word_++];

  if (drain) {
    if (beat.last) drain = false;
    return;
  }
  int64_t owed = needed - words_accepted;
  ++words_accepted;
  fifo_.push_back(beat);
  if (beat.last && owed > 1) {
    events_[t + 1].underrun = true;
    open_ = false;
    stopped_ = true;
  } else if (owed == 1) {
    open_ = false;
    if (!beat.last) {
      events_[t + 1].length_err = true;
      drain = true;
    }
  }
}

Pulse StsFeed::cycle(int64_t t, const Smp& smp, const SfdEvt& sfd_evt, const PreFp& pre_fp, bool abort) {
  Pulse out;
  size_t held = fifo_.size();
  if (abort) {
    fifo_.clear();
    if (open_) drain = true;
    open_ = false;
    stopped_ = true;
    return out;
  }

  // window base
  if (sfd_evt.match && match_cycle_ < 0) {
    match_cycle_ = t;
    rmarker_ = sfd_evt.rmarker;
  }
  if (match_cycle_ >= 0 && ready_cycle_ < 0 && pre_fp.valid) {
    ready_cycle_ = t + 4;
    int64_t base = int64_t(rmarker_) + 2 * int64_t(cfg_.sts_offset) + pre_fp.tap - cfg_.peak_tap() - cfg_.win_pre;
    win_base_ = uint32_t(zext(uint64_t(base), SIDX_W));
  }

  // rmarker fraction
  if (ready_cycle_ >= 0 && t >= ready_cycle_ && !frac_rmarker_seen && smp.valid &&
      chip_reached(smp.chip, rmarker_ >> 1)) {
    frac_rmarker = smp.frac;
    frac_rmarker_seen = true;
  }

  // pulse delivery
  if (ready_cycle_ >= 0 && t >= ready_cycle_ && !stopped_ && consumed < total_) {
    int64_t per_segment = int64_t(cfg_.seg_len) * 64;
    int seg = int(consumed / per_segment);
    int64_t n = consumed % per_segment;
    uint32_t due = uint32_t(zext(uint64_t((win_base_ >> 1) + seg * (cfg_.seg_chips() + cfg_.gap) + 8 * n), CHIP_W));
    bool is_late = have_prev_chip_ && chip_reached(prev_chip_, due);
    bool is_due = !is_late && smp.valid && chip_reached(smp.chip, due);
    if (is_late || is_due) {
      if (fifo_.empty()) {
        events_[t + 1].underrun = true;
        stopped_ = true;
        if (open_) drain = true;
        open_ = false;
      } else {
        bool pol = (fifo_.front().data >> (consumed % 32)) & 1;
        bool deliver = is_due && (any_delivered_ || smp.chip == due);
        if (deliver) {
          out.valid = true;
          out.pol = pol;
          out.seg = seg;
          out.first = last_first_seg_ != seg;
          out.last = n == per_segment - 1;
          out.odd = win_base_ & 1;
          any_delivered_ = true;
          last_first_seg_ = seg;
          ++delivered;
          seg_state_.active = true;
          seg_state_.seg = seg;
          end_pending_ = false;
        } else {
          ++late;
        }
        pulses.push_back({t, seg, int(n), due, deliver});
        frac_sum += smp.frac;
        if (n == per_segment - 1) {
          end_pending_ = true;
          end_chip_ = uint32_t(zext(uint64_t(due) + 128, CHIP_W));
        }
        ++consumed;
        if (consumed % 32 == 0 || consumed == total_) fifo_.pop_front();
        if (consumed == total_) events_[t + 1].done = true;
      }
    }
  }

  // segment end
  if (end_pending_ && smp.valid && chip_reached(smp.chip, end_chip_)) {
    end_pending_ = false;
    seg_state_.active = false;
  }

  if (smp.valid) {
    have_prev_chip_ = true;
    prev_chip_ = smp.chip;
  }

  // polarity stream
  if (t >= 1) accept(t, held);
  return out;
}

void StsFeed::finish_drain() {
  while (drain && next_word_ < words_->size())
    if ((*words_)[next_word_++].last) drain = false;
}

FeedEvt StsFeed::evt(int64_t t) const {
  auto found = events_.find(t);
  return found == events_.end() ? FeedEvt() : found->second;
}

}  // namespace cuwb
