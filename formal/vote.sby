[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL wtb_pkg.sv wtb_cfg_if.sv wtb_net_if.sv wtb_vote_if.sv wtb_ref_stat_if.sv wtb_vote_admit.sv wtb_vote.sv wtb_prop_start.sv wtb_prop_episodes.sv wtb_vote_prop.sv --top wtb_vote_prop
prep -top wtb_vote_prop

[files]
../rtl/wtb_pkg.sv
../rtl/wtb_cfg_if.sv
../rtl/wtb_net_if.sv
../rtl/wtb_vote_if.sv
../rtl/wtb_ref_stat_if.sv
../rtl/wtb_vote_admit.sv
../rtl/wtb_vote.sv
wtb_prop_start.sv
wtb_prop_episodes.sv
wtb_vote_prop.sv
