// =============================================================================
// thb_l1_park.v
// L1 release park entry
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_park (
    input  wire                      clk,
    input  wire                      rst_n,
    // Issue
    input  wire                      issue_free,
    output wire                      issue,
    output wire [     `THB_CR_W-1:0] req,
    output wire                      valid,
    // Decide stage
    input  wire                      replay,
    input  wire                      take,
    input  wire                      leave,
    input  wire [     `THB_CR_W-1:0] d_req,
    // Line compare in S2
    input  wire [`THB_L1_LINE_W-1:0] s2_line,
    output wire                      line_s2,
    // Scope unit
    input  wire [    `THB_WAVES-1:0] rel_done_vec
);

  localparam CR_W = `THB_CR_W;
  localparam LINE_W = `THB_L1_LINE_W;
  localparam S_LINE = `THB_CR_ADDR_LSB + `THB_ADDR_LINE_LSB;

  reg             valid_reg;
  reg             busy_reg;
  reg  [CR_W-1:0] req_reg;
  wire            ready;

  // ===========================================================================
  // Entry
  // ===========================================================================

  // A store-release or atomic with release whose drain has not finished
  // leaves the queue for the park entry, so younger requests of other
  // wavefronts keep flowing. It is issued again, ahead of the queue, once the
  // scope unit reports the drain done, and does all of its work then.
  assign ready = valid_reg && !busy_reg && rel_done_vec[req_reg[`THB_CR_WAVE_MSB:`THB_CR_WAVE_LSB]];
  assign issue = issue_free && ready;
  assign valid = valid_reg;
  assign req = req_reg;

  // A replay cancels the parked request if it is still in S1 or S2
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      busy_reg  <= 1'b0;
    end else begin
      if (take) begin
        valid_reg <= 1'b1;
      end else if (leave) begin
        valid_reg <= 1'b0;
      end
      if (replay || leave) begin
        busy_reg <= 1'b0;
      end else if (issue) begin
        busy_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      req_reg <= d_req;
    end
  end

  // ===========================================================================
  // Line compare
  // ===========================================================================

  wire [LINE_W-1:0] park_line = req_reg[`THB_CR_ADDR_MSB:S_LINE];
  wire [LINE_W-1:0] d_line = d_req[`THB_CR_ADDR_MSB:S_LINE];

  // Younger requests to the parked line replay, so the cluster's writes to a
  // byte keep their acceptance order. The entry parked in this cycle is
  // compared as well.
  assign line_s2 = (valid_reg && (park_line == s2_line)) || (take && (d_line == s2_line));

endmodule
