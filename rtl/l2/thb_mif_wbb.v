// =============================================================================
// thb_mif_wbb.v
// Write-back buffer: entries, SECDED data, ordering, W beats
// =============================================================================

`include "thb_defs.vh"

module thb_mif_wbb #(
    parameter WBB_ENTRIES = `THB_L2_WBB_ENTRIES,
    parameter WBB_W = `THB_L2_WBB_W
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [  `THB_CFG_RETRY_W-1:0] cfg_retry,
    input  wire [`THB_CFG_TIMEOUT_W-1:0] cfg_timeout,
    input  wire [`THB_CFG_TIMEOUT_W-1:0] age_now,
    input  wire                          s_wbb_alloc_valid,
    input  wire                          s_wbb_alloc_meta,
    input  wire [       `THB_ADDR_W-1:0] s_wbb_alloc_addr,
    output wire [             WBB_W-1:0] m_wbb_alloc_id,
    output wire [                   7:0] m_wbb_room_data,
    output wire [                   2:0] m_wbb_room_meta,
    input  wire                          s_wbb_wr_valid,
    input  wire [             WBB_W-1:0] s_wbb_wr_id,
    input  wire                          s_wbb_wr_half,
    input  wire [       `THB_BEAT_W-1:0] s_wbb_wr_data,
    input  wire [       `THB_MASK_W-1:0] s_wbb_wr_mask,
    input  wire [     `THB_POISON_W-1:0] s_wbb_wr_poison,
    input  wire                          s_wbb_wr_last,
    output wire                          m_wdone_valid,
    output wire [             WBB_W-1:0] m_wdone_id,
    output wire [       `THB_ADDR_W-1:0] m_wdone_addr,
    output wire                          m_wdone_err,
    input  wire                          s_match_valid,
    input  wire [                  32:0] s_match_line,
    output wire                          m_match_hit,
    output wire [             WBB_W-1:0] m_match_id,
    input  wire                          s_bar_valid,
    output wire                          s_bar_ready,
    output wire                          m_bar_done,
    output wire                          m_bar_err,
    input  wire                          s_aw_can_load,
    input  wire                          s_id_avail_data,
    input  wire                          s_id_avail_meta,
    output wire                          m_issue_valid,
    output wire [             WBB_W-1:0] m_issue_entry,
    output wire [       `THB_ADDR_W-1:0] m_issue_addr,
    output wire                          m_issue_two,
    output wire                          m_issue_meta,
    output wire [       `THB_BEAT_W-1:0] m_axi_wdata,
    output wire [       `THB_MASK_W-1:0] m_axi_wstrb,
    output wire                          m_axi_wlast,
    output wire [     `THB_POISON_W-1:0] m_axi_wpoison,
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,
    input  wire                          s_resp_valid,
    output wire                          s_resp_ready,
    input  wire [             WBB_W-1:0] s_resp_entry,
    input  wire [                   1:0] s_resp_code,
    output wire                          m_abandon_valid,
    output wire [             WBB_W-1:0] m_abandon_entry,
    output wire                          evt_valid,
    output wire [        `THB_EVT_W-1:0] evt_data,
    input  wire                          evt_ready,
    output wire                          ecc_evt_valid,
    output wire [        `THB_EVT_W-1:0] ecc_evt_data,
    input  wire                          ecc_evt_room,
    output wire                          busy
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam ADDR_W = `THB_ADDR_W;
  localparam LINE_LSB = `THB_ADDR_LINE_LSB;
  localparam LINE_W = ADDR_W - LINE_LSB;
  localparam ENTRIES = WBB_ENTRIES;
  localparam ENTRY_W = WBB_W;
  localparam META_ENTRIES = `THB_L2_WBB_META;
  localparam DATA_ENTRIES = ENTRIES - META_ENTRIES;
  localparam DATA_COUNT_W = $clog2(DATA_ENTRIES + 1);
  localparam META_COUNT_W = $clog2(META_ENTRIES + 1);
  localparam AGE_W = `THB_CFG_TIMEOUT_W;
  localparam RETRY_W = `THB_CFG_RETRY_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;
  localparam POISON_W = `THB_POISON_W;
  localparam WORDS = BEAT_W / 64;
  localparam CHECK_W = `THB_ECC64_CHECK_W;
  localparam SIDE_W = MASK_W + POISON_W;
  localparam ROW_W = BEAT_W + WORDS * CHECK_W + SIDE_W + CHECK_W;
  localparam ROWS = ENTRIES * 2;
  localparam ROW_ADDR_W = ENTRY_W + 1;

  localparam integer DATA_ENTRIES_VALUE = DATA_ENTRIES;
  localparam [ENTRY_W-1:0] FIRST_META_ENTRY = DATA_ENTRIES_VALUE[ENTRY_W-1:0];
  localparam integer META_ENTRIES_VALUE = META_ENTRIES;
  localparam [META_COUNT_W-1:0] META_FULL = META_ENTRIES_VALUE[META_COUNT_W-1:0];
  localparam [DATA_COUNT_W-1:0] DATA_FULL = DATA_ENTRIES_VALUE[DATA_COUNT_W-1:0];
  localparam integer LAST_ENTRY_VALUE = ENTRIES - 1;
  localparam [ENTRY_W-1:0] LAST_ENTRY = LAST_ENTRY_VALUE[ENTRY_W-1:0];

  // Entry states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ENTRY_FREE = 3'd0;
  localparam [STATE_W-1:0] ENTRY_OPEN = 3'd1;
  localparam [STATE_W-1:0] ENTRY_READY = 3'd2;
  localparam [STATE_W-1:0] ENTRY_ISSUED = 3'd3;
  localparam [STATE_W-1:0] ENTRY_ZOMBIE = 3'd4;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Entry table
  reg  [        STATE_W-1:0] state_reg       [0:ENTRIES-1];
  reg  [         LINE_W-1:0] line_reg        [0:ENTRIES-1];
  reg  [        ENTRY_W-1:0] next_ptr_reg    [0:ENTRIES-1];
  reg  [          AGE_W-1:0] stamp_reg       [0:ENTRIES-1];
  reg  [        RETRY_W-1:0] retry_reg       [0:ENTRIES-1];
  reg  [                1:0] chunk_used_reg  [0:ENTRIES-1];
  reg  [        ENTRIES-1:0] complete_reg;
  reg  [        ENTRIES-1:0] blocked_reg;
  reg  [        ENTRIES-1:0] tail_reg;
  reg  [        ENTRIES-1:0] next_valid_reg;
  reg  [        ENTRIES-1:0] in_queue_reg;
  reg  [        ENTRIES-1:0] w_pending_reg;
  wire [        ENTRIES-1:0] listed;
  wire [        ENTRIES-1:0] alloc_match;
  wire [        ENTRIES-1:0] query_match;

  // Allocation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       LINE_LSB-1:0] unused_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   DATA_COUNT_W-1:0] data_free_count;
  wire [   META_COUNT_W-1:0] meta_free_count;
  wire [         LINE_W-1:0] alloc_line;
  wire                       alloc_blocked;
  wire [        ENTRIES-1:0] alloc_onehot;

  // Write stage
  wire                       wr_valid_reg;
  wire [        ENTRY_W-1:0] wr_entry_reg;
  wire                       wr_half_reg;
  wire [         MASK_W-1:0] wr_mask_reg;
  wire                       wr_last_reg;
  wire                       wr_complete;
  wire                       wr_blocked;
  wire                       wr_ready;
  wire                       wr_entry_meta;
  wire [          ROW_W-1:0] wr_row;

  // Service stage
  reg                        resp_valid_reg;
  reg  [        ENTRY_W-1:0] resp_entry_reg;
  reg  [                1:0] resp_code_reg;
  wire                       resp_take;
  wire                       resp_live;
  wire                       resp_ok;
  wire                       resp_retry_left;
  wire                       resp_free;
  wire                       resp_retry;
  wire                       resp_event;
  reg  [        ENTRY_W-1:0] scan_ptr_reg;
  wire [        STATE_W-1:0] scan_state;
  wire [          AGE_W-1:0] scan_elapsed;
  wire                       scan_expired;
  wire                       scan_release;
  wire                       scan_timeout;
  wire                       scan_act;
  wire                       logical_free;
  wire [        ENTRY_W-1:0] free_entry;
  wire [        ENTRIES-1:0] free_onehot;
  wire                       free_err;
  wire                       physical_free;
  wire                       unblock;
  wire [        ENTRY_W-1:0] unblock_entry;
  wire                       unblock_ready;
  wire                       rsp_push;
  wire [        ENTRY_W-1:0] rsp_push_entry;
  wire                       rsp_push_meta;

  // Issue and W engine
  wire                       issue_fire;
  wire                       pop_any;
  wire [        ENTRY_W-1:0] pick_entry;
  wire [                1:0] pick_chunks;
  wire                       w_read;
  wire                       w_read_last;
  wire [        ENTRY_W-1:0] wcmd_entry;
  wire [     ROW_ADDR_W-1:0] w_row_addr;
  wire [          ROW_W-1:0] rd_row;
  wire                       wbeat_busy;
  wire                       fix_valid;
  wire [     ROW_ADDR_W-1:0] fix_row;
  wire [          ROW_W-1:0] fix_data;
  wire [ENTRIES*STATE_W-1:0] entry_state;
  wire [         LINE_W-1:0] wcmd_line;

  // Barrier
  reg                        bar_busy_reg;
  reg  [        ENTRIES-1:0] bar_pending_reg;
  reg                        bar_done_reg;
  reg                        bar_err_reg;

  genvar index;

  // ===========================================================================
  // Allocation
  // ===========================================================================

  thb_mif_wbb_alloc #(
      .WBB_ENTRIES(WBB_ENTRIES),
      .WBB_W      (WBB_W)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .s_wbb_alloc_valid(s_wbb_alloc_valid),
      .s_wbb_alloc_meta(s_wbb_alloc_meta),
      .m_wbb_alloc_id(m_wbb_alloc_id),
      .m_wbb_room_data(m_wbb_room_data),
      .m_wbb_room_meta(m_wbb_room_meta),
      .data_free_count(data_free_count),
      .meta_free_count(meta_free_count),
      .physical_free(physical_free),
      .free_entry(free_entry),
      .alloc_line(alloc_line),
      .s_match_valid(s_match_valid),
      .s_match_line(s_match_line),
      .query_match(query_match),
      .m_match_hit(m_match_hit),
      .m_match_id(m_match_id)
  );

  // Entries of one line form a chain from oldest to youngest. Only the
  // youngest carries the tail flag, so at most one entry matches a line.
  assign alloc_line = s_wbb_alloc_addr[ADDR_W-1:LINE_LSB];
  assign unused_offset = s_wbb_alloc_addr[LINE_LSB-1:0];
  assign alloc_blocked = |(alloc_match & ~free_onehot);

  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : gen_match
      assign listed[index] = (state_reg[index] == ENTRY_OPEN) ||
          (state_reg[index] == ENTRY_READY) || (state_reg[index] == ENTRY_ISSUED);
      assign alloc_match[index] = listed[index] && tail_reg[index] &&
          (line_reg[index] == alloc_line);
      assign query_match[index] = listed[index] && tail_reg[index] && !free_onehot[index] &&
          (line_reg[index] == s_match_line);
      assign alloc_onehot[index] = s_wbb_alloc_valid && (m_wbb_alloc_id == index);
      assign free_onehot[index] = logical_free && (free_entry == index);
    end
  endgenerate

  // ===========================================================================
  // Data write
  // ===========================================================================

  thb_mif_wbb_write #(
      .WBB_W(WBB_W),
      .ROW_W(ROW_W)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .s_wbb_wr_valid(s_wbb_wr_valid),
      .s_wbb_wr_id(s_wbb_wr_id),
      .s_wbb_wr_half(s_wbb_wr_half),
      .s_wbb_wr_data(s_wbb_wr_data),
      .s_wbb_wr_mask(s_wbb_wr_mask),
      .s_wbb_wr_poison(s_wbb_wr_poison),
      .s_wbb_wr_last(s_wbb_wr_last),
      .wr_valid_reg(wr_valid_reg),
      .wr_entry_reg(wr_entry_reg),
      .wr_half_reg(wr_half_reg),
      .wr_mask_reg(wr_mask_reg),
      .wr_last_reg(wr_last_reg),
      .wr_row(wr_row)
  );

  thb_ram_1r1w #(
      .WIDTH (ROW_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_ADDR_W)
  ) u_data (
      .clk    (clk),
      .wr_en  (wr_valid_reg || fix_valid),
      .wr_addr(wr_valid_reg ? {wr_entry_reg, wr_half_reg} : fix_row),
      .wr_data(wr_valid_reg ? wr_row : fix_data),
      .rd_en  (w_read),
      .rd_addr(w_row_addr),
      .rd_data(rd_row)
  );

  // A last write makes the entry ready unless an older entry of its line is
  // still unanswered. The unblock of this cycle counts.
  assign wr_complete = wr_valid_reg && wr_last_reg;
  assign wr_blocked = blocked_reg[wr_entry_reg] && !(unblock && (unblock_entry == wr_entry_reg));
  assign wr_ready = wr_complete && (state_reg[wr_entry_reg] == ENTRY_OPEN) && !wr_blocked;
  assign wr_entry_meta = (wr_entry_reg >= FIRST_META_ENTRY);

  // ===========================================================================
  // Responses, timeouts and frees
  // ===========================================================================

  assign s_resp_ready = !resp_valid_reg || resp_take;
  assign resp_take = resp_valid_reg && evt_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_reg <= 1'b0;
    end else if (s_resp_ready) begin
      resp_valid_reg <= s_resp_valid;
    end
  end

  always @(posedge clk) begin
    if (s_resp_ready && s_resp_valid) begin
      resp_entry_reg <= s_resp_entry;
      resp_code_reg  <= s_resp_code;
    end
  end

  // A response for an entry that timed out in the same cycle is ignored
  assign resp_live = (state_reg[resp_entry_reg] == ENTRY_ISSUED);
  assign resp_ok = !resp_code_reg[1];
  assign resp_retry_left = (retry_reg[resp_entry_reg] < cfg_retry);
  assign resp_free = resp_take && resp_live && (resp_ok || !resp_retry_left);
  assign resp_retry = resp_take && resp_live && !resp_ok && resp_retry_left;
  assign resp_event = resp_take && resp_live && !resp_ok;

  // One entry is examined per cycle. An entry blocked behind an older one of
  // its line does not time out until it is unblocked, so no chain is spliced.
  assign scan_state = state_reg[scan_ptr_reg];
  assign scan_elapsed = age_now - stamp_reg[scan_ptr_reg];
  assign scan_expired = (cfg_timeout != {AGE_W{1'b0}}) && (scan_elapsed >= cfg_timeout) &&
      ((scan_state == ENTRY_READY) || (scan_state == ENTRY_ISSUED));
  assign scan_release = (scan_state == ENTRY_ZOMBIE) && !in_queue_reg[scan_ptr_reg] &&
      !w_pending_reg[scan_ptr_reg];
  assign scan_timeout = !resp_valid_reg && scan_expired && evt_ready;
  assign scan_act = !resp_valid_reg && (scan_release || scan_timeout);

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_ptr_reg <= {ENTRY_W{1'b0}};
    end else if (!(scan_expired || scan_release) || scan_act) begin
      scan_ptr_reg <= (scan_ptr_reg == LAST_ENTRY) ? {ENTRY_W{1'b0}} : scan_ptr_reg + 1'b1;
    end
  end

  // A timed-out entry leaves the line chain and the barrier at once, but its
  // storage is kept until no queue or W read refers to it.
  assign logical_free = resp_free || scan_timeout;
  assign free_entry = resp_valid_reg ? resp_entry_reg : scan_ptr_reg;
  assign free_err = scan_timeout || !resp_ok;
  assign physical_free = resp_free || (scan_act && scan_release);

  assign unblock = logical_free && next_valid_reg[free_entry];
  assign unblock_entry = next_ptr_reg[free_entry];
  assign unblock_ready = unblock && complete_reg[unblock_entry] &&
      (state_reg[unblock_entry] == ENTRY_OPEN);

  assign rsp_push = resp_retry || unblock_ready;
  assign rsp_push_entry = resp_retry ? resp_entry_reg : unblock_entry;
  assign rsp_push_meta = (rsp_push_entry >= FIRST_META_ENTRY);

  assign m_wdone_valid = logical_free;
  assign m_wdone_id = free_entry;
  assign m_wdone_addr = {line_reg[free_entry], {LINE_LSB{1'b0}}};
  assign m_wdone_err = free_err;

  assign m_abandon_valid = scan_timeout && (scan_state == ENTRY_ISSUED);
  assign m_abandon_entry = scan_ptr_reg;

  assign evt_valid = resp_event || scan_timeout;
  assign evt_data[`THB_EVT_SEV] = scan_timeout || !resp_retry_left;
  assign evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = scan_timeout ? `THB_EVT_TIMEOUT :
      `THB_EVT_AXI_WRITE;
  assign evt_data[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = m_wdone_addr;
  assign evt_data[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = scan_timeout ? 8'd0 : {6'd0, resp_code_reg};

  // ===========================================================================
  // Entry table
  // ===========================================================================

  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : gen_entry
      wire wr_hit;
      wire issue_hit;
      wire link_hit;
      wire free_hit;
      wire unblock_hit;

      assign wr_hit = wr_valid_reg && (wr_entry_reg == index);
      assign issue_hit = issue_fire && (pick_entry == index);
      assign link_hit = s_wbb_alloc_valid && alloc_match[index] && !free_onehot[index];
      assign free_hit = free_onehot[index];
      assign unblock_hit = unblock && (unblock_entry == index);

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[index] <= ENTRY_FREE;
        end else if (alloc_onehot[index]) begin
          state_reg[index] <= ENTRY_OPEN;
        end else if (wr_hit && wr_ready) begin
          state_reg[index] <= ENTRY_READY;
        end else if (unblock_hit && unblock_ready) begin
          state_reg[index] <= ENTRY_READY;
        end else if (issue_hit) begin
          state_reg[index] <= ENTRY_ISSUED;
        end else if (resp_retry && (resp_entry_reg == index)) begin
          state_reg[index] <= ENTRY_READY;
        end else if (resp_free && free_hit) begin
          state_reg[index] <= ENTRY_FREE;
        end else if (scan_act && (scan_ptr_reg == index)) begin
          state_reg[index] <= scan_release ? ENTRY_FREE : ENTRY_ZOMBIE;
        end
      end

      // Flags
      always @(posedge clk) begin
        if (!rst_n) begin
          complete_reg[index]   <= 1'b0;
          blocked_reg[index]    <= 1'b0;
          tail_reg[index]       <= 1'b0;
          next_valid_reg[index] <= 1'b0;
          in_queue_reg[index]   <= 1'b0;
          w_pending_reg[index]  <= 1'b0;
        end else begin
          if (alloc_onehot[index]) begin
            complete_reg[index] <= 1'b0;
          end else if (wr_hit && wr_last_reg) begin
            complete_reg[index] <= 1'b1;
          end

          if (alloc_onehot[index]) begin
            blocked_reg[index] <= alloc_blocked;
          end else if (unblock_hit) begin
            blocked_reg[index] <= 1'b0;
          end

          if (alloc_onehot[index]) begin
            tail_reg[index] <= 1'b1;
          end else if (link_hit || free_hit) begin
            tail_reg[index] <= 1'b0;
          end

          if (alloc_onehot[index] || free_hit) begin
            next_valid_reg[index] <= 1'b0;
          end else if (link_hit) begin
            next_valid_reg[index] <= 1'b1;
          end

          if ((wr_hit && wr_ready) || (unblock_hit && unblock_ready) ||
              (resp_retry && (resp_entry_reg == index))) begin
            in_queue_reg[index] <= 1'b1;
          end else if (pop_any && (pick_entry == index)) begin
            in_queue_reg[index] <= 1'b0;
          end

          if (issue_hit) begin
            w_pending_reg[index] <= 1'b1;
          end else if (w_read && w_read_last && (wcmd_entry == index)) begin
            w_pending_reg[index] <= 1'b0;
          end
        end
      end

      // Fields
      always @(posedge clk) begin
        if (alloc_onehot[index]) begin
          line_reg[index]       <= alloc_line;
          retry_reg[index]      <= {RETRY_W{1'b0}};
          chunk_used_reg[index] <= 2'b00;
        end else begin
          if (wr_hit) begin
            chunk_used_reg[index][wr_half_reg] <= chunk_used_reg[index][wr_half_reg] |
                (|wr_mask_reg);
          end
          if (resp_retry && (resp_entry_reg == index)) begin
            retry_reg[index] <= retry_reg[index] + 1'b1;
          end
        end
        if (wr_hit && wr_last_reg) begin
          stamp_reg[index] <= age_now;
        end
        if (link_hit) begin
          next_ptr_reg[index] <= m_wbb_alloc_id;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Ready queues, issue and W beats
  // ===========================================================================

  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : gen_state
      assign entry_state[index*STATE_W+:STATE_W] = state_reg[index];
    end
  endgenerate

  assign wcmd_line = line_reg[wcmd_entry];

  thb_mif_wbb_issue #(
      .WBB_ENTRIES(WBB_ENTRIES),
      .WBB_W      (WBB_W),
      .ROW_W      (ROW_W)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_push(rsp_push),
      .rsp_push_meta(rsp_push_meta),
      .rsp_push_entry(rsp_push_entry),
      .wr_ready(wr_ready),
      .wr_entry_meta(wr_entry_meta),
      .wr_entry_reg(wr_entry_reg),
      .wr_half_reg(wr_half_reg),
      .wr_valid_reg(wr_valid_reg),
      .entry_state(entry_state),
      .s_id_avail_meta(s_id_avail_meta),
      .s_id_avail_data(s_id_avail_data),
      .s_aw_can_load(s_aw_can_load),
      .scan_act(scan_act),
      .pop_any(pop_any),
      .pick_entry(pick_entry),
      .pick_chunks(pick_chunks),
      .issue_fire(issue_fire),
      .w_read(w_read),
      .w_read_last(w_read_last),
      .wcmd_entry(wcmd_entry),
      .w_row_addr(w_row_addr),
      .wcmd_line(wcmd_line),
      .rd_row(rd_row),
      .fix_valid(fix_valid),
      .fix_row(fix_row),
      .fix_data(fix_data),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wpoison(m_axi_wpoison),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .ecc_evt_valid(ecc_evt_valid),
      .ecc_evt_data(ecc_evt_data),
      .ecc_evt_room(ecc_evt_room),
      .wbeat_busy(wbeat_busy)
  );

  // Shortest burst over the chunks that hold masked bytes
  assign pick_chunks = chunk_used_reg[pick_entry];
  assign m_issue_valid = issue_fire;
  assign m_issue_entry = pick_entry;
  assign m_issue_addr = {line_reg[pick_entry], (pick_chunks == 2'b10), {(LINE_LSB - 1) {1'b0}}};
  assign m_issue_two = (pick_chunks == 2'b11);
  assign m_issue_meta = (pick_entry >= FIRST_META_ENTRY);

  // ===========================================================================
  // Barrier
  // ===========================================================================

  assign s_bar_ready = !bar_busy_reg;
  assign m_bar_done = bar_done_reg;
  assign m_bar_err = bar_err_reg;

  // A recorded entry that retires with a failure or a timeout fails the
  // barrier, which still ends at that retirement
  always @(posedge clk) begin
    if (!rst_n) begin
      bar_busy_reg    <= 1'b0;
      bar_pending_reg <= {ENTRIES{1'b0}};
      bar_done_reg    <= 1'b0;
      bar_err_reg     <= 1'b0;
    end else begin
      bar_done_reg <= 1'b0;
      if (s_bar_valid && !bar_busy_reg) begin
        bar_busy_reg    <= 1'b1;
        bar_pending_reg <= (listed | alloc_onehot) & ~free_onehot;
        bar_err_reg     <= 1'b0;
      end else if (bar_busy_reg) begin
        if (bar_pending_reg == {ENTRIES{1'b0}}) begin
          bar_busy_reg <= 1'b0;
          bar_done_reg <= 1'b1;
        end
        if (((bar_pending_reg & free_onehot) != {ENTRIES{1'b0}}) && free_err) begin
          bar_err_reg <= 1'b1;
        end
        bar_pending_reg <= bar_pending_reg & ~free_onehot;
      end
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  assign busy = wr_valid_reg || resp_valid_reg || wbeat_busy ||
      bar_busy_reg || (data_free_count != DATA_FULL) || (meta_free_count != META_FULL);

endmodule
