// =============================================================================
// thb_rr_arb_chk.sv
// Bound checker for thb_rr_arb
// =============================================================================

module thb_rr_arb_chk #(
    parameter int N       = 4,
    parameter int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] req,
    input logic               advance,
    input logic [      N-1:0] grant,
    input logic [INDEX_W-1:0] grant_index,
    input logic               grant_valid
);

  // ---------------------------------------------------------------------------
  // Grant shape
  // ---------------------------------------------------------------------------

  a_grant_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (req != '0));

  a_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index]);

  // Without advance and with the same requests the grant is held
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rst_n
  ) && !$past(
      advance
  ) && (req == $past(
      req
  ))) |-> (grant == $past(
      grant
  )));

  // ---------------------------------------------------------------------------
  // Fairness
  // ---------------------------------------------------------------------------

  // A waiting requester sees at most N-1 advances for others
  int unsigned wait_count[N];

  genvar i;
  generate
    for (i = 0; i < N; i++) begin : gen_fair
      always @(posedge clk) begin
        if (!rst_n || !req[i] || (grant[i] && advance)) begin
          wait_count[i] <= 0;
        end else if (advance && grant_valid) begin
          wait_count[i] <= wait_count[i] + 1;
        end
      end

      a_bounded_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
          (req[i] && (int'(wait_count[i]) >= N - 1)) |-> grant[i]);
    end
  endgenerate

endmodule

bind thb_rr_arb thb_rr_arb_chk #(
    .N      (N),
    .INDEX_W(INDEX_W)
) u_thb_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);
