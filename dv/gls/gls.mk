GLS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
GLS_BUILD ?= $(GLS_ROOT)/build/gls
# GLS_UNITS=1 takes the top level of the RTL, which only wires the units, and
# the unit netlists of make synth SYN_DESIGN=cuwb_<unit>, with % in
# GLS_UNIT_WORK for the unit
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
GLS_MODULES := $(addprefix cuwb_,$(GLS_UNIT_NAMES))
GLS_WIRING := $(GLS_ROOT)/rtl/pkg/cuwb_pkg.sv $(GLS_ROOT)/rtl/top/cuwb_top.sv
$(foreach unit,$(GLS_UNIT_NAMES),$(eval \
  GLS_SOURCE_cuwb_$(unit) := $(subst %,$(unit),$(GLS_UNIT_WORK))/results/asap7/cuwb/base/1_2_yosys.v))
else
GLS_MODE := block
GLS_MODULES := cuwb_top
GLS_WIRING :=
GLS_SOURCE_cuwb_top := $(GLS_NETLIST)
endif

GLS_FLAT := $(foreach module,$(GLS_MODULES),$(GLS_BUILD)/flat/$(GLS_MODE)/$(module).v)
GLS_CELLS := $(foreach module,$(GLS_MODULES),$(GLS_BUILD)/cells/$(GLS_MODE)/$(module).v)
GLS_OBJ := $(GLS_BUILD)/obj_$(GLS_MODE)
GLS_LIBS := $(foreach module,$(GLS_MODULES),$(GLS_OBJ)/$(module)/lib$(module).a)
GLS_BIN := $(GLS_OBJ)/Vcuwb_gls_top
GLS_RUN := $(GLS_BUILD)/$(GLS_CASE)
GLS_TIME = $(if $(wildcard /usr/bin/time),/usr/bin/time -f "$(2) wall %e s peak %M kB" -a -o $(1))

# Every netlist is verilated on its own into a library, because Verilator
# needs about 5 kB per gate and the whole block has some 2.5 million. The
# testbench then sees each library through the wrapper module that Verilator
# writes for it. The generated files are compiled one by one, since by default
# they are joined into one file for each job, tens of megabytes for cuwb_fp.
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
	@for file in $(foreach module,$(GLS_MODULES),$(GLS_SOURCE_$(module))); do \
	  [ -f $$file ] || { echo "no netlist at $$file, run make synth first"; exit 1; }; \
	done
	@[ -n "$(GLS_LIBERTY)" ] || { echo "no ASAP7 Liberty files in $(GLS_LIBERTY_DIR)"; exit 1; }
	@mkdir -p $(GLS_BUILD)

# Each netlist is flattened onto the functions and flip-flops that Yosys reads
# from the Liberty files of the slow corner, which make synth maps to. The
# register-file macro stays an instance of its behavioural model. A cell
# without a function (the clock gates) is missing from the library, so
# hierarchy stops on it rather than leave its output undriven.
define GLS_FLAT_RULE
$(GLS_BUILD)/flat/$(GLS_MODE)/$(1).v: $(GLS_SOURCE_$(1))
	@mkdir -p $$(dir $$@)
	TMPDIR=/tmp $(YOSYS) -q -l $$(@:.v=.log) -p "\
	  read_liberty -ignore_miss_func $(GLS_LIBERTY); \
	  read_verilog -sv -lib $(GLS_MACROS); \
	  read_verilog $$<; \
	  hierarchy -check -top $(1); \
	  flatten; \
	  hierarchy -top $(1); \
	  opt_clean -purge; \
	  check -assert; \
	  stat; \
	  write_verilog -noattr $$@.tmp"
	@mv $$@.tmp $$@
endef
$(foreach module,$(GLS_MODULES),$(eval $(call GLS_FLAT_RULE,$(module))))

define GLS_LIB_RULE
$(GLS_OBJ)/$(1)/lib$(1).a: $(GLS_BUILD)/flat/$(GLS_MODE)/$(1).v $(GLS_MACROS)
	@rm -rf $$(dir $$@) && mkdir -p $$(dir $$@)
	$$(call GLS_TIME,$$(dir $$@)time.txt,$(1)) verilator $(GLS_LIB_VFLAGS) --top-module $(1) --lib-create $(1) \
	  -Mdir $$(dir $$@) $$^ > $$(dir $$@)build.log 2>&1 \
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

# Icarus takes the netlist with every cell written as one assignment of its
# Liberty function, which keeps one net for each cell rather than one for each
# gate and so compiles in less time and memory.
define GLS_CELLS_RULE
$(GLS_BUILD)/cells/$(GLS_MODE)/$(1).v: $(GLS_SOURCE_$(1)) $(GLS_ROOT)/dv/gls/gls_cells.py
	@mkdir -p $$(dir $$@)
	python3 $(GLS_ROOT)/dv/gls/gls_cells.py $$< $$@.tmp $(GLS_LIBERTY)
	@mv $$@.tmp $$@
endef
$(foreach module,$(GLS_MODULES),$(eval $(call GLS_CELLS_RULE,$(module))))

gls-reset: gls-netlist $(GLS_CELLS)
	@command -v iverilog > /dev/null || { echo "missing tool: iverilog"; exit 1; }
	@rm -f $(GLS_BUILD)/reset_time.txt
	$(call GLS_TIME,$(GLS_BUILD)/reset_time.txt,compile) iverilog -g2012 -DSYNTHESIS -I$(GLS_ROOT)/dv/gls \
	  -s cuwb_gls_reset -o $(GLS_BUILD)/reset.vvp $(GLS_ROOT)/dv/gls/cuwb_gls_reset.sv $(GLS_WIRING) $(GLS_CELLS) \
	  $(GLS_MACROS) 2>&1 | tee $(GLS_BUILD)/reset_build.log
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
