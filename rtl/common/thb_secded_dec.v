// =============================================================================
// thb_secded_dec.v
// Hsiao SECDED decoder and corrector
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

  `include "common/thb_secded_columns.vh"

  localparam [DATA_W*CHECK_W-1:0] DATA_COLUMNS = secded_data_columns(0);

  wire [CHECK_W-1:0] recomputed;
  wire [ DATA_W-1:0] data_flip;
  wire [CHECK_W-1:0] check_flip;
  wire               matched;

  // Syndrome
  thb_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (data),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ check;

  // Column match
  genvar index;
  generate
    for (index = 0; index < DATA_W; index = index + 1) begin : gen_data_flip
      assign data_flip[index] = (syndrome == DATA_COLUMNS[index*CHECK_W+:CHECK_W]);
    end
    for (index = 0; index < CHECK_W; index = index + 1) begin : gen_check_flip
      assign check_flip[index] = (syndrome == ({{(CHECK_W - 1) {1'b0}}, 1'b1} << index));
    end
  endgenerate

  // Correction and flags
  assign matched = (|data_flip) || (|check_flip);
  assign data_out = data ^ data_flip;
  assign check_out = check ^ check_flip;
  assign err_single = matched;
  assign err_double = (syndrome != {CHECK_W{1'b0}}) && !matched;

endmodule
