// =============================================================================
// thb_l2_tag_check.v
// Tag row check and write bypass
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_check (
    input  wire                                               c_rd,
    input  wire [           `THB_L2_WAYS*`THB_TE_CODED_W-1:0] c_row_reg,
    input  wire [`THB_L2_SETWORD_W+`THB_L2_SETWORD_CHECK-1:0] c_word_reg,
    input  wire [                             `THB_L2_WAYS:0] w_sel_reg,
    input  wire [                 `THB_L2_WAYS*`THB_TE_W-1:0] w_row_reg,
    input  wire [                      `THB_L2_SETWORD_W-1:0] w_word_reg,
    input  wire [                             `THB_L2_WAYS:0] h1_sel_reg,
    input  wire [                 `THB_L2_WAYS*`THB_TE_W-1:0] h1_row_reg,
    input  wire [                      `THB_L2_SETWORD_W-1:0] h1_word_reg,
    input  wire [                             `THB_L2_WAYS:0] h2_sel_reg,
    input  wire [                 `THB_L2_WAYS*`THB_TE_W-1:0] h2_row_reg,
    input  wire [                      `THB_L2_SETWORD_W-1:0] h2_word_reg,
    output wire                                               c_double,
    output wire                                               c_err,
    output reg  [                                        7:0] c_first_syn,
    output reg  [                           `THB_L2_WAYS-1:0] c_from_ram,
    output reg  [                 `THB_L2_WAYS*`THB_TE_W-1:0] c_row,
    output reg  [                      `THB_L2_SETWORD_W-1:0] c_word,
    output reg                                                c_word_from_ram,
    output wire [                           `THB_L2_WAYS-1:0] c_double_way,
    output wire                                               c_word_double
);

  localparam WAYS = `THB_L2_WAYS;
  localparam TE_W = `THB_TE_W;
  localparam CHECK_W = `THB_TE_CHECK_W;
  localparam CODED_W = `THB_TE_CODED_W;
  localparam SW_W = `THB_L2_SETWORD_W;
  localparam SW_CHECK_W = `THB_L2_SETWORD_CHECK;
  localparam ROW_W = WAYS * TE_W;

  integer way;
  genvar g;

  // ===========================================================================
  // C: check and row bypass
  // ===========================================================================

  wire [       ROW_W-1:0] c_row_fixed;
  wire [        WAYS-1:0] c_err_way;
  wire [WAYS*CHECK_W-1:0] c_syn;
  wire [        SW_W-1:0] c_word_fixed;
  wire [  SW_CHECK_W-1:0] c_word_syn;
  wire                    c_word_err;

  /* verilator lint_off PINCONNECTEMPTY */
  // Any nonzero syndrome kills the operation, so the single flag is not used
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : gen_check
      wire [CHECK_W-1:0] unused_check;
      thb_secded_dec #(
          .DATA_W (TE_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (c_row_reg[g*CODED_W+:TE_W]),
          .check     (c_row_reg[g*CODED_W+TE_W+:CHECK_W]),
          .data_out  (c_row_fixed[g*TE_W+:TE_W]),
          .check_out (unused_check),
          .syndrome  (c_syn[g*CHECK_W+:CHECK_W]),
          .err_single(),
          .err_double(c_double_way[g])
      );
      assign c_err_way[g] = (c_syn[g*CHECK_W+:CHECK_W] != {CHECK_W{1'b0}});
    end
  endgenerate

  thb_secded_dec #(
      .DATA_W (SW_W),
      .CHECK_W(SW_CHECK_W)
  ) u_word_dec (
      .data      (c_word_reg[SW_W-1:0]),
      .check     (c_word_reg[SW_W+:SW_CHECK_W]),
      .data_out  (c_word_fixed),
      .check_out (),
      .syndrome  (c_word_syn),
      .err_single(),
      .err_double(c_word_double)
  );

  assign c_word_err = (c_word_syn != {SW_CHECK_W{1'b0}});

  // Newest write of each entry wins: W stage, then one and two cycles ago.
  // The selects are registers of the W stage, one per way and set word.
  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      c_from_ram[way] = 1'b0;
      if (w_sel_reg[way]) begin
        c_row[way*TE_W+:TE_W] = w_row_reg[way*TE_W+:TE_W];
      end else if (h1_sel_reg[way]) begin
        c_row[way*TE_W+:TE_W] = h1_row_reg[way*TE_W+:TE_W];
      end else if (h2_sel_reg[way]) begin
        c_row[way*TE_W+:TE_W] = h2_row_reg[way*TE_W+:TE_W];
      end else begin
        c_row[way*TE_W+:TE_W] = c_row_fixed[way*TE_W+:TE_W];
        c_from_ram[way] = 1'b1;
      end
    end
    c_word_from_ram = 1'b0;
    if (w_sel_reg[WAYS]) begin
      c_word = w_word_reg;
    end else if (h1_sel_reg[WAYS]) begin
      c_word = h1_word_reg;
    end else if (h2_sel_reg[WAYS]) begin
      c_word = h2_word_reg;
    end else begin
      c_word = c_word_fixed;
      c_word_from_ram = 1'b1;
    end
  end

  assign c_err = c_rd && ((|(c_err_way & c_from_ram)) || (c_word_err && c_word_from_ram));
  assign c_double = c_rd && ((|(c_double_way & c_from_ram)) || (c_word_double && c_word_from_ram));

  always @(*) begin
    c_first_syn = {1'b0, c_word_syn, 1'b0};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (c_err_way[way] && c_from_ram[way]) begin
        c_first_syn = {1'b0, c_syn[way*CHECK_W+:CHECK_W]};
      end
    end
  end


endmodule
