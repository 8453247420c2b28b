# Tick and snapshot bridges
BRIDGES_RTL := rtl/wtb_pkg.sv rtl/wtb_tick_if.sv rtl/wtb_snap_if.sv rtl/wtb_sync.sv rtl/wtb_code_sync.sv \
	rtl/wtb_reset_sync.sv rtl/wtb_event_bridge.sv rtl/wtb_tick_bridge.sv rtl/wtb_snap_bridge.sv \
	rtl/chk/wtb_event_bridge_chk.sv rtl/chk/wtb_tick_bridge_chk.sv rtl/chk/wtb_snap_bridge_chk.sv
BRIDGES_SRCS := dv/common/wtb_osc.sv dv/unit/bridges/tb_bridges.sv

BRIDGES_TESTS := bridges_nominal bridges_ppm bridges_jitter bridges_stall bridges_reset bridges_events \
	bridges_stall_reset bridges_kept bridges_stall_wrap bridges_corr
TESTS += $(BRIDGES_TESTS)

$(foreach t,$(BRIDGES_TESTS),$(eval $(t)_TOP := tb_bridges))
$(foreach t,$(BRIDGES_TESTS),$(eval $(t)_SRCS := $(BRIDGES_SRCS)))
$(foreach t,$(BRIDGES_TESTS),$(eval $(t)_RTL := $(BRIDGES_RTL)))
$(foreach t,$(BRIDGES_TESTS),$(eval $(t)_VFLAGS := --timescale 1ns/1ps --no-sched-zero-delay))

bridges_nominal_ARGS := +seed=1 +scenario=nominal
bridges_ppm_ARGS     := +seed=2 +scenario=ppm
bridges_jitter_ARGS  := +seed=3 +scenario=jitter
bridges_stall_ARGS   := +seed=4 +scenario=stall
bridges_reset_ARGS   := +seed=5 +scenario=reset
bridges_events_ARGS  := +seed=6 +scenario=events
bridges_stall_reset_ARGS := +seed=7 +scenario=stall_reset
bridges_kept_ARGS        := +seed=8 +scenario=kept
bridges_stall_wrap_ARGS  := +seed=9 +scenario=stall_wrap
bridges_corr_ARGS        := +seed=75 +scenario=corr
