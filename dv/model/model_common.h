#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace cuwb {

// widths from cuwb_pkg
constexpr int SMP_LIMIT = 511;
constexpr int CHIP_W = 24;
constexpr int SIDX_W = CHIP_W + 1;
constexpr int NCO_W = 24;
constexpr int DRIFT_W = 24;
constexpr int CODE_MAX = 128;
constexpr int SYM_SMP_MAX = 1024;
constexpr int PRE_SPAN = 256;
constexpr int FOLD_W = 13;
constexpr int BLK_W = 20;
constexpr int ACQ_STRONG = 8;
constexpr int SYMV_W = 17;
constexpr int SFD_MAX = 64;
constexpr int PRE_W = 26;
constexpr int PRE_BLK_MAX = 64;
constexpr int SEG_MAX = 4;
constexpr int SEG_UNIT = 512;
constexpr int NTAP = 256;
constexpr int ACC_W = 24;
constexpr int COH_W = 27;
constexpr int NC_W = 49;
constexpr int TS_W = 40;
constexpr int BLANK_W = 18;
constexpr int STS_DELAY = 320;

// from cuwb_sts_corr_pkg
constexpr int STS_E_TAPS = 16;
constexpr int STS_E_W = 35;
constexpr int STS_B_W = 17;

// coherence limit of the first path, three octaves of LG
constexpr int COH_MIN = 192;

// blanking limit of the first path, 1/16 of the pulses
constexpr int BLANK_SHARE = 16;

// event bits
enum Event : uint32_t {
  EV_DONE = 1u << 0,
  EV_RX_TIMEOUT = 1u << 1,
  EV_SFD_TIMEOUT = 1u << 2,
  EV_UNDERRUN = 1u << 3,
  EV_LENGTH = 1u << 4,
  EV_START_ERR = 1u << 5,
  EV_CFG_ERR = 1u << 6,
  EV_ADC_GAP = 1u << 7,
  EV_ABORTED = 1u << 8,
  EV_PRE_CONFIRM = 1u << 9,
  EV_SFD_MATCH = 1u << 10,
  EV_PRE_LOSS = 1u << 11,
};

// register offsets
enum Reg : int {
  REG_ID = 0x000,
  REG_VERSION = 0x004,
  REG_CTRL = 0x008,
  REG_STATUS = 0x00C,
  REG_EVENTS = 0x010,
  REG_IRQ_EN = 0x014,
  REG_CNT_FALSE_DET = 0x020,
  REG_CNT_SFD_TO = 0x024,
  REG_CNT_PRE_LOSS = 0x028,
  REG_PRE_CFG = 0x040,
  REG_ACQ_CFG = 0x044,
  REG_NCO_START = 0x048,
  REG_BIN_STEP = 0x04C,
  REG_SFD_CFG = 0x050,
  REG_STS_CFG = 0x054,
  REG_STS_GAP = 0x058,
  REG_STS_OFFSET = 0x05C,
  REG_FE_CFG = 0x060,
  REG_FP_CFG = 0x064,
  REG_FP_CONS = 0x068,
  REG_RX_TIMEOUT = 0x06C,
  REG_NBI_CFG = 0x070,
  REG_SFD_LOSS = 0x074,
  REG_FP_EDGE = 0x078,
  REG_PRE_CODE0 = 0x080,
  REG_SFD_PAT0 = 0x0A0,
  REG_RES_FLAGS = 0x100,
  REG_RES_TS_LO = 0x104,
  REG_RES_TS_HI = 0x108,
  REG_RES_FP = 0x10C,
  REG_RES_POW = 0x110,
  REG_RES_NOISE = 0x114,
  REG_RES_FREQ = 0x118,
  REG_RES_GAIN = 0x11C,
  REG_RES_PHASE0 = 0x120,
  REG_RES_BLANK0 = 0x130,
  REG_RES_NBI = 0x140,
  REG_CIR_SEL = 0x200,
};

// fixed-point helpers
inline int64_t sext(uint64_t value, int bits) {
  uint64_t mask = (bits >= 64) ? ~0ull : ((1ull << bits) - 1);
  uint64_t v = value & mask;
  if (bits < 64 && (v >> (bits - 1)) & 1) v |= ~mask;
  return static_cast<int64_t>(v);
}

inline uint64_t zext(uint64_t value, int bits) {
  return (bits >= 64) ? value : (value & ((1ull << bits) - 1));
}

inline int64_t wrap(int64_t value, int bits) { return sext(static_cast<uint64_t>(value), bits); }

inline int64_t sat(int64_t value, int bits) {
  int64_t hi = (int64_t(1) << (bits - 1)) - 1;
  int64_t lo = -(int64_t(1) << (bits - 1));
  return value > hi ? hi : (value < lo ? lo : value);
}

inline int64_t clamp(int64_t value, int64_t lo, int64_t hi) {
  return value > hi ? hi : (value < lo ? lo : value);
}

// values the specification says never overflow are checked, and a breach is kept as a warning
std::vector<std::string>& range_warnings();

inline void check_signed(int64_t value, int bits, const char* what) {
  if (value != sext(uint64_t(value), bits) && range_warnings().size() < 32)
    range_warnings().push_back(std::string(what) + " exceeds " + std::to_string(bits) + " bits: " +
                               std::to_string(value));
}

inline void check_unsigned(uint64_t value, int bits, const char* what) {
  if (bits < 64 && (value >> bits) != 0 && range_warnings().size() < 32)
    range_warnings().push_back(std::string(what) + " exceeds " + std::to_string(bits) + " bits: " +
                               std::to_string(value));
}

inline int tern_value(unsigned code) { return code == 1 ? 1 : (code == 3 ? -1 : 0); }

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

// active configuration
struct Config {
  int code_len = 127;
  int spread = 4;
  std::array<int, CODE_MAX> code{};
  int det_factor = 0x80;
  int conf_factor = 0x80;
  int lag_tol = 2;
  int64_t nco_start = 0;
  uint32_t bin_step = 0;
  int bin_count = 0;
  int sfd_len = 8;
  std::array<int, SFD_MAX> sfd_pat{};
  int sfd_thr = 0x80;
  int sfd_timeout = 256;
  int loss_frac = 0x60;
  int loss_count = 8;
  int ref_shift = 2;
  int seg_count = 1;
  int seg_len = 16;
  uint32_t gap = 0;
  uint32_t sts_offset = 0;
  int win_pre = 32;
  int dc_shift = 10;
  int blank_hold = 4;
  int drift_ratio = 0x2000;
  int rel_frac = 0x80;
  int noise_factor = 0xB0;
  int peak_frac = 0x04;
  int quantile = 32;
  int run_len = 1;
  int cons_taps = 8;
  int cons_pow = 0x40;
  int cons_pre = 0x80;
  uint32_t rx_timeout = 0;
  bool nbi_en = true;
  int nbi_thr = 96;
  int nbi_mu = 1;
  int edge_curv = 223;

  int sym_smp() const { return 2 * code_len * spread; }
  int blk_chips() const { return 8 * code_len * spread; }
  int peak_tap() const { return sym_smp() >= 4 * PRE_SPAN ? PRE_SPAN : sym_smp() >> 2; }
  int64_t seg_chips() const { return int64_t(SEG_UNIT) * seg_len; }
};

// register file as programmed before START
struct RegFile {
  std::map<int, uint32_t> regs;

  RegFile();
  void write(int addr, uint32_t data);
  Config config() const;
  bool config_valid() const;
};

// one ADC pair
struct AdcChip {
  int i0 = 0;
  int q0 = 0;
  int i1 = 0;
  int q1 = 0;
  bool sat = false;
  int gain = 0;
};

struct StsWord {
  uint32_t data = 0;
  bool last = false;
};

struct Stimulus {
  RegFile regs;
  std::vector<AdcChip> adc;
  std::vector<StsWord> sts;
  std::map<std::string, std::string> truth;
  std::string error;

  bool load(const std::string& dir);
};

// one cycle of the aligned sample stream
struct Smp {
  bool valid = false;
  bool blank = false;
  uint32_t chip = 0;
  unsigned frac = 0;
  Cplx s0;
  Cplx s1;
};

}  // namespace cuwb
