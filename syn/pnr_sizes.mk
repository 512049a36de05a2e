# =============================================================================
# pnr_sizes.mk
# Reduced unit sizes for the layout runs
# =============================================================================

# Each unit past 40,000 cells at full size is laid out with the top
# parameters below (THB_PNR_PARAMS_<unit>, name and value pairs). A unit
# without a line is laid out at full size.

# Trackers: 8 trackers and 8 wait entries of 128 each. Every tracker and
# entry keeps its fields, lists and picks, and indices keep their 7 bits.
THB_PNR_PARAMS_thb_l2_trk = TRACKERS 8 WAITS 8

# Maintenance: 4 surface table copies of 16, and 4 retry addresses of 16
THB_PNR_PARAMS_thb_l2_slice_maint = SURFACES 4 RETRY_DEPTH 4
