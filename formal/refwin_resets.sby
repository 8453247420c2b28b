[tasks]
free
steady

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL wtb_pkg.sv wtb_ref_stat_if.sv wtb_reset_sync.sv wtb_sync.sv wtb_code_sync.sv wtb_cpl_reg.sv wtb_ref_access.sv wtb_ref_regs.sv wtb_refwin_crossing.sv --top wtb_refwin_crossing -G TIMEOUT_W=3
read_verilog -formal wtb_prop_clocks.sv wtb_refwin_resets_prop.sv
free: chparam -set DATA_CHECKS 0 wtb_refwin_resets_prop
steady: chparam -set SYS_EDGES_MIN 1 wtb_refwin_resets_prop
prep -top wtb_refwin_resets_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_ref_stat_if.sv
../rtl/wtb_reset_sync.sv
../rtl/wtb_sync.sv
../rtl/wtb_code_sync.sv
../rtl/wtb_cpl_reg.sv
../rtl/wtb_ref_access.sv
../rtl/wtb_ref_regs.sv
wtb_refwin_crossing.sv
wtb_prop_clocks.sv
wtb_refwin_resets_prop.sv
