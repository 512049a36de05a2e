// =============================================================================
// thb_l2_trk_line.v
// Line fields of the trackers and their fill routing
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk_line #(
    parameter TRKS = `THB_L2_TRACKERS
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Commands of the decide stage
    input  wire                       cmd_alloc,
    input  wire [  `THB_L2_TRK_W-1:0] alloc_trk,
    input  wire                       cmd_reuse,
    input  wire [      `THB_TA_W-1:0] cmd_alloc_info,
    input  wire                       cmd_join,
    input  wire [ `THB_L2_WAIT_W-1:0] cmd_entry,
    input  wire [  `THB_L2_TRK_W-1:0] cmd_trk,
    input  wire [  `THB_L2_TRK_W-1:0] cmd_trk2,
    input  wire                       cmd_stale,
    input  wire                       cur_gen,
    input  wire                       cmd_written,
    input  wire                       cmd_hi,
    input  wire [                3:0] cmd_sectors,
    input  wire [                3:0] cmd_clean_poison,
    // Tracker views
    output reg  [           TRKS-1:0] pair_reg,
    output reg  [           TRKS-1:0] gen_reg,
    output reg  [           TRKS-1:0] syscoh_reg,
    output wire [           TRKS-1:0] code_empty,
    output reg  [           TRKS-1:0] zok_reg,
    output reg  [           TRKS-1:0] code_err_reg,
    output reg  [           TRKS-1:0] wwait2_reg,
    input  wire [  `THB_L2_TRK_W-1:0] d_trk,
    input  wire [ `THB_L2_WAIT_W-1:0] d_primary,
    input  wire [               32:0] d_line,
    input  wire                       d_park_last,
    input  wire [                2:0] d_infl,
    input  wire                       d_lne,
    input  wire                       d_na,
    input  wire                       d_err,
    output wire [      `THB_TI_W-1:0] d_trk_info,
    // Write-back match of the other line of a pair
    input  wire [           TRKS-1:0] is_sibr,
    input  wire                       sib_hit,
    input  wire [  `THB_L2_WBB_W-1:0] sib_id,
    input  wire                       mem_wdone_valid,
    input  wire [  `THB_L2_WBB_W-1:0] mem_wdone_id,
    // Code and staging slot of a pair
    input  wire                       s_code_valid,
    input  wire [`THB_META_TAG_W-1:0] s_code_tag,
    input  wire [   `THB_ZCODE_W-1:0] s_code_value,
    input  wire                       s_code_err,
    input  wire                       slot_grant,
    input  wire [  `THB_L2_TRK_W-1:0] slot_trk,
    input  wire [`THB_L2_ZSLOT_W-1:0] slot_id,
    input  wire [  `THB_L2_TRK_W-1:0] nodata_trk,
    input  wire                       nodata_valid,
    input  wire                       nodata_hi,
    output wire                       nodata_push,
    // Memory read
    input  wire [  `THB_L2_TRK_W-1:0] rd_trk,
    input  wire [               32:0] rd_line,
    output wire [    `THB_ADDR_W-1:0] m_rd_addr,
    output wire [                3:0] m_rd_sectors,
    // Fill beats
    input  wire [  `THB_L2_TRK_W-1:0] fill_trk,
    input  wire                       fill_na,
    input  wire [                8:0] fill_set,
    input  wire                       fill_hi,
    output wire                       fill_take,
    output wire                       fill_done_here,
    input  wire                       s_fill_valid,
    output wire                       s_fill_ready,
    input  wire [    `THB_BEAT_W-1:0] s_fill_data,
    input  wire [                1:0] s_fill_chunk,
    input  wire [                1:0] s_fill_sector_valid,
    input  wire                       s_fill_last,
    input  wire                       s_fill_err,
    input  wire [  `THB_POISON_W-1:0] s_fill_poison,
    output wire                       m_fw_valid,
    input  wire                       m_fw_ready,
    output wire [      `THB_FW_W-1:0] m_fw_data,
    output wire                       m_fw_block,
    // Payload staging and decoded beats
    output wire                       m_free_valid,
    output wire [`THB_L2_ZSLOT_W-1:0] m_free_slot,
    output wire [                1:0] m_zwr_valid,
    output wire [`THB_L2_ZSLOT_W-1:0] m_zwr_slot,
    output wire [                1:0] m_zwr_beat,
    output wire [                1:0] m_zwr_poison,
    output wire                       m_block_valid,
    input  wire                       m_block_ready,
    output wire [      `THB_ZB_W-1:0] m_block_data,
    input  wire                       s_dec_valid,
    output wire                       s_dec_ready,
    input  wire [  `THB_L2_TRK_W-1:0] s_dec_trk,
    input  wire [                1:0] s_dec_index,
    input  wire [    `THB_BEAT_W-1:0] s_dec_data,
    input  wire                       s_dec_poison,
    input  wire [                1:0] s_dec_sectors,
    input  wire                       s_dec_last,
    input  wire [                8:0] dec_set,
    input  wire                       dec_hi,
    // Decoded beats that answer the first request of a pair fill
    output wire                       m_fwd_valid,
    input  wire                       m_fwd_ready,
    output wire [ `THB_L2_WAIT_W-1:0] m_fwd_entry,
    output wire [                1:0] m_fwd_chunk,
    output wire [    `THB_BEAT_W-1:0] m_fwd_data,
    output wire                       m_fwd_err,
    output wire [                1:0] m_fwd_sectors,
    output wire                       m_fwd_second,
    input  wire                       fwd_taken,
    output wire                       fwd_second_taken,
    // Non-allocating read beats
    output wire                       m_na_valid,
    input  wire                       m_na_ready,
    output wire [ `THB_L2_WAIT_W-1:0] m_na_entry,
    output wire [                1:0] m_na_chunk,
    output wire [    `THB_BEAT_W-1:0] m_na_data,
    output wire                       m_na_err
);

  localparam TRK_W = `THB_L2_TRK_W;
  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam WBB_W = `THB_L2_WBB_W;
  localparam SLOT_W = `THB_L2_ZSLOT_W;

  // ===========================================================================
  // Line fields
  // ===========================================================================

  reg  [       3:0] way_reg           [0:TRKS-1];
  reg  [       1:0] first_reg         [0:TRKS-1];
  reg  [       2:0] count_reg         [0:TRKS-1];
  reg  [       3:0] valid_reg         [0:TRKS-1];
  reg  [       3:0] dirty_reg         [0:TRKS-1];
  reg  [       3:0] poison_reg        [0:TRKS-1];
  reg  [       3:0] poison_hi_reg     [0:TRKS-1];
  reg  [       3:0] written_reg       [0:TRKS-1];
  reg  [       3:0] written_hi_reg    [0:TRKS-1];
  reg  [ WBB_W-1:0] wbb2_reg          [0:TRKS-1];
  reg  [       3:0] zcode_reg         [0:TRKS-1];
  reg  [       3:0] zsect_reg         [0:TRKS-1];
  reg  [       1:0] zfmt_reg          [0:TRKS-1];
  reg  [      31:0] zclear_reg        [0:TRKS-1];
  reg  [SLOT_W-1:0] slot_reg          [0:TRKS-1];
  reg  [WAIT_W-1:0] own_reg           [0:TRKS-1];
  reg  [       1:0] need_reg          [0:TRKS-1];
  reg  [       1:0] sent_reg          [0:TRKS-1];
  reg  [  TRKS-1:0] block_reg;
  reg  [  TRKS-1:0] one_reg;
  reg  [  TRKS-1:0] keep_mark_reg;
  reg  [  TRKS-1:0] keep_raw_reg;
  reg  [  TRKS-1:0] fwd_ok_reg;
  reg  [  TRKS-1:0] served_reg;
  reg  [WAIT_W-1:0] second_reg        [0:TRKS-1];
  reg  [  TRKS-1:0] second_ok_reg;
  reg  [  TRKS-1:0] second_served_reg;
  reg  [  TRKS-1:0] other_started_reg;
  wire              d_served;
  wire              dec_own_line;
  wire              dec_fwd;
  wire [WAIT_W-1:0] dec_entry;
  wire [  TRKS-1:0] sib_wdone;

  genvar g;
  generate
    for (g = 0; g < TRKS; g = g + 1) begin : gen_views
      assign code_empty[g] = (zsect_reg[g] == 4'd0);
      assign sib_wdone[g]  = mem_wdone_valid && (mem_wdone_id == wbb2_reg[g]);
    end
  endgenerate

  // Payload sectors of each code, taken when the code arrives
  wire [3:0] code_sectors;
  wire       unused_code_valid;
  wire [1:0] unused_code_beat;

  thb_zdecomp_code u_code_size (
      .code     (s_code_value),
      .format   (zfmt_reg[s_code_tag]),
      .valid    (unused_code_valid),
      .sectors  (code_sectors),
      .last_beat(unused_code_beat)
  );

  // ===========================================================================
  // Decide-stage view of a tracker
  // ===========================================================================

  // The fill operation finds the first request served, a line operation the
  // second part of its block
  assign d_served = (served_reg[d_trk] && (cmd_entry == own_reg[d_trk])) ||
      (second_served_reg[d_trk] && (cmd_entry == second_reg[d_trk]));

  assign d_trk_info = {
    keep_raw_reg[d_trk],
    keep_mark_reg[d_trk],
    one_reg[d_trk],
    d_served,
    block_reg[d_trk],
    poison_hi_reg[d_trk],
    written_hi_reg[d_trk],
    pair_reg[d_trk],
    d_park_last,
    d_infl,
    d_lne,
    d_na,
    d_err,
    syscoh_reg[d_trk],
    gen_reg[d_trk],
    ~valid_reg[d_trk],
    written_reg[d_trk],
    poison_reg[d_trk],
    dirty_reg[d_trk],
    valid_reg[d_trk],
    d_line[32:12],
    d_line[0],
    way_reg[d_trk]
  };

  // ===========================================================================
  // Memory read
  // ===========================================================================

  assign m_rd_addr = pair_reg[rd_trk] ? {rd_line[32:1], 8'd0} : {rd_line, first_reg[rd_trk], 5'd0};
  assign m_rd_sectors = pair_reg[rd_trk] ? zsect_reg[rd_trk] : {1'b0, count_reg[rd_trk]};

  // ===========================================================================
  // Fill beats
  // ===========================================================================

  wire [3:0] fill_poison_sectors;
  wire       na_chunk_bit;
  wire       na_err_beat;

  thb_l2_trk_fill u_fill (
      .dec_set            (dec_set),
      .dec_way            (way_reg[s_dec_trk][3:1]),
      .dec_fwd            (dec_fwd),
      .dec_one            (one_reg[s_dec_trk]),
      .dec_fetch_hi       (way_reg[s_dec_trk][0]),
      .dec_own            (dec_entry),
      .fill_fetch         (~valid_reg[fill_trk]),
      .fill_hi            (fill_hi),
      .fill_na            (fill_na),
      .fill_own           (own_reg[fill_trk]),
      .fill_pair          (pair_reg[fill_trk]),
      .fill_set           (fill_set),
      .fill_slot          (slot_reg[fill_trk]),
      .fill_trk           (fill_trk),
      .fill_way           (way_reg[fill_trk]),
      .fill_zclear        (zclear_reg[fill_trk]),
      .fill_zcode         (zcode_reg[fill_trk]),
      .fill_zfmt          (zfmt_reg[fill_trk]),
      .m_block_ready      (m_block_ready),
      .m_fw_ready         (m_fw_ready),
      .m_na_ready         (m_na_ready),
      .na_left            (need_reg[fill_trk] & ~sent_reg[fill_trk]),
      .nodata_hi          (nodata_hi),
      .nodata_trk         (nodata_trk),
      .nodata_valid       (nodata_valid),
      .nodata_zclear      (zclear_reg[nodata_trk]),
      .nodata_zcode       (zcode_reg[nodata_trk]),
      .nodata_zfmt        (zfmt_reg[nodata_trk]),
      .s_dec_data         (s_dec_data),
      .s_dec_index        (s_dec_index),
      .s_dec_last         (s_dec_last),
      .s_dec_poison       (s_dec_poison),
      .s_dec_sectors      (s_dec_sectors),
      .s_dec_trk          (s_dec_trk),
      .s_dec_valid        (s_dec_valid),
      .s_fill_chunk       (s_fill_chunk),
      .s_fill_data        (s_fill_data),
      .s_fill_err         (s_fill_err),
      .s_fill_last        (s_fill_last),
      .s_fill_poison      (s_fill_poison),
      .s_fill_sector_valid(s_fill_sector_valid),
      .s_fill_valid       (s_fill_valid),
      .fill_done_here     (fill_done_here),
      .fill_poison_sectors(fill_poison_sectors),
      .fill_take          (fill_take),
      .m_block_data       (m_block_data),
      .m_block_valid      (m_block_valid),
      .m_free_slot        (m_free_slot),
      .m_free_valid       (m_free_valid),
      .m_fw_block         (m_fw_block),
      .m_fw_data          (m_fw_data),
      .m_fw_valid         (m_fw_valid),
      .m_fwd_chunk        (m_fwd_chunk),
      .m_fwd_data         (m_fwd_data),
      .m_fwd_entry        (m_fwd_entry),
      .m_fwd_err          (m_fwd_err),
      .m_fwd_ready        (m_fwd_ready),
      .m_fwd_sectors      (m_fwd_sectors),
      .m_fwd_valid        (m_fwd_valid),
      .m_na_chunk         (m_na_chunk),
      .m_na_data          (m_na_data),
      .m_na_entry         (m_na_entry),
      .m_na_err           (m_na_err),
      .m_na_valid         (m_na_valid),
      .m_zwr_beat         (m_zwr_beat),
      .m_zwr_poison       (m_zwr_poison),
      .m_zwr_slot         (m_zwr_slot),
      .m_zwr_valid        (m_zwr_valid),
      .na_chunk_bit       (na_chunk_bit),
      .na_err_beat        (na_err_beat),
      .nodata_push        (nodata_push),
      .s_dec_ready        (s_dec_ready),
      .s_fill_ready       (s_fill_ready)
  );

  // ===========================================================================
  // Field updates
  // ===========================================================================

  // Code arrival and the write-back wait on the other line of a pair
  always @(posedge clk) begin : pair_waits
    integer t;

    if (!rst_n) begin
      zok_reg      <= {TRKS{1'b0}};
      code_err_reg <= {TRKS{1'b0}};
      wwait2_reg   <= {TRKS{1'b0}};
    end else begin
      for (t = 0; t < TRKS; t = t + 1) begin
        if (cmd_alloc && (alloc_trk == t[TRK_W-1:0])) begin
          zok_reg[t]      <= 1'b0;
          code_err_reg[t] <= 1'b0;
        end else if (s_code_valid && (s_code_tag == t[TRK_W-1:0])) begin
          zok_reg[t]      <= 1'b1;
          code_err_reg[t] <= s_code_err;
        end
        if (is_sibr[t]) begin
          wwait2_reg[t] <= sib_hit && !(mem_wdone_valid && (mem_wdone_id == sib_id));
        end else if (sib_wdone[t]) begin
          wwait2_reg[t] <= 1'b0;
        end
      end
    end
  end

  // A pair fill whose first request is a client's may answer it from the
  // decoded beats. The fill operation then skips the array read. The second
  // part of a 256-byte read takes the beats of the other line when it is the
  // first request to join the list after the first part, and joined before
  // any beat of that line left the decoder. Its line operation then skips
  // the array read too. A request that joined in between is ordered ahead of
  // the second part and may have written the block.
  wire alloc_fwd_ok;
  wire dec_other_beat;
  wire join_second;

  assign alloc_fwd_ok = cmd_alloc && cmd_alloc_info[`THB_TA_PAIR] &&
      !cmd_alloc_info[`THB_TA_BLOCK] && !cmd_alloc_info[`THB_TA_NA];

  assign dec_own_line = (s_dec_index[1] == dec_hi);
  assign dec_other_beat = s_dec_valid && !dec_own_line;
  assign dec_fwd = dec_own_line ? fwd_ok_reg[s_dec_trk] : second_ok_reg[s_dec_trk];
  assign dec_entry = dec_own_line ? own_reg[s_dec_trk] : second_reg[s_dec_trk];
  assign m_fwd_second = !dec_own_line;
  assign fwd_second_taken = fwd_taken && !dec_own_line;

  // Joins are registered and matched against the tracker a cycle later, off
  // the decide-stage path
  reg              join_reg;
  reg [ TRK_W-1:0] join_trk_reg;
  reg [WAIT_W-1:0] join_entry_reg;
  reg [WAIT_W-1:0] join_primary_reg;
  reg [       1:0] joins_reg        [0:TRKS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      join_reg <= 1'b0;
    end else begin
      join_reg <= cmd_join;
    end
  end

  always @(posedge clk) begin
    join_trk_reg     <= cmd_trk2;
    join_entry_reg   <= cmd_entry;
    join_primary_reg <= d_primary;
  end

  // A refetch of one line keeps the other line, so its decoded beats answer
  // nothing
  assign join_second = join_reg && (joins_reg[join_trk_reg] == 2'd1) &&
      fwd_ok_reg[join_trk_reg] && !one_reg[join_trk_reg] && !other_started_reg[join_trk_reg] &&
      !(dec_other_beat && (s_dec_trk == join_trk_reg)) &&
      (join_primary_reg == own_reg[join_trk_reg]) && (join_entry_reg != own_reg[join_trk_reg]);

  always @(posedge clk) begin : forward_state
    integer t;

    if (!rst_n) begin
      fwd_ok_reg        <= {TRKS{1'b0}};
      served_reg        <= {TRKS{1'b0}};
      second_ok_reg     <= {TRKS{1'b0}};
      second_served_reg <= {TRKS{1'b0}};
      other_started_reg <= {TRKS{1'b0}};
      for (t = 0; t < TRKS; t = t + 1) begin
        joins_reg[t] <= 2'd0;
      end
    end else begin
      for (t = 0; t < TRKS; t = t + 1) begin
        if ((cmd_alloc && (alloc_trk == t[TRK_W-1:0])) ||
            (cmd_reuse && (cmd_trk == t[TRK_W-1:0]))) begin
          fwd_ok_reg[t]        <= alloc_fwd_ok;
          served_reg[t]        <= 1'b0;
          second_ok_reg[t]     <= 1'b0;
          second_served_reg[t] <= 1'b0;
          other_started_reg[t] <= 1'b0;
          joins_reg[t]         <= 2'd0;
        end else begin
          if (cmd_join && (cmd_trk2 == t[TRK_W-1:0]) && (joins_reg[t] != 2'd2)) begin
            joins_reg[t] <= joins_reg[t] + 2'd1;
          end

          // A join that reuses the wait entry of a served part comes from a
          // new request, because that entry is freed only once its part is
          // done. Its line operation must read the array.
          if (cmd_join && (cmd_trk2 == t[TRK_W-1:0]) && (cmd_entry == own_reg[t])) begin
            served_reg[t] <= 1'b0;
          end
          if (cmd_join && (cmd_trk2 == t[TRK_W-1:0]) && (cmd_entry == second_reg[t])) begin
            second_served_reg[t] <= 1'b0;
          end
          if (fwd_taken && (s_dec_trk == t[TRK_W-1:0])) begin
            if (dec_own_line) begin
              served_reg[t] <= 1'b1;
            end else begin
              second_served_reg[t] <= 1'b1;
            end
          end
          if (dec_other_beat && (s_dec_trk == t[TRK_W-1:0])) begin
            other_started_reg[t] <= 1'b1;
          end
          if (join_second && (join_trk_reg == t[TRK_W-1:0])) begin
            second_ok_reg[t] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (join_second) begin
      second_reg[join_trk_reg] <= join_entry_reg;
    end
  end

  wire [3:0] alloc_valid_copy;
  wire [3:0] alloc_poison_copy;
  wire       alloc_one;
  wire       alloc_fetch_hi;
  wire       dec_keeps;

  assign alloc_valid_copy = cmd_alloc_info[`THB_TA_VALID_MSB:`THB_TA_VALID_LSB];

  // Poison of a sector that is not valid is stale and would outlive a refetch
  assign alloc_poison_copy = cmd_alloc_info[`THB_TA_POISON_MSB:`THB_TA_POISON_LSB] &
      alloc_valid_copy;

  // A refetched line of a pair starts clean, the other line keeps its poison
  assign alloc_one = cmd_alloc_info[`THB_TA_ONE];
  assign alloc_fetch_hi = cmd_alloc_info[`THB_TA_WAY_LSB];

  // Nor does it take poison from the beats of the other line
  assign dec_keeps = one_reg[s_dec_trk] && (s_dec_index[1] != way_reg[s_dec_trk][0]);

  // Poison of each line
  // A whole-sector write reaches the data array after every fill and decoded
  // beat of its line, so its clear is applied after their poison. The
  // checker asserts that the two never meet in one cycle.
  reg [3:0] poison_next   [0:TRKS-1];
  reg [3:0] poison_hi_next[0:TRKS-1];
  reg [3:0] dec_poison;

  always @(*) begin : poison_update
    integer t;

    dec_poison = {2'b00, s_dec_sectors} << {s_dec_index[0], 1'b0};
    for (t = 0; t < TRKS; t = t + 1) begin
      poison_next[t]    = poison_reg[t];
      poison_hi_next[t] = poison_hi_reg[t];

      // A block that fails its checks is installed poisoned
      if (s_dec_valid && s_dec_ready && (s_dec_trk == t[TRK_W-1:0]) && !dec_keeps) begin
        if (s_dec_poison) begin
          poison_next[t]    = (one_reg[t] && s_dec_index[1]) ? poison_next[t] : 4'hF;
          poison_hi_next[t] = (one_reg[t] && !s_dec_index[1]) ? poison_hi_next[t] : 4'hF;
        end else if (s_dec_index[1]) begin
          poison_hi_next[t] = poison_hi_next[t] | dec_poison;
        end else begin
          poison_next[t] = poison_next[t] | dec_poison;
        end
      end
      if (fill_take && (fill_trk == t[TRK_W-1:0]) && !fill_na && !pair_reg[fill_trk]) begin
        poison_next[t] = poison_next[t] | fill_poison_sectors;
      end

      // Whole-sector write, in the addressed line of a pair
      if (cmd_trk == t[TRK_W-1:0]) begin
        if (pair_reg[t] && cmd_hi) begin
          poison_hi_next[t] = poison_hi_next[t] & ~cmd_clean_poison;
        end else begin
          poison_next[t] = poison_next[t] & ~cmd_clean_poison;
        end
      end

      if (cmd_alloc && (alloc_trk == t[TRK_W-1:0])) begin
        poison_next[t]    = (alloc_one && !alloc_fetch_hi) ? 4'd0 : alloc_poison_copy;
        poison_hi_next[t] = (alloc_one && alloc_fetch_hi) ? 4'd0 : alloc_poison_copy;
      end
    end
  end

  // Pair marks, reset because the fill-ready output reads them
  always @(posedge clk) begin : tracker_pair_marks
    integer t;

    for (t = 0; t < TRKS; t = t + 1) begin
      if (!rst_n) begin
        pair_reg[t] <= 1'b0;
      end else if (cmd_alloc && (alloc_trk == t[TRK_W-1:0])) begin
        pair_reg[t] <= cmd_alloc_info[`THB_TA_PAIR];
      end
    end
  end

  // Fields without reset, written before use
  always @(posedge clk) begin : tracker_fields
    integer t;

    for (t = 0; t < TRKS; t = t + 1) begin
      if ((cmd_alloc && (alloc_trk == t[TRK_W-1:0])) || (cmd_reuse && (cmd_trk == t[TRK_W-1:0]))) begin
        first_reg[t] <= cmd_alloc_info[`THB_TA_FIRST_MSB:`THB_TA_FIRST_LSB];
        count_reg[t] <= cmd_alloc_info[`THB_TA_COUNT_MSB:`THB_TA_COUNT_LSB];
        own_reg[t] <= cmd_alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB];
        sent_reg[t] <= 2'b00;
        need_reg[t]  <= (cmd_alloc_info[`THB_TA_COUNT_MSB:`THB_TA_COUNT_LSB] > 3'd2) ? 2'b11 :
            (cmd_alloc_info[`THB_TA_FIRST_LSB+1] ? 2'b10 : 2'b01);
      end
      if (cmd_alloc && (alloc_trk == t[TRK_W-1:0])) begin
        way_reg[t]        <= cmd_alloc_info[`THB_TA_WAY_MSB:`THB_TA_WAY_LSB];
        gen_reg[t]        <= cmd_alloc_info[`THB_TA_GEN];
        syscoh_reg[t]     <= cmd_alloc_info[`THB_TA_SYSCOH];
        valid_reg[t]      <= alloc_valid_copy;
        dirty_reg[t]      <= cmd_alloc_info[`THB_TA_DIRTY_MSB:`THB_TA_DIRTY_LSB];
        written_reg[t]    <= 4'd0;
        written_hi_reg[t] <= 4'd0;
        block_reg[t]      <= cmd_alloc_info[`THB_TA_BLOCK];
        one_reg[t]        <= alloc_one;
        keep_mark_reg[t]  <= cmd_alloc_info[`THB_TA_KEEP_WRITTEN];
        keep_raw_reg[t]   <= cmd_alloc_info[`THB_TA_KEEP_RAW];
        zfmt_reg[t]       <= cmd_alloc_info[`THB_TA_FMT_MSB:`THB_TA_FMT_LSB];
        zclear_reg[t]     <= cmd_alloc_info[`THB_TA_CLEAR_MSB:`THB_TA_CLEAR_LSB];
      end
      // A stale fill counts as one of the older generation, so it installs
      // nothing and a generation flip waits for it
      if (cmd_stale && (cmd_trk2 == t[TRK_W-1:0])) begin
        gen_reg[t] <= !cur_gen;
      end
      if (cmd_written && (cmd_trk == t[TRK_W-1:0])) begin
        if (pair_reg[t] && cmd_hi) begin
          written_hi_reg[t] <= written_hi_reg[t] | cmd_sectors;
        end else begin
          written_reg[t] <= written_reg[t] | cmd_sectors;
        end
      end
      if (is_sibr[t]) begin
        wbb2_reg[t] <= sib_id;
      end
      if (s_code_valid && (s_code_tag == t[TRK_W-1:0])) begin
        zcode_reg[t] <= s_code_value;
        zsect_reg[t] <= code_sectors;
      end
      if (slot_grant && (slot_trk == t[TRK_W-1:0])) begin
        slot_reg[t] <= slot_id;
      end
      poison_reg[t]    <= poison_next[t];
      poison_hi_reg[t] <= poison_hi_next[t];
      if (fill_take && (fill_trk == t[TRK_W-1:0]) && fill_na) begin
        if (m_na_valid) begin
          sent_reg[t] <= sent_reg[t] | (na_chunk_bit ? 2'b10 : 2'b01);
        end
      end
      if (s_fill_valid && (fill_trk == t[TRK_W-1:0]) && fill_na && na_err_beat && m_na_ready) begin
        sent_reg[t] <= sent_reg[t] | (na_chunk_bit ? 2'b10 : 2'b01);
      end
    end
  end

  wire unused_ok;
  assign unused_ok = &{
    1'b0, cmd_alloc_info, d_line[11:1], alloc_valid_copy, unused_code_valid, unused_code_beat
  };

endmodule
