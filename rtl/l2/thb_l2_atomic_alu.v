// =============================================================================
// thb_l2_atomic_alu.v
// Two-stage integer ALU of the atomic unit
// =============================================================================

`include "thb_defs.vh"

module thb_l2_atomic_alu #(
    parameter ENTRY_W = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Operation, old value and operand aligned to bit 0
    input  wire                       s_valid,
    input  wire [        ENTRY_W-1:0] s_entry,
    input  wire [  `THB_AMO_OP_W-1:0] s_op,
    input  wire                       s_size,
    input  wire                       s_fail,
    input  wire [`THB_AMO_DATA_W-1:0] s_old,
    input  wire [`THB_AMO_DATA_W-1:0] s_operand,
    input  wire [`THB_AMO_DATA_W-1:0] s_compare,
    // Result
    output wire                       m_valid,
    output wire [        ENTRY_W-1:0] m_entry,
    output wire                       m_size,
    output wire                       m_fail,
    output wire                       m_write,
    output wire [`THB_AMO_DATA_W-1:0] m_old,
    output wire [`THB_AMO_DATA_W-1:0] m_new
);

  localparam DATA_W = `THB_AMO_DATA_W;
  localparam HALF_W = DATA_W / 2;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Low stage
  reg                      low_valid_reg;
  reg  [      ENTRY_W-1:0] low_entry_reg;
  reg  [`THB_AMO_OP_W-1:0] low_op_reg;
  reg                      low_size_reg;
  reg                      low_fail_reg;
  reg  [       DATA_W-1:0] low_old_reg;
  reg  [       DATA_W-1:0] low_operand_reg;
  reg  [       HALF_W-1:0] low_compare_high_reg;
  reg  [       HALF_W-1:0] low_sum_reg;
  reg                      low_carry_reg;
  reg                      low_borrow_reg;
  reg                      low_equal_reg;

  // High stage
  reg                      high_valid_reg;
  reg  [      ENTRY_W-1:0] high_entry_reg;
  reg                      high_size_reg;
  reg                      high_fail_reg;
  reg                      high_write_reg;
  reg  [       DATA_W-1:0] high_old_reg;
  reg  [       DATA_W-1:0] high_new_reg;

  wire [         HALF_W:0] low_sum;
  wire [         HALF_W:0] low_difference;
  wire                     low_equal;

  wire [       HALF_W-1:0] old_high;
  wire [       HALF_W-1:0] operand_high;
  wire [       HALF_W-1:0] high_sum;
  wire                     high_same;
  wire                     high_below;
  wire                     less_unsigned_64;
  wire                     less_signed_64;
  wire                     less_unsigned_32;
  wire                     less_signed_32;
  wire                     less_unsigned;
  wire                     less_signed;
  wire                     compare_equal;
  reg  [       DATA_W-1:0] result;
  wire                     reserved;
  wire                     cas_miss;
  wire [       DATA_W-1:0] new_word;

  // ===========================================================================
  // Low half
  // ===========================================================================

  assign low_sum = {1'b0, s_old[HALF_W-1:0]} + {1'b0, s_operand[HALF_W-1:0]};
  assign low_difference = {1'b0, s_old[HALF_W-1:0]} - {1'b0, s_operand[HALF_W-1:0]};
  assign low_equal = (s_old[HALF_W-1:0] == s_compare[HALF_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      low_valid_reg <= 1'b0;
    end else begin
      low_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    low_entry_reg        <= s_entry;
    low_op_reg           <= s_op;
    low_size_reg         <= s_size;
    low_fail_reg         <= s_fail;
    low_old_reg          <= s_old;
    low_operand_reg      <= s_operand;
    low_compare_high_reg <= s_compare[DATA_W-1:HALF_W];
    low_sum_reg          <= low_sum[HALF_W-1:0];
    low_carry_reg        <= low_sum[HALF_W];
    low_borrow_reg       <= low_difference[HALF_W];
    low_equal_reg        <= low_equal;
  end

  // ===========================================================================
  // High half and compares
  // ===========================================================================

  assign old_high = low_old_reg[DATA_W-1:HALF_W];
  assign operand_high = low_operand_reg[DATA_W-1:HALF_W];
  assign high_sum = old_high + operand_high + {{(HALF_W - 1) {1'b0}}, low_carry_reg};
  assign high_same = (old_high == operand_high);
  assign high_below = (old_high < operand_high);

  // Signed less-than is the unsigned one unless the signs differ
  assign less_unsigned_64 = high_below || (high_same && low_borrow_reg);
  assign less_signed_64 = (low_old_reg[DATA_W-1] != low_operand_reg[DATA_W-1]) ?
      low_old_reg[DATA_W-1] : less_unsigned_64;
  assign less_unsigned_32 = low_borrow_reg;
  assign less_signed_32 = (low_old_reg[HALF_W-1] != low_operand_reg[HALF_W-1]) ?
      low_old_reg[HALF_W-1] : less_unsigned_32;

  assign less_unsigned = low_size_reg ? less_unsigned_64 : less_unsigned_32;
  assign less_signed = low_size_reg ? less_signed_64 : less_signed_32;
  assign compare_equal = low_equal_reg && (!low_size_reg || (old_high == low_compare_high_reg));

  // ===========================================================================
  // Result select
  // ===========================================================================

  always @(*) begin
    case (low_op_reg)
      `THB_AMO_ADD:  result = {high_sum, low_sum_reg};
      `THB_AMO_AND:  result = low_old_reg & low_operand_reg;
      `THB_AMO_OR:   result = low_old_reg | low_operand_reg;
      `THB_AMO_XOR:  result = low_old_reg ^ low_operand_reg;
      `THB_AMO_SMIN: result = less_signed ? low_old_reg : low_operand_reg;
      `THB_AMO_SMAX: result = less_signed ? low_operand_reg : low_old_reg;
      `THB_AMO_UMIN: result = less_unsigned ? low_old_reg : low_operand_reg;
      `THB_AMO_UMAX: result = less_unsigned ? low_operand_reg : low_old_reg;
      `THB_AMO_SWAP: result = low_operand_reg;
      `THB_AMO_CAS:  result = compare_equal ? low_operand_reg : low_old_reg;
      default:       result = low_old_reg;
    endcase
  end

  assign reserved = (low_op_reg > `THB_AMO_CAS);
  assign cas_miss = (low_op_reg == `THB_AMO_CAS) && !compare_equal;

  // A 32-bit result is copied to both halves, so the write mask alone places it
  assign new_word = low_size_reg ? result : {result[HALF_W-1:0], result[HALF_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      high_valid_reg <= 1'b0;
    end else begin
      high_valid_reg <= low_valid_reg;
    end
  end

  always @(posedge clk) begin
    high_entry_reg <= low_entry_reg;
    high_size_reg  <= low_size_reg;
    high_fail_reg  <= low_fail_reg || reserved;
    high_write_reg <= !(low_fail_reg || reserved || cas_miss);
    high_old_reg   <= low_old_reg;
    high_new_reg   <= new_word;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign m_valid = high_valid_reg;
  assign m_entry = high_entry_reg;
  assign m_size  = high_size_reg;
  assign m_fail  = high_fail_reg;
  assign m_write = high_write_reg;
  assign m_old   = high_old_reg;
  assign m_new   = high_new_reg;

endmodule
