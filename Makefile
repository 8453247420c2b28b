# Build and checks of wildebeest-tbm
# The team tools are called through tools/tools.mk

BUILD_DIR ?= build
TOP       ?= wtb_top
RTL_F     := rtl/wtb.f
CHK_F     := rtl/wtb_chk.f

# File lists, paths relative to the repository root
read_list = $(filter %.sv %.svh %.v,$(shell sed -e 's://.*$$::' $(1) 2>/dev/null))
RTL_ALL := $(call read_list,$(RTL_F))
RTL_CHK := $(call read_list,$(CHK_F))

# Shipped builds
BUILDS         := default minimal
PARAMS_default := -GEN_FRESH=1 -GEN_SELFTEST=1 -GEN_LOCKSTEP=1 -GEN_NET=1
PARAMS_minimal := -GEN_FRESH=0 -GEN_SELFTEST=0 -GEN_LOCKSTEP=0 -GEN_NET=0

# Clocks that registers of each build run on (the minimal build leaves the clk_net logic out)
CLOCKS_default := clk_sys clk_ref clk_net
CLOCKS_minimal := clk_sys clk_ref

VERILATOR    ?= verilator
SLANG        ?= slang
VJOBS        ?= 2
# Wall-clock limit of one run, a guard against a hung process. The cycle watchdog of each test
# is its real bound. Coverage counting makes a run take up to four times as long.
TEST_TIMEOUT ?= 3000
# The C++ compiler runs unoptimized, because some generated files take minutes at -Os
# while most simulations are short. The builds of the tests in VOPT_RUN_TESTS carry most of
# the simulation time of make test, so their per-cycle code and the simulator's library are
# compiled at VOPT_RUN instead. Their set-up code, which runs once, stays at VOPT.
VOPT           ?= -O0
VOPT_RUN       ?= -O2
VOPT_RUN_TESTS ?=
# $(1) build
vopt_of      = $(if $(filter $(1),$(foreach t,$(VOPT_RUN_TESTS),$($(t)_BUILD))),$(VOPT_RUN),$(VOPT))
vbuild_flags = --binary --timing --assert -Wno-fatal -j $(VJOBS) --x-initial unique \
	-MAKEFLAGS "OPT_FAST=$(call vopt_of,$(1)) OPT_SLOW=$(VOPT) OPT_GLOBAL=$(call vopt_of,$(1))" \
	$(if $(filter-out $(VOPT),$(call vopt_of,$(1))),-MAKEFLAGS "-f $(abspath dv/top/verilated_opt.mk)")
# Compiler cache of the simulation builds. A mutant's build differs from the design's in the
# objects of one module, so the mutant step takes most of its objects from the cache.
CCACHE ?= $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE),)
export OBJCACHE       := $(CCACHE)
export CCACHE_DIR     ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR ?= $(abspath $(BUILD_DIR))
endif
# Registers start random, so a missing reset shows up in simulation
VRUN_FLAGS   := +verilator+rand+reset+2 +verilator+seed+1

# Coverage instrumentation of the test builds
# The builds of the tests that make coverage merges (COV_TESTS) get line and user coverage, and
# each run writes its own data file, so the coverage step only merges (make COVERAGE=1 test
# coverage). CI builds with coverage. By hand the builds are plain unless COVERAGE=1 is given.
COVERAGE  ?= 0
COV_DIR   := $(BUILD_DIR)/coverage
COV_FLAGS := --coverage-line --coverage-user
cov_builds = $(if $(filter 1,$(COVERAGE)),$(sort $(foreach t,$(COV_TESTS),$($(t)_BUILD))))
# $(1) build, $(2) run name
cov_build_flags = $(if $(filter $(1),$(cov_builds)),$(COV_FLAGS))
cov_run_flags   = +verilator+coverage+file+$(COV_DIR)/$(2).dat

# make ci CI_EXTRA=... adds further steps. The mutant step comes after the test step, because
# it takes the runs of the unchanged design from there.
CI_STEPS    ?= lint elab formal test coverage mutants sim-alt
CI_EXTRA    ?=
CI_COVERAGE ?= 1
.DEFAULT_GOAL := ci

TESTS :=
LONG_TESTS :=
KNOWN_FAIL :=
KNOWN_FAIL_ALT :=
include tools/tools.mk
include $(wildcard dv/*/*/test.mk dv/*/test.mk)
-include dv/known_fail.mk
TESTS := $(sort $(TESTS))
# The longest runs start first under make -j, so that none of them is left for the end
TESTS_BY_LENGTH := $(filter $(TESTS),$(LONG_TESTS)) $(filter-out $(LONG_TESTS),$(TESTS))

RESULTS := $(BUILD_DIR)/results
LOGS    := $(BUILD_DIR)/logs

.PHONY: ci lint elab formal test sim-alt sim-alt-all mutants mutants-draw clean tools-check rtl-check FORCE
# Each step prints its wall time and the processor time of its processes
ci:
	@mkdir -p $(BUILD_DIR); \
	status=0; tested=0; \
	for step in $(CI_STEPS) $(CI_EXTRA); do \
	  echo "== $$step"; \
	  times > $(BUILD_DIR)/ci_times.before; start=$$(date +%s); \
	  base=""; [ $$tested = 1 ] && base=MUTANT_BASE_RESULTS=$(abspath $(RESULTS)); \
	  $(MAKE) --no-print-directory COVERAGE=$(CI_COVERAGE) $$base $$step || status=1; \
	  [ $$step = test ] && tested=1; \
	  times > $(BUILD_DIR)/ci_times.after; \
	  awk -v step=$$step -v wall=$$(( $$(date +%s) - start )) \
	    'function sec(t) { split(t, p, "m"); return p[1] * 60 + p[2] } \
	     FNR == 2 { cpu[FILENAME] = sec($$1) + sec($$2) } \
	     END { printf "== %s: %.1f min wall, %.1f min processor\n", step, wall / 60, \
	           (cpu[ARGV[2]] - cpu[ARGV[1]]) / 60 }' $(BUILD_DIR)/ci_times.before $(BUILD_DIR)/ci_times.after; \
	done; \
	exit $$status

tools-check:
	@for tool in $(VERILATOR) $(SLANG) $(SBY) $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "ERROR: $$tool is not on PATH" >&2; exit 1; }; \
	  printf '%-10s ' $$tool; $$tool --version | head -n 1; \
	done

rtl-check:
	@test -s $(RTL_F) || { echo "ERROR: $(RTL_F) is missing or empty, the design cannot be checked" >&2; exit 1; }
	@test -n "$(RTL_ALL)" || { echo "ERROR: $(RTL_F) names no source file" >&2; exit 1; }
	@grep -qw "module $(TOP)" $(RTL_ALL) || { echo "ERROR: no file of $(RTL_F) defines module $(TOP)" >&2; exit 1; }

# Lint
lint: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))

lint-verilator-%: rtl-check
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(PARAMS_$*) lint/verilator.vlt -f $(RTL_F)

lint-slang-%: rtl-check
	$(SLANG) --quiet -Werror --top $(TOP) $(PARAMS_$*) -f $(RTL_F)

# Elaboration check by the synthesis tool
elab: $(foreach b,$(BUILDS),elab-$(b))

elab-%: rtl-check
	$(call elab_check,$(TOP),$(PARAMS_$*),$(RTL_F))

# Proofs: every task of every formal/*.sby must end in PASS; an error or an undecided run
# fails. A cover task passes only when each cover statement is reached.
SBY      ?= sby
# The longest proofs start first
PROOFS_LONG := net_resets event_resets event_resets_free cfg_sets fault_core fault_unit event_bridge
PROOFS   := $(basename $(notdir $(wildcard formal/*.sby)))
PROOFS   := $(filter $(PROOFS),$(PROOFS_LONG)) $(filter-out $(PROOFS_LONG),$(PROOFS))

formal: $(PROOFS:%=$(RESULTS)/%.proof)
	$(call summary,$(PROOFS),proof,proof,$(KNOWN_FAIL))

$(RESULTS)/%.proof: formal/%.sby FORCE
	@mkdir -p $(RESULTS) $(LOGS) $(BUILD_DIR)/formal
	@echo "prove $*"
	@rc=0; (cd formal && timeout -k 10 $(TEST_TIMEOUT) $(SBY) -f $*.sby --prefix $(abspath $(BUILD_DIR))/formal/$*) \
	  > $(LOGS)/$*.proof.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $(LOGS)/$*.proof.log \
	    && ! grep 'DONE (' $(LOGS)/$*.proof.log | grep -qv 'DONE (PASS'; then echo PASS > $@; \
	else echo "FAIL exit $$rc, see $(LOGS)/$*.proof.log" > $@; fi

# Tests
#
# verdict: exit 0, a line starting TEST PASSED, and no error line in the log
# $(1) log file, $(2) shell variable with the exit code
verdict = if [ $$$(2) -eq 124 ] || [ $$$(2) -eq 137 ]; then echo "FAIL timeout"; \
	elif [ $$$(2) -ne 0 ]; then echo "FAIL exit $$$(2)"; \
	elif grep -qE '%Error|ASSERTION FAILED|TEST FAILED' $(1); then echo "FAIL error in log"; \
	elif ! grep -q '^TEST PASSED' $(1); then echo "FAIL no TEST PASSED line"; \
	else echo PASS; fi

known_test = $(if $(filter $(1),$(TESTS)),,$(error $(1) is not a registered test))

# Tests with the same top, sources and flags share one build, named after the first of them
$(foreach t,$(TESTS),$(eval build_key := \
  $(firstword $(shell echo '$($(t)_TOP) $($(t)_VFLAGS) $($(t)_RTL) $($(t)_SRCS)' | md5sum))) \
  $(eval builder_$(build_key) ?= $(t)) \
  $(eval $(t)_BUILD := $(builder_$(build_key))))

$(BUILD_DIR)/%/build.status: FORCE
	@mkdir -p $(BUILD_DIR)/$* $(LOGS)
	@echo "build $*$(if $(call cov_build_flags,$*), with coverage)"
	@if $(VERILATOR) $(call vbuild_flags,$*) $(call cov_build_flags,$*) --top-module $($*_TOP) -Mdir $(BUILD_DIR)/$* -o sim \
	    $($*_VFLAGS) $($*_RTL) $($*_SRCS) > $(LOGS)/$*.build.log 2>&1; then \
	  echo ok > $@; \
	else \
	  echo "FAIL build (see $(LOGS)/$*.build.log)" > $@; \
	fi

.SECONDEXPANSION:
$(RESULTS)/%.res: $$(BUILD_DIR)/$$($$*_BUILD)/build.status FORCE
	$(call known_test,$*)
	@mkdir -p $(RESULTS) $(COV_DIR)
	@rm -f $(COV_DIR)/$*.dat
	@if [ "$$(cat $<)" = ok ]; then \
	  echo "run   $*"; \
	  rc=0; timeout -k 10 $(TEST_TIMEOUT) $(BUILD_DIR)/$($*_BUILD)/sim $(VRUN_FLAGS) $(call cov_run_flags,,$*) \
	    $($*_ARGS) > $(LOGS)/$*.log 2>&1 || rc=$$?; \
	  $(call verdict,$(LOGS)/$*.log,rc) > $@; \
	else \
	  cat $< > $@; \
	fi

# $(1) tests, $(2) result suffix, $(3) name of the run, $(4) tests known to fail in that run
define summary
	@pass=0; fail=0; known=0; \
	for t in $(1); do \
	  r=$$(cat $(RESULTS)/$$t.$(2) 2>/dev/null || echo "FAIL no result"); \
	  case "$$r" in \
	    PASS*) pass=$$((pass + 1)); s=PASS; \
	       if echo " $(4) " | grep -q " $$t "; then r="$$r, listed as known failing"; fi ;; \
	    *) if echo " $(4) " | grep -q " $$t "; then known=$$((known + 1)); s=KNOWN-FAIL; \
	       else fail=$$((fail + 1)); s=FAIL; fi ;; \
	  esac; \
	  printf '%-36s %-10s %s\n' "$$t" "$$s" "$$r"; \
	done; \
	if [ -z "$(strip $(1))" ]; then echo "ERROR: no $(3) registered" >&2; fi; \
	if [ $$known -gt 0 ]; then echo "known failing: $$known (see doc/known_issues.rst)"; fi; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$((pass + known)) -gt 0 ]
endef

test: $(TESTS_BY_LENGTH:%=$(RESULTS)/%.res)
	$(call summary,$(TESTS),res,test,$(KNOWN_FAIL))

test-%: $(RESULTS)/%.res
	@cat $<
	@grep -q '^PASS' $<

# Second simulator
# CI runs the concurrent assertions of the proofs (SIM_ALT_SVA) and the random-start runs.
# sim-alt-all repeats every top-level test there as well, outside CI.
SIM_ALT_SVA       ?= $(filter top_formal_sva_%,$(TESTS))
SIM_ALT_TESTS     ?= $(SIM_ALT_SVA) $(ALT_RANDOM_RUNS)
SIM_ALT_ALL_TESTS ?= $(foreach t,$(TESTS),$(if $(filter dv/top/%,$($(t)_SRCS)),$(t))) $(ALT_RANDOM_RUNS)

$(RESULTS)/%.alt: FORCE
	$(call known_test,$*)
	@mkdir -p $(RESULTS) $(LOGS)
	@echo "alt   $*"
	@rc=0; timeout -k 10 $(TEST_TIMEOUT) $(call alt_sim,$($*_TOP),$($*_RTL) $($*_SRCS),$(filter -G% -D% +define+%,$($*_VFLAGS)) $($*_ARGS),$(BUILD_DIR)/alt/$*) \
	  > $(LOGS)/$*.alt.log 2>&1 || rc=$$?; \
	$(call verdict,$(LOGS)/$*.alt.log,rc) > $@

sim-alt: $(SIM_ALT_TESTS:%=$(RESULTS)/%.alt)
	$(call summary,$(SIM_ALT_TESTS),alt,top-level test for the second simulator,$(KNOWN_FAIL) $(KNOWN_FAIL_ALT))

sim-alt-all: $(SIM_ALT_ALL_TESTS:%=$(RESULTS)/%.alt)
	$(call summary,$(SIM_ALT_ALL_TESTS),alt,top-level test for the second simulator,$(KNOWN_FAIL) $(KNOWN_FAIL_ALT))

# Mutants: deliberate bugs planted in copies of rtl/
# as many rows at once as make -j allows
make_jobs   := $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS)))
MUTANT_JOBS ?= $(or $(make_jobs),1)

# make ci hands the results of its own test step over, so that a test that passed there is not
# run again on the unchanged design. The rows of the slowest tests start first.
MUTANT_BASE_RESULTS ?=
MUTANT_LONG_FIRST   ?= failover_decay_clamp regs_ fresh_ detector_
mutants:
	BUILD_DIR=$(abspath $(BUILD_DIR)) JOBS=$(MUTANT_JOBS) BASE_RESULTS=$(MUTANT_BASE_RESULTS) \
	  LONG_FIRST='$(MUTANT_LONG_FIRST)' scripts/mutants_run.sh

mutants-draw:
	@test -n "$(COUNT)" -a -n "$(TEST)" -a -n "$(FILES)" || \
	  { echo "usage: make mutants-draw COUNT=n TEST=test FILES='rtl/wtb_x.sv ..'" >&2; exit 1; }
	scripts/mutants_draw.sh $(COUNT) $(TEST) $(FILES)

clean:
	rm -rf $(BUILD_DIR)
