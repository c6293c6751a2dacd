# UNIT and UNIT_TOP come from the command line, the per-unit settings from units.mk.
include $(dir $(DESIGN_CONFIG))units.mk

export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = $(UNIT_TOP)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE            = $(dir $(DESIGN_CONFIG))constraints.sdc

# CORNERS
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100

# FLOORPLAN
# The power ring needs a core of at least 100 um, 20 um inside the die.
core_end         := $(shell echo $$(( $($(UNIT)_CORE) + 20 )))
die_end          := $(shell echo $$(( $($(UNIT)_CORE) + 40 )))
export DIE_AREA  := 0 0 $(die_end) $(die_end)
export CORE_AREA := 20 20 $(core_end) $(core_end)

# Pins two tracks apart. Pins on neighbouring tracks left same-net spacing faults at the die edge.
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks

export PLACE_DENSITY = $(call unit_setting,$(UNIT),DENSITY)

# PORT DELAYS
export UNIT_INPUT_MAX       = $(call unit_setting,$(UNIT),INPUT_MAX)
export UNIT_INPUT_MIN       = $(call unit_setting,$(UNIT),INPUT_MIN)
export UNIT_OUTPUT_MAX      = $(call unit_setting,$(UNIT),OUTPUT_MAX)
export UNIT_OUTPUT_MIN      = $(call unit_setting,$(UNIT),OUTPUT_MIN)
export UNIT_LATE_INPUTS     = $($(UNIT)_LATE_INPUTS)
export UNIT_LATE_INPUT_MAX  = $($(UNIT)_LATE_INPUT_MAX)
export UNIT_LATE_OUTPUTS    = $($(UNIT)_LATE_OUTPUTS)
export UNIT_LATE_OUTPUT_MAX = $($(UNIT)_LATE_OUTPUT_MAX)

# RESET TREE
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))time_resets.tcl

# SIGN-OFF FIGURES
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
