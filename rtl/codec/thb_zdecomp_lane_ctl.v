// =============================================================================
// thb_zdecomp_lane_ctl.v
// Per-lane copies of the lane controls
// =============================================================================

module thb_zdecomp_lane_ctl #(
    parameter MODE_W    = 9,
    parameter MODE_PACK = 8
) (
    input  wire              clk,
    input  wire [       1:0] beat_next,
    input  wire [MODE_W-1:0] mode_next,
    output wire [       1:0] beat,
    output wire [MODE_W-1:0] mode,
    output wire              pack_narrow
);

  reg [       1:0] beat_reg;
  reg [MODE_W-1:0] mode_reg;
  reg              pack_operand_reg;
  reg              pack_sum_reg;

  // Every lane holds its own copy, kept so that flattening does not merge them
  (* keep *)
  always @(posedge clk) begin
    beat_reg         <= beat_next;
    pack_operand_reg <= mode_reg[MODE_PACK];
    pack_sum_reg     <= pack_operand_reg;
    mode_reg         <= mode_next;
  end

  assign beat = beat_reg;
  assign mode = mode_reg;
  assign pack_narrow = pack_sum_reg;

endmodule
