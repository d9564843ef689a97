# Setup and hold repair on the extracted parasitics of the routed layout,
# with what it changes routed again. Hold is repaired to 5 ps to spare,
# because the placement estimates that the earlier repairs used left paths
# into the macros a few picoseconds short at the fast corner.
repair_routed_timing -hold_margin 5 -extract_args [list -ext_model_file $::env(RCX_RULES)]
