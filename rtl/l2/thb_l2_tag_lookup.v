// =============================================================================
// thb_l2_tag_lookup.v
// Tag row lookup, victim and eviction choice
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_lookup #(
    parameter SLICE_ID = 0
) (
    input  wire                              cur_gen,
    input  wire                              is_read,
    input  wire [                       2:0] kind,
    input  wire [                       2:0] maint_action,
    input  wire [         `THB_L2_TAG_W-1:0] maint_tag,
    input  wire [         `THB_L2_WAY_W-1:0] maint_way,
    input  wire                              managed,
    input  wire                              refetch,
    input  wire [                       3:0] req_sectors,
    input  wire [         `THB_L2_TAG_W-1:0] req_tag,
    input  wire [`THB_L2_WAYS*`THB_TE_W-1:0] row,
    input  wire [         `THB_L2_SET_W-1:0] set,
    input  wire [     `THB_L2_SETWORD_W-1:0] setword,
    input  wire                              trk_spare,
    input  wire                              wbb_spare,
    output wire [           `THB_ADDR_W-1:0] bk_addr,
    output wire [                       3:0] bk_even,
    output wire                              bk_fetch,
    output wire                              bk_hit,
    output wire [                       3:0] bk_odd,
    output wire                              bk_pending,
    output wire [                       3:0] bk_way,
    output wire                              block_evicted,
    output wire [           `THB_ADDR_W-1:0] ev_addr,
    output wire [           `THB_ADDR_W-1:0] ev_addr0,
    output wire [           `THB_ADDR_W-1:0] ev_addr1,
    output wire                              block_dirty,
    output wire [                       3:0] ev_dirty,
    output wire [                       3:0] ev_dirty0,
    output wire [                       3:0] ev_dirty1,
    output wire [             `THB_TE_W-1:0] ev_entry,
    output wire [             `THB_TE_W-1:0] ev_entry0,
    output wire [             `THB_TE_W-1:0] ev_entry1,
    output wire                              ev_hidden,
    output wire                              ev_pair_mode,
    output wire [                       3:0] ev_way,
    output wire [                       3:0] ev_way0,
    output wire [                       3:0] ev_way1,
    output reg                               have_pair,
    output reg                               have_victim,
    output wire                              hit,
    output wire [                       3:0] hit_dirty,
    output wire [             `THB_TE_W-1:0] hit_entry,
    output wire                              hit_older,
    output wire [                       3:0] hit_partner,
    output wire [                       3:0] hit_partner_dirty,
    output wire                              hit_pending,
    output wire [                       3:0] hit_poison,
    output wire [         `THB_L2_TRK_W-1:0] hit_trk,
    output wire [                       3:0] hit_valid,
    output wire [                       3:0] hit_way,
    output wire [                       1:0] span_first,
    output wire [                       1:0] span_last,
    output wire [         `THB_L2_TRK_W-1:0] holder,
    output wire [         `THB_L2_LRU_W-1:0] lru,
    output wire [             `THB_TE_W-1:0] mt_entry,
    output wire [           `THB_ADDR_W-1:0] mt_ev_addr,
    output wire [                       3:0] mt_ev_dirty,
    output wire [             `THB_TE_W-1:0] mt_ev_entry,
    output wire [                       3:0] mt_ev_way,
    output wire [                       3:0] mt_even,
    output wire                              mt_evict,
    output wire                              mt_found,
    output wire                              mt_managed,
    output wire [                       3:0] mt_partner,
    output wire                              mt_pending,
    output wire                              mt_two,
    output reg  [                       2:0] new_pair,
    output wire [         `THB_L2_TRK_W-1:0] pair_park_trk,
    output wire [                       3:0] partner_way,
    output wire [         `THB_L2_TRK_W-1:0] plru_trk,
    output wire                              set_parked,
    output reg  [          `THB_L2_WAYS-1:0] stale,
    output wire                              two_evictions,
    output reg  [                       3:0] victim,
    output reg  [          `THB_L2_WAYS-1:0] way_managed
);

  localparam WAYS = `THB_L2_WAYS;
  localparam TE_W = `THB_TE_W;
  localparam TRK_W = `THB_L2_TRK_W;
  localparam KIND_NEW = 3'd0;
  localparam KIND_PARK = 3'd1;
  localparam ACTION_WRITEBACK = 0;

  `include "thb_slice_hash.vh"

  // ===========================================================================
  // Tree pseudo-LRU
  // ===========================================================================

  `include "l2/thb_l2_plru.vh"

  // ===========================================================================
  // Lookup
  // ===========================================================================

  reg     [  WAYS-1:0] present;
  reg     [  WAYS-1:0] pending;
  reg     [  WAYS-1:0] match;
  reg     [  TE_W-1:0] way_entry;
  reg     [4*WAYS-1:0] way_refetch;
  integer              w;

  // A refetched read of a plain line fills its clean asked sectors again. A
  // managed line no client wrote is fetched again whole from its block.
  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      way_entry = row[w*TE_W+:TE_W];
      pending[w] = way_entry[`THB_TE_PENDING];
      stale[w] = way_entry[`THB_TE_SYSCOH] && !way_entry[`THB_TE_PENDING] &&
          (way_entry[`THB_TE_SYSGEN] != cur_gen);
      present[w] = ((|way_entry[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB]) || pending[w]) && !stale[w];
      match[w] = present[w] && (way_entry[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB] == req_tag);
      way_refetch[w*4+:4] = !managed ? ~way_entry[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB] :
          {4{way_entry[`THB_TE_MANAGED] && !way_entry[`THB_TE_WRITTEN]}};
    end
  end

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

  wire [     3:0] refetch_sectors;
  wire [     3:0] plru_way;
  wire [TE_W-1:0] victim_entry;
  wire [     3:0] victim_dirty;
  wire            victim_hidden;

  assign lru = setword[`THB_L2_LRU_W-1:0];
  assign set_parked = setword[`THB_L2_LRU_W];
  assign holder = setword[`THB_L2_SETWORD_W-1:`THB_L2_LRU_W+1];

  assign hit_entry = row[hit_way*TE_W+:TE_W];
  // A refetched read finds its clean sectors invalid, so they are filled again
  assign refetch_sectors = (refetch && is_read && ((kind == KIND_NEW) || (kind == KIND_PARK))) ?
      (req_sectors & way_refetch[hit_way*4+:4]) : 4'd0;
  assign hit_valid = hit_entry[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB] & ~refetch_sectors;
  assign hit_dirty = hit_entry[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB];
  assign hit_poison = hit_entry[`THB_TE_POISON_MSB:`THB_TE_POISON_LSB];
  assign hit_pending = hit_entry[`THB_TE_PENDING];
  assign hit_trk = hit_entry[`THB_TE_TRK_MSB:`THB_TE_TRK_LSB];
  assign hit_older   = hit_pending && hit_entry[`THB_TE_SYSCOH] &&
      (hit_entry[`THB_TE_SYSGEN] != cur_gen);

  // First and last invalid sector of a partly valid line
  wire [3:0] invalid_sectors;
  wire       unused_span;

  assign invalid_sectors = ~hit_valid;

  thb_prio_enc #(
      .N(4)
  ) u_first_invalid (
      .in   (invalid_sectors),
      .index(span_first),
      .found(unused_span)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Found is the same as for the first invalid sector
  thb_prio_enc #(
      .N(4)
  ) u_last_invalid (
      .in   ({invalid_sectors[0], invalid_sectors[1], invalid_sectors[2], invalid_sectors[3]}),
      .index(span_last),
      .found()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

  wire [2:0] free_pair;
  wire       any_free_pair;
  wire [2:0] open_pair;
  wire       any_open_pair;
  wire [2:0] plru_pair;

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
  wire [2:0] ev_pair;
  wire       unused_entry1;
  wire [3:0] ev_valid0;
  wire [3:0] ev_valid1;
  wire [3:0] ev_plain0;
  wire [3:0] ev_plain1;
  wire       ev_hidden0;
  wire       ev_hidden1;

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

  // A written managed block is dirty in all eight sectors of both lines, so
  // it is always written back whole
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
  assign ev_addr0 = entry_addr(ev_entry0[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB], set);
  assign ev_addr1 = entry_addr(ev_entry1[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB], set);

  // ===========================================================================
  // Maintenance line
  // ===========================================================================

  wire [3:0] mt_odd;
  wire [3:0] mt_dirty_own;
  wire [3:0] mt_dirty_even;
  wire [3:0] mt_dirty_odd;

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

  reg     [WAYS-1:0] bk_match;
  integer            bw;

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

  wire unused_ok;
  assign unused_ok = &{1'b0, way_entry, victim_entry, unused_span};

endmodule
