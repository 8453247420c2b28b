[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL wtb_pkg.sv wtb_fo_ctrl.sv wtb_prop_start.sv wtb_prop_seen.sv wtb_prop_distrust.sv wtb_fo_ctrl_prop.sv --top wtb_fo_ctrl_prop
prep -top wtb_fo_ctrl_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_fo_ctrl.sv
wtb_prop_start.sv
wtb_prop_seen.sv
wtb_prop_distrust.sv
wtb_fo_ctrl_prop.sv
