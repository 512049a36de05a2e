// =============================================================================
// thb_parity.v
// Even parity bit
// =============================================================================

module thb_parity #(
    parameter WIDTH = 8
) (
    input  wire [WIDTH-1:0] data,
    output wire             parity
);

  assign parity = ^data;

endmodule
