// =============================================================================
// thb_l2_evq.v
// Error event queue of one L2 slice
// =============================================================================

`include "thb_defs.vh"

module thb_l2_evq #(
    parameter COUNT_W  = 8,
    parameter DEPTH    = 8,
    parameter TRANSITS = 3
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // Tag pipeline
    input  wire                           s_tag_evt_valid,
    input  wire [         `THB_EVT_W-1:0] s_tag_evt_data,
    // Data array
    input  wire                           s_data_evt_valid,
    input  wire [         `THB_EVT_W-1:0] s_data_evt_data,
    // Metadata cache
    input  wire                           s_meta_evt_valid,
    input  wire [         `THB_EVT_W-1:0] s_meta_evt_data,
    // Memory interface (AXI, timeout and write-back buffer)
    input  wire                           s_mif_evt_valid,
    input  wire [         `THB_EVT_W-1:0] s_mif_evt_data,
    // Scrubber
    input  wire                           s_scrub_evt_valid,
    input  wire [         `THB_EVT_W-1:0] s_scrub_evt_data,
    // Quarantine overflow
    input  wire                           s_quar_evt_valid,
    input  wire [         `THB_EVT_W-1:0] s_quar_evt_data,
    // Quarantine hits
    input  wire                           s_qhit_evt_valid,
    input  wire [         `THB_EVT_W-1:0] s_qhit_evt_data,
    // Decompressor consistency checks
    input  wire                           s_decomp_evt_valid,
    input  wire [         `THB_EVT_W-1:0] s_decomp_evt_data,
    // Transit and staging RAMs, one source each
    input  wire [           TRANSITS-1:0] s_transit_evt_valid,
    input  wire [TRANSITS*`THB_EVT_W-1:0] s_transit_evt_data,
    // Towards the RAS unit, one record a cycle
    output wire                           m_evt_valid,
    output wire [         `THB_EVT_W-1:0] m_evt_data,
    // A lane counter was full when another event arrived
    output wire                           overrun
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam EVT_W = `THB_EVT_W;
  localparam SOURCES = 8 + TRANSITS;
  localparam LANES = 2 * SOURCES;
  localparam REQUESTS = SOURCES + LANES;
  localparam REQUEST_W = $clog2(REQUESTS);
  localparam LANE_W = $clog2(LANES);
  localparam FIFO_COUNT_W = $clog2(DEPTH + 1);

  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{COUNT_W - 1{1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_FULL = {COUNT_W{1'b1}};

  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg     [               EVT_W-1:0] lane_data_reg  [0:LANES-1];
  reg     [             COUNT_W-1:0] lane_count_reg [0:LANES-1];
  reg                                out_valid_reg;
  reg     [               EVT_W-1:0] out_data_reg;
  reg                                overrun_reg;

  wire    [             SOURCES-1:0] source_valid;
  wire    [       SOURCES*EVT_W-1:0] source_data;
  wire    [             SOURCES-1:0] fifo_ready;
  wire    [             SOURCES-1:0] fifo_valid;
  wire    [       SOURCES*EVT_W-1:0] fifo_data;
  wire    [SOURCES*FIFO_COUNT_W-1:0] fifo_count;
  reg     [               LANES-1:0] lane_push;
  reg     [               LANES-1:0] lane_busy;
  reg     [               LANES-1:0] lane_full_push;
  wire    [            REQUESTS-1:0] grant;
  wire    [             SOURCES-1:0] fifo_grant;
  wire    [               LANES-1:0] lane_grant;
  wire    [           REQUEST_W-1:0] grant_index;
  wire                               grant_valid;
  wire    [           REQUEST_W-1:0] lane_index;
  wire    [               EVT_W-1:0] grant_data;

  integer                            lane;

  // ===========================================================================
  // Sources
  // ===========================================================================

  assign source_valid = {
    s_transit_evt_valid,
    s_decomp_evt_valid,
    s_qhit_evt_valid,
    s_quar_evt_valid,
    s_scrub_evt_valid,
    s_mif_evt_valid,
    s_meta_evt_valid,
    s_data_evt_valid,
    s_tag_evt_valid
  };
  assign source_data = {
    s_transit_evt_data,
    s_decomp_evt_data,
    s_qhit_evt_data,
    s_quar_evt_data,
    s_scrub_evt_data,
    s_mif_evt_data,
    s_meta_evt_data,
    s_data_evt_data,
    s_tag_evt_data
  };

  // ===========================================================================
  // Record FIFOs
  // ===========================================================================

  genvar g;
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : gen_fifo
      thb_fifo #(
          .WIDTH  (EVT_W),
          .DEPTH  (DEPTH),
          .COUNT_W(FIFO_COUNT_W)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(source_valid[g]),
          .s_ready(fifo_ready[g]),
          .s_data (source_data[g*EVT_W+:EVT_W]),
          .m_valid(fifo_valid[g]),
          .m_ready(fifo_grant[g]),
          .m_data (fifo_data[g*EVT_W+:EVT_W]),
          .count  (fifo_count[g*FIFO_COUNT_W+:FIFO_COUNT_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Overflow lanes
  // ===========================================================================

  // An event whose FIFO is full is counted on its source and severity lane
  // and repeats the record the lane holds. The count stays exact, and only
  // the address and syndrome of such an event are lost.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_push[lane] = source_valid[lane>>1] && !fifo_ready[lane>>1] &&
          (source_data[(lane>>1)*EVT_W+`THB_EVT_SEV] == lane[0]);
      lane_busy[lane] = (lane_count_reg[lane] != COUNT_ZERO);
      lane_full_push[lane] = lane_push[lane] && (lane_count_reg[lane] == COUNT_FULL) &&
          !lane_grant[lane];
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (!rst_n) begin
        lane_count_reg[lane] <= COUNT_ZERO;
      end else if (lane_push[lane] && !lane_grant[lane]) begin
        if (lane_count_reg[lane] != COUNT_FULL) begin
          lane_count_reg[lane] <= lane_count_reg[lane] + COUNT_ONE;
        end
      end else if (!lane_push[lane] && lane_grant[lane]) begin
        lane_count_reg[lane] <= lane_count_reg[lane] - COUNT_ONE;
      end
    end
  end

  // A lane that empties in the cycle of a new event takes the new record
  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane_push[lane] &&
          (!lane_busy[lane] || (lane_grant[lane] && (lane_count_reg[lane] == COUNT_ONE)))) begin
        lane_data_reg[lane] <= source_data[(lane>>1)*EVT_W+:EVT_W];
      end
    end
  end

  // ===========================================================================
  // Arbiter
  // ===========================================================================

  thb_rr_arb #(
      .N      (REQUESTS),
      .INDEX_W(REQUEST_W)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        ({lane_busy, fifo_valid}),
      .advance    (1'b1),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign fifo_grant = grant[SOURCES-1:0];
  assign lane_grant = grant[REQUESTS-1:SOURCES];

  assign lane_index = grant_index - SOURCES[REQUEST_W-1:0];
  assign grant_data = (grant_index < SOURCES[REQUEST_W-1:0]) ?
      fifo_data[grant_index*EVT_W+:EVT_W] : lane_data_reg[lane_index[LANE_W-1:0]];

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
    out_data_reg <= grant_data;
  end

  assign m_evt_valid = out_valid_reg;
  assign m_evt_data = out_data_reg;
  assign overrun = overrun_reg;

  wire unused_ok;
  assign unused_ok = &{1'b0, lane_index[REQUEST_W-1], fifo_count};

endmodule
