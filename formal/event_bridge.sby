[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 80
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL wtb_sync.sv wtb_code_sync.sv wtb_event_bridge.sv wtb_event_bridge_prop.sv --top wtb_event_bridge_prop
prep -top wtb_event_bridge_prop

[files]
../rtl/wtb_sync.sv
../rtl/wtb_code_sync.sv
../rtl/wtb_event_bridge.sv
wtb_event_bridge_prop.sv
