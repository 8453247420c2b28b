[tasks]
sys
ref
sys_cover
ref_cover

[options]
sys: mode prove
sys: depth 5
ref: mode prove
ref: depth 5
sys_cover: mode cover
sys_cover: depth 24
ref_cover: mode cover
ref_cover: depth 24

[engines]
smtbmc yices

[script]
sys: read_slang -D FORMAL wtb_pkg.sv wtb_tick_if.sv wtb_cfg_if.sv wtb_slew_step.sv wtb_interp.sv wtb_fo_ctrl.sv wtb_out_stage.sv wtb_lockstep_cmp.sv wtb_lockstep_sys.sv wtb_failover.sv wtb_prop_start.sv wtb_prop_rerun.sv wtb_lockstep_sys_prop.sv --top wtb_lockstep_sys_prop
sys_cover: read_slang -D FORMAL wtb_pkg.sv wtb_tick_if.sv wtb_cfg_if.sv wtb_slew_step.sv wtb_interp.sv wtb_fo_ctrl.sv wtb_out_stage.sv wtb_lockstep_cmp.sv wtb_lockstep_sys.sv wtb_failover.sv wtb_prop_start.sv wtb_prop_rerun.sv wtb_lockstep_sys_prop.sv --top wtb_lockstep_sys_prop
ref: read_slang -D FORMAL wtb_pkg.sv wtb_snap_if.sv wtb_cfg_if.sv wtb_ref_stat_if.sv wtb_sync.sv wtb_regfile.sv wtb_fault_core.sv wtb_fault_log.sv wtb_lockstep_cmp.sv wtb_lockstep_ref.sv wtb_fault.sv wtb_prop_start.sv wtb_prop_rerun.sv wtb_fault_prop.sv --top wtb_fault_prop -G EN_LOCKSTEP=1 -G LOCKSTEP_QUIET=1
ref_cover: read_slang -D FORMAL wtb_pkg.sv wtb_snap_if.sv wtb_cfg_if.sv wtb_ref_stat_if.sv wtb_sync.sv wtb_regfile.sv wtb_fault_core.sv wtb_fault_log.sv wtb_lockstep_cmp.sv wtb_lockstep_ref.sv wtb_fault.sv wtb_prop_start.sv wtb_prop_rerun.sv wtb_fault_prop.sv --top wtb_fault_prop -G EN_LOCKSTEP=1 -G LOCKSTEP_QUIET=1
sys: prep -top wtb_lockstep_sys_prop
sys_cover: prep -top wtb_lockstep_sys_prop
ref: prep -top wtb_fault_prop
ref_cover: prep -top wtb_fault_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_tick_if.sv
../rtl/wtb_cfg_if.sv
../rtl/wtb_snap_if.sv
../rtl/wtb_ref_stat_if.sv
../rtl/wtb_sync.sv
../rtl/wtb_regfile.sv
../rtl/wtb_slew_step.sv
../rtl/wtb_interp.sv
../rtl/wtb_fo_ctrl.sv
../rtl/wtb_out_stage.sv
../rtl/wtb_fault_core.sv
../rtl/wtb_fault_log.sv
../rtl/wtb_lockstep_cmp.sv
../rtl/wtb_lockstep_sys.sv
../rtl/wtb_lockstep_ref.sv
../rtl/wtb_failover.sv
../rtl/wtb_fault.sv
wtb_prop_start.sv
wtb_prop_rerun.sv
wtb_lockstep_sys_prop.sv
wtb_fault_prop.sv
