UNIT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
UNIT_BUILD := $(UNIT_ROOT)/build/unit
UNIT_JOBS ?= 2
UNIT_NAMES := acq sts_corr fp
UNIT_SEED_acq ?= 11
UNIT_SEED_sts_corr ?= 21
UNIT_SEED_fp ?= 31

UNIT_RTL_acq := -f rtl/acq/acq.f
UNIT_RTL_sts_corr := -f rtl/sts_corr/cuwb_sts_corr.f
# the energy port of cuwb_fp takes its type from the correlator package
UNIT_RTL_fp := rtl/sts_corr/cuwb_sts_corr_pkg.sv -f rtl/fp/fp.f
UNIT_COMMON := rtl/pkg/cuwb_pkg.sv rtl/common/cuwb_ram_1r1w.sv rtl/common/cuwb_ram_sp.sv rtl/common/cuwb_regfile_1r1w.sv \
  rtl/common/cuwb_angle_cordic.sv
UNIT_PKG := dv/common/cuwb_dv_pkg.sv dv/unit/common/cuwb_unit_pkg.sv
# the combiner checker needs the combiner's own package, which no unit testbench compiles
UNIT_BIND = $(patsubst $(UNIT_ROOT)/%,%,$(filter-out %/cuwb_sva_seg_comb_sum.sv,$(wildcard $(UNIT_ROOT)/dv/formal/cuwb_sva_*.sv)) \
  $(wildcard $(UNIT_ROOT)/dv/formal/cuwb_bind_$(1).sv))
UNIT_MODEL_SRC := $(filter-out %main.cpp,$(wildcard $(UNIT_ROOT)/dv/model/*.cpp))
UNIT_MODEL_HDR := $(wildcard $(UNIT_ROOT)/dv/model/*.h)
UNIT_MODEL_OBJ := $(patsubst $(UNIT_ROOT)/dv/model/%.cpp,$(UNIT_BUILD)/model/%.o,$(UNIT_MODEL_SRC))
UNIT_MODEL_LIB := $(UNIT_BUILD)/model/libunit_model.a

UNIT_COV_VFLAGS ?=
UNIT_OBJCACHE ?= $(shell command -v ccache)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros

# Lint and style warnings belong to make lint. The unique x-assign and
# x-initial options let +verilator+rand+reset+2 randomise every register.
# The runs take seconds, so the C++ is built at -O1 to keep the builds short.
UNIT_VFLAGS := --binary --timing --assert --output-groups 0 -Idv/unit/common \
  --x-assign unique --x-initial unique -Wno-lint -Wno-style -Wno-SYMRSVDWORD \
  -CFLAGS "-std=c++17" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" $(UNIT_COV_VFLAGS)
UNIT_BUILD_FLAGS := -j $(UNIT_JOBS) --build-jobs $(UNIT_JOBS) $(if $(UNIT_OBJCACHE),-MAKEFLAGS "OBJCACHE=$(UNIT_OBJCACHE)")

UNIT_BIN = $(UNIT_BUILD)/$(1)/obj/Vtb_$(1)
UNIT_FLAGS = $(UNIT_BUILD)/$(1)/vflags
# the binary and the seed of a unit run, which make coverage compares
UNIT_STAMP = { cat $(UNIT_BUILD)/$(1)/build-id; echo "seed $(UNIT_SEED_$(1))"; }

.PHONY: test-unit test-unit-acq test-unit-sts_corr test-unit-fp unit-force

$(UNIT_BUILD)/model/%.o: $(UNIT_ROOT)/dv/model/%.cpp $(UNIT_MODEL_HDR)
	@mkdir -p $(UNIT_BUILD)/model
	$(UNIT_OBJCACHE) g++ -O1 -std=c++17 -I$(UNIT_ROOT)/dv/model -c $< -o $@

$(UNIT_MODEL_LIB): $(UNIT_MODEL_OBJ)
	rm -f $@
	ar rcs $@ $^

define UNIT_RULES
ifneq ($$(file <$(call UNIT_FLAGS,$(1))),$(UNIT_VFLAGS))
$(call UNIT_BIN,$(1)): unit-force
endif

$(call UNIT_BIN,$(1)): $(wildcard $(UNIT_ROOT)/dv/unit/$(1)/* $(UNIT_ROOT)/dv/unit/common/*) $(wildcard $(UNIT_ROOT)/rtl/$(1)/*) \
    $(addprefix $(UNIT_ROOT)/,$(UNIT_COMMON) $(UNIT_PKG) $(call UNIT_BIND,$(1))) $(UNIT_MODEL_LIB)
	@mkdir -p $(UNIT_BUILD)/$(1)/obj
	@# Verilator's own make does not relink for a changed model library.
	@rm -f $(UNIT_BUILD)/$(1)/build-id $$@
	cd $(UNIT_ROOT) && verilator $(UNIT_VFLAGS) $(UNIT_BUILD_FLAGS) --top-module tb_$(1) -Mdir $(UNIT_BUILD)/$(1)/obj -o Vtb_$(1) \
	  $(UNIT_COMMON) $(UNIT_RTL_$(1)) $(UNIT_PKG) $(call UNIT_BIND,$(1)) $(sort $(wildcard $(UNIT_ROOT)/dv/unit/$(1)/*.sv)) $(UNIT_MODEL_LIB) \
	  > $(UNIT_BUILD)/$(1)/build.log 2>&1 \
	  || { rm -f $$@; grep -E '^%(Error|Warning)' $(UNIT_BUILD)/$(1)/build.log | head -20; exit 1; }
	@echo '$(UNIT_VFLAGS)' > $(call UNIT_FLAGS,$(1))
	@md5sum < $$@ | cut -d' ' -f1 > $(UNIT_BUILD)/$(1)/build-id

# A testbench that does not build, or a run that ends without its summary
# line, counts as one failure.
# The model library is built first so that parallel unit builds never race on it.
$(UNIT_BUILD)/$(1)/result: unit-force | $(UNIT_MODEL_LIB)
	@mkdir -p $(UNIT_BUILD)/$(1)
	@rm -f $$@ $(UNIT_BUILD)/$(1)/sim.log
	@$(MAKE) --no-print-directory -f $(UNIT_ROOT)/dv/unit/unit.mk $(call UNIT_BIN,$(1)) || true
	@if [ ! -x $(call UNIT_BIN,$(1)) ]; then \
	  echo "$(1): testbench not built"; echo "0 passed, 1 failed" > $$@; \
	else \
	  status=0; \
	  $(call UNIT_STAMP,$(1)) > $(UNIT_BUILD)/$(1)/stamp; \
	  cd $(UNIT_ROOT) && timeout 600 $(call UNIT_BIN,$(1)) +seed=$(UNIT_SEED_$(1)) \
	    +verilator+seed+$(UNIT_SEED_$(1)) +verilator+rand+reset+2 +verilator+error+limit+1000 \
	    +verilator+coverage+file+$(UNIT_BUILD)/$(1)/coverage.dat > $(UNIT_BUILD)/$(1)/sim.log 2>&1 || status=$$$$?; \
	  [ $$$$status -ne 124 ] || echo "watchdog: run stopped after 600 s" >> $(UNIT_BUILD)/$(1)/sim.log; \
	  grep -E '^(MISMATCH|%Error|%Fatal|%Warning)' $(UNIT_BUILD)/$(1)/sim.log | head -20 || true; \
	  line=$$$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$$$' $(UNIT_BUILD)/$(1)/sim.log | tail -1 || true); \
	  [ -n "$$$$line" ] || line="0 passed, 1 failed"; \
	  asserts=$$$$(grep -c 'Assertion failed' $(UNIT_BUILD)/$(1)/sim.log || true); \
	  line=$$$$(echo "$$$$line" | awk -v a=$$$$asserts '{ print $$$$1 " passed, " $$$$3 + a " failed" }'); \
	  if [ $$$$status -ne 0 ] && echo "$$$$line" | grep -q ' 0 failed'; then \
	    line=$$$$(echo "$$$$line" | awk '{ print $$$$1 " passed, 1 failed" }'); \
	  fi; \
	  echo "$$$$line" > $$@; \
	fi
	@echo "$(1): $$$$(cat $$@)"

test-unit-$(1): $(UNIT_BUILD)/$(1)/result
	@cat $$<; awk '{ exit !($$$$3 == 0 && $$$$1 > 0) }' $$<
endef

$(foreach unit,$(UNIT_NAMES),$(eval $(call UNIT_RULES,$(unit))))

test-unit: $(addprefix $(UNIT_BUILD)/,$(addsuffix /result,$(UNIT_NAMES)))
	@cat $^ | awk '{ p += $$1; f += $$3 } END { print p " passed, " f " failed"; exit !(f == 0 && p > 0) }'

unit-force:
