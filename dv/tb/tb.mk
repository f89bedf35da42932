TB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
TB_BUILD := $(if $(BUILD),$(abspath $(BUILD)),$(TB_ROOT)/build)/tb
TB_OBJ := $(TB_BUILD)/obj
TB_BIN := $(TB_OBJ)/Vcuwb_tb
TB_RUN := $(TB_BUILD)/run
TB_PYTHON ?= python3
TB_JOBS ?= 2
TB_EXTRA_VFLAGS ?=
TB_OPT ?= -O2
TB_COV_VFLAGS ?=
TB_OBJCACHE ?= $(shell command -v ccache)

# ccache accepts the precompiled header of a Verilator build only with this
# sloppiness
export CCACHE_SLOPPINESS ?= pch_defines,time_macros

TB_RTL_F ?= rtl/cuwb.f
TB_SRC := dv/tb/cuwb_tb_if.sv dv/common/cuwb_dv_pkg.sv dv/tb/cuwb_tb_pkg.sv dv/tb/cuwb_tb.sv dv/tb/cuwb_tb_fp_freeze.sv
TB_SRC += $(patsubst $(TB_ROOT)/%,%,$(sort $(wildcard $(TB_ROOT)/dv/formal/cuwb_sva_*.sv $(TB_ROOT)/dv/formal/cuwb_bind_*.sv)))
TB_DEPS := $(addprefix $(TB_ROOT)/,$(TB_SRC) $(TB_RTL_F)) $(wildcard $(TB_ROOT)/dv/tb/*.svh) \
  $(wildcard $(addprefix $(TB_ROOT)/,$(shell cd $(TB_ROOT) && cat $(TB_RTL_F) rtl/*/*.f 2>/dev/null | grep '\.sv$$')))
TB_MODEL_SRC := $(filter-out %main.cpp,$(wildcard $(TB_ROOT)/dv/model/*.cpp))
# failing cases listed in the known issues of README.md, one per line as: - Test case `name`: reason
TB_KNOWN := $(shell sed -n 's/^- Test case `\([A-Za-z0-9_]*\)`.*/\1/p' $(TB_ROOT)/README.md 2>/dev/null)
TB_CASES := $(sort $(wildcard $(TB_ROOT)/dv/tests/cases/*.txt))
TB_NAMES := $(basename $(notdir $(TB_CASES)))

# Random packets are drawn by the packet class from consecutive seeds. CI
# runs the default count, and a larger count or another first seed runs more
# outside CI (make test-top TB_RAND_COUNT=500 TB_RAND_FIRST=1000).
TB_RAND_COUNT ?= 24
TB_RAND_FIRST ?= 1
TB_RAND_BUDGET ?= 64
TB_RAND_SEEDS := $(shell seq $(TB_RAND_FIRST) $$(( $(TB_RAND_FIRST) + $(TB_RAND_COUNT) - 1 )))
TB_RAND_NAMES := $(addprefix rand_,$(TB_RAND_SEEDS))
TB_CHAN_SRC := $(sort $(wildcard $(TB_ROOT)/dv/chan/*.py))

# The longest cases start first, so that none of them is left running alone
# at the end of a parallel run.
TB_LONG := los_l31_d4_gap_max los_l31_d4_seg256_full mp_l127_d4_ppm_m40_psr64_rx_timeout \
  los_l31_d4_ppm_p40_seg4_long los_l31_d4_ppm_m40_seg4_long mp_l127_d4_ppm_m40_psr312
TB_ORDER := $(filter $(TB_LONG),$(TB_NAMES)) $(TB_RAND_NAMES) $(filter-out $(TB_LONG),$(TB_NAMES))
TB_RESULTS := $(addprefix $(TB_RUN)/,$(addsuffix /result,$(TB_ORDER)))

# the register header is checked against the map and against the reset
# values and write masks that this case reads back
TB_REGS_CASE := los_l31_d4_registers
TB_CHECKS := $(TB_NAMES) $(TB_RAND_NAMES) regs_check

# Lint and style warnings are waived here because make lint owns them, and
# SYMRSVDWORD only reports that Verilator renames the ctrl_t field abort. The
# unique x-assign and x-initial options let +verilator+rand+reset+2 randomise
# every register at time zero. The slow parts are compiled at -O0, because
# with coverage one of them holds a function that registers every coverage
# point, and gcc takes many minutes over it at -O1.
TB_VFLAGS := --binary --timing --assert \
  --x-assign unique --x-initial unique -Wno-lint -Wno-style -Wno-SYMRSVDWORD \
  --top-module cuwb_tb -Idv/tb -Mdir $(TB_OBJ) -o Vcuwb_tb --output-groups 0 \
  -CFLAGS "-I$(TB_ROOT)/dv/model" -MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  $(TB_COV_VFLAGS) $(TB_EXTRA_VFLAGS)
TB_FLAGS := $(TB_BUILD)/vflags

# Every case leaves a stamp of the binary, its case file, the channel model and
# the draw budget, so that make coverage can tell whose data it finds.
TB_STAMP = { cat $(TB_BUILD)/build-id; cat $(1) $(TB_CHAN_SRC) | md5sum; echo "budget $(TB_RAND_BUDGET)"; }

.PHONY: tb-build test-top test-rand test-xinit test-seeds tb-force

tb-build: $(TB_BIN)

# a change of options rebuilds the testbench as a change of source does
ifneq ($(file <$(TB_FLAGS)),$(TB_VFLAGS))
$(TB_BIN): tb-force
endif

# With --output-groups 0 every generated file is compiled on its own, so
# ccache recompiles only the files that a change of RTL touches.
$(TB_BIN): $(TB_DEPS) $(TB_MODEL_SRC)
	@mkdir -p $(TB_OBJ)
	@rm -f $(TB_BUILD)/build-id
	cd $(TB_ROOT) && verilator $(TB_VFLAGS) -j $(TB_JOBS) --build-jobs $(TB_JOBS) $(if $(TB_OBJCACHE),-MAKEFLAGS "OBJCACHE=$(TB_OBJCACHE)") \
	  -f $(TB_RTL_F) $(TB_SRC) $(TB_MODEL_SRC) > $(TB_BUILD)/build.log 2>&1 \
	  || { rm -f $(TB_BIN); grep -E '^%(Error|Warning)' $(TB_BUILD)/build.log | head -40; tail -5 $(TB_BUILD)/build.log; exit 1; }
	@echo '$(TB_VFLAGS)' > $(TB_FLAGS)
	@md5sum < $(TB_BIN) | cut -d' ' -f1 > $(TB_BUILD)/build-id

# A case that cannot generate, build or finish is recorded as failed, so the
# summary below still counts it. The recipe takes the case file, the run
# folder and the case name from the shell variables file, dir and name.
define TB_CASE_RUN
seed=$$(awk '$$1 == "seed" { print $$2 }' $$file); \
if [ ! -x $(TB_BIN) ]; then \
  echo "FAIL $$name seed $$seed: testbench not built" > $$dir/result; \
elif ! $(TB_PYTHON) $(TB_ROOT)/dv/chan/cuwb_chan.py $$file $$dir/stim > $$dir/chan.log 2>&1; then \
  echo "FAIL $$name seed $$seed: channel model failed" > $$dir/result; \
else \
  $(call TB_STAMP,$$file) > $$dir/stamp; \
  $(TB_BIN) +case=$$file +stim=$$dir/stim +name=$$name +seed=$$seed +reg_dump=$$dir/regs_dump.txt \
    +verilator+seed+$(or $(TB_INIT_SEED),$$seed) +verilator+rand+reset+2 +verilator+coverage+file+$$dir/coverage.dat \
    > $$dir/sim.log 2>&1 || true; \
  if grep -q '^RESULT PASS' $$dir/sim.log; then \
    grep '^RESULT' $$dir/sim.log | sed 's/^RESULT //' > $$dir/result; \
  else \
    { grep '^RESULT' $$dir/sim.log | sed 's/^RESULT //' | grep . \
      || echo "FAIL $$name seed $$seed: simulation ended without a result"; } > $$dir/result; \
  fi; \
fi; \
cat $$dir/result; \
grep -m 12 -E '^(MISMATCH|ERROR|%Error|%Fatal)' $$dir/sim.log 2>/dev/null || true
endef

$(TB_RUN)/%/result: $(TB_ROOT)/dv/tests/cases/%.txt tb-force
	@rm -rf $(TB_RUN)/$* && mkdir -p $(TB_RUN)/$*
	@file=$<; dir=$(TB_RUN)/$*; name=$*; \
	$(TB_CASE_RUN)

# The solver behind randomize() is z3, so a run without it fails.
$(TB_RUN)/rand_%/result: tb-force
	@rm -rf $(TB_RUN)/rand_$* && mkdir -p $(TB_RUN)/rand_$*
	@dir=$(TB_RUN)/rand_$*; \
	if [ ! -x $(TB_BIN) ]; then \
	  echo "FAIL rand_$* draw $*: testbench not built" > $@; \
	elif ! command -v z3 > /dev/null; then \
	  echo "FAIL rand_$* draw $*: constraint solver z3 not found" > $@; \
	elif ! $(TB_BIN) +draw=$$dir/case.txt +seed=$* +sts_budget=$(TB_RAND_BUDGET) \
	    +verilator+coverage+file+$$dir/draw.dat > $$dir/draw.log 2>&1 \
	    || ! grep -q '^RESULT PASS' $$dir/draw.log; then \
	  { grep '^RESULT FAIL' $$dir/draw.log | sed 's/^RESULT //' | grep . || echo "FAIL rand_$* draw $*: no packet drawn"; } > $@; \
	else \
	  seed=$$(awk '$$1 == "seed" { print $$2 }' $$dir/case.txt); \
	  $(call TB_STAMP,) > $$dir/stamp; \
	  if ! $(TB_PYTHON) $(TB_ROOT)/dv/chan/cuwb_chan.py $$dir/case.txt $$dir/stim > $$dir/chan.log 2>&1; then \
	    echo "FAIL rand_$* draw $*: channel model failed" > $@; \
	  else \
	    $(TB_BIN) +case=$$dir/case.txt +stim=$$dir/stim +name=rand_$* +seed=$$seed \
	      +verilator+seed+$(or $(TB_INIT_SEED),$$seed) +verilator+rand+reset+2 +verilator+coverage+file+$$dir/coverage.dat \
	      > $$dir/sim.log 2>&1 || true; \
	    { grep '^RESULT' $$dir/sim.log | sed 's/^RESULT //' | grep . \
	      || echo "FAIL rand_$* draw $*: simulation ended without a result"; } > $@; \
	  fi; \
	fi; \
	cat $@; \
	grep -m 12 -E '^(MISMATCH|ERROR|%Error|%Fatal)' $$dir/sim.log 2>/dev/null || true

$(TB_RUN)/regs_check/result: $(TB_RUN)/$(TB_REGS_CASE)/result
	@mkdir -p $(TB_RUN)/regs_check
	@$(TB_PYTHON) $(TB_ROOT)/dv/tb/regs_check.py --spec $(TB_ROOT)/doc/interface.rst --header $(TB_ROOT)/sw/cuwb_regs.h \
	  --dump $(TB_RUN)/$(TB_REGS_CASE)/regs_dump.txt > $(TB_RUN)/regs_check/check.log 2>&1; \
	{ grep '^RESULT' $(TB_RUN)/regs_check/check.log | sed 's/^RESULT //' | grep . \
	  || echo "FAIL regs_check: check ended without a result"; } > $@; \
	cat $@; \
	grep -m 12 '^MISMATCH' $(TB_RUN)/regs_check/check.log || true

# Counts the results of a run. A failure listed in the known issues is
# counted apart, and the recipe fails on any other failure or when nothing
# passed.
# $(call TB_COUNT,run folder,names,known failures)
TB_COUNT = passed=0; failed=0; known=0; \
  for name in $(2); do \
    if grep -q '^PASS' $(1)/$$name/result 2>/dev/null; then passed=$$((passed + 1)); \
    elif echo " $(3) " | grep -q " $$name "; then known=$$((known + 1)); \
      echo "known issue: $$name fails as listed in README.md"; \
    else failed=$$((failed + 1)); echo "failed: $$name"; fi; \
  done; \
  [ $$known -eq 0 ] || echo "$$known listed in the known issues"; \
  echo "$$passed passed, $$failed failed"; \
  [ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# A failed build still runs the cases, which then fail one by one.
test-top:
	@$(MAKE) --no-print-directory -f $(TB_ROOT)/dv/tb/tb.mk tb-build || true
	@rm -rf $(TB_RUN)
	@$(MAKE) --no-print-directory -f $(TB_ROOT)/dv/tb/tb.mk -j $(TB_JOBS) $(TB_RESULTS) $(TB_RUN)/regs_check/result || true
	@$(call TB_COUNT,$(TB_RUN),$(TB_CHECKS),$(TB_KNOWN))

# random packets alone, outside CI
# (make test-rand TB_RAND_FIRST=25 TB_RAND_COUNT=376)
TB_SOAK := $(TB_BUILD)/soak

test-rand:
	@$(MAKE) --no-print-directory -f $(TB_ROOT)/dv/tb/tb.mk tb-build || true
	@rm -rf $(TB_SOAK)
	@$(MAKE) --no-print-directory -f $(TB_ROOT)/dv/tb/tb.mk -j $(TB_JOBS) TB_RUN=$(TB_SOAK) \
	  $(addprefix $(TB_SOAK)/,$(addsuffix /result,$(TB_RAND_NAMES))) || true
	@offset=0; \
	for name in $(TB_RAND_NAMES); do \
	  awk '$$1 == "ppm" && $$2 != 0 { found = 1 } END { exit !found }' $(TB_SOAK)/$$name/case.txt 2>/dev/null \
	    && offset=$$((offset + 1)); \
	done; \
	echo "seeds $(TB_RAND_FIRST) to $(lastword $(TB_RAND_SEEDS)), $$offset with an offset"; \
	$(call TB_COUNT,$(TB_SOAK),$(TB_RAND_NAMES),)

# initial-value runs
# The stimulus does not depend on the Verilator seed, so a result that changes
# with TB_INIT_SEED points at state read before it is reset or written.
TB_INIT_SEED ?=
TB_XINIT_SEEDS ?= 7001 7002 7003
TB_XINIT_CASES ?= los_l31_d4_seg1 mp_l127_d1_seg4 los_l31_d4_abort los_l31_d4_sfd_timeout \
  mp_l31_d4_seg4_noncoherent
TB_XINIT := $(TB_BUILD)/xinit

test-xinit:
	@$(MAKE) --no-print-directory -f $(TB_ROOT)/dv/tb/tb.mk tb-build || true
	@rm -rf $(TB_XINIT)
	@for init in $(TB_XINIT_SEEDS); do \
	  $(MAKE) --no-print-directory -f $(TB_ROOT)/dv/tb/tb.mk -j $(TB_JOBS) TB_RUN=$(TB_XINIT)/$$init TB_INIT_SEED=$$init \
	    $(addprefix $(TB_XINIT)/$$init/,$(addsuffix /result,$(TB_XINIT_CASES))) || true; \
	done
	@passed=0; failed=0; known=0; \
	for init in $(TB_XINIT_SEEDS); do \
	  for name in $(TB_XINIT_CASES); do \
	    if grep -q '^PASS' $(TB_XINIT)/$$init/$$name/result 2>/dev/null; then passed=$$((passed + 1)); \
	    elif echo " $(TB_KNOWN) " | grep -q " $$name "; then known=$$((known + 1)); \
	      echo "known issue: $$name init seed $$init fails as listed in README.md"; \
	    else failed=$$((failed + 1)); echo "failed: $$name init seed $$init"; fi; \
	  done; \
	done; \
	[ $$known -eq 0 ] || echo "$$known listed in the known issues"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# one or more directed cases over a range of case seeds, outside CI
# (make test-seeds TB_SEED_CASES="los_l31_d4_sfd_timeout" TB_SEED_FIRST=31001 TB_SEED_COUNT=50)
# Every seed runs a copy of the case file with only its seed line changed. A
# seed that fails is copied to dv/tests/cases as <case>_seed<N>.txt, so that
# make test-top runs it from then on.
TB_SEED_CASES ?=
TB_SEED_FIRST ?= 31001
TB_SEED_COUNT ?= 25
TB_SEED_LIST := $(shell seq $(TB_SEED_FIRST) $$(( $(TB_SEED_FIRST) + $(TB_SEED_COUNT) - 1 )))
TB_SEED_NAMES := $(foreach name,$(TB_SEED_CASES),$(addprefix $(name)_seed,$(TB_SEED_LIST)))
TB_SEED_RUN := $(TB_BUILD)/seeds

$(TB_SEED_RUN)/%/result: tb-force
	@rm -rf $(TB_SEED_RUN)/$* && mkdir -p $(TB_SEED_RUN)/$*
	@name=$*; dir=$(TB_SEED_RUN)/$*; file=$$dir/case.txt; \
	base=$(TB_ROOT)/dv/tests/cases/$${name%_seed*}.txt; \
	if [ ! -f $$base ]; then \
	  echo "FAIL $$name: no case file $${name%_seed*}.txt" | tee $$dir/result; \
	else \
	  awk -v seed=$${name##*_seed} '$$1 == "seed" { $$0 = "seed " seed; found = 1 } { print } \
	    END { if (!found) print "seed " seed }' $$base > $$file; \
	  $(TB_CASE_RUN); \
	fi

test-seeds:
	@[ -n "$(TB_SEED_CASES)" ] || { echo "TB_SEED_CASES names no case"; exit 1; }
	@$(MAKE) --no-print-directory -f $(TB_ROOT)/dv/tb/tb.mk tb-build || true
	@rm -rf $(TB_SEED_RUN)
	@$(MAKE) --no-print-directory -f $(TB_ROOT)/dv/tb/tb.mk -j $(TB_JOBS) \
	  $(addprefix $(TB_SEED_RUN)/,$(addsuffix /result,$(TB_SEED_NAMES))) > $(TB_BUILD)/seeds.log 2>&1 || true
	@passed=0; failed=0; \
	for name in $(TB_SEED_NAMES); do \
	  if grep -q '^PASS' $(TB_SEED_RUN)/$$name/result 2>/dev/null; then \
	    passed=$$((passed + 1)); echo "pass $$name"; \
	  else \
	    failed=$$((failed + 1)); echo "fail $$name: $$(head -1 $(TB_SEED_RUN)/$$name/result 2>/dev/null)"; \
	    kept=$(TB_ROOT)/dv/tests/cases/$$name.txt; \
	    if [ -f $(TB_SEED_RUN)/$$name/case.txt ] && [ ! -f $$kept ]; then \
	      cp $(TB_SEED_RUN)/$$name/case.txt $$kept; echo "  kept as dv/tests/cases/$$name.txt"; \
	    fi; \
	  fi; \
	done; \
	echo "seeds $(TB_SEED_FIRST) to $(lastword $(TB_SEED_LIST)) of $(TB_SEED_CASES)"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
