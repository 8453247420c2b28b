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

# A netlist in the second simulator, from unknown values, with the cells' timing paths off
# $(1) top, $(2) sources, $(3) plusargs, $(4) work folder
alt_sim_netlist = $(POPPY) sim --messages verilator --timescale 1ns/1ps -nospecify --cache $(4) \
	--top $(1) --seed $(ALT_SIM_SEED) $(3) $(2)

# Options of the second simulator that start every instance of one module from a random
# two-state value instead of X
# $(1) draw of the start state, $(2) module
alt_sim_random_start = --two-state=random:$(1) --two-state-module $(2)

# Synthesis to ASAP7, slow corner, with the design's constraints
#
# Each build goes to $(SYNTH_OUT)/<build>: netlist.v, log.txt, estimate.txt, slack_<clock>.txt,
# stages/ (the inner stages that guide the equivalence check),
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
# Reset pins, one for each clock domain, for synthesis and the equivalence check
RESET_PINS       ?= rst_sys_n rst_ref_n rst_net_n

synth-%: rtl-check
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set, the cell libraries cannot be found" >&2; exit 1; }
	@test -n "$(SYNTH_CLOCKS)" || { echo "ERROR: no clock found in $(SYNTH_SDC)" >&2; exit 1; }
	@rm -rf $(SYNTH_OUT)/$* && mkdir -p $(SYNTH_OUT)/$*
	@echo "synthesis of the $* build (log in $(SYNTH_OUT)/$*/log.txt)"
	@$(GATESYN) tools/synth.tcl top=$(TOP) files=$(RTL_F) sdc=$(SYNTH_SDC) out=$(SYNTH_OUT)/$* \
	  threads=$(SYNTH_THREADS) 'libs=$(SYNTH_LIBS)' 'dont_use=$(SYNTH_DONT_USE)' \
	  'params=$(patsubst -G%,%,$(PARAMS_$*))' 'resets=$(RESET_PINS)' 'clocks=$(SYNTH_CLOCKS)' \
	  stages=$(SYNTH_OUT)/$*/stages \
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

# Place and route: the stock flow scripts with laypnr as their OpenROAD
#
# make pnr-<build> lays out the netlist of a finished synth-<build> into $(PNR_OUT)/<build>;
# make pnr synthesizes and lays out every build of PNR_BUILDS, and still lays out a build whose
# synthesis failed only its margin rule, so that the layout figures are known. The flow's log goes to
# $(PNR_OUT)/<build>/flow.txt and the figures of pnr/report.tcl to report.txt beside it.
LAYPNR     ?= laypnr
PNR_CONFIG ?= pnr/config.mk
PNR_OUT    ?= $(BUILD_DIR)/pnr
PNR_CORES  ?= 3
PNR_BUILDS ?= $(BUILDS)
PNR_TARGET ?= finish

pnr-%: rtl-check
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set, the flow scripts cannot be found" >&2; exit 1; }
	@test -s $(SYNTH_OUT)/$*/netlist.v || { echo "ERROR: $(SYNTH_OUT)/$*/netlist.v is missing, run make synth-$* first" >&2; exit 1; }
	@command -v $(LAYPNR) > /dev/null || { echo "ERROR: $(LAYPNR) is not on PATH" >&2; exit 1; }
	@rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*
	@# The flow's Yosys steps get a short temporary folder, because its ABC can hang on a long one.
	@echo "layout of the $* build (log in $(PNR_OUT)/$*/flow.txt)"
	@TMPDIR=/tmp $(MAKE) --no-print-directory -C $(PNR_OUT)/$* -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_OUT)/$*) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) PNR_BUILD=$* \
	  PNR_NETLIST=$(abspath $(SYNTH_OUT)/$*/netlist.v) PNR_SDC=$(abspath $(SYNTH_SDC)) \
	  $(PNR_TARGET) > $(PNR_OUT)/$*/flow.txt 2>&1 || { tail -n 40 $(PNR_OUT)/$*/flow.txt; exit 1; }
	@PNR_RESULTS=$(abspath $(PNR_OUT)/$*)/results/asap7/wtb_top_$*/base \
	  PNR_REPORTS=$(abspath $(PNR_OUT)/$*)/reports/asap7/wtb_top_$*/base \
	  PNR_SDC=$(abspath $(SYNTH_SDC)) PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  $(LAYPNR) -no_init -exit pnr/report.tcl > $(PNR_OUT)/$*/report.txt 2>&1 \
	  || { tail -n 40 $(PNR_OUT)/$*/report.txt; exit 1; }
	@python3 scripts/pnr_check.py --report $(PNR_OUT)/$*/report.txt --build $* --clocks $(SYNTH_CLOCKS)

.PHONY: pnr
pnr:
	@status=0; \
	for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory synth-$$build || status=1; \
	  $(MAKE) --no-print-directory pnr-$$build || status=1; \
	done; \
	exit $$status

# Equivalence of a netlist with the RTL of its build
#
# make eq-synth-<build> checks $(SYNTH_OUT)/<build>/netlist.v and make eq-pnr-<build> the routed
# netlist of pnr-<build>, both guided by the stages of the synthesis. Each check runs in
# $(EQ_OUT)/<kind>-<build> with its inputs in the folder in/ below, and passes on exit 0 alone.
# Every clock is listed and the pulse rule is off, because the clock domains meet in the
# synchronizers and the check cannot time a crossing.
EQCHECK    ?= eqcheck
EQ_OUT     ?= $(BUILD_DIR)/eq
EQ_THREADS ?= 3
EQ_WALL    ?= 3600
# Every reset pin low for this many ticks before the comparison starts; empty compares from every
# power-up state, which did not finish on the default build within EQ_WALL
EQ_RESET_CYCLES ?= 8
EQ_RESET_MAP     = $(subst :,: 0,$(subst $(space),$(comma) ,$(addsuffix :,$(strip $(RESET_PINS)))))
EQ_NETLIST_synth = $(SYNTH_OUT)/$(1)/netlist.v
EQ_NETLIST_pnr   = $(PNR_OUT)/$(1)/results/asap7/wtb_top_$(1)/base/6_final.v

# $(1) kind (synth or pnr), $(2) build
define eq_rule
.PHONY: eq-$(1)-%
eq-$(1)-%: rtl-check
	@test -s $$(call EQ_NETLIST_$(1),$$*) || { echo "ERROR: $$(call EQ_NETLIST_$(1),$$*) is missing" >&2; exit 1; }
	@test -d $$(SYNTH_OUT)/$$*/stages || { echo "ERROR: $$(SYNTH_OUT)/$$*/stages is missing, run make synth-$$* first" >&2; exit 1; }
	@rm -rf $$(EQ_OUT)/$(1)-$$* && mkdir -p $$(EQ_OUT)/$(1)-$$*/in
	@echo "equivalence of the $(1) netlist of the $$* build (log in $$(EQ_OUT)/$(1)-$$*/log.txt)"
	@$$(GATESYN) ref --top $$(TOP) $$(PARAMS_$$*) $$(addprefix --lib ,$$(SYNTH_LIBS)) \
	  --findings $$(EQ_OUT)/$(1)-$$*/in/findings.txt -o $$(EQ_OUT)/$(1)-$$*/in/ref.v -f $$(RTL_F) \
	  > $$(EQ_OUT)/$(1)-$$*/ref_log.txt 2>&1 || { tail -n 20 $$(EQ_OUT)/$(1)-$$*/ref_log.txt; exit 1; }
	@cp $$(call EQ_NETLIST_$(1),$$*) $$(EQ_OUT)/$(1)-$$*/in/net.v
	@cp -r $$(SYNTH_OUT)/$$*/stages $$(EQ_OUT)/$(1)-$$*/in/stages
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$$(TOP)'"; \
	   echo "verilog_design2_top: '$$(TOP)'"; \
	   echo "liberty_files: [$$(subst $$(space),$$(comma) ,$$(strip $$(SYNTH_LIBS)))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: [$$(subst $$(space),$$(comma) ,$$(strip $$(SYNTH_CLOCKS)))]"; \
	   echo "control_rule: off"; \
	   $(if $(EQ_RESET_CYCLES),echo "reset: {$(EQ_RESET_MAP)}"; echo "reset_cycles: $(EQ_RESET_CYCLES)";) \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $$(EQ_THREADS)"; \
	   echo "budget_wall_s: $$(EQ_WALL)"; \
	   echo "report_json: report.json"; \
	 } > $$(EQ_OUT)/$(1)-$$*/job.yaml
	@rc=0; cd $$(EQ_OUT)/$(1)-$$* && $$(EQCHECK) --config job.yaml > log.txt 2>&1 || rc=$$$$?; \
	if [ $$$$rc -eq 0 ]; then echo "PASS $(1) netlist of the $$* build is equivalent to its RTL"; \
	else tail -n 20 log.txt; echo "FAIL $(1) netlist of the $$* build: eqcheck exit $$$$rc"; exit 1; fi
endef
space := $(subst ,, )
comma := ,
$(eval $(call eq_rule,synth))
$(eval $(call eq_rule,pnr))
