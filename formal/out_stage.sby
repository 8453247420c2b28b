[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL wtb_pkg.sv wtb_out_stage.sv wtb_prop_start.sv wtb_out_stage_prop.sv --top wtb_out_stage_prop
prep -top wtb_out_stage_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_out_stage.sv
wtb_prop_start.sv
wtb_out_stage_prop.sv
