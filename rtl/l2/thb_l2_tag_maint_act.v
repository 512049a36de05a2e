// =============================================================================
// thb_l2_tag_maint_act.v
// Tag actions of maintenance and the generation sweep
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_maint_act (
    input  wire [                       2:0] kind,
    input  wire [                       1:0] maint_kind,
    input  wire [                       2:0] maint_action,
    input  wire [                       3:0] maint_sectors,
    input  wire [         `THB_L2_TAG_W-1:0] maint_tag,
    input  wire [         `THB_L2_WAY_W-1:0] maint_way,
    input  wire                              managed,
    input  wire [`THB_L2_WAYS*`THB_TE_W-1:0] row,
    input  wire [     `THB_L2_SETWORD_W-1:0] setword,
    input  wire [         `THB_L2_SET_W-1:0] set,
    input  wire [          `THB_L2_WAYS-1:0] stale,
    input  wire [        `THB_L2_WAIT_W-1:0] entry,
    input  wire [           `THB_ADDR_W-1:0] req_addr,
    input  wire [                      32:0] line,
    input  wire                              cur_gen,
    input  wire                              write_wait,
    input  wire [         `THB_L2_WBB_W-1:0] match_id,
    input  wire [         `THB_L2_TRK_W-1:0] free_trk,
    input  wire [           `THB_ZFMT_W-1:0] look_format,
    input  wire [                      31:0] look_clear,
    input  wire [         `THB_L2_LRU_W-1:0] lru,
    input  wire [                       2:0] new_pair,
    input  wire [          `THB_L2_WAYS-1:0] way_managed,
    input  wire                              wbb_spare,
    input  wire [         `THB_L2_WBB_W-1:0] wbb_alloc_id,
    input  wire [             `THB_TE_W-1:0] mt_entry,
    input  wire                              mt_found,
    input  wire                              mt_managed,
    input  wire                              mt_pending,
    input  wire [                       3:0] mt_partner,
    input  wire [                       3:0] mt_even,
    input  wire                              mt_two,
    input  wire                              mt_evict,
    input  wire [                       3:0] mt_ev_way,
    input  wire [                       3:0] mt_ev_dirty,
    input  wire [             `THB_TE_W-1:0] mt_ev_entry,
    input  wire [           `THB_ADDR_W-1:0] mt_ev_addr,
    input  wire [                       3:0] bk_way,
    input  wire                              bk_hit,
    input  wire                              bk_pending,
    input  wire [                       3:0] bk_even,
    input  wire [                       3:0] bk_odd,
    input  wire [           `THB_ADDR_W-1:0] bk_addr,
    input  wire                              bk_fetch,
    input  wire                              two_evictions,
    input  wire [                       3:0] ev_way0,
    input  wire [                       3:0] ev_way1,
    output reg  [          `THB_L2_WAYS-1:0] row_we,
    output reg  [`THB_L2_WAYS*`THB_TE_W-1:0] row_new,
    output reg                               setword_we,
    output reg  [     `THB_L2_SETWORD_W-1:0] setword_new,
    output reg                               mac_valid,
    output reg  [            `THB_MAC_W-1:0] mac,
    output reg                               wbb_alloc,
    output reg  [           `THB_ADDR_W-1:0] wbb_addr,
    output reg                               cmd_alloc,
    output reg  [             `THB_TA_W-1:0] alloc_info,
    output reg                               code_push,
    output reg                               code_raw,
    output reg                               code_read,
    output reg                               respin,
    output reg                               evict_alloc,
    output reg                               evict_even,
    output reg  [                       1:0] maint_status,
    output reg                               maint_write
);

  localparam WAYS = `THB_L2_WAYS;
  localparam TE_W = `THB_TE_W;
  localparam KIND_SWEEP = 3'd4;
  localparam KIND_MAINT = 3'd5;
  localparam [1:0] MAINT_LINE = 2'd1;
  localparam [1:0] MAINT_BLOCK = 2'd2;
  localparam [1:0] MAINT_POISON = 2'd3;
  localparam [1:0] STATUS_DONE = 2'd0;
  localparam [1:0] STATUS_SKIPPED = 2'd1;
  localparam [1:0] STATUS_BUSY = 2'd2;
  localparam ACTION_INVALIDATE = 1;
  localparam ACTION_RAW = 2;

  `include "l2/thb_l2_plru.vh"
  `include "l2/thb_l2_evict.vh"

  integer w;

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
    alloc_info = {`THB_TA_W{1'b0}};
    alloc_info[`THB_TA_LINE_MSB:`THB_TA_LINE_LSB] = line;
    alloc_info[`THB_TA_GEN] = cur_gen;
    alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB] = entry;
    alloc_info[`THB_TA_WAIT] = write_wait;
    alloc_info[`THB_TA_WBB_MSB:`THB_TA_WBB_LSB] = match_id;
    respin = 1'b0;
    evict_alloc = 1'b0;
    evict_even = 1'b0;
    code_push = 1'b0;
    code_raw = 1'b0;
    code_read = 1'b0;
    maint_status = STATUS_DONE;
    maint_write = 1'b0;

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
          mac = with_eviction(mac, mt_ev_way, mt_ev_entry, mt_ev_dirty, mt_managed, wbb_alloc_id);
        end

        // Both lines of a dirty block cannot leave in one decide, so the even
        // line goes now and the operation is replayed, as for a respin
        if (mt_evict && mt_two) begin
          respin = 1'b1;
          row_we[mt_even] = 1'b1;
          row_new[mt_even*TE_W+`THB_TE_DIRTY_LSB+:4] = 4'd0;
          row_new[mt_even*TE_W+`THB_TE_WRITTEN] = 1'b0;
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
          row_new[mt_ev_way*TE_W+`THB_TE_WRITTEN] = 1'b0;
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
        // The eviction step of the allocation path writes back the even line
        respin = 1'b1;
        evict_even = 1'b1;
      end else begin
        row_we[ev_way0] = 1'b1;
        row_we[ev_way1] = 1'b1;
        row_new[ev_way0*TE_W+:TE_W] = {
          1'b0, free_trk, 1'b1, 1'b1, 2'b00, 12'd0, maint_tag[`THB_L2_TAG_W-1:1], 1'b0
        };
        row_new[ev_way1*TE_W+:TE_W] = {
          1'b0, free_trk, 1'b1, 1'b1, 2'b00, 12'd0, maint_tag[`THB_L2_TAG_W-1:1], 1'b1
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
        evict_alloc = 1'b1;
      end
    end

    // ---- Generation sweep clears stale lines
    if (kind == KIND_SWEEP) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        if (stale[w] && (|row[w*TE_W+`THB_TE_VALID_LSB+:4])) begin
          row_we[w] = 1'b1;
          row_new[w*TE_W+:TE_W] = {TE_W{1'b0}};
        end
      end
    end

  end

  wire unused_ok;
  assign unused_ok = &{1'b0, maint_tag, req_addr, mt_entry, mt_ev_entry, bk_addr};

endmodule
