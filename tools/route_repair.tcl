# Hook after detailed routing (POST_DETAIL_ROUTE_TCL, passed by pnr_command in tools.mk).
# Global routing's repair times the wires by their estimates, so a register pair whose routed
# clock skew or wires differ from them can miss hold once routed. Here laypnr's
# repair_routed_timing times the routed design with extracted parasitics (the platform's
# extraction rules, as the final report uses), repairs hold to ROUTED_HOLD_MARGIN of the
# layout settings and setup where it misses, routes what it changed with the step's own
# router options, and extracts again, for every path of the design.
repair_routed_timing -hold_margin $::env(ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args $::all_args
