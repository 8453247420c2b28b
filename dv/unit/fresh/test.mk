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
