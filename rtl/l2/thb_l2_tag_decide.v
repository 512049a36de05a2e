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
    // Read replayed for an uncorrectable word in a clean sector
    input  wire                              refetch,
    // Maintenance operation
    input  wire [                       1:0] maint_kind,
    input  wire [         `THB_L2_WAY_W-1:0] maint_way,
    input  wire [         `THB_L2_TAG_W-1:0] maint_tag,
    input  wire [                       2:0] maint_action,
    input  wire [                       3:0] maint_sectors,
    output reg  [                       1:0] maint_status,
    output reg                               maint_write,
    // Tag and set-word writes
    output reg  [          `THB_L2_WAYS-1:0] row_we,
    output reg  [`THB_L2_WAYS*`THB_TE_W-1:0] row_new,
    output reg                               setword_we,
    output reg  [     `THB_L2_SETWORD_W-1:0] setword_new,
    // Data macro and WBB allocation
    output reg                               mac_valid,
    output reg  [            `THB_MAC_W-1:0] mac,
    output reg                               wbb_alloc,
    output reg  [           `THB_ADDR_W-1:0] wbb_addr,
    // Tracker commands
    output reg                               cmd_alloc,
    output reg                               cmd_reuse,
    output reg  [             `THB_TA_W-1:0] alloc_info,
    output reg                               cmd_join,
    output reg                               cmd_park,
    output reg                               cmd_park_pop,
    output reg                               cmd_park_move,
    output reg                               cmd_line_done,
    output reg                               cmd_inflight_dec,
    output reg                               cmd_written,
    output reg                               cmd_stale,
    output reg  [                       3:0] cmd_clean_poison,
    output reg  [         `THB_L2_TRK_W-1:0] cmd_trk,
    output reg  [         `THB_L2_TRK_W-1:0] cmd_trk2,
    output reg  [                       3:0] cmd_sectors,
    output reg  [                       3:0] cmd_full,
    output reg                               cmd_set_wbb,
    output reg  [         `THB_L2_WBB_W-1:0] cmd_wbb_id,
    output reg                               cmd_defer,
    output reg                               cmd_part_done,
    output reg                               cmd_own_done,
    // Deferred write counts
    output reg                               defer_inc,
    output reg                               defer_dec,
    // Acknowledgements and queues
    output reg                               wack,
    output reg                               bar_push,
    output reg                               acq_push,
    output wire [                      10:0] info,
    // Non-allocating read table
    output reg                               na_insert,
    output reg                               na_remove,
    output wire [                      32:0] line,
    output reg                               release_resv,
    // Managed blocks
    output reg                               respin,
    output reg                               wack_err,
    output wire                              cmd_hi,
    output reg                               code_push,
    output reg                               code_raw,
    output reg                               code_read,
    output wire [           `THB_ADDR_W-1:0] code_addr
);

  `include "thb_slice_hash.vh"

  localparam WAYS = `THB_L2_WAYS;
  localparam TE_W = `THB_TE_W;
  localparam TRK_W = `THB_L2_TRK_W;

  localparam KIND_NEW = 3'd0;
  localparam KIND_PARK = 3'd1;
  localparam KIND_FILL = 3'd2;
  localparam KIND_LINE = 3'd3;
  localparam KIND_SWEEP = 3'd4;
  localparam KIND_MAINT = 3'd5;

  localparam [1:0] MAINT_LINE = 2'd1;
  localparam [1:0] MAINT_BLOCK = 2'd2;
  localparam [1:0] MAINT_POISON = 2'd3;
  localparam [1:0] STATUS_DONE = 2'd0;
  localparam [1:0] STATUS_SKIPPED = 2'd1;
  localparam [1:0] STATUS_BUSY = 2'd2;
  localparam ACTION_WRITEBACK = 0;
  localparam ACTION_INVALIDATE = 1;
  localparam ACTION_RAW = 2;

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
  // Tree pseudo-LRU
  // ===========================================================================

  function [3:0] plru_victim;
    input [`THB_L2_LRU_W-1:0] tree;
    integer level;
    integer node;
    reg step;
    begin
      plru_victim = 4'd0;
      node = 0;
      for (level = 0; level < 4; level = level + 1) begin
        step = tree[node];
        plru_victim = {plru_victim[2:0], step};
        node = 2 * node + 1 + step;
      end
    end
  endfunction

  function [`THB_L2_LRU_W-1:0] plru_touch;
    input [`THB_L2_LRU_W-1:0] tree;
    input [3:0] way;
    integer level;
    integer node;
    reg step;
    begin
      plru_touch = tree;
      node = 0;
      for (level = 0; level < 4; level = level + 1) begin
        step = way[3-level];
        plru_touch[node] = !step;
        node = 2 * node + 1 + step;
      end
    end
  endfunction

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

  // ===========================================================================
  // Lookup
  // ===========================================================================

  reg     [WAYS-1:0] present;
  reg     [WAYS-1:0] pending;
  reg     [WAYS-1:0] match;
  reg     [WAYS-1:0] stale;
  reg     [TE_W-1:0] way_entry;
  integer            w;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      way_entry = row[w*TE_W+:TE_W];
      pending[w] = way_entry[`THB_TE_PENDING];
      stale[w] = way_entry[`THB_TE_SYSCOH] && !way_entry[`THB_TE_PENDING] &&
          (way_entry[`THB_TE_SYSGEN] != cur_gen);
      present[w] = ((|way_entry[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB]) || pending[w]) && !stale[w];
      match[w] = present[w] && (way_entry[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB] == req_tag);
    end
  end

  wire [3:0] hit_way;
  wire       hit;
  wire [3:0] free_way;
  wire       any_free;
  wire [3:0] open_way;
  wire       any_open;

  thb_prio_enc #(
      .N(WAYS)
  ) u_hit_enc (
      .in   (match),
      .index(hit_way),
      .found(hit)
  );

  thb_prio_enc #(
      .N(WAYS)
  ) u_free_enc (
      .in   (~present),
      .index(free_way),
      .found(any_free)
  );

  thb_prio_enc #(
      .N(WAYS)
  ) u_open_enc (
      .in   (~pending),
      .index(open_way),
      .found(any_open)
  );

  wire [         TE_W-1:0] hit_entry;
  wire [              3:0] hit_valid;
  wire [              3:0] refetch_sectors;
  wire [              3:0] hit_dirty;
  wire [              3:0] hit_poison;
  wire                     hit_pending;
  wire                     hit_older;
  wire [        TRK_W-1:0] hit_trk;
  wire [              3:0] plru_way;
  wire [              3:0] hit_partner;
  wire [              3:0] hit_partner_dirty;
  wire [        TRK_W-1:0] plru_trk;
  reg  [              3:0] victim;
  reg                      have_victim;
  wire [         TE_W-1:0] victim_entry;
  wire [              3:0] victim_dirty;
  wire                     victim_hidden;
  wire [`THB_L2_LRU_W-1:0] lru;
  wire                     set_parked;
  wire [        TRK_W-1:0] holder;

  assign lru = setword[`THB_L2_LRU_W-1:0];
  assign set_parked = setword[`THB_L2_LRU_W];
  assign holder = setword[`THB_L2_SETWORD_W-1:`THB_L2_LRU_W+1];

  assign hit_entry = row[hit_way*TE_W+:TE_W];
  // A refetched read finds its clean sectors invalid, so they are filled again
  assign refetch_sectors = (refetch && is_read && !managed && ((kind == KIND_NEW) ||
                                                                (kind == KIND_PARK))) ?
      (req_sectors & ~hit_entry[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB]) : 4'd0;
  assign hit_valid = hit_entry[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB] & ~refetch_sectors;
  assign hit_dirty = hit_entry[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB];
  assign hit_poison = hit_entry[`THB_TE_POISON_MSB:`THB_TE_POISON_LSB];
  assign hit_pending = hit_entry[`THB_TE_PENDING];
  assign hit_trk = hit_entry[`THB_TE_TRK_MSB:`THB_TE_TRK_LSB];
  assign hit_older   = hit_pending && hit_entry[`THB_TE_SYSCOH] &&
      (hit_entry[`THB_TE_SYSGEN] != cur_gen);

  assign plru_way = plru_victim(lru);
  assign hit_partner = {hit_way[3:1], !hit_way[0]};
  assign hit_partner_dirty = row[hit_partner*TE_W+`THB_TE_DIRTY_LSB+:4];
  assign plru_trk = row[plru_way*TE_W+`THB_TE_TRK_LSB+:TRK_W];

  // An invalid way, else the pseudo-LRU way if not pending, else any open way
  always @(*) begin
    have_victim = 1'b1;
    if (any_free) begin
      victim = free_way;
    end else if (!pending[plru_way]) begin
      victim = plru_way;
    end else begin
      victim = open_way;
      have_victim = any_open;
    end
  end

  assign victim_entry = row[victim*TE_W+:TE_W];
  assign victim_dirty = victim_entry[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB] &
      victim_entry[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB];
  assign victim_hidden = present[victim] && (victim_dirty != 4'd0);

  function [`THB_ADDR_W-1:0] entry_addr;
    input [`THB_L2_TAG_W-1:0] te_tag;
    input [`THB_L2_SET_W-1:0] te_set;
    reg [`THB_ADDR_W-1:0] a;
    begin
      a = {te_tag[`THB_L2_TAG_W-1:1], te_set, 2'b00, te_tag[0], 7'd0};
      a[9:8] = thb_slice_of(a) ^ SLICE_ID[1:0];
      entry_addr = a;
    end
  endfunction


  // ===========================================================================
  // Way pairs
  // ===========================================================================

  localparam PAIRS = WAYS / 2;

  reg     [PAIRS-1:0] pair_free;
  reg     [PAIRS-1:0] pair_open;
  reg     [ WAYS-1:0] way_managed;
  integer             k;

  always @(*) begin
    for (k = 0; k < PAIRS; k = k + 1) begin
      pair_free[k] = !present[2*k] && !present[2*k+1];
      pair_open[k] = !pending[2*k] && !pending[2*k+1];
    end
    for (k = 0; k < WAYS; k = k + 1) begin
      way_managed[k] = row[k*TE_W+`THB_TE_MANAGED] && present[k];
    end
  end

  wire [      2:0] free_pair;
  wire             any_free_pair;
  wire [      2:0] open_pair;
  wire             any_open_pair;
  wire [      2:0] plru_pair;
  reg  [      2:0] new_pair;
  reg              have_pair;
  wire [TRK_W-1:0] pair_park_trk;

  thb_prio_enc #(
      .N(PAIRS)
  ) u_free_pair_enc (
      .in   (pair_free),
      .index(free_pair),
      .found(any_free_pair)
  );

  thb_prio_enc #(
      .N(PAIRS)
  ) u_open_pair_enc (
      .in   (pair_open),
      .index(open_pair),
      .found(any_open_pair)
  );

  // Top three tree levels pick the pair
  assign plru_pair = plru_way[3:1];

  always @(*) begin
    have_pair = 1'b1;
    if (any_free_pair) begin
      new_pair = free_pair;
    end else if (pair_open[plru_pair]) begin
      new_pair = plru_pair;
    end else begin
      new_pair  = open_pair;
      have_pair = any_open_pair;
    end
  end

  // With no open pair every pair has a pending way, the LRU way or its partner
  assign pair_park_trk = pending[plru_way] ? plru_trk :
      row[{plru_way[3:1], !plru_way[0]}*TE_W+`THB_TE_TRK_LSB+:TRK_W];

  // ---- Ways given up by an allocation
  wire [            2:0] ev_pair;
  wire                   ev_pair_mode;
  wire [            3:0] partner_way;
  wire [            3:0] ev_way0;
  wire [            3:0] ev_way1;
  wire [       TE_W-1:0] ev_entry0;
  wire [       TE_W-1:0] ev_entry1;
  wire                   unused_entry1;
  wire [            3:0] ev_valid0;
  wire [            3:0] ev_valid1;
  wire [            3:0] ev_plain0;
  wire [            3:0] ev_plain1;
  wire                   block_dirty;
  wire [            3:0] ev_dirty0;
  wire [            3:0] ev_dirty1;
  wire                   ev_hidden0;
  wire                   ev_hidden1;
  wire                   two_evictions;
  wire                   block_evicted;
  wire [            3:0] ev_way;
  wire [       TE_W-1:0] ev_entry;
  wire [            3:0] ev_dirty;
  wire                   ev_hidden;
  wire [`THB_ADDR_W-1:0] ev_addr;

  assign ev_pair = managed ? new_pair : victim[3:1];
  assign partner_way = {victim[3:1], !victim[0]};
  assign ev_pair_mode = managed || way_managed[victim] || way_managed[partner_way];
  assign ev_way0 = {ev_pair, 1'b0};
  assign ev_way1 = {ev_pair, 1'b1};
  assign ev_entry0 = row[ev_way0*TE_W+:TE_W];
  assign ev_entry1 = row[ev_way1*TE_W+:TE_W];
  assign ev_valid0 = present[ev_way0] ? ev_entry0[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB] : 4'd0;
  assign ev_valid1 = present[ev_way1] ? ev_entry1[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB] : 4'd0;
  assign unused_entry1 = &{1'b0, ev_entry0, ev_entry1, ev_entry};
  assign ev_plain0 = ev_entry0[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB] & ev_valid0;
  assign ev_plain1 = ev_entry1[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB] & ev_valid1;

  // A written managed block is dirty in all eight sectors, so it is always
  // written back whole
  assign block_dirty = way_managed[ev_way0] || way_managed[ev_way1];
  assign ev_dirty0 = ev_plain0;
  assign ev_dirty1 = ev_plain1;
  assign ev_hidden0 = ev_dirty0 != 4'd0;
  assign ev_hidden1 = ev_dirty1 != 4'd0;
  assign two_evictions = ev_pair_mode && ev_hidden0 && ev_hidden1;
  assign block_evicted = ev_pair_mode && block_dirty && !two_evictions;

  assign ev_way = !ev_pair_mode ? victim : (ev_hidden0 ? ev_way0 : ev_way1);
  assign ev_entry = row[ev_way*TE_W+:TE_W];
  assign ev_dirty = !ev_pair_mode ? victim_dirty : (ev_hidden0 ? ev_dirty0 : ev_dirty1);
  assign ev_hidden = !ev_pair_mode ? victim_hidden : (ev_hidden0 || ev_hidden1);
  assign ev_addr = entry_addr(ev_entry[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB], set);

  // ===========================================================================
  // Maintenance line
  // ===========================================================================

  wire [            3:0] mt_partner;
  wire [            3:0] mt_even;
  wire [            3:0] mt_odd;
  wire [       TE_W-1:0] mt_entry;
  wire                   mt_found;
  wire                   mt_managed;
  wire                   mt_pending;
  wire [            3:0] mt_dirty_own;
  wire [            3:0] mt_dirty_even;
  wire [            3:0] mt_dirty_odd;
  wire                   mt_two;
  wire [            3:0] mt_ev_way;
  wire [            3:0] mt_ev_dirty;
  wire [       TE_W-1:0] mt_ev_entry;
  wire [`THB_ADDR_W-1:0] mt_ev_addr;
  wire                   mt_evict;

  function [3:0] dirty_of;
    input [3:0] dirty;
    input [3:0] valid;
    input live;
    begin
      dirty_of = live ? (dirty & valid) : 4'd0;
    end
  endfunction

  assign mt_partner = {maint_way[3:1], !maint_way[0]};
  assign mt_even = {maint_way[3:1], 1'b0};
  assign mt_odd = {maint_way[3:1], 1'b1};
  assign mt_entry = row[maint_way*TE_W+:TE_W];
  assign mt_found = present[maint_way] && (mt_entry[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB] == maint_tag);
  assign mt_managed = way_managed[maint_way];
  assign mt_pending = pending[maint_way] || (mt_managed && pending[mt_partner]);
  assign mt_dirty_own = dirty_of(
      mt_entry[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB],
      mt_entry[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB],
      present[maint_way]
  );
  assign mt_dirty_even = dirty_of(
      row[mt_even*TE_W+`THB_TE_DIRTY_LSB+:4],
      row[mt_even*TE_W+`THB_TE_VALID_LSB+:4],
      present[mt_even]
  );
  assign mt_dirty_odd = dirty_of(
      row[mt_odd*TE_W+`THB_TE_DIRTY_LSB+:4], row[mt_odd*TE_W+`THB_TE_VALID_LSB+:4], present[mt_odd]
  );
  assign mt_two = mt_managed && (mt_dirty_even != 4'd0) && (mt_dirty_odd != 4'd0);
  assign mt_ev_way = !mt_managed ? maint_way : ((mt_dirty_even != 4'd0) ? mt_even : mt_odd);
  assign mt_ev_dirty = !mt_managed ? mt_dirty_own :
      ((mt_dirty_even != 4'd0) ? mt_dirty_even : mt_dirty_odd);
  assign mt_ev_entry = row[mt_ev_way*TE_W+:TE_W];
  assign mt_ev_addr = entry_addr(mt_ev_entry[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB], set);
  assign mt_evict = maint_action[ACTION_WRITEBACK] && (mt_ev_dirty != 4'd0);

  // ===========================================================================
  // Maintenance block
  // ===========================================================================

  reg     [       WAYS-1:0] bk_match;
  wire    [            3:0] bk_way;
  wire                      bk_hit;
  wire                      bk_pending;
  wire    [            3:0] bk_even;
  wire    [            3:0] bk_odd;
  wire    [`THB_ADDR_W-1:0] bk_addr;
  wire                      bk_fetch;
  integer                   bw;

  always @(*) begin
    for (bw = 0; bw < WAYS; bw = bw + 1) begin
      bk_match[bw] = present[bw] &&
          (row[bw*TE_W+`THB_TE_TAG_LSB+1+:`THB_L2_TAG_W-1] == maint_tag[`THB_L2_TAG_W-1:1]);
    end
  end

  thb_prio_enc #(
      .N(WAYS)
  ) u_block_enc (
      .in   (bk_match),
      .index(bk_way),
      .found(bk_hit)
  );

  assign bk_pending = |(bk_match & pending);
  assign bk_even = {bk_way[3:1], 1'b0};
  assign bk_odd = {bk_way[3:1], 1'b1};
  assign bk_addr = entry_addr({maint_tag[`THB_L2_TAG_W-1:1], 1'b0}, set);

  // A fetch takes a way pair, a tracker and, for a dirty victim, a WBB entry
  assign bk_fetch = have_pair && trk_spare && (!ev_hidden || wbb_spare);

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

  // ===========================================================================
  // Actions
  // ===========================================================================

  wire            parks;
  wire            defers;
  wire            lookup_kind;
  wire [TE_W-1:0] fresh_entry;
  wire [     3:0] span_first;
  wire [     3:0] span_last;
  wire            unused_span;
  wire [     3:0] invalid_sectors;
  reg  [     1:0] first_sector;
  reg  [     2:0] sector_count;

  // Atomics replayed from a non-allocating list onto a line still cached
  wire            reuse_short;
  wire            reuse_stale;

  assign reuse_short = (decision == D_REUSE_NA) && amo_mem && hit && !hit_pending &&
      ((hit_dirty & hit_valid) != 4'd0) && !wbb_spare;
  assign reuse_stale = (decision == D_REUSE_NA) && amo_mem && hit && hit_pending &&
      hit_entry[`THB_TE_SYSCOH];

  assign lookup_kind = (kind == KIND_NEW) || (kind == KIND_PARK) || (kind == KIND_LINE && na_line);
  assign parks = (decision == D_PARK_SET) || (decision == D_PARK_ON);

  // A write to memory that waits behind other requests of its line takes its
  // WBB entry when it replays, so a read reissued ahead of it never waits on it
  assign defers = parks || (decision == D_JOIN_NA);
  assign invalid_sectors = ~hit_valid;

  // First and last invalid sector of a partly valid line
  thb_prio_enc #(
      .N(4)
  ) u_first_invalid (
      .in   (invalid_sectors),
      .index(span_first[1:0]),
      .found(unused_span)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Found is the same as for the first invalid sector
  thb_prio_enc #(
      .N(4)
  ) u_last_invalid (
      .in   ({invalid_sectors[0], invalid_sectors[1], invalid_sectors[2], invalid_sectors[3]}),
      .index(span_last[1:0]),
      .found()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign span_first[3:2] = 2'b00;
  assign span_last[3:2]  = 2'b00;

  // Sectors a non-allocating read brings from memory
  always @(*) begin
    case (size)
      `THB_SIZE_32: begin
        first_sector = req_addr[6:5];
        sector_count = 3'd1;
      end
      `THB_SIZE_64: begin
        first_sector = {req_addr[6], 1'b0};
        sector_count = 3'd2;
      end
      default: begin
        first_sector = 2'd0;
        sector_count = 3'd4;
      end
    endcase
  end

  assign fresh_entry = {{TRK_W{1'b0}}, 1'b0, 1'b0, cur_gen, syscoh, 4'd0, 4'd0, 4'd0, req_tag};

  // Final entry of a tracker's line
  wire [     3:0] written_all;
  wire            fill_ok;
  wire            gen_ok;
  wire [TE_W-1:0] final_entry;
  wire            final_op;
  wire            serve_agent_write;

  // A write served from the fill that covers a sector whole clears its poison
  wire [     3:0] write_clean;

  assign write_clean = (is_write && !ti[`THB_TI_PAIR]) ? full : 4'd0;

  // A fill that failed leaves an atomic's sector as it was. The fill of a
  // maintenance block with no request waiting carries no request.
  assign serve_agent_write = (is_write || (amo_l2 && !ti[`THB_TI_ERR])) && !syscoh &&
      !((kind == KIND_FILL) && na_line);
  assign written_all = ti[`THB_TI_WRITTEN_MSB:`THB_TI_WRITTEN_LSB] |
      (serve_agent_write ? eff_touched : 4'd0);
  assign fill_ok = !ti[`THB_TI_ERR];
  assign gen_ok = (!ti[`THB_TI_SYSCOH] || (ti[`THB_TI_GEN] == cur_gen)) && !ti_stale;
  assign final_op = !ti[`THB_TI_LNE] && (ti[`THB_TI_INFL_MSB:`THB_TI_INFL_LSB] == 3'd1);
  assign final_entry = !gen_ok ? {TE_W{1'b0}} : {
    {TRK_W{1'b0}},
    1'b0,
    1'b0,
    ti[`THB_TI_GEN],
    ti[`THB_TI_SYSCOH],
    (ti[`THB_TI_POISON_MSB:`THB_TI_POISON_LSB] & ~write_clean) |
        (fill_ok ? 4'd0 : (written_all & ti[`THB_TI_FETCH_MSB:`THB_TI_FETCH_LSB])),
    ti[`THB_TI_DIRTY_MSB:`THB_TI_DIRTY_LSB] | written_all,
    ti[`THB_TI_VALID_MSB:`THB_TI_VALID_LSB] |
        (fill_ok ? ti[`THB_TI_FETCH_MSB:`THB_TI_FETCH_LSB] :
                   (written_all & ti[`THB_TI_FETCH_MSB:`THB_TI_FETCH_LSB])),
    ti[`THB_TI_TAG_MSB:`THB_TI_TAG_LSB]
  };

  // Final entries of a managed pair, line 0 in the even way
  wire [     3:0] written_lo;
  wire [     3:0] written_hi;
  wire            pair_written;
  wire            pair_op;
  wire [     3:0] pair_op_way;
  wire [TE_W-1:0] pair_final0;
  wire [TE_W-1:0] pair_final1;

  assign pair_op = ti[`THB_TI_PAIR];
  assign pair_op_way = {ti[`THB_TI_WAY_MSB:`THB_TI_WAY_LSB+1], req_addr[7]};
  assign written_lo = ti[`THB_TI_WRITTEN_MSB:`THB_TI_WRITTEN_LSB] |
      ((serve_agent_write && !req_addr[7]) ? eff_touched : 4'd0);
  assign written_hi = ti[`THB_TI_WRITTEN_HI_MSB:`THB_TI_WRITTEN_HI_LSB] |
      ((serve_agent_write && req_addr[7]) ? eff_touched : 4'd0);
  assign pair_written = (written_lo != 4'd0) || (written_hi != 4'd0);

  // Poison of each line of a pair, with the full sectors of this write cleared
  wire [3:0] pair_poison_lo;
  wire [3:0] pair_poison_hi;
  wire [3:0] line_poison;

  assign pair_poison_lo = ti[`THB_TI_POISON_MSB:`THB_TI_POISON_LSB] &
      ~((serve_agent_write && !req_addr[7]) ? eff_full : 4'd0);
  assign pair_poison_hi = ti[`THB_TI_POISON_HI_MSB:`THB_TI_POISON_HI_LSB] &
      ~((serve_agent_write && req_addr[7]) ? eff_full : 4'd0);
  assign line_poison = (pair_op && req_addr[7]) ? ti[`THB_TI_POISON_HI_MSB:`THB_TI_POISON_HI_LSB] :
      ti[`THB_TI_POISON_MSB:`THB_TI_POISON_LSB];

  // A failed fill under acknowledged writes keeps the block, every sector
  // poisoned. A block that failed its decode comes with every sector poisoned.
  // A block fetched by maintenance is installed dirty and raw.
  function [TE_W-1:0] pair_final;
    input half;
    begin
      if (fill_ok) begin
        pair_final = {
          {TRK_W{1'b0}},
          1'b0,
          1'b1,
          ti[`THB_TI_BLOCK],
          1'b0,
          half ? pair_poison_hi : pair_poison_lo,
          (pair_written || ti[`THB_TI_BLOCK]) ? 4'hF : 4'd0,
          4'hF,
          ti[`THB_TI_TAG_MSB:`THB_TI_TAG_LSB+1],
          half
        };
      end else if (pair_written) begin
        pair_final = {
          {TRK_W{1'b0}},
          1'b0,
          1'b1,
          ti[`THB_TI_BLOCK],
          1'b0,
          4'hF,
          4'hF,
          4'hF,
          ti[`THB_TI_TAG_MSB:`THB_TI_TAG_LSB+1],
          half
        };
      end else begin
        pair_final = {TE_W{1'b0}};
      end
    end
  endfunction

  assign pair_final0 = pair_final(1'b0);
  assign pair_final1 = pair_final(1'b1);

  // Fresh entries of a pair
  function [TE_W-1:0] pair_fresh;
    input half;
    input fill;
    begin
      pair_fresh = {
        fill ? free_trk : {TRK_W{1'b0}},
        fill,
        1'b1,
        2'b00,
        4'd0,
        fill ? 4'd0 : 4'hF,
        fill ? 4'd0 : 4'hF,
        req_tag[`THB_L2_TAG_W-1:1],
        half
      };
    end
  endfunction

  // WBB entry of a write that goes to memory: taken now unless held already
  wire use_stored_wbb;
  wire [`THB_L2_WBB_W-1:0] write_wbb;

  assign use_stored_wbb = wbb_valid;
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
    wbb_addr = {req_addr[`THB_ADDR_W-1:7], 7'd0};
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
    cmd_line_done = 1'b0;
    cmd_inflight_dec = 1'b0;
    cmd_written = 1'b0;
    cmd_stale = 1'b0;
    cmd_clean_poison = 4'd0;
    cmd_trk = trk;
    cmd_trk2 = park_target;
    cmd_sectors = eff_touched;
    cmd_full = eff_full;
    cmd_set_wbb = 1'b0;
    cmd_wbb_id = wbb_alloc_id;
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
    release_resv = (kind == KIND_NEW) || (kind == KIND_PARK);
    respin = 1'b0;
    wack_err = 1'b0;
    code_push = 1'b0;
    code_raw = 1'b0;
    code_read = 1'b0;
    maint_status = STATUS_DONE;
    maint_write = 1'b0;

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
        if (decision != D_REUSE_NA && final_op) begin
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
          if (wbb_spare) begin
            wbb_alloc = 1'b1;
            wbb_addr = entry_addr(ev_entry0[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB], set);
            row_we[ev_way0] = 1'b1;
            row_new[ev_way0*TE_W+`THB_TE_DIRTY_LSB+:4] = 4'd0;
            mac_valid = 1'b1;
            mac[`THB_MAC_EV] = 1'b1;
            mac[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB] = ev_way0;
            mac[`THB_MAC_EV_HALF_MSB:`THB_MAC_EV_HALF_LSB] = {|ev_dirty0[3:2], |ev_dirty0[1:0]};
            mac[`THB_MAC_EV_WBB_MSB:`THB_MAC_EV_WBB_LSB] = wbb_alloc_id;
            mac[`THB_MAC_EV_DIRTY_MSB:`THB_MAC_EV_DIRTY_LSB] = ev_dirty0;
            mac[`THB_MAC_EV_POIS_MSB:`THB_MAC_EV_POIS_LSB] =
                ev_entry0[`THB_TE_POISON_MSB:`THB_TE_POISON_LSB];
            mac[`THB_MAC_EV_MANAGED] = way_managed[ev_way0];
          end
        end
        D_PAIR_FILL, D_PAIR_NOFILL: begin
          row_we[ev_way0] = 1'b1;
          row_we[ev_way1] = 1'b1;
          row_new[ev_way0*TE_W+:TE_W] = pair_fresh(1'b0, decision == D_PAIR_FILL);
          row_new[ev_way1*TE_W+:TE_W] = pair_fresh(1'b1, decision == D_PAIR_FILL);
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
            na_insert = (decision == D_ALLOC_NA);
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
                mac[`THB_MAC_EV] = 1'b1;
                mac[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB] = hit_way;
                mac[`THB_MAC_EV_HALF_MSB:`THB_MAC_EV_HALF_LSB] = {
                  |(hit_dirty[3:2] & hit_valid[3:2]), |(hit_dirty[1:0] & hit_valid[1:0])
                };
                mac[`THB_MAC_EV_WBB_MSB:`THB_MAC_EV_WBB_LSB] = wbb_alloc_id;
                mac[`THB_MAC_EV_DIRTY_MSB:`THB_MAC_EV_DIRTY_LSB] = hit_dirty & hit_valid;
                mac[`THB_MAC_EV_POIS_MSB:`THB_MAC_EV_POIS_LSB] = hit_poison;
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
          mac[`THB_MAC_ERR] = |(hit_poison & req_sectors);
          mac[`THB_MAC_CLEAN] = !managed && ((hit_dirty & req_sectors) == 4'd0);
          setword_we = 1'b1;
          setword_new[`THB_L2_LRU_W-1:0] = plru_touch(lru, hit_way);
        end
        D_HIT_WRITE, D_HIT_WT: begin
          mac_valid = 1'b1;
          mac[`THB_MAC_WR] = !amo_l2;
          mac[`THB_MAC_RD] = amo_l2;
          mac[`THB_MAC_AMO] = amo_l2;
          mac[`THB_MAC_ERR] = amo_l2 && |(hit_poison & amo_sector);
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
            row_we[hit_way] = (hit_dirty != 4'hF) || ((hit_poison & eff_full) != 4'd0);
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
          alloc_info[`THB_TA_FIRST_MSB:`THB_TA_FIRST_LSB] = span_first[1:0];
          alloc_info[`THB_TA_COUNT_MSB:`THB_TA_COUNT_LSB] =
              {1'b0, 2'd3 - span_last[1:0]} - {1'b0, span_first[1:0]} + 3'd1;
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

      // Eviction of the ways an allocation gives up
      if (((decision == D_ALLOC_NOFILL) || (decision == D_ALLOC_FILL) ||
           (decision == D_PAIR_FILL) || (decision == D_PAIR_NOFILL)) && ev_hidden) begin
        wbb_alloc = 1'b1;
        wbb_addr = ev_addr;
        code_push = block_evicted;
        code_raw = ev_entry[`THB_TE_RAW];
        mac[`THB_MAC_EV] = 1'b1;
        mac[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB] = ev_way;
        mac[`THB_MAC_EV_HALF_MSB:`THB_MAC_EV_HALF_LSB] = {|ev_dirty[3:2], |ev_dirty[1:0]};
        mac[`THB_MAC_EV_WBB_MSB:`THB_MAC_EV_WBB_LSB] = wbb_alloc_id;
        mac[`THB_MAC_EV_DIRTY_MSB:`THB_MAC_EV_DIRTY_LSB] = ev_dirty;
        mac[`THB_MAC_EV_POIS_MSB:`THB_MAC_EV_POIS_LSB] =
            ev_entry[`THB_TE_POISON_MSB:`THB_TE_POISON_LSB];
        mac[`THB_MAC_EV_MANAGED] = way_managed[ev_way];
      end
    end

    // ---- Fill completion and line replays of a cached tracker
    if ((kind == KIND_FILL) || (kind == KIND_LINE && !na_line)) begin
      release_resv = 1'b0;
      cmd_inflight_dec = 1'b1;
      mac_valid = 1'b1;
      mac[`THB_MAC_WAY_MSB:`THB_MAC_WAY_LSB] = pair_op ? pair_op_way :
          ti[`THB_TI_WAY_MSB:`THB_TI_WAY_LSB];
      if ((kind == KIND_FILL) && na_line) begin
        mac_valid = 1'b0;
      end else if (is_read) begin
        mac[`THB_MAC_RD] = 1'b1;
        mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = req_halves;
        mac[`THB_MAC_ERR] = ti[`THB_TI_ERR] || |(line_poison & req_sectors);
      end else if (amo_l2) begin
        mac[`THB_MAC_RD] = 1'b1;
        mac[`THB_MAC_AMO] = 1'b1;
        mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = req_halves;
        mac[`THB_MAC_ERR] = ti[`THB_TI_ERR] || |(line_poison & amo_sector);
        cmd_written = serve_agent_write;
      end else if (is_write) begin
        mac[`THB_MAC_WR] = 1'b1;
        mac[`THB_MAC_ARRAY] = 1'b1;
        mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB] = write_halves;
        mac[`THB_MAC_SECT_MSB:`THB_MAC_SECT_LSB] = 4'hF;
        mac[`THB_MAC_WBB] = syscoh;
        mac[`THB_MAC_WBB_MSB:`THB_MAC_WBB_LSB] = wbb_id;
        cmd_written = serve_agent_write;
        cmd_clean_poison = write_clean;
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

    // ---- Maintenance operations
    if (kind == KIND_MAINT) begin
      release_resv = 1'b0;
    end
    if ((kind == KIND_MAINT) && (maint_kind == MAINT_LINE)) begin
      if (!mt_found) begin
        maint_status = STATUS_SKIPPED;
      end else if (mt_pending || (mt_evict && !wbb_spare)) begin
        maint_status = STATUS_BUSY;
      end else begin
        if (mt_evict) begin
          wbb_alloc = 1'b1;
          wbb_addr = mt_ev_addr;
          code_push = mt_managed && !mt_two;
          code_raw = maint_action[ACTION_RAW] || mt_ev_entry[`THB_TE_RAW];
          maint_write = !mt_two;
          mac_valid = 1'b1;
          mac[`THB_MAC_EV] = 1'b1;
          mac[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB] = mt_ev_way;
          mac[`THB_MAC_EV_HALF_MSB:`THB_MAC_EV_HALF_LSB] = {|mt_ev_dirty[3:2], |mt_ev_dirty[1:0]};
          mac[`THB_MAC_EV_WBB_MSB:`THB_MAC_EV_WBB_LSB] = wbb_alloc_id;
          mac[`THB_MAC_EV_DIRTY_MSB:`THB_MAC_EV_DIRTY_LSB] = mt_ev_dirty;
          mac[`THB_MAC_EV_POIS_MSB:`THB_MAC_EV_POIS_LSB] =
              mt_ev_entry[`THB_TE_POISON_MSB:`THB_TE_POISON_LSB];
          mac[`THB_MAC_EV_MANAGED] = mt_managed;
        end

        // Both lines of a dirty block cannot leave in one decide, so the even
        // line goes now and the operation is replayed, as for a respin
        if (mt_evict && mt_two) begin
          respin = 1'b1;
          row_we[mt_even] = 1'b1;
          row_new[mt_even*TE_W+`THB_TE_DIRTY_LSB+:4] = 4'd0;
        end else if (maint_action[ACTION_INVALIDATE]) begin
          row_we[maint_way] = 1'b1;
          row_new[maint_way*TE_W+:TE_W] = {TE_W{1'b0}};
          if (mt_managed) begin
            row_we[mt_partner] = 1'b1;
            row_new[mt_partner*TE_W+:TE_W] = {TE_W{1'b0}};
          end
        end else if (mt_evict) begin
          row_we[mt_ev_way] = 1'b1;
          row_new[mt_ev_way*TE_W+`THB_TE_DIRTY_LSB+:4] = 4'd0;
        end
      end
    end

    // ---- Scrubber report of a dirty line: its dirty sectors that hold an
    // uncorrectable word are poisoned
    if ((kind == KIND_MAINT) && (maint_kind == MAINT_POISON)) begin
      if (!mt_found) begin
        maint_status = STATUS_SKIPPED;
      end else if (mt_pending) begin
        maint_status = STATUS_BUSY;
      end else begin
        row_we[maint_way] = 1'b1;
        row_new[maint_way*TE_W+`THB_TE_POISON_LSB+:4] = mt_entry[`THB_TE_POISON_MSB:`THB_TE_POISON_LSB] |
            (maint_sectors & mt_entry[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB] &
             mt_entry[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB]);
      end
    end

    // A managed block not cached is fetched with no request waiting. A cached
    // one is marked dirty and raw, so its next write-back stores it raw.
    if ((kind == KIND_MAINT) && (maint_kind == MAINT_BLOCK) && managed) begin
      if (bk_hit) begin
        if (bk_pending) begin
          maint_status = STATUS_BUSY;
        end else if (way_managed[bk_way]) begin
          row_we[bk_even] = 1'b1;
          row_we[bk_odd] = 1'b1;
          row_new[bk_even*TE_W+`THB_TE_DIRTY_LSB+:4] = 4'hF;
          row_new[bk_odd*TE_W+`THB_TE_DIRTY_LSB+:4] = 4'hF;
          row_new[bk_even*TE_W+`THB_TE_RAW] = 1'b1;
          row_new[bk_odd*TE_W+`THB_TE_RAW] = 1'b1;
        end
      end else if (!bk_fetch || (two_evictions && !wbb_spare)) begin
        maint_status = STATUS_BUSY;
      end else if (two_evictions) begin
        respin = 1'b1;
        wbb_alloc = 1'b1;
        wbb_addr = entry_addr(ev_entry0[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB], set);
        row_we[ev_way0] = 1'b1;
        row_new[ev_way0*TE_W+`THB_TE_DIRTY_LSB+:4] = 4'd0;
        mac_valid = 1'b1;
        mac[`THB_MAC_EV] = 1'b1;
        mac[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB] = ev_way0;
        mac[`THB_MAC_EV_HALF_MSB:`THB_MAC_EV_HALF_LSB] = {|ev_dirty0[3:2], |ev_dirty0[1:0]};
        mac[`THB_MAC_EV_WBB_MSB:`THB_MAC_EV_WBB_LSB] = wbb_alloc_id;
        mac[`THB_MAC_EV_DIRTY_MSB:`THB_MAC_EV_DIRTY_LSB] = ev_dirty0;
        mac[`THB_MAC_EV_POIS_MSB:`THB_MAC_EV_POIS_LSB] =
            ev_entry0[`THB_TE_POISON_MSB:`THB_TE_POISON_LSB];
        mac[`THB_MAC_EV_MANAGED] = way_managed[ev_way0];
      end else begin
        row_we[ev_way0] = 1'b1;
        row_we[ev_way1] = 1'b1;
        row_new[ev_way0*TE_W+:TE_W] = {
          free_trk, 1'b1, 1'b1, 2'b00, 12'd0, maint_tag[`THB_L2_TAG_W-1:1], 1'b0
        };
        row_new[ev_way1*TE_W+:TE_W] = {
          free_trk, 1'b1, 1'b1, 2'b00, 12'd0, maint_tag[`THB_L2_TAG_W-1:1], 1'b1
        };
        setword_we = 1'b1;
        setword_new[`THB_L2_LRU_W-1:0] = plru_touch(lru, {new_pair, 1'b0});
        cmd_alloc = 1'b1;
        alloc_info[`THB_TA_LINE_MSB:`THB_TA_LINE_LSB] = bk_addr[`THB_ADDR_W-1:7];
        alloc_info[`THB_TA_WAY_MSB:`THB_TA_WAY_LSB] = {new_pair, 1'b0};
        alloc_info[`THB_TA_FIRST_MSB:`THB_TA_FIRST_LSB] = 2'd0;
        alloc_info[`THB_TA_COUNT_MSB:`THB_TA_COUNT_LSB] = 3'd4;
        alloc_info[`THB_TA_PAIR] = 1'b1;
        alloc_info[`THB_TA_BLOCK] = 1'b1;
        alloc_info[`THB_TA_FMT_MSB:`THB_TA_FMT_LSB] = look_format;
        alloc_info[`THB_TA_CLEAR_MSB:`THB_TA_CLEAR_LSB] = look_clear;
        code_read = 1'b1;
        mac_valid = 1'b1;
        mac[`THB_MAC_START] = 1'b1;
        mac[`THB_MAC_TRK_MSB:`THB_MAC_TRK_LSB] = free_trk;
        if (ev_hidden) begin
          wbb_alloc = 1'b1;
          wbb_addr = ev_addr;
          code_push = block_evicted;
          code_raw = ev_entry[`THB_TE_RAW];
          mac[`THB_MAC_EV] = 1'b1;
          mac[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB] = ev_way;
          mac[`THB_MAC_EV_HALF_MSB:`THB_MAC_EV_HALF_LSB] = {|ev_dirty[3:2], |ev_dirty[1:0]};
          mac[`THB_MAC_EV_WBB_MSB:`THB_MAC_EV_WBB_LSB] = wbb_alloc_id;
          mac[`THB_MAC_EV_DIRTY_MSB:`THB_MAC_EV_DIRTY_LSB] = ev_dirty;
          mac[`THB_MAC_EV_POIS_MSB:`THB_MAC_EV_POIS_LSB] =
              ev_entry[`THB_TE_POISON_MSB:`THB_TE_POISON_LSB];
          mac[`THB_MAC_EV_MANAGED] = way_managed[ev_way];
        end
      end
    end

    // ---- Generation sweep clears stale lines
    if (kind == KIND_SWEEP) begin
      release_resv = 1'b0;
      for (w = 0; w < WAYS; w = w + 1) begin
        if (stale[w] && (|row[w*TE_W+`THB_TE_VALID_LSB+:4])) begin
          row_we[w] = 1'b1;
          row_new[w*TE_W+:TE_W] = {TE_W{1'b0}};
        end
      end
    end
  end

  wire unused_ok;
  assign unused_ok = &{
    1'b0,
    deferred_epoch,
    epoch,
    full,
    unused_span,
    span_first[3:2],
    span_last[3:2],
    desc,
    req_addr,
    ti,
    way_entry,
    victim_entry,
    hit_entry,
    mt_entry,
    mt_ev_entry,
    bk_addr[6:0]
  };

endmodule
