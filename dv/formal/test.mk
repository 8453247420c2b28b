# The concurrent assertions of the proofs, bound into the units, in top-level scenarios: a
# clk_sys fault with failover, a detector failover that reaches the controller in the tick
# bundle, rollbacks, LKG updates and a commit timeout, and four with the network source
# admitted for the vote and the network samples (a failover, clk_ref resets and stalls,
# clk_net at both ends of its range, and clk_net resets). All share one build.
# name, scenario of tb_top, seed, cycle watchdog
define formal_sva_test
TESTS += top_formal_sva_$(1)
top_formal_sva_$(1)_TOP    := tb_top
top_formal_sva_$(1)_SRCS    = $$(TOP_SRCS) formal/wtb_commit_away.sv formal/wtb_prop_seen.sv \
	formal/wtb_prop_distrust.sv formal/wtb_prop_episodes.sv dv/formal/wtb_formal_sva.sv \
	dv/formal/wtb_net_sva.sv
top_formal_sva_$(1)_RTL     = $$(RTL_ALL) $$(RTL_CHK)
top_formal_sva_$(1)_ARGS   := +test=$(2) +seed=$(3) +watchdog=$(4)
top_formal_sva_$(1)_VFLAGS  = $$(TOP_VFLAGS)
endef

$(eval $(call formal_sva_test,sys_fault,sys_fault_failover,117,1000000))
$(eval $(call formal_sva_test,detector,discontinuity,121,2000000))
$(eval $(call formal_sva_test,rollback,rollback_edges,138,1000000))
$(eval $(call formal_sva_test,net,net_failover,319,4000000))
$(eval $(call formal_sva_test,net_ref_reset,net_v3_ref_reset_stall,305,4000000))
$(eval $(call formal_sva_test,net_clock,net_v6_net_clock,308,6000000))
$(eval $(call formal_sva_test,net_reset,net_reset_stop,318,3000000))
