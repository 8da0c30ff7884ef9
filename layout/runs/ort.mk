# The macro placer had not placed the six register files after 27 minutes,
# so they are placed by rule and the placer leaves them.
export MACRO_PLACEMENT_TCL = $(LAYOUT_REPO)/layout/macro_grid.tcl
