// =============================================================================
// thb_mif_wbb_issue.v
// Write-back ready queues, issue order and W beats
// =============================================================================

`include "thb_defs.vh"

module thb_mif_wbb_issue #(
    parameter WBB_ENTRIES = `THB_L2_WBB_ENTRIES,
    parameter WBB_W = `THB_L2_WBB_W,
    parameter ROW_W = 640
) (
    input wire clk,
    input wire rst_n,
    // Queue pushes
    input wire rsp_push,
    input wire rsp_push_meta,
    input wire [WBB_W-1:0] rsp_push_entry,
    input wire wr_ready,
    input wire wr_entry_meta,
    input wire [WBB_W-1:0] wr_entry_reg,
    input wire wr_half_reg,
    input wire wr_valid_reg,
    input wire [WBB_ENTRIES*3-1:0] entry_state,
    // Issue
    input wire s_id_avail_meta,
    input wire s_id_avail_data,
    input wire s_aw_can_load,
    input wire scan_act,
    output wire pop_any,
    output wire [WBB_W-1:0] pick_entry,
    input wire [1:0] pick_chunks,
    output wire issue_fire,
    // Data reads
    output wire w_read,
    output wire w_read_last,
    output wire [WBB_W-1:0] wcmd_entry,
    output wire [WBB_W:0] w_row_addr,
    input wire [`THB_ADDR_W-`THB_ADDR_LINE_LSB-1:0] wcmd_line,
    input wire [ROW_W-1:0] rd_row,
    output wire fix_valid,
    output wire [WBB_W:0] fix_row,
    output wire [ROW_W-1:0] fix_data,
    // AXI write data
    output wire [`THB_BEAT_W-1:0] m_axi_wdata,
    output wire [`THB_MASK_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire [`THB_POISON_W-1:0] m_axi_wpoison,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire ecc_evt_valid,
    output wire [`THB_EVT_W-1:0] ecc_evt_data,
    input wire ecc_evt_room,
    output wire wbeat_busy
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam ENTRY_W = WBB_W;
  localparam META_ENTRIES = `THB_L2_WBB_META;
  localparam DATA_ENTRIES = WBB_ENTRIES - META_ENTRIES;
  localparam QUEUES = 4;

  // Entry states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ENTRY_READY = 3'd2;
  localparam [STATE_W-1:0] ENTRY_ZOMBIE = 3'd4;

  // Ready queues, in issue priority
  localparam Q_META_RSP = 0;
  localparam Q_META_WR = 1;
  localparam Q_DATA_RSP = 2;
  localparam Q_DATA_WR = 3;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  wire [ QUEUES-1:0] q_push;
  wire [ENTRY_W-1:0] q_push_entry       [0:QUEUES-1];
  wire [ QUEUES-1:0] q_valid;
  wire [ENTRY_W-1:0] q_head             [0:QUEUES-1];
  wire [ QUEUES-1:0] q_pop;
  wire [ QUEUES-1:0] q_zombie;
  wire [ QUEUES-1:0] q_issue;
  wire [ QUEUES-1:0] q_act;
  wire [ QUEUES-1:0] q_order_act;
  wire [ QUEUES-1:0] q_order_grant;
  wire [ QUEUES-1:0] q_grant;
  reg                data_rsp_first_reg;
  wire               zombie_pop;
  wire               wcmd_s_ready;

  genvar index;

  // ===========================================================================
  // Ready queues and issue
  // ===========================================================================

  assign q_push[Q_META_RSP] = rsp_push && rsp_push_meta;
  assign q_push[Q_META_WR] = wr_ready && wr_entry_meta;
  assign q_push[Q_DATA_RSP] = rsp_push && !rsp_push_meta;
  assign q_push[Q_DATA_WR] = wr_ready && !wr_entry_meta;
  assign q_push_entry[Q_META_RSP] = rsp_push_entry;
  assign q_push_entry[Q_META_WR] = wr_entry_reg;
  assign q_push_entry[Q_DATA_RSP] = rsp_push_entry;
  assign q_push_entry[Q_DATA_WR] = wr_entry_reg;

  generate
    for (index = 0; index < QUEUES; index = index + 1) begin : gen_queue
      localparam QUEUE_DEPTH = (index < Q_DATA_RSP) ? META_ENTRIES : DATA_ENTRIES;
      localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

      // Each queue is as deep as its entry pool
      /* verilator lint_off UNUSEDSIGNAL */
      wire                     push_ready;
      wire [QUEUE_COUNT_W-1:0] count;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [      STATE_W-1:0] head_state;
      wire                     id_avail;

      thb_fifo #(
          .WIDTH  (ENTRY_W),
          .DEPTH  (QUEUE_DEPTH),
          .COUNT_W(QUEUE_COUNT_W)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(q_push[index]),
          .s_ready(push_ready),
          .s_data (q_push_entry[index]),
          .m_valid(q_valid[index]),
          .m_ready(q_pop[index]),
          .m_data (q_head[index]),
          .count  (count)
      );

      assign head_state = entry_state[q_head[index]*STATE_W+:STATE_W];
      assign id_avail = (index < Q_DATA_RSP) ? s_id_avail_meta : s_id_avail_data;
      assign q_zombie[index] = q_valid[index] && (head_state == ENTRY_ZOMBIE);
      assign q_issue[index] = q_valid[index] && (head_state == ENTRY_READY) && id_avail &&
          s_aw_can_load && wcmd_s_ready;
      assign q_act[index] = q_zombie[index] || q_issue[index];
    end
  endgenerate

  // Metadata first, then the two data queues in turn
  assign q_order_act = data_rsp_first_reg ? q_act :
      {q_act[Q_DATA_RSP], q_act[Q_DATA_WR], q_act[Q_META_WR], q_act[Q_META_RSP]};
  assign q_order_grant[0] = q_order_act[0];
  assign q_order_grant[1] = q_order_act[1] && !q_order_act[0];
  assign q_order_grant[2] = q_order_act[2] && !(|q_order_act[1:0]);
  assign q_order_grant[3] = q_order_act[3] && !(|q_order_act[2:0]);
  assign q_grant = data_rsp_first_reg ? q_order_grant :
      {q_order_grant[2], q_order_grant[3], q_order_grant[1], q_order_grant[0]};
  assign q_pop = scan_act ? {QUEUES{1'b0}} : q_grant;

  assign pop_any = |q_pop;
  assign pick_entry = q_pop[Q_META_RSP] ? q_head[Q_META_RSP] :
      q_pop[Q_META_WR] ? q_head[Q_META_WR] :
      q_pop[Q_DATA_RSP] ? q_head[Q_DATA_RSP] : q_head[Q_DATA_WR];
  assign zombie_pop = |(q_pop & q_zombie);
  assign issue_fire = pop_any && !zombie_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_rsp_first_reg <= 1'b1;
    end else if (q_pop[Q_DATA_RSP] || q_pop[Q_DATA_WR]) begin
      data_rsp_first_reg <= q_pop[Q_DATA_WR];
    end
  end

  // ===========================================================================
  // W beats
  // ===========================================================================

  thb_mif_wbeat #(
      .WBB_W(WBB_W),
      .ROW_W(ROW_W)
  ) u_wbeat (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cmd_valid  (issue_fire),
      .s_cmd_ready  (wcmd_s_ready),
      .s_cmd_entry  (pick_entry),
      .s_cmd_chunks (pick_chunks),
      .m_read_valid (w_read),
      .m_read_last  (w_read_last),
      .m_read_entry (wcmd_entry),
      .m_read_row   (w_row_addr),
      .s_read_line  (wcmd_line),
      .s_row        (rd_row),
      .s_wr_valid   (wr_valid_reg),
      .s_wr_row     ({wr_entry_reg, wr_half_reg}),
      .m_fix_valid  (fix_valid),
      .m_fix_row    (fix_row),
      .m_fix_data   (fix_data),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wpoison(m_axi_wpoison),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .ecc_evt_valid(ecc_evt_valid),
      .ecc_evt_data (ecc_evt_data),
      .ecc_evt_room (ecc_evt_room),
      .busy         (wbeat_busy)
  );

endmodule
