// =============================================================================
// thb_mif_wbb_write.v
// Write-back data write stage and SECDED encode
// =============================================================================

`include "thb_defs.vh"

module thb_mif_wbb_write #(
    parameter WBB_W = `THB_L2_WBB_W,
    parameter ROW_W = 640
) (
    input wire clk,
    input wire rst_n,
    input wire s_wbb_wr_valid,
    input wire [WBB_W-1:0] s_wbb_wr_id,
    input wire s_wbb_wr_half,
    input wire [`THB_BEAT_W-1:0] s_wbb_wr_data,
    input wire [`THB_MASK_W-1:0] s_wbb_wr_mask,
    input wire [`THB_POISON_W-1:0] s_wbb_wr_poison,
    input wire s_wbb_wr_last,
    output reg wr_valid_reg,
    output reg [WBB_W-1:0] wr_entry_reg,
    output reg wr_half_reg,
    output reg [`THB_MASK_W-1:0] wr_mask_reg,
    output reg wr_last_reg,
    output wire [ROW_W-1:0] wr_row
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam BEAT_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;
  localparam POISON_W = `THB_POISON_W;
  localparam WORDS = BEAT_W / 64;
  localparam CHECK_W = `THB_ECC64_CHECK_W;
  localparam SIDE_W = MASK_W + POISON_W;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg  [       BEAT_W-1:0] wr_data_reg;
  reg  [     POISON_W-1:0] wr_poison_reg;
  wire [WORDS*CHECK_W-1:0] wr_check;
  wire [      CHECK_W-1:0] wr_side_check;

  genvar index;

  // ===========================================================================
  // Data write
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= s_wbb_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (s_wbb_wr_valid) begin
      wr_entry_reg  <= s_wbb_wr_id;
      wr_half_reg   <= s_wbb_wr_half;
      wr_data_reg   <= s_wbb_wr_data;
      wr_mask_reg   <= s_wbb_wr_mask;
      wr_poison_reg <= s_wbb_wr_poison;
      wr_last_reg   <= s_wbb_wr_last;
    end
  end

  // SECDED per 64-bit word, and one code over mask and poison
  generate
    for (index = 0; index < WORDS; index = index + 1) begin : gen_encode
      thb_secded_enc #(
          .DATA_W (64),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data (wr_data_reg[index*64+:64]),
          .check(wr_check[index*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  thb_secded_enc #(
      .DATA_W (SIDE_W),
      .CHECK_W(CHECK_W)
  ) u_side_enc (
      .data ({wr_poison_reg, wr_mask_reg}),
      .check(wr_side_check)
  );

  assign wr_row = {wr_side_check, wr_poison_reg, wr_mask_reg, wr_check, wr_data_reg};

endmodule
