[options]
mode bmc
depth 40
multiclock on

[engines]
smtbmc yices

[script]
read_slang -D FORMAL wtb_sync.sv wtb_code_sync.sv wtb_event_bridge.sv wtb_event_bridge_prop.sv --top wtb_event_bridge_prop
prep -top wtb_event_bridge_prop

[files]
../rtl/wtb_sync.sv
../rtl/wtb_code_sync.sv
../rtl/wtb_event_bridge.sv
wtb_event_bridge_prop.sv
