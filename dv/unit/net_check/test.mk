# Network checks beside the real detector, against the testbench's integer model
NET_CHECK_RTL := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_snap_if.sv rtl/wtb_net_if.sv \
	rtl/wtb_vote_if.sv rtl/wtb_ref_stat_if.sv rtl/wtb_regfile.sv rtl/wtb_det_check.sv \
	rtl/wtb_detector.sv rtl/wtb_net_series.sv rtl/wtb_net_check.sv \
	rtl/chk/wtb_det_check_chk.sv rtl/chk/wtb_detector_chk.sv rtl/chk/wtb_net_check_chk.sv
NET_CHECK_SRCS := dv/common/wtb_seed_pkg.sv dv/unit/net_check/tb_net_check.sv

# name, seed, watchdog in cycles
define net_check_test
TESTS += net_check_$(1)
net_check_$(1)_TOP  := tb_net_check
net_check_$(1)_SRCS := $(NET_CHECK_SRCS)
net_check_$(1)_RTL  := $(NET_CHECK_RTL)
net_check_$(1)_ARGS := +seed=$(2) +test=$(1) +watchdog=$(3)
endef

$(eval $(call net_check_test,directed,31,1000000))
$(eval $(call net_check_test,confirm,32,4000000))
$(eval $(call net_check_test,hysteresis,33,1000000))
$(eval $(call net_check_test,restart,34,1000000))
$(eval $(call net_check_test,tolerance,35,4000000))
$(eval $(call net_check_test,selftest,36,1000000))
$(eval $(call net_check_test,random,37,1000000))
