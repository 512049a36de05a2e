// =============================================================================
// thb_meta_trk.v
// Metadata miss trackers, wait lists and line reads
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_meta_fields.vh"

module thb_meta_trk #(
    parameter SET_W        = `THB_META_SET_W,
    parameter TRACKERS     = `THB_META_TRACKERS,
    parameter TRK_W        = `THB_META_TRK_W,
    parameter WAIT_ENTRIES = 32,
    parameter PENDING      = 8
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // Tracker view for the tag pipeline
    output wire [                TRACKERS-1:0] trk_active,
    output wire [TRACKERS*(`THB_ADDR_W-6)-1:0] trk_line_flat,
    output wire [              TRACKERS*2-1:0] trk_way_flat,
    output wire [                     TRK_W:0] trk_free_count,
    output wire [      $clog2(WAIT_ENTRIES):0] wait_free_count,
    // Allocation and append from the decide stage
    input  wire                                alloc_valid,
    input  wire [             `THB_ADDR_W-7:0] alloc_line,
    input  wire [                         1:0] alloc_way,
    input  wire                                append_valid,
    input  wire [                   TRK_W-1:0] append_trk,
    input  wire [          `THB_META_OP_W-1:0] append_op,
    input  wire [      `THB_META_NIBBLE_W-1:0] append_nibble,
    input  wire [            `THB_ZCODE_W-1:0] append_value,
    input  wire [         `THB_META_TAG_W-1:0] append_tag,
    // Sets held by the tag pipeline
    input  wire                                busy_a_valid,
    input  wire [                   SET_W-1:0] busy_a_set,
    input  wire                                busy_b_valid,
    input  wire [                   SET_W-1:0] busy_b_set,
    // Replay of a wait-list head
    output wire                                replay_valid,
    output wire                                replay_failed,
    output wire                                replay_lost,
    output wire [                   TRK_W-1:0] replay_trk,
    output wire [          `THB_META_OP_W-1:0] replay_op,
    output wire [      `THB_META_NIBBLE_W-1:0] replay_nibble,
    output wire [            `THB_ZCODE_W-1:0] replay_value,
    output wire [         `THB_META_TAG_W-1:0] replay_tag,
    input  wire                                replay_grant,
    // Fill progress
    input  wire                                fill_accept,
    input  wire [                   TRK_W-1:0] fill_accept_trk,
    input  wire                                fill_grant,
    input  wire [                   TRK_W-1:0] fill_grant_trk,
    input  wire                                fill_err,
    output wire                                fill_merged,
    output wire [         `THB_META_CODES-1:0] fill_known,
    // Known mask of the replay in T
    input  wire [                   TRK_W-1:0] known_trk,
    input  wire [      `THB_META_NIBBLE_W-1:0] known_nibble,
    output wire                                known_bit,
    // Write-backs still in flight
    input  wire [                 PENDING-1:0] pend_valid,
    input  wire [ PENDING*(`THB_ADDR_W-6)-1:0] pend_line_flat,
    // Line reads
    output wire                                m_rd_valid,
    input  wire                                m_rd_ready,
    output wire [             `THB_ADDR_W-1:0] m_rd_addr,
    output wire [                   TRK_W-1:0] m_rd_tag,
    // Lost lines
    output wire                                m_lost_valid,
    input  wire                                m_lost_ready,
    output wire [             `THB_ADDR_W-1:0] m_lost_line,
    output wire                                lost_accept
);

  // ===========================================================================
  // Fields and states
  // ===========================================================================

  localparam LINE_W = `THB_ADDR_W - 6;
  localparam WAIT_W = $clog2(WAIT_ENTRIES);
  localparam OP_W = `THB_META_OP_W;
  localparam NIBBLE_W = `THB_META_NIBBLE_W;
  localparam CODE_W = `THB_ZCODE_W;
  localparam TAG_W = `THB_META_TAG_W;
  localparam ENTRY_W = OP_W + NIBBLE_W + CODE_W + TAG_W;
  localparam CODES = `THB_META_CODES;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_FREE = 4'd0;
  localparam [STATE_W-1:0] S_WAITWB = 4'd1;
  localparam [STATE_W-1:0] S_RDQ = 4'd2;
  localparam [STATE_W-1:0] S_READ = 4'd3;
  localparam [STATE_W-1:0] S_FILLQ = 4'd4;
  localparam [STATE_W-1:0] S_DRAIN = 4'd5;
  localparam [STATE_W-1:0] S_FAILED = 4'd6;
  localparam [STATE_W-1:0] S_LOSTQ = 4'd7;
  localparam [STATE_W-1:0] S_LOST = 4'd8;
  localparam [STATE_W-1:0] S_DROP = 4'd9;

  localparam integer TRACKERS_VALUE = TRACKERS;
  localparam integer ENTRIES_VALUE = WAIT_ENTRIES;
  localparam [TRK_W:0] ALL_TRACKERS = TRACKERS_VALUE[TRK_W:0];
  localparam [WAIT_W:0] ALL_ENTRIES = ENTRIES_VALUE[WAIT_W:0];

  // ===========================================================================
  // Declarations
  // ===========================================================================

  integer                    index;

  reg     [     STATE_W-1:0] state_reg        [    0:TRACKERS-1];
  reg     [      LINE_W-1:0] line_reg         [    0:TRACKERS-1];
  reg     [             1:0] way_reg          [    0:TRACKERS-1];
  reg     [      WAIT_W-1:0] head_reg         [    0:TRACKERS-1];
  reg     [      WAIT_W-1:0] tail_reg         [    0:TRACKERS-1];
  reg     [        WAIT_W:0] count_reg        [    0:TRACKERS-1];
  reg     [        WAIT_W:0] fail_left_reg    [    0:TRACKERS-1];
  reg     [       CODES-1:0] known_reg        [    0:TRACKERS-1];
  reg     [    TRACKERS-1:0] written_reg;
  reg     [    TRACKERS-1:0] reread_reg;
  reg     [         TRK_W:0] trk_free_reg;

  reg     [     ENTRY_W-1:0] entry_reg        [0:WAIT_ENTRIES-1];
  reg     [      WAIT_W-1:0] next_reg         [0:WAIT_ENTRIES-1];
  reg                        link_valid_reg;
  reg     [      WAIT_W-1:0] link_from_reg;
  reg     [      WAIT_W-1:0] link_to_reg;
  reg     [WAIT_ENTRIES-1:0] wait_used_reg;
  reg     [        WAIT_W:0] wait_free_reg;

  reg                        rd_valid_reg;
  reg     [       TRK_W-1:0] rd_trk_reg;
  reg                        lost_valid_reg;
  reg     [       TRK_W-1:0] lost_trk_reg;

  wire    [    TRACKERS-1:0] tracker_free;
  wire    [       TRK_W-1:0] free_trk;
  wire                       free_trk_found;
  wire    [      WAIT_W-1:0] free_entry;
  wire                       free_entry_found;
  wire    [    TRACKERS-1:0] wb_busy;
  wire    [    TRACKERS-1:0] read_wanted;
  wire    [       TRK_W-1:0] read_trk;
  wire                       read_found;
  wire                       read_load;
  wire    [    TRACKERS-1:0] replay_ready;
  wire    [       TRK_W-1:0] replay_pick;
  wire                       replay_found;
  wire    [       TRK_W-1:0] append_target;
  wire    [     ENTRY_W-1:0] append_entry;
  wire    [     ENTRY_W-1:0] head_entry;
  wire    [    TRACKERS-1:0] lost_wanted;
  wire    [       TRK_W-1:0] lost_trk;
  wire                       lost_found;
  wire                       lost_load;
  wire                       lost_retire;
  wire    [    TRACKERS-1:0] reread_start;
  wire    [    TRACKERS-1:0] retire;
  wire    [    TRACKERS-1:0] fail_done;
  wire                       replay_write;

  // ===========================================================================
  // Free pools
  // ===========================================================================

  thb_prio_enc #(
      .N(TRACKERS)
  ) u_free_trk (
      .in   (tracker_free),
      .index(free_trk),
      .found(free_trk_found)
  );

  thb_prio_enc #(
      .N(WAIT_ENTRIES)
  ) u_free_entry (
      .in   (~wait_used_reg),
      .index(free_entry),
      .found(free_entry_found)
  );

  assign append_target = alloc_valid ? free_trk : append_trk;
  assign append_entry  = {append_op, append_nibble, append_value, append_tag};

  // ===========================================================================
  // Per-tracker conditions
  // ===========================================================================

  genvar trk;
  genvar slot;
  generate
    for (trk = 0; trk < TRACKERS; trk = trk + 1) begin : gen_trk
      wire [PENDING-1:0] pend_match;
      wire [  SET_W-1:0] trk_set;

      for (slot = 0; slot < PENDING; slot = slot + 1) begin : gen_slot
        assign pend_match[slot] = pend_valid[slot] &&
            (pend_line_flat[slot*LINE_W+:LINE_W] == line_reg[trk]);
      end

      assign trk_set = line_reg[trk][2+:SET_W];
      assign tracker_free[trk] = (state_reg[trk] == S_FREE);
      assign wb_busy[trk] = |pend_match;
      assign read_wanted[trk] = (state_reg[trk] == S_RDQ);
      assign lost_wanted[trk] = (state_reg[trk] == S_LOSTQ);
      assign replay_ready[trk] = ((state_reg[trk] == S_DRAIN) || (state_reg[trk] == S_DROP) ||
          ((state_reg[trk] == S_FAILED) && (fail_left_reg[trk] != {(WAIT_W + 1) {1'b0}}))) &&
          (count_reg[trk] != {(WAIT_W + 1) {1'b0}}) &&
          !(busy_a_valid && (busy_a_set == trk_set)) &&
          !(busy_b_valid && (busy_b_set == trk_set));
      assign fail_done[trk] = (state_reg[trk] == S_FAILED) &&
          (fail_left_reg[trk] == {(WAIT_W + 1) {1'b0}});
      assign retire[trk] = ((state_reg[trk] == S_DRAIN) || (state_reg[trk] == S_DROP) ||
          (fail_done[trk] && !written_reg[trk])) &&
          (count_reg[trk] == {(WAIT_W + 1) {1'b0}}) &&
          !(append_valid && (append_target == trk));
      assign reread_start[trk] = fail_done[trk] && !retire[trk];

      assign trk_active[trk] = !tracker_free[trk];
      assign trk_line_flat[trk*LINE_W+:LINE_W] = line_reg[trk];
      assign trk_way_flat[trk*2+:2] = way_reg[trk];
    end
  endgenerate

  // ===========================================================================
  // Replay pick
  // ===========================================================================

  thb_prio_enc #(
      .N(TRACKERS)
  ) u_replay (
      .in   (replay_ready),
      .index(replay_pick),
      .found(replay_found)
  );

  assign head_entry = entry_reg[head_reg[replay_pick]];
  assign replay_valid = replay_found;
  assign replay_failed = (state_reg[replay_pick] == S_FAILED);
  assign replay_lost = (state_reg[replay_pick] == S_DROP);
  assign replay_trk = replay_pick;
  assign {replay_op, replay_nibble, replay_value, replay_tag} = head_entry;

  // ===========================================================================
  // Tracker state
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < TRACKERS; index = index + 1) begin
        state_reg[index] <= S_FREE;
        line_reg[index] <= {LINE_W{1'b0}};
        way_reg[index] <= 2'd0;
        head_reg[index] <= {WAIT_W{1'b0}};
        tail_reg[index] <= {WAIT_W{1'b0}};
        count_reg[index] <= {(WAIT_W + 1) {1'b0}};
        fail_left_reg[index] <= {(WAIT_W + 1) {1'b0}};
      end
    end else begin
      for (index = 0; index < TRACKERS; index = index + 1) begin
        case (state_reg[index])
          S_WAITWB: begin
            if (!wb_busy[index]) begin
              state_reg[index] <= S_RDQ;
            end
          end
          S_RDQ: begin
            if (read_load && (read_trk == index[TRK_W-1:0])) begin
              state_reg[index] <= S_READ;
            end
          end
          S_READ: begin
            if (fill_accept && (fill_accept_trk == index[TRK_W-1:0])) begin
              state_reg[index] <= S_FILLQ;
            end
          end
          S_FILLQ: begin
            if (fill_grant && (fill_grant_trk == index[TRK_W-1:0])) begin
              if (!fill_err) begin
                state_reg[index] <= S_DRAIN;
              end else if (!reread_reg[index]) begin
                state_reg[index] <= S_FAILED;
              end else begin
                state_reg[index] <= S_LOSTQ;
              end
              fail_left_reg[index] <= count_reg[index];
            end
          end
          S_DRAIN: begin
            if (retire[index]) begin
              state_reg[index] <= S_FREE;
            end
          end
          S_FAILED: begin
            if (retire[index]) begin
              state_reg[index] <= S_FREE;
            end else if (reread_start[index]) begin
              state_reg[index] <= S_WAITWB;
            end
          end

          // The re-read failed as well and the written codes are lost. The
          // line is reported before the rest of the list is answered.
          S_LOSTQ: begin
            if (lost_load && (lost_trk == index[TRK_W-1:0])) begin
              state_reg[index] <= S_LOST;
            end
          end
          S_LOST: begin
            if (lost_accept && (lost_trk_reg == index[TRK_W-1:0])) begin
              state_reg[index] <= lost_retire ? S_FREE : S_DROP;
            end
          end
          S_DROP: begin
            if (retire[index]) begin
              state_reg[index] <= S_FREE;
            end
          end
          default: ;
        endcase
      end

      // Allocation
      if (alloc_valid) begin
        state_reg[free_trk] <= S_WAITWB;
        line_reg[free_trk]  <= alloc_line;
        way_reg[free_trk]   <= alloc_way;
      end

      // Pop at the replay grant
      if (replay_grant) begin
        head_reg[replay_pick]  <= next_reg[head_reg[replay_pick]];
        count_reg[replay_pick] <= count_reg[replay_pick] - 1'b1;
        if (replay_failed) begin
          fail_left_reg[replay_pick] <= fail_left_reg[replay_pick] - 1'b1;
        end
      end

      // Append at the tail. A pop and an append never meet on one tracker,
      // because the pipeline holds back a replay whose set is in decide.
      if (append_valid) begin
        if (alloc_valid || (count_reg[append_target] == {(WAIT_W + 1) {1'b0}})) begin
          head_reg[append_target] <= free_entry;
        end
        tail_reg[append_target] <= free_entry;
        count_reg[append_target] <= (alloc_valid ? {(WAIT_W + 1) {1'b0}} : count_reg[append_target]) + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Codes written after a failed fill
  // ===========================================================================

  // A failed fill leaves the line unknown. The codes written by its waiting
  // operations are kept under this mask, the line is read again, and the
  // fill that succeeds keeps them over memory's codes.
  assign replay_write = replay_grant && replay_failed && (replay_op != `THB_META_OP_READ);

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {TRACKERS{1'b0}};
      for (index = 0; index < TRACKERS; index = index + 1) begin
        known_reg[index] <= {CODES{1'b0}};
      end
    end else begin
      if (replay_write) begin
        written_reg[replay_pick] <= 1'b1;
        if (replay_op == `THB_META_OP_WRITE) begin
          known_reg[replay_pick][replay_nibble] <= 1'b1;
        end else begin
          known_reg[replay_pick] <= {CODES{1'b1}};
        end
      end
      if (alloc_valid) begin
        written_reg[free_trk] <= 1'b0;
        known_reg[free_trk]   <= {CODES{1'b0}};
      end
    end
  end

  assign fill_merged = written_reg[fill_grant_trk];
  assign fill_known  = known_reg[fill_grant_trk];

  // The known bit is looked up from the T registers, off the replay pick path.
  // No replay of the same tracker is granted while the READ is in T or D.
  assign known_bit   = known_reg[known_trk][known_nibble];

  // ===========================================================================
  // Read bound
  // ===========================================================================

  // A tracker reads its line at most twice. Nothing can be appended while
  // the failed operations replay, because a replay wins over a new operation
  // of its set, so a re-read is made only for written codes.
  always @(posedge clk) begin
    if (!rst_n) begin
      reread_reg <= {TRACKERS{1'b0}};
    end else begin
      reread_reg <= reread_reg | reread_start;
      if (alloc_valid) begin
        reread_reg[free_trk] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Wait pool
  // ===========================================================================

  // The link from the old tail is written one cycle after the append. The old
  // tail cannot be popped in that cycle, because the pipeline holds back a
  // replay while its set is in decide.
  always @(posedge clk) begin
    if (!rst_n) begin
      link_valid_reg <= 1'b0;
      link_from_reg  <= {WAIT_W{1'b0}};
      link_to_reg    <= {WAIT_W{1'b0}};
    end else begin
      link_valid_reg <= append_valid && !alloc_valid &&
          (count_reg[append_target] != {(WAIT_W + 1) {1'b0}});
      link_from_reg <= tail_reg[append_target];
      link_to_reg <= free_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_used_reg <= {WAIT_ENTRIES{1'b0}};
      wait_free_reg <= ALL_ENTRIES;
      trk_free_reg  <= ALL_TRACKERS;
      for (index = 0; index < WAIT_ENTRIES; index = index + 1) begin
        entry_reg[index] <= {ENTRY_W{1'b0}};
        next_reg[index]  <= {WAIT_W{1'b0}};
      end
    end else begin
      if (append_valid) begin
        wait_used_reg[free_entry] <= 1'b1;
        entry_reg[free_entry]     <= append_entry;
      end
      if (link_valid_reg) begin
        next_reg[link_from_reg] <= link_to_reg;
      end
      if (replay_grant) begin
        wait_used_reg[head_reg[replay_pick]] <= 1'b0;
      end
      wait_free_reg <= wait_free_reg - {{WAIT_W{1'b0}}, append_valid} +
          {{WAIT_W{1'b0}}, replay_grant};
      trk_free_reg <= trk_free_reg - {{TRK_W{1'b0}}, alloc_valid} + {{TRK_W{1'b0}}, |retire} +
          {{TRK_W{1'b0}}, lost_retire};
    end
  end

  assign trk_free_count  = trk_free_reg;
  assign wait_free_count = wait_free_reg;

  // ===========================================================================
  // Line reads
  // ===========================================================================

  thb_prio_enc #(
      .N(TRACKERS)
  ) u_read (
      .in   (read_wanted),
      .index(read_trk),
      .found(read_found)
  );

  assign read_load = read_found && (!rd_valid_reg || m_rd_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      rd_trk_reg   <= {TRK_W{1'b0}};
    end else begin
      if (read_load) begin
        rd_valid_reg <= 1'b1;
        rd_trk_reg   <= read_trk;
      end else if (m_rd_ready) begin
        rd_valid_reg <= 1'b0;
      end
    end
  end

  assign m_rd_valid = rd_valid_reg;
  assign m_rd_addr  = {line_reg[rd_trk_reg], 6'd0};
  assign m_rd_tag   = rd_trk_reg;

  // ===========================================================================
  // Lost lines
  // ===========================================================================

  thb_prio_enc #(
      .N(TRACKERS)
  ) u_lost (
      .in   (lost_wanted),
      .index(lost_trk),
      .found(lost_found)
  );

  assign lost_load = lost_found && !lost_valid_reg;
  assign lost_accept = lost_valid_reg && m_lost_ready;

  // A tracker whose list is empty at the acceptance frees at once. Every
  // other retire follows a pop, so at most two trackers free in one cycle.
  assign lost_retire = lost_accept && (count_reg[lost_trk_reg] == {(WAIT_W + 1) {1'b0}}) &&
      !(append_valid && (append_target == lost_trk_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_valid_reg <= 1'b0;
      lost_trk_reg   <= {TRK_W{1'b0}};
    end else begin
      if (lost_load) begin
        lost_valid_reg <= 1'b1;
        lost_trk_reg   <= lost_trk;
      end else if (lost_accept) begin
        lost_valid_reg <= 1'b0;
      end
    end
  end

  assign m_lost_valid = lost_valid_reg;
  assign m_lost_line  = {line_reg[lost_trk_reg], 6'd0};

  // The pipeline admits an allocation or an append only while the pools have room
  wire unused_ok;
  assign unused_ok = &{1'b0, free_trk_found, free_entry_found};

endmodule
