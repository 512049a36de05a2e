// =============================================================================
// thb_secded_enc_ideal.v
// Error-free SECDED encoder model for formal proofs
// =============================================================================

module thb_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ DATA_W-1:0] data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [CHECK_W-1:0] check
);

  assign check = {CHECK_W{1'b0}};

endmodule
