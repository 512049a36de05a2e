// =============================================================================
// thb_secded_columns.vh
// Hsiao SECDED data columns, shared by encoder and decoder
// =============================================================================

// Data bit i takes the i-th odd-weight next_column of weight three or more, in order
// of weight and then of value. Check bit j has the weight-one next_column (1 << j).
function [DATA_W*CHECK_W-1:0] secded_data_columns;
  input integer unused;
  integer weight;
  integer value;
  integer bit_index;
  integer ones;
  integer next_column;
  begin
    secded_data_columns = {DATA_W * CHECK_W{1'b0}};
    next_column = 0;
    for (weight = 3; weight <= CHECK_W; weight = weight + 2) begin
      for (value = 0; value < (1 << CHECK_W); value = value + 1) begin
        ones = 0;
        for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin
          ones = ones + ((value >> bit_index) & 1);
        end
        if ((ones == weight) && (next_column < DATA_W)) begin
          secded_data_columns[next_column*CHECK_W+:CHECK_W] = value[CHECK_W-1:0];
          next_column = next_column + 1;
        end
      end
    end
  end
endfunction
