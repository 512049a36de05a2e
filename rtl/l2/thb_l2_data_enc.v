// =============================================================================
// thb_l2_data_enc.v
// SECDED check bits for one data row
// =============================================================================

module thb_l2_data_enc #(
    parameter WORDS   = 8,
    parameter WORD_W  = 64,
    parameter CHECK_W = 8
) (
    input  wire [ WORDS*WORD_W-1:0] data,
    output wire [WORDS*CHECK_W-1:0] check
);

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_word
      thb_secded_enc #(
          .DATA_W (WORD_W),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data (data[word*WORD_W+:WORD_W]),
          .check(check[word*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

endmodule
