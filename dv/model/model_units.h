#pragma once

#include <deque>
#include <map>
#include <vector>

#include "model_common.h"

namespace cuwb {

// 24-bit "reaches or passes"
inline bool chip_reached(uint32_t a, uint32_t b) { return sext(uint64_t(a) - b, CHIP_W) >= 0; }

// samples of the aligned stream, kept by chip index
struct ChipRecord {
  std::vector<Cplx> s0;
  std::vector<Cplx> s1;
  std::vector<uint8_t> present;
  std::vector<uint8_t> blank;

  void clear() {
    s0.clear();
    s1.clear();
    present.clear();
    blank.clear();
  }
  void put(uint32_t chip, const Cplx& a, const Cplx& b, bool blanked);
  bool has(int64_t chip) const { return chip >= 0 && uint64_t(chip) < present.size() && present[chip]; }
  bool blanked(int64_t chip) const { return has(chip) && blank[chip]; }
  Cplx sample(int64_t index) const;
};

struct NcoCtrl {
  bool valid = false;
  int64_t inc = 0;
  int64_t phase = 0;
  int64_t drift = 0;
};

struct FeEvt {
  int gain = 0;
  std::array<uint32_t, SEG_MAX> blanked{};
  int slip = 0;
};

struct SegState {
  bool active = false;
  int seg = 0;
};

struct NotchWindow {
  int64_t end_pair = 0;
  int64_t power = 0;
  Cplx lag1;
  Cplx lag32;
  bool detect = false;
  int64_t freq = 0;
};

// narrowband interferer detector and canceller
class Notch {
 public:
  void arm(const Config& config);
  uint32_t status(int64_t taken) const;
  void pair(int64_t m, bool blank, Cplx& y0, Cplx& y1);
  static int angle(int64_t x, int64_t y);

  bool enabled = false;
  int64_t enable_pair = -1;
  int64_t freq_detected = 0;
  std::vector<NotchWindow> windows;

 private:
  void detect(bool blank, const Cplx& y0, const Cplx& y1, int64_t m);
  void start_block(int64_t block);
  Cplx cancel(const Cplx& y, Cplx& gradient);

  std::array<Cplx, 64> history_{};
  int64_t sample_ = 0;
  int64_t power_ = 0;
  Cplx lag1_;
  Cplx lag32_;
  int count_ = 0;
  Cplx weight_;
  std::map<int64_t, Cplx> gradient_;
  int64_t freq_ = 0;
  int64_t phase_ = 0;
  int theta_prev_ = 0;
  bool detect_on_ = true;
  int threshold_ = 96;
  int step_shift_ = 1;
};

class FrontEnd {
 public:
  void arm(const Config& config, const std::vector<AdcChip>* adc);
  void cycle(int64_t t, const NcoCtrl& nco, bool confirm, bool feed_done, bool abort);
  void count_blank(int64_t t, const SegState& next_state);
  Smp smp(int64_t t) const;
  Smp smp_sts(int64_t t) const;
  const FeEvt& evt() const { return evt_; }
  const ChipRecord& record() const { return record_; }
  bool gain_changed(int64_t t) const;
  int slip(int64_t t) const;
  int64_t end_cycle() const { return end_; }
  uint32_t nbi_status() const { return notch.status(taken_); }

  // trace
  std::vector<Cplx> x;
  std::vector<uint16_t> table_index;
  Notch notch;

 private:
  AdcChip pair(int64_t m) const;
  void take_pair(int64_t m);
  void step_pair(int64_t t, int64_t m);

  Config cfg_;
  const std::vector<AdcChip>* adc_ = nullptr;
  std::vector<uint8_t> blank_;
  std::vector<Smp> out_;
  std::vector<int> out_slip_;
  ChipRecord record_;
  FeEvt evt_;

  int hold_ = 0;
  int64_t dc_acc_re_ = 0;
  int64_t dc_acc_im_ = 0;
  int64_t phi_last_ = 0;
  int64_t inc_ = 0;
  int64_t nco_pair_ = -1;
  NcoCtrl nco_pending_;

  int64_t align_acc_ = 1 << 23;
  int excursion_ = 0;
  int64_t whole_ = 0;
  int64_t rate_ = 0;
  int64_t rate_cycle_ = -1;
  int64_t rate_pending_ = 0;
  int64_t confirm_cycle_ = -1;
  int64_t gain_changed_cycle_ = -1;
  uint32_t last_chip_ = 0;

  int64_t end_ = INT64_MAX;
  int64_t taken_ = 0;
};

struct BlkBeat {
  bool valid = false;
  bool first = false;
  bool last = false;
  bool qualified = false;
  int lag = 0;
  Cplx val;
  int64_t block = 0;
};

struct AcqEvt {
  bool blk_start = false;
  bool confirm = false;
  bool false_det = false;
  int lag = 0;
  uint32_t grid = 0;
  int64_t freq = 0;
};

struct SymOut {
  bool valid = false;
  uint32_t start = 0;
  Cplx val;
};

struct BlockResult {
  int64_t block = 0;
  int64_t pass_start = 0;
  int peak_lag = 0;
  uint64_t peak_pow = 0;
  unsigned __int128 sum_all = 0;
  uint64_t sum_off = 0;
  bool det = false;
  int det_shift = 0;
  uint64_t det_off = 0;
  int cand_lag = -1;
  uint64_t cand_pow = 0;
  bool cand_pass = false;
  bool evaluated = false;
  int outcome = 0;
  int sym_count = 0;
  Cplx sym_sum;
  bool qualified = false;
  int64_t qual_metric = 0;
  std::vector<Cplx> cir;
  std::vector<int> key_lag;
  bool closed = false;
};

struct NcoCommand {
  int64_t cycle = 0;
  int64_t boundary = 0;
  int kind = 0;
  NcoCtrl ctrl;
};

struct FreqEstimate {
  int64_t block = 0;
  int te = 0;
  int c1 = 0;
  int c2 = 0;
  int64_t c = 0;
  int k = 0;
  int tf = 0;
  int symbols = 0;
};

// kinds of NCO command
enum CommandKind { CMD_SWEEP = 0, CMD_ESTIMATE = 1, CMD_LOOP = 2 };

// outcome codes of an evaluated block
enum Outcome { OUT_NONE = 0, OUT_CANDIDATE = 1, OUT_CONFIRM = 2, OUT_FALSE = 3, OUT_FALSE_CANDIDATE = 4 };

class Acq {
 public:
  void arm(const Config& config);
  void cycle(int64_t t, const Smp& smp, const SymOut& sym, bool match, bool timeout, bool abort);
  int64_t match_cycle() const { return match_cycle_; }
  BlkBeat blk(int64_t t) const;
  AcqEvt evt(int64_t t) const;
  NcoCtrl nco(int64_t t) const;

  // block-level calls, also used by the unit testbench
  void fold(const Smp& smp);
  BlockResult correlate(int64_t block);
  void evaluate(BlockResult& result);
  void candidate_test(BlockResult& result, int lag) const;
  void qualify(BlockResult& result);
  void add_symbol(uint32_t start, const Cplx& val);
  void confirm_state(int lag, int64_t block);
  static int angle(const Cplx& value);
  static Cplx dot(const std::vector<Cplx>& a, const std::vector<Cplx>& b);
  int64_t conv(int64_t t, int g) const;
  int64_t bin_inc(int j) const;

  std::vector<BlockResult> blocks;
  std::vector<NcoCommand> commands;
  std::vector<FreqEstimate> estimates;
  std::vector<std::pair<int64_t, int>> loop_errors;
  bool confirmed = false;
  bool have_candidate = false;
  int candidate = 0;
  int confirm_lag = 0;
  uint32_t confirm_grid = 0;
  int false_dets = 0;

 private:
  int dist(int a, int b) const;

  Config cfg_;
  int n_ = 0;
  int64_t b_ = 0;
  int period_ = 0;
  int batches_ = 0;
  std::map<int64_t, std::vector<Cplx>> folds_;
  std::map<int64_t, std::pair<int, Cplx>> sym_acc_;
  std::map<int64_t, BlkBeat> beats_;
  std::map<int64_t, AcqEvt> events_;
  std::map<int64_t, int64_t> first_lag_cycle_;
  int64_t next_pass_ = 0;
  int64_t pending_start_ = -1;
  int64_t pending_block_ = 0;
  int64_t next_blk_start_ = 0;
  int64_t timeout_cycle_ = -1;
  int64_t match_cycle_ = -1;
  bool has_ref_ = false;
  Cplx ref1_;
  int64_t mean_ = 0;
  bool stopped_ = false;

  // frequency search
  void boundary(int64_t t, int64_t m);
  void decision(int64_t m);
  void send(int64_t t, int64_t m, int kind, int64_t inc, int64_t phase);
  void clear_search();
  void alias_symbol(const Cplx& val);
  void loop_block(const BlockResult& result);

  int64_t rcp_ = 0;
  int bin_ = 0;
  int dwell_ = 1;
  bool restart_pending_ = false;
  int64_t inc_bin_ = 0;
  int64_t inc_confirm_ = 0;
  int64_t inc_loop_ = 0;
  int64_t next_boundary_ = 1;
  int64_t next_decision_ = 1;
  int64_t qual_restart_cycle_ = -1;
  std::map<int64_t, bool> closed_;
  bool est_pending_ = false;
  int64_t est_boundary_ = 0;
  FreqEstimate est_;
  bool alias_open_ = false;
  int64_t alias_from_ = 0;
  int alias_shift_ = 0;
  int alias_count_ = 0;
  Cplx alias_prev_;
  Cplx alias_sum_;
  std::vector<Cplx> alias_pairs_;
  Cplx alias_sum2_;
  bool est_wait_next_ = false;
  BlockResult confirm_block_;
  bool loop_active_ = false;
  bool loop_ref_set_ = false;
  std::vector<int> loop_lag_;
  std::vector<Cplx> loop_sum_;
  int loop_n_ = 0;
  std::map<int64_t, std::pair<int64_t, int64_t>> loop_cmd_;
  std::map<int64_t, NcoCtrl> nco_out_;
  std::map<int64_t, int64_t> freq_out_;
};

struct SfdEvt {
  bool match = false;
  bool timeout = false;
  bool loss = false;
  uint32_t rmarker = 0;
};

struct CirBeat {
  bool valid = false;
  bool first = false;
  bool last = false;
  int addr = 0;
  uint64_t pow = 0;
};

struct SymbolTrace {
  int index = 0;
  int run_index = 0;
  uint32_t start = 0;
  Cplx val;
  int64_t cycle = 0;
  bool match = false;
  int64_t lhs = 0;
  int64_t rhs = 0;
  bool lost = false;
  int loss_count = 0;
};

class Sfd {
 public:
  void arm(const Config& config, const ChipRecord* record);
  void cycle(int64_t t, const Smp& smp, const BlkBeat& blk, const AcqEvt& acq_evt, bool abort);
  SymOut sym(int64_t t) const;
  SfdEvt evt(int64_t t) const;
  CirBeat cir(int64_t t) const;
  int64_t cir_read(int tap, int field) const;

  std::vector<Cplx> mem = std::vector<Cplx>(SYM_SMP_MAX);
  bool mem_valid = false;
  std::vector<SymbolTrace> symbols;
  std::vector<int64_t> pass_blocks;
  int64_t match_cycle = -1;
  uint32_t rmarker = 0;
  int timeouts = 0;
  int losses = 0;

 private:
  enum State { IDLE, WAIT, SEARCH, FINISH };
  void despread(int64_t t, uint32_t chip);
  void start_run();
  bool settled() const;
  void update_reference(const Cplx& u, SymbolTrace& trace);
  bool decide(int j, SymbolTrace& trace);

  Config cfg_;
  const ChipRecord* record_ = nullptr;
  State state_ = IDLE;
  int n_ = 0;
  int p_ = 0;
  int peak_tap_ = 0;
  int64_t next_start_ = 0;
  int sym_index_ = 0;
  std::vector<Cplx> values_;
  Cplx ref_;
  Cplx previous_;
  bool entered_ = false;
  int64_t step_sum_ = 0;
  int loss_count_ = 0;
  int kept_ = 0;
  bool run_pending_ = false;
  int64_t last_freq_ = 0;
  int passes_ = 0;
  bool in_pass_ = false;
  int pass_lag_ = 0;
  bool pass_first_write_ = false;
  bool decided_ = false;
  int64_t confirm_cycle_ = -1;
  int64_t end_cycle_ = -1;
  std::map<int64_t, SymOut> syms_;
  std::map<int64_t, SfdEvt> events_;
  std::map<int64_t, CirBeat> cirs_;
  struct PendingWrite {
    int64_t cycle;
    int tap;
    Cplx old_value;
    bool first_pass;
  };
  std::deque<PendingWrite> writes_;
};

struct PreFp {
  bool valid = false;
  int tap = 0;
};

struct FpResult {
  bool no_fp = false;
  bool inconsistent = false;
  int64_t ts_rel = 0;
  int fp_tap = 0;
  int fp_frac = 0;
  int fp_pow = 0;
  int peak_pow = 0;
  int noise = 0;
  int quality = 0;
  int pre_fp = 0;
  bool pre_none = false;
  int pre_pow = 0;
  int pre_n = 0;
  bool noncoh = false;
  int level_pre = 0;
  int level_sts = 0;
  bool short_sts = false;
  bool incoherent = false;
  bool blanked = false;
  bool cons_other = false;
  uint64_t energy = 0;
  uint32_t blank_fp = 0;  // Bf, the largest blanked-sample count over the 16 pulse phases
  int fp_index = 0;
  int pos = 0;
  int64_t frac_term = 0;
  int span_first = 0;
  int thr = 0;
  int peak_index = 0;
};

struct FpEval {
  bool no_fp = false;
  int span_base = 0;
  int span_len = 0;
  int peak_index = 0;
  int peak_code = 0;
  int noise = 0;
  int thr = 0;
  int run_start = 0;
  int fp_index = 0;
  int pos = 0;
  int window_code = 0;
  int noise_taps = 0;
};

uint32_t pack_power(unsigned __int128 power);
unsigned __int128 lin_power(uint32_t code);

using StsEnergy = std::array<uint64_t, STS_E_TAPS>;
using StsBlank = std::array<uint32_t, STS_E_TAPS>;

class FirstPath {
 public:
  void arm(const Config& config);
  void cycle(int64_t t, const CirBeat& pre, const CirBeat& sts, const AcqEvt& acq_evt, const SfdEvt& sfd_evt,
             uint32_t win_base, int slip, uint64_t frac_sum, unsigned frac_rmarker, bool noncoh,
             const StsEnergy& energy, const StsBlank& blank, bool abort);
  PreFp pre_fp(int64_t t) const;
  bool done(int64_t t) const { return done_cycle_ == t; }
  const FpResult& result() const { return result_; }

  // stream and evaluation, also used by the unit testbench
  void begin(bool sts);
  void geometry(int& base, int& length, int& noise_lo, int& noise_hi) const;
  void tap(int addr, uint64_t pow);
  FpEval evaluate();
  FpResult sts_result(const FpEval& eval, uint32_t win_base, int slip, uint64_t frac_sum, unsigned frac_rmarker);
  // the freeze and the combining mode as the unit testbench sets them for one STS pass
  void reference(int pre_fp, bool pre_none, uint32_t pre_pow, int pre_n, bool noncoh);

  // preamble results kept for the freeze
  static constexpr int KEPT = 9;
  struct PreResult {
    int tap = 0;
    int64_t end = 0;
    uint32_t pow = 0;
    int count = 0;
  };

  int frozen = 0;
  bool frozen_valid = false;
  bool frozen_found = false;
  uint32_t frozen_pow = 0;
  int frozen_count = 0;
  bool noncoh = false;
  StsEnergy sts_energy{};
  StsBlank sts_blank{};
  int64_t freeze_cycle = -1;
  std::vector<std::pair<int64_t, int>> pre_results;
  std::vector<int64_t> pre_ends;
  std::vector<PreResult> pre_kept;
  FpEval last_sts_eval;

 private:
  Config cfg_;
  bool sts_ = false;
  std::array<uint32_t, NTAP> span_{};
  std::array<uint32_t, 64> hist_{};
  int peak_index_ = 0;
  uint32_t peak_code_ = 0;
  bool peak_seen_ = false;
  uint32_t window_code_ = 0;
  int noise_taps_ = 0;
  std::deque<PreResult> kept_;
  int64_t incoming_cycle_ = -1;
  PreResult incoming_;
  int incoming_epoch_ = 0;
  int64_t pass_end_ = 0;
  int pass_epoch_ = 0;
  int passes_ = 0;
  int pass_count_ = 0;
  bool receiving_ = false;
  int epoch_ = 0;
  int64_t block_starts_ = 0;
  int confirm_lag_ = 0;
  bool matched_ = false;
  int slip_ = 0;
  int64_t done_cycle_ = -1;
  FpResult result_;
};

struct Pulse {
  bool valid = false;
  bool pol = false;
  int seg = 0;
  bool first = false;
  bool last = false;
  bool odd = false;
};

struct FeedEvt {
  bool underrun = false;
  bool length_err = false;
  bool done = false;
};

struct PulseTrace {
  int64_t cycle = 0;
  int seg = 0;
  int n = 0;
  uint32_t due = 0;
  bool delivered = false;
};

class StsFeed {
 public:
  void arm(const Config& config, const std::vector<StsWord>* words);
  Pulse cycle(int64_t t, const Smp& smp, const SfdEvt& sfd_evt, const PreFp& pre_fp, bool abort);
  FeedEvt evt(int64_t t) const;
  SegState seg_state() const { return seg_state_; }
  // the key unit keeps offering beats after the packet, so a drain runs on to TLAST
  void finish_drain();
  uint32_t win_base() const { return win_base_; }

  uint64_t frac_sum = 0;
  unsigned frac_rmarker = 0;
  bool frac_rmarker_seen = false;
  int64_t consumed = 0;
  int64_t delivered = 0;
  int64_t late = 0;
  int64_t words_accepted = 0;
  std::vector<PulseTrace> pulses;
  bool drain = false;

 private:
  void accept(int64_t t, size_t held);

  Config cfg_;
  const std::vector<StsWord>* words_ = nullptr;
  std::deque<StsWord> fifo_;
  size_t next_word_ = 0;
  bool open_ = false;
  bool stopped_ = false;
  int64_t match_cycle_ = -1;
  uint32_t rmarker_ = 0;
  int64_t ready_cycle_ = -1;
  uint32_t win_base_ = 0;
  bool any_delivered_ = false;
  int last_first_seg_ = -1;
  bool have_prev_chip_ = false;
  uint32_t prev_chip_ = 0;
  SegState seg_state_;
  bool end_pending_ = false;
  uint32_t end_chip_ = 0;
  int64_t total_ = 0;
  std::map<int64_t, FeedEvt> events_;
};

struct BankReady {
  bool ready = false;
  int bank = 0;
  int seg = 0;
  bool last_seg = false;
};

struct SlotPulse {
  bool pol = false;
  int seg = 0;
  bool last = false;
  uint32_t start = 0;
};

class StsCorr {
 public:
  void arm(const Config& config, const ChipRecord* record);
  void cycle(int64_t t, const Smp& smp, const Pulse& pulse, bool abort);
  BankReady bank(int64_t t) const;
  void release(int bank);
  void add_pulse(const Smp& smp, const Pulse& pulse);

  std::array<std::vector<Cplx>, 2> banks{std::vector<Cplx>(NTAP), std::vector<Cplx>(NTAP)};
  // sums of the samples added so far, and o_energy and o_blank as seen in the cycle last stepped
  StsEnergy energy{};
  StsBlank blank{};
  StsEnergy energy_out{};
  StsBlank blank_out{};
  std::vector<std::pair<int64_t, uint32_t>> placed;
  int discarded = 0;

 private:
  struct LaneAdd {
    int64_t cycle;
    int tap;
    uint64_t energy;
    uint32_t blanked;
  };
  void close_window(int64_t t, const SlotPulse& pulse);
  void lane_zero(int64_t t, uint32_t chip);
  void add_sample(int64_t t, int tap, int64_t index);

  Config cfg_;
  const ChipRecord* record_ = nullptr;
  bool grid_set_ = false;
  int parity_ = 0;
  int phase_ = 0;
  int prev_position_ = 7;
  bool waiting_ = false;
  SlotPulse waiting_pulse_;
  std::deque<SlotPulse> open_;
  std::map<int64_t, BankReady> ready_;
  bool have_prev_ = false;
  uint32_t prev_chip_ = 0;
  int64_t last_handoff_ = -1;
  std::deque<LaneAdd> pending_;
};

struct CombResult {
  std::array<int, SEG_MAX> phase{};
  int reliable = 0;
  bool noncoh = false;
};

struct SegmentTrace {
  int seg = 0;
  int64_t ready_cycle = 0;
  std::vector<Cplx> bank;
  Cplx product;
  int phase = 0;
  int64_t u = 0;
  int64_t v = 0;
  bool reliable = true;
  std::vector<int> strong;
};

class SegComb {
 public:
  void arm(const Config& config);
  void cycle(int64_t t, const BankReady& bank, StsCorr& corr, bool abort);
  CirBeat cir(int64_t t) const;
  bool done(int64_t t) const { return done_cycle_ == t; }
  const CombResult& result() const { return result_; }

  // one segment pass, also used by the unit testbench
  void combine(int seg, const std::vector<Cplx>& bank);
  static void cordic(const Cplx& product, int& theta, int64_t& u, int64_t& v);
  bool reliable(int seg, const std::vector<Cplx>& bank, const Cplx& product) const;

  std::vector<Cplx> coh = std::vector<Cplx>(NTAP);
  std::vector<uint64_t> noncoh = std::vector<uint64_t>(NTAP);
  bool mem_valid = false;
  std::vector<SegmentTrace> segments;

 private:
  Config cfg_;
  std::vector<int> strong_;
  std::vector<Cplx> strong_value_;
  std::vector<unsigned __int128> strong_power_;
  std::map<int64_t, CirBeat> cirs_;
  std::map<int64_t, int> releases_;
  int64_t done_cycle_ = -1;
  int64_t busy_until_ = -1;
  CombResult result_;
};

}  // namespace cuwb
