// =============================================================================
// thb_l2_trk_pick.v
// Tracker picks and the memory read offer
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk_pick #(
    parameter TRKS = `THB_L2_TRACKERS
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Free trackers
    input  wire [             TRKS-1:0] is_free,
    output wire [    `THB_L2_TRK_W-1:0] free_trk,
    output wire                         free_found,
    output wire [      `THB_L2_TRK_W:0] free_count,
    input  wire                         alloc,
    input  wire [    `THB_L2_TRK_W-1:0] cmd_trk,
    input  wire [    `THB_L2_TRK_W-1:0] fill_trk_in,
    // Sources of the tag pipeline
    input  wire [             TRKS-1:0] is_filled,
    output wire [    `THB_L2_TRK_W-1:0] fill_trk,
    output wire                         fill_found,
    input  wire                         fill_grant,
    input  wire [             TRKS-1:0] can_line,
    output wire [    `THB_L2_TRK_W-1:0] line_trk,
    output wire                         line_found,
    input  wire                         line_grant,
    input  wire [             TRKS-1:0] can_park,
    output wire [    `THB_L2_TRK_W-1:0] park_trk,
    output wire                         park_found,
    input  wire                         park_grant,
    input  wire [    `THB_L2_TRK_W-1:0] grant_trk,
    // Response room of the candidates
    input  wire                         fill_room_ok,
    input  wire                         line_room_ok,
    input  wire                         park_room_ok,
    input  wire [        `THB_RI_W-1:0] fill_room,
    input  wire [        `THB_RI_W-1:0] line_room,
    input  wire [        `THB_RI_W-1:0] park_room,
    output wire [`THB_NUM_CLUSTERS-1:0] replay_wait,
    // Pair trackers
    input  wire [             TRKS-1:0] is_sib,
    output wire [    `THB_L2_TRK_W-1:0] sib_trk,
    output wire                         sib_found,
    input  wire [             TRKS-1:0] is_slot,
    output wire [    `THB_L2_TRK_W-1:0] slot_trk,
    output wire                         slot_found,
    input  wire [             TRKS-1:0] is_nodata,
    output wire [    `THB_L2_TRK_W-1:0] nodata_trk,
    output wire                         nodata_found,
    // Memory reads
    input  wire [             TRKS-1:0] is_rdq,
    input  wire [             TRKS-1:0] rd_block,
    output wire [    `THB_L2_TRK_W-1:0] rd_trk,
    output wire                         m_rd_valid,
    input  wire                         m_rd_ready
);

  localparam TRK_W = `THB_L2_TRK_W;

  // ===========================================================================
  // Free trackers
  // ===========================================================================

  thb_prio_enc #(
      .N      (TRKS),
      .INDEX_W(TRK_W)
  ) u_free (
      .in   (is_free),
      .index(free_trk),
      .found(free_found)
  );

  // Free count, kept on allocate and free
  //
  // A tracker frees only in the cycle after a decide command or a last fill
  // beat names it, so those two indices are watched for one cycle instead of
  // summing every free flag. A free is counted one cycle late, which only
  // delays admission.
  reg  [  TRK_W:0] free_count_reg;
  reg              watch_cmd_free_reg;
  reg              watch_fill_free_reg;
  reg  [TRK_W-1:0] watch_cmd_reg;
  reg  [TRK_W-1:0] watch_fill_reg;
  wire             cmd_freed;
  wire             fill_freed;
  wire [      1:0] freed;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_cmd_free_reg  <= 1'b1;
      watch_fill_free_reg <= 1'b1;
    end else begin
      watch_cmd_free_reg  <= is_free[cmd_trk];
      watch_fill_free_reg <= is_free[fill_trk_in];
    end
  end

  always @(posedge clk) begin
    watch_cmd_reg  <= cmd_trk;
    watch_fill_reg <= fill_trk_in;
  end

  assign cmd_freed = is_free[watch_cmd_reg] && !watch_cmd_free_reg;
  assign fill_freed = is_free[watch_fill_reg] && !watch_fill_free_reg &&
      !(cmd_freed && (watch_fill_reg == watch_cmd_reg));
  assign freed = {1'b0, cmd_freed} + {1'b0, fill_freed};

  always @(posedge clk) begin
    if (!rst_n) begin
      free_count_reg <= TRKS[TRK_W:0];
    end else begin
      free_count_reg <= free_count_reg + {{(TRK_W - 1) {1'b0}}, freed} - {{TRK_W{1'b0}}, alloc};
    end
  end

  assign free_count = free_count_reg;

  // ===========================================================================
  // Round-robin picks of the tag pipeline sources
  // ===========================================================================

  // Trackers above the last granted one come first, so a steady stream of
  // low trackers cannot hold back a high one. A candidate without response
  // room is passed over in the same way, so it never holds up its source.
  reg  [ TRKS-1:0] fill_above_reg;
  reg  [ TRKS-1:0] line_above_reg;
  reg  [ TRKS-1:0] park_above_reg;
  wire [ TRKS-1:0] above_grant;
  wire [ TRKS-1:0] above_fill;
  wire [ TRKS-1:0] above_line;
  wire [ TRKS-1:0] above_park;
  wire [TRK_W-1:0] fill_high;
  wire [TRK_W-1:0] fill_low;
  wire             fill_high_found;
  wire [TRK_W-1:0] line_high;
  wire [TRK_W-1:0] line_low;
  wire             line_high_found;
  wire [TRK_W-1:0] park_high;
  wire [TRK_W-1:0] park_low;
  wire             park_high_found;

  assign above_grant[0] = 1'b0;
  assign above_fill[0]  = 1'b0;
  assign above_line[0]  = 1'b0;
  assign above_park[0]  = 1'b0;

  genvar g;
  generate
    for (g = 1; g < TRKS; g = g + 1) begin : gen_above
      assign above_grant[g] = (grant_trk < g);
      assign above_fill[g]  = (fill_trk < g);
      assign above_line[g]  = (line_trk < g);
      assign above_park[g]  = (park_trk < g);
    end
  endgenerate

  // Candidates passed over for room
  wire fill_blocked;
  wire line_blocked;
  wire park_blocked;

  assign fill_blocked = fill_found && !fill_room_ok;
  assign line_blocked = line_found && !line_room_ok;
  assign park_blocked = park_found && !park_room_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_above_reg <= {TRKS{1'b1}};
      line_above_reg <= {TRKS{1'b1}};
      park_above_reg <= {TRKS{1'b1}};
    end else begin
      if (fill_grant) begin
        fill_above_reg <= above_grant;
      end else if (fill_blocked) begin
        fill_above_reg <= above_fill;
      end
      if (line_grant) begin
        line_above_reg <= above_grant;
      end else if (line_blocked) begin
        line_above_reg <= above_line;
      end
      if (park_grant) begin
        park_above_reg <= above_grant;
      end else if (park_blocked) begin
        park_above_reg <= above_park;
      end
    end
  end

  thb_prio_enc #(
      .N      (TRKS),
      .INDEX_W(TRK_W)
  ) u_fill_high (
      .in   (is_filled & fill_above_reg),
      .index(fill_high),
      .found(fill_high_found)
  );

  thb_prio_enc #(
      .N      (TRKS),
      .INDEX_W(TRK_W)
  ) u_fill_low (
      .in   (is_filled),
      .index(fill_low),
      .found(fill_found)
  );

  assign fill_trk = fill_high_found ? fill_high : fill_low;

  thb_prio_enc #(
      .N      (TRKS),
      .INDEX_W(TRK_W)
  ) u_line_high (
      .in   (can_line & line_above_reg),
      .index(line_high),
      .found(line_high_found)
  );

  thb_prio_enc #(
      .N      (TRKS),
      .INDEX_W(TRK_W)
  ) u_line_low (
      .in   (can_line),
      .index(line_low),
      .found(line_found)
  );

  assign line_trk = line_high_found ? line_high : line_low;

  thb_prio_enc #(
      .N      (TRKS),
      .INDEX_W(TRK_W)
  ) u_park_high (
      .in   (can_park & park_above_reg),
      .index(park_high),
      .found(park_high_found)
  );

  thb_prio_enc #(
      .N      (TRKS),
      .INDEX_W(TRK_W)
  ) u_park_low (
      .in   (can_park),
      .index(park_low),
      .found(park_found)
  );

  assign park_trk = park_high_found ? park_high : park_low;

  // ===========================================================================
  // Replays waiting for response room
  // ===========================================================================

  // A tracker passed over for room is marked with its head's cluster until
  // it is granted, and the cluster admits nothing new while one is marked
  localparam CLUSTERS = `THB_NUM_CLUSTERS;

  reg     [          TRKS-1:0] blocked_reg;
  reg     [`THB_CLUSTER_W-1:0] blocked_cluster_reg[0:TRKS-1];
  reg     [      CLUSTERS-1:0] replay_wait_reg;
  reg     [      CLUSTERS-1:0] replay_wait_next;
  integer                      t;
  integer                      w;

  always @(posedge clk) begin
    if (!rst_n) begin
      blocked_reg <= {TRKS{1'b0}};
    end else begin
      for (t = 0; t < TRKS; t = t + 1) begin
        if ((fill_grant || line_grant || park_grant) && (grant_trk == t[TRK_W-1:0])) begin
          blocked_reg[t] <= 1'b0;
        end else if ((fill_blocked && (fill_trk == t[TRK_W-1:0])) ||
                     (line_blocked && (line_trk == t[TRK_W-1:0])) ||
                     (park_blocked && (park_trk == t[TRK_W-1:0]))) begin
          blocked_reg[t] <= 1'b1;
        end else if (is_free[t]) begin
          blocked_reg[t] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < TRKS; t = t + 1) begin
      if (fill_blocked && (fill_trk == t[TRK_W-1:0])) begin
        blocked_cluster_reg[t] <= fill_room[`THB_RI_CLUSTER_MSB:`THB_RI_CLUSTER_LSB];
      end else if (line_blocked && (line_trk == t[TRK_W-1:0])) begin
        blocked_cluster_reg[t] <= line_room[`THB_RI_CLUSTER_MSB:`THB_RI_CLUSTER_LSB];
      end else if (park_blocked && (park_trk == t[TRK_W-1:0])) begin
        blocked_cluster_reg[t] <= park_room[`THB_RI_CLUSTER_MSB:`THB_RI_CLUSTER_LSB];
      end
    end
  end

  always @(*) begin
    replay_wait_next = {CLUSTERS{1'b0}};
    for (w = 0; w < TRKS; w = w + 1) begin
      if (blocked_reg[w]) begin
        replay_wait_next[blocked_cluster_reg[w]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_wait_reg <= {CLUSTERS{1'b0}};
    end else begin
      replay_wait_reg <= replay_wait_next;
    end
  end

  assign replay_wait = replay_wait_reg;

  // ===========================================================================
  // Pair tracker picks
  // ===========================================================================

  // Pair trackers match the other line's write-backs before reading
  thb_prio_enc #(
      .N      (TRKS),
      .INDEX_W(TRK_W)
  ) u_sib_pick (
      .in   (is_sib),
      .index(sib_trk),
      .found(sib_found)
  );

  // Pair trackers take a staging slot, or go straight to the decoder when the
  // code needs no payload
  thb_prio_enc #(
      .N      (TRKS),
      .INDEX_W(TRK_W)
  ) u_slot_pick (
      .in   (is_slot),
      .index(slot_trk),
      .found(slot_found)
  );

  thb_prio_enc #(
      .N      (TRKS),
      .INDEX_W(TRK_W)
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
      .N      (TRKS),
      .INDEX_W(TRK_W)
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

  wire unused_ok;
  assign unused_ok = &{
    1'b0,
    fill_room[`THB_RI_NEED:`THB_RI_TWO],
    line_room[`THB_RI_NEED:`THB_RI_TWO],
    park_room[`THB_RI_NEED:`THB_RI_TWO]
  };

endmodule
