# Register unit and clk_ref configuration copy
REGS_RTL := rtl/wtb_pkg.sv rtl/wtb_apb_if.sv rtl/wtb_cfg_if.sv rtl/wtb_xfer_if.sv rtl/wtb_tick_if.sv \
	rtl/wtb_snap_if.sv rtl/wtb_ref_stat_if.sv rtl/wtb_sync.sv rtl/wtb_code_sync.sv rtl/wtb_reset_sync.sv rtl/wtb_cpl_reg.sv \
	rtl/wtb_cfg_sets.sv rtl/wtb_commit_ctrl.sv rtl/wtb_op_ctrl.sv rtl/wtb_ref_access.sv rtl/wtb_regs.sv \
	rtl/wtb_ref_regs.sv rtl/wtb_cfg_ref.sv rtl/wtb_event_bridge.sv rtl/wtb_tick_bridge.sv rtl/wtb_snap_bridge.sv \
	rtl/wtb_lost_ref.sv rtl/wtb_regfile.sv rtl/wtb_xcheck.sv rtl/wtb_det_check.sv rtl/wtb_detector.sv \
	rtl/chk/wtb_event_bridge_chk.sv rtl/chk/wtb_regs_chk.sv rtl/chk/wtb_cfg_ref_chk.sv \
	rtl/chk/wtb_xcheck_chk.sv rtl/chk/wtb_det_check_chk.sv rtl/chk/wtb_detector_chk.sv
REGS_SRCS := dv/common/wtb_osc.sv dv/common/wtb_seed_pkg.sv dv/unit/regs/tb_apb_port.sv dv/unit/regs/regs_tb_pkg.sv \
	dv/unit/regs/tb_regs.sv

REGS_TESTS := regs_map regs_map_minimal regs_lock regs_commit regs_rollback regs_timeout \
	regs_refwin regs_integrity regs_ops regs_resets regs_ref_reset regs_traffic regs_grace \
	regs_missed_load regs_refwin_reset regs_refwin_stall regs_commit_wait \
	regs_grace_edges regs_deferred_rollback regs_offset_read regs_ref_reload regs_lost_clear \
	regs_net regs_net_minimal regs_sys_reset_reload regs_sys_reset_reload_minimal \
	regs_op_skip regs_op_stale
TESTS += $(REGS_TESTS)

$(foreach t,$(REGS_TESTS),$(eval $(t)_TOP := tb_regs))
$(foreach t,$(REGS_TESTS),$(eval $(t)_SRCS := $(REGS_SRCS)))
$(foreach t,$(REGS_TESTS),$(eval $(t)_RTL := $(REGS_RTL)))
$(foreach t,$(REGS_TESTS),$(eval $(t)_VFLAGS := -Idv/unit/regs))

regs_map_minimal_VFLAGS := -Idv/unit/regs -GEN_FRESH=0 -GEN_SELFTEST=0 -GEN_LOCKSTEP=0 -GEN_NET=0
regs_net_minimal_VFLAGS := $(regs_map_minimal_VFLAGS)
regs_sys_reset_reload_minimal_VFLAGS := $(regs_map_minimal_VFLAGS)

regs_map_ARGS         := +seed=11 +test=map
regs_map_minimal_ARGS := +seed=12 +test=map
regs_lock_ARGS        := +seed=13 +test=lock
regs_commit_ARGS      := +seed=14 +test=commit
regs_rollback_ARGS    := +seed=15 +test=rollback
regs_timeout_ARGS     := +seed=16 +test=timeout
regs_refwin_ARGS      := +seed=17 +test=refwin
regs_integrity_ARGS   := +seed=18 +test=integrity
regs_ops_ARGS         := +seed=19 +test=ops
regs_resets_ARGS      := +seed=20 +test=resets
regs_ref_reset_ARGS   := +seed=22 +test=ref_reset
regs_traffic_ARGS     := +seed=21 +test=traffic
regs_grace_ARGS       := +seed=23 +test=grace
regs_missed_load_ARGS := +seed=24 +test=missed_load
regs_refwin_reset_ARGS := +seed=25 +test=refwin_reset
regs_refwin_stall_ARGS := +seed=32 +test=refwin_stall
regs_commit_wait_ARGS  := +seed=26 +test=commit_wait
regs_grace_edges_ARGS  := +seed=27 +test=grace_edges
regs_deferred_rollback_ARGS := +seed=28 +test=deferred_rollback
regs_offset_read_ARGS  := +seed=30 +test=offset_read
regs_ref_reload_ARGS   := +seed=31 +test=ref_reload
regs_lost_clear_ARGS   := +seed=32 +test=lost_clear
regs_net_ARGS          := +seed=33 +test=net
regs_net_minimal_ARGS  := +seed=34 +test=net
regs_sys_reset_reload_ARGS := +seed=35 +test=sys_reset_reload
regs_sys_reset_reload_minimal_ARGS := +seed=36 +test=sys_reset_reload
regs_op_skip_ARGS      := +seed=37 +test=op_skip
regs_op_stale_ARGS     := +seed=38 +test=op_stale

# Commit sequencing alone, driven cycle by cycle
TESTS += regs_commit_ctrl
regs_commit_ctrl_TOP    := tb_commit_ctrl
regs_commit_ctrl_SRCS   := dv/unit/regs/tb_commit_ctrl.sv
regs_commit_ctrl_RTL    := rtl/wtb_pkg.sv rtl/wtb_commit_ctrl.sv
regs_commit_ctrl_VFLAGS := --timescale 1ns/1ps
regs_commit_ctrl_ARGS   := +seed=29
