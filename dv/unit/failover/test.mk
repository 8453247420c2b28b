FAILOVER_RTL := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_tick_if.sv rtl/wtb_slew_step.sv \
	rtl/wtb_interp.sv rtl/wtb_fo_ctrl.sv rtl/wtb_out_stage.sv rtl/wtb_failover.sv rtl/chk/wtb_failover_chk.sv
FAILOVER_SRCS := dv/unit/failover/tb_fo_osc.sv dv/unit/failover/tb_failover.sv

TESTS += failover_interp_fast
failover_interp_fast_TOP  := tb_failover
failover_interp_fast_SRCS := $(FAILOVER_SRCS)
failover_interp_fast_RTL  := $(FAILOVER_RTL)
failover_interp_fast_ARGS := +seed=1 +test=interp +sys_fast

TESTS += failover_interp_slow
failover_interp_slow_TOP  := tb_failover
failover_interp_slow_SRCS := $(FAILOVER_SRCS)
failover_interp_slow_RTL  := $(FAILOVER_RTL)
failover_interp_slow_ARGS := +seed=1 +test=interp +sys_slow

TESTS += failover_switch
failover_switch_TOP  := tb_failover
failover_switch_SRCS := $(FAILOVER_SRCS)
failover_switch_RTL  := $(FAILOVER_RTL)
failover_switch_ARGS := +seed=1 +test=switch

TESTS += failover_decay_clamp
failover_decay_clamp_TOP  := tb_failover
failover_decay_clamp_SRCS := $(FAILOVER_SRCS)
failover_decay_clamp_RTL  := $(FAILOVER_RTL)
failover_decay_clamp_ARGS := +seed=1 +test=decay_clamp +sys_fast

TESTS += failover_rephase
failover_rephase_TOP  := tb_failover
failover_rephase_SRCS := $(FAILOVER_SRCS)
failover_rephase_RTL  := $(FAILOVER_RTL)
failover_rephase_ARGS := +seed=1 +test=rephase

TESTS += failover_refreset
failover_refreset_TOP  := tb_failover
failover_refreset_SRCS := $(FAILOVER_SRCS)
failover_refreset_RTL  := $(FAILOVER_RTL)
failover_refreset_ARGS := +seed=1 +test=refreset
