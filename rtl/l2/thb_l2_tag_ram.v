// =============================================================================
// thb_l2_tag_ram.v
// L2 tag banks and set-word RAM
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_ram (
    input  wire                                               clk,
    // Read, data in the next cycle
    input  wire                                               rd_en,
    input  wire [                          `THB_L2_SET_W-1:0] rd_set,
    output wire [           `THB_L2_WAYS*`THB_TE_CODED_W-1:0] rd_row,
    output wire [`THB_L2_SETWORD_W+`THB_L2_SETWORD_CHECK-1:0] rd_word,
    // Write
    input  wire [                           `THB_L2_WAYS-1:0] wr_way_en,
    input  wire                                               wr_word_en,
    input  wire [                          `THB_L2_SET_W-1:0] wr_set,
    input  wire [           `THB_L2_WAYS*`THB_TE_CODED_W-1:0] wr_row,
    input  wire [`THB_L2_SETWORD_W+`THB_L2_SETWORD_CHECK-1:0] wr_word
);

  localparam WAYS = `THB_L2_WAYS;
  localparam BANKS = 4;
  localparam ROWS = `THB_L2_SETS / BANKS;
  localparam ROW_W = `THB_L2_SET_W - 2;
  localparam CODED_W = `THB_TE_CODED_W;
  localparam WORD_W = `THB_L2_SETWORD_W + `THB_L2_SETWORD_CHECK;

  function [1:0] bank_of;
    input [`THB_L2_SET_W-1:0] set;
    begin
      bank_of = set[1:0] ^ set[3:2] ^ set[5:4] ^ set[7:6] ^ {1'b0, set[8]};
    end
  endfunction

  wire [                   1:0] rd_bank;
  wire [                   1:0] wr_bank;
  reg  [                   1:0] rd_bank_reg;
  wire [             ROW_W-1:0] rd_row_addr;
  wire [             ROW_W-1:0] wr_row_addr;
  wire [BANKS*WAYS*CODED_W-1:0] bank_rdata;

  assign rd_bank     = bank_of(rd_set);
  assign wr_bank     = bank_of(wr_set);
  assign rd_row_addr = rd_set[`THB_L2_SET_W-1:2];
  assign wr_row_addr = wr_set[`THB_L2_SET_W-1:2];

  always @(posedge clk) begin
    if (rd_en) begin
      rd_bank_reg <= rd_bank;
    end
  end

  // ===========================================================================
  // Banks, one single-port RAM per way
  // ===========================================================================

  // The pipeline never reads a bank in the cycle it writes that bank
  genvar b;
  genvar w;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : gen_bank
      for (w = 0; w < WAYS; w = w + 1) begin : gen_way
        wire write_here;
        wire read_here;

        assign write_here = wr_way_en[w] && (wr_bank == b);
        assign read_here  = rd_en && (rd_bank == b);

        thb_ram_sp #(
            .WIDTH(CODED_W),
            .DEPTH(ROWS)
        ) u_ram (
            .clk  (clk),
            .en   (write_here || read_here),
            .we   (write_here),
            .addr (write_here ? wr_row_addr : rd_row_addr),
            .wdata(wr_row[w*CODED_W+:CODED_W]),
            .rdata(bank_rdata[(b*WAYS+w)*CODED_W+:CODED_W])
        );
      end
    end
  endgenerate

  assign rd_row = bank_rdata[rd_bank_reg*WAYS*CODED_W+:WAYS*CODED_W];

  // ===========================================================================
  // Set words
  // ===========================================================================

  thb_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(`THB_L2_SETS)
  ) u_words (
      .clk    (clk),
      .wr_en  (wr_word_en),
      .wr_addr(wr_set),
      .wr_data(wr_word),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(rd_word)
  );

endmodule
