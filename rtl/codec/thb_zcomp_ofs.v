// =============================================================================
// thb_zcomp_ofs.v
// Depth-offset codes of one beat
// =============================================================================

`include "thb_defs.vh"

module thb_zcomp_ofs (
    input  wire [    511:0] beat_data,
    input  wire [      1:0] format,
    input  wire [     31:0] block_min,
    input  wire [     31:0] block_max,
    output wire [32*12-1:0] code12,
    output wire [16*16-1:0] code16,
    output wire             fit12,
    output wire             fit16
);

  localparam LANE_PIXELS = 16;

  wire d16 = (format == `THB_ZFMT_D16);
  wire d24 = (format == `THB_ZFMT_D24);

  wire [2*LANE_PIXELS-1:0] fits12;
  wire [LANE_PIXELS-1:0] fits16;

  genvar gk;

  generate
    for (gk = 0; gk < 2 * LANE_PIXELS; gk = gk + 1) begin : g_pixel
      // Lane 0 holds x = 0 to 7 of both rows, lane 1 holds x = 8 to 15 of D16
      localparam LANE = gk / LANE_PIXELS;
      localparam ROW = (gk % LANE_PIXELS) / 8;
      localparam X = gk % 8;
      localparam HALF = ROW * 16 + LANE * 8 + X;

      wire [31:0] word = beat_data[(ROW*8+X)*32+:32];
      wire [15:0] half = beat_data[HALF*16+:16];
      wire [31:0] value = d16 ? {16'd0, half} : (d24 ? {8'd0, word[23:0]} : word);
      wire [31:0] above = value - block_min;
      wire [31:0] below = block_max - value;
      wire near_min12 = ~(|above[31:11]);
      wire near_max12 = ~(|below[31:11]);

      assign code12[gk*12+:12] = near_min12 ? {1'b0, above[10:0]} : {1'b1, below[10:0]};
      assign fits12[gk] = near_min12 | near_max12 | ((LANE == 1) ? ~d16 : 1'b0);

      if (LANE == 0) begin : g_wide
        wire near_min16 = ~(|above[31:15]);
        wire near_max16 = ~(|below[31:15]);
        assign code16[gk*16+:16] = near_min16 ? {1'b0, above[14:0]} : {1'b1, below[14:0]};
        assign fits16[gk] = near_min16 | near_max16;
      end
    end
  endgenerate

  assign fit12 = &fits12;
  assign fit16 = &fits16;

endmodule
