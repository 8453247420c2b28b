[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL wtb_pkg.sv wtb_net_if.sv wtb_reset_sync.sv wtb_sync.sv wtb_code_sync.sv wtb_net_bridge.sv wtb_net_crossing.sv --top wtb_net_crossing
read_verilog -formal wtb_prop_clocks.sv wtb_net_resets_prop.sv
prep -top wtb_net_resets_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_net_if.sv
../rtl/wtb_reset_sync.sv
../rtl/wtb_sync.sv
../rtl/wtb_code_sync.sv
../rtl/wtb_net_bridge.sv
wtb_net_crossing.sv
wtb_prop_clocks.sv
wtb_net_resets_prop.sv
