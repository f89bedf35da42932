#include "model_common.h"

namespace cuwb {

namespace {

// writable bits of every read-write configuration register
const std::map<int, uint32_t>& rw_masks() {
  static const std::map<int, uint32_t> masks = [] {
    std::map<int, uint32_t> m = {
        {REG_IRQ_EN, 0xFFF},         {REG_PRE_CFG, 0x1F7F},      {REG_ACQ_CFG, 0xFFFFFF},
        {REG_NCO_START, 0xFFFFFF},   {REG_BIN_STEP, 0xFFFFFF},   {REG_SFD_CFG, 0x0FFFFF7F},
        {REG_STS_CFG, 0xFF01FF03},   {REG_STS_GAP, 0xFFFFF},     {REG_STS_OFFSET, 0xFFFFF},
        {REG_FE_CFG, 0xFFFFFF0F},    {REG_FP_CFG, 0x073FFFFF},   {REG_FP_CONS, 0xFFFFFFFF},
        {REG_RX_TIMEOUT, 0xFFFFFF},  {REG_NBI_CFG, 0x7FF01},     {REG_SFD_LOSS, 0x3FFFF},
        {REG_FP_EDGE, 0x3FF},
        {REG_CIR_SEL, 0x3D},
    };
    for (int w = 0; w < 8; ++w) m[REG_PRE_CODE0 + 4 * w] = 0xFFFFFFFF;
    for (int w = 0; w < 4; ++w) m[REG_SFD_PAT0 + 4 * w] = 0xFFFFFFFF;
    return m;
  }();
  return masks;
}

uint32_t field(uint32_t word, int hi, int lo) {
  return (word >> lo) & ((hi - lo == 31) ? 0xFFFFFFFFu : ((1u << (hi - lo + 1)) - 1));
}

}  // namespace

RegFile::RegFile() {
  for (const auto& entry : rw_masks()) regs[entry.first] = 0;
  regs[REG_PRE_CFG] = 127 | (4 << 8);
  regs[REG_ACQ_CFG] = 0x80 | (2 << 8) | (0x80 << 16);
  regs[REG_SFD_CFG] = 8 | (0x80 << 8) | (256u << 16);
  regs[REG_STS_CFG] = (16 << 8) | (32u << 24);
  regs[REG_FE_CFG] = 10 | (4 << 8) | (0x2000u << 16);
  regs[REG_FP_CFG] = 0xB0 | (0x04 << 8) | (32 << 16) | (1 << 24);
  regs[REG_FP_CONS] = 8 | (0x40 << 8) | (0x80 << 16) | (0x80u << 24);
  regs[REG_NBI_CFG] = 1 | (96 << 8) | (1 << 16);
  regs[REG_SFD_LOSS] = 0x60 | (8 << 8) | (2 << 16);
  regs[REG_FP_EDGE] = 223;
}

void RegFile::write(int addr, uint32_t data) {
  addr &= 0xFFC;
  auto mask = rw_masks().find(addr);
  if (mask == rw_masks().end()) return;
  regs[addr] = data & mask->second;
}

Config RegFile::config() const {
  auto reg = [this](int addr) { return regs.at(addr); };
  Config c;
  c.code_len = field(reg(REG_PRE_CFG), 6, 0);
  c.spread = field(reg(REG_PRE_CFG), 12, 8);
  for (int e = 0; e < CODE_MAX; ++e) c.code[e] = field(reg(REG_PRE_CODE0 + 4 * (e / 16)), 2 * (e % 16) + 1, 2 * (e % 16));
  c.det_factor = field(reg(REG_ACQ_CFG), 7, 0);
  c.lag_tol = field(reg(REG_ACQ_CFG), 11, 8);
  c.bin_count = field(reg(REG_ACQ_CFG), 15, 12);
  c.conf_factor = field(reg(REG_ACQ_CFG), 23, 16);
  c.nco_start = sext(reg(REG_NCO_START), NCO_W);
  c.bin_step = field(reg(REG_BIN_STEP), 23, 0);
  c.sfd_len = field(reg(REG_SFD_CFG), 6, 0);
  c.sfd_thr = field(reg(REG_SFD_CFG), 15, 8);
  c.sfd_timeout = field(reg(REG_SFD_CFG), 27, 16);
  c.loss_frac = field(reg(REG_SFD_LOSS), 7, 0);
  c.loss_count = field(reg(REG_SFD_LOSS), 15, 8);
  c.ref_shift = field(reg(REG_SFD_LOSS), 17, 16);
  for (int e = 0; e < SFD_MAX; ++e) c.sfd_pat[e] = field(reg(REG_SFD_PAT0 + 4 * (e / 16)), 2 * (e % 16) + 1, 2 * (e % 16));
  c.seg_count = field(reg(REG_STS_CFG), 1, 0) + 1;
  c.seg_len = field(reg(REG_STS_CFG), 16, 8);
  c.win_pre = field(reg(REG_STS_CFG), 31, 24);
  c.gap = field(reg(REG_STS_GAP), 19, 0);
  c.sts_offset = field(reg(REG_STS_OFFSET), 19, 0);
  c.dc_shift = field(reg(REG_FE_CFG), 3, 0);
  c.blank_hold = field(reg(REG_FE_CFG), 15, 8);
  c.drift_ratio = field(reg(REG_FE_CFG), 31, 16);
  c.noise_factor = field(reg(REG_FP_CFG), 7, 0);
  c.peak_frac = field(reg(REG_FP_CFG), 15, 8);
  c.quantile = field(reg(REG_FP_CFG), 21, 16);
  c.run_len = field(reg(REG_FP_CFG), 26, 24);
  c.cons_taps = field(reg(REG_FP_CONS), 7, 0);
  c.cons_pow = field(reg(REG_FP_CONS), 15, 8);
  c.cons_pre = field(reg(REG_FP_CONS), 31, 24);
  c.rel_frac = field(reg(REG_FP_CONS), 23, 16);
  c.rx_timeout = field(reg(REG_RX_TIMEOUT), 23, 0);
  c.nbi_en = field(reg(REG_NBI_CFG), 0, 0) != 0;
  c.nbi_thr = field(reg(REG_NBI_CFG), 15, 8);
  c.nbi_mu = field(reg(REG_NBI_CFG), 18, 16);
  c.edge_curv = field(reg(REG_FP_EDGE), 9, 0);
  return c;
}

bool RegFile::config_valid() const {
  Config c = config();
  if (c.code_len < 31 || c.code_len > 127 || c.spread == 0) return false;
  int chips = c.code_len * c.spread;
  if (chips < 64 || chips > 512) return false;
  for (int e = 0; e < c.code_len; ++e)
    if (c.code[e] == 2) return false;
  if (c.sfd_len < 4 || c.sfd_len > 64) return false;
  for (int e = 0; e < c.sfd_len; ++e)
    if (c.sfd_pat[e] == 2) return false;
  if (c.seg_len < 16 || c.seg_len > 256) return false;
  if (c.gap % 8 != 0) return false;
  if (c.run_len == 0) return false;
  return true;
}

}  // namespace cuwb
