[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL wtb_pkg.sv wtb_fault_core.sv wtb_prop_start.sv wtb_fault_core_prop.sv --top wtb_fault_core_prop
prep -top wtb_fault_core_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_fault_core.sv
wtb_prop_start.sv
wtb_fault_core_prop.sv
