# Top-level tests, one scenario of tb_top each
#
# Every test here runs in CI. With make -j 6 the set takes about 100 s of wall time, the two
# builds (default and minimal) included. The simulations add up to about 340 s, and the
# longest, top_discontinuity, runs about 50 s. No longer run is registered yet.
TOP_SRCS := dv/common/wtb_osc.sv dv/model/wtb_model_pkg.sv dv/top/wtb_apb_vif.sv \
	dv/top/wtb_top_tb_pkg.sv dv/top/wtb_top_chk.sv dv/top/tb_top.sv
TOP_VFLAGS := -Idv/top --timescale 1ns/1ps -Wno-WIDTH -Wno-UNUSED
TOP_MINIMAL_VFLAGS := $(TOP_VFLAGS) -GEN_FRESH=0 -GEN_SELFTEST=0 -GEN_LOCKSTEP=0

# name, seed, cycle watchdog, extra build flags
define top_test
TESTS += top_$(1)
top_$(1)_TOP    := tb_top
top_$(1)_SRCS   := $$(TOP_SRCS)
top_$(1)_RTL    := $$(RTL_ALL) $$(RTL_CHK)
top_$(1)_ARGS   := +test=$(1) +seed=$(2) +watchdog=$(3)
top_$(1)_VFLAGS := $$(if $(4),$(4),$$(TOP_VFLAGS))
endef

$(eval $(call top_test,reg_access,101,2000000))
$(eval $(call top_test,unlock,102,1000000))
$(eval $(call top_test,commit,103,4000000))
$(eval $(call top_test,ref_window,104,2000000))
$(eval $(call top_test,step_slew,105,8000000))
$(eval $(call top_test,time_bound,106,4000000))
$(eval $(call top_test,transient_recovery,107,40000000))
$(eval $(call top_test,ref_stall,108,8000000))
$(eval $(call top_test,sys_stall,109,8000000))
$(eval $(call top_test,sys_reset,110,8000000))
$(eval $(call top_test,ref_reset,111,20000000))
$(eval $(call top_test,clamp_decay,112,20000000))
$(eval $(call top_test,commit_fault_same_cycle,113,8000000))
$(eval $(call top_test,flapping_primary,114,40000000))
$(eval $(call top_test,manual_switch,115,60000000))
$(eval $(call top_test,random,116,20000000))
$(eval $(call top_test,sys_fault_failover,117,1000000))
$(eval $(call top_test,step_failback,118,2000000))
$(eval $(call top_test,fault_log,119,1000000))
$(eval $(call top_test,error_out,120,1000000))
$(eval $(call top_test,discontinuity,121,2000000))
$(eval $(call top_test,minimal,122,3000000,$$(TOP_MINIMAL_VFLAGS)))
