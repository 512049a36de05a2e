// =============================================================================
// thb_l2_out.v
// L2 slice response beats and acknowledgements
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_out #(
    parameter DEST_W = `THB_L2_DEST_W
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Array read data
    input  wire                         s_rd_valid,
    input  wire [      `THB_BEAT_W-1:0] s_rd_data,
    input  wire [           DEST_W-1:0] s_rd_dest,
    input  wire                         s_rd_half,
    input  wire [    `THB_POISON_W-1:0] s_rd_word_double,
    // Reads to replay for an uncorrectable word in a clean sector
    output wire                         m_refetch_valid,
    input  wire                         m_refetch_ready,
    output wire [   `THB_L2_WAIT_W-1:0] m_refetch_entry,
    output wire [        `THB_WD_W-1:0] m_refetch_desc,
    output wire                         drop_beat,
    output wire [    `THB_L2_WAITS-1:0] refetch_entries,
    // Fill beats of non-allocating reads
    input  wire                         s_na_valid,
    output wire                         s_na_ready,
    input  wire [   `THB_L2_WAIT_W-1:0] s_na_entry,
    input  wire [                  1:0] s_na_chunk,
    input  wire [      `THB_BEAT_W-1:0] s_na_data,
    input  wire                         s_na_err,
    // Decoded beats of a pair fill's first request, and of the other line
    // for the second part of its 256-byte read
    input  wire                         s_fwd_valid,
    output wire                         s_fwd_ready,
    input  wire [   `THB_L2_WAIT_W-1:0] s_fwd_entry,
    input  wire [                  1:0] s_fwd_chunk,
    input  wire [      `THB_BEAT_W-1:0] s_fwd_data,
    input  wire                         s_fwd_err,
    input  wire [                  1:0] s_fwd_sectors,
    input  wire                         s_fwd_second,
    output wire                         fwd_taken,
    // Response room of forwarded beats
    input  wire [`THB_NUM_CLUSTERS-1:0] fwd_room_one,
    input  wire [`THB_NUM_CLUSTERS-1:0] fwd_room_two,
    input  wire [`THB_NUM_CLUSTERS-1:0] fwd_room_four,
    output wire                         fwd_claim,
    output wire [   `THB_CLUSTER_W-1:0] fwd_cluster,
    output wire                         fwd_two,
    output wire                         fwd_room,
    output wire [    `THB_L2_WAITS-1:0] block_held,
    // Wait entry lookup
    output wire [   `THB_L2_WAIT_W-1:0] rsp_entry,
    input  wire [        `THB_WD_W-1:0] rsp_desc,
    input  wire [                  2:0] rsp_left,
    output wire                         beat_done_valid,
    output wire [   `THB_L2_WAIT_W-1:0] beat_done_entry,
    output wire                         beat_done_fwd,
    // Acknowledgement sources
    input  wire                         s_wack_valid,
    input  wire [                 10:0] s_wack_info,
    input  wire                         s_wack_err,
    input  wire                         s_bar_push,
    input  wire [                 10:0] s_bar_info,
    input  wire                         s_acq_valid,
    input  wire [                 10:0] s_acq_info,
    // System barrier at the memory interface
    output wire                         m_bar_start,
    input  wire                         s_defer_clear,
    output wire                         m_bar_valid,
    input  wire                         m_bar_ready,
    input  wire                         s_bar_done,
    input  wire                         s_bar_err,
    output wire                         bar_idle,
    // Crossbar
    output wire                         m_rsp_valid,
    output wire [   `THB_CLUSTER_W-1:0] m_rsp_cluster,
    output wire [      `THB_XRSP_W-1:0] m_rsp_data,
    output wire                         m_ack_valid,
    output wire [   `THB_CLUSTER_W-1:0] m_ack_cluster,
    output wire [      `THB_XACK_W-1:0] m_ack_data,
    // Hold RAM and response queue records
    output wire [                  1:0] m_evt_valid,
    output wire [     2*`THB_EVT_W-1:0] m_evt_data
);

  localparam BEAT_W = `THB_BEAT_W;
  localparam INFO_W = 11;
  localparam ACK_QDEPTH = `THB_NUM_CLUSTERS * `THB_XACK_QDEPTH;
  localparam WAITS = `THB_L2_WAITS;
  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam INDEX_W = `THB_XRSP_INDEX_MSB - `THB_XRSP_INDEX_LSB + 1;
  localparam CLUSTER_W = `THB_CLUSTER_W;

  // Response items: kind, first entry, second entry
  localparam ITEM_W = 2 + 2 * WAIT_W;
  localparam [1:0] ITEM_BEAT = 2'd0;
  localparam [1:0] ITEM_LINE = 2'd1;
  localparam [1:0] ITEM_BLOCK = 2'd2;

  // ===========================================================================
  // Beat arrival
  // ===========================================================================

  wire                     rd_beat;
  wire                     take_fwd;
  wire                     fwd_want;
  wire [              1:0] asked_sectors;
  wire                     take_na;
  wire                     beat_valid;
  wire                     skip_beat;
  wire                     refetch_beat;
  wire [       BEAT_W-1:0] beat_data;
  wire [              1:0] beat_chunk;
  wire                     beat_half;
  wire                     beat_err;
  wire [       BEAT_W-1:0] kept_data;
  wire                     sector_read;
  wire                     is_atomic;
  wire [`THB_POISON_W-1:0] asked_words;

  // The old word of an atomic goes to the atomic unit, not to a response.
  // Array beats come first, then decoded beats, then the other port.
  assign rd_beat = s_rd_valid && !s_rd_dest[`THB_DEST_EVICT] && !s_rd_dest[`THB_DEST_ATOMIC];
  assign s_fwd_ready = !rd_beat;
  assign take_fwd = s_fwd_valid && !rd_beat;
  assign s_na_ready = !rd_beat && !s_fwd_valid;
  assign take_na = s_na_valid && s_na_ready;
  assign beat_valid = (rd_beat && !refetch_beat && !skip_beat) || (take_fwd && fwd_want) || take_na;
  assign rsp_entry = rd_beat ? s_rd_dest[`THB_DEST_ENTRY_MSB:`THB_DEST_ENTRY_LSB] :
      (s_fwd_valid ? s_fwd_entry : s_na_entry);

  assign is_atomic = (rsp_desc[`THB_WD_OP_MSB:`THB_WD_OP_LSB] == `THB_XOP_ATOMIC);
  assign beat_data = rd_beat ? s_rd_data : (s_fwd_valid ? s_fwd_data : s_na_data);
  assign beat_half = rd_beat ? s_rd_half : (s_fwd_valid ? s_fwd_chunk[0] : s_na_chunk[0]);
  assign beat_chunk = rd_beat ? {rsp_desc[`THB_WD_ADDR_LSB+7], s_rd_half} :
      (s_fwd_valid ? s_fwd_chunk : s_na_chunk);
  assign beat_err = rd_beat ? (s_rd_dest[`THB_DEST_ERR] || (|(s_rd_word_double & asked_words))) :
      (s_fwd_valid ? (s_fwd_err || (|(s_fwd_sectors & asked_sectors))) : s_na_err);

  // A sector read returns its sector and zero in the other half
  assign sector_read = (rsp_desc[`THB_WD_SIZE_MSB:`THB_WD_SIZE_LSB] == `THB_SIZE_32);
  // Only the words of the asked sectors count, the rest of the half may never
  // have been written
  assign asked_words = !sector_read ? 8'hFF : (rsp_desc[`THB_WD_ADDR_LSB+5] ? 8'hF0 : 8'h0F);
  assign kept_data = !sector_read ? beat_data :
      (rsp_desc[`THB_WD_ADDR_LSB+5] ? {beat_data[BEAT_W-1:BEAT_W/2], {(BEAT_W / 2) {1'b0}}} :
                                      {{(BEAT_W / 2) {1'b0}}, beat_data[BEAT_W/2-1:0]});

  // ===========================================================================
  // Part completion
  // ===========================================================================

  // Every beat waits in the hold RAM until its whole response is there, so
  // the beats of one response leave back to back. Array reads of two halves
  // are not a data array pair and can leave out of order across banks, and
  // non-allocating fill beats interleave across memory IDs.
  wire [`THB_SIZE_W-1:0] part_size;
  wire                   two_beats;
  wire                   block;
  wire                   second_part;
  wire [     WAIT_W-1:0] primary;
  wire                   part_done;
  wire                   block_other_done;
  wire                   item_push;
  wire                   item_room;
  wire [     ITEM_W-1:0] item_in;
  wire [       WAIT_W:0] hold_wr_addr;
  reg  [      WAITS-1:0] half_seen_reg;
  reg  [      WAITS-1:0] block_seen_reg;
  reg  [     WAIT_W-1:0] partner_reg      [0:WAITS-1];

  assign part_size = rsp_desc[`THB_WD_SIZE_MSB:`THB_WD_SIZE_LSB];
  assign two_beats = (part_size == `THB_SIZE_128) || (part_size == `THB_SIZE_256);
  assign block = (part_size == `THB_SIZE_256);
  assign second_part = rsp_desc[`THB_WD_PART];
  assign primary = rsp_desc[`THB_WD_PRIMARY_MSB:`THB_WD_PRIMARY_LSB];

  // Decoded beats
  // A decoded beat answers the request only when that request is a read and
  // asks for the beat's half. A second part takes only the beats of the other
  // line of its block. Other beats are taken and dropped. A request that takes
  // none of them is served from the array by its fill or line operation.
  wire             fwd_read;
  wire             fwd_half_asked;
  reg  [WAITS-1:0] declined_reg;
  wire             fwd_room_ok;

  assign fwd_read = (rsp_desc[`THB_WD_OP_MSB:`THB_WD_OP_LSB] == `THB_XOP_READ) &&
      (!rsp_desc[`THB_WD_PART] || s_fwd_second);
  assign fwd_half_asked = two_beats || (rsp_desc[`THB_WD_ADDR_LSB+6] == s_fwd_chunk[0]);
  assign fwd_want = fwd_read && fwd_half_asked && !declined_reg[rsp_entry] &&
      ((two_beats && half_seen_reg[rsp_entry]) || fwd_room_ok);
  assign fwd_taken = take_fwd && fwd_want;

  // Response room of a forwarded part
  // The first asked beat takes the room of the whole part. Without room the
  // part declines every beat, and its FILL replay reads the array instead. A
  // block line whose other line is not held needs room for four, so a line
  // waiting in the hold RAM always leaves room for another part.
  assign fwd_cluster = rsp_desc[`THB_WD_CLUSTER_MSB:`THB_WD_CLUSTER_LSB];
  assign fwd_claim = take_fwd && fwd_read && fwd_half_asked && !declined_reg[rsp_entry] &&
      !(two_beats && half_seen_reg[rsp_entry]);
  assign fwd_room_ok = (block && !block_seen_reg[primary]) ? fwd_room_four[fwd_cluster] :
      (two_beats ? fwd_room_two[fwd_cluster] : fwd_room_one[fwd_cluster]);
  assign fwd_room = fwd_claim && fwd_room_ok;
  assign fwd_two = two_beats;
  assign block_held = block_seen_reg;

  integer q;
  always @(posedge clk) begin
    if (!rst_n) begin
      declined_reg <= {WAITS{1'b0}};
    end else begin
      for (q = 0; q < WAITS; q = q + 1) begin
        if (fwd_claim && !fwd_room_ok && (rsp_entry == q[WAIT_W-1:0])) begin
          declined_reg[q] <= 1'b1;
        end else if (rd_beat && (rsp_entry == q[WAIT_W-1:0])) begin
          declined_reg[q] <= 1'b0;
        end
      end
    end
  end

  assign asked_sectors = !sector_read ? 2'b11 : (rsp_desc[`THB_WD_ADDR_LSB+5] ? 2'b10 : 2'b01);

  assign part_done = beat_valid && (!two_beats || half_seen_reg[rsp_entry]);
  assign block_other_done = block_seen_reg[primary];
  assign item_push = part_done && (!block || block_other_done);
  assign item_in = {
    block ? ITEM_BLOCK : (two_beats ? ITEM_LINE : ITEM_BEAT),
    block ? primary : rsp_entry,
    second_part ? rsp_entry : partner_reg[primary]
  };

  assign hold_wr_addr = {rsp_entry, two_beats && beat_half};

  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      half_seen_reg  <= {WAITS{1'b0}};
      block_seen_reg <= {WAITS{1'b0}};
    end else begin
      for (e = 0; e < WAITS; e = e + 1) begin
        if (beat_valid && two_beats && (rsp_entry == e[WAIT_W-1:0])) begin
          half_seen_reg[e] <= !half_seen_reg[e];
        end else if (refetch_beat && (rsp_entry == e[WAIT_W-1:0])) begin
          half_seen_reg[e] <= 1'b0;
        end
        if (part_done && block && (primary == e[WAIT_W-1:0])) begin
          block_seen_reg[e] <= !block_seen_reg[e];
        end
      end
    end
  end

  // The second part of a block that is done first leaves its entry with the
  // primary
  always @(posedge clk) begin
    if (part_done && block && second_part && !block_other_done) begin
      partner_reg[primary] <= rsp_entry;
    end
  end

  // ===========================================================================
  // Refetch
  // ===========================================================================

  // An uncorrectable asked word in a clean sector is not answered. The read
  // is replayed, and its decide fills the clean sectors from memory again.
  // The other half of a two-beat part is dropped too: the held one is
  // forgotten, and one still in the array is skipped when it arrives.
  localparam REFETCH_W = WAIT_W + `THB_WD_W;
  localparam REFETCH_DEPTH = WAITS;

  reg  [WAITS-1:0] refetch_reg;
  reg  [WAITS-1:0] skip_reg;
  reg  [WAITS-1:0] skip_half_reg;
  wire             refetch_room;

  assign skip_beat = rd_beat && skip_reg[rsp_entry] && (skip_half_reg[rsp_entry] == s_rd_half);
  assign refetch_beat = rd_beat && !skip_beat && !is_atomic && s_rd_dest[`THB_DEST_CLEAN] &&
      !s_rd_dest[`THB_DEST_ERR] && (|(s_rd_word_double & asked_words));

  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      refetch_reg <= {WAITS{1'b0}};
      skip_reg    <= {WAITS{1'b0}};
    end else begin
      for (r = 0; r < WAITS; r = r + 1) begin
        if (refetch_beat && (rsp_entry == r[WAIT_W-1:0])) begin
          refetch_reg[r] <= 1'b1;
          skip_reg[r]    <= two_beats && !half_seen_reg[r];
        end else if (beat_valid && (rsp_entry == r[WAIT_W-1:0])) begin
          refetch_reg[r] <= 1'b0;
        end else if (skip_beat && (rsp_entry == r[WAIT_W-1:0])) begin
          skip_reg[r] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (refetch_beat) begin
      skip_half_reg[rsp_entry] <= !s_rd_half;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // A wait entry is queued at most once until its replay, so a queue of one
  // row per entry never fills, however long the replays wait for room
  thb_fifo_ram #(
      .WIDTH(REFETCH_W),
      .DEPTH(REFETCH_DEPTH)
  ) u_refetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(refetch_beat),
      .s_ready(refetch_room),
      .s_data ({rsp_entry, rsp_desc}),
      .m_valid(m_refetch_valid),
      .m_ready(m_refetch_ready),
      .m_data ({m_refetch_entry, m_refetch_desc}),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign refetch_entries = refetch_reg;
  assign drop_beat = refetch_beat || skip_beat;

  // ===========================================================================
  // Hold RAM and response items
  // ===========================================================================

  wire                 item_valid;
  wire                 item_pop;
  wire [   ITEM_W-1:0] item;
  wire [     WAIT_W:0] hold_rd_addr;
  wire [   BEAT_W-1:0] hold_data;
  wire                 hold_err;
  wire [          1:0] hold_chunk;
  wire                 hold_unit;
  wire [  INDEX_W-1:0] hold_index;
  wire [CLUSTER_W-1:0] hold_cluster;
  wire                 hold_lost;

  thb_l2_out_hold #(
      .WAIT_W   (WAIT_W),
      .ITEM_W   (ITEM_W),
      .BEAT_W   (BEAT_W),
      .INDEX_W  (INDEX_W),
      .CLUSTER_W(CLUSTER_W)
  ) u_hold (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_beat_valid  (beat_valid),
      .s_beat_row    (hold_wr_addr),
      .s_beat_data   ((is_atomic && beat_err) ? {BEAT_W{1'b0}} : kept_data),
      .s_beat_err    (beat_err),
      .s_beat_chunk  (beat_chunk),
      .s_beat_unit   (rsp_desc[`THB_WD_UNIT]),
      .s_beat_index  (rsp_desc[`THB_WD_INDEX_MSB:`THB_WD_INDEX_LSB]),
      .s_beat_cluster(rsp_desc[`THB_WD_CLUSTER_MSB:`THB_WD_CLUSTER_LSB]),
      .s_beat_line   (rsp_desc[`THB_WD_ADDR_MSB:`THB_WD_ADDR_LSB+`THB_ADDR_LINE_LSB]),
      .s_item_valid  (item_push),
      .s_item_ready  (item_room),
      .s_item_data   (item_in),
      .m_item_valid  (item_valid),
      .m_item_ready  (item_pop),
      .m_item_data   (item),
      .rd_en         (item_valid),
      .rd_row        (hold_rd_addr),
      .rd_data       (hold_data),
      .rd_err        (hold_err),
      .rd_chunk      (hold_chunk),
      .rd_unit       (hold_unit),
      .rd_index      (hold_index),
      .rd_cluster    (hold_cluster),
      .rd_lost       (hold_lost),
      .m_evt_valid   (m_evt_valid),
      .m_evt_data    (m_evt_data)
  );

  // ===========================================================================
  // Response beats
  // ===========================================================================

  wire [       1:0] item_kind = item[ITEM_W-1:ITEM_W-2];
  wire [WAIT_W-1:0] item_first = item[2*WAIT_W-1:WAIT_W];
  wire [WAIT_W-1:0] item_second = item[WAIT_W-1:0];
  reg  [       1:0] step_reg;
  wire [       1:0] step_final;
  wire              send_last;
  wire [WAIT_W-1:0] send_entry;

  assign step_final = (item_kind == ITEM_BLOCK) ? 2'd3 : (item_kind == ITEM_LINE) ? 2'd1 : 2'd0;
  assign send_last = (step_reg == step_final);
  assign item_pop = item_valid && send_last;
  assign send_entry = ((item_kind == ITEM_BLOCK) && step_reg[1]) ? item_second : item_first;
  assign hold_rd_addr = {send_entry, (item_kind != ITEM_BEAT) && step_reg[0]};

  // The wait entry stays allocated until its last beat is read out. A part
  // answered by decoded beats is also finished by its fill operation, which
  // may come before or after the read-out, so its beats do not finish it.
  reg [WAITS-1:0] fwd_entry_reg;

  integer d;
  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_entry_reg <= {WAITS{1'b0}};
    end else begin
      for (d = 0; d < WAITS; d = d + 1) begin
        if (beat_valid && (rsp_entry == d[WAIT_W-1:0])) begin
          fwd_entry_reg[d] <= !rd_beat && s_fwd_valid;
        end
      end
    end
  end

  assign beat_done_valid = item_valid;
  assign beat_done_entry = send_entry;
  assign beat_done_fwd   = fwd_entry_reg[send_entry];

  reg send_reg;
  reg send_last_reg;
  reg rsp_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg      <= 2'd0;
      send_reg      <= 1'b0;
      rsp_valid_reg <= 1'b0;
    end else begin
      if (item_valid) begin
        step_reg <= send_last ? 2'd0 : step_reg + 2'd1;
      end
      send_reg      <= item_valid;
      rsp_valid_reg <= send_reg && !hold_lost;
    end
  end

  reg [  CLUSTER_W-1:0] rsp_cluster_reg;
  reg [`THB_XRSP_W-1:0] rsp_data_reg;

  always @(posedge clk) begin
    send_last_reg <= send_last;
    if (send_reg) begin
      rsp_cluster_reg <= hold_cluster;
      rsp_data_reg[`THB_XRSP_DATA_MSB:`THB_XRSP_DATA_LSB] <= hold_data;
      rsp_data_reg[`THB_XRSP_ERR] <= hold_err;
      rsp_data_reg[`THB_XRSP_LAST] <= send_last_reg;
      rsp_data_reg[`THB_XRSP_BEAT_MSB:`THB_XRSP_BEAT_LSB] <= hold_chunk;
      rsp_data_reg[`THB_XRSP_UNIT] <= hold_unit;
      rsp_data_reg[`THB_XRSP_INDEX_MSB:`THB_XRSP_INDEX_LSB] <= hold_index;
    end
  end

  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_cluster = rsp_cluster_reg;
  assign m_rsp_data = rsp_data_reg;

  // ===========================================================================
  // Acknowledgement queues
  // ===========================================================================

  wire              wack_head_valid;
  wire [INFO_W-1:0] wack_head;
  wire              wack_head_err;
  wire              wack_pop;
  wire              bar_head_valid;
  wire [INFO_W-1:0] bar_head;
  wire              bar_pop;
  wire              acq_head_valid;
  wire [INFO_W-1:0] acq_head;
  wire              acq_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // Each queue holds at most the acknowledgement credits of all clusters
  thb_fifo #(
      .WIDTH(INFO_W + 1),
      .DEPTH(ACK_QDEPTH)
  ) u_write_acks (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_wack_valid),
      .s_ready(),
      .s_data ({s_wack_err, s_wack_info}),
      .m_valid(wack_head_valid),
      .m_ready(wack_pop),
      .m_data ({wack_head_err, wack_head}),
      .count  ()
  );

  thb_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(ACK_QDEPTH)
  ) u_barriers (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_bar_push),
      .s_ready(),
      .s_data (s_bar_info),
      .m_valid(bar_head_valid),
      .m_ready(bar_pop),
      .m_data (bar_head),
      .count  ()
  );

  thb_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(ACK_QDEPTH)
  ) u_acquires (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_acq_valid),
      .s_ready(),
      .s_data (s_acq_info),
      .m_valid(acq_head_valid),
      .m_ready(acq_pop),
      .m_data (acq_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Barrier head: parked writes acknowledged before it take their WBB
  // entries first, then the memory interface counts every entry
  reg bar_started_reg;
  reg bar_issued_reg;
  reg bar_done_reg;
  reg bar_err_reg;

  assign m_bar_start = bar_head_valid && !bar_started_reg;
  assign m_bar_valid = bar_head_valid && bar_started_reg && !bar_issued_reg && s_defer_clear;
  assign bar_idle = !bar_head_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      bar_started_reg <= 1'b0;
      bar_issued_reg  <= 1'b0;
      bar_done_reg    <= 1'b0;
      bar_err_reg     <= 1'b0;
    end else if (bar_pop) begin
      bar_started_reg <= 1'b0;
      bar_issued_reg  <= 1'b0;
      bar_done_reg    <= 1'b0;
      bar_err_reg     <= 1'b0;
    end else begin
      if (m_bar_start) begin
        bar_started_reg <= 1'b1;
      end
      if (m_bar_valid && m_bar_ready) begin
        bar_issued_reg <= 1'b1;
      end
      if (s_bar_done && bar_issued_reg) begin
        bar_done_reg <= 1'b1;
        bar_err_reg  <= s_bar_err;
      end
    end
  end

  // One acknowledgement a cycle: acquires, then barriers, then writes
  wire              bar_ready;
  wire              ack_valid;
  wire [INFO_W-1:0] ack_info;

  assign bar_ready = bar_head_valid && bar_done_reg;
  assign acq_pop   = acq_head_valid;
  assign bar_pop   = bar_ready && !acq_head_valid;
  assign wack_pop  = wack_head_valid && !acq_head_valid && !bar_ready;
  assign ack_valid = acq_pop || bar_pop || wack_pop;
  assign ack_info  = acq_head_valid ? acq_head : (bar_ready ? bar_head : wack_head);

  reg                      ack_valid_reg;
  reg [`THB_CLUSTER_W-1:0] ack_cluster_reg;
  reg [   `THB_XACK_W-1:0] ack_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_valid_reg <= 1'b0;
    end else begin
      ack_valid_reg <= ack_valid;
    end
  end

  // Info is {cluster, unit, index}
  always @(posedge clk) begin
    if (ack_valid) begin
      ack_cluster_reg <= ack_info[10:8];
      ack_data_reg[`THB_XACK_ERR] <= !acq_head_valid && (bar_ready ? bar_err_reg : wack_head_err);
      ack_data_reg[`THB_XACK_UNIT] <= ack_info[7];
      ack_data_reg[`THB_XACK_INDEX_MSB:`THB_XACK_INDEX_LSB] <= ack_info[6:0];
    end
  end

  assign m_ack_valid = ack_valid_reg;
  assign m_ack_cluster = ack_cluster_reg;
  assign m_ack_data = ack_data_reg;

  wire unused_ok;
  assign unused_ok = &{1'b0, s_rd_dest, rsp_desc, rsp_left, item_room, refetch_room};

endmodule
