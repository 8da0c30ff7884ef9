# same die, placement density and router passes as the management queue,
# whose nets the router left unrouted at the defaults
export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.40
export DETAILED_ROUTE_END_ITERATION = 64
