// =============================================================================
// thb_regs.svh
// Register map values mirrored from the C header
// =============================================================================

// Kept by hand line for line with include/thb_regs.h, so the testbench can
// compare the header's values with its own register table.

`ifndef THB_REGS_SVH
`define THB_REGS_SVH

// =============================================================================
// Identification and control
// =============================================================================

`define THB_HDR_ID                      16'h0000
`define THB_HDR_VERSION                 16'h0004
`define THB_HDR_STATUS                  16'h0008
`define THB_HDR_WCB_IDLE                16'h0100
`define THB_HDR_MEM_RETRY               16'h0104
`define THB_HDR_MEM_TIMEOUT             16'h0108
`define THB_HDR_SCRUB_CTRL              16'h010C

`define THB_HDR_ID_VALUE                32'h54484232
`define THB_HDR_VERSION_VALUE           32'h00000100

`define THB_HDR_STATUS_INIT_DONE        (32'h1 << 0)
`define THB_HDR_STATUS_MAINT_BUSY       (32'h1 << 1)
`define THB_HDR_STATUS_SLICE_QUAR_SHIFT 4
`define THB_HDR_STATUS_SLICE_QUAR_MASK  (32'hF << `THB_HDR_STATUS_SLICE_QUAR_SHIFT)

`define THB_HDR_WCB_IDLE_MASK           32'hFFFF
`define THB_HDR_MEM_RETRY_MASK          32'hF
`define THB_HDR_MEM_TIMEOUT_MASK        32'hFFFF
`define THB_HDR_MEM_TIMEOUT_UNIT        64

`define THB_HDR_SCRUB_ENABLE            (32'h1 << 0)
`define THB_HDR_SCRUB_INTERVAL_SHIFT    8
`define THB_HDR_SCRUB_INTERVAL_MASK     (32'hFFFFFF << `THB_HDR_SCRUB_INTERVAL_SHIFT)

// =============================================================================
// Maintenance
// =============================================================================

`define THB_HDR_MAINT_CMD               16'h0200
`define THB_HDR_MAINT_START_LO          16'h0204
`define THB_HDR_MAINT_START_HI          16'h0208
`define THB_HDR_MAINT_END_LO            16'h020C
`define THB_HDR_MAINT_END_HI            16'h0210
`define THB_HDR_MAINT_STATUS            16'h0214

`define THB_HDR_MAINT_OP_MASK           32'h7
`define THB_HDR_MAINT_OP_FLUSH_RANGE    1
`define THB_HDR_MAINT_OP_INVAL_RANGE    2
`define THB_HDR_MAINT_OP_FLUSH_ALL      3
`define THB_HDR_MAINT_OP_INVAL_ALL      4
`define THB_HDR_MAINT_OP_FAST_CLEAR     5
`define THB_HDR_MAINT_OP_DECOMPRESS     6
`define THB_HDR_MAINT_SURFACE_SHIFT     8
`define THB_HDR_MAINT_SURFACE_MASK      (32'hF << `THB_HDR_MAINT_SURFACE_SHIFT)
`define THB_HDR_MAINT_START             (32'h1 << 31)

`define THB_HDR_MAINT_STATUS_BUSY       (32'h1 << 0)
`define THB_HDR_MAINT_STATUS_DONE       (32'h1 << 1)
`define THB_HDR_MAINT_STATUS_WRITE_ERR  (32'h1 << 2)

// =============================================================================
// Errors and interrupts
// =============================================================================

`define THB_HDR_IRQ_STATUS              16'h0300
`define THB_HDR_IRQ_ENABLE              16'h0304
`define THB_HDR_FIRST_ERR_ADDR_LO       16'h0308
`define THB_HDR_FIRST_ERR_ADDR_HI       16'h030C
`define THB_HDR_FIRST_ERR_INFO          16'h0310
`define THB_HDR_CE_COUNT                16'h0314
`define THB_HDR_UE_COUNT                16'h0318
`define THB_HDR_ERRQ_STATUS             16'h0320
`define THB_HDR_ERRQ_ADDR_LO            16'h0324
`define THB_HDR_ERRQ_ADDR_HI            16'h0328
`define THB_HDR_ERRQ_INFO               16'h032C
`define THB_HDR_ERRQ_POP                16'h0330

`define THB_HDR_ERR_GROUPS              8
`define THB_HDR_GROUP_CE_COUNT(group)   (16'h0340 + (group) * 8)
`define THB_HDR_GROUP_UE_COUNT(group)   (16'h0344 + (group) * 8)

`define THB_HDR_IRQ_CORRECTED           (32'h1 << 0)
`define THB_HDR_IRQ_UNCORRECTED         (32'h1 << 1)
`define THB_HDR_IRQ_ERRQ_OVERFLOW       (32'h1 << 2)
`define THB_HDR_IRQ_MAINT_DONE          (32'h1 << 3)
`define THB_HDR_IRQ_QUAR_OVERFLOW       (32'h1 << 4)
`define THB_HDR_IRQ_FATAL               (32'h1 << 5)

`define THB_HDR_ERR_INFO_VALID          (32'h1 << 31)
`define THB_HDR_ERR_INFO_UNCORRECTED    (32'h1 << 30)
`define THB_HDR_ERR_INFO_SOURCE_SHIFT   24
`define THB_HDR_ERR_INFO_SOURCE_MASK    (32'hF << `THB_HDR_ERR_INFO_SOURCE_SHIFT)
`define THB_HDR_ERR_INFO_UNIT_SHIFT     16
`define THB_HDR_ERR_INFO_UNIT_MASK      (32'hF << `THB_HDR_ERR_INFO_UNIT_SHIFT)
`define THB_HDR_ERR_INFO_SYNDROME_MASK  32'hFF

`define THB_HDR_ERRQ_COUNT_MASK         32'h3F
`define THB_HDR_ERRQ_DROPPED_SHIFT      16
`define THB_HDR_ERRQ_DROPPED_MASK       (32'hFFFF << `THB_HDR_ERRQ_DROPPED_SHIFT)

// Error sources
`define THB_HDR_ERR_SRC_L1_TAG          0
`define THB_HDR_ERR_SRC_L1_DATA         1
`define THB_HDR_ERR_SRC_L2_TAG          2
`define THB_HDR_ERR_SRC_L2_DATA         3
`define THB_HDR_ERR_SRC_META_TAG        4
`define THB_HDR_ERR_SRC_META_DATA       5
`define THB_HDR_ERR_SRC_WBB             6
`define THB_HDR_ERR_SRC_AXI_READ        7
`define THB_HDR_ERR_SRC_AXI_WRITE       8
`define THB_HDR_ERR_SRC_TIMEOUT         9
`define THB_HDR_ERR_SRC_DECOMP          10
`define THB_HDR_ERR_SRC_QUARANTINE      11
`define THB_HDR_ERR_SRC_POISON_READ     12
`define THB_HDR_ERR_SRC_SCRUB           13
`define THB_HDR_ERR_SRC_TRANSIT         14
`define THB_HDR_ERR_SRC_FATAL           15

// Transit RAM identifiers, in the syndrome field of sources 14 and 15
`define THB_HDR_TRAM_L1_MSHR            8'h01
`define THB_HDR_TRAM_L1_WCB_DATA        8'h02
`define THB_HDR_TRAM_L1_WCB_CTRL        8'h03
`define THB_HDR_TRAM_L1_FILL            8'h04
`define THB_HDR_TRAM_SCOPE              8'h05
`define THB_HDR_TRAM_XBAR_REQ           8'h10
`define THB_HDR_TRAM_XBAR_WDATA         8'h11
`define THB_HDR_TRAM_XBAR_RSP           8'h12
`define THB_HDR_TRAM_XBAR_ACK           8'h13
`define THB_HDR_TRAM_L2_WAIT_DATA       8'h20
`define THB_HDR_TRAM_L2_WAIT_CTRL       8'h21
`define THB_HDR_TRAM_L2_RSP_HOLD        8'h22
`define THB_HDR_TRAM_L2_RSP_QUEUE       8'h23
`define THB_HDR_TRAM_L2_FILL_PAYLOAD    8'h24
`define THB_HDR_TRAM_L2_EVICT_QUEUE     8'h25
`define THB_HDR_TRAM_L2_OTHER           8'h26

// Unit field of a crossbar record
`define THB_HDR_ERR_UNIT_XBAR           4

// Source groups of the counters
`define THB_HDR_ERR_GROUP_L1            0
`define THB_HDR_ERR_GROUP_L2_TAG        1
`define THB_HDR_ERR_GROUP_L2_DATA       2
`define THB_HDR_ERR_GROUP_META          3
`define THB_HDR_ERR_GROUP_WBB           4
`define THB_HDR_ERR_GROUP_MEMORY        5
`define THB_HDR_ERR_GROUP_SCRUB         6
`define THB_HDR_ERR_GROUP_TRANSIT       7

// =============================================================================
// Quarantine, per slice
// =============================================================================

`define THB_HDR_QUAR_BASE(slice)        (16'h0400 + (slice) * 16'h0100)
`define THB_HDR_QUAR_VALID(slice)       (`THB_HDR_QUAR_BASE(slice) + 16'h00)
`define THB_HDR_QUAR_CLEAR(slice)       (`THB_HDR_QUAR_BASE(slice) + 16'h04)
`define THB_HDR_QUAR_ENTRY_LO(slice, i) (`THB_HDR_QUAR_BASE(slice) + 16'h80 + (i) * 8)
`define THB_HDR_QUAR_ENTRY_HI(slice, i) (`THB_HDR_QUAR_BASE(slice) + 16'h84 + (i) * 8)

`define THB_HDR_QUAR_ENTRIES            16
`define THB_HDR_QUAR_SLICE_WHOLE        (32'h1 << 31)
`define THB_HDR_QUAR_ENTRY_BLOCK        (32'h1 << 1)
`define THB_HDR_QUAR_ENTRY_SET          (32'h1 << 0)
`define THB_HDR_QUAR_ENTRY_ADDR_MASK    32'hFFFFFF80

// =============================================================================
// Surface table
// =============================================================================

`define THB_HDR_SURFACES                16
`define THB_HDR_SURF_BASE(n)            (16'h1000 + (n) * 16'h0020)
`define THB_HDR_SURF_CTRL(n)            (`THB_HDR_SURF_BASE(n) + 16'h00)
`define THB_HDR_SURF_BASE_LO(n)         (`THB_HDR_SURF_BASE(n) + 16'h04)
`define THB_HDR_SURF_BASE_HI(n)         (`THB_HDR_SURF_BASE(n) + 16'h08)
`define THB_HDR_SURF_SIZE(n)            (`THB_HDR_SURF_BASE(n) + 16'h0C)
`define THB_HDR_SURF_CLEAR(n)           (`THB_HDR_SURF_BASE(n) + 16'h10)
`define THB_HDR_SURF_META_LO(n)         (`THB_HDR_SURF_BASE(n) + 16'h14)
`define THB_HDR_SURF_META_HI(n)         (`THB_HDR_SURF_BASE(n) + 16'h18)

`define THB_HDR_SURF_CTRL_ENABLE        (32'h1 << 0)
`define THB_HDR_SURF_CTRL_COMPRESS      (32'h1 << 1)
`define THB_HDR_SURF_CTRL_FMT_SHIFT     4
`define THB_HDR_SURF_CTRL_FMT_MASK      (32'h3 << `THB_HDR_SURF_CTRL_FMT_SHIFT)
`define THB_HDR_SURF_FMT_D16            0
`define THB_HDR_SURF_FMT_D24            1
`define THB_HDR_SURF_FMT_D32F           2

`define THB_HDR_SURF_SIZE_PITCH_MASK    32'hFFF
`define THB_HDR_SURF_SIZE_HEIGHT_SHIFT  16
`define THB_HDR_SURF_SIZE_HEIGHT_MASK   (32'hFFF << `THB_HDR_SURF_SIZE_HEIGHT_SHIFT)

`define THB_HDR_SURF_BASE_ALIGN         32'h10000
`define THB_HDR_SURF_META_ALIGN         32'h100

// =============================================================================
// Depth block codes in the metadata
// =============================================================================

`define THB_HDR_ZCODE_RAW               4'h0
`define THB_HDR_ZCODE_CLEAR             4'h1
`define THB_HDR_ZCODE_P1_8X8            4'h2
`define THB_HDR_ZCODE_P2_8X8            4'h3
`define THB_HDR_ZCODE_P1_4X4            4'h4
`define THB_HDR_ZCODE_PX_4X4            4'h5
`define THB_HDR_ZCODE_OFS12             4'h6
`define THB_HDR_ZCODE_OFS16             4'h7
`define THB_HDR_ZCODE_POISON            4'hF

`endif
