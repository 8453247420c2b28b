// Bound assertion checkers, simulation only
rtl/chk/wtb_event_bridge_chk.sv
rtl/chk/wtb_tick_bridge_chk.sv
rtl/chk/wtb_snap_bridge_chk.sv
rtl/chk/wtb_net_bridge_chk.sv
rtl/chk/wtb_primary_timer_chk.sv
rtl/chk/wtb_secondary_timer_chk.sv
rtl/chk/wtb_xcheck_chk.sv
rtl/chk/wtb_det_check_chk.sv
rtl/chk/wtb_detector_chk.sv
rtl/chk/wtb_vote_chk.sv
rtl/chk/wtb_net_check_chk.sv
rtl/chk/wtb_lost_ref_chk.sv
rtl/chk/wtb_servo_chk.sv
rtl/chk/wtb_failover_chk.sv
rtl/chk/wtb_fault_chk.sv
rtl/chk/wtb_regs_chk.sv
rtl/chk/wtb_cfg_ref_chk.sv
rtl/chk/wtb_selftest_chk.sv
rtl/chk/wtb_lockstep_chk.sv
rtl/chk/wtb_lockstep_pin_chk.sv
rtl/chk/wtb_fresh_chk.sv
rtl/chk/wtb_fresh_lane_chk.sv
