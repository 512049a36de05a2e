// =============================================================================
// thb_meta_fields.vh
// Metadata cache internal fields and codes
// =============================================================================

`ifndef THB_META_FIELDS_VH
`define THB_META_FIELDS_VH

// =============================================================================
// Geometry
// =============================================================================

`define THB_META_WAYS         4
`define THB_META_SETS         64
`define THB_META_SET_W        6
`define THB_META_ROW_W        8
`define THB_META_LINE_W       34
`define THB_META_WORDS        8
`define THB_META_CODES        128
`define THB_META_WAIT         32

// =============================================================================
// Tag entry, before its 7-bit SECDED code
// =============================================================================

// Tag is {A[39:14], A[7:6]}, the set is A[13:8]
`define THB_MTE_VALID         0
`define THB_MTE_DIRTY         1
`define THB_MTE_TAG_LSB       2
`define THB_MTE_TAG_MSB       29
`define THB_MTE_TAG_W         28
`define THB_MTE_W             30
`define THB_MTE_CHECK_W       7
`define THB_MTE_CODED_W       37

// =============================================================================
// Data actions of the decide stage
// =============================================================================

`define THB_META_ACT_W        3
`define THB_META_ACT_NONE     3'd0
`define THB_META_ACT_READ     3'd1
`define THB_META_ACT_WRITE    3'd2
`define THB_META_ACT_CLEAR    3'd3
`define THB_META_ACT_FILL     3'd4
`define THB_META_ACT_UNKNOWN  3'd5

// Pipeline source kinds
`define THB_META_KIND_W       2
`define THB_META_KIND_CODE    2'd0
`define THB_META_KIND_REPLAY  2'd1
`define THB_META_KIND_FILL    2'd2
`define THB_META_KIND_MAINT   2'd3

`endif
