[tasks]
log
react
react_lockstep
content
cover

[options]
log: mode prove
react: mode prove
react: depth 4
react_lockstep: mode prove
react_lockstep: depth 4
content: mode bmc
content: depth 14
cover: mode cover
cover: depth 24

[engines]
log: abc pdr
react: smtbmc yices
react_lockstep: smtbmc yices
content: smtbmc yices
cover: smtbmc yices

[script]
log: read_slang -D FORMAL wtb_pkg.sv wtb_snap_if.sv wtb_cfg_if.sv wtb_ref_stat_if.sv wtb_sync.sv wtb_regfile.sv wtb_fault_core.sv wtb_fault_log.sv wtb_lockstep_cmp.sv wtb_lockstep_ref.sv wtb_fault.sv wtb_prop_start.sv wtb_fault_prop.sv --top wtb_fault_prop
react: read_slang -D FORMAL wtb_pkg.sv wtb_snap_if.sv wtb_cfg_if.sv wtb_ref_stat_if.sv wtb_sync.sv wtb_regfile.sv wtb_fault_core.sv wtb_fault_log.sv wtb_lockstep_cmp.sv wtb_lockstep_ref.sv wtb_fault.sv wtb_prop_start.sv wtb_fault_prop.sv --top wtb_fault_prop -G REACTIONS=1
react_lockstep: read_slang -D FORMAL wtb_pkg.sv wtb_snap_if.sv wtb_cfg_if.sv wtb_ref_stat_if.sv wtb_sync.sv wtb_regfile.sv wtb_fault_core.sv wtb_fault_log.sv wtb_lockstep_cmp.sv wtb_lockstep_ref.sv wtb_fault.sv wtb_prop_start.sv wtb_fault_prop.sv --top wtb_fault_prop -G REACTIONS=1 -G EN_LOCKSTEP=1
cover: read_slang -D FORMAL wtb_pkg.sv wtb_snap_if.sv wtb_cfg_if.sv wtb_ref_stat_if.sv wtb_sync.sv wtb_regfile.sv wtb_fault_core.sv wtb_fault_log.sv wtb_lockstep_cmp.sv wtb_lockstep_ref.sv wtb_fault.sv wtb_prop_start.sv wtb_fault_prop.sv --top wtb_fault_prop
content: read_slang -D FORMAL wtb_pkg.sv wtb_snap_if.sv wtb_cfg_if.sv wtb_ref_stat_if.sv wtb_sync.sv wtb_regfile.sv wtb_fault_core.sv wtb_fault_log.sv wtb_lockstep_cmp.sv wtb_lockstep_ref.sv wtb_fault.sv wtb_prop_start.sv wtb_fault_prop.sv --top wtb_fault_prop -G LOG_CONTENT=1
prep -top wtb_fault_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_snap_if.sv
../rtl/wtb_cfg_if.sv
../rtl/wtb_ref_stat_if.sv
../rtl/wtb_sync.sv
../rtl/wtb_regfile.sv
../rtl/wtb_fault_core.sv
../rtl/wtb_fault_log.sv
../rtl/wtb_lockstep_cmp.sv
../rtl/wtb_lockstep_ref.sv
../rtl/wtb_fault.sv
wtb_prop_start.sv
wtb_fault_prop.sv
