COV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
COV_BUILD := $(COV_ROOT)/build/cov
COV_JOBS ?= 2
COV_LIMIT ?= 90
COV_RAND_COUNT ?= 48
COV_VFLAGS := --coverage-line --coverage-user
COV_UNIT_BUILD := $(COV_BUILD)/unit
COV_UNIT_DATA := $(addprefix $(COV_UNIT_BUILD)/,$(addsuffix /coverage.dat,$(UNIT_NAMES)))

.PHONY: coverage cov-top cov-force

# Test failures belong to make test. Here a case only has to leave its
# coverage data, and the report fails when one is missing.
cov-top:
	@rm -rf $(COV_BUILD)/tb/run
	@$(MAKE) --no-print-directory -f $(COV_ROOT)/Makefile test-top TB_BUILD=$(COV_BUILD)/tb \
	  TB_EXTRA_VFLAGS="$(COV_VFLAGS)" TB_JOBS=$(COV_JOBS) TB_RAND_COUNT=$(COV_RAND_COUNT) || true

# unit testbenches with their own seeds, one at a time
$(COV_UNIT_BUILD)/%/coverage.dat: cov-force
	@rm -f $@
	@$(MAKE) --no-print-directory -f $(COV_ROOT)/dv/unit/unit.mk UNIT_BUILD=$(COV_UNIT_BUILD) \
	  UNIT_VFLAGS='$(UNIT_VFLAGS) $(COV_VFLAGS)' $(COV_UNIT_BUILD)/$*/obj/Vtb_$*
	@cd $(COV_ROOT) && timeout 1800 $(COV_UNIT_BUILD)/$*/obj/Vtb_$* +seed=$(UNIT_SEED_$*) \
	  +verilator+seed+$(UNIT_SEED_$*) +verilator+rand+reset+2 +verilator+error+limit+1000 \
	  +verilator+coverage+file+$@ > $(COV_UNIT_BUILD)/$*/sim.log 2>&1 || true
	@echo "$*: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(COV_UNIT_BUILD)/$*/sim.log | tail -1)"

coverage:
	@$(MAKE) --no-print-directory -f $(COV_ROOT)/Makefile cov-top
	@$(MAKE) --no-print-directory -f $(COV_ROOT)/Makefile -j1 $(COV_UNIT_DATA)
	@cd $(COV_ROOT) && cases=$$(ls $(COV_BUILD)/tb/run | grep -v regs_check | wc -l); \
	data=$$(ls $(COV_BUILD)/tb/run/*/coverage.dat 2>/dev/null | wc -l); \
	echo "top-level coverage data from $$data of $$cases cases"; \
	missing=0; [ $$data -eq $$cases ] || missing=1; \
	for file in $(COV_UNIT_DATA); do [ -s $$file ] || { echo "no coverage data: $$file"; missing=1; }; done; \
	$(TB_PYTHON) dv/tb/cov_report.py --doc doc/verification.rst --limit $(COV_LIMIT) \
	  --uncovered $(COV_BUILD)/uncovered.txt $(COV_BUILD)/tb/run/*/coverage.dat $(wildcard $(COV_UNIT_DATA)) \
	  | tee $(COV_BUILD)/report.txt; \
	grep -q '^RESULT PASS' $(COV_BUILD)/report.txt && [ $$missing -eq 0 ]

cov-force:
