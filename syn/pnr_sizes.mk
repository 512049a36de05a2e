# =============================================================================
# pnr_sizes.mk
# Reduced unit sizes for the layout runs
# =============================================================================

# Each unit past 40,000 cells at full size is laid out with the top
# parameters below (THB_PNR_PARAMS_<unit>, name and value pairs). A unit
# without a line is laid out at full size.

# RAS unit: 8 of the 32 error record queue entries
THB_PNR_PARAMS_thb_ras = ERRQ_DEPTH 8

# Crossbar: 2 of the 8 clusters and 2 of the 4 slices, with every queue at
# its full width and depth, so the cluster and slice indexes are one bit
THB_PNR_PARAMS_thb_xbar = CLUSTERS 2 SLICES 2

# L1: 8 of the 64 MSHRs, 4 of the 16 write-combining buffer entries and
# 2 of the 8 port slots, with every index at its full width
THB_PNR_PARAMS_thb_l1 = MSHRS 8 WCB_ENTRIES 4 SLOTS 2
