// =============================================================================
// thb_l2_tag_codes.vh
// Operation kinds, word and decisions of the tag pipeline
// =============================================================================

// Included inside a module body. No stage uses every code.
/* verilator lint_off UNUSEDPARAM */

// Operation kinds
localparam KIND_NEW = 3'd0;
localparam KIND_PARK = 3'd1;
localparam KIND_FILL = 3'd2;
localparam KIND_LINE = 3'd3;
localparam KIND_SWEEP = 3'd4;
localparam KIND_MAINT = 3'd5;

// Operation word: {maintenance tag, blk, set, trk, entry, na, rd, kind}
localparam OP_KIND_LSB = 0;
localparam OP_RD = 3;
localparam OP_NA = 4;
localparam OP_ENTRY_LSB = 5;
localparam OP_TRK_LSB = OP_ENTRY_LSB + `THB_L2_WAIT_W;
localparam OP_SET_LSB = OP_TRK_LSB + `THB_L2_TRK_W;
localparam OP_BLK = OP_SET_LSB + `THB_L2_SET_W;
localparam OP_TAG_LSB = OP_BLK + 1;

// Decisions of a lookup
localparam D_NONE = 5'd0;
localparam D_EMPTY = 5'd1;
localparam D_JOIN_NA = 5'd2;
localparam D_ALLOC_NA = 5'd3;
localparam D_REUSE_NA = 5'd4;
localparam D_UNC_WRITE = 5'd5;
localparam D_PARK_SET = 5'd6;
localparam D_PARK_ON = 5'd7;
localparam D_JOIN = 5'd8;
localparam D_HIT_READ = 5'd9;
localparam D_HIT_WRITE = 5'd10;
localparam D_HIT_WT = 5'd11;
localparam D_SECTOR_MISS = 5'd12;
localparam D_WT_MISS = 5'd13;
localparam D_ALLOC_NOFILL = 5'd14;
localparam D_ALLOC_FILL = 5'd15;
localparam D_ATOMIC = 5'd16;
localparam D_BARRIER = 5'd17;
localparam D_ACQUIRE = 5'd18;
localparam D_MANAGED_ERR = 5'd19;
localparam D_PAIR_FILL = 5'd20;
localparam D_PAIR_NOFILL = 5'd21;
localparam D_RESPIN = 5'd22;
localparam D_HOLD = 5'd23;
/* verilator lint_on UNUSEDPARAM */
