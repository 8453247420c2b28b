[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL wtb_cpl_reg.sv wtb_prop_start.sv wtb_cpl_reg_prop.sv --top wtb_cpl_reg_prop
prep -top wtb_cpl_reg_prop

[files]
../rtl/wtb_cpl_reg.sv
wtb_prop_start.sv
wtb_cpl_reg_prop.sv
