// =============================================================================
// thb_l2_tag_decide.v
// L2 tag pipeline decide stage
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_decide #(
    parameter SLICE_ID = 0
) (
    // Operation
    input  wire                              valid,
    input  wire                              err,
    input  wire [                       2:0] kind,
    input  wire                              na_line,
    input  wire [        `THB_L2_WAIT_W-1:0] entry,
    input  wire [         `THB_L2_TRK_W-1:0] trk,
    input  wire [         `THB_L2_SET_W-1:0] set,
    input  wire [             `THB_WD_W-1:0] desc,
    input  wire [                       3:0] touched,
    input  wire [                       3:0] full,
    input  wire                              wbb_valid,
    input  wire [         `THB_L2_WBB_W-1:0] wbb_id,
    input  wire                              deferred,
    input  wire                              deferred_epoch,
    // Set state
    input  wire [`THB_L2_WAYS*`THB_TE_W-1:0] row,
    input  wire [     `THB_L2_SETWORD_W-1:0] setword,
    input  wire                              cur_gen,
    input  wire                              epoch,
    input  wire                              na_hit,
    input  wire [         `THB_L2_TRK_W-1:0] na_trk,
    input  wire [             `THB_TI_W-1:0] ti,
    input  wire                              ti_stale,
    input  wire [         `THB_L2_TRK_W-1:0] free_trk,
    input  wire                              match_hit,
    input  wire [         `THB_L2_WBB_W-1:0] match_id,
    input  wire                              wdone_valid,
    input  wire [         `THB_L2_WBB_W-1:0] wdone_id,
    input  wire [         `THB_L2_WBB_W-1:0] wbb_alloc_id,
    input  wire [                       2:0] left,
    // Surface of the request
    input  wire                              managed,
    input  wire                              blk_full,
    input  wire                              wbb_spare,
    input  wire                              split_room,
    input  wire                              trk_spare,
    input  wire [           `THB_ZFMT_W-1:0] look_format,
    input  wire [                      31:0] look_clear,
    input  wire                              quar_hit,
    input  wire                              quar_set_hit,
    // Read replayed for an uncorrectable word in a clean sector
    input  wire                              refetch,
    // Maintenance operation
    input  wire [                       1:0] maint_kind,
    input  wire [         `THB_L2_WAY_W-1:0] maint_way,
    input  wire [         `THB_L2_TAG_W-1:0] maint_tag,
    input  wire [                       2:0] maint_action,
    input  wire [                       3:0] maint_sectors,
    output wire [                       1:0] maint_status,
    output wire                              maint_write,
    // Tag and set-word writes
    output wire [          `THB_L2_WAYS-1:0] row_we,
    output wire [`THB_L2_WAYS*`THB_TE_W-1:0] row_new,
    output wire                              setword_we,
    output wire [     `THB_L2_SETWORD_W-1:0] setword_new,
    // Data macro and WBB allocation
    output wire                              mac_valid,
    output wire [            `THB_MAC_W-1:0] mac,
    output wire                              wbb_alloc,
    output wire [           `THB_ADDR_W-1:0] wbb_addr,
    // Tracker commands
    output wire                              cmd_alloc,
    output wire                              cmd_reuse,
    output wire [             `THB_TA_W-1:0] alloc_info,
    output wire                              cmd_join,
    output wire                              cmd_park,
    output wire                              cmd_park_pop,
    output wire                              cmd_park_move,
    output wire                              cmd_hold,
    output wire                              cmd_line_done,
    output wire                              cmd_inflight_dec,
    output wire                              cmd_written,
    output wire                              cmd_stale,
    output wire [                       3:0] cmd_clean_poison,
    output wire [         `THB_L2_TRK_W-1:0] cmd_trk,
    output wire [         `THB_L2_TRK_W-1:0] cmd_trk2,
    output wire [                       3:0] cmd_sectors,
    output wire                              cmd_set_wbb,
    output wire [         `THB_L2_WBB_W-1:0] cmd_wbb_id,
    output wire                              cmd_defer,
    output wire                              cmd_part_done,
    output wire                              cmd_own_done,
    // Deferred write counts
    output wire                              defer_inc,
    output wire                              defer_dec,
    // Acknowledgements and queues
    output wire                              wack,
    output wire                              bar_push,
    output wire                              acq_push,
    output wire [                      10:0] info,
    // Non-allocating read table
    output wire                              na_insert,
    output wire                              na_remove,
    output wire [                      32:0] line,
    output wire                              release_resv,
    // Managed blocks
    output wire                              respin,
    output wire                              split,
    output wire [            `THB_MAC_W-1:0] split_mac,
    output wire [           `THB_ADDR_W-1:0] split_addr,
    output wire                              wack_err,
    output wire                              cmd_hi,
    output wire                              code_push,
    output wire                              code_raw,
    output wire                              code_read,
    output wire [           `THB_ADDR_W-1:0] code_addr
);

  localparam WAYS = `THB_L2_WAYS;
  localparam TE_W = `THB_TE_W;
  localparam TRK_W = `THB_L2_TRK_W;

  localparam [1:0] MAINT_LINE = 2'd1;

  `include "l2/thb_l2_tag_codes.vh"

  // ===========================================================================
  // Lookup
  // ===========================================================================

  wire [  `THB_ADDR_W-1:0] req_addr;
  wire [`THB_L2_TAG_W-1:0] req_tag;
  wire                     is_read;
  wire                     is_write;
  wire                     syscoh;
  wire                     empty_write;
  wire                     nonalloc_write;
  wire                     first_pass;
  wire                     amo_mem;
  wire                     amo_l2;
  wire [              3:0] amo_sector;
  wire [              3:0] eff_touched;
  wire [              3:0] eff_full;
  wire [              3:0] req_sectors;
  wire [              1:0] req_halves;
  wire [              1:0] write_halves;
  wire [              1:0] first_sector;
  wire [              2:0] sector_count;
  wire                     write_wait;
  wire [         TE_W-1:0] fresh_entry;
  wire [         TE_W-1:0] pair_entry0;
  wire [         TE_W-1:0] pair_entry1;
  wire [  `THB_ADDR_W-1:0] bk_addr;
  wire [              3:0] bk_even;
  wire                     bk_fetch;
  wire                     bk_hit;
  wire [              3:0] bk_odd;
  wire                     bk_pending;
  wire [              3:0] bk_way;
  wire                     block_evicted;
  wire [  `THB_ADDR_W-1:0] ev_addr;
  wire [  `THB_ADDR_W-1:0] ev_addr0;
  wire [  `THB_ADDR_W-1:0] ev_addr1;
  wire                     block_dirty;
  wire [              3:0] ev_dirty;
  wire [              3:0] ev_dirty0;
  wire [              3:0] ev_dirty1;
  wire [         TE_W-1:0] ev_entry;
  wire [         TE_W-1:0] ev_entry0;
  wire [         TE_W-1:0] ev_entry1;
  wire                     ev_hidden;
  wire                     ev_pair_mode;
  wire [              3:0] ev_way;
  wire [              3:0] ev_way0;
  wire [              3:0] ev_way1;
  wire                     have_pair;
  wire                     have_victim;
  wire                     hit;
  wire [              3:0] hit_dirty;
  wire [         TE_W-1:0] hit_entry;
  wire                     hit_older;
  wire [              3:0] hit_partner;
  wire [              3:0] hit_partner_dirty;
  wire                     hit_pending;
  wire [              3:0] hit_poison;
  wire [        TRK_W-1:0] hit_trk;
  wire [              3:0] hit_valid;
  wire [              3:0] hit_way;
  wire [              1:0] span_first;
  wire [              1:0] span_last;
  wire [        TRK_W-1:0] holder;
  wire [`THB_L2_LRU_W-1:0] lru;
  wire [         TE_W-1:0] mt_entry;
  wire [  `THB_ADDR_W-1:0] mt_ev_addr;
  wire [              3:0] mt_ev_dirty;
  wire [         TE_W-1:0] mt_ev_entry;
  wire [              3:0] mt_ev_way;
  wire [              3:0] mt_even;
  wire                     mt_evict;
  wire                     mt_found;
  wire                     mt_managed;
  wire [              3:0] mt_partner;
  wire                     mt_pending;
  wire                     mt_two;
  wire [              2:0] new_pair;
  wire [        TRK_W-1:0] pair_park_trk;
  wire [              3:0] partner_way;
  wire [        TRK_W-1:0] plru_trk;
  wire                     set_parked;
  wire [         WAYS-1:0] stale;
  wire                     two_evictions;
  wire [              3:0] victim;
  wire [         WAYS-1:0] way_managed;

  thb_l2_tag_lookup #(
      .SLICE_ID(SLICE_ID)
  ) u_lookup (
      .cur_gen(cur_gen),
      .is_read(is_read),
      .kind(kind),
      .maint_action(maint_action),
      .maint_tag(maint_tag),
      .maint_way(maint_way),
      .managed(managed),
      .refetch(refetch),
      .req_sectors(req_sectors),
      .req_tag(req_tag),
      .row(row),
      .set(set),
      .setword(setword),
      .trk_spare(trk_spare),
      .wbb_spare(wbb_spare),
      .bk_addr(bk_addr),
      .bk_even(bk_even),
      .bk_fetch(bk_fetch),
      .bk_hit(bk_hit),
      .bk_odd(bk_odd),
      .bk_pending(bk_pending),
      .bk_way(bk_way),
      .block_evicted(block_evicted),
      .ev_addr(ev_addr),
      .ev_addr0(ev_addr0),
      .ev_addr1(ev_addr1),
      .block_dirty(block_dirty),
      .ev_dirty(ev_dirty),
      .ev_dirty0(ev_dirty0),
      .ev_dirty1(ev_dirty1),
      .ev_entry(ev_entry),
      .ev_entry0(ev_entry0),
      .ev_entry1(ev_entry1),
      .ev_hidden(ev_hidden),
      .ev_pair_mode(ev_pair_mode),
      .ev_way(ev_way),
      .ev_way0(ev_way0),
      .ev_way1(ev_way1),
      .have_pair(have_pair),
      .have_victim(have_victim),
      .hit(hit),
      .hit_dirty(hit_dirty),
      .hit_entry(hit_entry),
      .hit_older(hit_older),
      .hit_partner(hit_partner),
      .hit_partner_dirty(hit_partner_dirty),
      .hit_pending(hit_pending),
      .hit_poison(hit_poison),
      .hit_trk(hit_trk),
      .hit_valid(hit_valid),
      .hit_way(hit_way),
      .span_first(span_first),
      .span_last(span_last),
      .holder(holder),
      .lru(lru),
      .mt_entry(mt_entry),
      .mt_ev_addr(mt_ev_addr),
      .mt_ev_dirty(mt_ev_dirty),
      .mt_ev_entry(mt_ev_entry),
      .mt_ev_way(mt_ev_way),
      .mt_even(mt_even),
      .mt_evict(mt_evict),
      .mt_found(mt_found),
      .mt_managed(mt_managed),
      .mt_partner(mt_partner),
      .mt_pending(mt_pending),
      .mt_two(mt_two),
      .new_pair(new_pair),
      .pair_park_trk(pair_park_trk),
      .partner_way(partner_way),
      .plru_trk(plru_trk),
      .set_parked(set_parked),
      .stale(stale),
      .two_evictions(two_evictions),
      .victim(victim),
      .way_managed(way_managed)
  );

  assign code_addr = ((kind == KIND_MAINT) && (maint_kind == MAINT_LINE)) ?
      {mt_ev_addr[`THB_ADDR_W-1:8], 8'd0} :
      {ev_addr[`THB_ADDR_W-1:8], 8'd0};

  // ===========================================================================
  // Decision
  // ===========================================================================

  wire [      4:0] decision;
  wire [TRK_W-1:0] park_target;
  wire             reuse_short;
  wire             reuse_stale;
  wire             refetch_stale;

  thb_l2_tag_choose u_choose (
      .kind          (kind),
      .na_line       (na_line),
      .desc          (desc),
      .touched       (touched),
      .full          (full),
      .cur_gen       (cur_gen),
      .managed       (managed),
      .blk_full      (blk_full),
      .quar_hit      (quar_hit),
      .quar_set_hit  (quar_set_hit),
      .na_hit        (na_hit),
      .refetch       (refetch),
      .wbb_spare     (wbb_spare),
      .split_room    (split_room),
      .free_trk      (free_trk),
      .match_hit     (match_hit),
      .match_id      (match_id),
      .wdone_valid   (wdone_valid),
      .wdone_id      (wdone_id),
      .hit           (hit),
      .hit_pending   (hit_pending),
      .hit_older     (hit_older),
      .hit_syscoh    (hit_entry[`THB_TE_SYSCOH]),
      .hit_valid     (hit_valid),
      .hit_dirty     (hit_dirty),
      .hit_trk       (hit_trk),
      .set_parked    (set_parked),
      .have_pair     (have_pair),
      .have_victim   (have_victim),
      .two_evictions (two_evictions),
      .plru_trk      (plru_trk),
      .pair_park_trk (pair_park_trk),
      .req_addr      (req_addr),
      .req_tag       (req_tag),
      .line          (line),
      .cmd_hi        (cmd_hi),
      .info          (info),
      .is_read       (is_read),
      .is_write      (is_write),
      .syscoh        (syscoh),
      .empty_write   (empty_write),
      .nonalloc_write(nonalloc_write),
      .first_pass    (first_pass),
      .amo_mem       (amo_mem),
      .amo_l2        (amo_l2),
      .amo_sector    (amo_sector),
      .eff_touched   (eff_touched),
      .eff_full      (eff_full),
      .req_sectors   (req_sectors),
      .req_halves    (req_halves),
      .write_halves  (write_halves),
      .first_sector  (first_sector),
      .sector_count  (sector_count),
      .write_wait    (write_wait),
      .fresh_entry   (fresh_entry),
      .pair_entry0   (pair_entry0),
      .pair_entry1   (pair_entry1),
      .decision      (decision),
      .park_target   (park_target),
      .reuse_short   (reuse_short),
      .reuse_stale   (reuse_stale),
      .refetch_stale (refetch_stale)
  );

  // ===========================================================================
  // Actions
  // ===========================================================================

  wire [TE_W-1:0] final_entry;
  wire            final_op;
  wire [     3:0] line_poison;
  wire [TE_W-1:0] pair_final0;
  wire [TE_W-1:0] pair_final1;
  wire            pair_op;
  wire [     3:0] pair_op_way;
  wire            serve_agent_write;
  wire [     3:0] write_clean;

  thb_l2_tag_final u_final (
      .amo_l2(amo_l2),
      .cur_gen(cur_gen),
      .eff_full(eff_full),
      .eff_touched(eff_touched),
      .full(full),
      .is_write(is_write),
      .kind(kind),
      .na_line(na_line),
      .req_addr(req_addr),
      .syscoh(syscoh),
      .ti(ti),
      .ti_stale(ti_stale),
      .final_entry(final_entry),
      .final_op(final_op),
      .line_poison(line_poison),
      .pair_final0(pair_final0),
      .pair_final1(pair_final1),
      .pair_op(pair_op),
      .pair_op_way(pair_op_way),
      .serve_agent_write(serve_agent_write),
      .write_clean(write_clean)
  );



  wire [`THB_L2_WAYS-1:0] maint_row_we;
  wire [`THB_L2_WAYS*`THB_TE_W-1:0] maint_row_new;
  wire maint_setword_we;
  wire [`THB_L2_SETWORD_W-1:0] maint_setword_new;
  wire maint_mac_valid;
  wire [`THB_MAC_W-1:0] maint_mac;
  wire maint_wbb_alloc;
  wire [`THB_ADDR_W-1:0] maint_wbb_addr;
  wire maint_cmd_alloc;
  wire [`THB_TA_W-1:0] maint_alloc_info;
  wire maint_code_push;
  wire maint_code_raw;
  wire maint_code_read;
  wire maint_respin;
  wire maint_evict_alloc;
  wire maint_evict_even;

  thb_l2_tag_maint_act u_maint_act (
      .kind(kind),
      .stale(stale),
      .maint_kind(maint_kind),
      .maint_action(maint_action),
      .maint_sectors(maint_sectors),
      .maint_tag(maint_tag),
      .maint_way(maint_way),
      .managed(managed),
      .row(row),
      .setword(setword),
      .set(set),
      .entry(entry),
      .req_addr(req_addr),
      .line(line),
      .cur_gen(cur_gen),
      .write_wait(write_wait),
      .match_id(match_id),
      .free_trk(free_trk),
      .look_format(look_format),
      .look_clear(look_clear),
      .lru(lru),
      .new_pair(new_pair),
      .way_managed(way_managed),
      .wbb_spare(wbb_spare),
      .wbb_alloc_id(wbb_alloc_id),
      .mt_entry(mt_entry),
      .mt_found(mt_found),
      .mt_managed(mt_managed),
      .mt_pending(mt_pending),
      .mt_partner(mt_partner),
      .mt_even(mt_even),
      .mt_two(mt_two),
      .mt_evict(mt_evict),
      .mt_ev_way(mt_ev_way),
      .mt_ev_dirty(mt_ev_dirty),
      .mt_ev_entry(mt_ev_entry),
      .mt_ev_addr(mt_ev_addr),
      .bk_way(bk_way),
      .bk_hit(bk_hit),
      .bk_pending(bk_pending),
      .bk_even(bk_even),
      .bk_odd(bk_odd),
      .bk_addr(bk_addr),
      .bk_fetch(bk_fetch),
      .two_evictions(two_evictions),
      .ev_way0(ev_way0),
      .ev_way1(ev_way1),
      .row_we(maint_row_we),
      .row_new(maint_row_new),
      .setword_we(maint_setword_we),
      .setword_new(maint_setword_new),
      .mac_valid(maint_mac_valid),
      .mac(maint_mac),
      .wbb_alloc(maint_wbb_alloc),
      .wbb_addr(maint_wbb_addr),
      .cmd_alloc(maint_cmd_alloc),
      .alloc_info(maint_alloc_info),
      .code_push(maint_code_push),
      .code_raw(maint_code_raw),
      .code_read(maint_code_read),
      .respin(maint_respin),
      .evict_alloc(maint_evict_alloc),
      .evict_even(maint_evict_even),
      .maint_status(maint_status),
      .maint_write(maint_write)
  );

  thb_l2_tag_act u_act (
      .valid(valid),
      .err(err),
      .maint_row_we(maint_row_we),
      .maint_row_new(maint_row_new),
      .maint_setword_we(maint_setword_we),
      .maint_setword_new(maint_setword_new),
      .maint_mac_valid(maint_mac_valid),
      .maint_mac(maint_mac),
      .maint_wbb_alloc(maint_wbb_alloc),
      .maint_wbb_addr(maint_wbb_addr),
      .maint_cmd_alloc(maint_cmd_alloc),
      .maint_alloc_info(maint_alloc_info),
      .maint_code_push(maint_code_push),
      .maint_code_raw(maint_code_raw),
      .maint_code_read(maint_code_read),
      .maint_respin(maint_respin),
      .maint_evict_alloc(maint_evict_alloc),
      .maint_evict_even(maint_evict_even),
      .amo_l2(amo_l2),
      .amo_mem(amo_mem),
      .amo_sector(amo_sector),
      .block_evicted(block_evicted),
      .cur_gen(cur_gen),
      .decision(decision),
      .deferred(deferred),
      .eff_full(eff_full),
      .eff_touched(eff_touched),
      .empty_write(empty_write),
      .entry(entry),
      .ev_addr(ev_addr),
      .ev_addr0(ev_addr0),
      .ev_addr1(ev_addr1),
      .block_dirty(block_dirty),
      .ev_dirty(ev_dirty),
      .ev_dirty0(ev_dirty0),
      .ev_dirty1(ev_dirty1),
      .ev_entry(ev_entry),
      .ev_entry0(ev_entry0),
      .ev_entry1(ev_entry1),
      .ev_hidden(ev_hidden),
      .ev_pair_mode(ev_pair_mode),
      .ev_way(ev_way),
      .ev_way0(ev_way0),
      .ev_way1(ev_way1),
      .final_entry(final_entry),
      .final_op(final_op),
      .first_pass(first_pass),
      .first_sector(first_sector),
      .sector_count(sector_count),
      .fresh_entry(fresh_entry),
      .pair_entry0(pair_entry0),
      .pair_entry1(pair_entry1),
      .free_trk(free_trk),
      .full(full),
      .hit(hit),
      .hit_dirty(hit_dirty),
      .hit_entry(hit_entry),
      .hit_partner(hit_partner),
      .hit_partner_dirty(hit_partner_dirty),
      .hit_pending(hit_pending),
      .hit_poison(hit_poison),
      .hit_trk(hit_trk),
      .hit_valid(hit_valid),
      .hit_way(hit_way),
      .span_first(span_first),
      .span_last(span_last),
      .holder(holder),
      .is_read(is_read),
      .is_write(is_write),
      .kind(kind),
      .left(left),
      .line(line),
      .line_poison(line_poison),
      .look_clear(look_clear),
      .look_format(look_format),
      .lru(lru),
      .managed(managed),
      .match_id(match_id),
      .na_line(na_line),
      .na_trk(na_trk),
      .new_pair(new_pair),
      .nonalloc_write(nonalloc_write),
      .pair_final0(pair_final0),
      .pair_final1(pair_final1),
      .pair_op(pair_op),
      .pair_op_way(pair_op_way),
      .park_target(park_target),
      .partner_way(partner_way),
      .req_addr(req_addr),
      .req_halves(req_halves),
      .req_sectors(req_sectors),
      .reuse_short(reuse_short),
      .reuse_stale(reuse_stale),
      .refetch_stale(refetch_stale),
      .row(row),
      .serve_agent_write(serve_agent_write),
      .set(set),
      .set_parked(set_parked),
      .setword(setword),
      .syscoh(syscoh),
      .ti(ti),
      .touched(touched),
      .trk(trk),
      .victim(victim),
      .way_managed(way_managed),
      .wbb_alloc_id(wbb_alloc_id),
      .wbb_id(wbb_id),
      .wbb_spare(wbb_spare),
      .wbb_valid(wbb_valid),
      .write_clean(write_clean),
      .write_halves(write_halves),
      .write_wait(write_wait),
      .acq_push(acq_push),
      .alloc_info(alloc_info),
      .bar_push(bar_push),
      .cmd_alloc(cmd_alloc),
      .cmd_clean_poison(cmd_clean_poison),
      .cmd_defer(cmd_defer),
      .cmd_inflight_dec(cmd_inflight_dec),
      .cmd_join(cmd_join),
      .cmd_line_done(cmd_line_done),
      .cmd_own_done(cmd_own_done),
      .cmd_park(cmd_park),
      .cmd_park_move(cmd_park_move),
      .cmd_hold(cmd_hold),
      .cmd_park_pop(cmd_park_pop),
      .cmd_part_done(cmd_part_done),
      .cmd_reuse(cmd_reuse),
      .cmd_sectors(cmd_sectors),
      .cmd_set_wbb(cmd_set_wbb),
      .cmd_stale(cmd_stale),
      .cmd_trk(cmd_trk),
      .cmd_trk2(cmd_trk2),
      .cmd_wbb_id(cmd_wbb_id),
      .cmd_written(cmd_written),
      .code_push(code_push),
      .code_raw(code_raw),
      .code_read(code_read),
      .defer_dec(defer_dec),
      .defer_inc(defer_inc),
      .mac(mac),
      .mac_valid(mac_valid),
      .na_insert(na_insert),
      .na_remove(na_remove),
      .release_resv(release_resv),
      .respin(respin),
      .split(split),
      .split_mac(split_mac),
      .split_addr(split_addr),
      .split_room(split_room),
      .two_evictions(two_evictions),
      .row_new(row_new),
      .row_we(row_we),
      .setword_new(setword_new),
      .setword_we(setword_we),
      .wack(wack),
      .wack_err(wack_err),
      .wbb_addr(wbb_addr),
      .wbb_alloc(wbb_alloc)
  );

  wire unused_ok;
  assign unused_ok = &{1'b0, deferred_epoch, epoch, req_addr};

endmodule
