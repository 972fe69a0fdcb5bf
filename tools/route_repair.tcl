# Sourced by the flow after detailed routing, within a proc, where the route's
# options are $::all_args. Hold at RAM macro write data pins is repaired here
# on parasitics extracted from the routes, because detailed routing takes back
# a few picoseconds of what the repair on global-route estimates left there.
define_process_corner -ext_model_index 0 X

# Two rounds bound the time that a large run spends here
repair_routed_timing \
  -rounds 2 \
  -hold_margin $::env(ROUTE_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args $::all_args \
  -skip_layers
