// =============================================================================
// thb_l2_data_bank.v
// One data bank of eight word RAMs
// =============================================================================

module thb_l2_data_bank #(
    parameter ROWS    = 4096,
    parameter ROW_W   = 12,
    parameter WORDS   = 8,
    parameter CODED_W = 72
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     issue_read,
    input  wire [        WORDS-1:0] issue_words,
    input  wire [        ROW_W-1:0] issue_row,
    input  wire [WORDS*CODED_W-1:0] issue_wdata,
    output wire [WORDS*CODED_W-1:0] rdata,
    output wire                     active
);

  reg                     read_reg;
  reg [        WORDS-1:0] write_words_reg;
  reg [        ROW_W-1:0] row_reg;
  reg [WORDS*CODED_W-1:0] wdata_reg;

  assign active = read_reg || (|write_words_reg);

  // Access register
  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg        <= 1'b0;
      write_words_reg <= {WORDS{1'b0}};
    end else begin
      read_reg        <= issue_read;
      write_words_reg <= issue_words;
    end
  end

  always @(posedge clk) begin
    if (issue_read || (|issue_words)) begin
      row_reg <= issue_row;
    end
    if (|issue_words) begin
      wdata_reg <= issue_wdata;
    end
  end

  // Word RAMs, one per 64-bit word so that whole words need no read
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_word
      thb_ram_sp #(
          .WIDTH (CODED_W),
          .DEPTH (ROWS),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (read_reg || write_words_reg[word]),
          .we   (write_words_reg[word]),
          .addr (row_reg),
          .wdata(wdata_reg[word*CODED_W+:CODED_W]),
          .rdata(rdata[word*CODED_W+:CODED_W])
      );
    end
  endgenerate

endmodule
