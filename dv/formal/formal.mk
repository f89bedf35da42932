FORMAL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
FORMAL_BUILD := $(FORMAL_ROOT)/build/formal
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 1800
SBY ?= sby

FORMAL_UNITS := fe acq sfd sts_feed sts_corr seg_comb fp pkt
FORMAL_PROOFS := sts_feed_pol sts_corr_lane $(addprefix idle_,$(FORMAL_UNITS)) csr_regs fe_align_wrap fe_align_slip
# the combiner sums take close to FORMAL_TIMEOUT, so they run only by name:
# make -f dv/formal/formal.mk "$PWD"/build/formal/seg_comb_sum/result
FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix /result,$(FORMAL_PROOFS)))

FORMAL_SBY_sts_feed_pol := dv/formal/sts_feed_pol.sby
FORMAL_SBY_sts_corr_lane := dv/formal/sts_corr_lane.sby
FORMAL_SBY_seg_comb_sum := dv/formal/seg_comb_sum.sby
FORMAL_SBY_csr_regs := dv/formal/csr_regs.sby
FORMAL_SBY_fe_align_wrap := dv/formal/fe_align.sby wrap
FORMAL_SBY_fe_align_slip := dv/formal/fe_align.sby slip
$(foreach unit,$(FORMAL_UNITS),$(eval FORMAL_SBY_idle_$(unit) := dv/formal/idle.sby $(unit)))

.PHONY: formal formal-force

# A proof that fails, errors, times out or ends undecided counts as failed.
$(FORMAL_BUILD)/%/result: formal-force
	@rm -rf $(FORMAL_BUILD)/$* && mkdir -p $(FORMAL_BUILD)/$*
	@cd $(FORMAL_ROOT) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$*/run \
	  $(FORMAL_SBY_$*) > $(FORMAL_BUILD)/$*/sby.log 2>&1 || true
	@status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$*/run/status 2>/dev/null || echo "no status, error or time-out"); \
	seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(FORMAL_BUILD)/$*/sby.log | tail -1); \
	if [ "$$status" = PASS ]; then echo "PASS $* in $${seconds:-?} s" > $@; \
	else echo "FAIL $*: $$status" > $@; grep -m 3 -E 'failed assertion|ERROR' $(FORMAL_BUILD)/$*/sby.log || true; fi; \
	cat $@

formal:
	@$(MAKE) --no-print-directory -f $(FORMAL_ROOT)/dv/formal/formal.mk -j $(FORMAL_JOBS) $(FORMAL_RESULTS) || true
	@passed=0; failed=0; \
	for name in $(FORMAL_PROOFS); do \
	  if grep -q '^PASS' $(FORMAL_BUILD)/$$name/result 2>/dev/null; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed proved, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
