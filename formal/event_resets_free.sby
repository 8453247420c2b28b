[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL wtb_reset_sync.sv wtb_sync.sv wtb_code_sync.sv wtb_event_bridge.sv wtb_event_credit.sv --top wtb_event_credit
read_verilog -formal wtb_prop_clocks.sv wtb_event_resets_prop.sv
prep -top wtb_event_resets_prop

[files]
../rtl/wtb_reset_sync.sv
../rtl/wtb_sync.sv
../rtl/wtb_code_sync.sv
../rtl/wtb_event_bridge.sv
wtb_event_credit.sv
wtb_prop_clocks.sv
wtb_event_resets_prop.sv
