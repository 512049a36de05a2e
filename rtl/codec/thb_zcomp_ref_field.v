// =============================================================================
// thb_zcomp_ref_field.v
// Reference value to stored field
// =============================================================================

module thb_zcomp_ref_field #(
    parameter VAL_W   = 24,
    parameter FIELD_W = 21
) (
    input  wire [  VAL_W-1:0] value,
    input  wire               implied_ones,
    output wire [FIELD_W-1:0] field,
    output wire               fits
);

  generate
    if (FIELD_W > VAL_W) begin : g_wide
      wire unused_implied = implied_ones;
      assign field = {{(FIELD_W - VAL_W) {1'b0}}, value};
      assign fits  = 1'b1;
    end else if (FIELD_W == VAL_W) begin : g_exact
      wire unused_implied = implied_ones;
      assign field = value;
      assign fits  = 1'b1;
    end else begin : g_narrow
      // Bits above the field are implied ones for D24 only
      assign field = value[FIELD_W-1:0];
      assign fits  = ~implied_ones | (&value[VAL_W-1:FIELD_W]);
    end
  endgenerate

endmodule
