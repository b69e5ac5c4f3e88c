# Detailed route once more, from the wires of the first call

# The first call ends after DETAILED_ROUTE_END_ITERATION passes, and its closing
# clean-up then leads the wires into the register file pins, which sit 24 nm
# from the macros' own M4 supply rails. In one call of 64 passes that clean-up
# can start too late and leave violations at those pins. This call goes on from
# the cleaned wires with the flow's usual 64 passes and ends at once on a clean
# route.
detailed_route -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt -droute_end_iter 64 -verbose 1
