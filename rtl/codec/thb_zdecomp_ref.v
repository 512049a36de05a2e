// =============================================================================
// thb_zdecomp_ref.v
// Stored reference field to depth value
// =============================================================================

module thb_zdecomp_ref #(
    parameter FIELD_W = 24
) (
    input  wire [FIELD_W-1:0] field,
    input  wire               narrow,
    output wire [       23:0] value,
    output wire               bad
);

  localparam VALUE_W = 24;
  localparam NARROW_W = 16;

  wire [VALUE_W-1:0] wide_value;

  generate
    if (FIELD_W < VALUE_W) begin : g_implied
      assign wide_value = {{(VALUE_W - FIELD_W) {1'b1}}, field};
    end else begin : g_exact
      assign wide_value = field[VALUE_W-1:0];
    end
  endgenerate

  // D16 fields are wider than the value, so their upper bits must be zero
  assign value = narrow ? {{(VALUE_W - NARROW_W) {1'b0}}, field[NARROW_W-1:0]} : wide_value;
  assign bad   = narrow & (|field[FIELD_W-1:NARROW_W]);

endmodule
