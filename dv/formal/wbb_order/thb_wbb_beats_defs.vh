// =============================================================================
// thb_wbb_beats_defs.vh
// Write-back buffer sizes for its W beat proof
// =============================================================================

`include "thb_defs_base.vh"

// Four entries, one for metadata, and one 64-bit word a half
`undef THB_L2_WBB_ENTRIES
`undef THB_L2_WBB_W
`undef THB_L2_WBB_META
`undef THB_BEAT_W
`undef THB_MASK_W
`undef THB_POISON_W
`define THB_L2_WBB_ENTRIES    4
`define THB_L2_WBB_W          2
`define THB_L2_WBB_META       1
`define THB_BEAT_W            64
`define THB_MASK_W            8
`define THB_POISON_W          1
