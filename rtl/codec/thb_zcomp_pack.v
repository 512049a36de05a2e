// =============================================================================
// thb_zcomp_pack.v
// Mode choice and payload assembly
// =============================================================================

`include "thb_defs.vh"

module thb_zcomp_pack (
    input  wire [      1:0] format,
    input  wire             poisoned,
    input  wire             clear_match,
    input  wire             upper_zero,
    input  wire [     31:0] block_min,
    input  wire [     31:0] block_max,
    input  wire [   2047:0] raw,
    input  wire [4*384-1:0] ofs12,
    input  wire [4*256-1:0] ofs16,
    input  wire             fit12,
    input  wire             fit16,
    input  wire [      1:0] tile_p1_ok,
    input  wire [2*127-1:0] tile_p1_record,
    input  wire [      1:0] tile_p2_ok,
    input  wire [2*192-1:0] tile_p2_record,
    input  wire [      7:0] sub_p1_ok,
    input  wire [ 8*64-1:0] sub_p1_record,
    input  wire [      7:0] sub_p2_ok,
    input  wire [8*128-1:0] sub_p2_record,
    output reg  [      3:0] code,
    output reg  [      3:0] sectors,
    output reg  [   2047:0] payload
);

  localparam [6:0] ONE_PLANE_SLOT = 7'd127;

  // ===========================================================================
  // Mode success
  // ===========================================================================

  wire d16 = (format == `THB_ZFMT_D16);
  wire d24 = (format == `THB_ZFMT_D24);
  wire d32f = (format == `THB_ZFMT_D32F);
  wire known_format = d16 | d24 | d32f;

  // The right half counts only for D16
  wire [1:0] half_used = d16 ? 2'b11 : 2'b01;
  wire [7:0] sub_used = d16 ? 8'hff : 8'h0f;

  wire plane_format = d16 | (d24 & upper_zero);
  wire ok_clear = clear_match;
  wire ok_p1_8x8 = plane_format & (&(tile_p1_ok | ~half_used));
  wire ok_p2_8x8 = plane_format & (&(tile_p2_ok | ~half_used));
  wire ok_p1_4x4 = plane_format & (&(sub_p1_ok | ~sub_used));
  wire ok_px_4x4 = plane_format & (&(sub_p1_ok | sub_p2_ok | ~sub_used));
  wire ok_ofs12 = (d16 | (d24 & upper_zero) | d32f) & fit12;
  wire ok_ofs16 = ((d24 & upper_zero) | d32f) & fit16;

  always @(*) begin
    if (poisoned || !known_format) code = `THB_ZCODE_RAW;
    else if (ok_clear) code = `THB_ZCODE_CLEAR;
    else if (ok_p1_8x8) code = `THB_ZCODE_P1_8X8;
    else if (ok_p2_8x8) code = `THB_ZCODE_P2_8X8;
    else if (ok_p1_4x4) code = `THB_ZCODE_P1_4X4;
    else if (ok_px_4x4) code = `THB_ZCODE_PX_4X4;
    else if (ok_ofs12) code = `THB_ZCODE_OFS12;
    else if (ok_ofs16) code = `THB_ZCODE_OFS16;
    else code = `THB_ZCODE_RAW;
  end

  always @(*) begin
    case (code)
      `THB_ZCODE_CLEAR:  sectors = 4'd0;
      `THB_ZCODE_P1_8X8: sectors = 4'd1;
      `THB_ZCODE_P2_8X8: sectors = d16 ? 4'd2 : 4'd1;
      `THB_ZCODE_P1_4X4: sectors = d16 ? 4'd2 : 4'd1;
      `THB_ZCODE_PX_4X4: sectors = d16 ? 4'd4 : 4'd2;
      `THB_ZCODE_OFS12:  sectors = d16 ? 4'd7 : 4'd4;
      `THB_ZCODE_OFS16:  sectors = 4'd5;
      default:           sectors = 4'd8;
    endcase
  end

  // ===========================================================================
  // Payload of each mode
  // ===========================================================================

  reg [2047:0] pay_p1_8x8;
  reg [2047:0] pay_p2_8x8;
  reg [2047:0] pay_p1_4x4;
  reg [2047:0] pay_px_4x4;
  reg [2047:0] pay_ofs12;
  reg [2047:0] pay_ofs16;

  integer h;
  integer t;
  integer x;
  integer y;

  always @(*) begin
    pay_p1_8x8 = {2048{1'b0}};
    pay_p2_8x8 = {2048{1'b0}};
    pay_p1_4x4 = {2048{1'b0}};
    pay_px_4x4 = {2048{1'b0}};
    for (h = 0; h < 2; h = h + 1) begin
      if (half_used[h]) begin
        pay_p1_8x8[h*128+:127] = tile_p1_record[h*127+:127];
        pay_p2_8x8[h*256+:192] = tile_p2_record[h*192+:192];
      end
    end
    for (t = 0; t < 8; t = t + 1) begin
      if (sub_used[t]) begin
        pay_p1_4x4[t*64+:64] = sub_p1_record[t*64+:64];
        if (sub_p1_ok[t]) begin
          pay_px_4x4[t*128+:128] = {57'd0, sub_p1_record[t*64+:64], ONE_PLANE_SLOT};
        end else begin
          pay_px_4x4[t*128+:128] = sub_p2_record[t*128+:128];
        end
      end
    end
  end

  always @(*) begin
    pay_ofs12 = {2048{1'b0}};
    pay_ofs16 = {2048{1'b0}};
    if (d16) begin
      pay_ofs12[15:0]  = block_min[15:0];
      pay_ofs12[31:16] = block_max[15:0];
      for (y = 0; y < 8; y = y + 1) begin
        for (x = 0; x < 16; x = x + 1) begin
          pay_ofs12[32+12*(16*y+x)+:12] = ofs12[((y/2)*32+(x/8)*16+(y%2)*8+(x%8))*12+:12];
        end
      end
    end else if (d24) begin
      pay_ofs12[23:0]  = block_min[23:0];
      pay_ofs12[47:24] = block_max[23:0];
      pay_ofs16[23:0]  = block_min[23:0];
      pay_ofs16[47:24] = block_max[23:0];
      for (y = 0; y < 8; y = y + 1) begin
        for (x = 0; x < 8; x = x + 1) begin
          pay_ofs12[48+12*(8*y+x)+:12] = ofs12[((y/2)*32+(y%2)*8+x)*12+:12];
          pay_ofs16[48+16*(8*y+x)+:16] = ofs16[((y/2)*16+(y%2)*8+x)*16+:16];
        end
      end
    end else begin
      pay_ofs12[31:0]  = block_min;
      pay_ofs12[63:32] = block_max;
      pay_ofs16[31:0]  = block_min;
      pay_ofs16[63:32] = block_max;
      for (y = 0; y < 8; y = y + 1) begin
        for (x = 0; x < 8; x = x + 1) begin
          pay_ofs12[64+12*(8*y+x)+:12] = ofs12[((y/2)*32+(y%2)*8+x)*12+:12];
          pay_ofs16[64+16*(8*y+x)+:16] = ofs16[((y/2)*16+(y%2)*8+x)*16+:16];
        end
      end
    end
  end

  always @(*) begin
    case (code)
      `THB_ZCODE_CLEAR:  payload = {2048{1'b0}};
      `THB_ZCODE_P1_8X8: payload = pay_p1_8x8;
      `THB_ZCODE_P2_8X8: payload = pay_p2_8x8;
      `THB_ZCODE_P1_4X4: payload = pay_p1_4x4;
      `THB_ZCODE_PX_4X4: payload = pay_px_4x4;
      `THB_ZCODE_OFS12:  payload = pay_ofs12;
      `THB_ZCODE_OFS16:  payload = pay_ofs16;
      default:           payload = raw;
    endcase
  end

endmodule
