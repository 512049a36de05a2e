// =============================================================================
// thb_l2_tag_req.v
// Actions of a request that looks up its set
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_req (
    input  wire                              lookup_kind,
    input  wire                              amo_l2,
    input  wire                              amo_mem,
    input  wire [                       3:0] amo_sector,
    input  wire                              cur_gen,
    input  wire [                       4:0] decision,
    input  wire                              deferred,
    input  wire [                       3:0] eff_full,
    input  wire                              empty_write,
    input  wire [        `THB_L2_WAIT_W-1:0] entry,
    input  wire                              ev_pair_mode,
    input  wire [                       3:0] ev_way0,
    input  wire [                       3:0] ev_way1,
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
    input  wire                              is_write,
    input  wire [                       2:0] kind,
    input  wire [                       2:0] left,
    input  wire [                      32:0] line,
    input  wire [                      31:0] look_clear,
    input  wire [           `THB_ZFMT_W-1:0] look_format,
    input  wire [         `THB_L2_LRU_W-1:0] lru,
    input  wire                              managed,
    input  wire [         `THB_L2_WBB_W-1:0] match_id,
    input  wire [         `THB_L2_TRK_W-1:0] na_trk,
    input  wire [                       2:0] new_pair,
    input  wire                              nonalloc_write,
    input  wire [         `THB_L2_TRK_W-1:0] park_target,
    input  wire [                       3:0] partner_way,
    input  wire [           `THB_ADDR_W-1:0] req_addr,
    input  wire [                       1:0] req_halves,
    input  wire [                       3:0] req_sectors,
    input  wire                              reuse_short,
    input  wire                              reuse_stale,
    input  wire                              refetch_stale,
    input  wire [`THB_L2_WAYS*`THB_TE_W-1:0] row,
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
    input  wire                              wbb_valid,
    input  wire [                       1:0] write_halves,
    input  wire                              write_wait,
    output reg                               acq_push,
    output reg  [             `THB_TA_W-1:0] alloc_info,
    output reg                               bar_push,
    output reg                               cmd_alloc,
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
    output reg                               cmd_set_wbb,
    output reg                               cmd_stale,
    output reg  [         `THB_L2_TRK_W-1:0] cmd_trk2,
    output reg                               code_read,
    output reg                               defer_dec,
    output reg                               defer_inc,
    output reg  [            `THB_MAC_W-1:0] mac,
    output reg                               mac_valid,
    output reg                               na_insert,
    output reg                               na_remove,
    output reg                               respin,
    output reg  [`THB_L2_WAYS*`THB_TE_W-1:0] row_new,
    output reg  [          `THB_L2_WAYS-1:0] row_we,
    output reg  [     `THB_L2_SETWORD_W-1:0] setword_new,
    output reg                               setword_we,
    output reg                               wack,
    output reg                               wack_err,
    output reg                               wbb_alloc
);

  localparam WAYS = `THB_L2_WAYS;
  localparam TE_W = `THB_TE_W;
  localparam TRK_W = `THB_L2_TRK_W;

  `include "l2/thb_l2_tag_codes.vh"

  `include "l2/thb_l2_plru.vh"
  `include "l2/thb_l2_evict.vh"

  wire parks;
  wire defers;

  assign parks  = (decision == D_PARK_SET) || (decision == D_PARK_ON);

  // A write to memory that waits behind other requests of its line takes its
  // WBB entry when it replays, so a read reissued ahead of it never waits on it
  assign defers = parks || (decision == D_JOIN_NA) || (decision == D_HOLD);

  // WBB entry of a write that goes to memory: taken now unless held already
  wire use_stored_wbb;
  wire [`THB_L2_WBB_W-1:0] write_wbb;

  assign use_stored_wbb = wbb_valid;

  // Other line of a hit in a pair
  wire [TE_W-1:0] partner_entry;

  assign partner_entry = row[hit_partner*TE_W+:TE_W];
  assign write_wbb = use_stored_wbb ? wbb_id : wbb_alloc_id;

  always @(*) begin
    row_we = {WAYS{1'b0}};
    row_new = row;
    setword_we = 1'b0;
    setword_new = setword;
    mac_valid = 1'b0;
    mac = {`THB_MAC_W{1'b0}};
    mac[`THB_MAC_SET_MSB:`THB_MAC_SET_LSB] = set;
    mac[`THB_MAC_ENTRY_MSB:`THB_MAC_ENTRY_LSB] = entry;
    wbb_alloc = 1'b0;
    cmd_alloc = 1'b0;
    cmd_reuse = 1'b0;
    alloc_info = {`THB_TA_W{1'b0}};
    alloc_info[`THB_TA_LINE_MSB:`THB_TA_LINE_LSB] = line;
    alloc_info[`THB_TA_GEN] = cur_gen;
    alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB] = entry;
    alloc_info[`THB_TA_WAIT] = write_wait;
    alloc_info[`THB_TA_WBB_MSB:`THB_TA_WBB_LSB] = match_id;
    cmd_join = 1'b0;
    cmd_park = 1'b0;
    cmd_park_pop = 1'b0;
    cmd_park_move = 1'b0;
    cmd_hold = 1'b0;
    cmd_line_done = 1'b0;
    cmd_inflight_dec = 1'b0;
    cmd_stale = 1'b0;
    cmd_trk2 = park_target;
    cmd_set_wbb = 1'b0;
    cmd_defer = 1'b0;
    cmd_part_done = 1'b0;
    cmd_own_done = 1'b0;
    defer_inc = 1'b0;
    defer_dec = 1'b0;
    wack = 1'b0;
    bar_push = 1'b0;
    acq_push = 1'b0;
    na_insert = 1'b0;
    na_remove = 1'b0;
    respin = 1'b0;
    wack_err = 1'b0;
    code_read = 1'b0;

    // ---- Requests: first decide and replays that look up the set
    if (lookup_kind) begin

      // Every write is ordered and acknowledged at its first decide
      if (first_pass && is_write) begin
        cmd_part_done = 1'b1;
        wack = (left == 3'd1);
      end

      // A write to memory takes its WBB entry unless it parks or is refused
      if (nonalloc_write && !empty_write && !defers && !use_stored_wbb) begin
        if (decision != D_MANAGED_ERR) begin
          wbb_alloc = 1'b1;
          if (decision != D_UNC_WRITE && decision != D_WT_MISS && decision != D_HIT_WT) begin
            cmd_set_wbb = 1'b1;
          end
        end
        if (deferred) begin
          defer_dec = 1'b1;
        end
      end
      if (nonalloc_write && !empty_write && defers && first_pass) begin
        cmd_defer = 1'b1;
        defer_inc = 1'b1;
      end

      // An atomic bound for memory that waits behind its line is counted as
      // a deferred write until it holds a tracker, so a barrier waits for it
      if (amo_mem && defers && first_pass) begin
        cmd_defer = 1'b1;
        defer_inc = 1'b1;
      end
      if (amo_mem && deferred && !defers) begin
        defer_dec = 1'b1;
      end

      // A parked replay that does not park again leaves its list
      if (kind == KIND_PARK && !(decision == D_PARK_ON)) begin
        cmd_park_pop = 1'b1;
        if (ti[`THB_TI_PARK_LAST] && set_parked && (holder == trk)) begin
          setword_we = 1'b1;
          setword_new[`THB_L2_LRU_W] = 1'b0;
        end
      end

      // A replay of a non-allocating tracker's list
      if (kind == KIND_LINE) begin
        cmd_inflight_dec = 1'b1;
        if (decision != D_REUSE_NA && decision != D_HOLD && final_op) begin
          cmd_line_done = 1'b1;
          na_remove = 1'b1;
        end
      end

      case (decision)
        D_EMPTY: begin
          cmd_own_done = 1'b1;
        end
        D_MANAGED_ERR: begin
          if (is_write) begin
            cmd_own_done = 1'b1;
            wack_err = 1'b1;
          end else begin
            mac_valid = 1'b1;
            mac[`THB_MAC_RD] = 1'b1;
            mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = req_halves;
            mac[`THB_MAC_ERR] = 1'b1;
          end
        end
        D_RESPIN: begin
          // Only one eviction fits a decide, so the even line is written back
          // now and left clean, and the operation is replayed
          respin = 1'b1;
        end
        D_HOLD: begin
          cmd_hold = 1'b1;
        end
        D_PAIR_FILL, D_PAIR_NOFILL: begin
          row_we[ev_way0] = 1'b1;
          row_we[ev_way1] = 1'b1;
          row_new[ev_way0*TE_W+:TE_W] = pair_entry0;
          row_new[ev_way1*TE_W+:TE_W] = pair_entry1;
          setword_we = 1'b1;
          setword_new[`THB_L2_LRU_W-1:0] = plru_touch(lru, {new_pair, req_addr[7]});
          mac_valid = 1'b1;
          if (decision == D_PAIR_NOFILL) begin
            mac[`THB_MAC_WR] = 1'b1;
            mac[`THB_MAC_ARRAY] = 1'b1;
            mac[`THB_MAC_WAY_MSB:`THB_MAC_WAY_LSB] = {new_pair, req_addr[7]};
            mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = write_halves;
            mac[`THB_MAC_SECT_MSB:`THB_MAC_SECT_LSB] = 4'hF;
          end else begin
            cmd_alloc = 1'b1;
            alloc_info[`THB_TA_WAY_MSB:`THB_TA_WAY_LSB] = {new_pair, 1'b0};
            alloc_info[`THB_TA_FIRST_MSB:`THB_TA_FIRST_LSB] = 2'd0;
            alloc_info[`THB_TA_COUNT_MSB:`THB_TA_COUNT_LSB] = 3'd4;
            alloc_info[`THB_TA_PAIR] = 1'b1;
            alloc_info[`THB_TA_FMT_MSB:`THB_TA_FMT_LSB] = look_format;
            alloc_info[`THB_TA_CLEAR_MSB:`THB_TA_CLEAR_LSB] = look_clear;
            code_read = 1'b1;
            mac[`THB_MAC_START] = 1'b1;
            mac[`THB_MAC_TRK_MSB:`THB_MAC_TRK_LSB] = free_trk;
          end
        end
        D_JOIN_NA: begin
          cmd_join = 1'b1;
          cmd_trk2 = na_trk;
        end
        D_ALLOC_NA, D_REUSE_NA: begin
          // A replay from a list holds no WBB reservation, so a drop that
          // writes back dirty sectors waits for a spare entry
          if (reuse_short) begin
            respin = 1'b1;
          end else begin
            cmd_alloc = (decision == D_ALLOC_NA);
            cmd_reuse = (decision == D_REUSE_NA);
            alloc_info[`THB_TA_NA] = 1'b1;
            alloc_info[`THB_TA_FIRST_MSB:`THB_TA_FIRST_LSB] = first_sector;
            alloc_info[`THB_TA_COUNT_MSB:`THB_TA_COUNT_LSB] = sector_count;
            // A stale refetch reads memory for itself alone, so no later
            // request of the cached line joins it
            na_insert = (decision == D_ALLOC_NA) && !refetch_stale;
            mac_valid = 1'b1;
            mac[`THB_MAC_START] = 1'b1;
            mac[`THB_MAC_TRK_MSB:`THB_MAC_TRK_LSB] = cmd_alloc ? free_trk : trk;

            // An atomic sent to memory drops the cached copy and writes back its
            // dirty sectors first. The tracker then waits for that write.
            if (amo_mem && hit && !hit_pending) begin
              row_we[hit_way] = 1'b1;
              row_new[hit_way*TE_W+:TE_W] = {TE_W{1'b0}};
              if ((hit_dirty & hit_valid) != 4'd0) begin
                wbb_alloc = 1'b1;
                alloc_info[`THB_TA_WAIT] = 1'b1;
                alloc_info[`THB_TA_WBB_MSB:`THB_TA_WBB_LSB] = wbb_alloc_id;
                mac = with_eviction(mac, hit_way, hit_entry, hit_dirty & hit_valid, 1'b0,
                                    wbb_alloc_id);
              end
            end

            // The cached tracker that still owns the line read it before the
            // atomic, so its fill installs nothing. Parking here would let
            // the reads behind the atomic in the list overtake it.
            if (reuse_stale) begin
              cmd_stale = 1'b1;
              cmd_trk2 = hit_trk;
              // Later accesses park until the fill is done, as for a fill of
              // an older generation
              row_we[hit_way] = 1'b1;
              row_new[hit_way*TE_W+`THB_TE_SYSGEN] = !cur_gen;
            end
          end
        end
        D_UNC_WRITE, D_WT_MISS: begin
          mac_valid = 1'b1;
          mac[`THB_MAC_WR] = 1'b1;
          mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = write_halves;
          mac[`THB_MAC_WBB] = 1'b1;
          mac[`THB_MAC_WBB_MSB:`THB_MAC_WBB_LSB] = write_wbb;
        end
        D_PARK_SET: begin
          cmd_park = 1'b1;
          cmd_trk2 = holder;
        end
        D_PARK_ON: begin
          if (kind == KIND_PARK) begin
            cmd_park_move = 1'b1;
          end else begin
            cmd_park = 1'b1;
          end
          setword_we = 1'b1;
          setword_new[`THB_L2_LRU_W] = 1'b1;
          setword_new[`THB_L2_SETWORD_W-1:`THB_L2_LRU_W+1] = park_target;
        end
        D_JOIN: begin
          cmd_join = 1'b1;
          cmd_trk2 = hit_trk;
        end
        D_HIT_READ: begin
          mac_valid = 1'b1;
          mac[`THB_MAC_RD] = 1'b1;
          mac[`THB_MAC_WAY_MSB:`THB_MAC_WAY_LSB] = hit_way;
          mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = req_halves;
          mac[`THB_MAC_POIS_MSB:`THB_MAC_POIS_LSB] = hit_poison & req_sectors;
          mac[`THB_MAC_CLEAN] = managed ?
              (hit_entry[`THB_TE_MANAGED] && !hit_entry[`THB_TE_WRITTEN]) :
              ((hit_dirty & req_sectors) == 4'd0);
          setword_we = 1'b1;
          setword_new[`THB_L2_LRU_W-1:0] = plru_touch(lru, hit_way);
        end
        D_HIT_WRITE, D_HIT_WT: begin
          mac_valid = 1'b1;
          mac[`THB_MAC_WR] = !amo_l2;
          mac[`THB_MAC_RD] = amo_l2;
          mac[`THB_MAC_AMO] = amo_l2;
          mac[`THB_MAC_POIS_MSB:`THB_MAC_POIS_LSB] = amo_l2 ? (hit_poison & amo_sector) : 4'd0;
          mac[`THB_MAC_ARRAY] = 1'b1;
          mac[`THB_MAC_WAY_MSB:`THB_MAC_WAY_LSB] = hit_way;
          mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = amo_l2 ? req_halves : write_halves;
          mac[`THB_MAC_SECT_MSB:`THB_MAC_SECT_LSB] = (decision == D_HIT_WT) ? hit_valid : 4'hF;
          mac[`THB_MAC_WBB] = (decision == D_HIT_WT);
          mac[`THB_MAC_WBB_MSB:`THB_MAC_WBB_LSB] = write_wbb;
          setword_we = 1'b1;
          setword_new[`THB_L2_LRU_W-1:0] = plru_touch(lru, hit_way);
          if (decision == D_HIT_WRITE && way_managed[hit_way]) begin
            row_new[hit_way*TE_W+`THB_TE_DIRTY_LSB+:4] = 4'hF;
            row_new[hit_partner*TE_W+`THB_TE_DIRTY_LSB+:4] = 4'hF;
            row_new[hit_way*TE_W+`THB_TE_POISON_LSB+:4] = hit_poison & ~eff_full;
            row_new[hit_way*TE_W+`THB_TE_WRITTEN] = 1'b1;
            row_we[hit_way] = (hit_dirty != 4'hF) || ((hit_poison & eff_full) != 4'd0) ||
                !hit_entry[`THB_TE_WRITTEN];
            row_we[hit_partner] = (hit_partner_dirty != 4'hF);
          end else if (decision == D_HIT_WRITE && amo_l2) begin
            // An atomic on a poisoned word fails and leaves the sector clean
            row_new[hit_way*TE_W+`THB_TE_DIRTY_LSB+:4] = hit_dirty | (amo_sector & ~hit_poison);
            row_we[hit_way] = ((amo_sector & ~hit_poison & ~hit_dirty) != 4'd0);
          end else if (decision == D_HIT_WRITE) begin
            row_new[hit_way*TE_W+`THB_TE_DIRTY_LSB+:4] = hit_dirty | touched;
            row_new[hit_way*TE_W+`THB_TE_VALID_LSB+:4] = hit_valid | full;
            row_new[hit_way*TE_W+`THB_TE_POISON_LSB+:4] = hit_poison & ~full;
            row_we[hit_way] = ((hit_dirty | touched) != hit_dirty) ||
                ((hit_valid | full) != hit_valid) || ((hit_poison & full) != 4'd0);
          end
        end
        D_SECTOR_MISS: begin
          cmd_alloc = 1'b1;
          alloc_info[`THB_TA_WAY_MSB:`THB_TA_WAY_LSB] = hit_way;
          alloc_info[`THB_TA_FIRST_MSB:`THB_TA_FIRST_LSB] = span_first;
          alloc_info[`THB_TA_COUNT_MSB:`THB_TA_COUNT_LSB] =
              {1'b0, 2'd3 - span_last} - {1'b0, span_first} + 3'd1;
          alloc_info[`THB_TA_SYSCOH] = hit_entry[`THB_TE_SYSCOH];
          alloc_info[`THB_TA_VALID_MSB:`THB_TA_VALID_LSB] = hit_valid;
          alloc_info[`THB_TA_DIRTY_MSB:`THB_TA_DIRTY_LSB] = hit_dirty;
          alloc_info[`THB_TA_POISON_MSB:`THB_TA_POISON_LSB] = hit_poison;
          row_new[hit_way*TE_W+`THB_TE_PENDING] = 1'b1;
          row_new[hit_way*TE_W+`THB_TE_TRK_LSB+:TRK_W] = free_trk;
          row_we[hit_way] = 1'b1;
          setword_we = 1'b1;
          setword_new[`THB_L2_LRU_W-1:0] = plru_touch(lru, hit_way);
          mac_valid = 1'b1;
          mac[`THB_MAC_START] = 1'b1;
          mac[`THB_MAC_TRK_MSB:`THB_MAC_TRK_LSB] = free_trk;

          // A managed line that no client wrote is fetched again from a
          // fresh decode of its block, and the other line is kept. Both
          // entries go pending on the tracker, so every request to the block
          // joins it and neither way can be a victim.
          if (managed && hit_entry[`THB_TE_MANAGED]) begin
            alloc_info[`THB_TA_FIRST_MSB:`THB_TA_FIRST_LSB] = 2'd0;
            alloc_info[`THB_TA_COUNT_MSB:`THB_TA_COUNT_LSB] = 3'd4;
            alloc_info[`THB_TA_VALID_MSB:`THB_TA_VALID_LSB] = 4'hF;
            alloc_info[`THB_TA_POISON_MSB:`THB_TA_POISON_LSB] = partner_entry[`THB_TE_POISON_MSB:`THB_TE_POISON_LSB];
            alloc_info[`THB_TA_PAIR] = 1'b1;
            alloc_info[`THB_TA_ONE] = 1'b1;
            alloc_info[`THB_TA_KEEP_WRITTEN] = partner_entry[`THB_TE_WRITTEN];
            alloc_info[`THB_TA_KEEP_RAW] = hit_entry[`THB_TE_RAW];
            alloc_info[`THB_TA_FMT_MSB:`THB_TA_FMT_LSB] = look_format;
            alloc_info[`THB_TA_CLEAR_MSB:`THB_TA_CLEAR_LSB] = look_clear;
            row_new[hit_partner*TE_W+`THB_TE_PENDING] = 1'b1;
            row_new[hit_partner*TE_W+`THB_TE_TRK_LSB+:TRK_W] = free_trk;
            row_we[hit_partner] = 1'b1;
            code_read = 1'b1;
          end
        end
        D_ALLOC_NOFILL, D_ALLOC_FILL: begin
          // A managed victim takes its partner with it
          if (ev_pair_mode) begin
            row_we[partner_way] = 1'b1;
            row_new[partner_way*TE_W+:TE_W] = {TE_W{1'b0}};
          end
          row_we[victim] = 1'b1;
          row_new[victim*TE_W+:TE_W] = fresh_entry;
          setword_we = 1'b1;
          setword_new[`THB_L2_LRU_W-1:0] = plru_touch(lru, victim);
          mac_valid = 1'b1;
          if (decision == D_ALLOC_NOFILL) begin
            row_new[victim*TE_W+`THB_TE_VALID_LSB+:4] = full;
            row_new[victim*TE_W+`THB_TE_DIRTY_LSB+:4] = touched;
            row_new[victim*TE_W+`THB_TE_SYSCOH] = 1'b0;
            mac[`THB_MAC_WR] = 1'b1;
            mac[`THB_MAC_ARRAY] = 1'b1;
            mac[`THB_MAC_WAY_MSB:`THB_MAC_WAY_LSB] = victim;
            mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = write_halves;
            mac[`THB_MAC_SECT_MSB:`THB_MAC_SECT_LSB] = 4'hF;
          end else begin
            cmd_alloc = 1'b1;
            alloc_info[`THB_TA_WAY_MSB:`THB_TA_WAY_LSB] = victim;
            alloc_info[`THB_TA_FIRST_MSB:`THB_TA_FIRST_LSB] = 2'd0;
            alloc_info[`THB_TA_COUNT_MSB:`THB_TA_COUNT_LSB] = 3'd4;
            alloc_info[`THB_TA_SYSCOH] = syscoh;
            row_new[victim*TE_W+`THB_TE_PENDING] = 1'b1;
            row_new[victim*TE_W+`THB_TE_TRK_LSB+:TRK_W] = free_trk;
            mac[`THB_MAC_START] = 1'b1;
            mac[`THB_MAC_TRK_MSB:`THB_MAC_TRK_LSB] = free_trk;
          end
        end
        D_ATOMIC: begin
          mac_valid = 1'b1;
          mac[`THB_MAC_RD] = 1'b1;
          mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = req_addr[6] ? 2'b10 : 2'b01;
          mac[`THB_MAC_ERR] = 1'b1;
        end
        D_BARRIER: begin
          bar_push = 1'b1;
          cmd_own_done = 1'b1;
        end
        D_ACQUIRE: begin
          acq_push = 1'b1;
          cmd_own_done = 1'b1;
        end
        default: ;
      endcase
    end
  end

  wire unused_ok;
  assign unused_ok = &{1'b0, req_addr, ti, partner_entry};

endmodule
