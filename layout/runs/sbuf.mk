# The macro placer had not placed the banks after 22 minutes, so they
# are placed by rule and the placer leaves them.
export MACRO_PLACEMENT_TCL = $(LAYOUT_REPO)/layout/macro_grid.tcl
