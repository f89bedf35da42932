// register map of the specification, as the periphery checks use it
typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_W1C,
  ACCESS_WO,
  ACCESS_CLEAR
} reg_access_e;

typedef struct {
  logic [11:0] addr;
  string name;
  reg_access_e access;
  bit reset_known;
  int unsigned reset;
  int unsigned mask;
} reg_spec_t;

function automatic reg_spec_t reg_spec(logic [11:0] addr, string name, reg_access_e access, bit reset_known,
                                       int unsigned reset, int unsigned mask);
  reg_spec_t r;
  r.addr = addr;
  r.name = name;
  r.access = access;
  r.reset_known = reset_known;
  r.reset = reset;
  r.mask = mask;
  return r;
endfunction

// PRE_CODE and SFD_PAT have no reset value in the map
function automatic void spec_registers(ref reg_spec_t regs[$]);
  regs.delete();
  regs.push_back(reg_spec(12'h000, "ID", ACCESS_RO, 1, ID_VALUE, 0));
  regs.push_back(reg_spec(12'h004, "VERSION", ACCESS_RO, 1, VERSION_VALUE, 0));
  regs.push_back(reg_spec(12'h008, "CTRL", ACCESS_WO, 1, 0, 0));
  regs.push_back(reg_spec(12'h00C, "STATUS", ACCESS_RO, 1, 32'h20, 0));
  regs.push_back(reg_spec(12'h010, "EVENTS", ACCESS_W1C, 1, 0, 32'hFFF));
  regs.push_back(reg_spec(12'h014, "IRQ_EN", ACCESS_RW, 1, 0, 32'hFFF));
  regs.push_back(reg_spec(12'h01C, "SYSTIME_HI", ACCESS_RO, 1, 0, 0));
  regs.push_back(reg_spec(12'h020, "CNT_FALSE_DET", ACCESS_CLEAR, 1, 0, 0));
  regs.push_back(reg_spec(12'h024, "CNT_SFD_TO", ACCESS_CLEAR, 1, 0, 0));
  regs.push_back(reg_spec(12'h028, "CNT_PRE_LOSS", ACCESS_CLEAR, 1, 0, 0));
  regs.push_back(reg_spec(12'h040, "PRE_CFG", ACCESS_RW, 1, 32'h0000_047F, 32'h0000_1F7F));
  regs.push_back(reg_spec(12'h044, "ACQ_CFG", ACCESS_RW, 1, 32'h0080_0280, 32'h00FF_FFFF));
  regs.push_back(reg_spec(12'h048, "NCO_START", ACCESS_RW, 1, 0, 32'h00FF_FFFF));
  regs.push_back(reg_spec(12'h04C, "BIN_STEP", ACCESS_RW, 1, 0, 32'h00FF_FFFF));
  regs.push_back(reg_spec(12'h050, "SFD_CFG", ACCESS_RW, 1, 32'h0100_8008, 32'h0FFF_FF7F));
  regs.push_back(reg_spec(12'h054, "STS_CFG", ACCESS_RW, 1, 32'h2000_1000, 32'hFF01_FF03));
  regs.push_back(reg_spec(12'h058, "STS_GAP", ACCESS_RW, 1, 0, 32'h000F_FFFF));
  regs.push_back(reg_spec(12'h05C, "STS_OFFSET", ACCESS_RW, 1, 0, 32'h000F_FFFF));
  regs.push_back(reg_spec(12'h060, "FE_CFG", ACCESS_RW, 1, 32'h2000_040A, 32'hFFFF_FF0F));
  regs.push_back(reg_spec(12'h064, "FP_CFG", ACCESS_RW, 1, 32'h0120_04B0, 32'h073F_FFFF));
  regs.push_back(reg_spec(12'h068, "FP_CONS", ACCESS_RW, 1, 32'h8080_4008, 32'hFFFF_FFFF));
  regs.push_back(reg_spec(12'h06C, "RX_TIMEOUT", ACCESS_RW, 1, 0, 32'h00FF_FFFF));
  regs.push_back(reg_spec(12'h070, "NBI_CFG", ACCESS_RW, 1, 32'h0001_6001, 32'h0007_FF01));
  regs.push_back(reg_spec(12'h074, "SFD_LOSS", ACCESS_RW, 1, 32'h0002_0860, 32'h0003_FFFF));
  regs.push_back(reg_spec(12'h078, "FP_EDGE", ACCESS_RW, 1, 32'h0000_00DF, 32'h0000_03FF));
  for (int w = 0; w < 8; w++)
    regs.push_back(reg_spec(12'(12'h080 + 4 * w), $sformatf("PRE_CODE%0d", w), ACCESS_RW, 0, 0, 32'hFFFF_FFFF));
  for (int w = 0; w < 4; w++)
    regs.push_back(reg_spec(12'(12'h0A0 + 4 * w), $sformatf("SFD_PAT%0d", w), ACCESS_RW, 0, 0, 32'hFFFF_FFFF));
  regs.push_back(reg_spec(12'h100, "RES_FLAGS", ACCESS_RO, 1, 0, 0));
  regs.push_back(reg_spec(12'h104, "RES_TS_LO", ACCESS_RO, 1, 0, 0));
  regs.push_back(reg_spec(12'h108, "RES_TS_HI", ACCESS_RO, 1, 0, 0));
  regs.push_back(reg_spec(12'h10C, "RES_FP", ACCESS_RO, 1, 0, 0));
  regs.push_back(reg_spec(12'h110, "RES_POW", ACCESS_RO, 1, 0, 0));
  regs.push_back(reg_spec(12'h114, "RES_NOISE", ACCESS_RO, 1, 0, 0));
  regs.push_back(reg_spec(12'h118, "RES_FREQ", ACCESS_RO, 1, 0, 0));
  regs.push_back(reg_spec(12'h11C, "RES_GAIN", ACCESS_RO, 1, 0, 0));
  for (int s = 0; s < 4; s++)
    regs.push_back(reg_spec(12'(12'h120 + 4 * s), $sformatf("RES_PHASE%0d", s), ACCESS_RO, 1, 0, 0));
  for (int s = 0; s < 4; s++)
    regs.push_back(reg_spec(12'(12'h130 + 4 * s), $sformatf("RES_BLANK%0d", s), ACCESS_RO, 1, 0, 0));
  regs.push_back(reg_spec(12'h140, "RES_NBI", ACCESS_RO, 1, 0, 0));
  regs.push_back(reg_spec(12'h200, "CIR_SEL", ACCESS_RW, 1, 0, 32'h0000_003D));
endfunction

function automatic bit mapped(logic [11:0] addr);
  reg_spec_t regs[$];
  if (addr == REG_SYSTIME_LO || (addr >= REG_CIR_WIN && addr <= 12'hBFC)) return 1;
  spec_registers(regs);
  foreach (regs[i]) if (regs[i].addr == addr) return 1;
  return 0;
endfunction
