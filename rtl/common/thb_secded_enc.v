// =============================================================================
// thb_secded_enc.v
// Hsiao SECDED check-bit encoder
// =============================================================================

module thb_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  `include "common/thb_secded_columns.vh"

  // Odd-weight columns of weight three or more available to data bits
  localparam COLUMN_CAPACITY = (1 << (CHECK_W - 1)) - CHECK_W;
  localparam [DATA_W*CHECK_W-1:0] DATA_COLUMNS = secded_data_columns(0);

  // Elaboration stops on a missing module when CHECK_W is too small, because
  // Verilog-2005 has no elaboration-time error task.
  generate
    if ((CHECK_W < 4) || (DATA_W > COLUMN_CAPACITY)) begin : gen_check_w_too_small
      thb_secded_error_check_w_too_small u_error ();
    end
  endgenerate

  // Check bits
  genvar row;
  genvar column;
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : gen_row
      wire [DATA_W-1:0] row_mask;
      for (column = 0; column < DATA_W; column = column + 1) begin : gen_column
        assign row_mask[column] = DATA_COLUMNS[column*CHECK_W+row];
      end
      assign check[row] = ^(data & row_mask);
    end
  endgenerate

endmodule
