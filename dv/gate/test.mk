# Gate-level runs of the netlists, outside CI
#
# gate-sim runs tb_gate in Icarus Verilog with the ASAP7 cell models on the synthesized and the
# routed netlist (GATE_KINDS) of every build of GATE_BUILDS, once for each scenario of
# GATE_SCENARIOS, and gate-x runs the same in the second simulator from unknown values
# (GATE_X_KINDS). A missing netlist is made first, and a routed netlist older than its
# synthesized one fails the run.
GATE_BUILDS    ?= $(BUILDS)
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

# Runs are named gate_<build>_<kind>_<scenario> and gate_x_<build>_<kind>_<scenario>
gate_runs = $(foreach build,$(GATE_BUILDS),$(foreach kind,$(1), \
	$(foreach scenario,$(GATE_SCENARIOS),$(2)$(build)_$(kind)_$(scenario))))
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

# A missing synthesized netlist is made first
$(BUILD_DIR)/synth/%/netlist.v:
	$(MAKE) --no-print-directory synth-$*

# $(1) build
define gate_build_rules
$$(call EQ_NETLIST_pnr,$(1)):
	$$(MAKE) --no-print-directory pnr-$(1)

.PHONY: gate-fresh-pnr-$(1)
gate-fresh-pnr-$(1): $$(call EQ_NETLIST_synth,$(1)) $$(call EQ_NETLIST_pnr,$(1))
	@test $$(call EQ_NETLIST_pnr,$(1)) -nt $$(call EQ_NETLIST_synth,$(1)) || \
	  { echo "ERROR: the routed netlist of $(1) is older than its synthesized netlist, run make pnr-$(1)" >&2; exit 1; }
endef

# $(1) build, $(2) kind of netlist
define gate_kind_rules
gate_netlist_$(1)_$(2) := $$(call EQ_NETLIST_$(2),$(1))
gate_ready_$(1)_$(2)   := gate-cells $(if $(filter pnr,$(2)),gate-fresh-pnr-$(1))

$$(BUILD_DIR)/gate/$(1)/$(2)/tb_gate.vvp: $$(GATE_TB) $$(gate_netlist_$(1)_$(2)) | $$(gate_ready_$(1)_$(2))
	@mkdir -p $$(@D)
	$$(IVERILOG) -g2012 -o $$@ -s tb_gate $$(GATE_TB) $$(gate_netlist_$(1)_$(2)) $$(GATE_CELLS)

$$(GATE_RESULTS)/gate_$(1)_$(2)_%.res: $$(BUILD_DIR)/gate/$(1)/$(2)/tb_gate.vvp FORCE
	@mkdir -p $$(RESULTS) $$(LOGS)
	@echo "gate  tb_gate $$* on $$(gate_netlist_$(1)_$(2))"
	@rc=0; timeout -k 10 $$(GATE_TIMEOUT) $$(VVP) -n $$< +build=$(1) $$(GATE_ARGS_$$*) \
	    > $$(LOGS)/gate_$(1)_$(2)_$$*.log 2>&1 || rc=$$$$?; \
	$$(call verdict,$$(LOGS)/gate_$(1)_$(2)_$$*.log,rc) > $$@

$$(GATE_RESULTS)/gate_x_$(1)_$(2)_%.res: $$(gate_netlist_$(1)_$(2)) FORCE | $$(gate_ready_$(1)_$(2))
	@mkdir -p $$(RESULTS) $$(LOGS)
	@echo "gate  tb_gate $$* from X on $$(gate_netlist_$(1)_$(2))"
	@rc=0; timeout -k 10 $$(GATE_TIMEOUT) $$(call alt_sim_netlist,tb_gate,$$(GATE_TB) $$(gate_netlist_$(1)_$(2)) \
	    $$(GATE_CELLS),+build=$(1) $$(GATE_ARGS_$$*),$$(BUILD_DIR)/gate/alt-$(1)-$(2)-$$*) \
	    > $$(LOGS)/gate_x_$(1)_$(2)_$$*.log 2>&1 || rc=$$$$?; \
	$$(call verdict,$$(LOGS)/gate_x_$(1)_$(2)_$$*.log,rc) > $$@
endef
$(foreach build,$(BUILDS),$(eval $(call gate_build_rules,$(build))) \
  $(foreach kind,synth pnr,$(eval $(call gate_kind_rules,$(build),$(kind)))))
