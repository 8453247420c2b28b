# Gate-level runs of a netlist, outside CI
#
# gate-sim runs tb_gate on the netlist in Icarus Verilog with the ASAP7 cell models, and
# gate-x runs it in the second simulator from unknown values. GATE_NETLIST can name a
# routed netlist instead.
GATE_BUILD   ?= default
GATE_NETLIST ?= $(BUILD_DIR)/synth/$(GATE_BUILD)/netlist.v
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_TB      := dv/gate/tb_gate.v
GATE_TIMEOUT ?= 3600
IVERILOG     ?= iverilog
VVP          ?= vvp

.PHONY: gate-sim gate-x gate-cells
gate-cells:
	@test -n "$(FLOW_HOME)" -a -f "$(GATE_CELL_DIR)/empty.v" || \
	  { echo "ERROR: the ASAP7 cell models are not found under FLOW_HOME" >&2; exit 1; }

# A missing netlist is synthesized first
$(BUILD_DIR)/synth/%/netlist.v:
	$(MAKE) --no-print-directory synth-$*

gate-sim: gate-cells $(GATE_NETLIST)
	@mkdir -p $(RESULTS) $(LOGS) $(BUILD_DIR)/gate
	@echo "gate  tb_gate on $(GATE_NETLIST)"
	@rc=0; { $(IVERILOG) -g2012 -o $(BUILD_DIR)/gate/tb_gate.vvp -s tb_gate $(GATE_TB) \
	    $(GATE_NETLIST) $(GATE_CELLS) && \
	  timeout -k 10 $(GATE_TIMEOUT) $(VVP) -n $(BUILD_DIR)/gate/tb_gate.vvp; } \
	  > $(LOGS)/gate_sim.log 2>&1 || rc=$$?; \
	$(call verdict,$(LOGS)/gate_sim.log,rc) > $(RESULTS)/gate_sim.res
	@cat $(RESULTS)/gate_sim.res
	@grep -q '^PASS' $(RESULTS)/gate_sim.res

gate-x: gate-cells $(GATE_NETLIST)
	@mkdir -p $(RESULTS) $(LOGS)
	@echo "gate  tb_gate from X on $(GATE_NETLIST)"
	@rc=0; timeout -k 10 $(GATE_TIMEOUT) $(call alt_sim_netlist,tb_gate,$(GATE_TB) $(GATE_NETLIST) \
	    $(GATE_CELLS),,$(BUILD_DIR)/gate/alt) > $(LOGS)/gate_x.log 2>&1 || rc=$$?; \
	$(call verdict,$(LOGS)/gate_x.log,rc) > $(RESULTS)/gate_x.res
	@cat $(RESULTS)/gate_x.res
	@grep -q '^PASS' $(RESULTS)/gate_x.res
