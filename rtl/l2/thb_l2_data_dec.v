// =============================================================================
// thb_l2_data_dec.v
// SECDED check and correction of one data row
// =============================================================================

module thb_l2_data_dec #(
    parameter WORDS   = 8,
    parameter WORD_W  = 64,
    parameter CHECK_W = 8,
    parameter CODED_W = WORD_W + CHECK_W
) (
    input  wire [WORDS*CODED_W-1:0] coded,
    output wire [ WORDS*WORD_W-1:0] data,
    output wire [        WORDS-1:0] err_single,
    output wire [        WORDS-1:0] err_double
);

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_word
      wire [CODED_W-1:0] coded_word;
      // Corrected check bits and the syndrome are not needed, because a write
      // back re-encodes the corrected data.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CHECK_W-1:0] check_out;
      wire [CHECK_W-1:0] syndrome;
      /* verilator lint_on UNUSEDSIGNAL */

      assign coded_word = coded[word*CODED_W+:CODED_W];

      thb_secded_dec #(
          .DATA_W (WORD_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (coded_word[WORD_W-1:0]),
          .check     (coded_word[CODED_W-1:WORD_W]),
          .data_out  (data[word*WORD_W+:WORD_W]),
          .check_out (check_out),
          .syndrome  (syndrome),
          .err_single(err_single[word]),
          .err_double(err_double[word])
      );
    end
  endgenerate

endmodule
