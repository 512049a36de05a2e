// =============================================================================
// thb_l1_evq.v
// L1 error record merge and fatal state
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_evq (
    input  wire                  clk,
    input  wire                  rst_n,
    // Parity records of the decide stage
    input  wire                  pipe_evt_valid,
    input  wire [`THB_EVT_W-1:0] pipe_evt_data,
    // Merged-request RAM records
    input  wire                  mshr_evt_valid,
    output wire                  mshr_evt_ready,
    input  wire [`THB_EVT_W-1:0] mshr_evt_data,
    input  wire                  mshr_fatal,
    // WCB data RAM records
    input  wire                  wcb_evt_valid,
    input  wire [`THB_EVT_W-1:0] wcb_evt_data,
    output wire                  wcb_evt_hold,
    // Scope acquire RAM records
    input  wire                  scope_evt_valid,
    input  wire [`THB_EVT_W-1:0] scope_evt_data,
    output wire                  scope_evt_room,
    // Merged records and state
    output reg                   m_evt_valid,
    output reg  [`THB_EVT_W-1:0] m_evt_data,
    output wire                  fatal
);

  localparam EVT_W = `THB_EVT_W;
  localparam SOURCES = 3;
  localparam SMALL_DEPTH = 2;
  localparam WCB_DEPTH = 8;
  localparam WCB_COUNT_W = 4;

  // A WCB read becomes a record two cycles later, and reads can come every
  // cycle, so the WCB stops reading while fewer than four places are free.
  localparam [WCB_COUNT_W-1:0] WCB_HOLD_COUNT = 4'd4;

  // ===========================================================================
  // Queues, one a source
  // ===========================================================================

  wire [    SOURCES-1:0] queue_valid;
  wire [    SOURCES-1:0] queue_pop;
  wire [      EVT_W-1:0] queue_data  [0:SOURCES-1];
  // The WCB queue never overflows because of its hold, which the bound
  // checker asserts, so its ready is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   wcb_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   scope_ready;
  wire [WCB_COUNT_W-1:0] wcb_count;

  // Occupancy of the small queues is not used
  /* verilator lint_off PINCONNECTEMPTY */

  thb_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(SMALL_DEPTH)
  ) u_mshr_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(mshr_evt_valid),
      .s_ready(mshr_evt_ready),
      .s_data (mshr_evt_data),
      .m_valid(queue_valid[0]),
      .m_ready(queue_pop[0]),
      .m_data (queue_data[0]),
      .count  ()
  );

  thb_fifo #(
      .WIDTH  (EVT_W),
      .DEPTH  (WCB_DEPTH),
      .COUNT_W(WCB_COUNT_W)
  ) u_wcb_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wcb_evt_valid),
      .s_ready(wcb_ready),
      .s_data (wcb_evt_data),
      .m_valid(queue_valid[1]),
      .m_ready(queue_pop[1]),
      .m_data (queue_data[1]),
      .count  (wcb_count)
  );

  thb_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(SMALL_DEPTH)
  ) u_scope_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(scope_evt_valid),
      .s_ready(scope_ready),
      .s_data (scope_evt_data),
      .m_valid(queue_valid[2]),
      .m_ready(queue_pop[2]),
      .m_data (queue_data[2]),
      .count  ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign wcb_evt_hold   = (wcb_count >= WCB_HOLD_COUNT);
  assign scope_evt_room = scope_ready;

  // ===========================================================================
  // Merge
  // ===========================================================================

  // Parity records of the decide stage go first, because that stage cannot
  // wait. The queues share the other cycles round-robin.
  wire [SOURCES-1:0] grant;
  wire [        1:0] grant_index;
  wire               grant_valid;
  wire               queue_take = grant_valid && !pipe_evt_valid;

  thb_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (queue_valid),
      .advance    (queue_take),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign queue_pop = {SOURCES{queue_take}} & grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_evt_valid <= 1'b0;
    end else begin
      m_evt_valid <= pipe_evt_valid || grant_valid;
    end
  end

  always @(posedge clk) begin
    if (pipe_evt_valid) begin
      m_evt_data <= pipe_evt_data;
    end else if (grant_index == 2'd2) begin
      m_evt_data <= queue_data[2];
    end else if (grant_index == 2'd1) begin
      m_evt_data <= queue_data[1];
    end else begin
      m_evt_data <= queue_data[0];
    end
  end

  // ===========================================================================
  // Fatal state
  // ===========================================================================

  // Held until reset. Every later response of the L1 carries an error.
  reg fatal_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fatal_reg <= 1'b0;
    end else if (mshr_fatal) begin
      fatal_reg <= 1'b1;
    end
  end

  assign fatal = fatal_reg;

endmodule
