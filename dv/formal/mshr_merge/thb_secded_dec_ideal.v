// =============================================================================
// thb_secded_dec_ideal.v
// Error-free SECDED decoder model for formal proofs
// =============================================================================

module thb_secded_dec #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data,
    input  wire [CHECK_W-1:0] check,
    output wire [ DATA_W-1:0] data_out,
    output wire [CHECK_W-1:0] check_out,
    output wire [CHECK_W-1:0] syndrome,
    output wire               err_single,
    output wire               err_double
);

  assign data_out   = data;
  assign check_out  = check;
  assign syndrome   = {CHECK_W{1'b0}};
  assign err_single = 1'b0;
  assign err_double = 1'b0;

endmodule
