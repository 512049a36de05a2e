// =============================================================================
// thb_l2_tag_act.v
// Tag and tracker actions of a decision
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_act (
    input  wire                              valid,
    input  wire                              err,
    input  wire [          `THB_L2_WAYS-1:0] maint_row_we,
    input  wire [`THB_L2_WAYS*`THB_TE_W-1:0] maint_row_new,
    input  wire                              maint_setword_we,
    input  wire [     `THB_L2_SETWORD_W-1:0] maint_setword_new,
    input  wire                              maint_mac_valid,
    input  wire [            `THB_MAC_W-1:0] maint_mac,
    input  wire                              maint_wbb_alloc,
    input  wire [           `THB_ADDR_W-1:0] maint_wbb_addr,
    input  wire                              maint_cmd_alloc,
    input  wire [             `THB_TA_W-1:0] maint_alloc_info,
    input  wire                              maint_code_push,
    input  wire                              maint_code_raw,
    input  wire                              maint_code_read,
    input  wire                              maint_respin,
    input  wire                              maint_evict_alloc,
    input  wire                              maint_evict_even,
    input  wire                              amo_l2,
    input  wire                              amo_mem,
    input  wire [                       3:0] amo_sector,
    input  wire                              block_evicted,
    input  wire                              cur_gen,
    input  wire [                       4:0] decision,
    input  wire                              deferred,
    input  wire [                       3:0] eff_full,
    input  wire [                       3:0] eff_touched,
    input  wire                              empty_write,
    input  wire [        `THB_L2_WAIT_W-1:0] entry,
    input  wire [           `THB_ADDR_W-1:0] ev_addr,
    input  wire [           `THB_ADDR_W-1:0] ev_addr0,
    input  wire [           `THB_ADDR_W-1:0] ev_addr1,
    input  wire                              block_dirty,
    input  wire [                       3:0] ev_dirty,
    input  wire [                       3:0] ev_dirty0,
    input  wire [                       3:0] ev_dirty1,
    input  wire [             `THB_TE_W-1:0] ev_entry,
    input  wire [             `THB_TE_W-1:0] ev_entry0,
    input  wire [             `THB_TE_W-1:0] ev_entry1,
    input  wire                              ev_hidden,
    input  wire                              ev_pair_mode,
    input  wire [                       3:0] ev_way,
    input  wire [                       3:0] ev_way0,
    input  wire [                       3:0] ev_way1,
    input  wire [             `THB_TE_W-1:0] final_entry,
    input  wire                              final_op,
    input  wire                              first_pass,
    input  wire [                       1:0] first_sector,
    input  wire [                       2:0] sector_count,
    input  wire [             `THB_TE_W-1:0] fresh_entry,
    input  wire [             `THB_TE_W-1:0] pair_entry0,
    input  wire [             `THB_TE_W-1:0] pair_entry1,
    input  wire [         `THB_L2_TRK_W-1:0] free_trk,
    input  wire [                       3:0] full,
    input  wire                              hit,
    input  wire [                       3:0] hit_dirty,
    input  wire [             `THB_TE_W-1:0] hit_entry,
    input  wire [                       3:0] hit_partner,
    input  wire [                       3:0] hit_partner_dirty,
    input  wire                              hit_pending,
    input  wire [                       3:0] hit_poison,
    input  wire [         `THB_L2_TRK_W-1:0] hit_trk,
    input  wire [                       3:0] hit_valid,
    input  wire [                       3:0] hit_way,
    input  wire [                       1:0] span_first,
    input  wire [                       1:0] span_last,
    input  wire [         `THB_L2_TRK_W-1:0] holder,
    input  wire                              is_read,
    input  wire                              is_write,
    input  wire [                       2:0] kind,
    input  wire [                       2:0] left,
    input  wire [                      32:0] line,
    input  wire [                       3:0] line_poison,
    input  wire [                      31:0] look_clear,
    input  wire [           `THB_ZFMT_W-1:0] look_format,
    input  wire [         `THB_L2_LRU_W-1:0] lru,
    input  wire                              managed,
    input  wire [         `THB_L2_WBB_W-1:0] match_id,
    input  wire                              na_line,
    input  wire [         `THB_L2_TRK_W-1:0] na_trk,
    input  wire [                       2:0] new_pair,
    input  wire                              nonalloc_write,
    input  wire [             `THB_TE_W-1:0] pair_final0,
    input  wire [             `THB_TE_W-1:0] pair_final1,
    input  wire                              pair_op,
    input  wire [                       3:0] pair_op_way,
    input  wire [         `THB_L2_TRK_W-1:0] park_target,
    input  wire [                       3:0] partner_way,
    input  wire [           `THB_ADDR_W-1:0] req_addr,
    input  wire [                       1:0] req_halves,
    input  wire [                       3:0] req_sectors,
    input  wire                              reuse_short,
    input  wire                              reuse_stale,
    input  wire                              refetch_stale,
    input  wire [`THB_L2_WAYS*`THB_TE_W-1:0] row,
    input  wire                              serve_agent_write,
    input  wire [         `THB_L2_SET_W-1:0] set,
    input  wire                              set_parked,
    input  wire [     `THB_L2_SETWORD_W-1:0] setword,
    input  wire                              syscoh,
    input  wire [             `THB_TI_W-1:0] ti,
    input  wire [                       3:0] touched,
    input  wire [         `THB_L2_TRK_W-1:0] trk,
    input  wire [                       3:0] victim,
    input  wire [          `THB_L2_WAYS-1:0] way_managed,
    input  wire [         `THB_L2_WBB_W-1:0] wbb_alloc_id,
    input  wire [         `THB_L2_WBB_W-1:0] wbb_id,
    input  wire                              wbb_spare,
    input  wire                              wbb_valid,
    input  wire [                       3:0] write_clean,
    input  wire [                       1:0] write_halves,
    input  wire                              write_wait,
    input  wire                              split_room,
    input  wire                              two_evictions,
    output reg                               acq_push,
    output reg  [             `THB_TA_W-1:0] alloc_info,
    output reg                               bar_push,
    output reg                               cmd_alloc,
    output reg  [                       3:0] cmd_clean_poison,
    output reg                               cmd_defer,
    output reg                               cmd_inflight_dec,
    output reg                               cmd_join,
    output reg                               cmd_line_done,
    output reg                               cmd_own_done,
    output reg                               cmd_park,
    output reg                               cmd_park_move,
    output reg                               cmd_hold,
    output reg                               cmd_park_pop,
    output reg                               cmd_part_done,
    output reg                               cmd_reuse,
    output reg  [                       3:0] cmd_sectors,
    output reg                               cmd_set_wbb,
    output reg                               cmd_stale,
    output reg  [         `THB_L2_TRK_W-1:0] cmd_trk,
    output reg  [         `THB_L2_TRK_W-1:0] cmd_trk2,
    output reg  [         `THB_L2_WBB_W-1:0] cmd_wbb_id,
    output reg                               cmd_written,
    output reg                               code_push,
    output reg                               code_raw,
    output reg                               code_read,
    output reg                               defer_dec,
    output reg                               defer_inc,
    output reg  [            `THB_MAC_W-1:0] mac,
    output reg                               mac_valid,
    output reg                               na_insert,
    output reg                               na_remove,
    output reg                               release_resv,
    output reg                               respin,
    output wire                              split,
    output reg  [            `THB_MAC_W-1:0] split_mac,
    output reg  [           `THB_ADDR_W-1:0] split_addr,
    output reg  [`THB_L2_WAYS*`THB_TE_W-1:0] row_new,
    output reg  [          `THB_L2_WAYS-1:0] row_we,
    output reg  [     `THB_L2_SETWORD_W-1:0] setword_new,
    output reg                               setword_we,
    output reg                               wack,
    output reg                               wack_err,
    output reg  [           `THB_ADDR_W-1:0] wbb_addr,
    output reg                               wbb_alloc
);

  localparam TE_W = `THB_TE_W;

  `include "l2/thb_l2_tag_codes.vh"

  `include "l2/thb_l2_plru.vh"
  `include "l2/thb_l2_evict.vh"

  // ===========================================================================
  // Actions
  // ===========================================================================

  wire lookup_kind;
  wire evict_alloc;
  wire evict_even;

  assign lookup_kind = (kind == KIND_NEW) || (kind == KIND_PARK) || (kind == KIND_LINE && na_line);

  // Evictions of an allocation, and of the block fetch of a maintenance
  // operation, which ends in the same pair fill
  assign evict_alloc = (lookup_kind && ((decision == D_ALLOC_NOFILL) ||
                                        (decision == D_ALLOC_FILL) ||
                                        (decision == D_PAIR_FILL) ||
                                        (decision == D_PAIR_NOFILL))) || maint_evict_alloc;
  assign evict_even = (lookup_kind && (decision == D_RESPIN) && wbb_spare) || maint_evict_even;

  // An allocation that gives up a pair with two dirty lines
  assign split = lookup_kind && two_evictions && split_room &&
      ((decision == D_ALLOC_NOFILL) || (decision == D_ALLOC_FILL) ||
       (decision == D_PAIR_FILL) || (decision == D_PAIR_NOFILL));

  // Written mark of the line a pair operation reads
  wire pair_line_written;

  assign pair_line_written = req_addr[7] ?
      ((ti[`THB_TI_WRITTEN_HI_MSB:`THB_TI_WRITTEN_HI_LSB] != 4'd0) ||
       (ti[`THB_TI_ONE] && !ti[`THB_TI_WAY_LSB] && ti[`THB_TI_KEEP_WRITTEN])) :
      ((ti[`THB_TI_WRITTEN_MSB:`THB_TI_WRITTEN_LSB] != 4'd0) ||
       (ti[`THB_TI_ONE] && ti[`THB_TI_WAY_LSB] && ti[`THB_TI_KEEP_WRITTEN]));

  // Eviction-only macro of the even line
  reg [`THB_MAC_W-1:0] mac_base;

  always @(*) begin
    mac_base = {`THB_MAC_W{1'b0}};
    mac_base[`THB_MAC_SET_MSB:`THB_MAC_SET_LSB] = set;
    mac_base[`THB_MAC_ENTRY_MSB:`THB_MAC_ENTRY_LSB] = entry;
  end

  // Requests that look up the set
  wire                              req_acq_push;
  wire [             `THB_TA_W-1:0] req_alloc_info;
  wire                              req_bar_push;
  wire                              req_cmd_alloc;
  wire                              req_cmd_defer;
  wire                              req_cmd_inflight_dec;
  wire                              req_cmd_join;
  wire                              req_cmd_line_done;
  wire                              req_cmd_own_done;
  wire                              req_cmd_park;
  wire                              req_cmd_park_move;
  wire                              req_cmd_hold;
  wire                              req_cmd_park_pop;
  wire                              req_cmd_part_done;
  wire                              req_cmd_reuse;
  wire                              req_cmd_set_wbb;
  wire                              req_cmd_stale;
  wire [         `THB_L2_TRK_W-1:0] req_cmd_trk2;
  wire                              req_code_read;
  wire                              req_defer_dec;
  wire                              req_defer_inc;
  wire [            `THB_MAC_W-1:0] req_mac;
  wire                              req_mac_valid;
  wire                              req_na_insert;
  wire                              req_na_remove;
  wire                              req_respin;
  wire [`THB_L2_WAYS*`THB_TE_W-1:0] req_row_new;
  wire [          `THB_L2_WAYS-1:0] req_row_we;
  wire [     `THB_L2_SETWORD_W-1:0] req_setword_new;
  wire                              req_setword_we;
  wire                              req_wack;
  wire                              req_wack_err;
  wire                              req_wbb_alloc;

  thb_l2_tag_req u_req (
      .lookup_kind(lookup_kind),
      .amo_l2(amo_l2),
      .amo_mem(amo_mem),
      .amo_sector(amo_sector),
      .cur_gen(cur_gen),
      .decision(decision),
      .deferred(deferred),
      .eff_full(eff_full),
      .empty_write(empty_write),
      .entry(entry),
      .ev_pair_mode(ev_pair_mode),
      .ev_way0(ev_way0),
      .ev_way1(ev_way1),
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
      .is_write(is_write),
      .kind(kind),
      .left(left),
      .line(line),
      .look_clear(look_clear),
      .look_format(look_format),
      .lru(lru),
      .managed(managed),
      .match_id(match_id),
      .na_trk(na_trk),
      .new_pair(new_pair),
      .nonalloc_write(nonalloc_write),
      .park_target(park_target),
      .partner_way(partner_way),
      .req_addr(req_addr),
      .req_halves(req_halves),
      .req_sectors(req_sectors),
      .reuse_short(reuse_short),
      .reuse_stale(reuse_stale),
      .refetch_stale(refetch_stale),
      .row(row),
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
      .wbb_valid(wbb_valid),
      .write_halves(write_halves),
      .write_wait(write_wait),
      .acq_push(req_acq_push),
      .alloc_info(req_alloc_info),
      .bar_push(req_bar_push),
      .cmd_alloc(req_cmd_alloc),
      .cmd_defer(req_cmd_defer),
      .cmd_inflight_dec(req_cmd_inflight_dec),
      .cmd_join(req_cmd_join),
      .cmd_line_done(req_cmd_line_done),
      .cmd_own_done(req_cmd_own_done),
      .cmd_park(req_cmd_park),
      .cmd_park_move(req_cmd_park_move),
      .cmd_hold(req_cmd_hold),
      .cmd_park_pop(req_cmd_park_pop),
      .cmd_part_done(req_cmd_part_done),
      .cmd_reuse(req_cmd_reuse),
      .cmd_set_wbb(req_cmd_set_wbb),
      .cmd_stale(req_cmd_stale),
      .cmd_trk2(req_cmd_trk2),
      .code_read(req_code_read),
      .defer_dec(req_defer_dec),
      .defer_inc(req_defer_inc),
      .mac(req_mac),
      .mac_valid(req_mac_valid),
      .na_insert(req_na_insert),
      .na_remove(req_na_remove),
      .respin(req_respin),
      .row_new(req_row_new),
      .row_we(req_row_we),
      .setword_new(req_setword_new),
      .setword_we(req_setword_we),
      .wack(req_wack),
      .wack_err(req_wack_err),
      .wbb_alloc(req_wbb_alloc)
  );

  always @(*) begin
    row_we = req_row_we;
    row_new = req_row_new;
    setword_we = req_setword_we;
    setword_new = req_setword_new;
    mac_valid = req_mac_valid;
    mac = req_mac;
    wbb_alloc = req_wbb_alloc;
    wbb_addr = {req_addr[`THB_ADDR_W-1:7], 7'd0};
    cmd_alloc = req_cmd_alloc;
    cmd_reuse = req_cmd_reuse;
    alloc_info = req_alloc_info;
    cmd_join = req_cmd_join;
    cmd_park = req_cmd_park;
    cmd_park_pop = req_cmd_park_pop;
    cmd_park_move = req_cmd_park_move;
    cmd_hold = req_cmd_hold;
    cmd_line_done = req_cmd_line_done;
    cmd_inflight_dec = req_cmd_inflight_dec;
    cmd_written = 1'b0;
    cmd_stale = req_cmd_stale;
    cmd_clean_poison = 4'd0;
    cmd_trk = trk;
    cmd_trk2 = req_cmd_trk2;
    cmd_sectors = eff_touched;
    cmd_set_wbb = req_cmd_set_wbb;
    cmd_wbb_id = wbb_alloc_id;
    cmd_defer = req_cmd_defer;
    cmd_part_done = req_cmd_part_done;
    cmd_own_done = req_cmd_own_done;
    defer_inc = req_defer_inc;
    defer_dec = req_defer_dec;
    wack = req_wack;
    bar_push = req_bar_push;
    acq_push = req_acq_push;
    na_insert = req_na_insert;
    na_remove = req_na_remove;
    release_resv = (kind == KIND_NEW) || (kind == KIND_PARK);
    respin = req_respin;
    split_mac = {`THB_MAC_W{1'b0}};
    split_addr = ev_addr1;
    wack_err = req_wack_err;
    code_push = 1'b0;
    code_raw = 1'b0;
    code_read = req_code_read;

    // ---- Fill completion and line replays of a cached tracker
    if ((kind == KIND_FILL) || (kind == KIND_LINE && !na_line)) begin
      release_resv = 1'b0;
      cmd_inflight_dec = 1'b1;
      mac_valid = 1'b1;
      mac[`THB_MAC_WAY_MSB:`THB_MAC_WAY_LSB] = pair_op ? pair_op_way :
          ti[`THB_TI_WAY_MSB:`THB_TI_WAY_LSB];
      if ((kind == KIND_FILL) && na_line) begin
        mac_valid = 1'b0;
      end else if (ti[`THB_TI_SERVED]) begin
        // Answered by the decoded beats already
        mac_valid = 1'b0;
        cmd_own_done = 1'b1;
      end else if (is_read) begin
        mac[`THB_MAC_RD] = 1'b1;
        mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = req_halves;
        mac[`THB_MAC_ERR] = ti[`THB_TI_ERR];
        mac[`THB_MAC_POIS_MSB:`THB_MAC_POIS_LSB] = line_poison & req_sectors;
        // Sectors valid before the fill may hold a bad word, which is
        // refetched as for a hit when none of the asked sectors is dirty, or
        // when no client wrote the line of a pair
        mac[`THB_MAC_CLEAN] = !pair_op && (((ti[`THB_TI_DIRTY_MSB:`THB_TI_DIRTY_LSB] |
            ti[`THB_TI_WRITTEN_MSB:`THB_TI_WRITTEN_LSB]) & req_sectors) == 4'd0);
        if (pair_op) begin
          mac[`THB_MAC_CLEAN] = !ti[`THB_TI_ERR] && !pair_line_written;
        end
      end else if (amo_l2) begin
        mac[`THB_MAC_RD] = 1'b1;
        mac[`THB_MAC_AMO] = 1'b1;
        mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = req_halves;
        mac[`THB_MAC_ERR] = ti[`THB_TI_ERR];
        mac[`THB_MAC_POIS_MSB:`THB_MAC_POIS_LSB] = line_poison & amo_sector;
        cmd_written = serve_agent_write;
      end else if (is_write) begin
        mac[`THB_MAC_WR] = 1'b1;
        mac[`THB_MAC_ARRAY] = 1'b1;
        mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = write_halves;
        mac[`THB_MAC_SECT_MSB:`THB_MAC_SECT_LSB] = 4'hF;
        mac[`THB_MAC_WBB] = syscoh;
        mac[`THB_MAC_WBB_MSB:`THB_MAC_WBB_LSB] = wbb_id;
        cmd_written = serve_agent_write;
        cmd_clean_poison = pair_op ? (serve_agent_write ? full : 4'd0) : write_clean;
      end
      if (final_op && pair_op) begin
        cmd_line_done = 1'b1;
        row_we[{pair_op_way[3:1], 1'b0}] = 1'b1;
        row_we[{pair_op_way[3:1], 1'b1}] = 1'b1;
        row_new[{pair_op_way[3:1], 1'b0}*TE_W+:TE_W] = pair_final0;
        row_new[{pair_op_way[3:1], 1'b1}*TE_W+:TE_W] = pair_final1;
      end else if (final_op) begin
        cmd_line_done = 1'b1;
        row_we[ti[`THB_TI_WAY_MSB:`THB_TI_WAY_LSB]] = 1'b1;
        row_new[ti[`THB_TI_WAY_MSB:`THB_TI_WAY_LSB]*TE_W+:TE_W] = final_entry;
      end
    end

    // ---- Maintenance operations and the generation sweep
    if ((kind == KIND_MAINT) || (kind == KIND_SWEEP)) begin
      release_resv = 1'b0;
      row_we = maint_row_we;
      row_new = maint_row_new;
      setword_we = maint_setword_we;
      setword_new = maint_setword_new;
      mac_valid = maint_mac_valid;
      mac = maint_mac;
      wbb_alloc = maint_wbb_alloc;
      wbb_addr = maint_wbb_addr;
      cmd_alloc = maint_cmd_alloc;
      alloc_info = maint_alloc_info;
      code_push = maint_code_push;
      code_raw = maint_code_raw;
      code_read = maint_code_read;
      respin = maint_respin;
    end

    // ---- Eviction step
    // The ways an allocation gives up are written back. When two dirty lines
    // must go, both leave in this pass: the even line in this cycle's macro,
    // and the odd line with the operation's own macro in the next cycle. The
    // odd line's WBB entry is taken then. Without room for that, the even
    // line leaves now, clean, and the operation is replayed.
    if (evict_even) begin
      wbb_alloc = 1'b1;
      wbb_addr = ev_addr0;
      row_we[ev_way0] = 1'b1;
      row_new[ev_way0*TE_W+`THB_TE_DIRTY_LSB+:4] = 4'd0;
      mac_valid = 1'b1;
      mac = with_eviction(mac, ev_way0, ev_entry0, ev_dirty0, way_managed[ev_way0], wbb_alloc_id);
    end else if (split) begin
      split_mac = with_eviction(mac, ev_way1, ev_entry1, ev_dirty1, way_managed[ev_way1],
                                {`THB_L2_WBB_W{1'b0}});
      wbb_alloc = 1'b1;
      wbb_addr = ev_addr0;
      code_push = block_dirty;
      code_raw = ev_entry0[`THB_TE_RAW];
      mac = with_eviction(mac_base, ev_way0, ev_entry0, ev_dirty0, way_managed[ev_way0],
                          wbb_alloc_id);
    end else if (evict_alloc && ev_hidden) begin
      wbb_alloc = 1'b1;
      wbb_addr = ev_addr;
      code_push = block_evicted;
      code_raw = ev_entry[`THB_TE_RAW];
      mac = with_eviction(mac, ev_way, ev_entry, ev_dirty, way_managed[ev_way], wbb_alloc_id);
    end

    // ---- Issue
    // A killed operation issues nothing, and a respin only its eviction
    if (!valid || err) begin
      mac_valid = 1'b0;
      wbb_alloc = 1'b0;
    end
    if (!valid || err || respin) begin
      cmd_alloc = 1'b0;
      cmd_reuse = 1'b0;
      cmd_join = 1'b0;
      cmd_park = 1'b0;
      cmd_park_pop = 1'b0;
      cmd_park_move = 1'b0;
      cmd_hold = 1'b0;
      cmd_line_done = 1'b0;
      cmd_inflight_dec = 1'b0;
      cmd_written = 1'b0;
      cmd_stale = 1'b0;
      cmd_clean_poison = 4'd0;
      cmd_set_wbb = 1'b0;
      cmd_defer = 1'b0;
      cmd_part_done = 1'b0;
      cmd_own_done = 1'b0;
      defer_inc = 1'b0;
      defer_dec = 1'b0;
      wack = 1'b0;
      bar_push = 1'b0;
      acq_push = 1'b0;
      release_resv = 1'b0;
      code_push = 1'b0;
      code_read = 1'b0;
    end
  end

  wire unused_ok;
  assign unused_ok = &{1'b0, req_addr, ti, hit_entry, ev_entry, ev_entry0, ev_entry1};

endmodule
