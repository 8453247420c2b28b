# Freshness monitors
FRESH_RTL := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_fresh_pkg.sv rtl/wtb_sync.sv \
	rtl/wtb_fresh_chan.sv rtl/wtb_fresh_lane.sv rtl/wtb_fresh.sv rtl/chk/wtb_fresh_chk.sv \
	rtl/chk/wtb_fresh_lane_chk.sv
FRESH_SRCS := dv/common/wtb_seed_pkg.sv dv/unit/fresh/fresh_model_pkg.sv dv/unit/fresh/tb_fresh.sv

FRESH_TESTS := fresh_limits fresh_reconfig fresh_timebase fresh_resets fresh_overrun fresh_random \
	fresh_late_loosen
TESTS += $(FRESH_TESTS)

$(foreach t,$(FRESH_TESTS),$(eval $(t)_TOP := tb_fresh))
$(foreach t,$(FRESH_TESTS),$(eval $(t)_SRCS := $(FRESH_SRCS)))
$(foreach t,$(FRESH_TESTS),$(eval $(t)_RTL := $(FRESH_RTL)))
$(foreach t,$(FRESH_TESTS),$(eval $(t)_VFLAGS := -Idv/unit/fresh))

fresh_limits_ARGS   := +seed=31 +test=limits
fresh_reconfig_ARGS := +seed=32 +test=reconfig
fresh_timebase_ARGS := +seed=33 +test=timebase
fresh_resets_ARGS   := +seed=34 +test=resets
fresh_overrun_ARGS  := +seed=35 +test=overrun
fresh_random_ARGS   := +seed=36 +test=random
fresh_late_loosen_ARGS := +seed=37 +test=late_loosen

# fresh_random on more seeds, run by hand and not part of make test or CI (a few minutes a seed):
# make fresh-seeds, or make fresh-seeds FRESH_SEEDS='9 10'
FRESH_SEEDS ?= 1 2 3 4 5 6 7 8 36

# The simulation is built once, ahead of all seeds
.PHONY: fresh-seeds-build
fresh-seeds-build:
	@$(MAKE) --no-print-directory $(BUILD_DIR)/$(fresh_random_BUILD)/build.status

define fresh_seed_run
$(BUILD_DIR)/results/fresh_random.seed$(1).res: fresh-seeds-build
	@mkdir -p $$(RESULTS) $$(LOGS)
	@if [ "$$$$(cat $$(BUILD_DIR)/$$(fresh_random_BUILD)/build.status)" = ok ]; then \
	  echo "run   fresh_random.seed$(1)"; \
	  rc=0; timeout -k 10 $$(TEST_TIMEOUT) $$(BUILD_DIR)/$$(fresh_random_BUILD)/sim $$(VRUN_FLAGS) \
	    +seed=$(1) +test=random > $$(LOGS)/fresh_random.seed$(1).log 2>&1 || rc=$$$$?; \
	  $$(call verdict,$$(LOGS)/fresh_random.seed$(1).log,rc) > $$@; \
	else \
	  cat $$(BUILD_DIR)/$$(fresh_random_BUILD)/build.status > $$@; \
	fi
endef
$(foreach seed,$(FRESH_SEEDS),$(eval $(call fresh_seed_run,$(seed))))

.PHONY: fresh-seeds
fresh-seeds: $(FRESH_SEEDS:%=$(BUILD_DIR)/results/fresh_random.seed%.res)
	@status=0; \
	for s in $(FRESH_SEEDS); do \
	  r=$$(cat $(RESULTS)/fresh_random.seed$$s.res); \
	  printf 'fresh_random seed %-6s %s\n' $$s "$$r"; \
	  case "$$r" in PASS*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status
