[tasks]
sets
integrity

[options]
sets: mode prove
sets: depth 2
integrity: mode bmc
integrity: depth 6

[engines]
smtbmc yices

[script]
sets: read_slang -D FORMAL wtb_pkg.sv wtb_cpl_reg.sv wtb_cfg_sets.sv wtb_prop_start.sv wtb_cfg_sets_prop.sv --top wtb_cfg_sets_prop
integrity: read_slang -D FORMAL wtb_pkg.sv wtb_cpl_reg.sv wtb_cfg_sets.sv wtb_prop_start.sv wtb_cfg_sets_prop.sv --top wtb_cfg_sets_prop -G INTEGRITY=1
prep -top wtb_cfg_sets_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_cpl_reg.sv
../rtl/wtb_cfg_sets.sv
wtb_prop_start.sv
wtb_cfg_sets_prop.sv
