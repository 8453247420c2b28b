# Layout of one build of wtb_top on ASAP7
#
# The caller sets PNR_BUILD (default or minimal), PNR_NETLIST (the synthesized netlist) and
# PNR_SDC (the design's constraints); everything else is the flow's own variables.

export PLATFORM    = asap7
export DESIGN_NAME = wtb_top
export DESIGN_NICKNAME = wtb_top_$(PNR_BUILD)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# The placeholder flip-flop cells of the platform have no layout, and the design uses none.
export GDS_ALLOW_EMPTY = fake.*

# Timing repair
export TNS_END_PERCENT = 100
export SKIP_LAST_GASP  = 1
