# The macro placer took over 20 minutes on units with as many macros, so
# the 41 register files are placed by rule.
export MACRO_PLACEMENT_TCL = $(LAYOUT_REPO)/layout/macro_grid.tcl
