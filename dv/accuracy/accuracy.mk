ACC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ACC_BUILD ?= $(ACC_ROOT)/build/accuracy
ACC_PYTHON ?= python3
ACC_JOBS ?= $(shell nproc)
ACC_CI_JOBS ?= 2
ACC_PPM_MAX ?= 0
ACC_KINDS ?=
ACC_COUNTS ?=
ACC_ENGINE ?= rtl
ACC_SIM ?= $(TB_BIN)
ACC_MODEL ?= $(abspath $(MODEL_BIN))
ACC_ALIGN ?= $(ACC_ROOT)/build/accuracy/acc_align
ACC_DEPS ?= $(if $(filter model,$(ACC_ENGINE)),,$(TB_BIN)) $(MODEL_BIN) $(ACC_ALIGN)
ACC_RUN := $(ACC_PYTHON) $(ACC_ROOT)/dv/accuracy/acc_run.py --sim $(ACC_SIM) --model $(ACC_MODEL) \
  --align $(ACC_ALIGN) --ppm-max $(ACC_PPM_MAX)

comma := ,

.PHONY: accuracy accuracy-ci

$(ACC_ALIGN): $(ACC_ROOT)/dv/accuracy/acc_align.cpp $(MODEL_LIB) $(MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(MODEL_INC) $< $(MODEL_LIB) -o $@

# A count below the full one (ACC_COUNTS=ranging=20) is reported as partial and fails.
ACC_OUT ?= $(ACC_BUILD)/full-$(ACC_ENGINE)$(if $(ACC_KINDS),-$(subst $(comma),-,$(ACC_KINDS)))$(if \
  $(filter-out 0,$(ACC_PPM_MAX)),-ppm$(ACC_PPM_MAX))$(if $(ACC_COUNTS),-$(subst =,,$(subst $(comma),-,$(ACC_COUNTS))))

# full counts of the use cases, over every core
accuracy: $(ACC_DEPS)
	$(ACC_RUN) --suite full --engine $(ACC_ENGINE) --jobs $(ACC_JOBS) --kinds "$(ACC_KINDS)" \
	  $(foreach count,$(subst $(comma), ,$(ACC_COUNTS)),--count $(count)) --out $(ACC_OUT)

# Fixed seeds, part of make test. There the testbench is built with coverage
# and writes coverage.dat into its working folder at the end of every run, so
# the subset runs inside a build folder of its own.
accuracy-ci: $(ACC_DEPS)
	@mkdir -p $(ACC_BUILD)/ci-work
	cd $(ACC_BUILD)/ci-work && $(ACC_RUN) --suite ci --jobs $(ACC_CI_JOBS) --out $(abspath $(ACC_BUILD))/ci

# block-level floating-point model of acquisition under offset, for the
# current design and the candidate one of the study in doc/accuracy.rst
ACC_CHAIN_COUNT ?= 1000
ACC_CHAIN_SEED ?= 960000
ACC_CHAIN_DESIGNS ?= current proposed

.PHONY: accuracy-chain

accuracy-chain:
	@mkdir -p $(ACC_BUILD)
	$(foreach design,$(ACC_CHAIN_DESIGNS),$(ACC_PYTHON) $(ACC_ROOT)/dv/accuracy/acc_chain.py --design $(design) \
	  --seed $(ACC_CHAIN_SEED) --count $(ACC_CHAIN_COUNT) --jobs 2 --verbose | tee $(ACC_BUILD)/chain-$(design).txt &&) true
