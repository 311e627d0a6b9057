# =============================================================================
# routed_repair.tcl : timing repair on the extracted routes
# =============================================================================

# The flow repairs setup last on global-route estimates. On units whose
# input paths carry long hold-buffer chains the extracted routes come out
# later than that estimate, so the repair runs again on extracted
# parasitics and routes its changes.
repair_routed_timing \
  -setup_margin 10 \
  -hold_margin  5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]

# The router's report predates these routes, so it is kept aside and the
# route is checked again as the router checks it
file rename -force $::env(REPORTS_DIR)/5_route_drc.rpt $::env(REPORTS_DIR)/5_route_drc_unrepaired.rpt
drt::check_drc \
  -output_file         $::env(REPORTS_DIR)/5_route_drc.rpt \
  -fixed_pairs         off \
  -fixed_pairs_spacing off
