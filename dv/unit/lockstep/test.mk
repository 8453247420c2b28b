# Lockstep copies of the failover controller and the fault core
LOCKSTEP_RTL := rtl/wtb_pkg.sv rtl/wtb_snap_if.sv rtl/wtb_cfg_if.sv rtl/wtb_ref_stat_if.sv \
	rtl/wtb_sync.sv rtl/wtb_regfile.sv rtl/wtb_fo_ctrl.sv rtl/wtb_fault_core.sv rtl/wtb_fault_log.sv \
	rtl/wtb_lockstep_cmp.sv rtl/wtb_lockstep_sys.sv rtl/wtb_lockstep_ref.sv rtl/wtb_fault.sv \
	rtl/chk/wtb_lockstep_chk.sv rtl/chk/wtb_lockstep_pin_chk.sv
# The fault core's own checker is left out, because a flipped register breaks its invariants
# on purpose.
LOCKSTEP_TESTS := random distrust flip_main flip_copy inject_main inject_copy

define lockstep_test
TESTS += lockstep_$(1)
lockstep_$(1)_TOP    := tb_lockstep
lockstep_$(1)_SRCS   := dv/common/wtb_seed_pkg.sv dv/unit/lockstep/tb_lockstep.sv
lockstep_$(1)_RTL    := $$(LOCKSTEP_RTL)
lockstep_$(1)_ARGS   := +test=$(1) +seed=$(2) +watchdog=$(3)
lockstep_$(1)_VFLAGS := --timescale 1ns/1ps
endef

$(eval $(call lockstep_test,random,61,300000))
$(eval $(call lockstep_test,distrust,66,300000))
$(eval $(call lockstep_test,flip_main,62,100000))
$(eval $(call lockstep_test,flip_copy,63,100000))
$(eval $(call lockstep_test,inject_main,64,200000))
$(eval $(call lockstep_test,inject_copy,65,200000))
