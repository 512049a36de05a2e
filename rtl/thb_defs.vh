// =============================================================================
// thb_defs.vh
// Shared widths, encodings and packet fields
// =============================================================================

`ifndef THB_DEFS_VH
`define THB_DEFS_VH

// =============================================================================
// Block geometry
// =============================================================================

`define THB_NUM_CLUSTERS      8
`define THB_CLUSTER_W         3
`define THB_NUM_SLICES        4
`define THB_SLICE_W           2
`define THB_ADDR_W            40
`define THB_BEAT_BYTES        64
`define THB_BEAT_W            512
`define THB_MASK_W            64
`define THB_POISON_W          8
`define THB_SECTOR_BYTES      32
`define THB_LINE_BYTES        128
`define THB_BLOCK_BYTES       256
`define THB_BEAT_INDEX_W      2

// Address fields
`define THB_ADDR_CHUNK_LSB    6
`define THB_ADDR_LINE_LSB     7
`define THB_ADDR_BLOCK_LSB    8
`define THB_ADDR_SLICE_LSB    8
`define THB_ADDR_SLICE_MSB    9
`define THB_ADDR_FOLD_LSB     10

// =============================================================================
// Cluster request port (s_core)
// =============================================================================

`define THB_WAVES             64
`define THB_WAVE_W            6
`define THB_CORE_TAG_W        9

`define THB_OP_W              2
`define THB_OP_LOAD           2'd0
`define THB_OP_STORE          2'd1
`define THB_OP_ATOMIC         2'd2
`define THB_OP_FENCE          2'd3

`define THB_SCOPE_W           2
`define THB_SCOPE_WG          2'd0
`define THB_SCOPE_AGENT       2'd1
`define THB_SCOPE_SYSTEM      2'd2

`define THB_SEM_W             2
`define THB_SEM_NONE          2'd0
`define THB_SEM_ACQ           2'd1
`define THB_SEM_REL           2'd2
`define THB_SEM_ACQ_REL       2'd3

`define THB_MTYPE_W           2
`define THB_MTYPE_AGENT       2'd0
`define THB_MTYPE_SYSTEM      2'd1
`define THB_MTYPE_UNCACHED    2'd2

// Atomic opcodes
`define THB_AMO_OP_W          4
`define THB_AMO_ADD           4'd0
`define THB_AMO_AND           4'd1
`define THB_AMO_OR            4'd2
`define THB_AMO_XOR           4'd3
`define THB_AMO_SMIN          4'd4
`define THB_AMO_SMAX          4'd5
`define THB_AMO_UMIN          4'd6
`define THB_AMO_UMAX          4'd7
`define THB_AMO_SWAP          4'd8
`define THB_AMO_CAS           4'd9

`define THB_AMO_SIZE_32       1'b0
`define THB_AMO_SIZE_64       1'b1
`define THB_AMO_DATA_W        64

// =============================================================================
// Depth back-end port (s_zb)
// =============================================================================

`define THB_ZB_TAG_W          6

// Transfer sizes, shared with the crossbar request
`define THB_SIZE_W            2
`define THB_SIZE_32           2'd0
`define THB_SIZE_64           2'd1
`define THB_SIZE_128          2'd2
`define THB_SIZE_256          2'd3

// =============================================================================
// Crossbar request packet (cluster to slice)
// =============================================================================

`define THB_XOP_W             3
`define THB_XOP_READ          3'd0
`define THB_XOP_WRITE         3'd1
`define THB_XOP_ATOMIC        3'd2
`define THB_XOP_SYS_BARRIER   3'd3
`define THB_XOP_SYS_ACQUIRE   3'd4

// Source of a request: L1 or depth back end, and an index the source owns
`define THB_UNIT_L1           1'b0
`define THB_UNIT_ZB           1'b1
`define THB_SRC_INDEX_W       7

// Field positions
`define THB_XREQ_OP_LSB       0
`define THB_XREQ_OP_MSB       2
`define THB_XREQ_MTYPE_LSB    3
`define THB_XREQ_MTYPE_MSB    4
`define THB_XREQ_SYSSCOPE     5
`define THB_XREQ_SIZE_LSB     6
`define THB_XREQ_SIZE_MSB     7
`define THB_XREQ_ADDR_LSB     8
`define THB_XREQ_ADDR_MSB     47
`define THB_XREQ_AMO_OP_LSB   48
`define THB_XREQ_AMO_OP_MSB   51
`define THB_XREQ_AMO_SIZE     52
`define THB_XREQ_AMO_CMP_LSB  53
`define THB_XREQ_AMO_CMP_MSB  116
`define THB_XREQ_UNIT         117
`define THB_XREQ_INDEX_LSB    118
`define THB_XREQ_INDEX_MSB    124
`define THB_XREQ_W            125

// =============================================================================
// Crossbar write-data beat (cluster to slice)
// =============================================================================

`define THB_XWD_DATA_LSB      0
`define THB_XWD_DATA_MSB      511
`define THB_XWD_MASK_LSB      512
`define THB_XWD_MASK_MSB      575
`define THB_XWD_POISON_LSB    576
`define THB_XWD_POISON_MSB    583
`define THB_XWD_LAST          584
`define THB_XWD_W             585

// =============================================================================
// Crossbar response data beat (slice to cluster)
// =============================================================================

`define THB_XRSP_DATA_LSB     0
`define THB_XRSP_DATA_MSB     511
`define THB_XRSP_ERR          512
`define THB_XRSP_LAST         513
`define THB_XRSP_BEAT_LSB     514
`define THB_XRSP_BEAT_MSB     515
`define THB_XRSP_UNIT         516
`define THB_XRSP_INDEX_LSB    517
`define THB_XRSP_INDEX_MSB    523
`define THB_XRSP_W            524

// =============================================================================
// Crossbar acknowledgement (slice to cluster)
// =============================================================================

`define THB_XACK_ERR          0
`define THB_XACK_UNIT         1
`define THB_XACK_INDEX_LSB    2
`define THB_XACK_INDEX_MSB    8
`define THB_XACK_W            9

// Queue depths behind the credits
`define THB_XREQ_QDEPTH       4
`define THB_XWD_QDEPTH        8
`define THB_XRSP_QDEPTH       8
`define THB_XACK_QDEPTH       4
`define THB_XREQ_CREDIT_W     3
`define THB_XWD_CREDIT_W      4
`define THB_XRSP_CREDIT_W     4
`define THB_XACK_CREDIT_W     3

// =============================================================================
// L1 geometry
// =============================================================================

`define THB_L1_WAYS           8
`define THB_L1_SETS           32
`define THB_L1_SET_W          5
`define THB_L1_TAG_W          28
`define THB_L1_MSHRS          64
`define THB_L1_MSHR_W         6
`define THB_L1_MERGE          8
`define THB_L1_WCB_ENTRIES    16
`define THB_L1_WCB_W          4

// =============================================================================
// L2 slice geometry
// =============================================================================

`define THB_L2_WAYS           16
`define THB_L2_WAY_W          4
`define THB_L2_SETS           512
`define THB_L2_SET_W          9
`define THB_L2_SET_LSB        10
`define THB_L2_SET_MSB        18
`define THB_L2_TAG_HI_LSB     19
`define THB_L2_SECTORS        4
`define THB_L2_TRACKERS       128
`define THB_L2_TRK_W          7
`define THB_L2_WBB_ENTRIES    128
`define THB_L2_WBB_W          7
`define THB_L2_QUAR_ENTRIES   16
`define THB_L2_QUAR_ENTRY_W   35
`define THB_L2_QUAR_TABLE_W   560
`define THB_L2_WBB_META       4
`define THB_L2_DATA_BANKS     4
`define THB_L2_BANK_ROWS      4096
`define THB_L2_BANK_ROW_W     12

// Tag entry fields, before its SECDED code
`define THB_L2_TAG_W          22
`define THB_TE_TAG_LSB        0
`define THB_TE_TAG_MSB        21
`define THB_TE_VALID_LSB      22
`define THB_TE_VALID_MSB      25
`define THB_TE_DIRTY_LSB      26
`define THB_TE_DIRTY_MSB      29
`define THB_TE_POISON_LSB     30
`define THB_TE_POISON_MSB     33
`define THB_TE_SYSCOH         34
`define THB_TE_SYSGEN         35
// A managed entry is never system-coherent, so bit 35 marks it stored raw
`define THB_TE_RAW            35
`define THB_TE_MANAGED        36
`define THB_TE_PENDING        37
`define THB_TE_TRK_LSB        38
`define THB_TE_TRK_MSB        44
// Line of a managed pair that a client wrote since its block was fetched
`define THB_TE_WRITTEN        45
`define THB_TE_W              46
`define THB_TE_CHECK_W        7
`define THB_TE_CODED_W        53

// SECDED per 64-bit word
`define THB_ECC64_CHECK_W     8
`define THB_ECC64_CODED_W     72

// =============================================================================
// Depth codec
// =============================================================================

`define THB_ZCODE_W           4
`define THB_ZCODE_RAW         4'h0
`define THB_ZCODE_CLEAR       4'h1
`define THB_ZCODE_P1_8X8      4'h2
`define THB_ZCODE_P2_8X8      4'h3
`define THB_ZCODE_P1_4X4      4'h4
`define THB_ZCODE_PX_4X4      4'h5
`define THB_ZCODE_OFS12       4'h6
`define THB_ZCODE_OFS16       4'h7
`define THB_ZCODE_POISON      4'hF

`define THB_ZFMT_W            2
`define THB_ZFMT_D16          2'd0
`define THB_ZFMT_D24          2'd1
`define THB_ZFMT_D32F         2'd2

// =============================================================================
// Surface table entry (broadcast from the RAS unit to every slice)
// =============================================================================

`define THB_SURFACES          16
`define THB_SURF_INDEX_W      4
`define THB_SURF_ENABLE       0
`define THB_SURF_COMPRESS     1
`define THB_SURF_FMT_LSB      2
`define THB_SURF_FMT_MSB      3
`define THB_SURF_BASE_LSB     4
`define THB_SURF_BASE_MSB     27
`define THB_SURF_PITCH_LSB    28
`define THB_SURF_PITCH_MSB    39
`define THB_SURF_HEIGHT_LSB   40
`define THB_SURF_HEIGHT_MSB   51
`define THB_SURF_CLEAR_LSB    52
`define THB_SURF_CLEAR_MSB    83
`define THB_SURF_META_LSB     84
`define THB_SURF_META_MSB     115
`define THB_SURF_W            116
`define THB_SURF_BASE_ALIGN   16
`define THB_SURF_META_ALIGN   8
`define THB_SURF_DIM_W        12

// =============================================================================
// Metadata cache boundary
// =============================================================================

`define THB_META_OP_W         2
`define THB_META_OP_READ      2'd0
`define THB_META_OP_WRITE     2'd1
`define THB_META_OP_CLEAR     2'd2
`define THB_META_TAG_W        7
`define THB_META_NIBBLE_W     7
`define THB_META_TRK_W        4
`define THB_META_TRACKERS     16
`define THB_META_MAINT_W      2
`define THB_META_MAINT_FLUSH  2'd1
`define THB_META_MAINT_INVAL  2'd2
`define THB_META_LINE_LSB     6

// =============================================================================
// Maintenance commands (RAS unit to slices)
// =============================================================================

`define THB_MAINT_OP_W        3
`define THB_MAINT_NONE        3'd0
`define THB_MAINT_FLUSH_RANGE 3'd1
`define THB_MAINT_INVAL_RANGE 3'd2
`define THB_MAINT_FLUSH_ALL   3'd3
`define THB_MAINT_INVAL_ALL   3'd4
`define THB_MAINT_FAST_CLEAR  3'd5
`define THB_MAINT_DECOMPRESS  3'd6

// =============================================================================
// Error event record (every unit to the RAS unit)
// =============================================================================

`define THB_EVT_SEV_CORRECTED   1'b0
`define THB_EVT_SEV_UNCORRECTED 1'b1

`define THB_EVT_SRC_W         4
`define THB_EVT_L1_TAG        4'd0
`define THB_EVT_L1_DATA       4'd1
`define THB_EVT_L2_TAG        4'd2
`define THB_EVT_L2_DATA       4'd3
`define THB_EVT_META_TAG      4'd4
`define THB_EVT_META_DATA     4'd5
`define THB_EVT_WBB           4'd6
`define THB_EVT_AXI_READ      4'd7
`define THB_EVT_AXI_WRITE     4'd8
`define THB_EVT_TIMEOUT       4'd9
`define THB_EVT_DECOMP        4'd10
`define THB_EVT_QUARANTINE    4'd11
`define THB_EVT_POISON_READ   4'd12
`define THB_EVT_SCRUB         4'd13
`define THB_EVT_TRANSIT       4'd14
`define THB_EVT_FATAL         4'd15

// Transit RAM identifiers, carried in the syndrome field of sources 14 and 15
`define THB_TRAM_ID_W              8
`define THB_TRAM_L1_MSHR           8'h01
`define THB_TRAM_L1_WCB_DATA       8'h02
`define THB_TRAM_L1_WCB_CTRL       8'h03
`define THB_TRAM_L1_FILL           8'h04
`define THB_TRAM_SCOPE             8'h05
`define THB_TRAM_XBAR_REQ          8'h10
`define THB_TRAM_XBAR_WDATA        8'h11
`define THB_TRAM_XBAR_RSP          8'h12
`define THB_TRAM_XBAR_ACK          8'h13
`define THB_TRAM_L2_WAIT_DATA      8'h20
`define THB_TRAM_L2_WAIT_CTRL      8'h21
`define THB_TRAM_L2_RSP_HOLD       8'h22
`define THB_TRAM_L2_RSP_QUEUE      8'h23
`define THB_TRAM_L2_FILL_PAYLOAD   8'h24
`define THB_TRAM_L2_EVICT_QUEUE    8'h25
`define THB_TRAM_L2_OTHER          8'h26

// Unit field of a crossbar record (slices are 0 to 3, clusters 8 to 15)
`define THB_EVT_UNIT_XBAR      4'd4

`define THB_EVT_SEV           0
`define THB_EVT_SRC_LSB       1
`define THB_EVT_SRC_MSB       4
`define THB_EVT_ADDR_LSB      5
`define THB_EVT_ADDR_MSB      44
`define THB_EVT_SYN_LSB       45
`define THB_EVT_SYN_MSB       52
`define THB_EVT_W             53

// =============================================================================
// Run-time configuration (RAS unit to the units)
// =============================================================================

`define THB_CFG_IDLE_W        16
`define THB_CFG_RETRY_W       4
`define THB_CFG_TIMEOUT_W     16
`define THB_TIMEOUT_PRESCALE  64
`define THB_CFG_SCRUB_W       24

// =============================================================================
// AXI memory port
// =============================================================================

`define THB_AXI_ID_W          8
`define THB_AXI_LEN_W         8
`define THB_AXI_ATOP_W        6
`define THB_AXI_RESP_OKAY     2'b00
`define THB_AXI_RESP_EXOKAY   2'b01
`define THB_AXI_RESP_SLVERR   2'b10
`define THB_AXI_RESP_DECERR   2'b11

// =============================================================================
// APB port
// =============================================================================

`define THB_APB_ADDR_W        16
`define THB_APB_DATA_W        32

`endif
