# Blame statistics of the vote: detector, network check and vote in clk_ref, fed with snapshots
# and network samples of three modelled clocks
VOTE_STATS_RTL := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_snap_if.sv rtl/wtb_ref_stat_if.sv \
	rtl/wtb_net_if.sv rtl/wtb_vote_if.sv rtl/wtb_regfile.sv rtl/wtb_det_check.sv \
	rtl/wtb_detector.sv rtl/wtb_net_series.sv rtl/wtb_net_check.sv rtl/wtb_vote_admit.sv \
	rtl/wtb_vote.sv rtl/chk/wtb_det_check_chk.sv rtl/chk/wtb_detector_chk.sv \
	rtl/chk/wtb_net_check_chk.sv rtl/chk/wtb_vote_chk.sv
VOTE_STATS_SRCS := dv/unit/detector/det_tb_pkg.sv dv/unit/vote_stats/vote_stats_pkg.sv \
	dv/unit/vote_stats/tb_vote_stats.sv

# A few steps of each source, size and sign, two clk_sys steps inside a reference episode and
# two reference tails per size, and 10,000 windows of healthy sources
TESTS += vote_stats_targets
vote_stats_targets_TOP    := tb_vote_stats
vote_stats_targets_SRCS   := $(VOTE_STATS_SRCS)
vote_stats_targets_RTL    := $(VOTE_STATS_RTL)
vote_stats_targets_ARGS   := +seed=5 +test=targets +injections=24 +windows=10000
vote_stats_targets_VFLAGS := -MAKEFLAGS OPT_FAST=-O2
VOPT_RUN_TESTS += vote_stats_targets

.PHONY: vote-stats-targets vote-stats vote-band-stats
vote-stats-targets: $(BUILD_DIR)/results/vote_stats_targets.res
	@grep -h '^TARGET' $(LOGS)/vote_stats_targets.log
	@grep -q '^PASS' $< || { echo "FAIL $<: $$(cat $<)"; exit 1; }
	@! grep -h '^TARGET' $(LOGS)/vote_stats_targets.log | grep -q MISSED

# 2,000 steps and 100,000 windows, not part of make test
vote-stats:
	$(MAKE) --no-print-directory TEST_TIMEOUT=$(LONG_TIMEOUT) \
	  vote_stats_targets_ARGS="+seed=6 +test=targets +injections=2000 +windows=100000 +max_cycles=2000000000" \
	  vote-stats-targets

# Band-first runs with the band model, not part of make test: seed 8, 100 runs per source, size,
# sign and servo mode, a band of 40 ns at 300 ppm and 50 ns at 0.5%, clk_net at 125 MHz. Other
# bands and clk_net rates go in VOTE_BAND_ARGS (+band_slow_ns, +band_fast_ns, +net_mhz). The runs
# reuse the build and result file of vote_stats_targets, as vote-stats does.
VOTE_BAND_ARGS ?= +seed=8 +band_runs=100 +band_slow_ns=40 +band_fast_ns=50 +net_mhz=125
vote-band-stats:
	@$(MAKE) --no-print-directory TEST_TIMEOUT=$(LONG_TIMEOUT) \
	  vote_stats_targets_ARGS="+test=band +max_cycles=2000000000 $(VOTE_BAND_ARGS)" \
	  $(BUILD_DIR)/results/vote_stats_targets.res; \
	  grep -h '^TARGET\|^RESULT\|^INFO' $(LOGS)/vote_stats_targets.log; \
	  grep -q '^PASS' $(BUILD_DIR)/results/vote_stats_targets.res || \
	    { echo "FAIL vote-band-stats: $$(cat $(BUILD_DIR)/results/vote_stats_targets.res)"; exit 1; }
