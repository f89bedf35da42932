MUT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MUT_BUILD := $(MUT_ROOT)/build/mutants
MUT_TABLE := dv/mutants.csv
MUT_PYTHON ?= python3
MUT_SCRIPT := $(MUT_PYTHON) $(MUT_ROOT)/scripts/mutants.py --root $(MUT_ROOT) --table $(MUT_TABLE) \
  --build $(MUT_BUILD)

# draw
MUT_SEED ?= cuwb-mutants-1
MUT_COUNT ?= 30

# run
# CI lists only the units whose own tests pass.
MUT_UNITS ?= fe acq sfd sts_feed sts_corr seg_comb fp csr
MUT_IDS ?=
MUT_TIMEOUT ?= 1800
MUT_JOBS ?= 1
MUT_BUILD_JOBS ?= 2

.PHONY: mutants-draw mutants

mutants-draw:
	$(MUT_SCRIPT) draw --seed $(MUT_SEED) --count $(MUT_COUNT) $(if $(wildcard $(MUT_ROOT)/$(MUT_TABLE)),--add)

mutants:
	$(MUT_SCRIPT) run --units "$(MUT_UNITS)" --ids "$(MUT_IDS)" --timeout $(MUT_TIMEOUT) --jobs $(MUT_JOBS) \
	  --build-jobs $(MUT_BUILD_JOBS)
