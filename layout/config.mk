# One configuration for every unit of the four-slot build. The runner sets
# LAYOUT_TOP (the unit's module), LAYOUT_NAME (the run) and LAYOUT_REPO, and
# passes the unit's netlist as SYNTH_NETLIST_FILES.
export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(LAYOUT_REPO)/syn/cs_switch.sdc

# settings of a run that needs its own, ahead of the defaults below
-include $(LAYOUT_REPO)/layout/runs/$(LAYOUT_NAME).mk

# slow corner for the flow, both corners timed
export CORNER = WC
export CORNERS = WC BC

# RAM macros of the wrappers, written into the build folder by
# layout/macro_views.py before the run
MACRO_VIEWS = $(LAYOUT_REPO)/build/macros
export ADDITIONAL_LEFS = $(sort $(wildcard $(MACRO_VIEWS)/lef/*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(MACRO_VIEWS)/lib/*.lib))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan; at 45% the wide buses left hundreds of spacing violations on M4
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.50

# Units have thousands of ports on a small die, so pins take every track
# on two layers in each direction.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks

# a unit that the router cannot clean in this many passes fails
export DETAILED_ROUTE_END_ITERATION ?= 24

# Repair works on global-route parasitics, and the extracted wires of the
# final report took up to 14 ps more hold slack at the fast corner, so hold
# is repaired to 30 ps.
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN ?= 30
export TNS_END_PERCENT = 100

# ports: resets are timed from the clock tree on, hold is repaired once more
# after the clock tree, and the sign-off figures are written after the final
# report
export PRE_CTS_TCL = $(LAYOUT_REPO)/layout/reset_delays.tcl
export POST_CTS_TCL = $(LAYOUT_REPO)/layout/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_REPO)/layout/signoff.tcl
