// =============================================================================
// thb_l2_tag_choose.v
// Request fields and decision of a lookup
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_choose (
    // Operation
    input  wire [              2:0] kind,
    input  wire                     na_line,
    input  wire [    `THB_WD_W-1:0] desc,
    input  wire [              3:0] touched,
    input  wire [              3:0] full,
    input  wire                     cur_gen,
    input  wire                     managed,
    input  wire                     blk_full,
    input  wire                     quar_hit,
    input  wire                     quar_set_hit,
    input  wire                     na_hit,
    input  wire                     refetch,
    input  wire                     wbb_spare,
    input  wire                     split_room,
    input  wire [`THB_L2_TRK_W-1:0] free_trk,
    input  wire                     match_hit,
    input  wire [`THB_L2_WBB_W-1:0] match_id,
    input  wire                     wdone_valid,
    input  wire [`THB_L2_WBB_W-1:0] wdone_id,
    // Lookup of the set
    input  wire                     hit,
    input  wire                     hit_pending,
    input  wire                     hit_older,
    input  wire                     hit_syscoh,
    input  wire [              3:0] hit_valid,
    input  wire [              3:0] hit_dirty,
    input  wire [`THB_L2_TRK_W-1:0] hit_trk,
    input  wire                     set_parked,
    input  wire                     have_pair,
    input  wire                     have_victim,
    input  wire                     two_evictions,
    input  wire [`THB_L2_TRK_W-1:0] plru_trk,
    input  wire [`THB_L2_TRK_W-1:0] pair_park_trk,
    // Request fields
    output wire [  `THB_ADDR_W-1:0] req_addr,
    output wire [`THB_L2_TAG_W-1:0] req_tag,
    output wire [             32:0] line,
    output wire                     cmd_hi,
    output wire [             10:0] info,
    output wire                     is_read,
    output wire                     is_write,
    output wire                     syscoh,
    output wire                     empty_write,
    output wire                     nonalloc_write,
    output wire                     first_pass,
    output wire                     amo_mem,
    output wire                     amo_l2,
    output wire [              3:0] amo_sector,
    output wire [              3:0] eff_touched,
    output wire [              3:0] eff_full,
    output reg  [              3:0] req_sectors,
    output reg  [              1:0] req_halves,
    output wire [              1:0] write_halves,
    output reg  [              1:0] first_sector,
    output reg  [              2:0] sector_count,
    output wire                     write_wait,
    // Fresh tag entries
    output wire [    `THB_TE_W-1:0] fresh_entry,
    output wire [    `THB_TE_W-1:0] pair_entry0,
    output wire [    `THB_TE_W-1:0] pair_entry1,
    // Decision
    output reg  [              4:0] decision,
    output reg  [`THB_L2_TRK_W-1:0] park_target,
    output wire                     reuse_short,
    output wire                     reuse_stale,
    output wire                     refetch_stale
);

  localparam TRK_W = `THB_L2_TRK_W;

  `include "l2/thb_l2_tag_codes.vh"

  // ===========================================================================
  // Request fields
  // ===========================================================================

  wire [  `THB_XOP_W-1:0] op;
  wire [`THB_MTYPE_W-1:0] mtype;
  wire [ `THB_SIZE_W-1:0] size;
  wire                    na_read;
  wire                    unc_write;
  wire                    is_amo;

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

  // A refetched read finds an asked sector dirty when a younger write was
  // decided while its beat was in flight. The array then holds bytes the
  // read must not return, so it reads memory, where the sectors are as the
  // first decide saw them.
  assign refetch_stale = refetch && is_read && !managed &&
      ((kind == KIND_NEW) || (kind == KIND_PARK)) && hit &&
      ((hit_dirty & hit_valid & req_sectors) != 4'd0);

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

  // A miss waits for the youngest WBB entry of its line, unless it completes now
  assign write_wait = match_hit && !(wdone_valid && (wdone_id == match_id));

  // ===========================================================================
  // Fresh tag entries
  // ===========================================================================

  assign fresh_entry = {
    1'b0, {TRK_W{1'b0}}, 1'b0, 1'b0, cur_gen, syscoh, 4'd0, 4'd0, 4'd0, req_tag
  };

  // Entries of a pair
  function [`THB_TE_W-1:0] pair_fresh;
    input half;
    input fill;
    begin
      pair_fresh = {
        !fill,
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

  assign pair_entry0 = pair_fresh(1'b0, decision == D_PAIR_FILL);
  assign pair_entry1 = pair_fresh(1'b1, decision == D_PAIR_FILL);

  // ===========================================================================
  // Decision
  // ===========================================================================

  // An atomic replayed from a list onto a line pending on an agent-coherent
  // cached tracker waits for that fill, because writes merged into it come
  // before the atomic
  wire reuse_wait;

  assign reuse_wait = amo_mem && hit && hit_pending && !hit_syscoh;

  // The array holds bytes of the request that memory may not have
  wire array_newer;

  assign array_newer = hit && (hit_pending || ((hit_dirty & hit_valid & req_sectors) != 4'd0));

  // A list access never enters the park list, where younger requests of its
  // line may wait. It keeps its place at the head of the list and is
  // decided again.
  wire [4:0] park_decision;

  assign park_decision = (kind == KIND_LINE && na_line) ? D_HOLD : D_PARK_ON;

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
    end else if (kind == KIND_NEW && set_parked) begin
      // Older requests of the line may wait in the park list, also when the
      // line has a non-allocating list
      decision = D_PARK_SET;
    end else if ((kind == KIND_NEW || kind == KIND_PARK) && na_hit) begin
      decision = D_JOIN_NA;
    end else if (kind == KIND_LINE && na_line && ((is_read && (na_read || !array_newer)) || amo_mem) &&
                 !reuse_wait) begin
      // Reads and atomics of the list stay on the tracker, so none installs
      // the line ahead of an atomic behind it. A cacheable read whose line
      // holds dirty asked sectors or a pending fill takes the rules below
      // instead, because memory does not have those bytes yet.
      decision = D_REUSE_NA;
    end else if (amo_mem && hit && hit_pending) begin
      decision = park_decision;
      park_target = hit_trk;
    end else if (na_read || amo_mem || refetch_stale) begin
      decision = D_ALLOC_NA;
    end else if (unc_write) begin
      decision = D_UNC_WRITE;
    end else if (hit && hit_older) begin
      decision = park_decision;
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
        decision = park_decision;
        park_target = pair_park_trk;
      end else if (two_evictions && !split_room) begin
        decision = D_RESPIN;
      end else if (is_write && blk_full && (full == 4'hF) && !req_addr[7]) begin
        decision = D_PAIR_NOFILL;
      end else begin
        decision = D_PAIR_FILL;
      end
    end else if (is_write && syscoh) begin
      decision = D_WT_MISS;
    end else if (!have_victim) begin
      decision = park_decision;
      park_target = plru_trk;
    end else if (two_evictions && !split_room) begin
      decision = D_RESPIN;
    end else if (is_write && (touched == full)) begin
      decision = D_ALLOC_NOFILL;
    end else begin
      decision = D_ALLOC_FILL;
    end
  end

  // Atomics replayed from a non-allocating list onto a line still cached
  assign reuse_short = (decision == D_REUSE_NA) && amo_mem && hit && !hit_pending &&
      ((hit_dirty & hit_valid) != 4'd0) && !wbb_spare;
  assign reuse_stale = (decision == D_REUSE_NA) && amo_mem && hit && hit_pending && hit_syscoh;

  wire unused_ok;
  assign unused_ok = &{1'b0, desc};

endmodule
