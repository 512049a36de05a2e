// =============================================================================
// thb_l2_trk_states.vh
// Tracker states
// =============================================================================

// Included inside a module body. Not every user needs every state.
/* verilator lint_off UNUSEDPARAM */
localparam ST_FREE = 4'd0;
localparam ST_START = 4'd1;
localparam ST_WAITW = 4'd2;
localparam ST_RDQ = 4'd3;
localparam ST_READ = 4'd4;
localparam ST_FILLQ = 4'd5;
localparam ST_FILLED = 4'd6;
localparam ST_DRAIN = 4'd7;
localparam ST_PARKING = 4'd8;
localparam ST_SIB = 4'd9;
localparam ST_SIBR = 4'd10;
localparam ST_CODE = 4'd11;
localparam ST_SLOT = 4'd12;
localparam ST_NODATA = 4'd13;
/* verilator lint_on UNUSEDPARAM */
