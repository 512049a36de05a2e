// =============================================================================
// thb_xbar_alloc.v
// Separable slice-to-cluster allocator with packet hold
// =============================================================================

`include "thb_defs.vh"

module thb_xbar_alloc #(
    parameter CLUSTERS = `THB_NUM_CLUSTERS,
    parameter SLICES   = `THB_NUM_SLICES,
    parameter SLICE_W  = `THB_SLICE_W
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [SLICES*CLUSTERS-1:0] head_valid,
    input  wire [SLICES*CLUSTERS-1:0] head_last,
    input  wire [       CLUSTERS-1:0] room,
    output wire [SLICES*CLUSTERS-1:0] match
);

  localparam PAIRS = SLICES * CLUSTERS;

  // Cluster held by a packet in progress, and the slice that holds it
  reg  [        CLUSTERS-1:0] locked_reg;
  reg  [CLUSTERS*SLICE_W-1:0] owner_reg;
  reg  [        CLUSTERS-1:0] locked_next;
  reg  [CLUSTERS*SLICE_W-1:0] owner_next;

  wire [           PAIRS-1:0] request;
  wire [           PAIRS-1:0] offer;
  wire [        CLUSTERS-1:0] taken;

  // ===========================================================================
  // Requests
  // ===========================================================================

  // A slice whose held packet can move this cycle asks for nothing else, so
  // no cluster wastes its grant on it. A held packet that cannot move frees
  // the slice to serve other clusters.
  genvar s;
  genvar c;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : gen_request_slice
      wire [CLUSTERS-1:0] owned;
      wire [CLUSTERS-1:0] ready_pair;
      wire                busy;

      for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_request_cluster
        assign owned[c] = locked_reg[c] && (owner_reg[c*SLICE_W+:SLICE_W] == s);
        assign ready_pair[c] = head_valid[s*CLUSTERS+c] && room[c];
        assign request[s*CLUSTERS+c] = ready_pair[c] && (locked_reg[c] ? owned[c] : !busy);
      end

      assign busy = |(owned & ready_pair);
    end
  endgenerate

  // ===========================================================================
  // Grant, one slice per cluster
  // ===========================================================================

  // The pointer moves only when the slice takes the offer, which spreads the
  // pointers apart under load.
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_grant
      wire [SLICES-1:0] column;
      wire [SLICES-1:0] chosen;
      wire [SLICES-1:0] taken_column;

      for (s = 0; s < SLICES; s = s + 1) begin : gen_column
        assign column[s] = request[s*CLUSTERS+c];
        assign offer[s*CLUSTERS+c] = chosen[s];
        assign taken_column[s] = match[s*CLUSTERS+c];
      end

      /* verilator lint_off PINCONNECTEMPTY */
      // The index and valid outputs are not needed beside the one-hot grant
      thb_rr_arb #(
          .N(SLICES)
      ) u_grant_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (column),
          .advance    (taken[c]),
          .grant      (chosen),
          .grant_index(),
          .grant_valid()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign taken[c] = |taken_column;
    end
  endgenerate

  // ===========================================================================
  // Accept, one cluster per slice
  // ===========================================================================

  // A slice finishes the packets it has started before opening new ones
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : gen_accept
      wire [CLUSTERS-1:0] row;
      wire [CLUSTERS-1:0] held;
      wire [CLUSTERS-1:0] candidates;
      wire [CLUSTERS-1:0] accepted;
      wire                accept_valid;

      assign row        = offer[s*CLUSTERS+:CLUSTERS];
      assign held       = row & locked_reg;
      assign candidates = (held != {CLUSTERS{1'b0}}) ? held : row;

      /* verilator lint_off PINCONNECTEMPTY */
      thb_rr_arb #(
          .N(CLUSTERS)
      ) u_accept_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (candidates),
          .advance    (accept_valid),
          .grant      (accepted),
          .grant_index(),
          .grant_valid(accept_valid)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign match[s*CLUSTERS+:CLUSTERS] = accepted;
    end
  endgenerate

  // ===========================================================================
  // Packet hold
  // ===========================================================================

  integer i;
  integer j;

  always @(*) begin
    locked_next = locked_reg;
    owner_next  = owner_reg;
    for (i = 0; i < CLUSTERS; i = i + 1) begin
      for (j = 0; j < SLICES; j = j + 1) begin
        if (match[j*CLUSTERS+i]) begin
          locked_next[i]                 = !head_last[j*CLUSTERS+i];
          owner_next[i*SLICE_W+:SLICE_W] = j[SLICE_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= {CLUSTERS{1'b0}};
      owner_reg  <= {(CLUSTERS * SLICE_W) {1'b0}};
    end else begin
      locked_reg <= locked_next;
      owner_reg  <= owner_next;
    end
  end

endmodule
