FAILOVER_RTL := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_tick_if.sv rtl/wtb_slew_step.sv \
	rtl/wtb_interp.sv rtl/wtb_fo_ctrl.sv rtl/wtb_out_stage.sv rtl/wtb_lockstep_cmp.sv rtl/wtb_lockstep_sys.sv \
	rtl/wtb_failover.sv rtl/chk/wtb_failover_chk.sv rtl/chk/wtb_lockstep_chk.sv
FAILOVER_SRCS := dv/common/wtb_osc.sv dv/unit/failover/tb_failover.sv
FAILOVER_TESTS := failover_interp_fast failover_interp_slow failover_switch failover_decay_clamp \
	failover_rephase failover_refreset failover_skipped failover_switch_phase \
	failover_stall_reset failover_wrap failover_gap_clip \
	failover_reset_request failover_short_stall failover_late_primary \
	failover_latency_lower failover_distrust_request failover_distrust_manual \
	failover_distrust_failback failover_distrust_both failover_distrust_refreset \
	failover_nested_distrust failover_nested_request failover_corr_slow failover_corr_switch \
	failover_corr_rephase failover_corr_skip failover_corr_skip_next failover_corr_skip_two \
	failover_corr_pair

$(foreach t,$(FAILOVER_TESTS),$(eval $(t)_TOP := tb_failover))
$(foreach t,$(FAILOVER_TESTS),$(eval $(t)_SRCS := $(FAILOVER_SRCS)))
$(foreach t,$(FAILOVER_TESTS),$(eval $(t)_RTL := $(FAILOVER_RTL)))
$(foreach t,$(FAILOVER_TESTS),$(eval $(t)_VFLAGS := --timescale 1ns/1ps))

TESTS += $(FAILOVER_TESTS)
# decay_clamp ends near 750,000 cycles and rephase near 240,000, so a planted fault that stalls
# either one hits the cycle watchdog well within the mutant run's time limit
failover_interp_fast_ARGS := +seed=1 +test=interp +sys_fast
failover_interp_slow_ARGS := +seed=1 +test=interp +sys_slow
failover_switch_ARGS      := +seed=1 +test=switch
failover_decay_clamp_ARGS := +seed=1 +test=decay_clamp +sys_fast +watchdog=1500000
failover_rephase_ARGS     := +seed=1 +test=rephase +watchdog=600000
failover_refreset_ARGS    := +seed=1 +test=refreset
failover_skipped_ARGS     := +seed=1 +test=skipped
failover_stall_reset_ARGS := +seed=1 +test=stall_reset
failover_switch_phase_ARGS := +seed=1 +test=switch_phase +sys_slow
failover_wrap_ARGS        := +seed=1 +test=wrap
failover_gap_clip_ARGS    := +seed=1 +test=gap_clip
failover_reset_request_ARGS := +seed=1 +test=reset_request
failover_short_stall_ARGS := +seed=1 +test=short_stall +watchdog=100000
failover_late_primary_ARGS := +seed=1 +test=late_primary
failover_latency_lower_ARGS := +seed=1 +test=latency_lower
failover_distrust_request_ARGS := +seed=1 +test=distrust_request
failover_distrust_manual_ARGS := +seed=1 +test=distrust_manual
failover_distrust_failback_ARGS := +seed=1 +test=distrust_failback +watchdog=1500000
failover_distrust_both_ARGS := +seed=1 +test=distrust_both
failover_distrust_refreset_ARGS := +seed=1 +test=distrust_refreset
failover_nested_distrust_ARGS := +seed=1 +test=nested_distrust
failover_nested_request_ARGS := +seed=1 +test=nested_request
failover_corr_slow_ARGS := +seed=2 +test=corr_slow +sys_percent=160
failover_corr_switch_ARGS := +seed=3 +test=corr_switch
failover_corr_rephase_ARGS := +seed=4 +test=corr_rephase
failover_corr_skip_ARGS := +seed=71 +test=corr_skip
failover_corr_skip_next_ARGS := +seed=72 +test=corr_skip_next
failover_corr_skip_two_ARGS := +seed=73 +test=corr_skip_two
failover_corr_pair_ARGS := +seed=74 +test=corr_pair
