// =============================================================================
// thb_l2_trk_pool.v
// L2 wait-entry pool and list links
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk_pool #(
    parameter WAITS = `THB_L2_WAITS
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Allocation at admission
    output wire [`THB_L2_WAIT_W-1:0] wait_free0,
    output wire [`THB_L2_WAIT_W-1:0] wait_free1,
    output wire [  `THB_L2_WAIT_W:0] wait_free_count,
    input  wire                      alloc0,
    input  wire                      alloc1,
    input  wire [     `THB_WD_W-1:0] alloc_desc0,
    input  wire [     `THB_WD_W-1:0] alloc_desc1,
    input  wire [               2:0] alloc_left,
    // Write-data landing
    input  wire                      land_valid,
    input  wire [`THB_L2_WAIT_W-1:0] land_entry,
    input  wire                      land_slot,
    input  wire [               1:0] land_touched,
    input  wire [               1:0] land_full,
    input  wire                      land_part_last,
    // Lookups
    input  wire [`THB_L2_WAIT_W-1:0] in_entry,
    output wire                      in_entry_ready,
    input  wire [`THB_L2_WAIT_W-1:0] in_pair_entry,
    output wire                      in_pair_ready,
    output wire                      in_pair_full,
    input  wire [`THB_L2_WAIT_W-1:0] c_entry,
    output wire [     `THB_WD_W-1:0] c_desc,
    output wire [               3:0] c_touched,
    output wire [               3:0] c_full,
    output wire                      c_wbb_valid,
    output wire [ `THB_L2_WBB_W-1:0] c_wbb_id,
    output wire                      c_deferred,
    output wire                      c_deferred_epoch,
    input  wire [`THB_L2_WAIT_W-1:0] d_primary,
    output wire [               2:0] d_left,
    input  wire [`THB_L2_WAIT_W-1:0] rsp_entry,
    output wire [     `THB_WD_W-1:0] rsp_desc,
    output wire [               2:0] rsp_left,
    input  wire [`THB_L2_WAIT_W-1:0] look_entry,
    output wire [     `THB_WD_W-1:0] look_desc,
    // Response room of the tracker candidates
    input  wire [         WAITS-1:0] block_held,
    input  wire [`THB_L2_WAIT_W-1:0] fill_room_at,
    input  wire [`THB_L2_WAIT_W-1:0] fill_room_primary,
    output wire [     `THB_RI_W-1:0] fill_room_info,
    input  wire [`THB_L2_WAIT_W-1:0] line_room_at,
    input  wire [`THB_L2_WAIT_W-1:0] line_room_primary,
    output wire [     `THB_RI_W-1:0] line_room_info,
    input  wire [`THB_L2_WAIT_W-1:0] park_room_at,
    input  wire [`THB_L2_WAIT_W-1:0] park_room_primary,
    output wire [     `THB_RI_W-1:0] park_room_info,
    // Updates
    input  wire                      set_wbb,
    input  wire                      defer,
    input  wire                      defer_epoch,
    input  wire [`THB_L2_WAIT_W-1:0] d_entry,
    output wire [`THB_L2_WAIT_W-1:0] d_entry_primary,
    input  wire [`THB_L2_WAIT_W-1:0] alloc_entry,
    output wire [`THB_L2_WAIT_W-1:0] alloc_primary,
    input  wire [ `THB_L2_WBB_W-1:0] set_wbb_id,
    input  wire                      part_done,
    input  wire                      own_done,
    input  wire                      beat_done,
    input  wire [`THB_L2_WAIT_W-1:0] beat_done_entry,
    input  wire                      beat_done_fwd,
    input  wire                      fwd_second,
    input  wire [`THB_L2_WAIT_W-1:0] fwd_second_entry,
    input  wire                      wdone,
    input  wire [`THB_L2_WAIT_W-1:0] wdone_entry,
    // List links
    input  wire                      next_we,
    input  wire [`THB_L2_WAIT_W-1:0] next_at,
    input  wire [`THB_L2_WAIT_W-1:0] next_value,
    input  wire [`THB_L2_WAIT_W-1:0] next_primary,
    input  wire [`THB_L2_WAIT_W-1:0] next_rd0_at,
    output wire [`THB_L2_WAIT_W-1:0] next_rd0,
    output wire [`THB_L2_WAIT_W-1:0] next_rd0_primary,
    input  wire [`THB_L2_WAIT_W-1:0] next_rd1_at,
    output wire [`THB_L2_WAIT_W-1:0] next_rd1,
    output wire [`THB_L2_WAIT_W-1:0] next_rd1_primary
);

  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam DESC_W = `THB_WD_W;
  localparam WBB_W = `THB_L2_WBB_W;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  reg  [DESC_W-1:0] desc_reg         [0:WAITS-1];
  reg  [WAIT_W-1:0] next_reg         [0:WAITS-1];
  reg  [WAIT_W-1:0] next_primary_reg [0:WAITS-1];
  reg  [ WBB_W-1:0] wbb_id_reg       [0:WAITS-1];
  reg  [       2:0] left_reg         [0:WAITS-1];
  reg  [       1:0] part_left_reg    [0:WAITS-1];
  reg  [       3:0] touched_reg      [0:WAITS-1];
  reg  [       3:0] full_reg         [0:WAITS-1];
  reg  [ WAITS-1:0] busy_reg;
  reg  [ WAITS-1:0] own_done_reg;
  reg  [ WAITS-1:0] readout_wait_reg;
  reg  [ WAITS-1:0] ready_reg;
  reg  [ WAITS-1:0] wbb_valid_reg;
  reg  [ WAITS-1:0] deferred_reg;
  reg  [ WAITS-1:0] epoch_reg;

  wire [ WAITS-1:0] free_now;
  wire [WAIT_W-1:0] beat_primary;
  wire [DESC_W-1:0] beat_desc;
  wire [ WAITS-1:0] idle;
  wire [ WAITS-1:0] idle_but_first;
  wire              found0;
  wire              found1;

  // ===========================================================================
  // Free entries
  // ===========================================================================

  assign idle = ~busy_reg;

  thb_prio_enc #(
      .N      (WAITS),
      .INDEX_W(WAIT_W)
  ) u_free0 (
      .in   (idle),
      .index(wait_free0),
      .found(found0)
  );

  assign idle_but_first = idle & ~({{(WAITS - 1) {1'b0}}, 1'b1} << wait_free0);

  thb_prio_enc #(
      .N      (WAITS),
      .INDEX_W(WAIT_W)
  ) u_free1 (
      .in   (idle_but_first),
      .index(wait_free1),
      .found(found1)
  );

  // Idle entries, counted on allocate and free
  //
  // An entry can only start to free in the cycle after its own-done flag is
  // set or its primary's part count is decremented. Those five indices are
  // kept for one cycle and only they are counted, to avoid a sum over every
  // entry.
  localparam WATCHES = 5;

  reg  [  WATCHES-1:0] watch_valid_reg;
  reg  [   WAIT_W-1:0] watch_entry_reg [0:WATCHES-1];
  wire [  WATCHES-1:0] watch_valid_next;
  wire [   WAIT_W-1:0] watch_entry_next[0:WATCHES-1];
  reg  [  WATCHES-1:0] watch_counted;
  reg  [WAIT_W:0] idle_count_reg;
  reg  [WAIT_W:0] freed_count;
  integer e;
  integer k;
  integer j;
  integer w;
  integer n;
  integer f;

  assign watch_valid_next[0] = own_done;
  assign watch_entry_next[0] = d_entry;
  assign watch_valid_next[1] = wdone;
  assign watch_entry_next[1] = wdone_entry;
  assign watch_valid_next[2] = beat_done;
  assign watch_entry_next[2] = beat_done_entry;
  assign watch_valid_next[3] = beat_done;
  assign watch_entry_next[3] = beat_primary;
  assign watch_valid_next[4] = part_done;
  assign watch_entry_next[4] = d_primary;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_valid_reg <= {WATCHES{1'b0}};
    end else begin
      watch_valid_reg <= watch_valid_next;
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < WATCHES; w = w + 1) begin
      watch_entry_reg[w] <= watch_entry_next[w];
    end
  end

  // Count each watched entry once
  always @(*) begin
    for (k = 0; k < WATCHES; k = k + 1) begin
      watch_counted[k] = watch_valid_reg[k] && free_now[watch_entry_reg[k]];
      for (j = 0; j < k; j = j + 1) begin
        if (watch_valid_reg[j] && (watch_entry_reg[j] == watch_entry_reg[k])) begin
          watch_counted[k] = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    freed_count = {(WAIT_W + 1) {1'b0}};
    for (n = 0; n < WATCHES; n = n + 1) begin
      freed_count = freed_count + {{WAIT_W{1'b0}}, watch_counted[n]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_count_reg <= WAITS[WAIT_W:0];
    end else begin
      idle_count_reg <= idle_count_reg + freed_count - {{WAIT_W{1'b0}}, alloc0} - {{WAIT_W{1'b0}}, alloc1};
    end
  end

  assign wait_free_count = idle_count_reg;

  // An entry is done when its own work is done, and a first part also waits
  // until the whole request is done. A second part answered by decoded beats
  // also waits until both of its beats have left the hold RAM, because its
  // line operation can pass before they do.
  genvar g;
  generate
    for (g = 0; g < WAITS; g = g + 1) begin : gen_free
      assign free_now[g] = busy_reg[g] && own_done_reg[g] && !readout_wait_reg[g] &&
          (desc_reg[g][`THB_WD_PART] || (left_reg[g] == 3'd0));
    end
  endgenerate

  // ===========================================================================
  // Updates
  // ===========================================================================

  wire       alloc0_needs_data;
  wire       alloc1_needs_data;
  wire [1:0] alloc_part_beats;

  assign beat_desc = desc_reg[beat_done_entry];
  assign beat_primary = beat_desc[`THB_WD_PRIMARY_MSB:`THB_WD_PRIMARY_LSB];
  assign alloc0_needs_data = (alloc_desc0[`THB_WD_OP_MSB:`THB_WD_OP_LSB] == `THB_XOP_WRITE) ||
      (alloc_desc0[`THB_WD_OP_MSB:`THB_WD_OP_LSB] == `THB_XOP_ATOMIC);
  assign alloc1_needs_data = (alloc_desc1[`THB_WD_OP_MSB:`THB_WD_OP_LSB] == `THB_XOP_WRITE);
  assign alloc_part_beats = (alloc_desc0[`THB_WD_SIZE_MSB:`THB_WD_SIZE_LSB] == `THB_SIZE_128 ||
      alloc_desc0[`THB_WD_SIZE_MSB:`THB_WD_SIZE_LSB] == `THB_SIZE_256) ? 2'd2 : 2'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg         <= {WAITS{1'b0}};
      own_done_reg     <= {WAITS{1'b0}};
      readout_wait_reg <= {WAITS{1'b0}};
      ready_reg        <= {WAITS{1'b0}};
      wbb_valid_reg    <= {WAITS{1'b0}};
      deferred_reg     <= {WAITS{1'b0}};
    end else begin
      for (e = 0; e < WAITS; e = e + 1) begin
        if (free_now[e]) begin
          busy_reg[e] <= 1'b0;
        end

        // Admission
        if (alloc0 && (wait_free0 == e[WAIT_W-1:0])) begin
          busy_reg[e]         <= 1'b1;
          own_done_reg[e]     <= 1'b0;
          readout_wait_reg[e] <= 1'b0;
          ready_reg[e]        <= !alloc0_needs_data;
          wbb_valid_reg[e]    <= 1'b0;
          deferred_reg[e]     <= 1'b0;
        end
        if (alloc1 && (wait_free1 == e[WAIT_W-1:0])) begin
          busy_reg[e]         <= 1'b1;
          own_done_reg[e]     <= 1'b0;
          readout_wait_reg[e] <= 1'b0;
          ready_reg[e]        <= !alloc1_needs_data;
          wbb_valid_reg[e]    <= 1'b0;
          deferred_reg[e]     <= 1'b0;
        end

        // Landing
        if (land_valid && land_part_last && (land_entry == e[WAIT_W-1:0])) begin
          ready_reg[e] <= 1'b1;
        end

        // Decide stage
        if (set_wbb && (d_entry == e[WAIT_W-1:0])) begin
          wbb_valid_reg[e] <= 1'b1;
          deferred_reg[e]  <= 1'b0;
        end
        if (defer && (d_entry == e[WAIT_W-1:0])) begin
          deferred_reg[e] <= 1'b1;
        end
        if (own_done && (d_entry == e[WAIT_W-1:0])) begin
          own_done_reg[e] <= 1'b1;
        end

        // Data moved, or the last beat of the part answered
        if (wdone && (wdone_entry == e[WAIT_W-1:0])) begin
          own_done_reg[e] <= 1'b1;
        end
        // A part answered by decoded beats is finished by its fill or line
        // operation
        if (beat_done && !beat_done_fwd && (beat_done_entry == e[WAIT_W-1:0]) &&
            (part_left_reg[e] == 2'd1)) begin
          own_done_reg[e] <= 1'b1;
        end
        if (fwd_second && (fwd_second_entry == e[WAIT_W-1:0])) begin
          readout_wait_reg[e] <= 1'b1;
        end else if (beat_done && (beat_done_entry == e[WAIT_W-1:0]) &&
                     (part_left_reg[e] == 2'd1)) begin
          readout_wait_reg[e] <= 1'b0;
        end
      end
    end
  end

  // Full marks, reset because the pair and candidate outputs read them
  always @(posedge clk) begin
    for (f = 0; f < WAITS; f = f + 1) begin
      if (!rst_n) begin
        full_reg[f] <= 4'd0;
      end else if ((alloc0 && (wait_free0 == f[WAIT_W-1:0])) ||
                   (alloc1 && (wait_free1 == f[WAIT_W-1:0]))) begin
        full_reg[f] <= 4'd0;
      end else if (land_valid && (land_entry == f[WAIT_W-1:0])) begin
        if (land_slot) begin
          full_reg[f][3:2] <= land_full;
        end else begin
          full_reg[f][1:0] <= land_full;
        end
      end
    end
  end

  // Fields without reset, written before use
  always @(posedge clk) begin
    for (f = 0; f < WAITS; f = f + 1) begin
      if (alloc0 && (wait_free0 == f[WAIT_W-1:0])) begin
        desc_reg[f]      <= alloc_desc0;
        left_reg[f]      <= alloc_left;
        part_left_reg[f] <= alloc_part_beats;
        touched_reg[f]   <= 4'd0;
      end else if (alloc1 && (wait_free1 == f[WAIT_W-1:0])) begin
        desc_reg[f]      <= alloc_desc1;
        left_reg[f]      <= 3'd0;
        part_left_reg[f] <= 2'd2;
        touched_reg[f]   <= 4'd0;
      end else begin
        if (land_valid && (land_entry == f[WAIT_W-1:0])) begin
          if (land_slot) begin
            touched_reg[f][3:2] <= land_touched;
          end else begin
            touched_reg[f][1:0] <= land_touched;
          end
        end
        if (beat_done && (beat_done_entry == f[WAIT_W-1:0])) begin
          part_left_reg[f] <= part_left_reg[f] - 2'd1;
        end
        left_reg[f] <= left_reg[f] - {2'd0, beat_done && (beat_primary == f[WAIT_W-1:0])} -
            {2'd0, part_done && (d_primary == f[WAIT_W-1:0])};
      end
      if (set_wbb && (d_entry == f[WAIT_W-1:0])) begin
        wbb_id_reg[f] <= set_wbb_id;
      end
      if (defer && (d_entry == f[WAIT_W-1:0])) begin
        epoch_reg[f] <= defer_epoch;
      end
      if (next_we && (next_at == f[WAIT_W-1:0])) begin
        next_reg[f]         <= next_value;
        next_primary_reg[f] <= next_primary;
      end
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================

  assign in_entry_ready   = ready_reg[in_entry];
  assign in_pair_ready    = ready_reg[in_pair_entry];
  assign in_pair_full     = (full_reg[in_pair_entry] == 4'hF);
  assign c_desc           = desc_reg[c_entry];
  assign c_touched        = touched_reg[c_entry];
  assign c_full           = full_reg[c_entry];
  assign c_wbb_valid      = wbb_valid_reg[c_entry];
  assign c_wbb_id         = wbb_id_reg[c_entry];
  assign c_deferred       = deferred_reg[c_entry];
  assign c_deferred_epoch = epoch_reg[c_entry];
  assign d_left           = left_reg[d_primary];
  assign rsp_desc         = desc_reg[rsp_entry];
  assign rsp_left         = left_reg[rsp_desc[`THB_WD_PRIMARY_MSB:`THB_WD_PRIMARY_LSB]];
  assign look_desc        = desc_reg[look_entry];
  assign next_rd0         = next_reg[next_rd0_at];
  assign next_rd0_primary = next_primary_reg[next_rd0_at];
  assign next_rd1         = next_reg[next_rd1_at];
  assign next_rd1_primary = next_primary_reg[next_rd1_at];

  wire [DESC_W-1:0] d_entry_desc;
  wire [DESC_W-1:0] alloc_entry_desc;

  assign d_entry_desc     = desc_reg[d_entry];
  assign d_entry_primary  = d_entry_desc[`THB_WD_PRIMARY_MSB:`THB_WD_PRIMARY_LSB];
  assign alloc_entry_desc = desc_reg[alloc_entry];
  assign alloc_primary    = alloc_entry_desc[`THB_WD_PRIMARY_MSB:`THB_WD_PRIMARY_LSB];

  // Response room of a read or atomic part
  //
  // The primary of a list head is kept beside the head in the trackers, so
  // the held flag is looked up in parallel with the head's descriptor rather
  // than after it.
  /* verilator lint_off UNUSEDSIGNAL */
  function [`THB_RI_W-1:0] room_info;
    input [DESC_W-1:0] desc;
    input [WAITS-1:0] held;
    input [WAIT_W-1:0] primary;
    reg [`THB_XOP_W-1:0] op;
    reg [`THB_SIZE_W-1:0] size;
    reg is_read;
    begin
      op = desc[`THB_WD_OP_MSB:`THB_WD_OP_LSB];
      size = desc[`THB_WD_SIZE_MSB:`THB_WD_SIZE_LSB];
      is_read = (op == `THB_XOP_READ);
      room_info = {`THB_RI_W{1'b0}};
      room_info[`THB_RI_CLUSTER_MSB:`THB_RI_CLUSTER_LSB] =
          desc[`THB_WD_CLUSTER_MSB:`THB_WD_CLUSTER_LSB];
      room_info[`THB_RI_TWO] = is_read && ((size == `THB_SIZE_128) || (size == `THB_SIZE_256));
      room_info[`THB_RI_FOUR] = is_read && (size == `THB_SIZE_256) && !held[primary];
      room_info[`THB_RI_NEED] = is_read || (op == `THB_XOP_ATOMIC);
    end
  endfunction

  wire [DESC_W-1:0] fill_room_desc;
  wire [DESC_W-1:0] line_room_desc;
  wire [DESC_W-1:0] park_room_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fill_room_desc = desc_reg[fill_room_at];
  assign line_room_desc = desc_reg[line_room_at];
  assign park_room_desc = desc_reg[park_room_at];
  assign fill_room_info = room_info(fill_room_desc, block_held, fill_room_primary);
  assign line_room_info = room_info(line_room_desc, block_held, line_room_primary);
  assign park_room_info = room_info(park_room_desc, block_held, park_room_primary);

  wire unused_ok;
  assign unused_ok = &{1'b0, found0, found1, beat_desc, d_entry_desc, alloc_entry_desc};

endmodule
