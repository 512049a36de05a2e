// =============================================================================
// thb_meta.v
// Surface table, surface lookup and metadata cache
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_meta_fields.vh"

module thb_meta #(
    parameter SLICE_ID     = 0,
    parameter SET_W        = `THB_META_SET_W,
    parameter TRACKERS     = `THB_META_TRACKERS,
    parameter TRK_W        = `THB_META_TRK_W,
    parameter WAIT_ENTRIES = `THB_META_WAIT,
    parameter SURFACES     = `THB_SURFACES,
    parameter SURF_INDEX_W = `THB_SURF_INDEX_W
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Surface table
    input  wire                          s_surf_wr_valid,
    input  wire [      SURF_INDEX_W-1:0] s_surf_wr_index,
    input  wire [       `THB_SURF_W-1:0] s_surf_wr_data,
    // Surface lookup
    input  wire                          s_look_valid,
    input  wire [       `THB_ADDR_W-1:0] s_look_addr,
    output wire                          m_look_valid,
    output wire                          m_look_managed,
    output wire                          m_look_compress,
    output wire [      SURF_INDEX_W-1:0] m_look_surface,
    output wire [       `THB_ZFMT_W-1:0] m_look_format,
    output wire [                  31:0] m_look_clear,
    output wire [       `THB_ADDR_W-1:0] m_look_meta_line,
    output wire [`THB_META_NIBBLE_W-1:0] m_look_nibble,
    // Code operations
    input  wire                          s_code_valid,
    output wire                          s_code_ready,
    input  wire [    `THB_META_OP_W-1:0] s_code_op,
    input  wire [       `THB_ADDR_W-1:0] s_code_line,
    input  wire [`THB_META_NIBBLE_W-1:0] s_code_nibble,
    input  wire [      `THB_ZCODE_W-1:0] s_code_value,
    input  wire [   `THB_META_TAG_W-1:0] s_code_tag,
    output wire                          m_code_valid,
    input  wire                          m_code_ready,
    output wire [   `THB_META_TAG_W-1:0] m_code_tag,
    output wire [      `THB_ZCODE_W-1:0] m_code_value,
    output wire                          m_code_err,
    // Line reads
    output wire                          m_rd_valid,
    input  wire                          m_rd_ready,
    output wire [       `THB_ADDR_W-1:0] m_rd_addr,
    output wire [             TRK_W-1:0] m_rd_tag,
    input  wire                          s_fill_valid,
    output wire                          s_fill_ready,
    input  wire [       `THB_BEAT_W-1:0] s_fill_data,
    input  wire [             TRK_W-1:0] s_fill_tag,
    input  wire                          s_fill_err,
    input  wire [     `THB_POISON_W-1:0] s_fill_poison,
    // Write-backs
    output wire                          m_wb_valid,
    input  wire                          m_wb_ready,
    output wire [       `THB_ADDR_W-1:0] m_wb_addr,
    output wire [       `THB_BEAT_W-1:0] m_wb_data,
    output wire [     `THB_POISON_W-1:0] m_wb_poison,
    input  wire                          s_wb_done_valid,
    input  wire [       `THB_ADDR_W-1:0] s_wb_done_addr,
    input  wire                          s_wb_done_err,
    // Maintenance
    input  wire                          s_maint_valid,
    output wire                          s_maint_ready,
    input  wire [ `THB_META_MAINT_W-1:0] s_maint_op,
    output wire                          m_maint_done,
    output wire                          m_maint_err,
    // Lost lines
    output wire                          m_lost_valid,
    input  wire                          m_lost_ready,
    output wire [       `THB_ADDR_W-1:0] m_lost_line,
    // Error events
    output wire                          m_evt_valid,
    output wire [        `THB_EVT_W-1:0] m_evt_data,
    output wire                          init_done
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam LINE_W = `THB_META_LINE_W;
  localparam PENDING = 8;
  localparam QUEUE_DEPTH = 4;
  localparam EVT_DEPTH = 4;
  localparam EVT_W = `THB_EVT_W;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Trackers
  wire [          TRACKERS-1:0] trk_active;
  wire [   TRACKERS*LINE_W-1:0] trk_line_flat;
  wire [        TRACKERS*2-1:0] trk_way_flat;
  wire [               TRK_W:0] trk_free_count;
  wire [$clog2(WAIT_ENTRIES):0] wait_free_count;
  wire                          alloc_valid;
  wire [            LINE_W-1:0] alloc_line;
  wire [                   1:0] alloc_way;
  wire                          append_valid;
  wire [             TRK_W-1:0] append_trk;
  wire [    `THB_META_OP_W-1:0] append_op;
  wire [`THB_META_NIBBLE_W-1:0] append_nibble;
  wire [      `THB_ZCODE_W-1:0] append_value;
  wire [   `THB_META_TAG_W-1:0] append_tag;
  wire                          busy_a_valid;
  wire [             SET_W-1:0] busy_a_set;
  wire                          busy_b_valid;
  wire [             SET_W-1:0] busy_b_set;
  wire                          replay_valid;
  wire                          replay_failed;
  wire                          replay_lost;
  wire [             TRK_W-1:0] known_trk;
  wire [`THB_META_NIBBLE_W-1:0] known_nibble;
  wire                          known_bit;
  wire                          lost_accept;
  wire                          maint_lost;
  wire [             TRK_W-1:0] replay_trk;
  wire [    `THB_META_OP_W-1:0] replay_op;
  wire [`THB_META_NIBBLE_W-1:0] replay_nibble;
  wire [      `THB_ZCODE_W-1:0] replay_value;
  wire [   `THB_META_TAG_W-1:0] replay_tag;
  wire                          replay_grant;
  wire                          fill_grant;
  wire [             TRK_W-1:0] fill_grant_trk;

  // Fill buffer
  wire                          fill_valid;
  wire                          fill_failed;
  wire                          fill_merged;
  wire [   `THB_META_CODES-1:0] fill_known;
  wire [             TRK_W-1:0] fill_trk;
  wire                          fill_accept;
  wire                          fill_release;

  // Write-backs
  wire                          push_valid;
  wire [            LINE_W-1:0] push_line;
  wire [       `THB_BEAT_W-1:0] push_data;
  wire [     `THB_POISON_W-1:0] push_poison;
  wire                          push_maint;
  wire [                   2:0] queue_free;
  wire [                   3:0] pend_free;
  wire [           PENDING-1:0] pend_valid;
  wire [    PENDING*LINE_W-1:0] pend_line_flat;
  wire                          maint_busy;
  wire                          maint_err;

  // Data stage
  wire                          d_valid;
  wire [   `THB_META_ACT_W-1:0] d_action;
  wire                          d_evict;
  wire                          d_maint;
  wire [             SET_W+1:0] d_row;
  wire [            LINE_W-1:0] d_line;
  wire [            LINE_W-1:0] d_victim_line;
  wire [`THB_META_NIBBLE_W-1:0] d_nibble;
  wire [      `THB_ZCODE_W-1:0] d_value;
  wire [   `THB_META_TAG_W-1:0] d_req_tag;
  wire [                   2:0] resp_free;

  // Events
  wire                          tag_evt_valid;
  wire [             EVT_W-1:0] tag_evt_data;
  wire                          data_evt_valid;
  wire [             EVT_W-1:0] data_evt_data;
  wire                          tag_head_valid;
  wire [             EVT_W-1:0] tag_head_data;
  wire                          data_head_valid;
  wire [             EVT_W-1:0] data_head_data;
  wire [                   2:0] tag_evt_count;
  wire [                   2:0] data_evt_count;
  wire                          tag_evt_ready;
  wire                          data_evt_ready;

  // ===========================================================================
  // Surface table and lookup
  // ===========================================================================

  thb_meta_surf #(
      .SLICE_ID(SLICE_ID),
      .SURFACES(SURFACES),
      .INDEX_W (SURF_INDEX_W)
  ) u_surf (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_surf_wr_valid (s_surf_wr_valid),
      .s_surf_wr_index (s_surf_wr_index),
      .s_surf_wr_data  (s_surf_wr_data),
      .s_look_valid    (s_look_valid),
      .s_look_addr     (s_look_addr),
      .m_look_valid    (m_look_valid),
      .m_look_managed  (m_look_managed),
      .m_look_compress (m_look_compress),
      .m_look_surface  (m_look_surface),
      .m_look_format   (m_look_format),
      .m_look_clear    (m_look_clear),
      .m_look_meta_line(m_look_meta_line),
      .m_look_nibble   (m_look_nibble)
  );

  // ===========================================================================
  // Tag pipeline
  // ===========================================================================

  thb_meta_pipe #(
      .SET_W       (SET_W),
      .TRACKERS    (TRACKERS),
      .TRK_W       (TRK_W),
      .WAIT_ENTRIES(WAIT_ENTRIES)
  ) u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_code_valid   (s_code_valid),
      .s_code_ready   (s_code_ready),
      .s_code_op      (s_code_op),
      .s_code_line    (s_code_line),
      .s_code_nibble  (s_code_nibble),
      .s_code_value   (s_code_value),
      .s_code_tag     (s_code_tag),
      .s_maint_valid  (s_maint_valid),
      .s_maint_ready  (s_maint_ready),
      .s_maint_op     (s_maint_op),
      .m_maint_done   (m_maint_done),
      .init_done      (init_done),
      .trk_active     (trk_active),
      .trk_line_flat  (trk_line_flat),
      .trk_way_flat   (trk_way_flat),
      .trk_free_count (trk_free_count),
      .wait_free_count(wait_free_count),
      .alloc_valid    (alloc_valid),
      .alloc_line     (alloc_line),
      .alloc_way      (alloc_way),
      .append_valid   (append_valid),
      .append_trk     (append_trk),
      .append_op      (append_op),
      .append_nibble  (append_nibble),
      .append_value   (append_value),
      .append_tag     (append_tag),
      .busy_a_valid   (busy_a_valid),
      .busy_a_set     (busy_a_set),
      .busy_b_valid   (busy_b_valid),
      .busy_b_set     (busy_b_set),
      .replay_valid   (replay_valid),
      .replay_failed  (replay_failed),
      .replay_lost    (replay_lost),
      .replay_trk     (replay_trk),
      .replay_op      (replay_op),
      .replay_nibble  (replay_nibble),
      .replay_value   (replay_value),
      .replay_tag     (replay_tag),
      .replay_grant   (replay_grant),
      .fill_grant     (fill_grant),
      .fill_grant_trk (fill_grant_trk),
      .known_trk      (known_trk),
      .known_nibble   (known_nibble),
      .known_bit      (known_bit),
      .fill_valid     (fill_valid),
      .fill_trk       (fill_trk),
      .fill_release   (fill_release),
      .fill_err       (fill_failed),
      .fill_merged    (fill_merged),
      .resp_free      (resp_free),
      .queue_free     (queue_free),
      .pend_free      (pend_free),
      .tag_evt_free   (3'd4 - tag_evt_count),
      .data_evt_free  (3'd4 - data_evt_count),
      .maint_busy     (maint_busy),
      .lost_accept    (lost_accept),
      .maint_lost     (maint_lost),
      .d_valid        (d_valid),
      .d_action       (d_action),
      .d_evict        (d_evict),
      .d_maint        (d_maint),
      .d_row          (d_row),
      .d_line         (d_line),
      .d_victim_line  (d_victim_line),
      .d_nibble       (d_nibble),
      .d_value        (d_value),
      .d_req_tag      (d_req_tag),
      .tag_evt_valid  (tag_evt_valid),
      .tag_evt_data   (tag_evt_data)
  );

  // ===========================================================================
  // Miss trackers
  // ===========================================================================

  thb_meta_trk #(
      .SET_W       (SET_W),
      .TRACKERS    (TRACKERS),
      .TRK_W       (TRK_W),
      .WAIT_ENTRIES(WAIT_ENTRIES),
      .PENDING     (PENDING)
  ) u_trk (
      .clk            (clk),
      .rst_n          (rst_n),
      .trk_active     (trk_active),
      .trk_line_flat  (trk_line_flat),
      .trk_way_flat   (trk_way_flat),
      .trk_free_count (trk_free_count),
      .wait_free_count(wait_free_count),
      .alloc_valid    (alloc_valid),
      .alloc_line     (alloc_line),
      .alloc_way      (alloc_way),
      .append_valid   (append_valid),
      .append_trk     (append_trk),
      .append_op      (append_op),
      .append_nibble  (append_nibble),
      .append_value   (append_value),
      .append_tag     (append_tag),
      .busy_a_valid   (busy_a_valid),
      .busy_a_set     (busy_a_set),
      .busy_b_valid   (busy_b_valid),
      .busy_b_set     (busy_b_set),
      .replay_valid   (replay_valid),
      .replay_failed  (replay_failed),
      .replay_lost    (replay_lost),
      .replay_trk     (replay_trk),
      .replay_op      (replay_op),
      .replay_nibble  (replay_nibble),
      .replay_value   (replay_value),
      .replay_tag     (replay_tag),
      .replay_grant   (replay_grant),
      .fill_accept    (fill_accept),
      .fill_accept_trk(s_fill_tag),
      .fill_grant     (fill_grant),
      .fill_grant_trk (fill_grant_trk),
      .fill_err       (fill_failed),
      .fill_merged    (fill_merged),
      .fill_known     (fill_known),
      .known_trk      (known_trk),
      .known_nibble   (known_nibble),
      .known_bit      (known_bit),
      .pend_valid     (pend_valid),
      .pend_line_flat (pend_line_flat),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_addr      (m_rd_addr),
      .m_rd_tag       (m_rd_tag),
      .m_lost_valid   (m_lost_valid),
      .m_lost_ready   (m_lost_ready),
      .m_lost_line    (m_lost_line),
      .lost_accept    (lost_accept)
  );

  // ===========================================================================
  // Data array
  // ===========================================================================

  thb_meta_data #(
      .SET_W(SET_W),
      .TRK_W(TRK_W)
  ) u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .d_valid       (d_valid),
      .d_action      (d_action),
      .d_evict       (d_evict),
      .d_maint       (d_maint),
      .d_row         (d_row),
      .d_line        (d_line),
      .d_victim_line (d_victim_line),
      .d_nibble      (d_nibble),
      .d_value       (d_value),
      .d_req_tag     (d_req_tag),
      .s_fill_valid  (s_fill_valid),
      .s_fill_ready  (s_fill_ready),
      .s_fill_data   (s_fill_data),
      .s_fill_tag    (s_fill_tag),
      .s_fill_err    (s_fill_err),
      .s_fill_poison (s_fill_poison),
      .fill_known    (fill_known),
      .fill_valid    (fill_valid),
      .fill_failed   (fill_failed),
      .fill_trk      (fill_trk),
      .fill_accept   (fill_accept),
      .fill_release  (fill_release),
      .m_code_valid  (m_code_valid),
      .m_code_ready  (m_code_ready),
      .m_code_tag    (m_code_tag),
      .m_code_value  (m_code_value),
      .m_code_err    (m_code_err),
      .resp_free     (resp_free),
      .push_valid    (push_valid),
      .push_line     (push_line),
      .push_data     (push_data),
      .push_poison   (push_poison),
      .push_maint    (push_maint),
      .data_evt_valid(data_evt_valid),
      .data_evt_data (data_evt_data)
  );

  // ===========================================================================
  // Write-backs
  // ===========================================================================

  thb_meta_wb #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .PENDING    (PENDING)
  ) u_wb (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (push_valid),
      .push_line      (push_line),
      .push_data      (push_data),
      .push_poison    (push_poison),
      .push_maint     (push_maint),
      .queue_free     (queue_free),
      .pend_free      (pend_free),
      .pend_valid     (pend_valid),
      .pend_line_flat (pend_line_flat),
      .maint_busy     (maint_busy),
      .maint_start    (s_maint_valid && s_maint_ready),
      .maint_err      (maint_err),
      .m_wb_valid     (m_wb_valid),
      .m_wb_ready     (m_wb_ready),
      .m_wb_addr      (m_wb_addr),
      .m_wb_data      (m_wb_data),
      .m_wb_poison    (m_wb_poison),
      .s_wb_done_valid(s_wb_done_valid),
      .s_wb_done_addr (s_wb_done_addr),
      .s_wb_done_err  (s_wb_done_err)
  );

  // ===========================================================================
  // Error events
  // ===========================================================================

  // Tag events leave at decide and data events one cycle later, so two can
  // meet. Each kind has its own queue and the data queue goes first.
  thb_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(EVT_DEPTH)
  ) u_tag_evt (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tag_evt_valid),
      .s_ready(tag_evt_ready),
      .s_data (tag_evt_data),
      .m_valid(tag_head_valid),
      .m_ready(!data_head_valid),
      .m_data (tag_head_data),
      .count  (tag_evt_count)
  );

  thb_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(EVT_DEPTH)
  ) u_data_evt (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(data_evt_valid),
      .s_ready(data_evt_ready),
      .s_data (data_evt_data),
      .m_valid(data_head_valid),
      .m_ready(1'b1),
      .m_data (data_head_data),
      .count  (data_evt_count)
  );

  assign m_maint_err = m_maint_done && (maint_err || maint_lost);

  assign m_evt_valid = data_head_valid || tag_head_valid;
  assign m_evt_data  = data_head_valid ? data_head_data : tag_head_data;

  wire unused_ok;
  assign unused_ok = &{1'b0, tag_evt_ready, data_evt_ready};

endmodule
