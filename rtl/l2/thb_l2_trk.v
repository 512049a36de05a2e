// =============================================================================
// thb_l2_trk.v
// L2 slice trackers, wait and park lists, memory reads
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk #(
    parameter TRACKERS = `THB_L2_TRACKERS
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Wait entries at admission
    input  wire                       alloc0,
    input  wire                       alloc1,
    input  wire [      `THB_WD_W-1:0] alloc_desc0,
    input  wire [      `THB_WD_W-1:0] alloc_desc1,
    input  wire [                2:0] alloc_left,
    output wire [ `THB_L2_WAIT_W-1:0] wait_free0,
    output wire [ `THB_L2_WAIT_W-1:0] wait_free1,
    output wire [   `THB_L2_WAIT_W:0] wait_free_count,
    input  wire                       land_valid,
    input  wire [ `THB_L2_WAIT_W-1:0] land_entry,
    input  wire                       land_slot,
    input  wire [                1:0] land_touched,
    input  wire [                1:0] land_full,
    input  wire                       land_part_last,
    input  wire [ `THB_L2_WAIT_W-1:0] in_entry,
    output wire                       in_entry_ready,
    input  wire [ `THB_L2_WAIT_W-1:0] in_pair_entry,
    output wire                       in_pair_ready,
    output wire                       in_pair_full,
    // Sources of the tag pipeline
    output wire                       fill_cand_valid,
    output wire [  `THB_L2_TRK_W-1:0] fill_cand_trk,
    output wire [ `THB_L2_WAIT_W-1:0] fill_cand_entry,
    output wire [  `THB_L2_SET_W-1:0] fill_cand_set,
    output wire                       fill_cand_none,
    output wire                       line_cand_valid,
    output wire [  `THB_L2_TRK_W-1:0] line_cand_trk,
    output wire [ `THB_L2_WAIT_W-1:0] line_cand_entry,
    output wire [  `THB_L2_SET_W-1:0] line_cand_set,
    output wire                       line_cand_na,
    output wire                       park_cand_valid,
    output wire [  `THB_L2_TRK_W-1:0] park_cand_trk,
    output wire [ `THB_L2_WAIT_W-1:0] park_cand_entry,
    output wire [  `THB_L2_SET_W-1:0] park_cand_set,
    input  wire                       grant_fill,
    input  wire                       grant_line,
    input  wire                       grant_park,
    input  wire [  `THB_L2_TRK_W-1:0] grant_trk,
    // Lookups
    input  wire [ `THB_L2_WAIT_W-1:0] c_entry,
    output wire [      `THB_WD_W-1:0] c_desc,
    output wire [                3:0] c_touched,
    output wire [                3:0] c_full,
    output wire                       c_wbb_valid,
    output wire [  `THB_L2_WBB_W-1:0] c_wbb_id,
    output wire                       c_deferred,
    output wire                       c_deferred_epoch,
    input  wire [  `THB_L2_TRK_W-1:0] d_trk,
    output wire [      `THB_TI_W-1:0] d_trk_info,
    input  wire [ `THB_L2_WAIT_W-1:0] d_primary,
    output wire [                2:0] d_left,
    // Decide commands
    input  wire                       cmd_alloc,
    input  wire                       cmd_reuse,
    input  wire [      `THB_TA_W-1:0] cmd_alloc_info,
    input  wire                       cmd_join,
    input  wire                       cmd_park,
    input  wire                       cmd_park_pop,
    input  wire                       cmd_park_move,
    input  wire                       cmd_line_done,
    input  wire                       cmd_inflight_dec,
    input  wire                       cmd_written,
    input  wire [                3:0] cmd_clean_poison,
    input  wire                       cmd_stale,
    input  wire [       TRACKERS-1:0] rd_block,
    input  wire                       cmd_hi,
    input  wire [  `THB_L2_TRK_W-1:0] cmd_trk,
    input  wire [  `THB_L2_TRK_W-1:0] cmd_trk2,
    input  wire [ `THB_L2_WAIT_W-1:0] cmd_entry,
    input  wire [                3:0] cmd_sectors,
    input  wire                       cmd_set_wbb,
    input  wire [  `THB_L2_WBB_W-1:0] cmd_wbb_id,
    input  wire                       cmd_defer,
    input  wire                       defer_epoch,
    input  wire                       cmd_part_done,
    input  wire                       cmd_own_done,
    output wire [  `THB_L2_TRK_W-1:0] free_trk,
    output wire [    `THB_L2_TRK_W:0] trk_free_count,
    input  wire                       cur_gen,
    output wire [                1:0] gen_live,
    output wire                       pair_live,
    output wire                       park_empty,
    output wire                       na_done_valid,
    output wire [  `THB_L2_TRK_W-1:0] na_done_trk,
    // Data engine
    input  wire                       start_valid,
    input  wire [  `THB_L2_TRK_W-1:0] start_trk,
    input  wire                       fill_done_valid,
    input  wire [  `THB_L2_TRK_W-1:0] fill_done_trk,
    input  wire                       wdone_valid,
    input  wire [ `THB_L2_WAIT_W-1:0] wdone_entry,
    output wire                       m_fw_valid,
    input  wire                       m_fw_ready,
    output wire [      `THB_FW_W-1:0] m_fw_data,
    // Memory reads
    output wire                       m_rd_valid,
    input  wire                       m_rd_ready,
    output wire [    `THB_ADDR_W-1:0] m_rd_addr,
    output wire [                3:0] m_rd_sectors,
    output wire [                7:0] m_rd_tag,
    input  wire                       s_fill_valid,
    output wire                       s_fill_ready,
    input  wire [    `THB_BEAT_W-1:0] s_fill_data,
    input  wire [                1:0] s_fill_chunk,
    input  wire [                1:0] s_fill_sector_valid,
    input  wire [                7:0] s_fill_tag,
    input  wire                       s_fill_last,
    input  wire                       s_fill_err,
    input  wire [  `THB_POISON_W-1:0] s_fill_poison,
    // Code reads of pair trackers
    input  wire                       s_code_valid,
    input  wire [`THB_META_TAG_W-1:0] s_code_tag,
    input  wire [   `THB_ZCODE_W-1:0] s_code_value,
    // Payload staging and decoded beats
    output wire                       m_slot_valid,
    input  wire                       slot_grant,
    input  wire [`THB_L2_ZSLOT_W-1:0] slot_id,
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
    input  wire                       mem_wdone_valid,
    input  wire [  `THB_L2_WBB_W-1:0] mem_wdone_id,
    // Write-back match of the other line of a pair
    output wire                       m_sib_valid,
    output wire [               32:0] m_sib_line,
    input  wire                       sib_grant,
    input  wire                       sib_hit,
    input  wire [  `THB_L2_WBB_W-1:0] sib_id,
    // Non-allocating read beats
    output wire                       m_na_valid,
    input  wire                       m_na_ready,
    output wire [ `THB_L2_WAIT_W-1:0] m_na_entry,
    output wire [                1:0] m_na_chunk,
    output wire [    `THB_BEAT_W-1:0] m_na_data,
    output wire                       m_na_err,
    // Response side of the pool
    input  wire [ `THB_L2_WAIT_W-1:0] rsp_entry,
    output wire [      `THB_WD_W-1:0] rsp_desc,
    output wire [                2:0] rsp_left,
    input  wire                       beat_done_valid,
    input  wire [ `THB_L2_WAIT_W-1:0] beat_done_entry
);

  localparam TRKS = `THB_L2_TRACKERS;
  localparam TRK_W = `THB_L2_TRK_W;
  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam WBB_W = `THB_L2_WBB_W;
  localparam SLOT_W = `THB_L2_ZSLOT_W;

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

  // ===========================================================================
  // Tracker state
  // ===========================================================================

  reg  [       3:0] state_reg     [0:TRKS-1];
  reg  [      32:0] line_reg      [0:TRKS-1];
  reg  [       3:0] way_reg       [0:TRKS-1];
  reg  [       1:0] first_reg     [0:TRKS-1];
  reg  [       2:0] count_reg     [0:TRKS-1];
  reg  [       3:0] valid_reg     [0:TRKS-1];
  reg  [       3:0] dirty_reg     [0:TRKS-1];
  reg  [       3:0] poison_reg    [0:TRKS-1];
  reg  [       3:0] poison_hi_reg [0:TRKS-1];
  reg  [       3:0] written_reg   [0:TRKS-1];
  reg  [       3:0] written_hi_reg[0:TRKS-1];
  reg  [ WBB_W-1:0] wbb2_reg      [0:TRKS-1];
  reg  [       3:0] zcode_reg     [0:TRKS-1];
  reg  [       3:0] zsect_reg     [0:TRKS-1];
  reg  [       1:0] zfmt_reg      [0:TRKS-1];
  reg  [      31:0] zclear_reg    [0:TRKS-1];
  reg  [SLOT_W-1:0] slot_reg      [0:TRKS-1];
  reg  [ WBB_W-1:0] wbb_reg       [0:TRKS-1];
  reg  [WAIT_W-1:0] own_reg       [0:TRKS-1];
  reg  [       1:0] need_reg      [0:TRKS-1];
  reg  [       1:0] sent_reg      [0:TRKS-1];
  reg  [WAIT_W-1:0] lhead_reg     [0:TRKS-1];
  reg  [WAIT_W-1:0] ltail_reg     [0:TRKS-1];
  reg  [WAIT_W-1:0] phead_reg     [0:TRKS-1];
  reg  [WAIT_W-1:0] ptail_reg     [0:TRKS-1];
  reg  [       2:0] infl_reg      [0:TRKS-1];
  reg  [  TRKS-1:0] na_reg;
  reg  [  TRKS-1:0] gen_reg;
  reg  [  TRKS-1:0] syscoh_reg;
  reg  [  TRKS-1:0] err_reg;
  reg  [  TRKS-1:0] wwait_reg;
  reg  [  TRKS-1:0] wwait2_reg;
  reg  [  TRKS-1:0] pair_reg;
  reg  [  TRKS-1:0] zok_reg;
  reg  [  TRKS-1:0] lne_reg;
  reg  [  TRKS-1:0] pne_reg;
  reg  [  TRKS-1:0] pinfl_reg;
  reg  [  TRKS-1:0] block_reg;

  // ===========================================================================
  // Wait-entry pool
  // ===========================================================================

  wire              next_we;
  wire [WAIT_W-1:0] next_at;
  wire [WAIT_W-1:0] line_pop_next;
  wire [WAIT_W-1:0] park_pop_next;

  thb_l2_trk_pool u_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .wait_free0      (wait_free0),
      .wait_free1      (wait_free1),
      .wait_free_count (wait_free_count),
      .alloc0          (alloc0),
      .alloc1          (alloc1),
      .alloc_desc0     (alloc_desc0),
      .alloc_desc1     (alloc_desc1),
      .alloc_left      (alloc_left),
      .land_valid      (land_valid),
      .land_entry      (land_entry),
      .land_slot       (land_slot),
      .land_touched    (land_touched),
      .land_full       (land_full),
      .land_part_last  (land_part_last),
      .in_entry        (in_entry),
      .in_entry_ready  (in_entry_ready),
      .in_pair_entry   (in_pair_entry),
      .in_pair_ready   (in_pair_ready),
      .in_pair_full    (in_pair_full),
      .c_entry         (c_entry),
      .c_desc          (c_desc),
      .c_touched       (c_touched),
      .c_full          (c_full),
      .c_wbb_valid     (c_wbb_valid),
      .c_wbb_id        (c_wbb_id),
      .c_deferred      (c_deferred),
      .c_deferred_epoch(c_deferred_epoch),
      .d_primary       (d_primary),
      .d_left          (d_left),
      .rsp_entry       (rsp_entry),
      .rsp_desc        (rsp_desc),
      .rsp_left        (rsp_left),
      .set_wbb         (cmd_set_wbb),
      .defer           (cmd_defer),
      .defer_epoch     (defer_epoch),
      .d_entry         (cmd_entry),
      .set_wbb_id      (cmd_wbb_id),
      .part_done       (cmd_part_done),
      .own_done        (cmd_own_done),
      .beat_done       (beat_done_valid),
      .beat_done_entry (beat_done_entry),
      .wdone           (wdone_valid),
      .wdone_entry     (wdone_entry),
      .next_we         (next_we),
      .next_at         (next_at),
      .next_value      (cmd_entry),
      .next_rd0_at     (lhead_reg[grant_trk]),
      .next_rd0        (line_pop_next),
      .next_rd1_at     (phead_reg[cmd_trk]),
      .next_rd1        (park_pop_next)
  );

  // One append a cycle, at the tail of a non-empty list
  assign next_we = (cmd_join && lne_reg[cmd_trk2]) || (cmd_park && pne_reg[cmd_trk2]);
  assign next_at = cmd_join ? ltail_reg[cmd_trk2] : ptail_reg[cmd_trk2];

  // ===========================================================================
  // Per-tracker flags
  // ===========================================================================

  wire [TRKS-1:0] is_free;
  wire [TRKS-1:0] is_filled;
  wire [TRKS-1:0] can_line;
  wire [TRKS-1:0] can_park;
  wire [TRKS-1:0] is_rdq;
  wire [TRKS-1:0] is_sib;
  wire [TRKS-1:0] is_slot;
  wire [TRKS-1:0] is_nodata;
  wire [TRKS-1:0] live_gen0;
  wire [TRKS-1:0] live_gen1;
  wire [TRKS-1:0] holds_line;

  genvar g;
  generate
    for (g = 0; g < TRKS; g = g + 1) begin : gen_flags
      assign is_free[g] = (state_reg[g] == ST_FREE);
      assign is_filled[g] = (state_reg[g] == ST_FILLED);
      assign is_rdq[g] = (state_reg[g] == ST_RDQ);
      assign is_sib[g] = (state_reg[g] == ST_SIB);
      assign is_slot[g] = (state_reg[g] == ST_SLOT) ||
          ((state_reg[g] == ST_CODE) && zok_reg[g] && (zsect_reg[g] != 4'd0));
      assign is_nodata[g] = (state_reg[g] == ST_NODATA);
      assign can_line[g] = (state_reg[g] == ST_DRAIN) && lne_reg[g] &&
          (na_reg[g] ? (infl_reg[g] == 3'd0) : (infl_reg[g] < 3'd4));
      assign can_park[g] = (state_reg[g] == ST_PARKING) && pne_reg[g] && !pinfl_reg[g];
      assign holds_line[g] = !is_free[g] && (state_reg[g] != ST_PARKING) && !na_reg[g];
      assign live_gen0[g] = holds_line[g] && syscoh_reg[g] && !gen_reg[g];
      assign live_gen1[g] = holds_line[g] && syscoh_reg[g] && gen_reg[g];
    end
  endgenerate

  assign gen_live  = {|live_gen1, |live_gen0};
  assign pair_live = |(pair_reg & ~is_free);

  // Pair trackers match the other line's write-backs before reading
  wire [TRK_W-1:0] sib_trk;

  thb_prio_enc #(
      .N(TRKS)
  ) u_sib_pick (
      .in   (is_sib),
      .index(sib_trk),
      .found(m_sib_valid)
  );

  assign m_sib_line = {line_reg[sib_trk][32:1], !line_reg[sib_trk][0]};

  // Pair trackers take a staging slot, or go straight to the decoder when the
  // code needs no payload
  wire [TRK_W-1:0] slot_trk;
  wire [TRK_W-1:0] nodata_trk;
  wire             nodata_valid;
  wire             nodata_push;

  thb_prio_enc #(
      .N(TRKS)
  ) u_slot_pick (
      .in   (is_slot),
      .index(slot_trk),
      .found(m_slot_valid)
  );

  thb_prio_enc #(
      .N(TRKS)
  ) u_nodata_pick (
      .in   (is_nodata),
      .index(nodata_trk),
      .found(nodata_valid)
  );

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

  // Free trackers
  wire free_found;
  reg [TRK_W:0] free_count;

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

  assign trk_free_count = free_count;

  // ===========================================================================
  // Sources for the tag pipeline
  // ===========================================================================

  wire line_found;
  wire park_found;

  thb_prio_enc #(
      .N(TRKS)
  ) u_fill_pick (
      .in   (is_filled),
      .index(fill_cand_trk),
      .found(fill_cand_valid)
  );

  thb_prio_enc #(
      .N(TRKS)
  ) u_line_pick (
      .in   (can_line),
      .index(line_cand_trk),
      .found(line_found)
  );

  thb_prio_enc #(
      .N(TRKS)
  ) u_park_pick (
      .in   (can_park),
      .index(park_cand_trk),
      .found(park_found)
  );

  assign fill_cand_entry = lhead_reg[fill_cand_trk];
  assign fill_cand_set = line_reg[fill_cand_trk][11:3];

  // A block fetched by maintenance with no request waiting finishes alone
  assign fill_cand_none = !lne_reg[fill_cand_trk];

  // No request is parked, and none is being replayed from a park list
  assign park_empty = (pne_reg == {TRKS{1'b0}});
  assign line_cand_valid = line_found;
  assign line_cand_entry = lhead_reg[line_cand_trk];
  assign line_cand_set = line_reg[line_cand_trk][11:3];
  assign line_cand_na = na_reg[line_cand_trk];
  assign park_cand_valid = park_found;
  assign park_cand_entry = phead_reg[park_cand_trk];
  assign park_cand_set = line_reg[park_cand_trk][11:3];

  // ===========================================================================
  // Decide-stage view of a tracker
  // ===========================================================================

  assign d_trk_info = {
    block_reg[d_trk],
    poison_hi_reg[d_trk],
    written_hi_reg[d_trk],
    pair_reg[d_trk],
    pne_reg[d_trk] && (phead_reg[d_trk] == ptail_reg[d_trk]),
    infl_reg[d_trk],
    lne_reg[d_trk],
    na_reg[d_trk],
    err_reg[d_trk],
    syscoh_reg[d_trk],
    gen_reg[d_trk],
    ~valid_reg[d_trk],
    written_reg[d_trk],
    poison_reg[d_trk],
    dirty_reg[d_trk],
    valid_reg[d_trk],
    line_reg[d_trk][32:12],
    line_reg[d_trk][0],
    way_reg[d_trk]
  };

  // ===========================================================================
  // Memory read issue
  // ===========================================================================

  wire [TRK_W-1:0] rd_pick;
  wire             rd_found;
  reg              rd_hold_reg;
  reg  [TRK_W-1:0] rd_hold_trk_reg;
  wire [TRK_W-1:0] rd_trk;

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

  assign rd_trk = rd_hold_reg ? rd_hold_trk_reg : rd_pick;
  assign m_rd_valid = rd_hold_reg || rd_found;
  assign m_rd_addr    = pair_reg[rd_trk] ? {line_reg[rd_trk][32:1], 8'd0} :
      {line_reg[rd_trk], first_reg[rd_trk], 5'd0};
  assign m_rd_sectors = pair_reg[rd_trk] ? zsect_reg[rd_trk] : {1'b0, count_reg[rd_trk]};
  assign m_rd_tag = {1'b0, rd_trk};

  // ===========================================================================
  // Fill beats
  // ===========================================================================

  wire [ TRK_W-1:0] fill_trk;
  wire              fill_na;
  wire [       3:0] fill_fetch;
  wire              fill_pair;
  wire [       1:0] na_left;
  wire [       2:0] dec_way;
  wire [       8:0] dec_set;
  wire [       3:0] fill_way;
  wire [       8:0] fill_set;
  wire              fill_hi;
  wire [      31:0] fill_zclear;
  wire [       1:0] fill_zfmt;
  wire [       3:0] fill_zcode;
  wire [SLOT_W-1:0] fill_slot;
  wire [WAIT_W-1:0] fill_own;
  wire              nodata_hi;
  wire [      31:0] nodata_zclear;
  wire [       1:0] nodata_zfmt;
  wire [       3:0] nodata_zcode;

  // Fields of the filled, decoded and no-data trackers
  assign fill_trk = s_fill_tag[TRK_W-1:0];
  assign fill_na = na_reg[fill_trk];
  assign fill_fetch = ~valid_reg[fill_trk];
  assign fill_pair = pair_reg[fill_trk];
  assign na_left = need_reg[fill_trk] & ~sent_reg[fill_trk];
  assign dec_way = way_reg[s_dec_trk][3:1];
  assign dec_set = line_reg[s_dec_trk][11:3];
  assign fill_way = way_reg[fill_trk];
  assign fill_set = line_reg[fill_trk][11:3];
  assign fill_hi = line_reg[fill_trk][0];
  assign fill_zclear = zclear_reg[fill_trk];
  assign fill_zfmt = zfmt_reg[fill_trk];
  assign fill_zcode = zcode_reg[fill_trk];
  assign fill_slot = slot_reg[fill_trk];
  assign fill_own = own_reg[fill_trk];
  assign nodata_hi = line_reg[nodata_trk][0];
  assign nodata_zclear = zclear_reg[nodata_trk];
  assign nodata_zfmt = zfmt_reg[nodata_trk];
  assign nodata_zcode = zcode_reg[nodata_trk];

  wire fill_done_here;
  wire [3:0] fill_poison_sectors;
  wire fill_take;
  wire na_chunk_bit;
  wire na_err_beat;

  thb_l2_trk_fill u_fill (
      .dec_set(dec_set),
      .dec_way(dec_way),
      .fill_fetch(fill_fetch),
      .fill_hi(fill_hi),
      .fill_na(fill_na),
      .fill_own(fill_own),
      .fill_pair(fill_pair),
      .fill_set(fill_set),
      .fill_slot(fill_slot),
      .fill_trk(fill_trk),
      .fill_way(fill_way),
      .fill_zclear(fill_zclear),
      .fill_zcode(fill_zcode),
      .fill_zfmt(fill_zfmt),
      .m_block_ready(m_block_ready),
      .m_fw_ready(m_fw_ready),
      .m_na_ready(m_na_ready),
      .na_left(na_left),
      .nodata_hi(nodata_hi),
      .nodata_trk(nodata_trk),
      .nodata_valid(nodata_valid),
      .nodata_zclear(nodata_zclear),
      .nodata_zcode(nodata_zcode),
      .nodata_zfmt(nodata_zfmt),
      .s_dec_data(s_dec_data),
      .s_dec_index(s_dec_index),
      .s_dec_last(s_dec_last),
      .s_dec_trk(s_dec_trk),
      .s_dec_valid(s_dec_valid),
      .s_fill_chunk(s_fill_chunk),
      .s_fill_data(s_fill_data),
      .s_fill_err(s_fill_err),
      .s_fill_last(s_fill_last),
      .s_fill_poison(s_fill_poison),
      .s_fill_sector_valid(s_fill_sector_valid),
      .s_fill_valid(s_fill_valid),
      .fill_done_here(fill_done_here),
      .fill_poison_sectors(fill_poison_sectors),
      .fill_take(fill_take),
      .m_block_data(m_block_data),
      .m_block_valid(m_block_valid),
      .m_free_slot(m_free_slot),
      .m_free_valid(m_free_valid),
      .m_fw_data(m_fw_data),
      .m_fw_valid(m_fw_valid),
      .m_na_chunk(m_na_chunk),
      .m_na_data(m_na_data),
      .m_na_entry(m_na_entry),
      .m_na_err(m_na_err),
      .m_na_valid(m_na_valid),
      .m_zwr_beat(m_zwr_beat),
      .m_zwr_poison(m_zwr_poison),
      .m_zwr_slot(m_zwr_slot),
      .m_zwr_valid(m_zwr_valid),
      .na_chunk_bit(na_chunk_bit),
      .na_err_beat(na_err_beat),
      .nodata_push(nodata_push),
      .s_dec_ready(s_dec_ready),
      .s_fill_ready(s_fill_ready)
  );

  // A finished non-allocating read retires unless requests wait on its line
  wire join_now_fill;

  assign join_now_fill = cmd_join && (cmd_trk2 == fill_trk);
  assign na_done_valid = fill_done_here && !lne_reg[fill_trk] && !join_now_fill;
  assign na_done_trk   = fill_trk;

  // ===========================================================================
  // Next state
  // ===========================================================================

  wire [TRK_W-1:0] alloc_trk;
  wire [      3:0] alloc_valid_copy;
  wire [      3:0] alloc_poison_copy;

  assign alloc_trk = free_trk;
  assign alloc_valid_copy = cmd_alloc_info[`THB_TA_VALID_MSB:`THB_TA_VALID_LSB];

  // Poison of a sector that is not valid is stale and would outlive a refetch
  assign alloc_poison_copy = cmd_alloc_info[`THB_TA_POISON_MSB:`THB_TA_POISON_LSB] &
      alloc_valid_copy;

  always @(posedge clk) begin : tracker_state
    integer t;

    if (!rst_n) begin
      for (t = 0; t < TRKS; t = t + 1) begin
        state_reg[t] <= ST_FREE;
        infl_reg[t]  <= 3'd0;
      end
      lne_reg <= {TRKS{1'b0}};
      pne_reg <= {TRKS{1'b0}};
      pinfl_reg <= {TRKS{1'b0}};
      wwait_reg <= {TRKS{1'b0}};
      wwait2_reg <= {TRKS{1'b0}};
      zok_reg <= {TRKS{1'b0}};
      err_reg <= {TRKS{1'b0}};
    end else begin
      for (t = 0; t < TRKS; t = t + 1) begin : per_tracker
        reg line_pop;
        reg line_app;
        reg park_app;
        reg park_pop;
        reg park_in;
        reg park_out;
        reg line_free;
        line_pop  = (grant_fill || grant_line) && (grant_trk == t[TRK_W-1:0]);
        line_app  = cmd_join && (cmd_trk2 == t[TRK_W-1:0]);
        park_app  = cmd_park && (cmd_trk2 == t[TRK_W-1:0]);
        park_pop  = cmd_park_pop && (cmd_trk == t[TRK_W-1:0]);
        park_in   = cmd_park_move && (cmd_trk2 == t[TRK_W-1:0]);
        park_out  = cmd_park_move && (cmd_trk == t[TRK_W-1:0]);
        line_free = 1'b0;

        // ---- Allocation and reuse of a tracker
        if (cmd_alloc && (alloc_trk == t[TRK_W-1:0])) begin
          state_reg[t] <= ST_START;
          infl_reg[t]  <= 3'd0;
          err_reg[t]   <= 1'b0;
          wwait_reg[t] <= cmd_alloc_info[`THB_TA_WAIT];
          lne_reg[t]   <= !cmd_alloc_info[`THB_TA_NA] && !cmd_alloc_info[`THB_TA_BLOCK];
          pne_reg[t]   <= 1'b0;
          pinfl_reg[t] <= 1'b0;
          lhead_reg[t] <= cmd_alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB];
          ltail_reg[t] <= cmd_alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB];
        end else if (cmd_reuse && (cmd_trk == t[TRK_W-1:0])) begin
          state_reg[t] <= ST_START;
          err_reg[t]   <= 1'b0;
          wwait_reg[t] <= cmd_alloc_info[`THB_TA_WAIT];
          if (line_app) begin
            lne_reg[t] <= 1'b1;
          end
          infl_reg[t] <= infl_reg[t] - 3'd1;
        end else begin

          // ---- Line list
          if (line_pop && line_app) begin
            if (lhead_reg[t] == ltail_reg[t]) begin
              lhead_reg[t] <= cmd_entry;
            end else begin
              lhead_reg[t] <= line_pop_next;
            end
            ltail_reg[t] <= cmd_entry;
            lne_reg[t]   <= 1'b1;
          end else if (line_pop) begin
            if (lhead_reg[t] == ltail_reg[t]) begin
              lne_reg[t] <= 1'b0;
            end else begin
              lhead_reg[t] <= line_pop_next;
            end
          end else if (line_app) begin
            if (!lne_reg[t]) begin
              lhead_reg[t] <= cmd_entry;
            end
            ltail_reg[t] <= cmd_entry;
            lne_reg[t]   <= 1'b1;
          end

          // ---- Replays in flight
          infl_reg[t] <= infl_reg[t] + {2'd0, line_pop} -
              {2'd0, cmd_inflight_dec && (cmd_trk == t[TRK_W-1:0])};

          // ---- Park list
          if (park_in) begin
            phead_reg[t] <= phead_reg[cmd_trk];
            ptail_reg[t] <= ptail_reg[cmd_trk];
            pne_reg[t]   <= 1'b1;
          end else if (park_out) begin
            pne_reg[t]   <= 1'b0;
            pinfl_reg[t] <= 1'b0;
            line_free = 1'b1;
          end else if (park_pop) begin
            pinfl_reg[t] <= 1'b0;
            if (phead_reg[t] == ptail_reg[t]) begin
              pne_reg[t] <= 1'b0;
              line_free = (state_reg[t] == ST_PARKING);
            end else begin
              phead_reg[t] <= park_pop_next;
            end
          end else if (park_app) begin
            if (!pne_reg[t]) begin
              phead_reg[t] <= cmd_entry;
            end
            ptail_reg[t] <= cmd_entry;
            pne_reg[t]   <= 1'b1;
          end
          if (grant_park && (grant_trk == t[TRK_W-1:0])) begin
            pinfl_reg[t] <= 1'b1;
          end

          // ---- Line work
          case (state_reg[t])
            ST_START: begin
              if (start_valid && (start_trk == t[TRK_W-1:0])) begin
                if (pair_reg[t]) begin
                  state_reg[t] <= ST_SIB;
                end else begin
                  state_reg[t] <= (wwait_reg[t] && !(mem_wdone_valid && (mem_wdone_id == wbb_reg[t]))) ?
                      ST_WAITW : ST_RDQ;
                end
              end
            end
            ST_SIB: begin
              if (sib_grant && (sib_trk == t[TRK_W-1:0])) begin
                state_reg[t] <= ST_SIBR;
              end
            end
            ST_SIBR: begin
              state_reg[t] <= ST_WAITW;
            end
            ST_WAITW: begin
              if (!wwait_reg[t] && !wwait2_reg[t]) begin
                state_reg[t] <= pair_reg[t] ? ST_CODE : ST_RDQ;
              end
            end
            ST_CODE: begin
              if (zok_reg[t]) begin
                state_reg[t] <= (zsect_reg[t] == 4'd0) ? ST_NODATA :
                    (slot_grant && (slot_trk == t[TRK_W-1:0])) ? ST_RDQ : ST_SLOT;
              end
            end
            ST_SLOT: begin
              if (slot_grant && (slot_trk == t[TRK_W-1:0])) begin
                state_reg[t] <= ST_RDQ;
              end
            end
            ST_NODATA: begin
              if (nodata_push && (nodata_trk == t[TRK_W-1:0])) begin
                state_reg[t] <= ST_FILLQ;
              end
            end
            ST_RDQ: begin
              if (m_rd_ready && (rd_trk == t[TRK_W-1:0])) begin
                state_reg[t] <= ST_READ;
              end
            end
            ST_READ: begin
              if (fill_take && (fill_trk == t[TRK_W-1:0]) && s_fill_last) begin
                if (na_reg[t]) begin
                  if (lne_reg[t] || line_app) begin
                    state_reg[t] <= ST_DRAIN;
                  end else begin
                    line_free = 1'b1;
                  end
                end else begin
                  // A failed pair read skips the decoder
                  state_reg[t] <= (pair_reg[t] && s_fill_err) ? ST_FILLED : ST_FILLQ;
                  err_reg[t]   <= s_fill_err;
                end
              end
            end
            ST_FILLQ: begin
              if (fill_done_valid && (fill_done_trk == t[TRK_W-1:0])) begin
                state_reg[t] <= ST_FILLED;
              end
            end
            ST_FILLED: begin
              if (grant_fill && (grant_trk == t[TRK_W-1:0])) begin
                state_reg[t] <= ST_DRAIN;
              end
            end
            ST_DRAIN: begin
              if (cmd_line_done && (cmd_trk == t[TRK_W-1:0])) begin
                line_free = 1'b1;
              end
            end
            default: ;
          endcase

          // Line work over: park list next, or free
          if (line_free) begin
            if ((pne_reg[t] && !park_pop && !park_out) || park_app) begin
              state_reg[t] <= ST_PARKING;
            end else begin
              state_reg[t] <= ST_FREE;
            end
          end
        end

        // ---- Code of a pair
        if (cmd_alloc && (alloc_trk == t[TRK_W-1:0])) begin
          zok_reg[t] <= 1'b0;
        end else if (s_code_valid && (s_code_tag == t[TRK_W-1:0])) begin
          zok_reg[t] <= 1'b1;
        end

        // ---- Write-back wait
        if (mem_wdone_valid && (mem_wdone_id == wbb_reg[t])) begin
          wwait_reg[t] <= 1'b0;
        end
        if (state_reg[t] == ST_SIBR) begin
          wwait2_reg[t] <= sib_hit && !(mem_wdone_valid && (mem_wdone_id == sib_id));
        end else if (mem_wdone_valid && (mem_wdone_id == wbb2_reg[t])) begin
          wwait2_reg[t] <= 1'b0;
        end
        if ((cmd_alloc && (alloc_trk == t[TRK_W-1:0])) || (cmd_reuse && (cmd_trk == t[TRK_W-1:0]))) begin
          wwait_reg[t] <= cmd_alloc_info[`THB_TA_WAIT] &&
              !(mem_wdone_valid && (mem_wdone_id == cmd_alloc_info[`THB_TA_WBB_MSB:`THB_TA_WBB_LSB]));
        end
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
        wbb_reg[t] <= cmd_alloc_info[`THB_TA_WBB_MSB:`THB_TA_WBB_LSB];
        own_reg[t] <= cmd_alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB];
        sent_reg[t] <= 2'b00;
        need_reg[t]  <= (cmd_alloc_info[`THB_TA_COUNT_MSB:`THB_TA_COUNT_LSB] > 3'd2) ? 2'b11 :
            (cmd_alloc_info[`THB_TA_FIRST_LSB+1] ? 2'b10 : 2'b01);
      end
      if (cmd_alloc && (alloc_trk == t[TRK_W-1:0])) begin
        na_reg[t]         <= cmd_alloc_info[`THB_TA_NA];
        line_reg[t]       <= cmd_alloc_info[`THB_TA_LINE_MSB:`THB_TA_LINE_LSB];
        way_reg[t]        <= cmd_alloc_info[`THB_TA_WAY_MSB:`THB_TA_WAY_LSB];
        gen_reg[t]        <= cmd_alloc_info[`THB_TA_GEN];
        syscoh_reg[t]     <= cmd_alloc_info[`THB_TA_SYSCOH];
        valid_reg[t]      <= alloc_valid_copy;
        dirty_reg[t]      <= cmd_alloc_info[`THB_TA_DIRTY_MSB:`THB_TA_DIRTY_LSB];
        poison_reg[t]     <= alloc_poison_copy;
        poison_hi_reg[t]  <= alloc_poison_copy;
        written_reg[t]    <= 4'd0;
        written_hi_reg[t] <= 4'd0;
        pair_reg[t]       <= cmd_alloc_info[`THB_TA_PAIR];
        block_reg[t]      <= cmd_alloc_info[`THB_TA_BLOCK];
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
      if (state_reg[t] == ST_SIBR) begin
        wbb2_reg[t] <= sib_id;
      end
      if (s_code_valid && (s_code_tag == t[TRK_W-1:0])) begin
        zcode_reg[t] <= s_code_value;
        zsect_reg[t] <= code_sectors;
      end
      if (slot_grant && (slot_trk == t[TRK_W-1:0])) begin
        slot_reg[t] <= slot_id;
      end
      // A block that fails its checks is installed poisoned
      if (s_dec_valid && s_dec_ready && (s_dec_trk == t[TRK_W-1:0]) && !s_dec_index[1]) begin
        poison_reg[t] <= poison_reg[t] | ({2'b00, s_dec_sectors} << {s_dec_index[0], 1'b0});
      end
      if (s_dec_valid && s_dec_ready && (s_dec_trk == t[TRK_W-1:0]) && s_dec_index[1]) begin
        poison_hi_reg[t] <= poison_hi_reg[t] | ({2'b00, s_dec_sectors} << {s_dec_index[0], 1'b0});
      end
      if (s_dec_valid && s_dec_ready && s_dec_poison && (s_dec_trk == t[TRK_W-1:0])) begin
        poison_reg[t]    <= 4'hF;
        poison_hi_reg[t] <= 4'hF;
      end
      // A whole-sector write clears its poison, in the addressed line of a
      // pair. No decoded beat reaches a tracker once its fill is decided on.
      if ((cmd_clean_poison != 4'd0) && (cmd_trk == t[TRK_W-1:0])) begin
        if (pair_reg[t] && cmd_hi) begin
          poison_hi_reg[t] <= poison_hi_reg[t] & ~cmd_clean_poison;
        end else begin
          poison_reg[t] <= poison_reg[t] & ~cmd_clean_poison;
        end
      end
      if (fill_take && (fill_trk == t[TRK_W-1:0]) && !fill_na && !fill_pair) begin
        poison_reg[t] <= (poison_reg[t] & ~((cmd_trk == t[TRK_W-1:0]) ? cmd_clean_poison : 4'd0)) |
            fill_poison_sectors;
      end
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
    1'b0, s_fill_tag[7], free_found, alloc_valid_copy, unused_code_valid, unused_code_beat
  };

endmodule
