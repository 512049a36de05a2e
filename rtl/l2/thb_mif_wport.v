// =============================================================================
// thb_mif_wport.v
// AXI write ID side with address and data merge
// =============================================================================

`include "thb_defs.vh"

module thb_mif_wport #(
    parameter WBB_ENTRIES = `THB_L2_WBB_ENTRIES,
    parameter WBB_W = `THB_L2_WBB_W,
    parameter ID_SPACE_W = `THB_AXI_ID_W,
    parameter DATA_IDS = 208,
    parameter META_IDS = 32
) (
    input wire clk,
    input wire rst_n,
    // Write-back buffer issue and responses
    output wire aw_can_load,
    output wire id_avail_data,
    output wire id_avail_meta,
    input wire issue_valid,
    input wire [WBB_W-1:0] issue_entry,
    input wire [`THB_ADDR_W-1:0] issue_addr,
    input wire issue_two,
    input wire issue_meta,
    output wire resp_valid,
    input wire resp_ready,
    output wire [WBB_W-1:0] resp_entry,
    output wire [1:0] resp_code,
    input wire abandon_valid,
    input wire [WBB_W-1:0] abandon_entry,
    input wire wr_b_valid,
    output wire b_ready,
    output wire wr_busy,
    // Atomic side
    input wire amo_aw_valid,
    output wire amo_aw_ready,
    input wire [`THB_AXI_ID_W-1:0] amo_aw_id,
    input wire [`THB_ADDR_W-1:0] amo_aw_addr,
    input wire [2:0] amo_aw_size,
    input wire [1:0] amo_aw_burst,
    input wire [`THB_AXI_ATOP_W-1:0] amo_aw_atop,
    input wire amo_w_valid,
    output wire amo_w_ready,
    input wire [`THB_BEAT_W-1:0] amo_w_data,
    input wire [`THB_MASK_W-1:0] amo_w_strb,
    // Write-back buffer data
    input wire [`THB_BEAT_W-1:0] wbb_w_data,
    input wire [`THB_MASK_W-1:0] wbb_w_strb,
    input wire wbb_w_last,
    input wire [`THB_POISON_W-1:0] wbb_w_poison,
    input wire wbb_w_valid,
    output wire wbb_w_ready,
    output wire worder_valid,
    // AXI write address
    output wire [`THB_AXI_ID_W-1:0] m_axi_awid,
    output wire [`THB_ADDR_W-1:0] m_axi_awaddr,
    output wire [`THB_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire [3:0] m_axi_awqos,
    output wire [`THB_AXI_ATOP_W-1:0] m_axi_awatop,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    // AXI write data
    output wire [`THB_BEAT_W-1:0] m_axi_wdata,
    output wire [`THB_MASK_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire [`THB_POISON_W-1:0] m_axi_wpoison,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    // AXI write response
    input wire [`THB_AXI_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Write side of the AXI write address channel
  wire [  `THB_AXI_ID_W-1:0] wr_aw_id;
  wire [    `THB_ADDR_W-1:0] wr_aw_addr;
  wire [ `THB_AXI_LEN_W-1:0] wr_aw_len;
  wire [                2:0] wr_aw_size;
  wire [                1:0] wr_aw_burst;
  wire [                3:0] wr_aw_qos;
  wire [`THB_AXI_ATOP_W-1:0] wr_aw_atop;
  wire                       wr_aw_valid;
  wire                       wr_aw_ready;

  // Write address merge
  reg                        aw_lock_reg;
  reg                        aw_lock_atomic_reg;
  reg                        aw_prefer_atomic_reg;
  wire                       aw_pick_atomic;
  wire                       aw_offer;
  wire                       aw_first;
  wire                       aw_fire;
  wire                       worder_ready;
  wire                       worder_atomic;
  wire [                3:0] worder_count;
  wire                       w_fire_last;

  // ===========================================================================
  // Write side
  // ===========================================================================

  thb_mif_wr #(
      .WBB_ENTRIES(WBB_ENTRIES),
      .WBB_W      (WBB_W),
      .ID_SPACE_W (ID_SPACE_W),
      .DATA_IDS   (DATA_IDS),
      .META_IDS   (META_IDS)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_aw_can_load  (aw_can_load),
      .m_id_avail_data(id_avail_data),
      .m_id_avail_meta(id_avail_meta),
      .s_issue_valid  (issue_valid),
      .s_issue_entry  (issue_entry),
      .s_issue_addr   (issue_addr),
      .s_issue_two    (issue_two),
      .s_issue_meta   (issue_meta),
      .m_axi_awid     (wr_aw_id),
      .m_axi_awaddr   (wr_aw_addr),
      .m_axi_awlen    (wr_aw_len),
      .m_axi_awsize   (wr_aw_size),
      .m_axi_awburst  (wr_aw_burst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (wr_aw_qos),
      .m_axi_awatop   (wr_aw_atop),
      .m_axi_awvalid  (wr_aw_valid),
      .m_axi_awready  (wr_aw_ready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (wr_b_valid),
      .m_axi_bready   (b_ready),
      .m_resp_valid   (resp_valid),
      .m_resp_ready   (resp_ready),
      .m_resp_entry   (resp_entry),
      .m_resp_code    (resp_code),
      .s_abandon_valid(abandon_valid),
      .s_abandon_entry(abandon_entry),
      .busy           (wr_busy)
  );

  // ===========================================================================
  // Write address merge
  // ===========================================================================

  // Once an address is offered it stays at the port until taken, and its
  // source is queued for the data channel in the same cycle, so W beats follow
  // the AW order without waiting for AWREADY.
  assign aw_pick_atomic = aw_lock_reg ? aw_lock_atomic_reg :
      (amo_aw_valid && (!wr_aw_valid || aw_prefer_atomic_reg));
  assign aw_first = !aw_lock_reg && (aw_pick_atomic ? amo_aw_valid : wr_aw_valid) && worder_ready;
  assign aw_offer = aw_lock_reg || aw_first;
  assign aw_fire = aw_offer && m_axi_awready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lock_reg          <= 1'b0;
      aw_lock_atomic_reg   <= 1'b0;
      aw_prefer_atomic_reg <= 1'b0;
    end else begin
      if (aw_first && !m_axi_awready) begin
        aw_lock_reg        <= 1'b1;
        aw_lock_atomic_reg <= aw_pick_atomic;
      end else if (aw_fire) begin
        aw_lock_reg <= 1'b0;
      end
      if (aw_fire) begin
        aw_prefer_atomic_reg <= !aw_pick_atomic;
      end
    end
  end

  assign m_axi_awvalid = aw_offer;
  assign m_axi_awid = aw_pick_atomic ? amo_aw_id : wr_aw_id;
  assign m_axi_awaddr = aw_pick_atomic ? amo_aw_addr : wr_aw_addr;
  assign m_axi_awlen = aw_pick_atomic ? {`THB_AXI_LEN_W{1'b0}} : wr_aw_len;
  assign m_axi_awsize = aw_pick_atomic ? amo_aw_size : wr_aw_size;
  assign m_axi_awburst = aw_pick_atomic ? amo_aw_burst : wr_aw_burst;
  assign m_axi_awqos = aw_pick_atomic ? 4'd0 : wr_aw_qos;
  assign m_axi_awatop = aw_pick_atomic ? amo_aw_atop : wr_aw_atop;
  assign wr_aw_ready = m_axi_awready && aw_offer && !aw_pick_atomic;
  assign amo_aw_ready = m_axi_awready && aw_offer && aw_pick_atomic;

  thb_fifo #(
      .WIDTH(1),
      .DEPTH(8)
  ) u_w_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_first),
      .s_ready(worder_ready),
      .s_data (aw_pick_atomic),
      .m_valid(worder_valid),
      .m_ready(w_fire_last),
      .m_data (worder_atomic),
      .count  (worder_count)
  );

  assign m_axi_wvalid  = worder_valid && (worder_atomic ? amo_w_valid : wbb_w_valid);
  assign m_axi_wdata   = worder_atomic ? amo_w_data : wbb_w_data;
  assign m_axi_wstrb   = worder_atomic ? amo_w_strb : wbb_w_strb;
  assign m_axi_wlast   = worder_atomic ? 1'b1 : wbb_w_last;
  assign m_axi_wpoison = worder_atomic ? {`THB_POISON_W{1'b0}} : wbb_w_poison;
  assign amo_w_ready   = worder_valid && worder_atomic && m_axi_wready;
  assign wbb_w_ready   = worder_valid && !worder_atomic && m_axi_wready;
  assign w_fire_last   = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  wire unused_ok;
  assign unused_ok = &{1'b0, worder_count};

endmodule
