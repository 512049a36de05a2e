// =============================================================================
// tb_zdecomp_whole.sv
// Depth decompressor testbench with whole-block verdict
// =============================================================================

module tb_zdecomp_whole;

  tb_zdecomp #(.WHOLE_VERDICT(1)) u_test ();

endmodule
