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

# Data array: two entries in each bank queue, one block in each side queue
# and 16 sets, so each word RAM has 128 rows (64 macros of 128 x 64 bits
# instead of 128 of 2,048 x 39). Banks, words, widths and stages are kept.
THB_PNR_PARAMS_thb_l2_data = QUEUE_DEPTH 2 SIDE_DEPTH 1 SET_W 4

# Metadata cache: 16 sets of four ways (64 data rows, 16 macros instead of
# 32), four trackers, eight wait entries and four surfaces. The tag grows by
# the two set bits it loses. Ways, words, codes per tracker, the write-back
# queue and the stages are kept.
THB_PNR_PARAMS_thb_meta = SET_W 4 TRACKERS 4 TRK_W 2 WAIT_ENTRIES 8 SURFACES 4 SURF_INDEX_W 2

# Memory interface core: 8 data and 2 metadata read slots, 8 data, 4
# metadata and 4 atomic IDs in a 16-ID context space, and 16 write-back
# entries (12 data, 4 metadata, 15 macros of 32 x 46 bits instead of 22 of
# 128 x 64). Port widths, beats, retry, timeout and atomic logic are kept.
THB_PNR_PARAMS_thb_mif_core = DATA_SLOTS 8 META_SLOTS 2 DATA_IDS 8 META_IDS 4 ATOMIC_IDS 4 ATOMIC_ENTRY_W 2 ID_SPACE_W 4 WBB_ENTRIES 16 WBB_W 4

# Compressor: one input slot of two, two output buffers of four, the 24-bit
# plane lane without the 16-bit one, and one subtile region of four. The
# packer takes copies of the built lane and subtile for the others.
THB_PNR_PARAMS_thb_zcomp = INPUT_SLOTS 1 OBUF_DEPTH 2 PLANE_LANES 1 SUBTILES 1

# Decompressor: lanes of pixel columns 7 and 15 only (4 of 32 lanes, mask
# 0x8080), so four of its eight subtile decoders and four of its fifteen
# following beat FIFO slices. Both tile decoders stay.
THB_PNR_PARAMS_thb_zdecomp = LANE_COLUMNS 32896

# Trackers: 8 trackers and 8 wait entries of 128 each. Every tracker and
# entry keeps its fields, lists and picks, and indices keep their 7 bits.
THB_PNR_PARAMS_thb_l2_trk = TRACKERS 8 WAITS 8

# Maintenance: 4 surface table copies of 16, and 4 retry addresses of 16
THB_PNR_PARAMS_thb_l2_slice_maint = SURFACES 4 RETRY_DEPTH 4
