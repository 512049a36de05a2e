// =============================================================================
// thb_mshr_formal_defs.vh
// L1 MSHR sizes for its formal proof
// =============================================================================

`include "thb_defs_base.vh"

// Two MSHRs of two merged requests, and one byte a beat
`undef THB_L1_MSHRS
`undef THB_L1_MSHR_W
`undef THB_L1_MERGE
`undef THB_BEAT_W
`undef THB_MASK_W
`define THB_L1_MSHRS          2
`define THB_L1_MSHR_W         1
`define THB_L1_MERGE          2
`define THB_BEAT_W            8
`define THB_MASK_W            1
