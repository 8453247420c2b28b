[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL wtb_pkg.sv wtb_commit_ctrl.sv wtb_prop_start.sv wtb_commit_away.sv wtb_commit_ctrl_prop.sv --top wtb_commit_ctrl_prop -G TIMEOUT_BOUND=1 -G TIMEOUT_W=4
prep -top wtb_commit_ctrl_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_commit_ctrl.sv
wtb_prop_start.sv
wtb_commit_away.sv
wtb_commit_ctrl_prop.sv
