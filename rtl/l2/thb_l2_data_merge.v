// =============================================================================
// thb_l2_data_merge.v
// Write-back row for merges and corrections
// =============================================================================

module thb_l2_data_merge #(
    parameter WORDS   = 8,
    parameter WORD_W  = 64,
    parameter CHECK_W = 8,
    parameter CODED_W = WORD_W + CHECK_W,
    parameter BYTE_W  = 8
) (
    input  wire                             rmw,
    input  wire [         WORDS*WORD_W-1:0] read_data,
    input  wire [                WORDS-1:0] read_single,
    input  wire [                WORDS-1:0] read_double,
    input  wire [                WORDS-1:0] cancel,
    input  wire [(WORDS*WORD_W)/BYTE_W-1:0] new_mask,
    input  wire [         WORDS*WORD_W-1:0] new_data,
    input  wire [                WORDS-1:0] new_poison,
    output wire [                WORDS-1:0] write_words,
    output wire [        WORDS*CODED_W-1:0] write_coded
);

  localparam WORD_BYTES = WORD_W / BYTE_W;

  // Two check bits are inverted on a merged word whose old contents could not
  // be corrected, or whose new bytes arrived poisoned. The syndrome then has
  // even weight, so the word keeps reading as uncorrectable instead of
  // carrying silently wrong bytes.
  localparam [CHECK_W-1:0] POISON_FLIP = {{(CHECK_W - 2) {1'b0}}, 2'b11};

  wire [ WORDS*WORD_W-1:0] merged;
  wire [WORDS*CHECK_W-1:0] merged_check;

  // Byte merge
  genvar word;
  genvar byte_index;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_merge
      for (byte_index = 0; byte_index < WORD_BYTES; byte_index = byte_index + 1) begin : gen_byte
        localparam BIT = (word * WORD_BYTES + byte_index) * BYTE_W;
        assign merged[BIT+:BYTE_W] = (rmw && new_mask[word*WORD_BYTES+byte_index]) ?
            new_data[BIT+:BYTE_W] : read_data[BIT+:BYTE_W];
      end
    end
  endgenerate

  thb_l2_data_enc #(
      .WORDS  (WORDS),
      .WORD_W (WORD_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (merged),
      .check(merged_check)
  );

  // Word enables and coded words
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_word
      wire [WORD_BYTES-1:0] word_mask;
      wire                  touched;
      wire                  partial;
      wire                  poison;

      assign word_mask = new_mask[word*WORD_BYTES+:WORD_BYTES];
      assign touched = rmw && (|word_mask);
      assign partial = touched && !(&word_mask);
      assign poison = (partial && read_double[word]) || (touched && new_poison[word]);

      assign write_words[word] = rmw ? (touched || read_single[word]) :
          (read_single[word] && !cancel[word]);
      assign write_coded[word*CODED_W+:CODED_W] = {
        merged_check[word*CHECK_W+:CHECK_W] ^ (poison ? POISON_FLIP : {CHECK_W{1'b0}}),
        merged[word*WORD_W+:WORD_W]
      };
    end
  endgenerate

endmodule
