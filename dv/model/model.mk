MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD ?= build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -O2 -std=c++17 -fPIC -Wall -Wextra
MODEL_PYTHON ?= python3

# sources linked into the testbench, and the standalone driver
MODEL_SRCS := $(filter-out $(MODEL_DIR)/model_main.cpp,$(wildcard $(MODEL_DIR)/*.cpp))
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))
# absolute, because verilator links from inside its own obj_dir
MODEL_LIB := $(abspath $(MODEL_BUILD))/libcuwb_model.a
MODEL_SO := $(abspath $(MODEL_BUILD))/libcuwb_model.so
MODEL_BIN := $(MODEL_BUILD)/cuwb_model
MODEL_INC := -I$(abspath $(MODEL_DIR))

# noiseless self-check packets, one channel-model case each
MODEL_CHECK_DIR := $(MODEL_BUILD)/selfcheck
MODEL_CHECK_los := channel los
MODEL_CHECK_nlos := channel nlos
MODEL_CHECK_long := channel nlos\ncode_len 127\nspread 4
MODEL_CHECK_segments := channel nlos\nseg_count 4\ngap 512\nsts_offset 40
MODEL_CHECK_sfd64 := channel los\ncode_len 31\nspread 16\nsfd_len 64\nadc_rms 8
MODEL_CHECK_NAMES := los nlos long segments sfd64

.PHONY: model model-check model-clean

model: $(MODEL_LIB) $(MODEL_SO) $(MODEL_BIN)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(MODEL_INC) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_SO): $(MODEL_OBJS)
	$(MODEL_CXX) -shared -o $@ $^

$(MODEL_BIN): $(MODEL_BUILD)/model_main.o $(MODEL_LIB)
	$(MODEL_CXX) -o $@ $^

model-check: $(MODEL_BIN)
	@mkdir -p $(MODEL_CHECK_DIR)
	@set -e; seed=1; for name in $(MODEL_CHECK_NAMES); do \
	  printf 'seed %d\nsnr_db 200\ncode_zeros 0\n' $$seed > $(MODEL_CHECK_DIR)/$$name.case; \
	  case $$name in \
	    los) printf '$(MODEL_CHECK_los)\n' ;; \
	    nlos) printf '$(MODEL_CHECK_nlos)\n' ;; \
	    long) printf '$(MODEL_CHECK_long)\n' ;; \
	    segments) printf '$(MODEL_CHECK_segments)\n' ;; \
	    sfd64) printf '$(MODEL_CHECK_sfd64)\n' ;; \
	  esac >> $(MODEL_CHECK_DIR)/$$name.case; \
	  $(MODEL_PYTHON) dv/chan/cuwb_chan.py $(MODEL_CHECK_DIR)/$$name.case $(MODEL_CHECK_DIR)/$$name; \
	  echo "== $$name"; \
	  status=0; \
	  $(MODEL_BIN) $(MODEL_CHECK_DIR)/$$name --check --units > $(MODEL_CHECK_DIR)/$$name.log || status=1; \
	  grep -E '^(model error|check|units|first path|rmarker)' $(MODEL_CHECK_DIR)/$$name.log; \
	  test $$status -eq 0; \
	  seed=$$((seed + 1)); \
	done

model-clean:
	rm -rf $(MODEL_BUILD)
