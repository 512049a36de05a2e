// =============================================================================
// thb_l2_slice_maint.v
// Maintenance engine and scrubber glue of a slice
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_slice_maint #(
    parameter SLICE_ID    = 0,
    parameter DEST_W      = `THB_L2_DEST_W,
    parameter SURFACES    = 1 << `THB_SURF_INDEX_W,
    parameter RETRY_DEPTH = 16
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              init_done,
    // Commands from the RAS unit
    input  wire                              s_maint_valid,
    output wire                              s_maint_ready,
    input  wire [       `THB_MAINT_OP_W-1:0] s_maint_op,
    input  wire [           `THB_ADDR_W-1:0] s_maint_start,
    input  wire [           `THB_ADDR_W-1:0] s_maint_end,
    input  wire [     `THB_SURF_INDEX_W-1:0] s_maint_surface,
    output wire                              m_maint_done,
    output wire                              m_maint_err,
    // Configuration and surface table writes
    input  wire                              cfg_scrub_enable,
    input  wire [      `THB_CFG_SCRUB_W-1:0] cfg_scrub_interval,
    input  wire                              s_surf_wr_valid,
    input  wire [     `THB_SURF_INDEX_W-1:0] s_surf_wr_index,
    input  wire [           `THB_SURF_W-1:0] s_surf_wr_data,
    // Tag pipeline source
    output wire                              m_tag_valid,
    output wire [         `THB_L2_SET_W-1:0] m_tag_set,
    output wire                              m_tag_block,
    output wire [         `THB_L2_TAG_W-1:0] m_tag_tag,
    input  wire                              s_tag_grant,
    output wire [                       1:0] d_tag_kind,
    output wire [         `THB_L2_WAY_W-1:0] d_tag_way,
    output wire [         `THB_L2_TAG_W-1:0] d_tag_tag,
    output wire [                       2:0] d_tag_action,
    output wire [                       3:0] d_tag_sectors,
    input  wire                              s_rsp_valid,
    input  wire [         `THB_L2_SET_W-1:0] s_rsp_set,
    input  wire [                       1:0] s_rsp_status,
    input  wire [`THB_L2_WAYS*`THB_TE_W-1:0] s_rsp_entries,
    input  wire                              s_rsp_write,
    input  wire [         `THB_L2_WBB_W-1:0] s_rsp_wbb,
    input  wire                              s_respin_valid,
    // Hold of new requests during a fast clear
    input  wire [           `THB_ADDR_W-1:0] s_new_addr,
    output wire                              m_new_hold,
    input  wire                              pair_live,
    input  wire                              park_empty,
    input  wire [                       3:0] code_count,
    // Write responses of the memory interface
    input  wire                              s_wdone_valid,
    input  wire [         `THB_L2_WBB_W-1:0] s_wdone_id,
    input  wire                              s_wdone_err,
    // Metadata cache maintenance
    output wire                              m_meta_valid,
    input  wire                              m_meta_ready,
    output wire [     `THB_META_MAINT_W-1:0] m_meta_op,
    input  wire                              s_meta_done,
    input  wire                              s_meta_err,
    // Code port of the metadata cache, shared with the code queue
    input  wire                              s_code_valid,
    output wire                              s_code_ready,
    input  wire [        `THB_META_OP_W-1:0] s_code_op,
    input  wire [           `THB_ADDR_W-1:0] s_code_line,
    output wire                              m_code_valid,
    input  wire                              m_code_ready,
    output wire [        `THB_META_OP_W-1:0] m_code_op,
    output wire [           `THB_ADDR_W-1:0] m_code_line,
    // Data array commands
    input  wire                              s_cmd_valid,
    output wire                              s_cmd_ready,
    input  wire                              s_cmd_write,
    input  wire [         `THB_L2_SET_W-1:0] s_cmd_set,
    input  wire [         `THB_L2_WAY_W-1:0] s_cmd_way,
    input  wire                              s_cmd_half,
    input  wire [           `THB_MASK_W-1:0] s_cmd_mask,
    input  wire [           `THB_BEAT_W-1:0] s_cmd_data,
    input  wire [                DEST_W-1:0] s_cmd_dest,
    input  wire                              s_cmd_pair,
    output wire                              m_cmd_valid,
    input  wire                              m_cmd_ready,
    output wire                              m_cmd_write,
    output wire [         `THB_L2_SET_W-1:0] m_cmd_set,
    output wire [         `THB_L2_WAY_W-1:0] m_cmd_way,
    output wire                              m_cmd_half,
    output wire [           `THB_MASK_W-1:0] m_cmd_mask,
    output wire [           `THB_BEAT_W-1:0] m_cmd_data,
    output wire [                DEST_W-1:0] m_cmd_dest,
    output wire                              m_cmd_pair,
    // Read beats of the data array
    input  wire                              s_rd_valid,
    input  wire [                DEST_W-1:0] s_rd_dest,
    input  wire                              s_rd_half,
    input  wire [         `THB_POISON_W-1:0] s_rd_word_single,
    input  wire [         `THB_POISON_W-1:0] s_rd_word_double,
    output wire                              m_rd_valid,
    // Scrubber events
    output wire                              m_evt_valid,
    output wire [            `THB_EVT_W-1:0] m_evt_data,
    output wire                              busy
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam ADDR_W = `THB_ADDR_W;
  localparam SET_W = `THB_L2_SET_W;
  localparam WAY_W = `THB_L2_WAY_W;
  localparam TAG_W = `THB_L2_TAG_W;
  localparam TE_W = `THB_TE_W;
  localparam WBB = `THB_L2_WBB_ENTRIES;
  localparam INDEX_W = `THB_SURF_INDEX_W;

  localparam DEST_SCRUB = `THB_DEST_SCRUB;

  // Granted operation: {scrub, report, kind, way, tag, action, sectors}
  localparam OP_W = 1 + 1 + 2 + WAY_W + TAG_W + 3 + 4;
  localparam OP_DEPTH = 8;
  localparam [1:0] KIND_PROBE = 2'd0;
  localparam [1:0] KIND_LINE = 2'd1;
  localparam [1:0] KIND_BLOCK = 2'd2;
  localparam [1:0] KIND_POISON = 2'd3;
  localparam [2:0] ACTION_FLUSH = 3'b011;

  // Scrubber report steps
  localparam REPORT_W = 3;
  localparam [REPORT_W-1:0] R_PROBE = 3'd1;
  localparam [REPORT_W-1:0] R_DROP = 3'd3;
  localparam [REPORT_W-1:0] R_POISON = 3'd6;

  // ===========================================================================
  // Surface table copy and fast clear hold
  // ===========================================================================

  wire [    INDEX_W-1:0] surf_index;
  wire [`THB_SURF_W-1:0] surf_entry;
  wire                   hold_valid;
  wire                   hold_all;
  wire                   maint_take;

  assign maint_take = s_maint_valid && s_maint_ready;

  thb_l2_maint_hold #(
      .SURFACES(SURFACES)
  ) u_hold (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_surf_wr_valid(s_surf_wr_valid),
      .s_surf_wr_index(s_surf_wr_index),
      .s_surf_wr_data (s_surf_wr_data),
      .surf_index     (surf_index),
      .surf_entry     (surf_entry),
      .maint_take     (maint_take),
      .maint_surface  (s_maint_surface),
      .hold_valid     (hold_valid),
      .hold_all       (hold_all),
      .s_new_addr     (s_new_addr),
      .m_new_hold     (m_new_hold)
  );

  // ===========================================================================
  // Engine
  // ===========================================================================

  wire               walk_valid;
  wire               walk_ready;
  wire [        1:0] walk_kind;
  wire [  SET_W-1:0] walk_set;
  wire [  WAY_W-1:0] walk_way;
  wire [  TAG_W-1:0] walk_tag;
  wire [        2:0] walk_action;
  wire [ ADDR_W-1:0] walk_addr;
  wire               eng_rsp_valid;
  wire [INDEX_W-1:0] hold_surface;
  wire               surface_idle;
  wire               evict_idle;
  wire               evict_err;
  wire               eng_code_valid;
  wire               eng_code_ready;
  wire [        1:0] eng_code_op;
  wire [ ADDR_W-1:0] eng_code_addr;
  wire               eng_busy;
  wire               eng_ready;
  wire               head_scrub;
  wire               head_report;
  wire [        1:0] head_kind;
  wire [  WAY_W-1:0] head_way;
  wire [  TAG_W-1:0] head_tag;
  wire [        2:0] head_action;
  wire [        3:0] head_sectors;
  wire [ ADDR_W-1:0] walk_addr_head;

  assign s_maint_ready = eng_ready && init_done;

  thb_l2_maint #(
      .SLICE_ID   (SLICE_ID),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_maint (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_maint_valid     (s_maint_valid && init_done),
      .s_maint_ready     (eng_ready),
      .s_maint_op        (s_maint_op),
      .s_maint_start     (s_maint_start),
      .s_maint_end       (s_maint_end),
      .s_maint_surface   (s_maint_surface),
      .m_maint_done      (m_maint_done),
      .m_maint_err       (m_maint_err),
      .m_surf_index      (surf_index),
      .s_surf_entry      (surf_entry),
      .m_walk_valid      (walk_valid),
      .m_walk_ready      (walk_ready),
      .m_walk_kind       (walk_kind),
      .m_walk_set        (walk_set),
      .m_walk_way        (walk_way),
      .m_walk_tag        (walk_tag),
      .m_walk_action     (walk_action),
      .m_walk_addr       (walk_addr),
      .s_walk_rsp_valid  (eng_rsp_valid),
      .s_walk_rsp_kind   (head_kind),
      .s_walk_rsp_set    (s_rsp_set),
      .s_walk_rsp_addr   (walk_addr_head),
      .s_walk_rsp_status (s_rsp_status),
      .s_walk_rsp_entries(s_rsp_entries),
      .s_walk_rsp_write  (s_rsp_write),
      .s_walk_rsp_wbb    (s_rsp_wbb),
      .s_wdone_valid     (s_wdone_valid),
      .s_wdone_id        (s_wdone_id),
      .s_wdone_err       (s_wdone_err),
      .s_evict_idle      (evict_idle),
      .s_evict_err       (evict_err),
      .m_hold_valid      (hold_valid),
      .m_hold_surface    (hold_surface),
      .m_hold_all        (hold_all),
      .s_park_idle       (park_empty),
      .s_surface_idle    (surface_idle),
      .m_meta_valid      (m_meta_valid),
      .m_meta_ready      (m_meta_ready),
      .m_meta_op         (m_meta_op),
      .s_meta_done       (s_meta_done),
      .s_meta_err        (s_meta_err),
      .m_code_valid      (eng_code_valid),
      .m_code_ready      (eng_code_ready),
      .m_code_op         (eng_code_op),
      .m_code_addr       (eng_code_addr),
      .busy              (eng_busy)
  );

  // ===========================================================================
  // Scrubber
  // ===========================================================================

  wire             query_valid;
  wire             query_ready;
  wire [SET_W-1:0] query_set;
  wire [WAY_W-1:0] query_way;
  wire             answer_valid;
  reg  [      3:0] answer_sectors;
  wire             scrub_cmd_valid;
  wire             scrub_cmd_ready;
  wire [SET_W-1:0] scrub_cmd_set;
  wire [WAY_W-1:0] scrub_cmd_way;
  wire             scrub_cmd_half;
  wire             scrub_cmd_pair;
  wire             scrub_beat;
  wire             result_valid;
  wire             result_ready;
  wire [SET_W-1:0] result_set;
  wire [WAY_W-1:0] result_way;
  wire             result_single;
  wire [      3:0] result_double;
  wire             scrub_busy;

  thb_l2_scrub u_scrub (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_enable      (cfg_scrub_enable && init_done),
      .cfg_interval    (cfg_scrub_interval),
      .m_query_valid   (query_valid),
      .m_query_ready   (query_ready),
      .m_query_set     (query_set),
      .m_query_way     (query_way),
      .s_answer_valid  (answer_valid),
      .s_answer_sectors(answer_sectors),
      .m_cmd_valid     (scrub_cmd_valid),
      .m_cmd_ready     (scrub_cmd_ready),
      .m_cmd_set       (scrub_cmd_set),
      .m_cmd_way       (scrub_cmd_way),
      .m_cmd_half      (scrub_cmd_half),
      .m_cmd_pair      (scrub_cmd_pair),
      .s_rd_valid      (scrub_beat),
      .s_rd_half       (s_rd_half),
      .s_rd_word_single(s_rd_word_single),
      .s_rd_word_double(s_rd_word_double),
      .m_result_valid  (result_valid),
      .m_result_ready  (result_ready),
      .m_result_set    (result_set),
      .m_result_way    (result_way),
      .m_result_single (result_single),
      .m_result_double (result_double),
      .busy            (scrub_busy)
  );

  // ===========================================================================
  // Tag pipeline slots
  // ===========================================================================

  // The engine asks for at most every other slot, so the scrubber, which
  // comes second, always gets one
  wire [REPORT_W-1:0] report_reg;
  reg  [   TAG_W-1:0] scrub_tag_reg;
  wire                ops_ready;
  wire                ops_valid;
  wire [    OP_W-1:0] ops_head;
  wire                take_engine;
  wire                pick_engine;
  wire                addr_valid;
  wire                report_ask;
  wire                report_take;
  wire [    OP_W-1:0] scrub_op;

  // The scrubber waits on its result while a report is out, so a report and
  // a query are never asked for together
  assign report_ask = (report_reg == R_PROBE) || (report_reg == R_DROP) || (report_reg == R_POISON);
  assign pick_engine = walk_valid;
  assign m_tag_valid = (walk_valid || query_valid || report_ask) && ops_ready;
  assign m_tag_set = pick_engine ? walk_set : (report_ask ? result_set : query_set);
  assign m_tag_block = pick_engine && (walk_kind == KIND_BLOCK);
  assign m_tag_tag = walk_tag;
  assign take_engine = s_tag_grant && pick_engine;
  assign walk_ready = take_engine;
  assign query_ready = s_tag_grant && !pick_engine && !report_ask;
  assign report_take = s_tag_grant && !pick_engine && report_ask;

  assign scrub_op = (report_reg == R_DROP) ?
      {1'b1, 1'b1, KIND_LINE, result_way, scrub_tag_reg, ACTION_FLUSH, 4'd0} :
      (report_reg == R_POISON) ?
      {1'b1, 1'b1, KIND_POISON, result_way, scrub_tag_reg, 3'b000, result_double} :
      {1'b1, report_ask, KIND_PROBE, report_ask ? result_way : query_way, {TAG_W{1'b0}}, 3'b000,
       4'd0};

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(OP_W),
      .DEPTH(OP_DEPTH)
  ) u_ops (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_tag_grant),
      .s_ready(ops_ready),
      .s_data(pick_engine ? {1'b0, 1'b0, walk_kind, walk_way, walk_tag, walk_action, 4'd0} :
                            scrub_op),
      .m_valid(ops_valid),
      .m_ready(s_rsp_valid),
      .m_data(ops_head),
      .count()
  );

  // Block addresses are used by the engine's own operations only
  thb_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(OP_DEPTH)
  ) u_addrs (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(take_engine),
      .s_ready(),
      .s_data (walk_addr),
      .m_valid(addr_valid),
      .m_ready(eng_rsp_valid),
      .m_data (walk_addr_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {head_scrub, head_report, head_kind, head_way, head_tag, head_action, head_sectors} =
      ops_head;

  assign d_tag_kind = head_kind;
  assign d_tag_way = head_way;
  assign d_tag_tag = head_tag;
  assign d_tag_action = head_action;
  assign d_tag_sectors = head_sectors;

  assign eng_rsp_valid = s_rsp_valid && !head_scrub;
  assign answer_valid = s_rsp_valid && head_scrub && !head_report;

  // A pending line is being written by its fill and is left for a later pass
  always @(*) begin
    answer_sectors = s_rsp_entries[head_way*TE_W+`THB_TE_VALID_LSB+:4];
    if (s_rsp_entries[head_way*TE_W+`THB_TE_PENDING]) begin
      answer_sectors = 4'd0;
    end
  end

  // The tag seen by the query names the line for the report
  always @(posedge clk) begin
    if (answer_valid) begin
      scrub_tag_reg <= s_rsp_entries[head_way*TE_W+`THB_TE_TAG_LSB+:TAG_W];
    end
  end


  thb_l2_slice_maint_report #(
      .SLICE_ID(SLICE_ID)
  ) u_report (
      .clk(clk),
      .rst_n(rst_n),
      .head_kind(head_kind),
      .head_report(head_report),
      .head_scrub(head_scrub),
      .head_way(head_way),
      .report_take(report_take),
      .result_double(result_double),
      .result_valid(result_valid),
      .s_rsp_entries(s_rsp_entries),
      .s_rsp_set(s_rsp_set),
      .s_rsp_status(s_rsp_status),
      .s_rsp_valid(s_rsp_valid),
      .scrub_tag_reg(scrub_tag_reg),
      .m_evt_data(m_evt_data),
      .m_evt_valid(m_evt_valid),
      .report_reg(report_reg),
      .result_ready(result_ready)
  );
  // ===========================================================================
  // Surface idle
  // ===========================================================================

  // Any pair tracker and any queued code update count against the surface
  assign surface_idle = !pair_live && (code_count == 4'd0);

  // ===========================================================================
  // Write-backs outside the engine's results
  // ===========================================================================

  // The first line of a dirty block leaves in a respin, which gives no result,
  // so its WBB entry is tracked here until its write response
  reg [WBB-1:0] extra_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      extra_reg <= {WBB{1'b0}};
    end else begin
      if (s_wdone_valid) begin
        extra_reg[s_wdone_id] <= 1'b0;
      end
      if (s_respin_valid) begin
        extra_reg[s_rsp_wbb] <= 1'b1;
      end
    end
  end

  assign evict_err = s_wdone_valid && s_wdone_err && extra_reg[s_wdone_id];
  assign evict_idle = (extra_reg == {WBB{1'b0}}) && (code_count == 4'd0);

  // ===========================================================================
  // Code port
  // ===========================================================================

  assign m_code_valid = s_code_valid || eng_code_valid;
  assign m_code_op = s_code_valid ? s_code_op : eng_code_op;
  assign m_code_line = s_code_valid ? s_code_line : eng_code_addr;
  assign s_code_ready = m_code_ready;
  assign eng_code_ready = m_code_ready && !s_code_valid;

  // ===========================================================================
  // Data array commands
  // ===========================================================================

  // Scrubber reads take idle cycles of the data engine, and neither side may
  // split the other's pair
  reg  scrub_sel_reg;
  reg  engine_pair_reg;
  wire scrub_sel;
  wire cmd_fire;

  assign scrub_sel = scrub_sel_reg || (scrub_cmd_valid && !s_cmd_valid && !engine_pair_reg);
  assign cmd_fire  = m_cmd_valid && m_cmd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_sel_reg   <= 1'b0;
      engine_pair_reg <= 1'b0;
    end else begin
      if (scrub_sel) begin
        scrub_sel_reg <= !cmd_fire || scrub_cmd_pair;
      end
      if (cmd_fire && !scrub_sel) begin
        engine_pair_reg <= s_cmd_pair;
      end
    end
  end

  assign m_cmd_valid = scrub_sel ? scrub_cmd_valid : s_cmd_valid;
  assign m_cmd_write = scrub_sel ? 1'b0 : s_cmd_write;
  assign m_cmd_set = scrub_sel ? scrub_cmd_set : s_cmd_set;
  assign m_cmd_way = scrub_sel ? scrub_cmd_way : s_cmd_way;
  assign m_cmd_half = scrub_sel ? scrub_cmd_half : s_cmd_half;
  assign m_cmd_mask = scrub_sel ? {`THB_MASK_W{1'b1}} : s_cmd_mask;
  assign m_cmd_data = s_cmd_data;
  assign m_cmd_dest = scrub_sel ? ({{DEST_W - 1{1'b0}}, 1'b1} << DEST_SCRUB) : s_cmd_dest;
  assign m_cmd_pair = scrub_sel ? scrub_cmd_pair : s_cmd_pair;
  assign s_cmd_ready = m_cmd_ready && !scrub_sel;
  assign scrub_cmd_ready = m_cmd_ready && scrub_sel;

  assign scrub_beat = s_rd_valid && s_rd_dest[DEST_SCRUB];
  assign m_rd_valid = s_rd_valid && !s_rd_dest[DEST_SCRUB];

  assign busy = eng_busy || scrub_busy;

  wire unused_ok;
  assign unused_ok = &{1'b0, addr_valid, ops_valid, result_single, hold_surface};

endmodule
