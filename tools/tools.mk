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

# Synthesis to ASAP7, slow corner, with the design's constraints
SYNTH_LIBS ?= $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
	SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS  ?= 4
SYNTH_SDC      ?= syn/wtb.sdc
SYNTH_OUT      ?= $(BUILD_DIR)/synth

synth-%: rtl-check
	@mkdir -p $(SYNTH_OUT)
	$(GATESYN) --top $(TOP) $(addprefix --lib ,$(SYNTH_LIBS)) $(foreach c,$(SYNTH_DONT_USE),--dont-use '$(c)') \
	  --sdc $(SYNTH_SDC) --same-polarity --threads $(SYNTH_THREADS) $(PARAMS_$*) \
	  -o $(SYNTH_OUT)/$(TOP)_$*.v -f $(RTL_F) > $(SYNTH_OUT)/$(TOP)_$*.log 2>&1 \
	  || { tail -n 40 $(SYNTH_OUT)/$(TOP)_$*.log; exit 1; }

.PHONY: synth
synth: $(foreach b,$(BUILDS),synth-$(b))
