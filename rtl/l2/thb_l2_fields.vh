// =============================================================================
// thb_l2_fields.vh
// L2 slice internal field layouts
// =============================================================================

`ifndef THB_L2_FIELDS_VH
`define THB_L2_FIELDS_VH

// =============================================================================
// Sizes
// =============================================================================

`define THB_L2_WAITS          128
`define THB_L2_WAIT_W         7
`define THB_L2_NA_ENTRIES     16
`define THB_L2_DEST_W         18
`define THB_L2_LINE_W         33
`define THB_L2_SETWORD_W      23
`define THB_L2_SETWORD_CHECK  6
`define THB_L2_LRU_W          15
`define THB_L2_ROW_W          736
`define THB_L2_WDATA_W        584

// =============================================================================
// Wait entry descriptor, written at admission
// =============================================================================

`define THB_WD_OP_LSB         0
`define THB_WD_OP_MSB         2
`define THB_WD_MTYPE_LSB      3
`define THB_WD_MTYPE_MSB      4
`define THB_WD_SYSSCOPE       5
`define THB_WD_SIZE_LSB       6
`define THB_WD_SIZE_MSB       7
`define THB_WD_ADDR_LSB       8
`define THB_WD_ADDR_MSB       47
`define THB_WD_UNIT           48
`define THB_WD_INDEX_LSB      49
`define THB_WD_INDEX_MSB      55
`define THB_WD_CLUSTER_LSB    56
`define THB_WD_CLUSTER_MSB    58
`define THB_WD_PART           59
`define THB_WD_PRIMARY_LSB    60
`define THB_WD_PRIMARY_MSB    66
`define THB_WD_W              67

// =============================================================================
// Data macro, decide stage to data engine
// =============================================================================

`define THB_MAC_SET_LSB       0
`define THB_MAC_SET_MSB       8
`define THB_MAC_EV            9
`define THB_MAC_EV_WAY_LSB    10
`define THB_MAC_EV_WAY_MSB    13
`define THB_MAC_EV_HALF_LSB   14
`define THB_MAC_EV_HALF_MSB   15
`define THB_MAC_EV_WBB_LSB    16
`define THB_MAC_EV_WBB_MSB    22
`define THB_MAC_EV_DIRTY_LSB  23
`define THB_MAC_EV_DIRTY_MSB  26
`define THB_MAC_EV_POIS_LSB   27
`define THB_MAC_EV_POIS_MSB   30
`define THB_MAC_RD            31
`define THB_MAC_WR            32
`define THB_MAC_WAY_LSB       33
`define THB_MAC_WAY_MSB       36
`define THB_MAC_HALF_LSB      37
`define THB_MAC_HALF_MSB      38
`define THB_MAC_ENTRY_LSB     39
`define THB_MAC_ENTRY_MSB     45
`define THB_MAC_ERR           46
`define THB_MAC_ARRAY         47
`define THB_MAC_WBB           48
`define THB_MAC_WBB_LSB       49
`define THB_MAC_WBB_MSB       55
`define THB_MAC_SECT_LSB      56
`define THB_MAC_SECT_MSB      59
`define THB_MAC_START         60
`define THB_MAC_TRK_LSB       61
`define THB_MAC_TRK_MSB       67
`define THB_MAC_EV_MANAGED    68
`define THB_MAC_AMO           69
// Read hit whose asked sectors are clean and not managed
`define THB_MAC_CLEAN         70
// Read: poisoned sectors among those asked, failing only the beats that hold them
`define THB_MAC_POIS_LSB      71
`define THB_MAC_POIS_MSB      74
// Eviction: valid sectors of the victim
`define THB_MAC_EV_VALID_LSB  75
`define THB_MAC_EV_VALID_MSB  78
`define THB_MAC_W             79
// Macro queue, deep enough for every operation between A and D with slack
`define THB_L2_MAC_DEPTH      16
`define THB_L2_MACQ_W         5

// =============================================================================
// Response room of a wait entry's part, trackers to the tag arbiter
// =============================================================================

`define THB_RI_CLUSTER_LSB    0
`define THB_RI_CLUSTER_MSB    2
// Two beats: a 128-byte read or a line of a 256-byte read
`define THB_RI_TWO            3
// A line of a 256-byte read whose other line is not held yet needs four
`define THB_RI_FOUR           4
`define THB_RI_NEED           5
`define THB_RI_W              6

// =============================================================================
// Data array destination tag
// =============================================================================

`define THB_DEST_EVICT        15
// Write: whole-block fill from the data array's side queues. It shares the
// bit of THB_DEST_EVICT, which only reads carry.
`define THB_DEST_BLOCK        15
`define THB_DEST_ENTRY_LSB    0
`define THB_DEST_ENTRY_MSB    6
`define THB_DEST_CHUNK_LSB    7
`define THB_DEST_CHUNK_MSB    8
`define THB_DEST_ERR          9
`define THB_DEST_CLEAN        10
// Error-only read: the row holds no data of the line, so its check is not logged
`define THB_DEST_NODATA       11
`define THB_DEST_WBB_LSB      0
`define THB_DEST_WBB_MSB      6
`define THB_DEST_LAST         7
// Managed eviction beat: line of the block, which takes the place of the last
// flag because the compressor writes the WBB itself
`define THB_DEST_LINE         7
`define THB_DEST_DIRTY_LSB    8
`define THB_DEST_DIRTY_MSB    9
`define THB_DEST_POIS_LSB     10
`define THB_DEST_POIS_MSB     11
`define THB_DEST_ZCOMP        12
// Scrubber read, taken off the read beats before every other reader
`define THB_DEST_SCRUB        13
// Old word of an atomic: hazard-table entry and word of the half
`define THB_DEST_ATOMIC       14
`define THB_DEST_AENTRY_LSB   0
`define THB_DEST_AENTRY_MSB   3
`define THB_DEST_AWORD_LSB    4
`define THB_DEST_AWORD_MSB    6
// Eviction read: valid sectors of the half
`define THB_DEST_VALID_LSB    16
`define THB_DEST_VALID_MSB    17
// Write of the data engine that merges into its row: slot of its line in the
// engine's merge table, freed by the merge report
`define THB_DEST_MERGE        14
`define THB_DEST_SLOT_LSB     0
`define THB_DEST_SLOT_MSB     3
`define THB_L2_MERGE_SLOTS    16
// Write of the data engine: words whose bytes left the wait-data RAM with a
// double-bit error, written poisoned
`define THB_DEST_WPOIS_LSB    4
`define THB_DEST_WPOIS_MSB    11

// =============================================================================
// Fill write, trackers to data engine
// =============================================================================

`define THB_FW_DATA_LSB       0
`define THB_FW_DATA_MSB       511
`define THB_FW_MASK_LSB       512
`define THB_FW_MASK_MSB       575
`define THB_FW_SET_LSB        576
`define THB_FW_SET_MSB        584
`define THB_FW_WAY_LSB        585
`define THB_FW_WAY_MSB        588
`define THB_FW_HALF           589
`define THB_FW_TRK_LSB        590
`define THB_FW_TRK_MSB        596
`define THB_FW_LAST           597
`define THB_FW_W              598

// =============================================================================
// Tracker information seen by the decide stage
// =============================================================================

`define THB_TI_WAY_LSB        0
`define THB_TI_WAY_MSB        3
`define THB_TI_TAG_LSB        4
`define THB_TI_TAG_MSB        25
`define THB_TI_VALID_LSB      26
`define THB_TI_VALID_MSB      29
`define THB_TI_DIRTY_LSB      30
`define THB_TI_DIRTY_MSB      33
`define THB_TI_POISON_LSB     34
`define THB_TI_POISON_MSB     37
`define THB_TI_WRITTEN_LSB    38
`define THB_TI_WRITTEN_MSB    41
`define THB_TI_FETCH_LSB      42
`define THB_TI_FETCH_MSB      45
`define THB_TI_GEN            46
`define THB_TI_SYSCOH         47
`define THB_TI_ERR            48
`define THB_TI_NA             49
`define THB_TI_LNE            50
`define THB_TI_INFL_LSB       51
`define THB_TI_INFL_MSB       53
`define THB_TI_PARK_LAST      54
`define THB_TI_PAIR           55
`define THB_TI_WRITTEN_HI_LSB 56
`define THB_TI_WRITTEN_HI_MSB 59
`define THB_TI_POISON_HI_LSB  60
`define THB_TI_POISON_HI_MSB  63
`define THB_TI_BLOCK          64
`define THB_TI_SERVED         65
// Refetch of one line of a pair: the line the tracker fetches is TI_WAY[0]
`define THB_TI_ONE            66
// Written mark and raw mark of the pair before the refetch
`define THB_TI_KEEP_WRITTEN   67
`define THB_TI_KEEP_RAW       68
`define THB_TI_W              69

// =============================================================================
// Tracker allocation, decide stage to trackers
// =============================================================================

`define THB_TA_NA             0
`define THB_TA_LINE_LSB       1
`define THB_TA_LINE_MSB       33
`define THB_TA_WAY_LSB        34
`define THB_TA_WAY_MSB        37
`define THB_TA_FIRST_LSB      38
`define THB_TA_FIRST_MSB      39
`define THB_TA_COUNT_LSB      40
`define THB_TA_COUNT_MSB      42
`define THB_TA_GEN            43
`define THB_TA_SYSCOH         44
`define THB_TA_VALID_LSB      45
`define THB_TA_VALID_MSB      48
`define THB_TA_DIRTY_LSB      49
`define THB_TA_DIRTY_MSB      52
`define THB_TA_POISON_LSB     53
`define THB_TA_POISON_MSB     56
`define THB_TA_ENTRY_LSB      57
`define THB_TA_ENTRY_MSB      63
`define THB_TA_WAIT           64
`define THB_TA_WBB_LSB        65
`define THB_TA_WBB_MSB        71
`define THB_TA_PAIR           72
`define THB_TA_FMT_LSB        73
`define THB_TA_FMT_MSB        74
`define THB_TA_CLEAR_LSB      75
`define THB_TA_CLEAR_MSB      106
`define THB_TA_BLOCK          107
// Refetch of the line named by TA_WAY[0]. POISON then holds the poison of
// the other line, and KEEP_WRITTEN its written mark.
`define THB_TA_ONE            108
`define THB_TA_KEEP_WRITTEN   109
`define THB_TA_KEEP_RAW       110
`define THB_TA_W              111

// =============================================================================
// Block to decode, trackers to the decompressor feeder
// =============================================================================

`define THB_L2_ZSLOTS         32
`define THB_L2_ZSLOT_W        5

`define THB_ZB_TRK_LSB        0
`define THB_ZB_TRK_MSB        6
`define THB_ZB_SLOT_LSB       7
`define THB_ZB_SLOT_MSB       11
`define THB_ZB_CODE_LSB       12
`define THB_ZB_CODE_MSB       15
`define THB_ZB_FMT_LSB        16
`define THB_ZB_FMT_MSB        17
`define THB_ZB_CLEAR_LSB      18
`define THB_ZB_CLEAR_MSB      49
`define THB_ZB_LINE           50
`define THB_ZB_NODATA         51
`define THB_ZB_W              52

`endif
