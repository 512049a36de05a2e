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

  localparam KIND_NEW = 3'd0;
  localparam KIND_PARK = 3'd1;
  localparam KIND_LINE = 3'd3;
  localparam KIND_MAINT = 3'd5;

  localparam [1:0] MAINT_LINE = 2'd1;

  // Decisions of a lookup
  localparam D_NONE = 5'd0;
  localparam D_EMPTY = 5'd1;
  localparam D_JOIN_NA = 5'd2;
  localparam D_ALLOC_NA = 5'd3;
  localparam D_REUSE_NA = 5'd4;
  localparam D_UNC_WRITE = 5'd5;
  localparam D_PARK_SET = 5'd6;
  localparam D_PARK_ON = 5'd7;
  localparam D_JOIN = 5'd8;
  localparam D_HIT_READ = 5'd9;
  localparam D_HIT_WRITE = 5'd10;
  localparam D_HIT_WT = 5'd11;
  localparam D_SECTOR_MISS = 5'd12;
  localparam D_WT_MISS = 5'd13;
  localparam D_ALLOC_NOFILL = 5'd14;
  localparam D_ALLOC_FILL = 5'd15;
  localparam D_ATOMIC = 5'd16;
  localparam D_BARRIER = 5'd17;
  localparam D_ACQUIRE = 5'd18;
  localparam D_MANAGED_ERR = 5'd19;
  localparam D_PAIR_FILL = 5'd20;
  localparam D_PAIR_NOFILL = 5'd21;
  localparam D_RESPIN = 5'd22;

  // ===========================================================================
  // Request fields
  // ===========================================================================

  wire [   `THB_XOP_W-1:0] op;
  wire [ `THB_MTYPE_W-1:0] mtype;
  wire [  `THB_ADDR_W-1:0] req_addr;
  wire [  `THB_SIZE_W-1:0] size;
  wire                     is_read;
  wire                     is_write;
  wire                     na_read;
  wire                     unc_write;
  wire                     syscoh;
  wire                     empty_write;
  wire [`THB_L2_TAG_W-1:0] req_tag;
  reg  [              3:0] req_sectors;
  reg  [              1:0] req_halves;
  wire [              1:0] write_halves;
  wire                     first_pass;
  wire                     nonalloc_write;
  wire                     write_wait;
  wire                     is_amo;
  wire                     amo_mem;
  wire                     amo_l2;
  wire [              3:0] amo_sector;
  wire [              3:0] eff_touched;
  wire [              3:0] eff_full;

  assign op = desc[`THB_WD_OP_MSB:`THB_WD_OP_LSB];
  assign mtype = desc[`THB_WD_MTYPE_MSB:`THB_WD_MTYPE_LSB];
  assign req_addr = desc[`THB_WD_ADDR_MSB:`THB_WD_ADDR_LSB];
  assign size = desc[`THB_WD_SIZE_MSB:`THB_WD_SIZE_LSB];
  assign is_read = (op == `THB_XOP_READ);
  assign is_write = (op == `THB_XOP_WRITE);
  assign syscoh = (mtype == `THB_MTYPE_SYSTEM);
  assign na_read   = is_read && ((mtype == `THB_MTYPE_UNCACHED) ||
                                 (syscoh && desc[`THB_WD_SYSSCOPE]));
  assign unc_write = is_write && (mtype == `THB_MTYPE_UNCACHED);
  assign empty_write = is_write && (touched == 4'd0);
  assign nonalloc_write = is_write && (mtype != `THB_MTYPE_AGENT);
  assign req_tag = {req_addr[`THB_ADDR_W-1:`THB_L2_TAG_HI_LSB], req_addr[7]};
  assign line = req_addr[`THB_ADDR_W-1:7];
  assign cmd_hi = req_addr[7];
  assign first_pass = (kind == KIND_NEW);
  assign write_halves = {|touched[3:2], |touched[1:0]};

  // Atomics: a one-word write in the L2, or an AXI5 atomic off a system or
  // uncached page
  assign is_amo = (op == `THB_XOP_ATOMIC);
  assign amo_mem = is_amo && (mtype != `THB_MTYPE_AGENT);
  assign amo_l2 = is_amo && (mtype == `THB_MTYPE_AGENT);
  assign amo_sector = 4'b0001 << req_addr[6:5];
  assign eff_touched = amo_l2 ? amo_sector : touched;
  assign eff_full = amo_l2 ? 4'd0 : full;
  assign info = {
    desc[`THB_WD_CLUSTER_MSB:`THB_WD_CLUSTER_LSB],
    desc[`THB_WD_UNIT],
    desc[`THB_WD_INDEX_MSB:`THB_WD_INDEX_LSB]
  };

  always @(*) begin
    case (size)
      `THB_SIZE_32: req_sectors = 4'b0001 << req_addr[6:5];
      `THB_SIZE_64: req_sectors = req_addr[6] ? 4'b1100 : 4'b0011;
      default:      req_sectors = 4'b1111;
    endcase
    req_halves = (size == `THB_SIZE_32 || size == `THB_SIZE_64) ? (req_addr[6] ? 2'b10 : 2'b01) : 2'b11;
  end

  // A miss waits for the youngest WBB entry of its line, unless it completes now
  assign write_wait = match_hit && !(wdone_valid && (wdone_id == match_id));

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
  wire [              3:0] ev_dirty;
  wire [              3:0] ev_dirty0;
  wire [         TE_W-1:0] ev_entry;
  wire [         TE_W-1:0] ev_entry0;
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
      .ev_dirty(ev_dirty),
      .ev_dirty0(ev_dirty0),
      .ev_entry(ev_entry),
      .ev_entry0(ev_entry0),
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

  reg [4:0] decision;
  reg [TRK_W-1:0] park_target;

  // An atomic replayed from a list onto a line pending on an agent-coherent
  // cached tracker parks on it, because writes merged into that fill come
  // before the atomic. The rest of the list then parks behind it in order.
  wire reuse_wait;

  assign reuse_wait = amo_mem && hit && hit_pending && !hit_entry[`THB_TE_SYSCOH];

  always @(*) begin
    decision = D_NONE;
    park_target = plru_trk;
    if (is_amo && managed && (mtype != `THB_MTYPE_AGENT)) begin
      decision = D_ATOMIC;
    end else if (kind == KIND_NEW && op == `THB_XOP_SYS_BARRIER) begin
      decision = D_BARRIER;
    end else if (kind == KIND_NEW && op == `THB_XOP_SYS_ACQUIRE) begin
      decision = D_ACQUIRE;
    end else if (managed && (mtype != `THB_MTYPE_AGENT) && (is_read || is_write)) begin
      decision = D_MANAGED_ERR;
    end else if (quar_hit && (kind == KIND_NEW || kind == KIND_PARK ||
                              (kind == KIND_LINE && na_line && amo_mem)) &&
                 (is_write || is_amo) && !empty_write) begin
      // A write or atomic to a quarantined line fails and changes nothing,
      // and so does an atomic replayed from a list after its line failed
      decision = D_MANAGED_ERR;
    end else if (quar_set_hit && (kind == KIND_NEW || kind == KIND_PARK) && !hit &&
                 (is_read || is_write || is_amo) && !empty_write) begin
      // A miss to a quarantined set fails and takes no way, because a way
      // dropped by the tag error may still be filled by its tracker
      decision = D_MANAGED_ERR;
    end else if (empty_write) begin
      decision = D_EMPTY;
    end else if ((kind == KIND_NEW || kind == KIND_PARK) && na_hit) begin
      decision = D_JOIN_NA;
    end else if (kind == KIND_LINE && na_line && (is_read || amo_mem) && !set_parked &&
                 !reuse_wait) begin
      // Every read and atomic of the list stays on the tracker, so none
      // installs the line ahead of an atomic behind it
      decision = D_REUSE_NA;
    end else if (kind == KIND_NEW && set_parked) begin
      decision = D_PARK_SET;
    end else if (kind == KIND_LINE && na_line && set_parked) begin
      decision = D_PARK_SET;
    end else if (amo_mem && hit && hit_pending) begin
      decision = D_PARK_ON;
      park_target = hit_trk;
    end else if (na_read || amo_mem) begin
      decision = D_ALLOC_NA;
    end else if (unc_write) begin
      decision = D_UNC_WRITE;
    end else if (hit && hit_older) begin
      decision = D_PARK_ON;
      park_target = hit_trk;
    end else if (hit && hit_pending) begin
      decision = D_JOIN;
    end else if (hit) begin
      if (is_read) begin
        decision = ((req_sectors & ~hit_valid) == 4'd0) ? D_HIT_READ : D_SECTOR_MISS;
      end else if (syscoh) begin
        decision = D_HIT_WT;
      end else begin
        decision = (((eff_touched & ~eff_full) & ~hit_valid) == 4'd0) ? D_HIT_WRITE : D_SECTOR_MISS;
      end
    end else if (managed) begin
      if (!have_pair) begin
        decision = D_PARK_ON;
        park_target = pair_park_trk;
      end else if (two_evictions) begin
        decision = D_RESPIN;
      end else if (is_write && blk_full && (full == 4'hF) && !req_addr[7]) begin
        decision = D_PAIR_NOFILL;
      end else begin
        decision = D_PAIR_FILL;
      end
    end else if (is_write && syscoh) begin
      decision = D_WT_MISS;
    end else if (!have_victim) begin
      decision = D_PARK_ON;
      park_target = plru_trk;
    end else if (two_evictions) begin
      decision = D_RESPIN;
    end else if (is_write && (touched == full)) begin
      decision = D_ALLOC_NOFILL;
    end else begin
      decision = D_ALLOC_FILL;
    end
  end

  // Atomics replayed from a non-allocating list onto a line still cached
  wire reuse_short;
  wire reuse_stale;

  assign reuse_short = (decision == D_REUSE_NA) && amo_mem && hit && !hit_pending &&
      ((hit_dirty & hit_valid) != 4'd0) && !wbb_spare;
  assign reuse_stale = (decision == D_REUSE_NA) && amo_mem && hit && hit_pending &&
      hit_entry[`THB_TE_SYSCOH];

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

  thb_l2_tag_maint_act u_maint_act (
      .kind(kind),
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
      .block_evicted(block_evicted),
      .ev_way(ev_way),
      .ev_way0(ev_way0),
      .ev_way1(ev_way1),
      .ev_entry(ev_entry),
      .ev_entry0(ev_entry0),
      .ev_dirty(ev_dirty),
      .ev_dirty0(ev_dirty0),
      .ev_hidden(ev_hidden),
      .ev_addr(ev_addr),
      .ev_addr0(ev_addr0),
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
      .maint_status(maint_status),
      .maint_write(maint_write)
  );

  thb_l2_tag_act u_act (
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
      .ev_dirty(ev_dirty),
      .ev_dirty0(ev_dirty0),
      .ev_entry(ev_entry),
      .ev_entry0(ev_entry0),
      .ev_hidden(ev_hidden),
      .ev_pair_mode(ev_pair_mode),
      .ev_way(ev_way),
      .ev_way0(ev_way0),
      .ev_way1(ev_way1),
      .final_entry(final_entry),
      .final_op(final_op),
      .first_pass(first_pass),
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
      .req_tag(req_tag),
      .reuse_short(reuse_short),
      .reuse_stale(reuse_stale),
      .row(row),
      .serve_agent_write(serve_agent_write),
      .set(set),
      .set_parked(set_parked),
      .setword(setword),
      .size(size),
      .stale(stale),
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
  assign unused_ok = &{1'b0, deferred_epoch, epoch, full, desc, req_addr};

endmodule
