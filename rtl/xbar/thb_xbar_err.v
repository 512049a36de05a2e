// =============================================================================
// thb_xbar_err.v
// Crossbar error record merge and fatal state
// =============================================================================

`include "thb_defs.vh"

module thb_xbar_err #(
    parameter SOURCES = 24
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Records of the queue checks, at most one per source a cycle
    input  wire [           SOURCES-1:0] s_evt_valid,
    input  wire [SOURCES*`THB_EVT_W-1:0] s_evt_data,
    // One record a cycle to the RAS unit
    output wire                          m_evt_valid,
    output wire [        `THB_EVT_W-1:0] m_evt_data,
    // Set by the first lost control field, until reset
    output wire                          fatal
);

  localparam EVT_W = `THB_EVT_W;
  localparam SRC_W = `THB_EVT_SRC_W;

  reg     [      SOURCES-1:0] pending_reg;
  reg     [SOURCES*EVT_W-1:0] record_reg;
  reg                         out_valid_reg;
  reg     [        EVT_W-1:0] out_data_reg;
  reg                         fatal_reg;

  wire    [      SOURCES-1:0] grant;
  wire                        grant_valid;
  reg     [      SOURCES-1:0] fatal_in;
  reg     [        EVT_W-1:0] picked;
  integer                     source;

  // ===========================================================================
  // Pending record per source
  // ===========================================================================

  // A source keeps one record until it is sent. Errors are rare, and a second
  // record of a source that is still waiting is dropped, so a burst on one
  // queue logs its first error only.
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {SOURCES{1'b0}};
    end else begin
      pending_reg <= (pending_reg & ~grant) | s_evt_valid;
    end
  end

  always @(posedge clk) begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (s_evt_valid[source] && (!pending_reg[source] || grant[source])) begin
        record_reg[source*EVT_W+:EVT_W] <= s_evt_data[source*EVT_W+:EVT_W];
      end
    end
  end

  // ===========================================================================
  // Output, one record a cycle
  // ===========================================================================

  /* verilator lint_off PINCONNECTEMPTY */
  thb_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pending_reg),
      .advance    (grant_valid),
      .grant      (grant),
      .grant_index(),
      .grant_valid(grant_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(*) begin
    picked = {EVT_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      picked = picked | ({EVT_W{grant[source]}} & record_reg[source*EVT_W+:EVT_W]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_data_reg  <= {EVT_W{1'b0}};
    end else begin
      out_valid_reg <= grant_valid;
      out_data_reg  <= picked;
    end
  end

  assign m_evt_valid = out_valid_reg;
  assign m_evt_data  = out_data_reg;

  // ===========================================================================
  // Fatal state
  // ===========================================================================

  always @(*) begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      fatal_in[source] = s_evt_valid[source] &&
          (s_evt_data[source*EVT_W+`THB_EVT_SRC_LSB+:SRC_W] == `THB_EVT_FATAL);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fatal_reg <= 1'b0;
    end else if (|fatal_in) begin
      fatal_reg <= 1'b1;
    end
  end

  assign fatal = fatal_reg;

endmodule
