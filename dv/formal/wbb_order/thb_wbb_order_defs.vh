// =============================================================================
// thb_wbb_order_defs.vh
// Write-back buffer sizes for its line order proof
// =============================================================================

`include "thb_defs_base.vh"

// Two entries, one for metadata, and one 64-bit word a half
`undef THB_L2_WBB_ENTRIES
`undef THB_L2_WBB_W
`undef THB_L2_WBB_META
`undef THB_BEAT_W
`undef THB_MASK_W
`undef THB_POISON_W
`define THB_L2_WBB_ENTRIES    2
`define THB_L2_WBB_W          1
`define THB_L2_WBB_META       1
`define THB_BEAT_W            64
`define THB_MASK_W            8
`define THB_POISON_W          1
