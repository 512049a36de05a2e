// =============================================================================
// thb_l1_events.v
// L1 parity error events
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_events (
    input  wire                      clk,
    input  wire                      rst_n,
    // Decide stage
    input  wire                      err_inval,
    input  wire                      tag_err,
    input  wire                      data_err,
    input  wire [`THB_L1_LINE_W-1:0] line,
    input  wire [  `THB_L1_WAYS-1:0] tag_err_ways,
    input  wire [  `THB_L1_WAYS-1:0] hit_ways,
    output wire                      pending,
    // Events
    output reg                       m_evt_valid,
    output reg  [    `THB_EVT_W-1:0] m_evt_data
);

  localparam EVT_W = `THB_EVT_W;

  reg              pending_reg;
  reg  [EVT_W-1:0] pending_data_reg;
  reg  [EVT_W-1:0] tag_event;
  reg  [EVT_W-1:0] data_event;
  wire             both_err;

  // ===========================================================================
  // Event fields
  // ===========================================================================

  always @(*) begin
    tag_event = {EVT_W{1'b0}};
    tag_event[`THB_EVT_SEV] = `THB_EVT_SEV_CORRECTED;
    tag_event[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = `THB_EVT_L1_TAG;
    tag_event[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = {line, 7'd0};
    tag_event[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = tag_err_ways;
    data_event = tag_event;
    data_event[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = `THB_EVT_L1_DATA;
    data_event[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = hit_ways;
  end

  // ===========================================================================
  // Event register
  // ===========================================================================

  // A data error found beside a tag error is reported in the next cycle. The
  // decide stage holds back further errors while it waits.
  assign both_err = err_inval && tag_err && data_err;
  assign pending  = pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_evt_valid <= 1'b0;
      pending_reg <= 1'b0;
    end else begin
      m_evt_valid <= err_inval || pending_reg;
      pending_reg <= both_err;
    end
  end

  always @(posedge clk) begin
    if (err_inval) begin
      m_evt_data <= tag_err ? tag_event : data_event;
    end else if (pending_reg) begin
      m_evt_data <= pending_data_reg;
    end
    if (both_err) begin
      pending_data_reg <= data_event;
    end
  end

endmodule
