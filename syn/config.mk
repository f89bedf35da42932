export DESIGN_NAME = cuwb_top
export DESIGN_NICKNAME = cuwb
export PLATFORM = asap7

export SYN_SRC := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))..
export VERILOG_FILES = $(addprefix $(SYN_SRC)/,$(shell $(SYN_SRC)/scripts/flist rtl/cuwb.f)) \
  $(SYN_SRC)/syn/fakeregfile_128x64.sv $(SYN_SRC)/syn/cuwb_seg_comb_pp_piece.sv
export VERILOG_DEFINES = -D CUWB_ASAP7_MACROS
export SDC_FILE = $(SYN_SRC)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PRE_CTS_TCL = $(SYN_SRC)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_SRC)/syn/hold_buffers.tcl
# Hold is repaired with a margin, because the clock tree estimated at global
# routing is slower than the routed one. An output driven straight by a flop
# loses about 11 ps of hold at BC between the two, against an ideal port clock.
export HOLD_SLACK_MARGIN = 25
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Layout sizes of the units past 40,000 cells, as top-level parameters of each
# unit. They apply only with REDUCED_SIZES set to 1, which make pnr does and
# make synth does with SYN_REDUCED=1, so the full design is built otherwise.
PNR_PARAMS_cuwb_acq = LANES 4 SYMBOL_MAX 16 STRONG 2
PNR_PARAMS_cuwb_sts_corr = LANES 4
PNR_PARAMS_cuwb_fp = SPAN 32 BINS 16

# pieces of cuwb_fe and cuwb_seg_comb at the parameters of their parent
PNR_PIECES += cuwb_fe_nbi_det cuwb_fe_nbi_cancel cuwb_fe_derot cuwb_fe_nco
PNR_PIECES += cuwb_fe_blank_dc cuwb_fe_align cuwb_fe_delay
PNR_PIECES += cuwb_seg_comb_strong cuwb_seg_comb_cordic cuwb_seg_comb_rel cuwb_seg_comb_csa
PNR_PARAMS_cuwb_seg_comb_cordic = IN_W 56
# The eight partial-product blocks are combinational, so they are laid out
# together in a wrapper that registers their operands and products, as the
# datapath does.
PNR_PIECES += cuwb_seg_comb_pp_piece
# the datapath has four adder trees, and this is the power tree, the largest
PNR_PARAMS_cuwb_seg_comb_csa = COUNT 18 W 54 STAGES 2
# the sts delay is six register-file macros with few cells, and at 40%
# utilization the macro placer finds no tiling for them
ifeq ($(DESIGN_NAME),cuwb_fe_delay)
export CORE_UTILIZATION = 20
endif

ifeq ($(REDUCED_SIZES),1)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS_$(DESIGN_NAME))
endif

# Units still too large at their layout sizes are laid out piece by piece.
# Each piece is a submodule with the parameters its parent gives it at the
# parent's layout sizes, and the parent's own cells are left out.
PNR_PIECES += cuwb_acq_nco cuwb_acq_peak cuwb_acq_dot cuwb_acq_fold cuwb_acq_qual
PNR_PIECES += cuwb_acq_corr cuwb_acq_pow cuwb_acq_strong cuwb_acq_ctl
PNR_PARAMS_cuwb_acq_fold = BANKS 4 SYMBOL_MAX 16
PNR_PARAMS_cuwb_acq_corr = LANES 4
PNR_PARAMS_cuwb_acq_strong = COUNT 2
PNR_PARAMS_cuwb_acq_dot = COUNT 2
