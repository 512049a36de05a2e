// =============================================================================
// thb_l2_trk.v
// L2 slice trackers, wait and park lists, memory reads
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk #(
    parameter TRACKERS = `THB_L2_TRACKERS,
    parameter WAITS    = `THB_L2_WAITS,
    parameter CLUSTERS = `THB_NUM_CLUSTERS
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
    // Response room of the candidates
    input  wire [          WAITS-1:0] block_held,
    output wire [      `THB_RI_W-1:0] fill_cand_room,
    output wire [      `THB_RI_W-1:0] line_cand_room,
    output wire [      `THB_RI_W-1:0] park_cand_room,
    input  wire                       fill_room_ok,
    input  wire                       line_room_ok,
    input  wire                       park_room_ok,
    output wire [       CLUSTERS-1:0] replay_wait,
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
    input  wire                       cmd_hold,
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
    output wire                       m_fw_block,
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
    input  wire                       s_code_err,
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
    output wire [               32:0] dec_line,
    input  wire                       mem_wdone_valid,
    input  wire [  `THB_L2_WBB_W-1:0] mem_wdone_id,
    // Write-back match of the other line of a pair
    output wire                       m_sib_valid,
    output wire [               32:0] m_sib_line,
    input  wire                       sib_grant,
    input  wire                       sib_hit,
    input  wire [  `THB_L2_WBB_W-1:0] sib_id,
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
    // Descriptor of the data engine's write
    input  wire [ `THB_L2_WAIT_W-1:0] look_entry,
    output wire [      `THB_WD_W-1:0] look_desc,
    input  wire                       beat_done_valid,
    input  wire [ `THB_L2_WAIT_W-1:0] beat_done_entry,
    input  wire                       beat_done_fwd
);

  localparam TRKS = TRACKERS;
  localparam TRK_W = `THB_L2_TRK_W;
  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam WBB_W = `THB_L2_WBB_W;
  localparam RI_W = `THB_RI_W;

  `include "l2/thb_l2_trk_states.vh"

  // ===========================================================================
  // Tracker state
  // ===========================================================================

  reg  [       3:0] state_reg           [0:TRKS-1];
  reg  [      32:0] line_reg            [0:TRKS-1];
  reg  [ WBB_W-1:0] wbb_reg             [0:TRKS-1];
  reg  [WAIT_W-1:0] lhead_reg           [0:TRKS-1];
  reg  [WAIT_W-1:0] ltail_reg           [0:TRKS-1];
  reg  [WAIT_W-1:0] phead_reg           [0:TRKS-1];
  reg  [WAIT_W-1:0] lhead_primary_reg   [0:TRKS-1];
  reg  [WAIT_W-1:0] phead_primary_reg   [0:TRKS-1];
  reg  [WAIT_W-1:0] ptail_reg           [0:TRKS-1];
  reg  [       2:0] infl_reg            [0:TRKS-1];
  reg  [  TRKS-1:0] na_reg;
  reg  [  TRKS-1:0] err_reg;
  reg  [  TRKS-1:0] wwait_reg;
  wire [  TRKS-1:0] sib_wait;
  wire [  TRKS-1:0] code_ok;
  wire [  TRKS-1:0] code_err;
  reg  [  TRKS-1:0] lne_reg;
  reg  [  TRKS-1:0] pne_reg;
  reg  [  TRKS-1:0] pinfl_reg;
  reg  [  TRKS-1:0] hold_reg;
  wire [  TRKS-1:0] trk_pair;
  wire [  TRKS-1:0] trk_gen;
  wire [  TRKS-1:0] trk_syscoh;
  wire [  TRKS-1:0] code_empty;

  // ===========================================================================
  // Wait-entry pool
  // ===========================================================================

  wire              next_we;
  wire [WAIT_W-1:0] next_at;
  wire [WAIT_W-1:0] next_value;
  wire [WAIT_W-1:0] next_primary;
  wire [WAIT_W-1:0] line_pop_next;
  wire [WAIT_W-1:0] line_pop_primary;
  wire [WAIT_W-1:0] park_pop_next;
  wire [WAIT_W-1:0] park_pop_primary;
  wire [WAIT_W-1:0] cmd_entry_primary;
  wire [WAIT_W-1:0] alloc_entry_primary;
  wire [  RI_W-1:0] fill_room_info;
  wire              fwd_second_taken;

  thb_l2_trk_pool #(
      .WAITS(WAITS)
  ) u_pool (
      .clk              (clk),
      .rst_n            (rst_n),
      .wait_free0       (wait_free0),
      .wait_free1       (wait_free1),
      .wait_free_count  (wait_free_count),
      .alloc0           (alloc0),
      .alloc1           (alloc1),
      .alloc_desc0      (alloc_desc0),
      .alloc_desc1      (alloc_desc1),
      .alloc_left       (alloc_left),
      .land_valid       (land_valid),
      .land_entry       (land_entry),
      .land_slot        (land_slot),
      .land_touched     (land_touched),
      .land_full        (land_full),
      .land_part_last   (land_part_last),
      .in_entry         (in_entry),
      .in_entry_ready   (in_entry_ready),
      .in_pair_entry    (in_pair_entry),
      .in_pair_ready    (in_pair_ready),
      .in_pair_full     (in_pair_full),
      .c_entry          (c_entry),
      .c_desc           (c_desc),
      .c_touched        (c_touched),
      .c_full           (c_full),
      .c_wbb_valid      (c_wbb_valid),
      .c_wbb_id         (c_wbb_id),
      .c_deferred       (c_deferred),
      .c_deferred_epoch (c_deferred_epoch),
      .d_primary        (d_primary),
      .d_left           (d_left),
      .rsp_entry        (rsp_entry),
      .rsp_desc         (rsp_desc),
      .rsp_left         (rsp_left),
      .look_entry       (look_entry),
      .look_desc        (look_desc),
      .block_held       (block_held),
      .fill_room_at     (fill_cand_entry),
      .fill_room_primary(lhead_primary_reg[fill_cand_trk]),
      .fill_room_info   (fill_room_info),
      .line_room_at     (line_cand_entry),
      .line_room_primary(lhead_primary_reg[line_cand_trk]),
      .line_room_info   (line_cand_room),
      .park_room_at     (park_cand_entry),
      .park_room_primary(phead_primary_reg[park_cand_trk]),
      .park_room_info   (park_cand_room),
      .set_wbb          (cmd_set_wbb),
      .defer            (cmd_defer),
      .defer_epoch      (defer_epoch),
      .d_entry          (cmd_entry),
      .d_entry_primary  (cmd_entry_primary),
      .alloc_entry      (cmd_alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB]),
      .alloc_primary    (alloc_entry_primary),
      .set_wbb_id       (cmd_wbb_id),
      .part_done        (cmd_part_done),
      .own_done         (cmd_own_done),
      .beat_done        (beat_done_valid),
      .beat_done_entry  (beat_done_entry),
      .beat_done_fwd    (beat_done_fwd),
      .fwd_second       (fwd_second_taken),
      .fwd_second_entry (m_fwd_entry),
      .wdone            (wdone_valid),
      .wdone_entry      (wdone_entry),
      .next_we          (next_we),
      .next_at          (next_at),
      .next_value       (next_value),
      .next_primary     (next_primary),
      .next_rd0_at      (lhead_reg[grant_trk]),
      .next_rd0         (line_pop_next),
      .next_rd0_primary (line_pop_primary),
      .next_rd1_at      (phead_reg[cmd_trk]),
      .next_rd1         (park_pop_next),
      .next_rd1_primary (park_pop_primary)
  );

  // One append a cycle, at the tail of a non-empty list, or a held list
  // access put back in front of its list's head
  assign next_we = (cmd_join && lne_reg[cmd_trk2]) || (cmd_park && pne_reg[cmd_trk2]) ||
      (cmd_hold && lne_reg[cmd_trk]);
  assign next_at = cmd_hold ? cmd_entry : (cmd_join ? ltail_reg[cmd_trk2] : ptail_reg[cmd_trk2]);
  assign next_value = cmd_hold ? lhead_reg[cmd_trk] : cmd_entry;
  assign next_primary = cmd_hold ? lhead_primary_reg[cmd_trk] : cmd_entry_primary;

  // ===========================================================================
  // Per-tracker flags
  // ===========================================================================

  wire [  TRKS-1:0] is_free;
  wire [  TRKS-1:0] is_filled;
  wire [  TRKS-1:0] can_line;
  wire [  TRKS-1:0] can_park;
  wire [  TRKS-1:0] is_rdq;
  wire [  TRKS-1:0] is_sib;
  wire [  TRKS-1:0] is_sibr;
  wire [  TRKS-1:0] is_slot;
  wire [  TRKS-1:0] is_nodata;
  wire [  TRKS-1:0] live_gen0;
  wire [  TRKS-1:0] live_gen1;
  wire [  TRKS-1:0] holds_line;
  wire [  TRKS-1:0] wbb_done;
  wire [TRKS*4-1:0] state_flat;

  genvar g;
  generate
    for (g = 0; g < TRKS; g = g + 1) begin : gen_flags
      assign is_free[g] = (state_reg[g] == ST_FREE);
      assign is_filled[g] = (state_reg[g] == ST_FILLED);
      assign is_rdq[g] = (state_reg[g] == ST_RDQ);
      assign is_sib[g] = (state_reg[g] == ST_SIB);
      assign is_sibr[g] = (state_reg[g] == ST_SIBR);
      assign is_slot[g] = (state_reg[g] == ST_SLOT) ||
          ((state_reg[g] == ST_CODE) && code_ok[g] && !code_empty[g] && !code_err[g]);
      assign is_nodata[g] = (state_reg[g] == ST_NODATA);
      assign can_line[g] = (state_reg[g] == ST_DRAIN) && lne_reg[g] && !hold_reg[g] &&
          (na_reg[g] ? (infl_reg[g] == 3'd0) : (infl_reg[g] < 3'd4));
      assign can_park[g] = (state_reg[g] == ST_PARKING) && pne_reg[g] && !pinfl_reg[g];
      assign holds_line[g] = !is_free[g] && (state_reg[g] != ST_PARKING) && !na_reg[g];
      assign live_gen0[g] = holds_line[g] && trk_syscoh[g] && !trk_gen[g];
      assign live_gen1[g] = holds_line[g] && trk_syscoh[g] && trk_gen[g];
      assign wbb_done[g] = mem_wdone_valid && (mem_wdone_id == wbb_reg[g]);
      assign state_flat[g*4+:4] = state_reg[g];
    end
  endgenerate

  assign gen_live  = {|live_gen1, |live_gen0};
  assign pair_live = |(trk_pair & ~is_free);

  wire [TRK_W-1:0] sib_trk;
  wire [TRK_W-1:0] slot_trk;
  wire [TRK_W-1:0] nodata_trk;
  wire             nodata_valid;
  wire             nodata_push;
  wire             free_found;
  wire [TRK_W-1:0] rd_trk;

  thb_l2_trk_pick #(
      .TRKS(TRKS)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .is_free     (is_free),
      .free_trk    (free_trk),
      .free_found  (free_found),
      .free_count  (trk_free_count),
      .alloc       (cmd_alloc),
      .cmd_trk     (cmd_trk),
      .fill_trk_in (s_fill_tag[TRK_W-1:0]),
      .is_filled   (is_filled),
      .fill_trk    (fill_cand_trk),
      .fill_found  (fill_cand_valid),
      .fill_grant  (grant_fill),
      .can_line    (can_line),
      .line_trk    (line_cand_trk),
      .line_found  (line_cand_valid),
      .line_grant  (grant_line),
      .can_park    (can_park),
      .park_trk    (park_cand_trk),
      .park_found  (park_cand_valid),
      .park_grant  (grant_park),
      .grant_trk   (grant_trk),
      .fill_room_ok(fill_room_ok),
      .line_room_ok(line_room_ok),
      .park_room_ok(park_room_ok),
      .fill_room   (fill_cand_room),
      .line_room   (line_cand_room),
      .park_room   (park_cand_room),
      .replay_wait (replay_wait),
      .is_sib      (is_sib),
      .sib_trk     (sib_trk),
      .sib_found   (m_sib_valid),
      .is_slot     (is_slot),
      .slot_trk    (slot_trk),
      .slot_found  (m_slot_valid),
      .is_nodata   (is_nodata),
      .nodata_trk  (nodata_trk),
      .nodata_found(nodata_valid),
      .is_rdq      (is_rdq),
      .rd_block    (rd_block),
      .rd_trk      (rd_trk),
      .m_rd_valid  (m_rd_valid),
      .m_rd_ready  (m_rd_ready)
  );

  assign m_sib_line = {line_reg[sib_trk][32:1], !line_reg[sib_trk][0]};
  assign m_rd_tag = {1'b0, rd_trk};

  // ===========================================================================
  // Sources for the tag pipeline
  // ===========================================================================

  assign fill_cand_entry = lhead_reg[fill_cand_trk];
  assign fill_cand_set = line_reg[fill_cand_trk][11:3];

  // A block fetched by maintenance with no request waiting finishes alone
  assign fill_cand_none = !lne_reg[fill_cand_trk];

  // A fill with no waiting request needs no response room
  assign fill_cand_room = fill_cand_none ? {RI_W{1'b0}} : fill_room_info;

  // No request is parked, and none is being replayed from a park list
  assign park_empty = (pne_reg == {TRKS{1'b0}});
  assign line_cand_entry = lhead_reg[line_cand_trk];
  assign line_cand_set = line_reg[line_cand_trk][11:3];
  assign line_cand_na = na_reg[line_cand_trk];
  assign park_cand_entry = phead_reg[park_cand_trk];
  assign park_cand_set = line_reg[park_cand_trk][11:3];

  // ===========================================================================
  // Fill beats
  // ===========================================================================

  wire [TRK_W-1:0] fill_trk;
  wire             fill_take;
  wire             fill_done_here;
  wire [TRK_W-1:0] alloc_trk;

  assign fill_trk  = s_fill_tag[TRK_W-1:0];
  assign alloc_trk = free_trk;

  thb_l2_trk_line #(
      .TRKS(TRKS)
  ) u_line (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_alloc          (cmd_alloc),
      .alloc_trk          (alloc_trk),
      .cmd_reuse          (cmd_reuse),
      .cmd_alloc_info     (cmd_alloc_info),
      .cmd_join           (cmd_join),
      .cmd_entry          (cmd_entry),
      .cmd_trk            (cmd_trk),
      .cmd_trk2           (cmd_trk2),
      .cmd_stale          (cmd_stale),
      .cur_gen            (cur_gen),
      .cmd_written        (cmd_written),
      .cmd_hi             (cmd_hi),
      .cmd_sectors        (cmd_sectors),
      .cmd_clean_poison   (cmd_clean_poison),
      .pair_reg           (trk_pair),
      .gen_reg            (trk_gen),
      .syscoh_reg         (trk_syscoh),
      .code_empty         (code_empty),
      .zok_reg            (code_ok),
      .code_err_reg       (code_err),
      .wwait2_reg         (sib_wait),
      .d_trk              (d_trk),
      .d_primary          (d_primary),
      .d_line             (line_reg[d_trk]),
      .d_park_last        (pne_reg[d_trk] && (phead_reg[d_trk] == ptail_reg[d_trk])),
      .d_infl             (infl_reg[d_trk]),
      .d_lne              (lne_reg[d_trk]),
      .d_na               (na_reg[d_trk]),
      .d_err              (err_reg[d_trk]),
      .d_trk_info         (d_trk_info),
      .is_sibr            (is_sibr),
      .sib_hit            (sib_hit),
      .sib_id             (sib_id),
      .mem_wdone_valid    (mem_wdone_valid),
      .mem_wdone_id       (mem_wdone_id),
      .s_code_valid       (s_code_valid),
      .s_code_tag         (s_code_tag),
      .s_code_value       (s_code_value),
      .s_code_err         (s_code_err),
      .slot_grant         (slot_grant),
      .slot_trk           (slot_trk),
      .slot_id            (slot_id),
      .nodata_trk         (nodata_trk),
      .nodata_valid       (nodata_valid),
      .nodata_hi          (line_reg[nodata_trk][0]),
      .nodata_push        (nodata_push),
      .rd_trk             (rd_trk),
      .rd_line            (line_reg[rd_trk]),
      .m_rd_addr          (m_rd_addr),
      .m_rd_sectors       (m_rd_sectors),
      .fill_trk           (fill_trk),
      .fill_na            (na_reg[fill_trk]),
      .fill_set           (line_reg[fill_trk][11:3]),
      .fill_hi            (line_reg[fill_trk][0]),
      .fill_take          (fill_take),
      .fill_done_here     (fill_done_here),
      .s_fill_valid       (s_fill_valid),
      .s_fill_ready       (s_fill_ready),
      .s_fill_data        (s_fill_data),
      .s_fill_chunk       (s_fill_chunk),
      .s_fill_sector_valid(s_fill_sector_valid),
      .s_fill_last        (s_fill_last),
      .s_fill_err         (s_fill_err),
      .s_fill_poison      (s_fill_poison),
      .m_fw_valid         (m_fw_valid),
      .m_fw_ready         (m_fw_ready),
      .m_fw_data          (m_fw_data),
      .m_fw_block         (m_fw_block),
      .m_free_valid       (m_free_valid),
      .m_free_slot        (m_free_slot),
      .m_zwr_valid        (m_zwr_valid),
      .m_zwr_slot         (m_zwr_slot),
      .m_zwr_beat         (m_zwr_beat),
      .m_zwr_poison       (m_zwr_poison),
      .m_block_valid      (m_block_valid),
      .m_block_ready      (m_block_ready),
      .m_block_data       (m_block_data),
      .s_dec_valid        (s_dec_valid),
      .s_dec_ready        (s_dec_ready),
      .s_dec_trk          (s_dec_trk),
      .s_dec_index        (s_dec_index),
      .s_dec_data         (s_dec_data),
      .s_dec_poison       (s_dec_poison),
      .s_dec_sectors      (s_dec_sectors),
      .s_dec_last         (s_dec_last),
      .dec_set            (dec_line[11:3]),
      .dec_hi             (dec_line[0]),
      .m_fwd_valid        (m_fwd_valid),
      .m_fwd_ready        (m_fwd_ready),
      .m_fwd_entry        (m_fwd_entry),
      .m_fwd_chunk        (m_fwd_chunk),
      .m_fwd_data         (m_fwd_data),
      .m_fwd_err          (m_fwd_err),
      .m_fwd_sectors      (m_fwd_sectors),
      .m_fwd_second       (m_fwd_second),
      .fwd_taken          (fwd_taken),
      .fwd_second_taken   (fwd_second_taken),
      .m_na_valid         (m_na_valid),
      .m_na_ready         (m_na_ready),
      .m_na_entry         (m_na_entry),
      .m_na_chunk         (m_na_chunk),
      .m_na_data          (m_na_data),
      .m_na_err           (m_na_err)
  );

  assign dec_line = line_reg[s_dec_trk];

  // A finished non-allocating read retires unless requests wait on its line
  wire join_now_fill;

  assign join_now_fill = cmd_join && (cmd_trk2 == fill_trk);
  assign na_done_valid = fill_done_here && !lne_reg[fill_trk] && !join_now_fill;
  assign na_done_trk   = fill_trk;

  // ===========================================================================
  // Next state
  // ===========================================================================

  wire [TRKS*4-1:0] state_next;
  wire [  TRKS-1:0] work_done;
  wire [  TRKS-1:0] err_load;

  thb_l2_trk_work #(
      .TRKS(TRKS)
  ) u_work (
      .state          (state_flat),
      .pair           (trk_pair),
      .na             (na_reg),
      .lne            (lne_reg),
      .wwait          (wwait_reg),
      .wwait2         (sib_wait),
      .wbb_done       (wbb_done),
      .zok            (code_ok),
      .code_err       (code_err),
      .code_empty     (code_empty),
      .start_valid    (start_valid),
      .start_trk      (start_trk),
      .sib_grant      (sib_grant),
      .sib_trk        (sib_trk),
      .slot_grant     (slot_grant),
      .slot_trk       (slot_trk),
      .nodata_push    (nodata_push),
      .nodata_trk     (nodata_trk),
      .m_rd_ready     (m_rd_ready),
      .rd_trk         (rd_trk),
      .fill_take      (fill_take),
      .fill_trk       (fill_trk),
      .s_fill_last    (s_fill_last),
      .s_fill_err     (s_fill_err),
      .fill_done_valid(fill_done_valid),
      .fill_done_trk  (fill_done_trk),
      .grant_fill     (grant_fill),
      .grant_trk      (grant_trk),
      .cmd_line_done  (cmd_line_done),
      .cmd_join       (cmd_join),
      .cmd_trk        (cmd_trk),
      .cmd_trk2       (cmd_trk2),
      .state_next     (state_next),
      .work_done      (work_done),
      .err_load       (err_load)
  );

  always @(posedge clk) begin : tracker_state
    integer t;

    if (!rst_n) begin
      for (t = 0; t < TRKS; t = t + 1) begin
        state_reg[t] <= ST_FREE;
        infl_reg[t]  <= 3'd0;
      end
      lne_reg   <= {TRKS{1'b0}};
      pne_reg   <= {TRKS{1'b0}};
      pinfl_reg <= {TRKS{1'b0}};
      hold_reg  <= {TRKS{1'b0}};
      wwait_reg <= {TRKS{1'b0}};
      err_reg   <= {TRKS{1'b0}};
    end else begin
      for (t = 0; t < TRKS; t = t + 1) begin : per_tracker
        reg line_pop;
        reg line_app;
        reg line_hold;
        reg park_app;
        reg park_pop;
        reg park_in;
        reg park_out;
        reg line_free;
        line_pop  = (grant_fill || grant_line) && (grant_trk == t[TRK_W-1:0]);
        line_app  = cmd_join && (cmd_trk2 == t[TRK_W-1:0]);
        line_hold = cmd_hold && (cmd_trk == t[TRK_W-1:0]);
        park_app  = cmd_park && (cmd_trk2 == t[TRK_W-1:0]);
        park_pop  = cmd_park_pop && (cmd_trk == t[TRK_W-1:0]);
        park_in   = cmd_park_move && (cmd_trk2 == t[TRK_W-1:0]);
        park_out  = cmd_park_move && (cmd_trk == t[TRK_W-1:0]);
        line_free = 1'b0;

        // ---- Allocation and reuse of a tracker
        if (cmd_alloc && (alloc_trk == t[TRK_W-1:0])) begin
          state_reg[t] <= ST_START;
          infl_reg[t] <= 3'd0;
          err_reg[t] <= 1'b0;
          wwait_reg[t] <= cmd_alloc_info[`THB_TA_WAIT];
          lne_reg[t] <= !cmd_alloc_info[`THB_TA_NA] && !cmd_alloc_info[`THB_TA_BLOCK];
          pne_reg[t] <= 1'b0;
          pinfl_reg[t] <= 1'b0;
          hold_reg[t] <= 1'b0;
          lhead_reg[t] <= cmd_alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB];
          lhead_primary_reg[t] <= alloc_entry_primary;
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
              lhead_primary_reg[t] <= cmd_entry_primary;
            end else begin
              lhead_reg[t] <= line_pop_next;
              lhead_primary_reg[t] <= line_pop_primary;
            end
            ltail_reg[t] <= cmd_entry;
            lne_reg[t]   <= 1'b1;
          end else if (line_pop) begin
            if (lhead_reg[t] == ltail_reg[t]) begin
              lne_reg[t] <= 1'b0;
            end else begin
              lhead_reg[t] <= line_pop_next;
              lhead_primary_reg[t] <= line_pop_primary;
            end
          end else if (line_app) begin
            if (!lne_reg[t]) begin
              lhead_reg[t] <= cmd_entry;
              lhead_primary_reg[t] <= cmd_entry_primary;
            end
            ltail_reg[t] <= cmd_entry;
            lne_reg[t]   <= 1'b1;
          end else if (line_hold) begin
            lhead_reg[t] <= cmd_entry;
            lhead_primary_reg[t] <= cmd_entry_primary;
            if (!lne_reg[t]) begin
              ltail_reg[t] <= cmd_entry;
            end
            lne_reg[t] <= 1'b1;
          end

          // ---- Held list
          // The list waits until some tracker closes its line, which is what
          // its head waits for. A close in the same cycle wins.
          if (cmd_line_done) begin
            hold_reg[t] <= 1'b0;
          end else if (line_hold) begin
            hold_reg[t] <= 1'b1;
          end

          // ---- Replays in flight
          infl_reg[t] <= infl_reg[t] + {2'd0, line_pop} -
              {2'd0, cmd_inflight_dec && (cmd_trk == t[TRK_W-1:0])};

          // ---- Park list
          if (park_in) begin
            phead_reg[t] <= phead_reg[cmd_trk];
            phead_primary_reg[t] <= phead_primary_reg[cmd_trk];
            ptail_reg[t] <= ptail_reg[cmd_trk];
            pne_reg[t] <= 1'b1;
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
              phead_primary_reg[t] <= park_pop_primary;
            end
          end else if (park_app) begin
            if (!pne_reg[t]) begin
              phead_reg[t] <= cmd_entry;
              phead_primary_reg[t] <= cmd_entry_primary;
            end
            ptail_reg[t] <= cmd_entry;
            pne_reg[t]   <= 1'b1;
          end
          if (grant_park && (grant_trk == t[TRK_W-1:0])) begin
            pinfl_reg[t] <= 1'b1;
          end

          // ---- Line work
          state_reg[t] <= state_next[t*4+:4];
          if (err_load[t]) begin
            err_reg[t] <= s_fill_err || code_err[t];
          end
          line_free = line_free || work_done[t];

          // Line work over: park list next, or free
          if (line_free) begin
            if ((pne_reg[t] && !park_pop && !park_out) || park_app) begin
              state_reg[t] <= ST_PARKING;
            end else begin
              state_reg[t] <= ST_FREE;
            end
          end
        end

        // ---- Write-back wait
        if (wbb_done[t]) begin
          wwait_reg[t] <= 1'b0;
        end
        if ((cmd_alloc && (alloc_trk == t[TRK_W-1:0])) || (cmd_reuse && (cmd_trk == t[TRK_W-1:0]))) begin
          wwait_reg[t] <= cmd_alloc_info[`THB_TA_WAIT] &&
              !(mem_wdone_valid && (mem_wdone_id == cmd_alloc_info[`THB_TA_WBB_MSB:`THB_TA_WBB_LSB]));
        end
      end
    end
  end

  // Uncached marks, reset because the fill-ready output reads them
  always @(posedge clk) begin : tracker_na_marks
    integer t;

    for (t = 0; t < TRKS; t = t + 1) begin
      if (!rst_n) begin
        na_reg[t] <= 1'b0;
      end else if (cmd_alloc && (alloc_trk == t[TRK_W-1:0])) begin
        na_reg[t] <= cmd_alloc_info[`THB_TA_NA];
      end
    end
  end

  // Fields without reset, written before use
  always @(posedge clk) begin : tracker_fields
    integer t;

    for (t = 0; t < TRKS; t = t + 1) begin
      if ((cmd_alloc && (alloc_trk == t[TRK_W-1:0])) || (cmd_reuse && (cmd_trk == t[TRK_W-1:0]))) begin
        wbb_reg[t] <= cmd_alloc_info[`THB_TA_WBB_MSB:`THB_TA_WBB_LSB];
      end
      if (cmd_alloc && (alloc_trk == t[TRK_W-1:0])) begin
        line_reg[t] <= cmd_alloc_info[`THB_TA_LINE_MSB:`THB_TA_LINE_LSB];
      end
    end
  end

  wire unused_ok;
  assign unused_ok = &{1'b0, s_fill_tag[7], free_found};

endmodule
