// =============================================================================
// thb_rr_arb_formal.sv
// Formal harness for thb_rr_arb
// =============================================================================

module thb_rr_arb_formal #(
    parameter N       = 4,
    parameter INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire         advance
);

  localparam WAIT_W = $clog2(N + 1);

  wire [      N-1:0] grant;
  wire [INDEX_W-1:0] grant_index;
  wire               grant_valid;

  thb_rr_arb #(
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // ===========================================================================
  // Arbitration rounds waited
  // ===========================================================================

  // A round is a cycle with advance and a grant. The count of a requester
  // restarts when it drops its request or is granted with advance.
  reg started_reg = 1'b0;
  reg [N*WAIT_W-1:0] wait_reg;

  integer i;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n || !req[i] || (grant[i] && advance)) begin
        wait_reg[i*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
      end else if (advance && grant_valid && (wait_reg[i*WAIT_W+:WAIT_W] != N)) begin
        wait_reg[i*WAIT_W+:WAIT_W] <= wait_reg[i*WAIT_W+:WAIT_W] + 1'b1;
      end
    end
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : gen_requester
      always @(*) begin
        if (started_reg && rst_n) begin
          assert (!grant[g] || req[g]);
          assert (grant[g] == (grant_valid && (grant_index == g)));

          // Granted by its Nth round at the latest
          assert (!req[g] || (wait_reg[g*WAIT_W+:WAIT_W] < N - 1) || grant[g]);
          assert (wait_reg[g*WAIT_W+:WAIT_W] < N);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (started_reg && rst_n) begin
      a_grant_onehot : assert ((grant & (grant - 1'b1)) == {N{1'b0}});
      a_grant_valid : assert (grant_valid == (req != {N{1'b0}}));
    end
  end

endmodule
