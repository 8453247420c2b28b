# Vote tests, one directed case of tb_vote each and random traffic on two seeds
VOTE_RTL  := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_net_if.sv rtl/wtb_vote_if.sv \
	rtl/wtb_ref_stat_if.sv rtl/wtb_vote_admit.sv rtl/wtb_vote.sv rtl/chk/wtb_vote_chk.sv
VOTE_SRCS := dv/common/wtb_seed_pkg.sv dv/unit/vote/vote_model_pkg.sv dv/unit/vote/tb_vote.sv
VOTE_CASES := det_blame band blame_held blame_move admission net_events exclusion load_cycle reload counts \
	excursion random

define vote_test
TESTS += vote_$(1)
vote_$(1)_TOP    := tb_vote
vote_$(1)_SRCS   := $$(VOTE_SRCS)
vote_$(1)_RTL    := $$(VOTE_RTL)
vote_$(1)_ARGS   := +test=$(2) +seed=$(3)
vote_$(1)_VFLAGS := --timescale 1ns/1ps
endef

$(foreach t,$(VOTE_CASES),$(eval $(call vote_test,$(t),$(t),1)))
$(eval $(call vote_test,random_2,random,2))
