# Primary and secondary timers
TIMERS_PRI_RTL := rtl/wtb_pkg.sv rtl/wtb_tick_if.sv rtl/wtb_cfg_if.sv rtl/wtb_primary_timer.sv \
	rtl/chk/wtb_primary_timer_chk.sv
TIMERS_PRI_TESTS := timers_pri_carry timers_pri_inc timers_pri_slew timers_pri_step \
	timers_pri_random timers_pri_reset_load timers_pri_op_reload timers_pri_late_op

TESTS += $(TIMERS_PRI_TESTS)

$(foreach t,$(TIMERS_PRI_TESTS),$(eval $(t)_TOP := tb_primary_timer))
$(foreach t,$(TIMERS_PRI_TESTS),$(eval $(t)_SRCS := dv/unit/timers/tb_primary_timer.sv))
$(foreach t,$(TIMERS_PRI_TESTS),$(eval $(t)_RTL := $(TIMERS_PRI_RTL)))
$(foreach t,$(TIMERS_PRI_TESTS),$(eval $(t)_VFLAGS := --timescale 1ns/1ps))

timers_pri_carry_ARGS  := +seed=11 +scenario=carry
timers_pri_inc_ARGS    := +seed=12 +scenario=inc
timers_pri_slew_ARGS   := +seed=13 +scenario=slew
timers_pri_step_ARGS   := +seed=14 +scenario=step
timers_pri_random_ARGS := +seed=15 +scenario=random
timers_pri_reset_load_ARGS := +seed=16 +scenario=reset_load
timers_pri_op_reload_ARGS := +seed=17 +scenario=op_reload
timers_pri_late_op_ARGS := +seed=18 +scenario=late_op

TIMERS_SEC_RTL := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_snap_if.sv rtl/wtb_ref_stat_if.sv rtl/wtb_sync.sv \
	rtl/wtb_secondary_timer.sv rtl/chk/wtb_secondary_timer_chk.sv
TIMERS_SEC_TESTS := timers_sec_basic timers_sec_ops timers_sec_reseed timers_sec_random \
	timers_sec_corr timers_sec_follow timers_sec_stale timers_sec_step_reseed \
	timers_sec_step_seed timers_sec_step_follow timers_sec_sys_reset_ops

TESTS += $(TIMERS_SEC_TESTS)

$(foreach t,$(TIMERS_SEC_TESTS),$(eval $(t)_TOP := tb_secondary_timer))
$(foreach t,$(TIMERS_SEC_TESTS),$(eval $(t)_SRCS := dv/unit/timers/tb_secondary_timer.sv))
$(foreach t,$(TIMERS_SEC_TESTS),$(eval $(t)_RTL := $(TIMERS_SEC_RTL)))
$(foreach t,$(TIMERS_SEC_TESTS),$(eval $(t)_VFLAGS := --timescale 1ns/1ps))

timers_sec_basic_ARGS  := +seed=21 +scenario=basic
timers_sec_ops_ARGS    := +seed=22 +scenario=ops
timers_sec_reseed_ARGS := +seed=23 +scenario=reseed
timers_sec_random_ARGS := +seed=24 +scenario=random
timers_sec_corr_ARGS   := +seed=25 +scenario=corr
timers_sec_follow_ARGS := +seed=26 +scenario=follow
timers_sec_stale_ARGS  := +seed=27 +scenario=stale
timers_sec_step_reseed_ARGS := +seed=38 +scenario=step_reseed
timers_sec_step_seed_ARGS   := +seed=39 +scenario=step_seed
timers_sec_step_follow_ARGS := +seed=40 +scenario=step_follow
timers_sec_sys_reset_ops_ARGS := +seed=28 +scenario=sys_reset_ops

# Both timers and the tick bridge
TIMERS_ALIGN_RTL := rtl/wtb_pkg.sv rtl/wtb_tick_if.sv rtl/wtb_cfg_if.sv rtl/wtb_snap_if.sv \
	rtl/wtb_ref_stat_if.sv rtl/wtb_sync.sv rtl/wtb_reset_sync.sv rtl/wtb_tick_bridge.sv rtl/wtb_primary_timer.sv \
	rtl/wtb_secondary_timer.sv rtl/chk/wtb_primary_timer_chk.sv \
	rtl/chk/wtb_secondary_timer_chk.sv
TIMERS_ALIGN_TESTS := timers_align timers_sys_reset timers_load_ops

TESTS += $(TIMERS_ALIGN_TESTS)

$(foreach t,$(TIMERS_ALIGN_TESTS),$(eval $(t)_TOP := tb_timers_align))
$(foreach t,$(TIMERS_ALIGN_TESTS),$(eval $(t)_SRCS := dv/unit/timers/tb_timers_align.sv))
$(foreach t,$(TIMERS_ALIGN_TESTS),$(eval $(t)_RTL := $(TIMERS_ALIGN_RTL)))
$(foreach t,$(TIMERS_ALIGN_TESTS),$(eval $(t)_VFLAGS := --timescale 1ns/1ps))

timers_align_ARGS     := +seed=31
timers_sys_reset_ARGS := +seed=32 +scenario=sys_reset
timers_load_ops_ARGS  := +seed=33 +scenario=load_ops
