# Gate-level runs of the netlists, outside CI
#
# gate-sim runs tb_gate in Icarus Verilog with the ASAP7 cell models on the synthesized and the
# routed netlist of GATE_BUILD (GATE_KINDS), once for each scenario of GATE_SCENARIOS, and gate-x
# runs the same in the second simulator from unknown values (GATE_X_KINDS). A missing netlist is
# made first, and a routed netlist older than its synthesized one fails the run.
GATE_BUILD     ?= default
GATE_KINDS     ?= synth pnr
GATE_X_KINDS   ?= synth pnr
GATE_SCENARIOS ?= basic resets
GATE_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS      = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_TB        := dv/gate/tb_gate.v
GATE_TIMEOUT   ?= 3600
IVERILOG       ?= iverilog
VVP            ?= vvp
GATE_RESULTS   := $(BUILD_DIR)/results

# Plusargs of each scenario
GATE_ARGS_basic  :=
GATE_ARGS_resets := +resets

gate_netlist = $(call EQ_NETLIST_$(1),$(GATE_BUILD))
gate_runs    = $(foreach kind,$(1),$(foreach scenario,$(GATE_SCENARIOS),$(2)$(kind)_$(scenario)))
GATE_SIM_RUNS := $(call gate_runs,$(GATE_KINDS),gate_)
GATE_X_RUNS   := $(call gate_runs,$(GATE_X_KINDS),gate_x_)

.PHONY: gate-sim gate-x gate-cells
gate-cells:
	@test -n "$(FLOW_HOME)" -a -f "$(GATE_CELL_DIR)/empty.v" || \
	  { echo "ERROR: the ASAP7 cell models are not found under FLOW_HOME" >&2; exit 1; }

gate-sim: $(GATE_SIM_RUNS:%=$(GATE_RESULTS)/%.res)
	$(call summary,$(GATE_SIM_RUNS),res,gate-level run,)

gate-x: $(GATE_X_RUNS:%=$(GATE_RESULTS)/%.res)
	$(call summary,$(GATE_X_RUNS),res,gate-level run from X,)

# A missing netlist is made first
$(BUILD_DIR)/synth/%/netlist.v:
	$(MAKE) --no-print-directory synth-$*

$(call gate_netlist,pnr):
	$(MAKE) --no-print-directory pnr-$(GATE_BUILD)

.PHONY: gate-fresh-pnr
gate-fresh-pnr: $(call gate_netlist,synth) $(call gate_netlist,pnr)
	@test $(call gate_netlist,pnr) -nt $(call gate_netlist,synth) || \
	  { echo "ERROR: the routed netlist of $(GATE_BUILD) is older than its synthesized netlist, run make pnr-$(GATE_BUILD)" >&2; exit 1; }

# $(1) kind of netlist
define gate_kind_rules
$$(BUILD_DIR)/gate/$(1)/tb_gate.vvp: $$(GATE_TB) $$(call gate_netlist,$(1)) | gate-cells $(if $(filter pnr,$(1)),gate-fresh-pnr)
	@mkdir -p $$(@D)
	$$(IVERILOG) -g2012 -o $$@ -s tb_gate $$(GATE_TB) $$(call gate_netlist,$(1)) $$(GATE_CELLS)

$$(GATE_RESULTS)/gate_$(1)_%.res: $$(BUILD_DIR)/gate/$(1)/tb_gate.vvp FORCE
	@mkdir -p $$(RESULTS) $$(LOGS)
	@echo "gate  tb_gate $$* on $$(call gate_netlist,$(1))"
	@rc=0; timeout -k 10 $$(GATE_TIMEOUT) $$(VVP) -n $$< $$(GATE_ARGS_$$*) > $$(LOGS)/gate_$(1)_$$*.log 2>&1 || rc=$$$$?; \
	$$(call verdict,$$(LOGS)/gate_$(1)_$$*.log,rc) > $$@

$$(GATE_RESULTS)/gate_x_$(1)_%.res: $$(call gate_netlist,$(1)) FORCE | gate-cells $(if $(filter pnr,$(1)),gate-fresh-pnr)
	@mkdir -p $$(RESULTS) $$(LOGS)
	@echo "gate  tb_gate $$* from X on $$(call gate_netlist,$(1))"
	@rc=0; timeout -k 10 $$(GATE_TIMEOUT) $$(call alt_sim_netlist,tb_gate,$$(GATE_TB) $$(call gate_netlist,$(1)) \
	    $$(GATE_CELLS),$$(GATE_ARGS_$$*),$$(BUILD_DIR)/gate/alt-$(1)-$$*) > $$(LOGS)/gate_x_$(1)_$$*.log 2>&1 || rc=$$$$?; \
	$$(call verdict,$$(LOGS)/gate_x_$(1)_$$*.log,rc) > $$@
endef
$(foreach kind,synth pnr,$(eval $(call gate_kind_rules,$(kind))))
