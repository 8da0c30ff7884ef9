# The macro placer took over 20 minutes on units with as many macros, so
# the 41 register files are placed by rule.
export MACRO_PLACEMENT_TCL = $(LAYOUT_REPO)/layout/macro_grid.tcl

# The output dll_fo_rd_bad leaves the replay banks' SECDED check without a
# flip-flop and is timed from the ideal clock, so the clock latency of the
# bank rotation register that starts it counts in full. The skew is bounded
# to keep that register early in the tree. The output still misses setup
# (doc/known_issues.rst).
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 100
