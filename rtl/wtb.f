// Shared definitions
rtl/wtb_pkg.sv
rtl/wtb_apb_if.sv
rtl/wtb_tick_if.sv
rtl/wtb_snap_if.sv
rtl/wtb_cfg_if.sv
rtl/wtb_xfer_if.sv
rtl/wtb_ref_stat_if.sv
rtl/wtb_net_if.sv
rtl/wtb_vote_if.sv

// Primitives
rtl/wtb_sync.sv
rtl/wtb_code_sync.sv
rtl/wtb_reset_sync.sv
rtl/wtb_cpl_reg.sv
rtl/wtb_regfile.sv

// Crossings
rtl/wtb_event_bridge.sv
rtl/wtb_tick_bridge.sv
rtl/wtb_snap_bridge.sv
rtl/wtb_net_bridge.sv

// Timers
rtl/wtb_primary_timer.sv
rtl/wtb_secondary_timer.sv

// Checks
rtl/wtb_xcheck.sv
rtl/wtb_det_check.sv
rtl/wtb_detector.sv
rtl/wtb_vote_admit.sv
rtl/wtb_vote.sv
rtl/wtb_net_series.sv
rtl/wtb_net_check.sv
rtl/wtb_lost_ref.sv
rtl/wtb_selftest.sv

// Discipline servo
rtl/wtb_trim_hist.sv
rtl/wtb_servo.sv

// Failover multiplexer
rtl/wtb_slew_step.sv
rtl/wtb_interp.sv
rtl/wtb_fo_ctrl.sv
rtl/wtb_lockstep_cmp.sv
rtl/wtb_lockstep_sys.sv
rtl/wtb_out_stage.sv
rtl/wtb_failover.sv

// Freshness monitors
rtl/wtb_fresh_pkg.sv
rtl/wtb_fresh_chan.sv
rtl/wtb_fresh_lane.sv
rtl/wtb_fresh.sv

// Fault unit
rtl/wtb_fault_core.sv
rtl/wtb_fault_log.sv
rtl/wtb_lockstep_ref.sv
rtl/wtb_fault.sv

// Register unit
rtl/wtb_cfg_sets.sv
rtl/wtb_commit_ctrl.sv
rtl/wtb_op_ctrl.sv
rtl/wtb_ref_access.sv
rtl/wtb_regs.sv
rtl/wtb_ref_regs.sv
rtl/wtb_cfg_ref.sv

// Top
rtl/wtb_top.sv
