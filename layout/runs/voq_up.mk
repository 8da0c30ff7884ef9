# same die, placement density and router passes as the management queue,
# whose nets the router left unrouted at the defaults
export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.40
export DETAILED_ROUTE_END_ITERATION = 64

# The tree builder spent 243 ps of skew on setup, which put the registers
# behind the descriptor inputs 450 ps down the tree, and the hold buffers
# those inputs then needed took 69 ps more than the cycle at the slow
# corner. The skew is bounded to keep those registers early.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 100
