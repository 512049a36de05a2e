// =============================================================================
// thb_l2_trk_pick.v
// Tracker picks and the memory read offer
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk_pick #(
    parameter TRKS = `THB_L2_TRACKERS
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // Free trackers
    input  wire [         TRKS-1:0] is_free,
    output wire [`THB_L2_TRK_W-1:0] free_trk,
    output wire                     free_found,
    output reg  [  `THB_L2_TRK_W:0] free_count,
    // Sources of the tag pipeline
    input  wire [         TRKS-1:0] is_filled,
    output wire [`THB_L2_TRK_W-1:0] fill_trk,
    output wire                     fill_found,
    input  wire [         TRKS-1:0] can_line,
    output wire [`THB_L2_TRK_W-1:0] line_trk,
    output wire                     line_found,
    input  wire [         TRKS-1:0] can_park,
    output wire [`THB_L2_TRK_W-1:0] park_trk,
    output wire                     park_found,
    // Pair trackers
    input  wire [         TRKS-1:0] is_sib,
    output wire [`THB_L2_TRK_W-1:0] sib_trk,
    output wire                     sib_found,
    input  wire [         TRKS-1:0] is_slot,
    output wire [`THB_L2_TRK_W-1:0] slot_trk,
    output wire                     slot_found,
    input  wire [         TRKS-1:0] is_nodata,
    output wire [`THB_L2_TRK_W-1:0] nodata_trk,
    output wire                     nodata_found,
    // Memory reads
    input  wire [         TRKS-1:0] is_rdq,
    input  wire [         TRKS-1:0] rd_block,
    output wire [`THB_L2_TRK_W-1:0] rd_trk,
    output wire                     m_rd_valid,
    input  wire                     m_rd_ready
);

  localparam TRK_W = `THB_L2_TRK_W;

  // ===========================================================================
  // Picks
  // ===========================================================================

  thb_prio_enc #(
      .N(TRKS)
  ) u_free (
      .in   (is_free),
      .index(free_trk),
      .found(free_found)
  );

  always @(*) begin : free_counter
    integer t;

    free_count = {(TRK_W + 1) {1'b0}};
    for (t = 0; t < TRKS; t = t + 1) begin
      free_count = free_count + {{TRK_W{1'b0}}, is_free[t]};
    end
  end

  thb_prio_enc #(
      .N(TRKS)
  ) u_fill_pick (
      .in   (is_filled),
      .index(fill_trk),
      .found(fill_found)
  );

  thb_prio_enc #(
      .N(TRKS)
  ) u_line_pick (
      .in   (can_line),
      .index(line_trk),
      .found(line_found)
  );

  thb_prio_enc #(
      .N(TRKS)
  ) u_park_pick (
      .in   (can_park),
      .index(park_trk),
      .found(park_found)
  );

  // Pair trackers match the other line's write-backs before reading
  thb_prio_enc #(
      .N(TRKS)
  ) u_sib_pick (
      .in   (is_sib),
      .index(sib_trk),
      .found(sib_found)
  );

  // Pair trackers take a staging slot, or go straight to the decoder when the
  // code needs no payload
  thb_prio_enc #(
      .N(TRKS)
  ) u_slot_pick (
      .in   (is_slot),
      .index(slot_trk),
      .found(slot_found)
  );

  thb_prio_enc #(
      .N(TRKS)
  ) u_nodata_pick (
      .in   (is_nodata),
      .index(nodata_trk),
      .found(nodata_found)
  );

  // ===========================================================================
  // Memory read offer
  // ===========================================================================

  wire [TRK_W-1:0] rd_pick;
  wire             rd_found;
  reg              rd_hold_reg;
  reg  [TRK_W-1:0] rd_hold_trk_reg;

  // Atomics of a later barrier epoch wait while earlier ones are still here
  thb_prio_enc #(
      .N(TRKS)
  ) u_rd_pick (
      .in   (is_rdq & ~rd_block),
      .index(rd_pick),
      .found(rd_found)
  );

  // An offered read stays on the port until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_hold_reg <= 1'b0;
    end else begin
      rd_hold_reg <= m_rd_valid && !m_rd_ready;
    end
  end

  always @(posedge clk) begin
    rd_hold_trk_reg <= rd_trk;
  end

  assign rd_trk     = rd_hold_reg ? rd_hold_trk_reg : rd_pick;
  assign m_rd_valid = rd_hold_reg || rd_found;

endmodule
