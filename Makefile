SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
TOP := cuwb_top
RTL_F := rtl/cuwb.f

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

.PHONY: all lint lint-verilator lint-slang elab test tools clean

all: lint elab test

tools:
	@for tool in $(VERILATOR) $(SLANG) $(YOSYS) g++ python3; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@python3 -c "import numpy" || { echo "missing python module: numpy"; exit 1; }

lint: lint-verilator lint-slang

lint-verilator: tools
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/cuwb.vlt -f $(RTL_F)

lint-slang: tools
	$(SLANG) --top $(TOP) -f $(RTL_F)

# no latch, no loop, no undriven or multiply driven net
elab: tools
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "\
	  read_slang -f $(RTL_F) --top $(TOP); \
	  hierarchy -check -top $(TOP); \
	  proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  flatten; \
	  opt_clean; \
	  check -assert -noinit"
	@echo "elab: $(TOP) clean"

include dv/model/model.mk
include dv/tb/tb.mk
include dv/unit/unit.mk
include dv/accuracy/accuracy.mk
include dv/mutants.mk
include dv/formal/formal.mk
include dv/tb/coverage.mk
include dv/gls/gls.mk

# The testbenches are built with coverage, so that make coverage can take
# over the data of these runs. The unit testbenches build and run while the
# top-level testbench builds, and every part runs even when an earlier one
# fails. The top-level build runs outside the job server of the unit run,
# because Verilator hands its compile to a job server when it finds one. For
# the same reason the unit run has UNIT_JOBS slots for each unit and one more.
TEST_VFLAGS = TB_COV_VFLAGS='$(COV_VFLAGS)' UNIT_COV_VFLAGS='$(COV_VFLAGS)'

test: tools
	@status=0; \
	$(MAKE) --no-print-directory tb-build $(TEST_VFLAGS) & build=$$!; \
	$(MAKE) --no-print-directory -j$$(( $(words $(UNIT_NAMES)) * ($(UNIT_JOBS) + 1) )) test-unit $(TEST_VFLAGS) || status=1; \
	wait $$build || true; \
	$(MAKE) --no-print-directory test-top $(TEST_VFLAGS) || status=1; \
	$(MAKE) --no-print-directory test-xinit $(TEST_VFLAGS) || status=1; \
	$(MAKE) --no-print-directory accuracy-ci $(TEST_VFLAGS) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)

# synthesis and timing on ASAP7, outside the repository
FLOW_HOME ?= /opt/orfs/flow
SYN_DESIGN ?= cuwb_top
SYN_WORK ?= $(or $(TMPDIR),/tmp)/cuwb-syn-$(SYN_DESIGN)
SYN_REDUCED ?= 0

# The whole block is synthesized with its eight units kept as modules and
# everything below them flattened, so that ABC maps each unit on its own. A
# flat run did not finish technology mapping, and keeping the smaller modules
# as well makes Yosys 0.69 crash in opt_clean.
ifeq ($(SYN_DESIGN),cuwb_top)
SYN_HIER ?= 1
else
SYN_HIER ?= 0
endif
ifeq ($(SYN_DESIGN)-$(SYN_HIER),cuwb_top-1)
SYN_KEEP := SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/keep_units.tcl SYNTH_MINIMUM_KEEP_SIZE=1000000000
endif

SYN_FLOW := $(MAKE) --no-print-directory -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) DESIGN_NAME=$(SYN_DESIGN) \
  SYNTH_HIERARCHICAL=$(SYN_HIER) REDUCED_SIZES=$(SYN_REDUCED) $(SYN_KEEP)
SYN_RESULTS := $(SYN_WORK)/results/asap7/cuwb/base
SYN_UNITS := u_fe u_acq u_sfd u_sts_feed u_sts_corr u_seg_comb u_fp u_csr

.PHONY: synth
synth: tools
	@mkdir -p $(SYN_WORK) $(BUILD)/syn
	TMPDIR=/tmp $(SYN_FLOW) synth
	grep -E "^=== |^ +[0-9]+ +[0-9.Ee+-]+ +(cells|$(SYN_DESIGN))$$|Number of cells|Chip area for (top )?module|sequential elements" \
	  $(SYN_WORK)/reports/asap7/cuwb/base/synth_stat.txt | tee $(BUILD)/syn/$(SYN_DESIGN).txt
	for corner in WC BC; do \
	  libs=$$($(SYN_FLOW) CORNER=$$corner print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
	  LIB_FILES="$$libs" NETLIST=$(SYN_RESULTS)/1_2_yosys.v SDC_FILE=$(CURDIR)/syn/constraint.sdc \
	    CORNER_NAME=$$corner DESIGN_NAME=$(SYN_DESIGN) UNITS="$(if $(filter cuwb_top,$(SYN_DESIGN)),$(SYN_UNITS))" \
	    sta -no_init -exit syn/report.tcl 2>&1 | grep -v '^Warning' | tee -a $(BUILD)/syn/$(SYN_DESIGN).txt; \
	done

# layout on ASAP7 with the stock flow, one flow run per unit or piece. make -j
# runs several, but the detailed route of cuwb_sfd alone takes about 21 GB and
# that of cuwb_fp about 13 GB, so on a machine of 24 GB plain make pnr, one row
# at a time, is the safe call. The default list
# is the whole block: the units laid out whole, the units laid out at their
# layout sizes (PNR_PARAMS_<unit> in syn/config.mk) and the pieces of the
# units too large even then (PNR_PIECES there).
PNR_WHOLE_UNITS := cuwb_sts_feed cuwb_csr cuwb_sfd
PNR_REDUCED_UNITS := cuwb_acq cuwb_sts_corr cuwb_fp
PNR_WORK ?= $(or $(TMPDIR),/tmp)/cuwb-pnr
# The stock flow runs its steps one at a time (-j1): under make -j it looks for
# the floorplan constraints before the floorplan step, which writes them
# without a rule of their own, and stops.
PNR_FLOW = $(MAKE) -j1 --no-print-directory -C $(PNR_WORK)/$(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK)/$(1) DESIGN_NAME=$(1) SYNTH_HIERARCHICAL=0 \
  REDUCED_SIZES=1
PNR_PRINT = $(call PNR_FLOW,$(1)) print-$(2) | sed -n 's/^$(2): //p'
PNR_PIECES := $(shell sed -n 's/^PNR_PIECES += //p' syn/config.mk)
PNR_UNITS ?= $(PNR_WHOLE_UNITS) cuwb_sts_corr cuwb_fp $(PNR_PIECES)
# wrappers that exist only as layout pieces
PNR_SRC := syn/cuwb_seg_comb_pp_piece.sv

.PHONY: pnr pnr-report pnr-lint
pnr: $(addprefix pnr-unit-,$(PNR_UNITS))
	$(MAKE) --no-print-directory pnr-report

# the sources that the row is laid out from, so that the report can tell a
# stale row
pnr-unit-%: tools
	@mkdir -p $(PNR_WORK)/$*
	@python3 syn/pnr_sources.py $* > $(PNR_WORK)/$*/sources.txt
	@sizes="$$($(call PNR_PRINT,$*,VERILOG_TOP_PARAMS))"; \
	echo "$$sizes" > $(PNR_WORK)/$*/sizes.txt; \
	{ git rev-parse --short=7 HEAD | tr -d '\n'; git diff --quiet HEAD -- rtl syn || echo -n -dirty; echo; } \
	  > $(PNR_WORK)/$*/revision.txt; \
	echo "pnr: $*$${sizes:+ at $$sizes}, log in $(PNR_WORK)/$*/flow.log"; \
	TMPDIR=/tmp $(call PNR_FLOW,$*) > $(PNR_WORK)/$*/flow.log 2>&1 || echo "pnr: $* flow failed"

# Every corner of the routed design is timed against syn/constraint.sdc, not
# against the constraints the flow writes, which lose the latency of a virtual
# clock after clock-tree synthesis. Then one table over the list, which fails
# on a missing, unclean or stale row.
pnr-report:
	@for unit in $(PNR_UNITS); do \
	  res=$(PNR_WORK)/$$unit/results/asap7/cuwb/base; \
	  [ -f $$res/6_final.odb ] || continue; \
	  WC_LIBS="$$($(call PNR_FLOW,$$unit) CORNER=WC print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  BC_LIBS="$$($(call PNR_FLOW,$$unit) CORNER=BC print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  ODB=$$res/6_final.odb SDC=$(CURDIR)/syn/constraint.sdc SPEF=$$res/6_final.spef \
	    openroad -no_init -exit syn/pnr_check.tcl > $(PNR_WORK)/$$unit/check.txt 2>&1 || true; \
	  python3 syn/pnr_sources.py $$unit > $(PNR_WORK)/$$unit/sources-now.txt; \
	done
	python3 syn/pnr_report.py --work $(PNR_WORK) --sdc syn/constraint.sdc $(PNR_UNITS)

# every large unit and every piece at its layout sizes through both linters
# and the elaboration checks
pnr-lint: tools
	@mkdir -p $(BUILD)/pnr-lint $(PNR_WORK)/cuwb_acq
	@for unit in $(PNR_REDUCED_UNITS) $(PNR_PIECES); do \
	  mkdir -p $(PNR_WORK)/$$unit; \
	  params="$$($(call PNR_PRINT,$$unit,VERILOG_TOP_PARAMS))"; \
	  set -- $$params; gen=""; \
	  while [ $$# -ge 2 ]; do gen="$$gen -G$$1=$$2"; shift 2; done; \
	  echo "pnr-lint: $$unit$$gen"; \
	  $(VERILATOR) --lint-only -Wall --top-module $$unit $$gen rtl/lint/cuwb.vlt rtl/lint/cuwb_unit.vlt -f $(RTL_F) $(PNR_SRC); \
	  $(SLANG) -q --top $$unit $$gen -f $(RTL_F) $(PNR_SRC); \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/pnr-lint/$$unit.log -p "\
	    read_slang -f $(RTL_F) $(PNR_SRC) --top $$unit $$gen; \
	    hierarchy -check -top $$unit; \
	    proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    flatten; \
	    opt_clean; \
	    check -assert -noinit"; \
	done
