# The macro placer had not placed the banks after 22 minutes, so they
# are placed by rule and the placer leaves them.
export MACRO_PLACEMENT_TCL = $(LAYOUT_REPO)/layout/macro_grid.tcl

# Every reader selects from every bank, and every bank from every writer.
# With the banks in bank order the global placement swelled at 1.85 times
# the routing target, so the macros are grouped by bit slice.
export MACRO_GRID_ORDER = column

# Grouped by slice at 30% utilization, the global router still lacked
# tracks on 100,000 edges, so the unit gets the die, placement density and
# router passes of the ordering queues.
export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.40
export DETAILED_ROUTE_END_ITERATION = 64
