[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL wtb_pkg.sv wtb_fault_core.sv wtb_prop_start.sv wtb_fault_core_prop.sv --top wtb_fault_core_prop -G REACTIONS=1
prep -top wtb_fault_core_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_fault_core.sv
wtb_prop_start.sv
wtb_fault_core_prop.sv
