// =============================================================================
// thb_mif_rd_queues.v
// Read request, issue and fill queues, slot pools
// =============================================================================

module thb_mif_rd_queues #(
    parameter DATA_SLOTS        = 128,
    parameter META_SLOTS        = 16,
    parameter SLOT_W            = 8,
    parameter REQ_W             = 48,
    parameter FILL_W            = 536,
    parameter DATA_SLOT_COUNT_W = 8,
    parameter META_SLOT_COUNT_W = 5
) (
    input wire clk,
    input wire rst_n,
    // Input queues
    input wire s_rd_valid,
    input wire s_rd_meta,
    input wire [REQ_W-1:0] request,
    output wire data_in_s_ready,
    output wire meta_in_s_ready,
    output wire data_in_valid,
    output wire meta_in_valid,
    output wire [REQ_W-1:0] data_in_data,
    output wire [REQ_W-1:0] meta_in_data,
    // Slot pools
    input wire data_alloc,
    input wire meta_alloc,
    output wire [SLOT_W-1:0] data_alloc_slot,
    output wire [SLOT_W-1:0] meta_alloc_slot,
    output wire data_slot_avail,
    output wire meta_slot_avail,
    output wire [DATA_SLOT_COUNT_W-1:0] data_slot_count,
    output wire [META_SLOT_COUNT_W-1:0] meta_slot_count,
    input wire slot_release,
    input wire [SLOT_W-1:0] slot_release_index,
    input wire slot_release_meta,
    // Issue queues
    input wire pop_meta,
    input wire pop_data,
    input wire data_issue_push,
    input wire meta_issue_push,
    input wire [SLOT_W-1:0] data_issue_push_slot,
    input wire [SLOT_W-1:0] meta_issue_push_slot,
    output wire data_head_valid,
    output wire meta_head_valid,
    output wire [SLOT_W-1:0] data_head_slot,
    output wire [SLOT_W-1:0] meta_head_slot,
    // Fill queue
    input wire fill_push,
    output wire fill_s_ready,
    input wire [FILL_W-1:0] fill_push_data,
    output wire m_fill_valid,
    input wire m_fill_ready,
    output wire [FILL_W-1:0] fill_head
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam IN_DEPTH = 2;
  localparam IN_COUNT_W = 2;
  localparam FILL_DEPTH = 4;
  localparam FILL_COUNT_W = 3;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Queue counts are not needed, and the issue queues hold every slot
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  IN_COUNT_W-1:0] data_in_count;
  wire [  IN_COUNT_W-1:0] meta_in_count;
  wire                    data_issue_push_ready;
  wire                    meta_issue_push_ready;
  wire [      SLOT_W-1:0] data_issue_count;
  wire [             4:0] meta_issue_count;
  wire [FILL_COUNT_W-1:0] fill_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Input queues
  // ===========================================================================

  thb_fifo #(
      .WIDTH  (REQ_W),
      .DEPTH  (IN_DEPTH),
      .COUNT_W(IN_COUNT_W)
  ) u_data_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_rd_valid && !s_rd_meta),
      .s_ready(data_in_s_ready),
      .s_data (request),
      .m_valid(data_in_valid),
      .m_ready(data_alloc),
      .m_data (data_in_data),
      .count  (data_in_count)
  );

  thb_fifo #(
      .WIDTH  (REQ_W),
      .DEPTH  (IN_DEPTH),
      .COUNT_W(IN_COUNT_W)
  ) u_meta_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_rd_valid && s_rd_meta),
      .s_ready(meta_in_s_ready),
      .s_data (request),
      .m_valid(meta_in_valid),
      .m_ready(meta_alloc),
      .m_data (meta_in_data),
      .count  (meta_in_count)
  );

  // ===========================================================================
  // Slot pools
  // ===========================================================================

  thb_mif_free_list #(
      .COUNT  (DATA_SLOTS),
      .BASE   (0),
      .INDEX_W(SLOT_W),
      .COUNT_W(DATA_SLOT_COUNT_W)
  ) u_data_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (data_alloc),
      .alloc_index  (data_alloc_slot),
      .available    (data_slot_avail),
      .release_valid(slot_release && !slot_release_meta),
      .release_index(slot_release_index),
      .free_count   (data_slot_count)
  );

  thb_mif_free_list #(
      .COUNT  (META_SLOTS),
      .BASE   (DATA_SLOTS),
      .INDEX_W(SLOT_W),
      .COUNT_W(META_SLOT_COUNT_W)
  ) u_meta_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (meta_alloc),
      .alloc_index  (meta_alloc_slot),
      .available    (meta_slot_avail),
      .release_valid(slot_release && slot_release_meta),
      .release_index(slot_release_index),
      .free_count   (meta_slot_count)
  );

  // ===========================================================================
  // Issue queues
  // ===========================================================================

  thb_fifo #(
      .WIDTH  (SLOT_W),
      .DEPTH  (DATA_SLOTS),
      .COUNT_W(SLOT_W)
  ) u_data_issue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(data_issue_push),
      .s_ready(data_issue_push_ready),
      .s_data (data_issue_push_slot),
      .m_valid(data_head_valid),
      .m_ready(pop_data),
      .m_data (data_head_slot),
      .count  (data_issue_count)
  );

  thb_fifo #(
      .WIDTH  (SLOT_W),
      .DEPTH  (META_SLOTS),
      .COUNT_W(5)
  ) u_meta_issue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(meta_issue_push),
      .s_ready(meta_issue_push_ready),
      .s_data (meta_issue_push_slot),
      .m_valid(meta_head_valid),
      .m_ready(pop_meta),
      .m_data (meta_head_slot),
      .count  (meta_issue_count)
  );

  // ===========================================================================
  // Fill queue
  // ===========================================================================

  thb_fifo #(
      .WIDTH  (FILL_W),
      .DEPTH  (FILL_DEPTH),
      .COUNT_W(FILL_COUNT_W)
  ) u_fill (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fill_push),
      .s_ready(fill_s_ready),
      .s_data (fill_push_data),
      .m_valid(m_fill_valid),
      .m_ready(m_fill_ready),
      .m_data (fill_head),
      .count  (fill_count)
  );

endmodule
