// =============================================================================
// thb_meta_wb.v
// Metadata write-back queue and in-flight line table
// =============================================================================

`include "thb_defs.vh"

module thb_meta_wb #(
    parameter QUEUE_DEPTH = 4,
    parameter PENDING     = 8
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // Lines from the data stage
    input  wire                               push_valid,
    input  wire [            `THB_ADDR_W-7:0] push_line,
    input  wire [            `THB_BEAT_W-1:0] push_data,
    input  wire [          `THB_POISON_W-1:0] push_poison,
    input  wire                               push_maint,
    output wire [      $clog2(QUEUE_DEPTH):0] queue_free,
    output wire [          $clog2(PENDING):0] pend_free,
    // Lines still in flight
    output wire [                PENDING-1:0] pend_valid,
    output wire [PENDING*(`THB_ADDR_W-6)-1:0] pend_line_flat,
    output wire                               maint_busy,
    input  wire                               maint_start,
    output wire                               maint_err,
    // Write-back port
    output wire                               m_wb_valid,
    input  wire                               m_wb_ready,
    output wire [            `THB_ADDR_W-1:0] m_wb_addr,
    output wire [            `THB_BEAT_W-1:0] m_wb_data,
    output wire [          `THB_POISON_W-1:0] m_wb_poison,
    input  wire                               s_wb_done_valid,
    input  wire [            `THB_ADDR_W-1:0] s_wb_done_addr,
    input  wire                               s_wb_done_err
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam LINE_W = `THB_ADDR_W - 6;
  localparam BEAT_W = `THB_BEAT_W;
  localparam POISON_W = `THB_POISON_W;
  localparam QUEUE_W = LINE_W + BEAT_W + POISON_W;
  localparam QCOUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam PEND_W = $clog2(PENDING);

  localparam integer QUEUE_VALUE = QUEUE_DEPTH;
  localparam [QCOUNT_W-1:0] QUEUE_FULL = QUEUE_VALUE[QCOUNT_W-1:0];
  localparam integer PEND_VALUE = PENDING;
  localparam [PEND_W:0] PEND_ALL = PEND_VALUE[PEND_W:0];

  // ===========================================================================
  // Declarations
  // ===========================================================================

  integer                index;

  reg     [ PENDING-1:0] pend_valid_reg;
  reg     [ PENDING-1:0] pend_maint_reg;
  reg     [  LINE_W-1:0] pend_line_reg  [0:PENDING-1];
  reg     [    PEND_W:0] pend_free_reg;
  reg                    maint_err_reg;

  wire    [ PENDING-1:0] done_match;
  wire    [  PEND_W-1:0] done_slot;
  wire                   done_found;
  wire    [  PEND_W-1:0] free_slot;
  wire                   free_found;
  wire                   queue_ready;
  wire    [QCOUNT_W-1:0] queue_count;
  wire    [ QUEUE_W-1:0] queue_head;
  wire    [  LINE_W-1:0] head_line;

  // ===========================================================================
  // Queue
  // ===========================================================================

  thb_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid),
      .s_ready(queue_ready),
      .s_data ({push_line, push_poison, push_data}),
      .m_valid(m_wb_valid),
      .m_ready(m_wb_ready),
      .m_data (queue_head),
      .count  (queue_count)
  );

  assign {head_line, m_wb_poison, m_wb_data} = queue_head;
  assign m_wb_addr = {head_line, 6'd0};
  assign queue_free = QUEUE_FULL - queue_count;

  // ===========================================================================
  // In-flight table
  // ===========================================================================

  // A line enters at the push and leaves at its write response. Two entries
  // of one line are alike, so a response frees the lowest one.
  genvar slot;
  generate
    for (slot = 0; slot < PENDING; slot = slot + 1) begin : gen_slot
      assign done_match[slot] = pend_valid_reg[slot] &&
          (pend_line_reg[slot] == s_wb_done_addr[`THB_ADDR_W-1:6]);
      assign pend_line_flat[slot*LINE_W+:LINE_W] = pend_line_reg[slot];
    end
  endgenerate

  thb_prio_enc #(
      .N(PENDING)
  ) u_done (
      .in   (done_match),
      .index(done_slot),
      .found(done_found)
  );

  thb_prio_enc #(
      .N(PENDING)
  ) u_free (
      .in   (~pend_valid_reg),
      .index(free_slot),
      .found(free_found)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= {PENDING{1'b0}};
      pend_maint_reg <= {PENDING{1'b0}};
      pend_free_reg  <= PEND_ALL;
      for (index = 0; index < PENDING; index = index + 1) begin
        pend_line_reg[index] <= {LINE_W{1'b0}};
      end
    end else begin
      if (s_wb_done_valid && done_found) begin
        pend_valid_reg[done_slot] <= 1'b0;
        pend_maint_reg[done_slot] <= 1'b0;
      end
      if (push_valid && free_found) begin
        pend_valid_reg[free_slot] <= 1'b1;
        pend_maint_reg[free_slot] <= push_maint;
        pend_line_reg[free_slot]  <= push_line;
      end
      pend_free_reg <= pend_free_reg - {{PEND_W{1'b0}}, push_valid && free_found} +
          {{PEND_W{1'b0}}, s_wb_done_valid && done_found};
    end
  end

  assign pend_valid = pend_valid_reg;
  assign pend_free  = pend_free_reg;
  assign maint_busy = |pend_maint_reg;

  // Failed write-back of the maintenance walk
  always @(posedge clk) begin
    if (!rst_n) begin
      maint_err_reg <= 1'b0;
    end else if (maint_start) begin
      maint_err_reg <= 1'b0;
    end else if (s_wb_done_valid && done_found && pend_maint_reg[done_slot] && s_wb_done_err) begin
      maint_err_reg <= 1'b1;
    end
  end

  assign maint_err = maint_err_reg;

  wire unused_ok;
  assign unused_ok = &{1'b0, queue_ready, s_wb_done_addr[5:0]};

endmodule
