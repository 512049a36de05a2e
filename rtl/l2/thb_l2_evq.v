// =============================================================================
// thb_l2_evq.v
// Error event queue of one L2 slice
// =============================================================================

`include "thb_defs.vh"

module thb_l2_evq #(
    parameter COUNT_W = 8
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // Tag pipeline
    input  wire                  s_tag_evt_valid,
    input  wire [`THB_EVT_W-1:0] s_tag_evt_data,
    // Data array
    input  wire                  s_data_evt_valid,
    input  wire [`THB_EVT_W-1:0] s_data_evt_data,
    // Metadata cache
    input  wire                  s_meta_evt_valid,
    input  wire [`THB_EVT_W-1:0] s_meta_evt_data,
    // Memory interface (AXI, timeout and write-back buffer)
    input  wire                  s_mif_evt_valid,
    input  wire [`THB_EVT_W-1:0] s_mif_evt_data,
    // Scrubber
    input  wire                  s_scrub_evt_valid,
    input  wire [`THB_EVT_W-1:0] s_scrub_evt_data,
    // Quarantine overflow
    input  wire                  s_quar_evt_valid,
    input  wire [`THB_EVT_W-1:0] s_quar_evt_data,
    // Quarantine hits
    input  wire                  s_qhit_evt_valid,
    input  wire [`THB_EVT_W-1:0] s_qhit_evt_data,
    // Towards the RAS unit, one record a cycle
    output wire                  m_evt_valid,
    output wire [`THB_EVT_W-1:0] m_evt_data,
    // A lane counter was full when another event arrived
    output wire                  overrun
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam EVT_W = `THB_EVT_W;
  localparam SOURCES = 7;
  localparam LANES = 2 * SOURCES;
  localparam LANE_W = 4;

  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{COUNT_W - 1{1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_FULL = {COUNT_W{1'b1}};

  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg     [        EVT_W-1:0] lane_data_reg  [0:LANES-1];
  reg     [      COUNT_W-1:0] lane_count_reg [0:LANES-1];
  reg                         out_valid_reg;
  reg     [        EVT_W-1:0] out_data_reg;
  reg                         overrun_reg;

  wire    [      SOURCES-1:0] source_valid;
  wire    [SOURCES*EVT_W-1:0] source_data;
  reg     [        LANES-1:0] lane_push;
  reg     [        LANES-1:0] lane_busy;
  reg     [        LANES-1:0] lane_full_push;
  wire    [        LANES-1:0] grant;
  wire    [       LANE_W-1:0] grant_index;
  wire                        grant_valid;

  integer                     lane;

  // ===========================================================================
  // Sources
  // ===========================================================================

  assign source_valid = {
    s_qhit_evt_valid,
    s_quar_evt_valid,
    s_scrub_evt_valid,
    s_mif_evt_valid,
    s_meta_evt_valid,
    s_data_evt_valid,
    s_tag_evt_valid
  };
  assign source_data = {
    s_qhit_evt_data,
    s_quar_evt_data,
    s_scrub_evt_data,
    s_mif_evt_data,
    s_meta_evt_data,
    s_data_evt_data,
    s_tag_evt_data
  };

  // ===========================================================================
  // Lanes
  // ===========================================================================

  // Each source has one lane per severity, so a corrected and an uncorrected
  // event of one source never share a count. Events that reach a lane while
  // it still holds a record are counted on it and repeat its record.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_push[lane] = source_valid[lane>>1] &&
          (source_data[(lane>>1)*EVT_W+`THB_EVT_SEV] == lane[0]);
      lane_busy[lane] = (lane_count_reg[lane] != COUNT_ZERO);
      lane_full_push[lane] = lane_push[lane] && (lane_count_reg[lane] == COUNT_FULL) &&
          !grant[lane];
    end
  end

  thb_rr_arb #(
      .N      (LANES),
      .INDEX_W(LANE_W)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (lane_busy),
      .advance    (1'b1),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (!rst_n) begin
        lane_count_reg[lane] <= COUNT_ZERO;
      end else if (lane_push[lane] && !grant[lane]) begin
        if (lane_count_reg[lane] != COUNT_FULL) begin
          lane_count_reg[lane] <= lane_count_reg[lane] + COUNT_ONE;
        end
      end else if (!lane_push[lane] && grant[lane]) begin
        lane_count_reg[lane] <= lane_count_reg[lane] - COUNT_ONE;
      end
    end
  end

  // A lane that empties in the cycle of a new event takes the new record
  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane_push[lane] && (!lane_busy[lane] || (grant[lane] && (lane_count_reg[lane] == COUNT_ONE)))) begin
        lane_data_reg[lane] <= source_data[(lane>>1)*EVT_W+:EVT_W];
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      overrun_reg   <= 1'b0;
    end else begin
      out_valid_reg <= grant_valid;
      overrun_reg   <= (lane_full_push != {LANES{1'b0}});
    end
  end

  always @(posedge clk) begin
    out_data_reg <= lane_data_reg[grant_index];
  end

  assign m_evt_valid = out_valid_reg;
  assign m_evt_data = out_data_reg;
  assign overrun = overrun_reg;

endmodule
