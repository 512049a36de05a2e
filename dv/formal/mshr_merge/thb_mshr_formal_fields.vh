// =============================================================================
// thb_mshr_formal_fields.vh
// L1 field widths for the MSHR formal proof
// =============================================================================

`include "thb_l1_fields_base.vh"

// Merge slot and count widths of two merged requests
`undef THB_L1_MERGE_W
`undef THB_L1_COUNT_W
`define THB_L1_MERGE_W         1
`define THB_L1_COUNT_W         2
