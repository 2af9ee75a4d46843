# Layout of one unit or sub-module on IHP SG13G2, on top of the synthesis settings

include $(dir $(DESIGN_CONFIG))config.mk

# Each run is one block without a pad ring. The utilization counts the macros,
# so a unit with SRAMs gets a larger core than its logic alone would need.
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.60
export CORE_ASPECT_RATIO = 1

# Power grid with the SRAM straps, used for every run
export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn.tcl

# The SRAMs are 700 to 785 um wide with all signal pins on one edge, which the
# macro placer found no tiling for, so a script stacks them in columns
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl

# Timing repair goes on to the last failing endpoint, and hold is repaired
# to 0.2 ns so that the margin holds after extraction
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 0.0

# The density fill is left out because it changes no timing and the metal fill
# rules of the platform take long on large cores
export USE_FILL = 0

# The time-driven and routability-driven placers are kept on (defaults)

# Check of the supply nets, which the flow leaves out
export POST_PDN_TCL = $(dir $(DESIGN_CONFIG))pdn_check.tcl

# Slack per corner and unrouted nets after extraction
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_corners.tcl

# Hold buffer cap for the SRAM inputs
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))repair.tcl

# IO pins on two layers per edge, away from the SRAM columns, and a keep-out
# band along the pin edges
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
export PRE_IO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))io_place.tcl
