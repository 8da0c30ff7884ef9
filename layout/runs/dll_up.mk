# The macro placer took over 20 minutes on units with as many macros, so
# the 41 register files are placed by rule.
export MACRO_PLACEMENT_TCL = $(LAYOUT_REPO)/layout/macro_grid.tcl

# The output dll_fo_rd_bad leaves the replay banks' SECDED check without a
# flip-flop, and the routed wires took more than the repair had left on it,
# so setup is repaired to 50 ps.
export SETUP_SLACK_MARGIN = 50
