TESTS += xcheck
xcheck_TOP  := tb_xcheck
xcheck_SRCS := dv/common/wtb_seed_pkg.sv dv/unit/xcheck/tb_xcheck.sv
xcheck_RTL  := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_snap_if.sv rtl/wtb_ref_stat_if.sv rtl/wtb_regfile.sv \
	rtl/wtb_xcheck.sv rtl/chk/wtb_xcheck_chk.sv
xcheck_ARGS := +seed=1
