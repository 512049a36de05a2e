// =============================================================================
// thb_ras_count.v
// Error counters per source group
// =============================================================================

`include "thb_defs.vh"

module thb_ras_count #(
    parameter SOURCES = `THB_NUM_SLICES + `THB_NUM_CLUSTERS + 1
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Events as registered by the record queue, slices first
    input  wire [           SOURCES-1:0] s_evt_valid,
    input  wire [SOURCES*`THB_EVT_W-1:0] s_evt_data,
    // Register access, word index inside the counter window
    input  wire [                   3:0] rd_index,
    output wire                          rd_hit,
    output wire [   `THB_APB_DATA_W-1:0] rd_data,
    input  wire                          clear_valid,
    input  wire [                   3:0] clear_index
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam EVT_W = `THB_EVT_W;
  localparam DATA_W = `THB_APB_DATA_W;
  localparam SRC_W = `THB_EVT_SRC_W;
  localparam GROUPS = 8;
  localparam COUNTERS = 2 * GROUPS;
  localparam SUM_W = 4;

  // Source groups
  localparam GROUP_L1 = 0;
  localparam GROUP_L2_TAG = 1;
  localparam GROUP_L2_DATA = 2;
  localparam GROUP_META = 3;
  localparam GROUP_WBB = 4;
  localparam GROUP_MEMORY = 5;
  localparam GROUP_SCRUB = 6;
  localparam GROUP_TRANSIT = 7;

  // ===========================================================================
  // Events per counter
  // ===========================================================================

  // Decompressor and quarantine records have no group and reach the totals only
  function automatic [GROUPS-1:0] group_of;
    input [SRC_W-1:0] code;
    begin
      group_of = {GROUPS{1'b0}};
      case (code)
        `THB_EVT_L1_TAG, `THB_EVT_L1_DATA: group_of[GROUP_L1] = 1'b1;
        `THB_EVT_L2_TAG: group_of[GROUP_L2_TAG] = 1'b1;
        `THB_EVT_L2_DATA: group_of[GROUP_L2_DATA] = 1'b1;
        `THB_EVT_META_TAG, `THB_EVT_META_DATA: group_of[GROUP_META] = 1'b1;
        `THB_EVT_WBB: group_of[GROUP_WBB] = 1'b1;
        `THB_EVT_AXI_READ, `THB_EVT_AXI_WRITE, `THB_EVT_TIMEOUT, `THB_EVT_POISON_READ:
        group_of[GROUP_MEMORY] = 1'b1;
        `THB_EVT_SCRUB: group_of[GROUP_SCRUB] = 1'b1;
        `THB_EVT_TRANSIT, `THB_EVT_FATAL: group_of[GROUP_TRANSIT] = 1'b1;
        default: group_of = {GROUPS{1'b0}};
      endcase
    end
  endfunction

  // Counter 2g counts corrected events of group g, 2g+1 uncorrected ones
  reg     [COUNTERS*SUM_W-1:0] adds;
  reg     [        GROUPS-1:0] groups;
  reg                          severity;
  integer                      source;
  integer                      group;

  always @(*) begin
    adds = {COUNTERS * SUM_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      groups   = group_of(s_evt_data[source*EVT_W+`THB_EVT_SRC_LSB+:SRC_W]);
      severity = s_evt_data[source*EVT_W+`THB_EVT_SEV];
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (s_evt_valid[source] && groups[group]) begin
          adds[(2*group+severity)*SUM_W+:SUM_W] = adds[(2*group+severity)*SUM_W+:SUM_W] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  reg     [DATA_W-1:0] count_reg [0:COUNTERS-1];
  reg     [DATA_W-1:0] count_next[0:COUNTERS-1];
  reg     [  DATA_W:0] count_sum;
  integer              counter;
  integer              index;

  // A clear in the same cycle as new events leaves the new events counted
  always @(*) begin
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      count_sum = {1'b0, (clear_valid && (clear_index == counter[3:0])) ? {DATA_W{1'b0}} :
          count_reg[counter]} + {{DATA_W - SUM_W + 1{1'b0}}, adds[counter*SUM_W+:SUM_W]};
      count_next[counter] = count_sum[DATA_W] ? {DATA_W{1'b1}} : count_sum[DATA_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < COUNTERS; index = index + 1) begin
      if (!rst_n) begin
        count_reg[index] <= {DATA_W{1'b0}};
      end else begin
        count_reg[index] <= count_next[index];
      end
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================

  // Every word of the window holds a counter
  assign rd_hit  = 1'b1;
  assign rd_data = rd_hit ? count_reg[rd_index] : {DATA_W{1'b0}};

endmodule
