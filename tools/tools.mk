# Commands of the team's synthesis, layout and simulation tools (see README.rst)

GATESYN ?= gatesyn
POPPY   ?= poppy
TEAM_TOOLS := $(GATESYN) $(POPPY)

# Elaboration check: no latch, loop, undriven or multiply driven net
# $(1) top, $(2) parameters, $(3) file list
ELAB_BLACKBOX ?=
elab_check = $(GATESYN) lint --top $(1) --rules chip --no-latches \
	$(addprefix --blackbox ,$(ELAB_BLACKBOX)) $(2) -f $(3)

# Second simulator
# $(1) top, $(2) sources, $(3) parameters and plusargs, $(4) work folder
ALT_SIM_SEED ?= 1
alt_sim = $(POPPY) sim --messages verilator --timescale 1ns/1ps --cache $(4) --top $(1) --seed $(ALT_SIM_SEED) $(3) $(2)

# Options of the second simulator that start every instance of one module from a random
# two-state value instead of X
# $(1) draw of the start state, $(2) module
alt_sim_random_start = --two-state=random:$(1) --two-state-module $(2)

# Synthesis to ASAP7, slow corner, with the design's constraints
#
# Each build goes to $(SYNTH_OUT)/<build>: netlist.v, log.txt, estimate.txt, slack_<clock>.txt,
# removed.txt (register bits without a flip-flop, and why), removed_by_register.txt and summary.txt.
# The run fails if a register pair of syn/redundant.txt, its compare, or a register named there
# is missing from the netlist, or if the clk_sys slack is below SYNTH_MIN_SLACK of its period.
SYNTH_LIBS ?= $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
	SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_DONT_USE   ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS    ?= 4
SYNTH_SDC        ?= syn/wtb.sdc
SYNTH_REDUNDANT  ?= syn/redundant.txt
SYNTH_OUT        ?= $(BUILD_DIR)/synth
SYNTH_MIN_SLACK  ?= 0.10
SYNTH_CLOCKS     := $(shell sed -n 's/^create_clock -name \([A-Za-z0-9_]*\) .*/\1/p' $(SYNTH_SDC))

synth-%: rtl-check
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set, the cell libraries cannot be found" >&2; exit 1; }
	@test -n "$(SYNTH_CLOCKS)" || { echo "ERROR: no clock found in $(SYNTH_SDC)" >&2; exit 1; }
	@rm -rf $(SYNTH_OUT)/$* && mkdir -p $(SYNTH_OUT)/$*
	@echo "synthesis of the $* build (log in $(SYNTH_OUT)/$*/log.txt)"
	@$(GATESYN) tools/synth.tcl top=$(TOP) files=$(RTL_F) sdc=$(SYNTH_SDC) out=$(SYNTH_OUT)/$* \
	  threads=$(SYNTH_THREADS) 'libs=$(SYNTH_LIBS)' 'dont_use=$(SYNTH_DONT_USE)' \
	  'params=$(patsubst -G%,%,$(PARAMS_$*))' 'clocks=$(SYNTH_CLOCKS)' \
	  > $(SYNTH_OUT)/$*/log.txt 2>&1 || { tail -n 40 $(SYNTH_OUT)/$*/log.txt; exit 1; }
	@python3 tools/synth_report.py --dir $(SYNTH_OUT)/$* --build $* --sdc $(SYNTH_SDC) \
	  --clocks $(SYNTH_CLOCKS) --redundant $(SYNTH_REDUNDANT) --min-slack $(SYNTH_MIN_SLACK)
	@python3 scripts/netlist_check.py --netlist $(SYNTH_OUT)/$*/netlist.v --top $(TOP) \
	  --rules $(SYNTH_REDUNDANT) --build $* $(addprefix --lib ,$(SYNTH_LIBS)) \
	  > $(SYNTH_OUT)/$*/redundant.txt || { cat $(SYNTH_OUT)/$*/redundant.txt; exit 1; }
	@tail -n 1 $(SYNTH_OUT)/$*/redundant.txt

# Each build runs to its end, so one failing build still leaves the figures of the other
.PHONY: synth
synth:
	@status=0; \
	for build in $(BUILDS); do \
	  $(MAKE) --no-print-directory synth-$$build || status=1; \
	done; \
	exit $$status
