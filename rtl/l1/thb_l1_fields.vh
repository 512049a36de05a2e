// =============================================================================
// thb_l1_fields.vh
// L1 internal field layouts
// =============================================================================

`ifndef THB_L1_FIELDS_VH
`define THB_L1_FIELDS_VH

// =============================================================================
// Sizes
// =============================================================================

`define THB_L1_LINE_W          33
`define THB_L1_WAY_W           3
`define THB_L1_TAGE_W          29
`define THB_L1_DATAE_W         576
`define THB_L1_DATA_ROWS       64
`define THB_L1_DATA_ROW_W      6
`define THB_L1_SLOTS           8
`define THB_L1_SLOT_W          3
`define THB_L1_MERGE_W         3
`define THB_L1_COUNT_W         4
`define THB_L1_FILLBUFS        2
`define THB_L1_SENDQ_DEPTH     16
`define THB_L1_SENDQ_W         5

// =============================================================================
// Core request record, as held in the request queue
// =============================================================================

`define THB_CR_OP_LSB          0
`define THB_CR_OP_MSB          1
`define THB_CR_SCOPE_LSB       2
`define THB_CR_SCOPE_MSB       3
`define THB_CR_SEM_LSB         4
`define THB_CR_SEM_MSB         5
`define THB_CR_MTYPE_LSB       6
`define THB_CR_MTYPE_MSB       7
`define THB_CR_WAVE_LSB        8
`define THB_CR_WAVE_MSB        13
`define THB_CR_TAG_LSB         14
`define THB_CR_TAG_MSB         22
`define THB_CR_ADDR_LSB        23
`define THB_CR_ADDR_MSB        62
`define THB_CR_MASK_LSB        63
`define THB_CR_MASK_MSB        126
`define THB_CR_WDATA_LSB       127
`define THB_CR_WDATA_MSB       638
`define THB_CR_AMO_OP_LSB      639
`define THB_CR_AMO_OP_MSB      642
`define THB_CR_AMO_SIZE        643
`define THB_CR_AMO_CMP_LSB     644
`define THB_CR_AMO_CMP_MSB     707
`define THB_CR_W               708

// =============================================================================
// Merged request of an MSHR
// =============================================================================

`define THB_MR_TAG_LSB         0
`define THB_MR_TAG_MSB         8
`define THB_MR_WAVE_LSB        9
`define THB_MR_WAVE_MSB        14
`define THB_MR_CHUNK           15
`define THB_MR_EPOCH           16
`define THB_MR_ACQ             17
`define THB_MR_W               18

// Merged-request RAM word: the entry, then its SECDED check bits
`define THB_MR_CHECK_W         6
`define THB_MR_CODE_W          24

// =============================================================================
// Transit beat code word (WCB data RAM, scope acquire RAM)
// =============================================================================

// Each 64-bit granule carries a poison bit and SECDED over both. A row holds
// eight granules of {check, poison, data}.
`define THB_TB_GRANULES        8
`define THB_TB_DATA_W          64
`define THB_TB_CHECK_W         8
`define THB_TB_GRANULE_W       73
`define THB_TB_W               584

// =============================================================================
// Send queue command
// =============================================================================

`define THB_SC_KIND_W          3
`define THB_SC_MSHR            3'd0
`define THB_SC_WCB             3'd1
`define THB_SC_SLOT            3'd2
`define THB_SC_BARRIER         3'd3
`define THB_SC_ACQUIRE         3'd4
`define THB_SC_INDEX_LSB       3
`define THB_SC_INDEX_MSB       8
`define THB_SC_W               9

// =============================================================================
// Crossbar source index of the L1 unit
// =============================================================================

`define THB_L1_SRC_MSHR        7'd0
`define THB_L1_SRC_WCB         7'd64
`define THB_L1_SRC_SLOT        7'd80
`define THB_L1_SRC_BARRIER     7'd96
`define THB_L1_SRC_ACQUIRE     7'd97

`endif
