GLS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
GLS_BUILD ?= $(GLS_ROOT)/build/gls
# GLS_UNITS=1 takes the stand-in of cuwb_gls_units.v and the unit netlists of
# make synth SYN_DESIGN=cuwb_<unit>, with % in GLS_UNIT_WORK for the unit
GLS_UNITS ?= 0
GLS_UNIT_WORK ?= $(or $(TMPDIR),/tmp)/cuwb-syn-cuwb_%
GLS_UNIT_NETLIST = $(GLS_ROOT)/dv/gls/cuwb_gls_units.v \
  $(foreach unit,fe sfd sts_feed csr,$(subst %,$(unit),$(GLS_UNIT_WORK))/results/asap7/cuwb/base/1_2_yosys.v)
GLS_NETLIST ?= $(if $(filter 1,$(GLS_UNITS)),$(GLS_UNIT_NETLIST),$(SYN_RESULTS)/1_2_yosys.v)
GLS_CASE ?= los_l31_d4_seg1
GLS_CIR ?= 1
GLS_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MODELS = $(wildcard $(GLS_STDCELL)/*RVT*.v) $(GLS_STDCELL)/empty.v $(GLS_ROOT)/syn/fakeregfile_128x64.sv
GLS_IVERILOG := iverilog -g2012
GLS_RUN := $(GLS_BUILD)/$(GLS_CASE)

.PHONY: gls-reset gls-top gls-netlist

# the netlist of make synth, or another one named by GLS_NETLIST
gls-netlist:
	@command -v iverilog > /dev/null || { echo "missing tool: iverilog"; exit 1; }
	@for file in $(GLS_NETLIST); do \
	  [ -f $$file ] || { echo "no netlist at $$file, run make synth first"; exit 1; }; \
	done
	@[ -f $(GLS_STDCELL)/empty.v ] || { echo "no cell models in $(GLS_STDCELL)"; exit 1; }
	@mkdir -p $(GLS_BUILD)

gls-reset: gls-netlist
	$(GLS_IVERILOG) -s cuwb_gls_reset -o $(GLS_BUILD)/reset.vvp $(GLS_ROOT)/dv/gls/cuwb_gls_reset.sv \
	  $(GLS_NETLIST) $(GLS_MODELS) 2>&1 | { grep -v 'sorry: ifnone' || true; } | tee $(GLS_BUILD)/reset_build.log
	vvp -n $(GLS_BUILD)/reset.vvp | tee $(GLS_BUILD)/reset.log
	@grep -q '^RESULT PASS' $(GLS_BUILD)/reset.log

gls-top: gls-netlist $(MODEL_LIB)
	@rm -rf $(GLS_RUN) && mkdir -p $(GLS_RUN)
	python3 $(GLS_ROOT)/dv/chan/cuwb_chan.py $(GLS_ROOT)/dv/tests/cases/$(GLS_CASE).txt $(GLS_RUN)/stim
	$(MODEL_CXX) -O2 -std=c++17 -Wall -Wextra $(MODEL_INC) -o $(GLS_BUILD)/gls_check \
	  $(GLS_ROOT)/dv/gls/gls_check.cpp $(MODEL_LIB)
	$(GLS_IVERILOG) -s cuwb_gls_top -o $(GLS_BUILD)/top.vvp $(GLS_ROOT)/dv/gls/cuwb_gls_top.sv \
	  $(GLS_NETLIST) $(GLS_MODELS) 2>&1 | { grep -v 'sorry: ifnone' || true; } | tee $(GLS_BUILD)/top_build.log
	vvp -n $(GLS_BUILD)/top.vvp +stim=$(GLS_RUN)/stim +dump=$(GLS_RUN)/dump.txt +cir=$(GLS_CIR) \
	  | tee $(GLS_RUN)/sim.log
	$(GLS_BUILD)/gls_check $(GLS_RUN)/stim $(GLS_RUN)/dump.txt | tee $(GLS_RUN)/check.log
