# Top-level tests, one scenario of tb_top each
#
# Every test in TESTS runs in CI. top_holdover, top_minimal_holdover and the two
# top_holdover_model runs take about 300 s and top_nominal_change about 100 s, because each needs
# 64 disciplined slots and a detector confirmation. top_sys_gap_slew and top_minimal_sys_gap_slew
# take 150 to 250 s, because each follows 31 slews of about 1 ms to their end. The others run
# under 130 s each. The runs below TESTS are outside CI.
TOP_SRCS := dv/common/wtb_osc.sv dv/common/wtb_ptp_clock.sv dv/model/wtb_model_pkg.sv \
	dv/model/wtb_model_net_pkg.sv dv/model/wtb_model_time_pkg.sv dv/model/wtb_model_servo_pkg.sv \
	dv/model/wtb_model_fo_pkg.sv dv/model/wtb_model_sec_pkg.sv \
	dv/top/wtb_apb_vif.sv dv/top/wtb_top_cov_pkg.sv \
	dv/top/wtb_top_tb_pkg.sv dv/top/wtb_top_rand_pkg.sv dv/model/wtb_fresh_model_pkg.sv \
	dv/top/wtb_top_fresh_pkg.sv dv/top/wtb_top_chk.sv dv/top/tb_top.sv
TOP_VFLAGS := -Idv/top --timescale 1ns/1ps -Wno-WIDTH -Wno-UNUSED
TOP_MINIMAL_VFLAGS := $(TOP_VFLAGS) -GEN_FRESH=0 -GEN_SELFTEST=0 -GEN_LOCKSTEP=0 -GEN_NET=0

# The shared builds of the default and the minimal tests carry most of the simulation time, so
# their C++ is optimized (VOPT_RUN)
VOPT_RUN_TESTS += top_reg_access top_minimal

# Longest runs of make test, longest first
LONG_TESTS += top_holdover top_minimal_holdover top_sys_gap_slew top_minimal_sys_gap_slew \
	top_nominal_change top_holdover_model_slow \
	top_rollback top_minimal_rollback top_holdover_model_fast top_servo_model top_fo_refreset \
	top_timeout_rollback top_discontinuity top_servo_phase top_failover_onset detector_targets \
	top_minimal_discontinuity top_flapping_primary regs_grace top_fo_predict \
	top_manual_switch_disciplined top_ref_reset_decay top_ref_reset_decay_behind top_manual_switch

# name, seed, cycle watchdog, extra build flags, scenario of tb_top if not the name,
# name prefix (top unless given)
define top_test
$(eval top_test_name := $(if $(6),$(6),top)_$(1))
TESTS += $(top_test_name)
$(top_test_name)_TOP    := tb_top
$(top_test_name)_SRCS   := $$(TOP_SRCS)
$(top_test_name)_RTL    := $$(RTL_ALL) $$(RTL_CHK)
$(top_test_name)_ARGS   := +test=$(if $(5),$(5),$(1)) +seed=$(2) +watchdog=$(3)
$(top_test_name)_VFLAGS := $$(if $(4),$(4),$$(TOP_VFLAGS))
endef

$(eval $(call top_test,reg_access,101,2000000))
$(eval $(call top_test,unlock,102,1000000))
$(eval $(call top_test,commit,103,4000000))
$(eval $(call top_test,ref_window,104,2000000))
$(eval $(call top_test,step_slew,105,8000000))
$(eval $(call top_test,time_bound,106,4000000))
$(eval $(call top_test,transient_recovery,107,40000000))
$(eval $(call top_test,ref_stall,108,8000000))
$(eval $(call top_test,sys_stall,109,8000000))
$(eval $(call top_test,sys_reset,110,8000000))
$(eval $(call top_test,ref_reset,111,20000000))
$(eval $(call top_test,clamp_decay,112,20000000))
$(eval $(call top_test,commit_fault_same_cycle,113,8000000))
$(eval $(call top_test,flapping_primary,114,40000000))
$(eval $(call top_test,manual_switch,115,60000000))
$(eval $(call top_test,random,116,20000000))
$(eval $(call top_test,sys_fault_failover,117,1000000))
$(eval $(call top_test,step_failback,118,2000000))
$(eval $(call top_test,fault_log,119,1000000))
$(eval $(call top_test,error_out,120,1000000))
$(eval $(call top_test,discontinuity,121,2000000))
$(eval $(call top_test,minimal,122,3000000,$$(TOP_MINIMAL_VFLAGS)))
$(eval $(call top_test,holdover,123,5000000))
$(eval $(call top_test,nominal_change,124,2000000))
$(eval $(call top_test,commit_random,125,1500000))
$(eval $(call top_test,sys_stall_valid,127,8000000))
$(eval $(call top_test,sys_stall_ref_reset,221,400000))
$(eval $(call top_test,sys_stall_wrap,229,800000))
$(eval $(call top_test,sys_stall_land,233,4000000))
$(eval $(call top_test,sys_fault_events,128,2000000))
$(eval $(call top_test,servo_model,129,1200000))
$(eval $(call top_test,rollback,132,1500000))
$(eval $(call top_test,servo_phase,133,1000000))
$(eval $(call top_test,failover_onset,134,2000000))
$(eval $(call top_test,commit_rules,135,3000000))
$(eval $(call top_test,random_mix,136,8000000))
$(eval $(call top_test,commit_whole,137,600000))
$(eval $(call top_test,rollback_edges,138,1000000))
$(eval $(call top_test,grace_end,139,1000000))
$(eval $(call top_test,load_deferred,153,1500000))
$(eval $(call top_test,commit_ref_reset,154,1500000))
$(eval $(call top_test,timeout_rollback,155,3000000))
$(eval $(call top_test,holdover_model_slow,151,3000000,,holdover_model))
$(eval $(call top_test,holdover_model_fast,152,3000000,,holdover_model))
top_holdover_model_fast_ARGS += +fault=fast
$(eval $(call top_test,interp_clamp,137,4000000))
$(eval $(call top_test,failover_states,138,8000000))
$(eval $(call top_test,interp_wrap,147,1000000))
$(eval $(call top_test,fo_predict,161,3000000))
$(eval $(call top_test,fo_flap,162,3000000))
$(eval $(call top_test,fo_both,163,2000000))
$(eval $(call top_test,fo_refreset,164,4000000))
$(eval $(call top_test,sys_reset_failover,165,1500000))
$(eval $(call top_test,sys_reset_cfg,234,2000000))
$(eval $(call top_test,sys_fault_switch,227,1500000))
$(eval $(call top_test,rollback_missed,228,1000000))
$(eval $(call top_test,commit_both_bad_failover,229,1000000))
$(eval $(call top_test,ref_reset_decay,166,800000))
$(eval $(call top_test,ref_reset_decay_behind,169,800000,,ref_reset_decay))
top_ref_reset_decay_behind_ARGS += +behind
$(eval $(call top_test,manual_switch_disciplined,167,1000000))
$(eval $(call top_test,ref_window_stall,168,200000))
$(eval $(call top_test,ref_window_setup_stall,170,200000,,ref_window_stall))
top_ref_window_setup_stall_ARGS += +setup_stop
$(eval $(call top_test,net_random,171,6000000))

# The core tests again on the minimal build, so that both shipped builds are tested
$(eval $(call top_test,minimal_sys_reset,140,8000000,$$(TOP_MINIMAL_VFLAGS),sys_reset))
$(eval $(call top_test,minimal_ref_reset,141,20000000,$$(TOP_MINIMAL_VFLAGS),ref_reset))
$(eval $(call top_test,minimal_commit,142,4000000,$$(TOP_MINIMAL_VFLAGS),commit))
$(eval $(call top_test,minimal_discontinuity,143,2000000,$$(TOP_MINIMAL_VFLAGS),discontinuity))
$(eval $(call top_test,minimal_holdover,144,5000000,$$(TOP_MINIMAL_VFLAGS),holdover))
$(eval $(call top_test,minimal_random,145,20000000,$$(TOP_MINIMAL_VFLAGS),random))
$(eval $(call top_test,minimal_rollback,146,1500000,$$(TOP_MINIMAL_VFLAGS),rollback))
$(eval $(call top_test,minimal_sys_reset_cfg,235,2000000,$$(TOP_MINIMAL_VFLAGS),sys_reset_cfg))
$(eval $(call top_test,lockout_ref_fast,229,2500000,$$(TOP_MINIMAL_VFLAGS)))

$(eval $(call top_test,fresh_limits,201,400000))
$(eval $(call top_test,fresh_heartbeat,202,400000))
$(eval $(call top_test,fresh_random,203,600000))
$(eval $(call top_test,fresh_reconfig,205,800000))
$(eval $(call top_test,fresh_timebase,206,400000))
$(eval $(call top_test,fresh_resets,207,400000))
$(eval $(call top_test,fresh_failover,208,400000))
$(eval $(call top_test,fresh_late_loosen,221,400000))
$(eval $(call top_test,opt_minimal,211,1500000,$$(TOP_MINIMAL_VFLAGS)))
$(eval $(call top_test,selftest_rule,216,400000))
$(eval $(call top_test,cov_held,219,1000000))
$(eval $(call top_test,cov_bus,217,3000000))
$(eval $(call top_test,cov_op_resets,220,2000000))
$(eval $(call top_test,cov_states,218,2000000))
$(eval $(call top_test,cov_decay,225,600000))
$(eval $(call top_test,decay_slew,225,600000,,cov_decay))
top_decay_slew_ARGS += +slew_ns=20
$(eval $(call top_test,cov_checks,224,1000000))
$(eval $(call top_test,ref_timeout,225,400000))
$(eval $(call top_test,ref_timeout_zero,227,400000))
$(eval $(call top_test,lost_flag_clear,226,400000))
$(eval $(call top_test,lost_clear_stall,227,400000))

# Secondary reseed after a clk_ref loss next to a clk_sys stall
$(eval $(call top_test,seed_sys_ref,331,1500000))
$(eval $(call top_test,minimal_seed_sys_ref,332,1500000,$$(TOP_MINIMAL_VFLAGS),seed_sys_ref))
$(eval $(call top_test,seed_ref_sys,333,1000000))
$(eval $(call top_test,seed_step,334,1000000))

# Step written during a clk_ref stall, at every phase of the snapshot period
$(eval $(call top_test,stall_step,351,600000))
$(eval $(call top_test,minimal_stall_step,352,600000,$$(TOP_MINIMAL_VFLAGS),stall_step))

# A step next to the first seed after a clk_ref reset and to a reseed that waits
$(eval $(call top_test,ref_reset_step,361,1500000))
$(eval $(call top_test,minimal_ref_reset_step,362,1500000,$$(TOP_MINIMAL_VFLAGS),ref_reset_step))
$(eval $(call top_test,stall_step_wait,363,1500000))

# Step or slew whose apply tick falls into a clk_sys gap of one to five clk_ref edges
$(eval $(call top_test,sys_gap_step,364,400000))
$(eval $(call top_test,sys_gap_slew,365,10000000))
$(eval $(call top_test,minimal_sys_gap_step,366,400000,$$(TOP_MINIMAL_VFLAGS),sys_gap_step))
$(eval $(call top_test,minimal_sys_gap_slew,367,10000000,$$(TOP_MINIMAL_VFLAGS),sys_gap_slew))

# The step cases with a reload, with the first pair after it due within 16 plus 4 ticks
$(eval $(call top_test,sys_gap_pair,368,400000))

# Holdover correction whose tick falls into a clk_sys gap of one, two or four clk_ref edges
$(eval $(call top_test,sys_gap_corr,370,2500000))
$(eval $(call top_test,minimal_sys_gap_corr,371,2500000,$$(TOP_MINIMAL_VFLAGS),sys_gap_corr))

# Operations written in the first cycles after a clk_sys reset, a step and a slew
$(eval $(call top_test,sys_reset_op,375,2000000))
$(eval $(call top_test,sys_reset_op_slew,376,2000000,,sys_reset_op))
top_sys_reset_op_slew_ARGS += +slew

# clk_sys gaps over two clk_ref edges at snapshot ticks and slot boundaries, with and without an
# operation in flight
$(eval $(call top_test,sys_gap_snap,377,1500000))

# A step in flight when clk_ref is reset, with and without a clk_sys gap over its apply tick
$(eval $(call top_test,ref_reset_op,378,2000000))

# Tests that force signals inside the design are built with the force points, in a build of their
# own, and are left out of the coverage run of the top-level tests
TOP_FORCE_VFLAGS := $(TOP_VFLAGS) +define+OPTV_FORCES +define+OPTV_LOCKSTEP_NAMES

$(eval $(call top_test,selftest_stuck_det,209,1500000,$$(TOP_FORCE_VFLAGS),,force))
$(eval $(call top_test,selftest_stuck_xc,210,1500000,$$(TOP_FORCE_VFLAGS),,force))
$(eval $(call top_test,selftest_calm,221,1500000,$$(TOP_FORCE_VFLAGS),,force))
$(eval $(call top_test,selftest_answer_det,222,3000000,$$(TOP_FORCE_VFLAGS),,force))
$(eval $(call top_test,selftest_answer_xc,223,3000000,$$(TOP_FORCE_VFLAGS),,force))
$(eval $(call top_test,lockstep_fo_main,212,400000,$$(TOP_FORCE_VFLAGS),,force))
$(eval $(call top_test,lockstep_fo_copy,213,400000,$$(TOP_FORCE_VFLAGS),,force))
$(eval $(call top_test,lockstep_fault_main,214,400000,$$(TOP_FORCE_VFLAGS),,force))
$(eval $(call top_test,lockstep_fault_copy,215,400000,$$(TOP_FORCE_VFLAGS),,force))

# Longer run of commit_random, 1,000 commits against the requirement of at most one false fault
# per 1,000. It takes about 3 minutes of processor time, so it is run by hand and is not in TESTS, make test or CI.
# The runs outside CI get a wall-clock limit of 3 hours, because a shared machine can slow them
# down several times.
LONG_TIMEOUT ?= 10800
COMMIT_RANDOM_LONG_ARGS := +test=commit_random +seed=126 +watchdog=20000000 +commits=1000

.PHONY: top_commit_random_long
top_commit_random_long:
	@$(MAKE) --no-print-directory $(BUILD_DIR)/$(top_commit_random_BUILD)/build.status
	@mkdir -p $(RESULTS) $(LOGS) $(COV_DIR)
	@if [ "$$(cat $(BUILD_DIR)/$(top_commit_random_BUILD)/build.status)" != ok ]; then \
	  cat $(BUILD_DIR)/$(top_commit_random_BUILD)/build.status; exit 1; \
	fi
	@echo "run   top_commit_random_long"
	@rc=0; timeout -k 10 $(LONG_TIMEOUT) $(BUILD_DIR)/$(top_commit_random_BUILD)/sim $(VRUN_FLAGS) \
	  $(call cov_run_flags,,top_commit_random_long) $(COMMIT_RANDOM_LONG_ARGS) > $(LOGS)/top_commit_random_long.log 2>&1 || rc=$$?; \
	$(call verdict,$(LOGS)/top_commit_random_long.log,rc) > $(RESULTS)/top_commit_random_long.res
	@cat $(RESULTS)/top_commit_random_long.res
	@grep -q '^PASS' $(RESULTS)/top_commit_random_long.res

# Coverage
#
# The builds of the tests below are instrumented in make test, and every run writes its own data
# file into COV_DIR. make coverage merges the data of the runs that exist and reports the line
# and branch figures of rtl/ and the cover points hit. Branch points are Verilator's own, one per
# if, else and case arm, taken from the same line coverage. The bound checkers under rtl/chk/ are
# not counted, because they are testbench code and are not part of the design's file list. The
# tests that force signals inside the design stay out, because a forced net is covered by the
# force and not by the design's own inputs. top_sys_fault_events and top_sys_fault_switch are the
# exception: they force the clk_sys integrity mismatch for one cycle on the plain build, so they
# are in the run and reach fault 10.
#
# The top-level tests reach the freshness monitors, the self-test, the lockstep copies, the
# event crossing, the register unit, the detector, the lost-clock check and the servo least, so
# the unit tests of those units are added, except the register tests that force a net and the
# one on the minimal build. The unit tests of the network bridge, the network checks and the
# vote are added too, but not the statistics bench. Every failover unit test is added as well, because only
# failover_wrap and failover_gap_clip reach the carry into the top segment and the clipped
# switch gap of the output stage.
# A failing test's data is not merged, and a known failing test does not fail the step. A passing
# run without its data file fails it, and so does a test that has not run, unless COV_PARTIAL=1
# asks for the report of a subset.
COV_UNIT_TESTS ?= $(filter fresh_% lockstep_% selftest bridges_events failover_%,$(TESTS)) \
	$(filter-out regs_map_minimal regs_integrity regs_refwin_reset,$(filter regs_% detector_% \
	lost_ref servo_%,$(TESTS))) \
	$(filter-out vote_stats_%,$(filter net_bridge_% net_check_% vote_%,$(TESTS)))
COV_TESTS      ?= $(filter-out top_formal_sva_% top_net_phase_fault,$(filter top_%,$(TESTS))) $(COV_UNIT_TESTS)
COV_SECTIONS   := FILES LINE BRANCH COVER MISSED
COV_PARTIAL    ?= 0

.PHONY: coverage
coverage:
	@status=0; merged=""; ran=0; \
	for t in $(COV_TESTS); do \
	  if [ ! -f $(RESULTS)/$$t.res ]; then printf '%-36s %s\n' $$t "not run"; \
	    [ $(COV_PARTIAL) = 1 ] || status=1; continue; fi; \
	  ran=$$((ran + 1)); r=$$(cat $(RESULTS)/$$t.res); \
	  case "$$r" in \
	    PASS*) printf '%-36s %s\n' $$t "$$r"; \
	      if [ -s $(COV_DIR)/$$t.dat ]; then merged="$$merged $(COV_DIR)/$$t.dat"; \
	      else echo "ERROR: $$t ran but wrote no coverage data (built with COVERAGE=0?)" >&2; status=1; fi ;; \
	    *) if echo " $(KNOWN_FAIL) " | grep -q " $$t "; then \
	         printf '%-36s %s, known failing, not merged\n' $$t "$$r"; \
	       else printf '%-36s %s, not merged\n' $$t "$$r"; status=1; fi ;; \
	  esac; \
	done; \
	[ -n "$$merged" ] || { echo "ERROR: no coverage data to merge, run make test first" >&2; exit 1; }; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$merged || status=1; \
	verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat || status=1; \
	rm -rf $(COV_DIR)/annotated; \
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log 2>&1 || status=1; \
	echo "coverage of $$(echo $$merged | wc -w) of $(words $(COV_TESTS)) tests ($$ran run), merged in $(COV_DIR)/merged.dat"; \
	dv/top/cov_report.py $(COV_DIR)/merged.dat --file-list $(RTL_F) --exclusions dv/top/cov_exclusions.tsv \
	  --known-missed dv/top/cov_known_missed.tsv --sources $(TOP_SRCS) > $(COV_DIR)/report.txt || status=1; \
	cat $(COV_DIR)/report.txt; \
	for section in $(COV_SECTIONS); do \
	  grep -q "^$$section " $(COV_DIR)/report.txt || { echo "ERROR: report section $$section is missing" >&2; status=1; }; \
	done; \
	exit $$status

# Runs of a top-level scenario outside CI, on the shared build of the default tests. The
# targets name BUILD_DIR itself, because RESULTS is set after this file is read.
# $(1) run name, $(2) plusargs
define top_long_run
$(BUILD_DIR)/results/$(1).res: FORCE
	@$$(MAKE) --no-print-directory $$(BUILD_DIR)/$$(top_rollback_BUILD)/build.status
	@mkdir -p $$(RESULTS) $$(LOGS) $$(COV_DIR)
	@if [ "$$$$(cat $$(BUILD_DIR)/$$(top_rollback_BUILD)/build.status)" = ok ]; then \
	  echo "run   $(1)"; \
	  rc=0; timeout -k 10 $$(LONG_TIMEOUT) $$(BUILD_DIR)/$$(top_rollback_BUILD)/sim $$(VRUN_FLAGS) \
	    $$(call cov_run_flags,,$(1)) $(2) \
	    > $$(LOGS)/$(1).log 2>&1 || rc=$$$$?; \
	  $$(call verdict,$$(LOGS)/$(1).log,rc) > $$@; \
	else \
	  cat $$(BUILD_DIR)/$$(top_rollback_BUILD)/build.status > $$@; \
	fi
endef

# Failover latency and discontinuity at random onsets over many seeds, reported as worst case.
# About 15 s of processor time a seed, run by hand and not part of make test or CI.
ONSET_SEEDS ?= $(shell seq 301 316)
$(foreach seed,$(ONSET_SEEDS),$(eval $(call top_long_run,failover_onset.seed$(seed),+test=failover_onset +seed=$(seed) +watchdog=2000000)))

.PHONY: top-failover-seeds
top-failover-seeds: $(ONSET_SEEDS:%=$(BUILD_DIR)/results/failover_onset.seed%.res)
	@status=0; worst_cycles=-1; worst_ns=-1; \
	for s in $(ONSET_SEEDS); do \
	  r=$$(cat $(RESULTS)/failover_onset.seed$$s.res); \
	  case "$$r" in PASS*) ;; *) status=1 ;; esac; \
	  cycles=$$(sed -n 's/^TARGET failover_cycles \([-0-9]*\).*/\1/p' $(LOGS)/failover_onset.seed$$s.log); \
	  ns=$$(sed -n 's/^TARGET discontinuity_ns \([0-9.]*\).*/\1/p' $(LOGS)/failover_onset.seed$$s.log); \
	  onset=$$(sed -n 's/^onset: //p' $(LOGS)/failover_onset.seed$$s.log); \
	  if [ -z "$$cycles" ] || [ -z "$$ns" ]; then echo "seed $$s: no figure in the log" >&2; status=1; continue; fi; \
	  printf 'seed %-5s %-9s %3s cycles %8s ns  %s\n' $$s "$${r%% *}" "$$cycles" "$$ns" "$$onset"; \
	  [ "$$cycles" -gt "$$worst_cycles" ] && worst_cycles=$$cycles; \
	  worst_ns=$$(echo "$$ns $$worst_ns" | awk '{ print ($$1 > $$2) ? $$1 : $$2 }'); \
	done; \
	echo "worst over $(words $(ONSET_SEEDS)) seeds: failover $$worst_cycles clk_sys cycles (limit 32), discontinuity $$worst_ns ns (limit 40)"; \
	exit $$status

# Holdover rate against the crystal at nominal clocks and at +50 ppm, outside CI (several minutes
# each). The figure is the TARGET line of each log.
HOLDOVER_BASES := 0 50
$(foreach base,$(HOLDOVER_BASES),$(eval $(call top_long_run,holdover_rate.base$(base),+test=holdover_rate +seed=150 +base=$(base) +watchdog=6000000)))

# A slew across clk_sys stalls of 300 ns to 40 us at two slew rates, with the servo off, run by
# hand. The log gives XC_OFFSET after both timers have ended each slew.
$(eval $(call top_long_run,slew_stall,+test=slew_stall +seed=379 +watchdog=3000000))

.PHONY: top-slew-stall
top-slew-stall: $(BUILD_DIR)/results/slew_stall.res
	@cat $<
	@grep 'slew stall case' $(LOGS)/slew_stall.log
	@grep -q '^PASS' $<

.PHONY: top-holdover-rate
top-holdover-rate: $(HOLDOVER_BASES:%=$(BUILD_DIR)/results/holdover_rate.base%.res)
	@status=0; \
	for b in $(HOLDOVER_BASES); do \
	  r=$$(cat $(RESULTS)/holdover_rate.base$$b.res); \
	  case "$$r" in PASS*) ;; *) status=1 ;; esac; \
	  line=$$(grep '^TARGET holdover_rate_error_ppm' $(LOGS)/holdover_rate.base$$b.log); \
	  [ -n "$$line" ] || { echo "base $$b ppm: no figure in the log" >&2; status=1; }; \
	  echo "base $$b ppm: $$r: $$line"; \
	done; \
	exit $$status

# Any top-level scenario over more seeds, by hand: make top-seeds SEED_TEST=random_mix SEEDS='1 2 3'
SEED_TEST ?= random_mix
SEEDS     ?= $(shell seq 1001 1008)
$(foreach seed,$(SEEDS),$(eval $(call top_long_run,seeds.$(SEED_TEST).$(seed),+test=$(SEED_TEST) +seed=$(seed) +watchdog=40000000)))

.PHONY: top-seeds
top-seeds: $(SEEDS:%=$(BUILD_DIR)/results/seeds.$(SEED_TEST).%.res)
	@status=0; \
	for s in $(SEEDS); do \
	  r=$$(cat $(RESULTS)/seeds.$(SEED_TEST).$$s.res); \
	  printf '%s seed %-6s %s\n' $(SEED_TEST) $$s "$$r"; \
	  case "$$r" in PASS*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status
# Two copies of the top on one stimulus, the self-test on in one of them: outputs compared every cycle
TESTS += selftest_pair
selftest_pair_TOP    := tb_selftest_pair
selftest_pair_SRCS   := dv/common/wtb_osc.sv dv/model/wtb_model_pkg.sv dv/top/tb_selftest_pair.sv
selftest_pair_RTL    := $(RTL_ALL) $(RTL_CHK)
selftest_pair_ARGS   := +seed=204 +watchdog=2000000
selftest_pair_VFLAGS := $(TOP_VFLAGS)

# A few top-level tests again in the second simulator, with the design started from a random
# two-state state instead of X, drawn from the test's own seed. They are part of sim-alt. The
# targets name BUILD_DIR itself, because RESULTS is set after this file is read.
ALT_RANDOM_START ?= top_reg_access top_unlock top_commit top_sys_reset top_ref_reset \
	top_minimal_sys_reset top_fresh_resets
ALT_RANDOM_RUNS  := $(ALT_RANDOM_START:%=random_start.%)

$(BUILD_DIR)/results/random_start.%.alt: FORCE
	$(call known_test,$*)
	@mkdir -p $(BUILD_DIR)/results $(BUILD_DIR)/logs
	@echo "alt   random_start.$*"
	@rc=0; timeout -k 10 $(TEST_TIMEOUT) $(call alt_sim,$($*_TOP),$($*_RTL) $($*_SRCS),$(filter -G% -D% \
	  +define+%,$($*_VFLAGS)) $($*_ARGS) $(call alt_sim_random_start,$(patsubst +seed=%,%,$(filter \
	  +seed=%,$($*_ARGS))),wtb_top),$(BUILD_DIR)/alt/random_start.$*) \
	  > $(BUILD_DIR)/logs/random_start.$*.alt.log 2>&1 || rc=$$?; \
	$(call verdict,$(BUILD_DIR)/logs/random_start.$*.alt.log,rc) > $@
include dv/top/net_tests.mk
include dv/top/commit_net.mk
