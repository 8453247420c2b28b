# Self-test with the real detector and cross-check as its targets
SELFTEST_RTL := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_snap_if.sv rtl/wtb_ref_stat_if.sv \
	rtl/wtb_net_if.sv rtl/wtb_vote_if.sv rtl/wtb_regfile.sv rtl/wtb_det_check.sv \
	rtl/wtb_detector.sv rtl/wtb_net_series.sv rtl/wtb_net_check.sv rtl/wtb_xcheck.sv \
	rtl/wtb_selftest.sv rtl/chk/wtb_det_check_chk.sv rtl/chk/wtb_detector_chk.sv \
	rtl/chk/wtb_net_check_chk.sv rtl/chk/wtb_xcheck_chk.sv rtl/chk/wtb_selftest_chk.sv

TESTS += selftest
selftest_TOP  := tb_selftest
selftest_SRCS := dv/common/wtb_seed_pkg.sv dv/unit/selftest/tb_selftest.sv
selftest_RTL  := $(SELFTEST_RTL)
selftest_ARGS := +seed=21 +watchdog=800000

# The same with the network checks as a second target of every detector injection
TESTS += selftest_net
selftest_net_TOP    := tb_selftest
selftest_net_SRCS   := dv/common/wtb_seed_pkg.sv dv/unit/selftest/tb_selftest.sv
selftest_net_RTL    := $(SELFTEST_RTL)
selftest_net_ARGS   := +seed=22 +watchdog=900000
selftest_net_VFLAGS := -GEN_NET=1
