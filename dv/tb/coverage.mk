COV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
COV_BUILD := $(COV_ROOT)/build/cov
COV_JOBS ?= 2
COV_LIMIT ?= 90
COV_RAND_COUNT ?= 48
COV_VFLAGS := --coverage-line --coverage-user
COV_RUN := $(COV_BUILD)/tb/run
COV_NAMES := $(TB_NAMES) $(addprefix rand_,$(shell seq $(TB_RAND_FIRST) $$(( $(TB_RAND_FIRST) + $(COV_RAND_COUNT) - 1 ))))
COV_UNIT_BUILD := $(COV_BUILD)/unit
COV_UNIT_DATA := $(addprefix $(COV_UNIT_BUILD)/,$(addsuffix /coverage.dat,$(UNIT_NAMES)))

.PHONY: coverage cov-top cov-force

# The testbenches of make test are built with coverage, and every run leaves
# its data and a stamp. Data whose stamp matches the current binary and inputs
# is taken over, and every other case or unit runs here. Test failures belong
# to make test, so a run here only has to leave its data.
cov-top:
	@$(MAKE) --no-print-directory -f $(COV_ROOT)/dv/tb/tb.mk tb-build TB_COV_VFLAGS='$(COV_VFLAGS)' || true
	@rm -rf $(COV_RUN) && mkdir -p $(COV_RUN)
	@todo=; kept=0; \
	for name in $(COV_NAMES); do \
	  case $$name in rand_*) file= ;; *) file=$(TB_ROOT)/dv/tests/cases/$$name.txt ;; esac; \
	  old=$(TB_RUN)/$$name; \
	  if [ -s $(TB_BUILD)/build-id ] && [ -f $$old/result ] && [ -s $$old/coverage.dat ] \
	    && $(call TB_STAMP,$$file) 2>/dev/null | cmp -s - $$old/stamp; then \
	    mkdir -p $(COV_RUN)/$$name && cp $$old/coverage.dat $(COV_RUN)/$$name/ && kept=$$((kept + 1)); \
	  else \
	    todo="$$todo $(COV_RUN)/$$name/result"; \
	  fi; \
	done; \
	echo "top-level coverage: $$kept cases taken from make test-top, $$(echo $$todo | wc -w) run here"; \
	[ -z "$$todo" ] || $(MAKE) --no-print-directory -f $(COV_ROOT)/dv/tb/tb.mk -j $(COV_JOBS) TB_RUN=$(COV_RUN) \
	  TB_COV_VFLAGS='$(COV_VFLAGS)' $$todo || true

# unit testbenches with their own seeds, one at a time
$(COV_UNIT_BUILD)/%/coverage.dat: cov-force
	@rm -f $@ && mkdir -p $(@D)
	@if [ -s $(UNIT_BUILD)/$*/coverage.dat ] && grep -q ' 0 failed$$' $(UNIT_BUILD)/$*/result 2>/dev/null \
	  && $(call UNIT_STAMP,$*) 2>/dev/null | cmp -s - $(UNIT_BUILD)/$*/stamp; then \
	  cp $(UNIT_BUILD)/$*/coverage.dat $@; \
	  echo "$*: taken from make test-unit"; \
	else \
	  $(MAKE) --no-print-directory -f $(COV_ROOT)/dv/unit/unit.mk UNIT_COV_VFLAGS='$(COV_VFLAGS)' $(call UNIT_BIN,$*); \
	  cd $(COV_ROOT) && timeout 1800 $(call UNIT_BIN,$*) +seed=$(UNIT_SEED_$*) \
	    +verilator+seed+$(UNIT_SEED_$*) +verilator+rand+reset+2 +verilator+error+limit+1000 \
	    +verilator+coverage+file+$@ > $(COV_UNIT_BUILD)/$*/sim.log 2>&1 || true; \
	  echo "$*: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(COV_UNIT_BUILD)/$*/sim.log | tail -1)"; \
	fi

coverage:
	@$(MAKE) --no-print-directory -f $(COV_ROOT)/Makefile cov-top
	@$(MAKE) --no-print-directory -f $(COV_ROOT)/Makefile -j1 $(COV_UNIT_DATA)
	@cd $(COV_ROOT) && data=$$(ls $(COV_RUN)/*/coverage.dat 2>/dev/null | wc -l); \
	echo "top-level coverage data from $$data of $(words $(COV_NAMES)) cases"; \
	missing=0; [ $$data -eq $(words $(COV_NAMES)) ] || missing=1; \
	for file in $(COV_UNIT_DATA); do [ -s $$file ] || { echo "no coverage data: $$file"; missing=1; }; done; \
	$(TB_PYTHON) dv/tb/cov_report.py --doc doc/verification.rst --limit $(COV_LIMIT) \
	  --uncovered $(COV_BUILD)/uncovered.txt $(COV_RUN)/*/coverage.dat $(wildcard $(COV_UNIT_DATA)) \
	  | tee $(COV_BUILD)/report.txt; \
	grep -q '^RESULT PASS' $(COV_BUILD)/report.txt && [ $$missing -eq 0 ]

cov-force:
