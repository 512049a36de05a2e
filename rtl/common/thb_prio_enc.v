// -----------------------------------------------------------------------------
// thb_prio_enc.v
// Lowest-set-bit priority encoder
// -----------------------------------------------------------------------------

module thb_prio_enc #(
    parameter N       = 8,
    parameter INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  wire [      N-1:0] in,
    output reg  [INDEX_W-1:0] index,
    output reg                found
);

  integer i;

  // Scan from the top so the lowest set bit wins
  always @(*) begin
    index = {INDEX_W{1'b0}};
    found = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (in[i]) begin
        index = i[INDEX_W-1:0];
        found = 1'b1;
      end
    end
  end

endmodule
