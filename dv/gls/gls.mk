GLS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
GLS_BUILD ?= $(GLS_ROOT)/build/gls
# GLS_UNITS=1 takes the top level of the RTL, which only wires the units, and
# the unit netlists of make synth SYN_DESIGN=cuwb_<unit>, with % in
# GLS_UNIT_WORK for the unit. Otherwise the whole-block netlist must keep the
# eight units as modules under its own cuwb_top.
GLS_UNITS ?= 0
GLS_UNIT_WORK ?= $(or $(TMPDIR),/tmp)/cuwb-syn-cuwb_%
GLS_UNIT_NAMES := fe acq sfd sts_feed sts_corr seg_comb fp csr
# the rules below are read before the synthesis variables of the Makefile, so
# the default work folder of make synth is spelt out here
GLS_NETLIST ?= $(or $(TMPDIR),/tmp)/cuwb-syn-cuwb_top/results/asap7/cuwb/base/1_2_yosys.v
GLS_CASE ?= los_l31_d4_seg1
GLS_CIR ?= 1
GLS_SEED ?= 1
GLS_JOBS ?= 2
GLS_OPT ?= -O0
GLS_LIBERTY_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GLS_LIBERTY = $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(GLS_LIBERTY_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
GLS_MACROS := $(GLS_ROOT)/syn/fakeregfile_128x64.sv

ifeq ($(GLS_UNITS),1)
GLS_MODE := units
GLS_NETLISTS := $(addprefix cuwb_,$(GLS_UNIT_NAMES))
GLS_WIRING := $(GLS_ROOT)/rtl/pkg/cuwb_pkg.sv $(GLS_ROOT)/rtl/top/cuwb_top.sv
$(foreach unit,$(GLS_UNIT_NAMES),$(eval \
  GLS_SOURCE_cuwb_$(unit) := $(subst %,$(unit),$(GLS_UNIT_WORK))/results/asap7/cuwb/base/1_2_yosys.v))
else
GLS_MODE := block
GLS_NETLISTS := cuwb_top
GLS_WIRING := $(GLS_BUILD)/cells/block/cuwb_top.v
GLS_SOURCE_cuwb_top := $(GLS_NETLIST)
endif

GLS_MODULES := $(addprefix cuwb_,$(GLS_UNIT_NAMES))
GLS_CELLS_DIR := $(GLS_BUILD)/cells/$(GLS_MODE)
GLS_CELLS := $(foreach module,$(GLS_NETLISTS) $(GLS_MODULES),$(GLS_CELLS_DIR)/$(module).v)
GLS_OBJ := $(GLS_BUILD)/obj_$(GLS_MODE)
GLS_LIBS := $(foreach module,$(GLS_MODULES),$(GLS_OBJ)/$(module)/lib$(module).a)
GLS_BIN := $(GLS_OBJ)/Vcuwb_gls_top
GLS_RUN := $(GLS_BUILD)/$(GLS_CASE)
GLS_TIME = $(if $(wildcard /usr/bin/time),/usr/bin/time -f "$(2) wall %e s peak %M kB" -a -o $(1))

# Every unit is verilated on its own into a library, so that one Verilator run
# holds one unit and not the whole block. The testbench then sees each library
# through the wrapper module that Verilator writes for it. The generated files
# are compiled one by one, since by default they are joined into one file for
# each job, tens of megabytes for cuwb_fp.
GLS_LIB_VFLAGS := --cc --build -Wno-lint -Wno-style -Wno-UNOPTFLAT --x-assign unique --x-initial unique \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 \
  -MAKEFLAGS "OPT_FAST=$(GLS_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O1" -j $(GLS_JOBS) --build-jobs $(GLS_JOBS)

# Verilator only runs two states, so X from reset is left to the Icarus run.
# Every register starts at a random value instead, and the width warnings stay
# on because they catch a unit netlist whose ports no longer match the RTL. A
# wrapper passes every input to every output, so the loops that Verilator then
# reports between the units are waived.
GLS_VFLAGS := --binary --timing --timescale 1ns/1ps -DSYNTHESIS --top-module cuwb_gls_top \
  -Wno-lint -Wno-style -Wno-SYMRSVDWORD -Wno-UNOPTFLAT -Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC \
  --x-assign unique --x-initial unique -I$(GLS_ROOT)/dv/gls -Mdir $(GLS_OBJ) -o Vcuwb_gls_top \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -j $(GLS_JOBS) --build-jobs $(GLS_JOBS)

.PHONY: gls-reset gls-top gls-netlist gls-build

gls-netlist:
	@for file in $(foreach netlist,$(GLS_NETLISTS),$(GLS_SOURCE_$(netlist))); do \
	  [ -f $$file ] || { echo "no netlist at $$file, run make synth first"; exit 1; }; \
	done
	@[ -n "$(GLS_LIBERTY)" ] || { echo "no ASAP7 Liberty files in $(GLS_LIBERTY_DIR)"; exit 1; }
	@mkdir -p $(GLS_BUILD)

# Every cell is written as one assignment of its Liberty function for each
# output and every flip-flop as a register, one file for each module. Both
# simulators take these files. The register-file macro stays an instance of
# its behavioural model.
define GLS_CELLS_RULE
$(GLS_CELLS_DIR)/$(1).v: $(GLS_SOURCE_$(1)) $(GLS_ROOT)/dv/gls/gls_cells.py
	@rm -rf $$@.d && mkdir -p $$(dir $$@)
	$$(call GLS_TIME,$(GLS_CELLS_DIR)/time.txt,$(1)) python3 $(GLS_ROOT)/dv/gls/gls_cells.py $$< $$@.d $(GLS_LIBERTY)
	@touch -r $$@.d/$(1).v $$@.d/*.v && mv $$@.d/*.v $$(dir $$@) && rmdir $$@.d
	@tail -1 $(GLS_CELLS_DIR)/time.txt 2>/dev/null || true
endef
$(foreach netlist,$(GLS_NETLISTS),$(eval $(call GLS_CELLS_RULE,$(netlist))))

# The units of the whole-block netlist come out of its one conversion, which
# gives every file the time of cuwb_top.v so that no unit looks out of date.
ifeq ($(GLS_MODE),block)
$(foreach module,$(GLS_MODULES),$(GLS_CELLS_DIR)/$(module).v): $(GLS_CELLS_DIR)/cuwb_top.v
	@[ -f $@ ] || { echo "no module $(basename $(notdir $@)) in $(GLS_NETLIST)"; exit 1; }
endif

define GLS_LIB_RULE
$(GLS_OBJ)/$(1)/lib$(1).a: $(GLS_CELLS_DIR)/$(1).v $(GLS_MACROS)
	@rm -rf $$(dir $$@) && mkdir -p $$(dir $$@)
	$$(call GLS_TIME,$$(dir $$@)time.txt,$(1)) verilator $(GLS_LIB_VFLAGS) --top-module $(1) --lib-create $(1) \
	  -y $(GLS_CELLS_DIR) -Mdir $$(dir $$@) $$^ > $$(dir $$@)build.log 2>&1 \
	  || { grep -E '^%(Error|Warning)' $$(dir $$@)build.log | head -40; tail -5 $$(dir $$@)build.log; exit 1; }
	@cat $$(dir $$@)time.txt 2>/dev/null || true
endef
$(foreach module,$(GLS_MODULES),$(eval $(call GLS_LIB_RULE,$(module))))

gls-build: $(GLS_BIN)

$(GLS_BIN): $(GLS_LIBS) $(GLS_WIRING) $(GLS_ROOT)/dv/gls/cuwb_gls_top.sv $(GLS_ROOT)/dv/gls/cuwb_gls_dut.svh \
  $(GLS_ROOT)/dv/gls/gls.mk
	@rm -f $(GLS_OBJ)/time.txt
	$(call GLS_TIME,$(GLS_OBJ)/time.txt,testbench) verilator $(GLS_VFLAGS) $(GLS_ROOT)/dv/gls/cuwb_gls_top.sv \
	  $(GLS_WIRING) $(foreach module,$(GLS_MODULES),$(GLS_OBJ)/$(module)/$(module).sv) $(GLS_LIBS) \
	  > $(GLS_OBJ)/build.log 2>&1 \
	  || { rm -f $@; grep -E '^%(Error|Warning)' $(GLS_OBJ)/build.log | head -40; tail -5 $(GLS_OBJ)/build.log; exit 1; }
	@cat $(GLS_OBJ)/time.txt 2>/dev/null || true

gls-reset: gls-netlist $(GLS_CELLS)
	@command -v iverilog > /dev/null || { echo "missing tool: iverilog"; exit 1; }
	@rm -f $(GLS_BUILD)/reset_time.txt
	$(call GLS_TIME,$(GLS_BUILD)/reset_time.txt,compile) iverilog -g2012 -DSYNTHESIS -I$(GLS_ROOT)/dv/gls \
	  -s cuwb_gls_reset -o $(GLS_BUILD)/reset.vvp $(GLS_ROOT)/dv/gls/cuwb_gls_reset.sv $(GLS_WIRING) $(GLS_MACROS) \
	  -y $(GLS_CELLS_DIR) 2>&1 | tee $(GLS_BUILD)/reset_build.log
	$(call GLS_TIME,$(GLS_BUILD)/reset_time.txt,run) vvp -n $(GLS_BUILD)/reset.vvp | tee $(GLS_BUILD)/reset.log
	@cat $(GLS_BUILD)/reset_time.txt 2>/dev/null || true
	@grep -q '^RESULT PASS' $(GLS_BUILD)/reset.log

gls-top: gls-netlist $(GLS_BIN) $(MODEL_LIB)
	@rm -rf $(GLS_RUN) && mkdir -p $(GLS_RUN)
	python3 $(GLS_ROOT)/dv/chan/cuwb_chan.py $(GLS_ROOT)/dv/tests/cases/$(GLS_CASE).txt $(GLS_RUN)/stim
	$(MODEL_CXX) -O2 -std=c++17 -Wall -Wextra $(MODEL_INC) -o $(GLS_BUILD)/gls_check \
	  $(GLS_ROOT)/dv/gls/gls_check.cpp $(MODEL_LIB)
	$(call GLS_TIME,$(GLS_RUN)/time.txt,run) $(GLS_BIN) +stim=$(GLS_RUN)/stim +dump=$(GLS_RUN)/dump.txt \
	  +cir=$(GLS_CIR) +verilator+seed+$(GLS_SEED) +verilator+rand+reset+2 | tee $(GLS_RUN)/sim.log
	@cat $(GLS_RUN)/time.txt 2>/dev/null || true
	$(GLS_BUILD)/gls_check $(GLS_RUN)/stim $(GLS_RUN)/dump.txt | tee $(GLS_RUN)/check.log
