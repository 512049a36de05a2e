// =============================================================================
// thb_top.v
// Thornbury-L2 top level
// =============================================================================

`include "thb_defs.vh"

module thb_top (
    input  wire                                           clk,
    input  wire                                           rst_n,
    // Cluster requests
    input  wire [                  `THB_NUM_CLUSTERS-1:0] s_core_valid,
    output wire [                  `THB_NUM_CLUSTERS-1:0] s_core_ready,
    input  wire [        `THB_NUM_CLUSTERS*`THB_OP_W-1:0] s_core_op,
    input  wire [     `THB_NUM_CLUSTERS*`THB_SCOPE_W-1:0] s_core_scope,
    input  wire [       `THB_NUM_CLUSTERS*`THB_SEM_W-1:0] s_core_sem,
    input  wire [     `THB_NUM_CLUSTERS*`THB_MTYPE_W-1:0] s_core_mtype,
    input  wire [      `THB_NUM_CLUSTERS*`THB_WAVE_W-1:0] s_core_wave,
    input  wire [  `THB_NUM_CLUSTERS*`THB_CORE_TAG_W-1:0] s_core_tag,
    input  wire [      `THB_NUM_CLUSTERS*`THB_ADDR_W-1:0] s_core_addr,
    input  wire [      `THB_NUM_CLUSTERS*`THB_MASK_W-1:0] s_core_mask,
    input  wire [      `THB_NUM_CLUSTERS*`THB_BEAT_W-1:0] s_core_wdata,
    input  wire [    `THB_NUM_CLUSTERS*`THB_AMO_OP_W-1:0] s_core_amo_op,
    input  wire [                  `THB_NUM_CLUSTERS-1:0] s_core_amo_size,
    input  wire [  `THB_NUM_CLUSTERS*`THB_AMO_DATA_W-1:0] s_core_amo_cmp,
    // Cluster responses
    output wire [                  `THB_NUM_CLUSTERS-1:0] s_core_rsp_valid,
    input  wire [                  `THB_NUM_CLUSTERS-1:0] s_core_rsp_ready,
    output wire [  `THB_NUM_CLUSTERS*`THB_CORE_TAG_W-1:0] s_core_rsp_tag,
    output wire [      `THB_NUM_CLUSTERS*`THB_BEAT_W-1:0] s_core_rsp_data,
    output wire [                  `THB_NUM_CLUSTERS-1:0] s_core_rsp_err,
    // Depth back ends
    input  wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_valid,
    output wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_ready,
    input  wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_write,
    input  wire [      `THB_NUM_CLUSTERS*`THB_SIZE_W-1:0] s_zb_size,
    input  wire [      `THB_NUM_CLUSTERS*`THB_ADDR_W-1:0] s_zb_addr,
    input  wire [    `THB_NUM_CLUSTERS*`THB_ZB_TAG_W-1:0] s_zb_tag,
    input  wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_wvalid,
    output wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_wready,
    input  wire [      `THB_NUM_CLUSTERS*`THB_BEAT_W-1:0] s_zb_wdata,
    input  wire [      `THB_NUM_CLUSTERS*`THB_MASK_W-1:0] s_zb_wstrb,
    input  wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_wlast,
    output wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_rsp_valid,
    input  wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_rsp_ready,
    output wire [    `THB_NUM_CLUSTERS*`THB_ZB_TAG_W-1:0] s_zb_rsp_tag,
    output wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_rsp_write,
    output wire [      `THB_NUM_CLUSTERS*`THB_BEAT_W-1:0] s_zb_rsp_data,
    output wire [`THB_NUM_CLUSTERS*`THB_BEAT_INDEX_W-1:0] s_zb_rsp_beat,
    output wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_rsp_last,
    output wire [                  `THB_NUM_CLUSTERS-1:0] s_zb_rsp_err,
    // AXI write address
    output wire [      `THB_NUM_SLICES*`THB_AXI_ID_W-1:0] m_axi_awid,
    output wire [        `THB_NUM_SLICES*`THB_ADDR_W-1:0] m_axi_awaddr,
    output wire [     `THB_NUM_SLICES*`THB_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [                  `THB_NUM_SLICES*3-1:0] m_axi_awsize,
    output wire [                  `THB_NUM_SLICES*2-1:0] m_axi_awburst,
    output wire [                    `THB_NUM_SLICES-1:0] m_axi_awlock,
    output wire [                  `THB_NUM_SLICES*4-1:0] m_axi_awcache,
    output wire [                  `THB_NUM_SLICES*3-1:0] m_axi_awprot,
    output wire [                  `THB_NUM_SLICES*4-1:0] m_axi_awqos,
    output wire [    `THB_NUM_SLICES*`THB_AXI_ATOP_W-1:0] m_axi_awatop,
    output wire [                    `THB_NUM_SLICES-1:0] m_axi_awvalid,
    input  wire [                    `THB_NUM_SLICES-1:0] m_axi_awready,
    // AXI write data
    output wire [        `THB_NUM_SLICES*`THB_BEAT_W-1:0] m_axi_wdata,
    output wire [        `THB_NUM_SLICES*`THB_MASK_W-1:0] m_axi_wstrb,
    output wire [                    `THB_NUM_SLICES-1:0] m_axi_wlast,
    output wire [      `THB_NUM_SLICES*`THB_POISON_W-1:0] m_axi_wpoison,
    output wire [                    `THB_NUM_SLICES-1:0] m_axi_wvalid,
    input  wire [                    `THB_NUM_SLICES-1:0] m_axi_wready,
    // AXI write response
    input  wire [      `THB_NUM_SLICES*`THB_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                  `THB_NUM_SLICES*2-1:0] m_axi_bresp,
    input  wire [                    `THB_NUM_SLICES-1:0] m_axi_bvalid,
    output wire [                    `THB_NUM_SLICES-1:0] m_axi_bready,
    // AXI read address
    output wire [      `THB_NUM_SLICES*`THB_AXI_ID_W-1:0] m_axi_arid,
    output wire [        `THB_NUM_SLICES*`THB_ADDR_W-1:0] m_axi_araddr,
    output wire [     `THB_NUM_SLICES*`THB_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                  `THB_NUM_SLICES*3-1:0] m_axi_arsize,
    output wire [                  `THB_NUM_SLICES*2-1:0] m_axi_arburst,
    output wire [                    `THB_NUM_SLICES-1:0] m_axi_arlock,
    output wire [                  `THB_NUM_SLICES*4-1:0] m_axi_arcache,
    output wire [                  `THB_NUM_SLICES*3-1:0] m_axi_arprot,
    output wire [                  `THB_NUM_SLICES*4-1:0] m_axi_arqos,
    output wire [                    `THB_NUM_SLICES-1:0] m_axi_arvalid,
    input  wire [                    `THB_NUM_SLICES-1:0] m_axi_arready,
    // AXI read data
    input  wire [      `THB_NUM_SLICES*`THB_AXI_ID_W-1:0] m_axi_rid,
    input  wire [        `THB_NUM_SLICES*`THB_BEAT_W-1:0] m_axi_rdata,
    input  wire [                  `THB_NUM_SLICES*2-1:0] m_axi_rresp,
    input  wire [                    `THB_NUM_SLICES-1:0] m_axi_rlast,
    input  wire [      `THB_NUM_SLICES*`THB_POISON_W-1:0] m_axi_rpoison,
    input  wire [                    `THB_NUM_SLICES-1:0] m_axi_rvalid,
    output wire [                    `THB_NUM_SLICES-1:0] m_axi_rready,
    // APB and interrupt
    input  wire                                           s_apb_psel,
    input  wire                                           s_apb_penable,
    input  wire                                           s_apb_pwrite,
    input  wire [                    `THB_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                    `THB_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                                    3:0] s_apb_pstrb,
    input  wire [                                    2:0] s_apb_pprot,
    output wire                                           s_apb_pready,
    output wire [                    `THB_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                           s_apb_pslverr,
    output wire                                           irq
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam CLUSTERS = `THB_NUM_CLUSTERS;
  localparam SLICES = `THB_NUM_SLICES;
  localparam PAIRS = CLUSTERS * SLICES;
  localparam SOURCES = SLICES + CLUSTERS;
  localparam SLICE_W = `THB_SLICE_W;
  localparam CLUSTER_W = `THB_CLUSTER_W;
  localparam REQ_W = `THB_XREQ_W;
  localparam WD_W = `THB_XWD_W;
  localparam RSP_W = `THB_XRSP_W;
  localparam ACK_W = `THB_XACK_W;
  localparam EVT_W = `THB_EVT_W;
  localparam ADDR_W = `THB_ADDR_W;
  localparam OP_W = `THB_OP_W;
  localparam SCOPE_W = `THB_SCOPE_W;
  localparam SEM_W = `THB_SEM_W;
  localparam MTYPE_W = `THB_MTYPE_W;
  localparam WAVE_W = `THB_WAVE_W;
  localparam TAG_W = `THB_CORE_TAG_W;
  localparam MASK_W = `THB_MASK_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam AMO_OP_W = `THB_AMO_OP_W;
  localparam AMO_DATA_W = `THB_AMO_DATA_W;
  localparam SIZE_W = `THB_SIZE_W;
  localparam ZB_TAG_W = `THB_ZB_TAG_W;
  localparam BEAT_INDEX_W = `THB_BEAT_INDEX_W;
  localparam ID_W = `THB_AXI_ID_W;
  localparam LEN_W = `THB_AXI_LEN_W;
  localparam ATOP_W = `THB_AXI_ATOP_W;
  localparam POISON_W = `THB_POISON_W;
  localparam QUAR_ENTRIES = 16;
  localparam QUAR_ENTRY_W = 35;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Cluster side of the crossbar
  wire [          CLUSTERS-1:0] l1_req_valid;
  wire [  CLUSTERS*SLICE_W-1:0] l1_req_slice;
  wire [    CLUSTERS*REQ_W-1:0] l1_req_data;
  wire [             PAIRS-1:0] l1_req_credit;
  wire [          CLUSTERS-1:0] l1_wd_valid;
  wire [  CLUSTERS*SLICE_W-1:0] l1_wd_slice;
  wire [     CLUSTERS*WD_W-1:0] l1_wd_data;
  wire [             PAIRS-1:0] l1_wd_credit;
  wire [          CLUSTERS-1:0] l1_rsp_valid;
  wire [          CLUSTERS-1:0] l1_rsp_ready;
  wire [    CLUSTERS*RSP_W-1:0] l1_rsp_data;
  wire [          CLUSTERS-1:0] l1_ack_valid;
  wire [          CLUSTERS-1:0] l1_ack_ready;
  wire [    CLUSTERS*ACK_W-1:0] l1_ack_data;

  // Slice side of the crossbar
  wire [            SLICES-1:0] slice_req_valid;
  wire [            SLICES-1:0] slice_req_ready;
  wire [      SLICES*REQ_W-1:0] slice_req_data;
  wire [  SLICES*CLUSTER_W-1:0] slice_req_cluster;
  wire [             PAIRS-1:0] slice_req_admit;
  wire [            SLICES-1:0] slice_wd_valid;
  wire [            SLICES-1:0] slice_wd_ready;
  wire [       SLICES*WD_W-1:0] slice_wd_data;
  wire [            SLICES-1:0] slice_rsp_valid;
  wire [  SLICES*CLUSTER_W-1:0] slice_rsp_cluster;
  wire [      SLICES*RSP_W-1:0] slice_rsp_data;
  wire [             PAIRS-1:0] slice_rsp_credit;
  wire [            SLICES-1:0] slice_ack_valid;
  wire [  SLICES*CLUSTER_W-1:0] slice_ack_cluster;
  wire [      SLICES*ACK_W-1:0] slice_ack_data;
  wire [             PAIRS-1:0] slice_ack_credit;

  // Configuration
  wire [   `THB_CFG_IDLE_W-1:0] cfg_wcb_idle;
  wire [  `THB_CFG_RETRY_W-1:0] cfg_retry;
  wire [`THB_CFG_TIMEOUT_W-1:0] cfg_timeout;
  wire                          cfg_scrub_enable;
  wire [  `THB_CFG_SCRUB_W-1:0] cfg_scrub_interval;

  // Surface table and maintenance
  wire                          surf_wr_valid;
  wire [ `THB_SURF_INDEX_W-1:0] surf_wr_index;
  wire [       `THB_SURF_W-1:0] surf_wr_data;
  wire [            SLICES-1:0] maint_valid;
  wire [            SLICES-1:0] maint_ready;
  wire [   `THB_MAINT_OP_W-1:0] maint_op;
  wire [            ADDR_W-1:0] maint_start;
  wire [            ADDR_W-1:0] maint_end;
  wire [ `THB_SURF_INDEX_W-1:0] maint_surface;
  wire [            SLICES-1:0] maint_done;
  wire [            SLICES-1:0] maint_err;

  // Errors and status, slices first
  wire [           SOURCES-1:0] evt_valid;
  wire [     SOURCES*EVT_W-1:0] evt_data;
  wire [           SOURCES-1:0] unit_init_done;
  wire                          xbar_evt_valid;
  wire [             EVT_W-1:0] xbar_evt_data;
  reg                           init_done_reg;
  wire                          client_open;

  // Cluster ports before the initialization gate
  wire [          CLUSTERS-1:0] l1_core_valid;
  wire [          CLUSTERS-1:0] l1_core_ready;
  wire [          CLUSTERS-1:0] l1_zb_valid;
  wire [          CLUSTERS-1:0] l1_zb_ready;
  wire [          CLUSTERS-1:0] l1_zb_wvalid;
  wire [          CLUSTERS-1:0] l1_zb_wready;

  // Quarantine tables
  wire [            SLICES-1:0] quar_clear_valid;
  wire [      QUAR_ENTRIES-1:0] quar_clear_entries;
  wire                          quar_clear_whole;
  wire [SLICES*QUAR_ENTRIES-1:0] quar_valid;
  wire [            SLICES-1:0] quar_whole;
  wire [SLICES*QUAR_ENTRIES*QUAR_ENTRY_W-1:0] quar_entry;

  // ===========================================================================
  // Initialization gate
  // ===========================================================================

  // Each L1 opens its own ports when its walk ends, but the slices finish
  // later, so every client port waits here for the AND of all twelve flags.
  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= &unit_init_done;
    end
  end

  assign client_open   = rst_n && init_done_reg;

  assign l1_core_valid = s_core_valid & {CLUSTERS{client_open}};
  assign s_core_ready  = l1_core_ready & {CLUSTERS{client_open}};
  assign l1_zb_valid   = s_zb_valid & {CLUSTERS{client_open}};
  assign s_zb_ready    = l1_zb_ready & {CLUSTERS{client_open}};
  assign l1_zb_wvalid  = s_zb_wvalid & {CLUSTERS{client_open}};
  assign s_zb_wready   = l1_zb_wready & {CLUSTERS{client_open}};

  // ===========================================================================
  // Clusters
  // ===========================================================================

  genvar cluster;
  genvar slice;

  generate
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin : g_cluster
      thb_l1 u_l1 (
          .clk             (clk),
          .rst_n           (rst_n),
          .s_core_valid    (l1_core_valid[cluster]),
          .s_core_ready    (l1_core_ready[cluster]),
          .s_core_op       (s_core_op[cluster*OP_W+:OP_W]),
          .s_core_scope    (s_core_scope[cluster*SCOPE_W+:SCOPE_W]),
          .s_core_sem      (s_core_sem[cluster*SEM_W+:SEM_W]),
          .s_core_mtype    (s_core_mtype[cluster*MTYPE_W+:MTYPE_W]),
          .s_core_wave     (s_core_wave[cluster*WAVE_W+:WAVE_W]),
          .s_core_tag      (s_core_tag[cluster*TAG_W+:TAG_W]),
          .s_core_addr     (s_core_addr[cluster*ADDR_W+:ADDR_W]),
          .s_core_mask     (s_core_mask[cluster*MASK_W+:MASK_W]),
          .s_core_wdata    (s_core_wdata[cluster*BEAT_W+:BEAT_W]),
          .s_core_amo_op   (s_core_amo_op[cluster*AMO_OP_W+:AMO_OP_W]),
          .s_core_amo_size (s_core_amo_size[cluster]),
          .s_core_amo_cmp  (s_core_amo_cmp[cluster*AMO_DATA_W+:AMO_DATA_W]),
          .s_core_rsp_valid(s_core_rsp_valid[cluster]),
          .s_core_rsp_ready(s_core_rsp_ready[cluster]),
          .s_core_rsp_tag  (s_core_rsp_tag[cluster*TAG_W+:TAG_W]),
          .s_core_rsp_data (s_core_rsp_data[cluster*BEAT_W+:BEAT_W]),
          .s_core_rsp_err  (s_core_rsp_err[cluster]),
          .s_zb_valid      (l1_zb_valid[cluster]),
          .s_zb_ready      (l1_zb_ready[cluster]),
          .s_zb_write      (s_zb_write[cluster]),
          .s_zb_size       (s_zb_size[cluster*SIZE_W+:SIZE_W]),
          .s_zb_addr       (s_zb_addr[cluster*ADDR_W+:ADDR_W]),
          .s_zb_tag        (s_zb_tag[cluster*ZB_TAG_W+:ZB_TAG_W]),
          .s_zb_wvalid     (l1_zb_wvalid[cluster]),
          .s_zb_wready     (l1_zb_wready[cluster]),
          .s_zb_wdata      (s_zb_wdata[cluster*BEAT_W+:BEAT_W]),
          .s_zb_wstrb      (s_zb_wstrb[cluster*MASK_W+:MASK_W]),
          .s_zb_wlast      (s_zb_wlast[cluster]),
          .s_zb_rsp_valid  (s_zb_rsp_valid[cluster]),
          .s_zb_rsp_ready  (s_zb_rsp_ready[cluster]),
          .s_zb_rsp_tag    (s_zb_rsp_tag[cluster*ZB_TAG_W+:ZB_TAG_W]),
          .s_zb_rsp_write  (s_zb_rsp_write[cluster]),
          .s_zb_rsp_data   (s_zb_rsp_data[cluster*BEAT_W+:BEAT_W]),
          .s_zb_rsp_beat   (s_zb_rsp_beat[cluster*BEAT_INDEX_W+:BEAT_INDEX_W]),
          .s_zb_rsp_last   (s_zb_rsp_last[cluster]),
          .s_zb_rsp_err    (s_zb_rsp_err[cluster]),
          .m_req_valid     (l1_req_valid[cluster]),
          .m_req_slice     (l1_req_slice[cluster*SLICE_W+:SLICE_W]),
          .m_req_data      (l1_req_data[cluster*REQ_W+:REQ_W]),
          .s_req_credit    (l1_req_credit[cluster*SLICES+:SLICES]),
          .m_wd_valid      (l1_wd_valid[cluster]),
          .m_wd_slice      (l1_wd_slice[cluster*SLICE_W+:SLICE_W]),
          .m_wd_data       (l1_wd_data[cluster*WD_W+:WD_W]),
          .s_wd_credit     (l1_wd_credit[cluster*SLICES+:SLICES]),
          .s_rsp_valid     (l1_rsp_valid[cluster]),
          .s_rsp_ready     (l1_rsp_ready[cluster]),
          .s_rsp_data      (l1_rsp_data[cluster*RSP_W+:RSP_W]),
          .s_ack_valid     (l1_ack_valid[cluster]),
          .s_ack_ready     (l1_ack_ready[cluster]),
          .s_ack_data      (l1_ack_data[cluster*ACK_W+:ACK_W]),
          .cfg_wcb_idle    (cfg_wcb_idle),
          .m_evt_valid     (evt_valid[SLICES+cluster]),
          .m_evt_data      (evt_data[(SLICES+cluster)*EVT_W+:EVT_W]),
          .init_done       (unit_init_done[SLICES+cluster])
      );
    end
  endgenerate

  // ===========================================================================
  // Crossbar
  // ===========================================================================

  thb_xbar u_xbar (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (l1_req_valid),
      .s_req_slice  (l1_req_slice),
      .s_req_data   (l1_req_data),
      .m_req_credit (l1_req_credit),
      .s_wd_valid   (l1_wd_valid),
      .s_wd_slice   (l1_wd_slice),
      .s_wd_data    (l1_wd_data),
      .m_wd_credit  (l1_wd_credit),
      .m_rsp_valid  (l1_rsp_valid),
      .m_rsp_ready  (l1_rsp_ready),
      .m_rsp_data   (l1_rsp_data),
      .m_ack_valid  (l1_ack_valid),
      .m_ack_ready  (l1_ack_ready),
      .m_ack_data   (l1_ack_data),
      .m_req_valid  (slice_req_valid),
      .m_req_ready  (slice_req_ready),
      .m_req_data   (slice_req_data),
      .m_req_cluster(slice_req_cluster),
      .s_req_admit  (slice_req_admit),
      .m_wd_valid   (slice_wd_valid),
      .m_wd_ready   (slice_wd_ready),
      .m_wd_data    (slice_wd_data),
      .s_rsp_valid  (slice_rsp_valid),
      .s_rsp_cluster(slice_rsp_cluster),
      .s_rsp_data   (slice_rsp_data),
      .m_rsp_credit (slice_rsp_credit),
      .s_ack_valid  (slice_ack_valid),
      .s_ack_cluster(slice_ack_cluster),
      .s_ack_data   (slice_ack_data),
      .m_ack_credit (slice_ack_credit),
      .m_evt_valid  (xbar_evt_valid),
      .m_evt_data   (xbar_evt_data)
  );

  // ===========================================================================
  // L2 slices
  // ===========================================================================

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      thb_l2_slice #(
          .SLICE_ID(slice)
      ) u_slice (
          .clk               (clk),
          .rst_n             (rst_n),
          .s_req_valid       (slice_req_valid[slice]),
          .s_req_ready       (slice_req_ready[slice]),
          .s_req_data        (slice_req_data[slice*REQ_W+:REQ_W]),
          .s_req_cluster     (slice_req_cluster[slice*CLUSTER_W+:CLUSTER_W]),
          .m_req_admit       (slice_req_admit[slice*CLUSTERS+:CLUSTERS]),
          .s_wd_valid        (slice_wd_valid[slice]),
          .s_wd_ready        (slice_wd_ready[slice]),
          .s_wd_data         (slice_wd_data[slice*WD_W+:WD_W]),
          .m_rsp_valid       (slice_rsp_valid[slice]),
          .m_rsp_cluster     (slice_rsp_cluster[slice*CLUSTER_W+:CLUSTER_W]),
          .m_rsp_data        (slice_rsp_data[slice*RSP_W+:RSP_W]),
          .s_rsp_credit      (slice_rsp_credit[slice*CLUSTERS+:CLUSTERS]),
          .m_ack_valid       (slice_ack_valid[slice]),
          .m_ack_cluster     (slice_ack_cluster[slice*CLUSTER_W+:CLUSTER_W]),
          .m_ack_data        (slice_ack_data[slice*ACK_W+:ACK_W]),
          .s_ack_credit      (slice_ack_credit[slice*CLUSTERS+:CLUSTERS]),
          .m_axi_awid        (m_axi_awid[slice*ID_W+:ID_W]),
          .m_axi_awaddr      (m_axi_awaddr[slice*ADDR_W+:ADDR_W]),
          .m_axi_awlen       (m_axi_awlen[slice*LEN_W+:LEN_W]),
          .m_axi_awsize      (m_axi_awsize[slice*3+:3]),
          .m_axi_awburst     (m_axi_awburst[slice*2+:2]),
          .m_axi_awlock      (m_axi_awlock[slice]),
          .m_axi_awcache     (m_axi_awcache[slice*4+:4]),
          .m_axi_awprot      (m_axi_awprot[slice*3+:3]),
          .m_axi_awqos       (m_axi_awqos[slice*4+:4]),
          .m_axi_awatop      (m_axi_awatop[slice*ATOP_W+:ATOP_W]),
          .m_axi_awvalid     (m_axi_awvalid[slice]),
          .m_axi_awready     (m_axi_awready[slice]),
          .m_axi_wdata       (m_axi_wdata[slice*BEAT_W+:BEAT_W]),
          .m_axi_wstrb       (m_axi_wstrb[slice*MASK_W+:MASK_W]),
          .m_axi_wlast       (m_axi_wlast[slice]),
          .m_axi_wpoison     (m_axi_wpoison[slice*POISON_W+:POISON_W]),
          .m_axi_wvalid      (m_axi_wvalid[slice]),
          .m_axi_wready      (m_axi_wready[slice]),
          .m_axi_bid         (m_axi_bid[slice*ID_W+:ID_W]),
          .m_axi_bresp       (m_axi_bresp[slice*2+:2]),
          .m_axi_bvalid      (m_axi_bvalid[slice]),
          .m_axi_bready      (m_axi_bready[slice]),
          .m_axi_arid        (m_axi_arid[slice*ID_W+:ID_W]),
          .m_axi_araddr      (m_axi_araddr[slice*ADDR_W+:ADDR_W]),
          .m_axi_arlen       (m_axi_arlen[slice*LEN_W+:LEN_W]),
          .m_axi_arsize      (m_axi_arsize[slice*3+:3]),
          .m_axi_arburst     (m_axi_arburst[slice*2+:2]),
          .m_axi_arlock      (m_axi_arlock[slice]),
          .m_axi_arcache     (m_axi_arcache[slice*4+:4]),
          .m_axi_arprot      (m_axi_arprot[slice*3+:3]),
          .m_axi_arqos       (m_axi_arqos[slice*4+:4]),
          .m_axi_arvalid     (m_axi_arvalid[slice]),
          .m_axi_arready     (m_axi_arready[slice]),
          .m_axi_rid         (m_axi_rid[slice*ID_W+:ID_W]),
          .m_axi_rdata       (m_axi_rdata[slice*BEAT_W+:BEAT_W]),
          .m_axi_rresp       (m_axi_rresp[slice*2+:2]),
          .m_axi_rlast       (m_axi_rlast[slice]),
          .m_axi_rpoison     (m_axi_rpoison[slice*POISON_W+:POISON_W]),
          .m_axi_rvalid      (m_axi_rvalid[slice]),
          .m_axi_rready      (m_axi_rready[slice]),
          .cfg_retry         (cfg_retry),
          .cfg_timeout       (cfg_timeout),
          .cfg_scrub_enable  (cfg_scrub_enable),
          .cfg_scrub_interval(cfg_scrub_interval),
          .s_surf_wr_valid   (surf_wr_valid),
          .s_surf_wr_index   (surf_wr_index),
          .s_surf_wr_data    (surf_wr_data),
          .s_maint_valid     (maint_valid[slice]),
          .s_maint_ready     (maint_ready[slice]),
          .s_maint_op        (maint_op),
          .s_maint_start     (maint_start),
          .s_maint_end       (maint_end),
          .s_maint_surface   (maint_surface),
          .m_maint_done      (maint_done[slice]),
          .m_maint_err       (maint_err[slice]),
          .m_evt_valid       (evt_valid[slice]),
          .m_evt_data        (evt_data[slice*EVT_W+:EVT_W]),
          .m_quar_valid      (quar_valid[slice*QUAR_ENTRIES+:QUAR_ENTRIES]),
          .m_quar_whole      (quar_whole[slice]),
          .m_quar_entry      (quar_entry[slice*QUAR_ENTRIES*QUAR_ENTRY_W+:QUAR_ENTRIES*QUAR_ENTRY_W]),
          .s_quar_clear_valid(quar_clear_valid[slice]),
          .s_quar_clear_entries(quar_clear_entries),
          .s_quar_clear_whole(quar_clear_whole),
          .init_done         (unit_init_done[slice])
      );
    end
  endgenerate

  // ===========================================================================
  // RAS unit
  // ===========================================================================

  thb_ras #(
      .QUAR_ENTRIES(QUAR_ENTRIES),
      .QUAR_ENTRY_W(QUAR_ENTRY_W)
  ) u_ras (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_apb_psel          (s_apb_psel),
      .s_apb_penable       (s_apb_penable),
      .s_apb_pwrite        (s_apb_pwrite),
      .s_apb_paddr         (s_apb_paddr),
      .s_apb_pwdata        (s_apb_pwdata),
      .s_apb_pstrb         (s_apb_pstrb),
      .s_apb_pprot         (s_apb_pprot),
      .s_apb_pready        (s_apb_pready),
      .s_apb_prdata        (s_apb_prdata),
      .s_apb_pslverr       (s_apb_pslverr),
      .irq                 (irq),
      .cfg_wcb_idle        (cfg_wcb_idle),
      .cfg_retry           (cfg_retry),
      .cfg_timeout         (cfg_timeout),
      .cfg_scrub_enable    (cfg_scrub_enable),
      .cfg_scrub_interval  (cfg_scrub_interval),
      .m_surf_wr_valid     (surf_wr_valid),
      .m_surf_wr_index     (surf_wr_index),
      .m_surf_wr_data      (surf_wr_data),
      .m_maint_valid       (maint_valid),
      .s_maint_ready       (maint_ready),
      .m_maint_op          (maint_op),
      .m_maint_start       (maint_start),
      .m_maint_end         (maint_end),
      .m_maint_surface     (maint_surface),
      .s_maint_done        (maint_done),
      .s_maint_err         (maint_err),
      .s_evt_valid         ({xbar_evt_valid, evt_valid}),
      .s_evt_data          ({xbar_evt_data, evt_data}),
      .s_quar_valid        (quar_valid),
      .s_quar_whole        (quar_whole),
      .s_quar_entry        (quar_entry),
      .m_quar_clear_valid  (quar_clear_valid),
      .m_quar_clear_entries(quar_clear_entries),
      .m_quar_clear_whole  (quar_clear_whole),
      .init_done           (init_done_reg)
  );

endmodule
