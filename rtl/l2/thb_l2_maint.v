// =============================================================================
// thb_l2_maint.v
// Per-slice maintenance engine
// =============================================================================

`include "thb_defs.vh"

module thb_l2_maint #(
    parameter SLICE_ID    = 0,
    parameter RETRY_DEPTH = 16
) (
    input  wire                              clk,
    input  wire                              rst_n,
    // Command from the RAS unit, line aligned
    input  wire                              s_maint_valid,
    output wire                              s_maint_ready,
    input  wire [       `THB_MAINT_OP_W-1:0] s_maint_op,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `THB_ADDR_W-1:0] s_maint_start,
    input  wire [           `THB_ADDR_W-1:0] s_maint_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `THB_SURF_INDEX_W-1:0] s_maint_surface,
    output wire                              m_maint_done,
    output wire                              m_maint_err,
    // Surface entry of the command, from the slice surface table
    output wire [     `THB_SURF_INDEX_W-1:0] m_surf_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `THB_SURF_W-1:0] s_surf_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    // Operations into the tag pipeline, maintenance priority
    output wire                              m_walk_valid,
    input  wire                              m_walk_ready,
    output wire [                       1:0] m_walk_kind,
    output wire [         `THB_L2_SET_W-1:0] m_walk_set,
    output wire [         `THB_L2_WAY_W-1:0] m_walk_way,
    output wire [         `THB_L2_TAG_W-1:0] m_walk_tag,
    output wire [                       2:0] m_walk_action,
    output wire [           `THB_ADDR_W-1:0] m_walk_addr,
    // Result of each operation at the decide stage
    input  wire                              s_walk_rsp_valid,
    input  wire [                       1:0] s_walk_rsp_kind,
    input  wire [         `THB_L2_SET_W-1:0] s_walk_rsp_set,
    input  wire [           `THB_ADDR_W-1:0] s_walk_rsp_addr,
    input  wire [                       1:0] s_walk_rsp_status,
    input  wire [`THB_L2_WAYS*`THB_TE_W-1:0] s_walk_rsp_entries,
    input  wire                              s_walk_rsp_write,
    input  wire [         `THB_L2_WBB_W-1:0] s_walk_rsp_wbb,
    // Write responses of every WBB entry
    input  wire                              s_wdone_valid,
    input  wire [         `THB_L2_WBB_W-1:0] s_wdone_id,
    input  wire                              s_wdone_err,
    // Code updates and first-line write-backs of dirty blocks
    input  wire                              s_evict_idle,
    input  wire                              s_evict_err,
    // Hold of client requests to a surface
    output wire                              m_hold_valid,
    output wire [     `THB_SURF_INDEX_W-1:0] m_hold_surface,
    output wire                              m_hold_all,
    input  wire                              s_park_idle,
    input  wire                              s_surface_idle,
    // Metadata cache maintenance and code operations
    output wire                              m_meta_valid,
    input  wire                              m_meta_ready,
    output wire [                       1:0] m_meta_op,
    input  wire                              s_meta_done,
    input  wire                              s_meta_err,
    output wire                              m_code_valid,
    input  wire                              m_code_ready,
    output wire [                       1:0] m_code_op,
    output wire [           `THB_ADDR_W-1:0] m_code_addr,
    // Status
    output wire                              busy
);

  // ===========================================================================
  // Fields and states
  // ===========================================================================

  localparam ADDR_W = `THB_ADDR_W;
  localparam OP_W = `THB_MAINT_OP_W;
  localparam INDEX_W = `THB_SURF_INDEX_W;
  localparam SET_W = `THB_L2_SET_W;
  localparam WAYS = `THB_L2_WAYS;
  localparam WAY_W = `THB_L2_WAY_W;
  localparam TAG_W = `THB_L2_TAG_W;
  localparam TE_W = `THB_TE_W;
  localparam WBB = `THB_L2_WBB_ENTRIES;
  localparam WBB_W = `THB_L2_WBB_W;
  localparam SLICE_W = `THB_SLICE_W;
  localparam DIM_W = `THB_SURF_DIM_W;
  localparam BLOCKS_W = 2 * DIM_W;

  localparam LINE_LSB = `THB_ADDR_LINE_LSB;
  localparam BLOCK_LSB = `THB_ADDR_BLOCK_LSB;
  localparam KB_LSB = `THB_ADDR_FOLD_LSB;
  localparam LINE_W = ADDR_W - LINE_LSB;
  localparam BLOCK_W = ADDR_W - BLOCK_LSB;
  localparam KB_W = ADDR_W - KB_LSB;
  localparam SET_LSB = `THB_L2_SET_LSB;

  // Metadata: one 64-byte line per slice in every 256 bytes, 512 blocks each
  localparam META_BLOCKS_LSB = 9;
  localparam META_LINES_W = BLOCKS_W - META_BLOCKS_LSB + 1;

  localparam [1:0] KIND_PROBE = 2'd0;
  localparam [1:0] KIND_LINE = 2'd1;
  localparam [1:0] KIND_BLOCK = 2'd2;

  localparam [1:0] STATUS_DONE = 2'd0;
  localparam [1:0] STATUS_BUSY = 2'd2;

  localparam ACTION_WRITEBACK = 0;
  localparam ACTION_INVALIDATE = 1;
  localparam ACTION_RAW = 2;


  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_SETUP = 4'd1;
  localparam [STATE_W-1:0] S_SIZE = 4'd2;
  localparam [STATE_W-1:0] S_BOUND = 4'd3;
  localparam [STATE_W-1:0] S_START = 4'd4;
  localparam [STATE_W-1:0] S_BLOCKS = 4'd5;
  localparam [STATE_W-1:0] S_WALK = 4'd6;
  localparam [STATE_W-1:0] S_META = 4'd7;
  localparam [STATE_W-1:0] S_CODES = 4'd8;
  localparam [STATE_W-1:0] S_FINISH = 4'd9;
  localparam [STATE_W-1:0] S_DRAIN = 4'd10;

  // Work queue of probed sets and retry queue of sets or blocks
  localparam WORK_DEPTH = 4;
  localparam WORK_PTR_W = 2;
  localparam WORK_COUNT_W = 3;
  localparam RETRY_PTR_W = $clog2(RETRY_DEPTH);
  localparam RETRY_COUNT_W = $clog2(RETRY_DEPTH + 1);
  localparam INFLIGHT_MAX = 8;
  localparam INFLIGHT_W = 4;
  localparam GAP_W = 5;
  localparam DRAIN_W = 4;

  // A retried set or block waits this long, so a line held pending by a fill
  // does not take every maintenance slot while it waits.
  localparam [GAP_W-1:0] RETRY_GAP = 5'd31;

  // A request granted before the hold decides within this many cycles of the
  // drain, one respin or tag-error replay included, so a park it makes is seen
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 4'd15;

  localparam ROOM_W = ((INFLIGHT_W > RETRY_COUNT_W) ? INFLIGHT_W : RETRY_COUNT_W) + 1;
  localparam [ROOM_W-1:0] RETRY_FULL = RETRY_DEPTH[ROOM_W-1:0];
  localparam [WORK_COUNT_W-1:0] WORK_FULL = WORK_DEPTH;
  localparam [INFLIGHT_W-1:0] INFLIGHT_LIMIT = INFLIGHT_MAX;

  localparam [SLICE_W-1:0] OWN_SLICE = SLICE_ID;

  // ===========================================================================
  // Address helpers
  // ===========================================================================

  function [SLICE_W-1:0] fold_of;
    input [KB_W-1:0] kb;
    integer pair;
    begin
      fold_of = {SLICE_W{1'b0}};
      for (pair = 0; pair < KB_W; pair = pair + 2) begin
        fold_of = fold_of ^ kb[pair+:2];
      end
    end
  endfunction


  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg     [      STATE_W-1:0] state_reg;
  reg     [      STATE_W-1:0] state_next;

  // Command
  reg     [         OP_W-1:0] op_reg;
  reg     [      INDEX_W-1:0] surface_reg;
  reg     [       LINE_W-1:0] start_line_reg;
  reg     [       LINE_W-1:0] end_line_reg;
  reg     [      BLOCK_W-1:0] start_block_reg;
  reg     [        BLOCK_W:0] end_block_reg;
  reg     [    ADDR_W-16-1:0] surf_base_reg;
  reg     [        DIM_W-1:0] surf_pitch_reg;
  reg     [        DIM_W-1:0] surf_height_reg;
  reg     [     ADDR_W-8-1:0] surf_meta_reg;
  reg     [     BLOCKS_W-1:0] blocks_reg;
  reg                         err_reg;
  reg     [              2:0] action_reg;

  // Block walk of a decompress
  reg     [         KB_W-1:0] kb_reg;
  reg     [         KB_W-1:0] kb_last_reg;
  reg                         kb_done_reg;

  // Set walk
  reg     [          SET_W:0] probe_reg;
  reg     [ WORK_COUNT_W-1:0] reserved_reg;
  reg     [ WORK_COUNT_W-1:0] work_count_reg;
  reg     [   WORK_PTR_W-1:0] work_head_reg;
  reg     [   WORK_PTR_W-1:0] work_tail_reg;
  reg     [        SET_W-1:0] work_set_reg    [ 0:WORK_DEPTH-1];
  reg     [         WAYS-1:0] work_mask_reg   [ 0:WORK_DEPTH-1];
  reg     [   WAYS*TAG_W-1:0] work_tags_reg   [ 0:WORK_DEPTH-1];

  reg     [RETRY_COUNT_W-1:0] retry_count_reg;
  reg     [  RETRY_PTR_W-1:0] retry_head_reg;
  reg     [  RETRY_PTR_W-1:0] retry_tail_reg;
  reg     [       ADDR_W-1:0] retry_addr_reg  [0:RETRY_DEPTH-1];
  reg     [        GAP_W-1:0] gap_reg;
  reg     [      DRAIN_W-1:0] drain_reg;
  reg     [   INFLIGHT_W-1:0] inflight_reg;

  // Operation slot towards the tag pipeline
  reg                         slot_valid_reg;
  reg     [              1:0] slot_kind_reg;
  reg     [        SET_W-1:0] slot_set_reg;
  reg     [        WAY_W-1:0] slot_way_reg;
  reg     [        TAG_W-1:0] slot_tag_reg;
  reg     [       ADDR_W-1:0] slot_addr_reg;

  // Registered result
  reg                         rsp_valid_reg;
  reg     [              1:0] rsp_kind_reg;
  reg     [        SET_W-1:0] rsp_set_reg;
  reg     [       ADDR_W-1:0] rsp_addr_reg;
  reg     [              1:0] rsp_status_reg;
  reg     [    WAYS*TE_W-1:0] rsp_entries_reg;
  reg                         rsp_write_reg;
  reg     [        WBB_W-1:0] rsp_wbb_reg;

  // Writes of the command still waiting for their response
  reg     [          WBB-1:0] owed_reg;

  // Metadata
  wire                        meta_done_reg;
  wire    [ META_LINES_W-1:0] code_left_reg;

  reg                         done_reg;
  reg                         done_err_reg;

  // Decode of a probe result
  wire    [         WAYS-1:0] way_act;
  wire    [         WAYS-1:0] way_wait;
  wire    [   WAYS*TAG_W-1:0] way_tags;
  integer                     slot;

  wire                        accept;
  wire                        op_range;
  wire                        op_all;
  wire                        op_clear;
  wire                        op_decompress;
  wire                        op_flush;
  wire                        op_reserved;
  wire                        walk_fire;
  wire                        room;
  wire                        cand_line;
  wire                        cand_retry;
  wire                        cand_probe;
  wire                        block_hit;
  wire                        cand_block;
  wire                        load_line;
  wire                        load_retry;
  wire                        load_probe;
  wire                        load_block;
  wire                        load;
  wire    [         WAYS-1:0] head_mask;
  wire    [        WAY_W-1:0] head_way;
  wire                        head_found;
  wire    [         WAYS-1:0] head_rest;
  wire    [       ADDR_W-1:0] block_addr;
  wire                        rsp_probe;
  wire                        work_push;
  wire                        work_pop;
  wire                        work_release;
  wire                        retry_push;
  wire    [       ADDR_W-1:0] retry_push_addr;
  wire                        retry_pop;
  wire                        owe_set;
  wire                        owe_clear;
  wire                        owe_fail;
  wire                        meta_fail;
  wire                        walk_idle;

  // ===========================================================================
  // Command decode
  // ===========================================================================

  assign accept = s_maint_valid && s_maint_ready;

  assign op_flush = (op_reg == `THB_MAINT_FLUSH_RANGE) || (op_reg == `THB_MAINT_FLUSH_ALL);
  assign op_range = (op_reg == `THB_MAINT_FLUSH_RANGE) || (op_reg == `THB_MAINT_INVAL_RANGE);
  assign op_all = (op_reg == `THB_MAINT_FLUSH_ALL) || (op_reg == `THB_MAINT_INVAL_ALL);
  assign op_clear = (op_reg == `THB_MAINT_FAST_CLEAR);
  assign op_decompress = (op_reg == `THB_MAINT_DECOMPRESS);
  assign op_reserved = !(op_range || op_all || op_clear || op_decompress);

  always @(posedge clk) begin
    if (accept) begin
      op_reg         <= s_maint_op;
      surface_reg    <= s_maint_surface;
      start_line_reg <= s_maint_start[ADDR_W-1:LINE_LSB];
      end_line_reg   <= s_maint_end[ADDR_W-1:LINE_LSB];
    end

    if (state_reg == S_SETUP) begin
      surf_base_reg   <= s_surf_entry[`THB_SURF_BASE_LSB+:ADDR_W-16];
      surf_pitch_reg  <= s_surf_entry[`THB_SURF_PITCH_LSB+:DIM_W];
      surf_height_reg <= s_surf_entry[`THB_SURF_HEIGHT_LSB+:DIM_W];
      surf_meta_reg   <= s_surf_entry[`THB_SURF_META_LSB+:ADDR_W-8];
    end

    if (state_reg == S_SIZE) begin
      blocks_reg <= surf_pitch_reg * surf_height_reg;
    end

    // The surface is 64 KB aligned, so its block bounds are its line bounds
    if ((state_reg == S_BOUND) && op_clear) begin
      start_line_reg <= {surf_base_reg, {16 - LINE_LSB{1'b0}}};
      end_line_reg <= {surf_base_reg, {16 - LINE_LSB{1'b0}}} +
          {{LINE_W - BLOCKS_W - 1{1'b0}}, blocks_reg, 1'b0};
    end

    if (state_reg == S_START) begin
      start_block_reg <= start_line_reg[LINE_W-1:1];
      end_block_reg <= {1'b0, end_line_reg[LINE_W-1:1]} + {{BLOCK_W{1'b0}}, end_line_reg[0]};
      kb_last_reg     <= end_line_reg[LINE_W-1:KB_LSB-LINE_LSB] -
          {{KB_W - 1{1'b0}}, (end_line_reg[KB_LSB-LINE_LSB-1:0] == {KB_LSB - LINE_LSB{1'b0}})};
      action_reg[ACTION_WRITEBACK] <= op_flush || op_decompress;
      action_reg[ACTION_INVALIDATE] <= op_range || op_all || op_clear;
      action_reg[ACTION_RAW] <= op_decompress;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  assign walk_idle = probe_reg[SET_W] && (reserved_reg == {WORK_COUNT_W{1'b0}}) &&
      (retry_count_reg == {RETRY_COUNT_W{1'b0}}) && (inflight_reg == {INFLIGHT_W{1'b0}}) &&
      (owed_reg == {WBB{1'b0}}) && s_evict_idle;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (accept) begin
          state_next = S_SETUP;
        end
      end
      S_SETUP:  state_next = op_reserved ? S_FINISH : S_SIZE;
      S_SIZE:   state_next = S_BOUND;
      S_BOUND:  state_next = S_START;
      S_START:  state_next = op_decompress ? S_BLOCKS : (op_clear ? S_DRAIN : S_WALK);
      S_DRAIN: begin
        if ((drain_reg == {DRAIN_W{1'b0}}) && s_park_idle) begin
          state_next = S_WALK;
        end
      end
      S_BLOCKS: begin
        if (kb_done_reg && (retry_count_reg == {RETRY_COUNT_W{1'b0}}) &&
            (inflight_reg == {INFLIGHT_W{1'b0}})) begin
          state_next = S_WALK;
        end
      end
      S_WALK: begin
        if (walk_idle) begin
          state_next = (op_flush || op_all || op_decompress) ? S_META : (op_clear ? S_CODES : S_FINISH);
        end
      end
      S_META: begin
        if (meta_done_reg) begin
          state_next = S_FINISH;
        end
      end
      S_CODES: begin
        if (code_left_reg == {META_LINES_W{1'b0}}) begin
          state_next = S_FINISH;
        end
      end
      S_FINISH: state_next = S_IDLE;
      default:  state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= S_IDLE;
      done_reg     <= 1'b0;
      done_err_reg <= 1'b0;
    end else begin
      state_reg    <= state_next;
      done_reg     <= (state_reg == S_FINISH);
      done_err_reg <= (state_reg == S_FINISH) && (err_reg || op_reserved);
    end
  end

  assign s_maint_ready = (state_reg == S_IDLE);
  assign m_maint_done = done_reg;
  assign m_maint_err = done_err_reg;
  assign m_surf_index = surface_reg;
  assign busy = (state_reg != S_IDLE);

  // Clients of the surface wait from the first invalidation to the last code.
  // Every new request waits until the requests parked before the command have
  // replayed, because one of them could otherwise fill a block of the surface
  // from its old code after the walk has passed its set.
  assign m_hold_valid = op_clear && (state_reg != S_IDLE) && (state_reg != S_FINISH);
  assign m_hold_surface = surface_reg;
  assign m_hold_all = op_clear && ((state_reg == S_SETUP) || (state_reg == S_SIZE) ||
      (state_reg == S_BOUND) || (state_reg == S_START) || (state_reg == S_DRAIN));

  // ===========================================================================
  // Operation choice
  // ===========================================================================

  thb_prio_enc #(
      .N(WAYS)
  ) u_head_way (
      .in   (head_mask),
      .index(head_way),
      .found(head_found)
  );

  assign head_mask = work_mask_reg[work_head_reg];
  assign head_rest = head_mask & ~({{WAYS - 1{1'b0}}, 1'b1} << head_way);

  assign block_addr = {kb_reg, OWN_SLICE ^ fold_of(kb_reg), {BLOCK_LSB{1'b0}}};
  assign block_hit = ({1'b0, block_addr[ADDR_W-1:BLOCK_LSB]} < end_block_reg) &&
      (block_addr[ADDR_W-1:BLOCK_LSB] >= start_block_reg);

  // Every operation in flight may push one retry, so room is kept for all
  assign room = (({{(ROOM_W - INFLIGHT_W) {1'b0}}, inflight_reg} +
      {{(ROOM_W - RETRY_COUNT_W) {1'b0}}, retry_count_reg}) < RETRY_FULL) &&
      (inflight_reg < INFLIGHT_LIMIT);

  assign cand_line = (state_reg == S_WALK) && (work_count_reg != {WORK_COUNT_W{1'b0}}) && head_found;
  assign cand_retry = ((state_reg == S_BLOCKS) || ((state_reg == S_WALK) && (reserved_reg < WORK_FULL))) &&
      (retry_count_reg != {RETRY_COUNT_W{1'b0}}) && (gap_reg == {GAP_W{1'b0}});
  assign cand_probe = (state_reg == S_WALK) && !probe_reg[SET_W] && (reserved_reg < WORK_FULL);
  assign cand_block = (state_reg == S_BLOCKS) && !kb_done_reg && block_hit;

  assign load = !slot_valid_reg && room && (cand_line || cand_retry || cand_probe || cand_block);
  assign load_line = load && cand_line;
  assign load_retry = load && !cand_line && cand_retry;
  assign load_probe = load && !cand_line && !cand_retry && cand_probe;
  assign load_block = load && !cand_line && !cand_retry && cand_block;

  assign walk_fire = slot_valid_reg && m_walk_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= 1'b0;
    end else if (load) begin
      slot_valid_reg <= 1'b1;
    end else if (walk_fire) begin
      slot_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_line) begin
      slot_kind_reg <= KIND_LINE;
      slot_set_reg  <= work_set_reg[work_head_reg];
      slot_way_reg  <= head_way;
      slot_tag_reg  <= work_tags_reg[work_head_reg][head_way*TAG_W+:TAG_W];
      slot_addr_reg <= {ADDR_W{1'b0}};
    end else if (load_retry) begin
      slot_kind_reg <= (state_reg == S_BLOCKS) ? KIND_BLOCK : KIND_PROBE;
      slot_set_reg  <= retry_addr_reg[retry_head_reg][SET_LSB+:SET_W];
      slot_way_reg  <= {WAY_W{1'b0}};
      slot_tag_reg  <= {retry_addr_reg[retry_head_reg][ADDR_W-1:SET_LSB+SET_W], 1'b0};
      slot_addr_reg <= retry_addr_reg[retry_head_reg];
    end else if (load_probe) begin
      slot_kind_reg <= KIND_PROBE;
      slot_set_reg  <= probe_reg[SET_W-1:0];
      slot_way_reg  <= {WAY_W{1'b0}};
      slot_tag_reg  <= {TAG_W{1'b0}};
      slot_addr_reg <= {{ADDR_W - SET_LSB - SET_W{1'b0}}, probe_reg[SET_W-1:0], {SET_LSB{1'b0}}};
    end else if (load_block) begin
      slot_kind_reg <= KIND_BLOCK;
      slot_set_reg  <= block_addr[SET_LSB+:SET_W];
      slot_way_reg  <= {WAY_W{1'b0}};
      slot_tag_reg  <= {block_addr[ADDR_W-1:SET_LSB+SET_W], 1'b0};
      slot_addr_reg <= block_addr;
    end
  end

  assign m_walk_valid = slot_valid_reg;
  assign m_walk_kind = slot_kind_reg;
  assign m_walk_set = slot_set_reg;
  assign m_walk_way = slot_way_reg;
  assign m_walk_tag = slot_tag_reg;
  assign m_walk_action = action_reg;
  assign m_walk_addr = slot_addr_reg;

  // ===========================================================================
  // Walk pointers
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_reg    <= {(SET_W + 1) {1'b0}};
      kb_done_reg  <= 1'b0;
      gap_reg      <= {GAP_W{1'b0}};
      drain_reg    <= {DRAIN_W{1'b0}};
      inflight_reg <= {INFLIGHT_W{1'b0}};
    end else begin
      if (state_reg == S_START) begin
        probe_reg   <= {(SET_W + 1) {1'b0}};
        kb_done_reg <= (end_line_reg <= start_line_reg);
        kb_reg      <= start_line_reg[LINE_W-1:KB_LSB-LINE_LSB];
      end else if (load_probe) begin
        probe_reg <= probe_reg + 1'b1;
      end

      // Blocks outside the range are passed over without a slot
      if ((state_reg == S_BLOCKS) && !kb_done_reg && (load_block || !block_hit)) begin
        if (kb_reg == kb_last_reg) begin
          kb_done_reg <= 1'b1;
        end else begin
          kb_reg <= kb_reg + 1'b1;
        end
      end

      if (state_reg == S_START) begin
        drain_reg <= DRAIN_CYCLES;
      end else if (drain_reg != {DRAIN_W{1'b0}}) begin
        drain_reg <= drain_reg - 1'b1;
      end

      if (load_retry) begin
        gap_reg <= RETRY_GAP;
      end else if (gap_reg != {GAP_W{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end

      inflight_reg <= inflight_reg + {{INFLIGHT_W - 1{1'b0}}, load} -
          {{INFLIGHT_W - 1{1'b0}}, rsp_valid_reg};
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= s_walk_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (s_walk_rsp_valid) begin
      rsp_kind_reg    <= s_walk_rsp_kind;
      rsp_set_reg     <= s_walk_rsp_set;
      rsp_addr_reg    <= s_walk_rsp_addr;
      rsp_status_reg  <= s_walk_rsp_status;
      rsp_entries_reg <= s_walk_rsp_entries;
      rsp_write_reg   <= s_walk_rsp_write;
      rsp_wbb_reg     <= s_walk_rsp_wbb;
    end
  end

  // Lines of a probed set that the command acts on, or must wait for
  thb_l2_maint_sel #(
      .SLICE_ID(SLICE_ID)
  ) u_sel (
      .op_all       (op_all),
      .op_decompress(op_decompress),
      .start_line   (start_line_reg),
      .end_line     (end_line_reg),
      .start_block  (start_block_reg),
      .end_block    (end_block_reg),
      .set          (rsp_set_reg),
      .entries      (rsp_entries_reg),
      .act_ways     (way_act),
      .wait_ways    (way_wait),
      .tags         (way_tags)
  );

  assign rsp_probe = rsp_valid_reg && (rsp_kind_reg == KIND_PROBE);
  assign work_push = rsp_probe && (way_act != {WAYS{1'b0}});
  assign work_release = rsp_probe && (way_act == {WAYS{1'b0}});
  assign work_pop = load_line && (head_rest == {WAYS{1'b0}});

  // A busy line or block is tried again after the gap
  assign retry_push = rsp_valid_reg && (
      (rsp_probe && (way_wait != {WAYS{1'b0}})) ||
      ((rsp_kind_reg != KIND_PROBE) && (rsp_status_reg == STATUS_BUSY)));
  assign retry_push_addr = (rsp_kind_reg == KIND_BLOCK) ? rsp_addr_reg :
      {{ADDR_W - SET_LSB - SET_W{1'b0}}, rsp_set_reg, {SET_LSB{1'b0}}};
  assign retry_pop = load_retry;

  // ===========================================================================
  // Work queue
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      work_head_reg  <= {WORK_PTR_W{1'b0}};
      work_tail_reg  <= {WORK_PTR_W{1'b0}};
      work_count_reg <= {WORK_COUNT_W{1'b0}};
      reserved_reg   <= {WORK_COUNT_W{1'b0}};
    end else begin
      work_head_reg <= work_head_reg + {{WORK_PTR_W - 1{1'b0}}, work_pop};
      work_tail_reg <= work_tail_reg + {{WORK_PTR_W - 1{1'b0}}, work_push};
      work_count_reg <= work_count_reg + {{WORK_COUNT_W - 1{1'b0}}, work_push} -
          {{WORK_COUNT_W - 1{1'b0}}, work_pop};
      reserved_reg <= reserved_reg + {{WORK_COUNT_W - 1{1'b0}}, load_probe || (load_retry && (state_reg == S_WALK))} -
          {{WORK_COUNT_W - 1{1'b0}}, work_pop} - {{WORK_COUNT_W - 1{1'b0}}, work_release};
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < WORK_DEPTH; slot = slot + 1) begin
      if (work_push && (work_tail_reg == slot[WORK_PTR_W-1:0])) begin
        work_set_reg[slot]  <= rsp_set_reg;
        work_mask_reg[slot] <= way_act;
        work_tags_reg[slot] <= way_tags;
      end else if (load_line && (work_head_reg == slot[WORK_PTR_W-1:0])) begin
        work_mask_reg[slot] <= head_rest;
      end
    end
  end

  // ===========================================================================
  // Retry queue
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_head_reg  <= {RETRY_PTR_W{1'b0}};
      retry_tail_reg  <= {RETRY_PTR_W{1'b0}};
      retry_count_reg <= {RETRY_COUNT_W{1'b0}};
    end else begin
      retry_head_reg <= retry_head_reg + {{RETRY_PTR_W - 1{1'b0}}, retry_pop};
      retry_tail_reg <= retry_tail_reg + {{RETRY_PTR_W - 1{1'b0}}, retry_push};
      retry_count_reg <= retry_count_reg + {{RETRY_COUNT_W - 1{1'b0}}, retry_push} -
          {{RETRY_COUNT_W - 1{1'b0}}, retry_pop};
    end
  end

  always @(posedge clk) begin
    if (retry_push) begin
      retry_addr_reg[retry_tail_reg] <= retry_push_addr;
    end
  end

  // ===========================================================================
  // Write responses
  // ===========================================================================

  assign owe_set = rsp_valid_reg && (rsp_kind_reg == KIND_LINE) &&
      (rsp_status_reg == STATUS_DONE) && rsp_write_reg;
  assign owe_clear = s_wdone_valid && owed_reg[s_wdone_id];
  assign owe_fail = owe_clear && s_wdone_err;
  assign meta_fail = (state_reg == S_META) && s_meta_done && s_meta_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {WBB{1'b0}};
      err_reg  <= 1'b0;
    end else begin
      if (owe_clear) begin
        owed_reg[s_wdone_id] <= 1'b0;
      end
      if (owe_set) begin
        owed_reg[rsp_wbb_reg] <= 1'b1;
      end
      if (state_reg == S_SETUP) begin
        err_reg <= 1'b0;
      end else if (owe_fail || s_evict_err || meta_fail) begin
        err_reg <= 1'b1;
      end
    end
  end


  thb_l2_maint_meta #(
      .SLICE_ID(SLICE_ID)
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .blocks_reg(blocks_reg),
      .m_code_ready(m_code_ready),
      .m_meta_ready(m_meta_ready),
      .op_clear(op_clear),
      .op_reg(op_reg),
      .s_meta_done(s_meta_done),
      .s_surface_idle(s_surface_idle),
      .state_reg(state_reg),
      .surf_meta_reg(surf_meta_reg),
      .code_left_reg(code_left_reg),
      .m_code_addr(m_code_addr),
      .m_code_op(m_code_op),
      .m_code_valid(m_code_valid),
      .m_meta_op(m_meta_op),
      .m_meta_valid(m_meta_valid),
      .meta_done_reg(meta_done_reg)
  );

endmodule
