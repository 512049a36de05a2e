// =============================================================================
// thb_rr_arb.v
// Round-robin arbiter with held grant
// =============================================================================

module thb_rr_arb #(
    parameter N       = 4,
    parameter INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] req,
    input  wire               advance,
    output wire [      N-1:0] grant,
    output wire [INDEX_W-1:0] grant_index,
    output wire               grant_valid
);

  // Requesters at or above the pointer have priority
  reg  [      N-1:0] priority_mask_reg;
  wire [      N-1:0] priority_mask_next;
  wire [      N-1:0] masked_req;
  wire [INDEX_W-1:0] masked_index;
  wire               masked_found;
  wire [INDEX_W-1:0] plain_index;
  wire               plain_found;

  assign masked_req = req & priority_mask_reg;

  thb_prio_enc #(
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_masked_enc (
      .in   (masked_req),
      .index(masked_index),
      .found(masked_found)
  );

  thb_prio_enc #(
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_plain_enc (
      .in   (req),
      .index(plain_index),
      .found(plain_found)
  );

  // Grant
  assign grant_valid = plain_found;
  assign grant_index = masked_found ? masked_index : plain_index;

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : gen_grant
      assign grant[g] = grant_valid && (grant_index == g);
    end
  endgenerate

  // Next mask covers the requesters above the granted one
  assign priority_mask_next[0] = 1'b0;
  generate
    for (g = 1; g < N; g = g + 1) begin : gen_mask
      assign priority_mask_next[g] = priority_mask_next[g-1] | grant[g-1];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      priority_mask_reg <= {N{1'b1}};
    end else if (advance && grant_valid) begin
      priority_mask_reg <= priority_mask_next;
    end
  end

endmodule
