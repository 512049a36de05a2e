// =============================================================================
// thb_mif_core.v
// L2 slice memory interface with its AXI5 atomic port
// =============================================================================

`include "thb_defs.vh"

module thb_mif_core #(
    parameter RD_TAG_W       = 8,
    parameter DATA_SLOTS     = 128,
    parameter META_SLOTS     = 16,
    parameter DATA_IDS       = 208,
    parameter META_IDS       = 32,
    parameter ATOMIC_IDS     = 16,
    parameter ATOMIC_ENTRY_W = 4,
    parameter ID_SPACE_W     = `THB_AXI_ID_W,
    parameter WBB_ENTRIES    = `THB_L2_WBB_ENTRIES,
    parameter WBB_W          = `THB_L2_WBB_W
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // AXI write address
    output wire [     `THB_AXI_ID_W-1:0] m_axi_awid,
    output wire [       `THB_ADDR_W-1:0] m_axi_awaddr,
    output wire [    `THB_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [                   2:0] m_axi_awsize,
    output wire [                   1:0] m_axi_awburst,
    output wire                          m_axi_awlock,
    output wire [                   3:0] m_axi_awcache,
    output wire [                   2:0] m_axi_awprot,
    output wire [                   3:0] m_axi_awqos,
    output wire [   `THB_AXI_ATOP_W-1:0] m_axi_awatop,
    output wire                          m_axi_awvalid,
    input  wire                          m_axi_awready,
    // AXI write data
    output wire [       `THB_BEAT_W-1:0] m_axi_wdata,
    output wire [       `THB_MASK_W-1:0] m_axi_wstrb,
    output wire                          m_axi_wlast,
    output wire [     `THB_POISON_W-1:0] m_axi_wpoison,
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,
    // AXI write response
    input  wire [     `THB_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                   1:0] m_axi_bresp,
    input  wire                          m_axi_bvalid,
    output wire                          m_axi_bready,
    // AXI read address
    output wire [     `THB_AXI_ID_W-1:0] m_axi_arid,
    output wire [       `THB_ADDR_W-1:0] m_axi_araddr,
    output wire [    `THB_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                   2:0] m_axi_arsize,
    output wire [                   1:0] m_axi_arburst,
    output wire                          m_axi_arlock,
    output wire [                   3:0] m_axi_arcache,
    output wire [                   2:0] m_axi_arprot,
    output wire [                   3:0] m_axi_arqos,
    output wire                          m_axi_arvalid,
    input  wire                          m_axi_arready,
    // AXI read data
    input  wire [     `THB_AXI_ID_W-1:0] m_axi_rid,
    input  wire [       `THB_BEAT_W-1:0] m_axi_rdata,
    input  wire [                   1:0] m_axi_rresp,
    input  wire                          m_axi_rlast,
    input  wire [     `THB_POISON_W-1:0] m_axi_rpoison,
    input  wire                          m_axi_rvalid,
    output wire                          m_axi_rready,
    // Read requests
    input  wire                          s_rd_valid,
    output wire                          s_rd_ready,
    input  wire [       `THB_ADDR_W-1:0] s_rd_addr,
    input  wire [                   3:0] s_rd_sectors,
    input  wire [          RD_TAG_W-1:0] s_rd_tag,
    input  wire                          s_rd_meta,
    // Fill data
    output wire                          m_fill_valid,
    input  wire                          m_fill_ready,
    output wire [       `THB_BEAT_W-1:0] m_fill_data,
    output wire [                   1:0] m_fill_chunk,
    output wire [                   1:0] m_fill_sector_valid,
    output wire [     `THB_POISON_W-1:0] m_fill_poison,
    output wire [          RD_TAG_W-1:0] m_fill_tag,
    output wire                          m_fill_meta,
    output wire                          m_fill_last,
    output wire                          m_fill_err,
    // Write-back buffer allocation
    input  wire                          s_wbb_alloc_valid,
    input  wire                          s_wbb_alloc_meta,
    input  wire [       `THB_ADDR_W-1:0] s_wbb_alloc_addr,
    output wire [             WBB_W-1:0] m_wbb_alloc_id,
    output wire [                   7:0] m_wbb_room_data,
    output wire [                   2:0] m_wbb_room_meta,
    // Write-back buffer data
    input  wire                          s_wbb_wr_valid,
    input  wire [             WBB_W-1:0] s_wbb_wr_id,
    input  wire                          s_wbb_wr_half,
    input  wire [       `THB_BEAT_W-1:0] s_wbb_wr_data,
    input  wire [       `THB_MASK_W-1:0] s_wbb_wr_mask,
    input  wire [     `THB_POISON_W-1:0] s_wbb_wr_poison,
    input  wire                          s_wbb_wr_last,
    // Write completion
    output wire                          m_wdone_valid,
    output wire [             WBB_W-1:0] m_wdone_id,
    output wire [       `THB_ADDR_W-1:0] m_wdone_addr,
    output wire                          m_wdone_err,
    // Line match
    input  wire                          s_match_valid,
    input  wire [                  32:0] s_match_line,
    output wire                          m_match_hit,
    output wire [             WBB_W-1:0] m_match_id,
    // AXI5 atomics
    input  wire                          s_amo_valid,
    output wire                          s_amo_ready,
    input  wire [       `THB_ADDR_W-1:0] s_amo_addr,
    input  wire [     `THB_AMO_OP_W-1:0] s_amo_op,
    input  wire                          s_amo_size,
    input  wire [   `THB_AMO_DATA_W-1:0] s_amo_operand,
    input  wire [   `THB_AMO_DATA_W-1:0] s_amo_compare,
    input  wire                          s_amo_store,
    input  wire [          RD_TAG_W-1:0] s_amo_tag,
    output wire                          m_amo_valid,
    input  wire                          m_amo_ready,
    output wire [          RD_TAG_W-1:0] m_amo_tag,
    output wire [       `THB_BEAT_W-1:0] m_amo_data,
    output wire                          m_amo_err,
    output wire                          m_amo_lost,
    output wire [       `THB_ADDR_W-1:0] m_amo_addr,
    // System barrier
    input  wire                          s_bar_valid,
    output wire                          s_bar_ready,
    output wire                          m_bar_done,
    output wire                          m_bar_err,
    // Configuration and status
    input  wire [  `THB_CFG_RETRY_W-1:0] cfg_retry,
    input  wire [`THB_CFG_TIMEOUT_W-1:0] cfg_timeout,
    output wire                          m_evt_valid,
    output wire [        `THB_EVT_W-1:0] m_evt_data,
    output wire                          busy
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // ID map: data reads and writes, then metadata, then the IDs kept free for
  // AXI5 atomics, which use one ID on both channels (the top sixteen at full
  // size)
  localparam integer ATOMIC_BASE_VALUE = DATA_IDS + META_IDS;
  localparam [`THB_AXI_ID_W-1:0] ATOMIC_ID_BASE = ATOMIC_BASE_VALUE[`THB_AXI_ID_W-1:0];

  localparam AGE_W = `THB_CFG_TIMEOUT_W;
  localparam PRESCALE = `THB_TIMEOUT_PRESCALE;
  localparam PRESCALE_W = $clog2(PRESCALE);
  localparam integer PRESCALE_LAST_VALUE = PRESCALE - 1;
  localparam [PRESCALE_W-1:0] PRESCALE_LAST = PRESCALE_LAST_VALUE[PRESCALE_W-1:0];
  localparam EVT_W = `THB_EVT_W;
  localparam EVT_SOURCES = 4;
  localparam EVT_DEPTH = 4;
  localparam EVT_COUNT_W = 3;
  localparam [EVT_COUNT_W-1:0] ECC_ROOM_LIMIT = 3'd2;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  wire                       rd_ready;
  wire                       r_ready;
  wire                       bar_ready;
  wire                       b_ready;
  wire [                7:0] room_data;
  wire [                2:0] room_meta;

  reg  [     PRESCALE_W-1:0] prescale_reg;
  reg  [          AGE_W-1:0] age_now_reg;

  wire                       rd_busy;
  wire                       wbb_busy;
  wire                       wr_busy;

  wire                       aw_can_load;
  wire                       id_avail_data;
  wire                       id_avail_meta;
  wire                       issue_valid;
  wire [          WBB_W-1:0] issue_entry;
  wire [    `THB_ADDR_W-1:0] issue_addr;
  wire                       issue_two;
  wire                       issue_meta;
  wire                       resp_valid;
  wire                       resp_ready;
  wire [          WBB_W-1:0] resp_entry;
  wire [                1:0] resp_code;
  wire                       abandon_valid;
  wire [          WBB_W-1:0] abandon_entry;

  // Write-back side of the AXI write channels
  wire [    `THB_BEAT_W-1:0] wbb_w_data;
  wire [    `THB_MASK_W-1:0] wbb_w_strb;
  wire                       wbb_w_last;
  wire [  `THB_POISON_W-1:0] wbb_w_poison;
  wire                       wbb_w_valid;
  wire                       wbb_w_ready;
  wire                       wr_b_valid;
  wire                       wbb_bar_ready;
  wire                       wbb_bar_done;
  wire                       wbb_bar_err;
  reg                        bar_wbb_err_reg;

  // Atomic side
  wire                       amo_aw_valid;
  wire                       amo_aw_ready;
  wire [  `THB_AXI_ID_W-1:0] amo_aw_id;
  wire [    `THB_ADDR_W-1:0] amo_aw_addr;
  wire [                2:0] amo_aw_size;
  wire [                1:0] amo_aw_burst;
  wire [`THB_AXI_ATOP_W-1:0] amo_aw_atop;
  wire                       amo_w_valid;
  wire                       amo_w_ready;
  wire [    `THB_BEAT_W-1:0] amo_w_data;
  wire [    `THB_MASK_W-1:0] amo_w_strb;
  wire                       amo_b_valid;
  wire                       amo_r_valid;
  wire                       amo_ready;
  wire                       amo_bar_clear;
  wire                       amo_busy;
  wire                       rid_atomic;
  wire                       bid_atomic;

  // Write port
  wire                       worder_valid;

  // Barrier
  wire                       bar_accept;
  reg                        bar_pending_reg;
  reg                        bar_wbb_done_reg;
  wire                       bar_wbb_seen;

  wire [    EVT_SOURCES-1:0] evt_push;
  // The ECC source checks room before it reads, so its ready is unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    EVT_SOURCES-1:0] evt_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          EVT_W-1:0] evt_push_data    [0:EVT_SOURCES-1];
  wire [    EVT_SOURCES-1:0] evt_head_valid;
  wire [          EVT_W-1:0] evt_head_data    [0:EVT_SOURCES-1];
  wire [    EVT_COUNT_W-1:0] evt_count        [0:EVT_SOURCES-1];
  wire [    EVT_SOURCES-1:0] evt_grant;
  wire [                1:0] evt_grant_index;
  wire                       evt_grant_valid;

  genvar index;

  // ===========================================================================
  // Reset gating
  // ===========================================================================

  // Queue state is cleared by the synchronous reset, so a transfer offered
  // during reset would be lost. Every ready and the room counts stay low.
  assign s_rd_ready = rst_n && rd_ready;
  assign m_axi_rready = rst_n && (rid_atomic || r_ready);
  assign s_bar_ready = rst_n && bar_ready;
  assign s_amo_ready = rst_n && amo_ready;
  assign m_axi_bready = rst_n && (bid_atomic || b_ready);
  assign m_wbb_room_data = rst_n ? room_data : 8'd0;
  assign m_wbb_room_meta = rst_n ? room_meta : 3'd0;

  // ===========================================================================
  // Age tick
  // ===========================================================================

  // Every request stamps this count when it is queued and is aged against it
  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg <= {PRESCALE_W{1'b0}};
      age_now_reg  <= {AGE_W{1'b0}};
    end else if (prescale_reg == PRESCALE_LAST) begin
      prescale_reg <= {PRESCALE_W{1'b0}};
      age_now_reg  <= age_now_reg + 1'b1;
    end else begin
      prescale_reg <= prescale_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  thb_mif_rd #(
      .ID_SPACE_W(ID_SPACE_W),
      .RD_TAG_W  (RD_TAG_W),
      .DATA_SLOTS(DATA_SLOTS),
      .META_SLOTS(META_SLOTS),
      .DATA_IDS  (DATA_IDS),
      .META_IDS  (META_IDS)
  ) u_rd (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_retry          (cfg_retry),
      .cfg_timeout        (cfg_timeout),
      .age_now            (age_now_reg),
      .s_rd_valid         (s_rd_valid),
      .s_rd_ready         (rd_ready),
      .s_rd_addr          (s_rd_addr),
      .s_rd_sectors       (s_rd_sectors),
      .s_rd_tag           (s_rd_tag),
      .s_rd_meta          (s_rd_meta),
      .m_fill_valid       (m_fill_valid),
      .m_fill_ready       (m_fill_ready),
      .m_fill_data        (m_fill_data),
      .m_fill_chunk       (m_fill_chunk),
      .m_fill_sector_valid(m_fill_sector_valid),
      .m_fill_poison      (m_fill_poison),
      .m_fill_tag         (m_fill_tag),
      .m_fill_meta        (m_fill_meta),
      .m_fill_last        (m_fill_last),
      .m_fill_err         (m_fill_err),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arqos        (m_axi_arqos),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rpoison      (m_axi_rpoison),
      .m_axi_rvalid       (m_axi_rvalid && !rid_atomic),
      .m_axi_rready       (r_ready),
      .evt_valid          (evt_push[0]),
      .evt_data           (evt_push_data[0]),
      .evt_ready          (evt_push_ready[0]),
      .busy               (rd_busy)
  );

  // ===========================================================================
  // Write-back buffer
  // ===========================================================================

  thb_mif_wbb #(
      .WBB_ENTRIES(WBB_ENTRIES),
      .WBB_W      (WBB_W)
  ) u_wbb (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_retry        (cfg_retry),
      .cfg_timeout      (cfg_timeout),
      .age_now          (age_now_reg),
      .s_wbb_alloc_valid(s_wbb_alloc_valid),
      .s_wbb_alloc_meta (s_wbb_alloc_meta),
      .s_wbb_alloc_addr (s_wbb_alloc_addr),
      .m_wbb_alloc_id   (m_wbb_alloc_id),
      .m_wbb_room_data  (room_data),
      .m_wbb_room_meta  (room_meta),
      .s_wbb_wr_valid   (s_wbb_wr_valid),
      .s_wbb_wr_id      (s_wbb_wr_id),
      .s_wbb_wr_half    (s_wbb_wr_half),
      .s_wbb_wr_data    (s_wbb_wr_data),
      .s_wbb_wr_mask    (s_wbb_wr_mask),
      .s_wbb_wr_poison  (s_wbb_wr_poison),
      .s_wbb_wr_last    (s_wbb_wr_last),
      .m_wdone_valid    (m_wdone_valid),
      .m_wdone_id       (m_wdone_id),
      .m_wdone_addr     (m_wdone_addr),
      .m_wdone_err      (m_wdone_err),
      .s_match_valid    (s_match_valid),
      .s_match_line     (s_match_line),
      .m_match_hit      (m_match_hit),
      .m_match_id       (m_match_id),
      .s_bar_valid      (s_bar_valid && !bar_pending_reg),
      .s_bar_ready      (wbb_bar_ready),
      .m_bar_done       (wbb_bar_done),
      .m_bar_err        (wbb_bar_err),
      .s_aw_can_load    (aw_can_load),
      .s_id_avail_data  (id_avail_data),
      .s_id_avail_meta  (id_avail_meta),
      .m_issue_valid    (issue_valid),
      .m_issue_entry    (issue_entry),
      .m_issue_addr     (issue_addr),
      .m_issue_two      (issue_two),
      .m_issue_meta     (issue_meta),
      .m_axi_wdata      (wbb_w_data),
      .m_axi_wstrb      (wbb_w_strb),
      .m_axi_wlast      (wbb_w_last),
      .m_axi_wpoison    (wbb_w_poison),
      .m_axi_wvalid     (wbb_w_valid),
      .m_axi_wready     (wbb_w_ready),
      .s_resp_valid     (resp_valid),
      .s_resp_ready     (resp_ready),
      .s_resp_entry     (resp_entry),
      .s_resp_code      (resp_code),
      .m_abandon_valid  (abandon_valid),
      .m_abandon_entry  (abandon_entry),
      .evt_valid        (evt_push[1]),
      .evt_data         (evt_push_data[1]),
      .evt_ready        (evt_push_ready[1]),
      .ecc_evt_valid    (evt_push[2]),
      .ecc_evt_data     (evt_push_data[2]),
      .ecc_evt_room     (evt_count[2] <= ECC_ROOM_LIMIT),
      .busy             (wbb_busy)
  );

  // ===========================================================================
  // Write port
  // ===========================================================================

  thb_mif_wport #(
      .WBB_ENTRIES(WBB_ENTRIES),
      .WBB_W      (WBB_W),
      .ID_SPACE_W (ID_SPACE_W),
      .DATA_IDS   (DATA_IDS),
      .META_IDS   (META_IDS)
  ) u_wport (
      .clk(clk),
      .rst_n(rst_n),
      .aw_can_load(aw_can_load),
      .id_avail_data(id_avail_data),
      .id_avail_meta(id_avail_meta),
      .issue_valid(issue_valid),
      .issue_entry(issue_entry),
      .issue_addr(issue_addr),
      .issue_two(issue_two),
      .issue_meta(issue_meta),
      .resp_valid(resp_valid),
      .resp_ready(resp_ready),
      .resp_entry(resp_entry),
      .resp_code(resp_code),
      .abandon_valid(abandon_valid),
      .abandon_entry(abandon_entry),
      .wr_b_valid(wr_b_valid),
      .b_ready(b_ready),
      .wr_busy(wr_busy),
      .amo_aw_valid(amo_aw_valid),
      .amo_aw_ready(amo_aw_ready),
      .amo_aw_id(amo_aw_id),
      .amo_aw_addr(amo_aw_addr),
      .amo_aw_size(amo_aw_size),
      .amo_aw_burst(amo_aw_burst),
      .amo_aw_atop(amo_aw_atop),
      .amo_w_valid(amo_w_valid),
      .amo_w_ready(amo_w_ready),
      .amo_w_data(amo_w_data),
      .amo_w_strb(amo_w_strb),
      .wbb_w_data(wbb_w_data),
      .wbb_w_strb(wbb_w_strb),
      .wbb_w_last(wbb_w_last),
      .wbb_w_poison(wbb_w_poison),
      .wbb_w_valid(wbb_w_valid),
      .wbb_w_ready(wbb_w_ready),
      .worder_valid(worder_valid),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awatop(m_axi_awatop),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wpoison(m_axi_wpoison),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp)
  );

  // ===========================================================================
  // AXI5 atomics
  // ===========================================================================

  assign rid_atomic  = (m_axi_rid >= ATOMIC_ID_BASE);
  assign bid_atomic  = (m_axi_bid >= ATOMIC_ID_BASE);
  assign amo_b_valid = m_axi_bvalid && m_axi_bready && bid_atomic;
  assign amo_r_valid = m_axi_rvalid && m_axi_rready && rid_atomic;
  assign wr_b_valid  = m_axi_bvalid && !bid_atomic;

  thb_mif_amo #(
      .TAG_W  (RD_TAG_W),
      .ENTRIES(ATOMIC_IDS),
      .ENTRY_W(ATOMIC_ENTRY_W),
      .ID_BASE(ATOMIC_ID_BASE)
  ) u_amo (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_timeout  (cfg_timeout),
      .age_now      (age_now_reg),
      .s_amo_valid  (s_amo_valid),
      .s_amo_ready  (amo_ready),
      .s_amo_addr   (s_amo_addr),
      .s_amo_op     (s_amo_op),
      .s_amo_size   (s_amo_size),
      .s_amo_operand(s_amo_operand),
      .s_amo_compare(s_amo_compare),
      .s_amo_store  (s_amo_store),
      .s_amo_tag    (s_amo_tag),
      .m_amo_valid  (m_amo_valid),
      .m_amo_ready  (m_amo_ready),
      .m_amo_tag    (m_amo_tag),
      .m_amo_data   (m_amo_data),
      .m_amo_err    (m_amo_err),
      .m_amo_lost   (m_amo_lost),
      .m_amo_addr   (m_amo_addr),
      .m_aw_valid   (amo_aw_valid),
      .m_aw_ready   (amo_aw_ready),
      .m_aw_id      (amo_aw_id),
      .m_aw_addr    (amo_aw_addr),
      .m_aw_size    (amo_aw_size),
      .m_aw_burst   (amo_aw_burst),
      .m_aw_atop    (amo_aw_atop),
      .m_w_valid    (amo_w_valid),
      .m_w_ready    (amo_w_ready),
      .m_w_data     (amo_w_data),
      .m_w_strb     (amo_w_strb),
      .s_b_valid    (amo_b_valid),
      .s_b_entry    (m_axi_bid[ATOMIC_ENTRY_W-1:0]),
      .s_b_resp     (m_axi_bresp),
      .s_r_valid    (amo_r_valid),
      .s_r_entry    (m_axi_rid[ATOMIC_ENTRY_W-1:0]),
      .s_r_data     (m_axi_rdata),
      .s_r_resp     (m_axi_rresp),
      .s_r_poison   (m_axi_rpoison),
      .s_bar_mark   (bar_accept),
      .m_bar_clear  (amo_bar_clear),
      .evt_valid    (evt_push[3]),
      .evt_data     (evt_push_data[3]),
      .evt_ready    (evt_push_ready[3]),
      .busy         (amo_busy)
  );

  // ===========================================================================
  // System barrier
  // ===========================================================================

  // The write-back buffer counts its own entries, and the atomic side marks
  // every atomic accepted up to the barrier's cycle. Done needs both.
  assign bar_ready = wbb_bar_ready && !bar_pending_reg;
  assign bar_accept = s_bar_valid && s_bar_ready;
  assign bar_wbb_seen = bar_wbb_done_reg || wbb_bar_done;
  assign m_bar_done = bar_pending_reg && bar_wbb_seen && amo_bar_clear;
  assign m_bar_err = bar_wbb_done_reg ? bar_wbb_err_reg : wbb_bar_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      bar_pending_reg  <= 1'b0;
      bar_wbb_done_reg <= 1'b0;
      bar_wbb_err_reg  <= 1'b0;
    end else if (m_bar_done) begin
      bar_pending_reg  <= 1'b0;
      bar_wbb_done_reg <= 1'b0;
      bar_wbb_err_reg  <= 1'b0;
    end else begin
      if (bar_accept) begin
        bar_pending_reg <= 1'b1;
      end
      if ((bar_pending_reg || bar_accept) && wbb_bar_done) begin
        bar_wbb_done_reg <= 1'b1;
        bar_wbb_err_reg  <= wbb_bar_err;
      end
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  generate
    for (index = 0; index < EVT_SOURCES; index = index + 1) begin : gen_evt
      thb_fifo #(
          .WIDTH  (EVT_W),
          .DEPTH  (EVT_DEPTH),
          .COUNT_W(EVT_COUNT_W)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(evt_push[index]),
          .s_ready(evt_push_ready[index]),
          .s_data (evt_push_data[index]),
          .m_valid(evt_head_valid[index]),
          .m_ready(evt_grant[index]),
          .m_data (evt_head_data[index]),
          .count  (evt_count[index])
      );
    end
  endgenerate

  thb_rr_arb #(
      .N(EVT_SOURCES)
  ) u_evt_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (evt_head_valid),
      .advance    (1'b1),
      .grant      (evt_grant),
      .grant_index(evt_grant_index),
      .grant_valid(evt_grant_valid)
  );

  assign m_evt_valid = evt_grant_valid;
  assign m_evt_data = evt_head_data[evt_grant_index];

  // ===========================================================================
  // Status
  // ===========================================================================

  assign busy = rd_busy || wbb_busy || wr_busy || amo_busy || bar_pending_reg ||
      (|evt_head_valid) || worder_valid;

endmodule
