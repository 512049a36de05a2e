// =============================================================================
// thb_zdecomp_decode.v
// Block fields, plane maps and block checks
// =============================================================================

`include "thb_defs.vh"

module thb_zdecomp_decode #(
    parameter [7:0] SUBTILES = 8'hff
) (
    // RAW data and the sectors past every layout are read by the top level
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          2047:0] payload,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`THB_ZCODE_W-1:0] code,
    input  wire [ `THB_ZFMT_W-1:0] format,
    input  wire                    code_valid,
    input  wire [             3:0] sectors,
    input  wire [             7:0] poison,
    output wire                    bad,
    output wire                    poisoned,
    output wire [        8*24-1:0] ref_a,
    output wire [        8*24-1:0] ref_b,
    output wire [        8*20-1:0] dx_a,
    output wire [        8*20-1:0] dy_a,
    output wire [        8*20-1:0] dx_b,
    output wire [        8*20-1:0] dy_b,
    output wire [             7:0] diagonal,
    output wire [           127:0] plane_b,
    output wire [           511:0] count,
    output wire [            31:0] zmin,
    output wire [            31:0] zmax,
    output wire [            31:0] span
);

  localparam SLOTS = 8;
  localparam VALUE_W = 24;
  localparam DIFF_W = 20;
  localparam SUM_W = 4;
  localparam GRID_W = 16;
  localparam GRID_H = 8;

  // ===========================================================================
  // Mode
  // ===========================================================================

  wire            narrow = (format == `THB_ZFMT_D16);
  wire            is_d24 = (format == `THB_ZFMT_D24);
  wire            p1_8x8 = (code == `THB_ZCODE_P1_8X8);
  wire            p2_8x8 = (code == `THB_ZCODE_P2_8X8);
  wire            p1_4x4 = (code == `THB_ZCODE_P1_4X4);
  wire            px_4x4 = (code == `THB_ZCODE_PX_4X4);
  wire            ofs12 = (code == `THB_ZCODE_OFS12);
  wire            ofs16 = (code == `THB_ZCODE_OFS16);
  wire            tiles = p1_8x8 | p2_8x8;

  // ===========================================================================
  // Tiles
  // ===========================================================================

  wire [2*24-1:0] tile_ref_a;
  wire [2*24-1:0] tile_ref_b;
  wire [2*20-1:0] tile_dx_a;
  wire [2*20-1:0] tile_dy_a;
  wire [2*20-1:0] tile_dx_b;
  wire [2*20-1:0] tile_dy_b;
  wire [     1:0] tile_diagonal;
  wire [   127:0] tile_plane_b;
  wire [   511:0] tile_count;
  wire [     1:0] tile_bad;

  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_tile
      wire [191:0] record = p2_8x8 ? payload[256*h+:192] : {64'd0, payload[128*h+:128]};

      thb_zdecomp_tile u_tile (
          .record   (record),
          .two_plane(p2_8x8),
          .narrow   (narrow),
          .ref_a    (tile_ref_a[VALUE_W*h+:VALUE_W]),
          .ref_b    (tile_ref_b[VALUE_W*h+:VALUE_W]),
          .dx_a     (tile_dx_a[DIFF_W*h+:DIFF_W]),
          .dy_a     (tile_dy_a[DIFF_W*h+:DIFF_W]),
          .dx_b     (tile_dx_b[DIFF_W*h+:DIFF_W]),
          .dy_b     (tile_dy_b[DIFF_W*h+:DIFF_W]),
          .diagonal (tile_diagonal[h]),
          .plane_b  (tile_plane_b[64*h+:64]),
          .count    (tile_count[256*h+:256]),
          .bad      (tile_bad[h])
      );
    end
  endgenerate

  // ===========================================================================
  // Subtiles
  // ===========================================================================

  wire [SLOTS*24-1:0] sub_ref_a;
  wire [SLOTS*24-1:0] sub_ref_b;
  wire [SLOTS*20-1:0] sub_dx_a;
  wire [SLOTS*20-1:0] sub_dy_a;
  wire [SLOTS*20-1:0] sub_dx_b;
  wire [SLOTS*20-1:0] sub_dy_b;
  wire [   SLOTS-1:0] sub_diagonal;
  wire [       127:0] sub_plane_b;
  wire [       511:0] sub_count;
  wire [   SLOTS-1:0] sub_bad;

  genvar t;
  generate
    for (t = 0; t < SLOTS; t = t + 1) begin : g_subtile
      if (SUBTILES[t]) begin : g_built
        wire [127:0] slot = px_4x4 ? payload[128*t+:128] : {64'd0, payload[64*t+:64]};

        thb_zdecomp_subtile u_subtile (
            .slot    (slot),
            .mixed   (px_4x4),
            .narrow  (narrow),
            .ref_a   (sub_ref_a[VALUE_W*t+:VALUE_W]),
            .ref_b   (sub_ref_b[VALUE_W*t+:VALUE_W]),
            .dx_a    (sub_dx_a[DIFF_W*t+:DIFF_W]),
            .dy_a    (sub_dy_a[DIFF_W*t+:DIFF_W]),
            .dx_b    (sub_dx_b[DIFF_W*t+:DIFF_W]),
            .dy_b    (sub_dy_b[DIFF_W*t+:DIFF_W]),
            .diagonal(sub_diagonal[t]),
            .plane_b (sub_plane_b[16*t+:16]),
            .count   (sub_count[64*t+:64]),
            .bad     (sub_bad[t])
        );
      end else begin : g_absent
        assign sub_ref_a[VALUE_W*t+:VALUE_W] = {VALUE_W{1'b0}};
        assign sub_ref_b[VALUE_W*t+:VALUE_W] = {VALUE_W{1'b0}};
        assign sub_dx_a[DIFF_W*t+:DIFF_W]    = {DIFF_W{1'b0}};
        assign sub_dy_a[DIFF_W*t+:DIFF_W]    = {DIFF_W{1'b0}};
        assign sub_dx_b[DIFF_W*t+:DIFF_W]    = {DIFF_W{1'b0}};
        assign sub_dy_b[DIFF_W*t+:DIFF_W]    = {DIFF_W{1'b0}};
        assign sub_diagonal[t]               = 1'b0;
        assign sub_plane_b[16*t+:16]         = 16'd0;
        assign sub_count[64*t+:64]           = 64'd0;
        assign sub_bad[t]                    = 1'b0;
      end
    end
  endgenerate

  // ===========================================================================
  // Slot parameters
  // ===========================================================================

  // Slot s is subtile s, or tile s/4 so that a lane picks its slot the same
  // way in every plane mode.
  generate
    for (t = 0; t < SLOTS; t = t + 1) begin : g_slot
      localparam TILE = t / 4;

      assign ref_a[VALUE_W*t+:VALUE_W] = tiles ? tile_ref_a[VALUE_W*TILE+:VALUE_W] : sub_ref_a[VALUE_W*t+:VALUE_W];
      assign ref_b[VALUE_W*t+:VALUE_W] = tiles ? tile_ref_b[VALUE_W*TILE+:VALUE_W] : sub_ref_b[VALUE_W*t+:VALUE_W];
      assign dx_a[DIFF_W*t+:DIFF_W] = tiles ? tile_dx_a[DIFF_W*TILE+:DIFF_W] : sub_dx_a[DIFF_W*t+:DIFF_W];
      assign dy_a[DIFF_W*t+:DIFF_W] = tiles ? tile_dy_a[DIFF_W*TILE+:DIFF_W] : sub_dy_a[DIFF_W*t+:DIFF_W];
      assign dx_b[DIFF_W*t+:DIFF_W] = tiles ? tile_dx_b[DIFF_W*TILE+:DIFF_W] : sub_dx_b[DIFF_W*t+:DIFF_W];
      assign dy_b[DIFF_W*t+:DIFF_W] = tiles ? tile_dy_b[DIFF_W*TILE+:DIFF_W] : sub_dy_b[DIFF_W*t+:DIFF_W];
      assign diagonal[t] = tiles ? tile_diagonal[TILE] : sub_diagonal[t];
    end
  endgenerate

  // ===========================================================================
  // Pixel grid
  // ===========================================================================

  // The grid is 16 by 8 in D16 raster order and D24 fills its left half
  genvar x;
  genvar y;
  generate
    for (y = 0; y < GRID_H; y = y + 1) begin : g_grid_row
      for (x = 0; x < GRID_W; x = x + 1) begin : g_grid_col
        localparam TILE = x / 8;
        localparam TILE_PIXEL = 64 * TILE + 8 * y + (x % 8);
        localparam SUBTILE = 4 * (x / 8) + ((x % 8) / 4) + 2 * (y / 4);
        localparam SUB_PIXEL = 16 * SUBTILE + 4 * (y % 4) + (x % 4);
        localparam GRID = GRID_W * y + x;

        assign plane_b[GRID] = tiles ? tile_plane_b[TILE_PIXEL] : sub_plane_b[SUB_PIXEL];
        assign count[SUM_W*GRID+:SUM_W] = tiles ? tile_count[SUM_W*TILE_PIXEL+:SUM_W]
                                                : sub_count[SUM_W*SUB_PIXEL+:SUM_W];
      end
    end
  endgenerate

  // ===========================================================================
  // Depth offset bounds
  // ===========================================================================

  assign zmin = narrow ? {16'd0, payload[15:0]} : is_d24 ? {8'd0, payload[23:0]} : payload[31:0];
  assign zmax = narrow ? {16'd0, payload[31:16]} : is_d24 ? {8'd0, payload[47:24]} : payload[63:32];

  wire [32:0] difference = {1'b0, zmax} - {1'b0, zmin};

  assign span = difference[31:0];

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Sectors inside the payload
  wire [7:0] in_payload = ~(8'hff << sectors);
  wire       poison_bad = |(poison & in_payload);

  // Record and tail padding
  reg        pad_bad;

  always @(*) begin
    pad_bad = 1'b0;
    case (code)
      `THB_ZCODE_P1_8X8: begin
        pad_bad = narrow ? (payload[127] | payload[255]) : (|payload[255:127]);
      end
      `THB_ZCODE_P2_8X8: begin
        pad_bad = (|payload[255:192]) | (narrow & (|payload[511:448]));
      end
      `THB_ZCODE_OFS12: begin
        pad_bad = narrow ? (|payload[1791:1568]) : is_d24 ? (|payload[1023:816]) : (|payload[1023:832]);
      end
      `THB_ZCODE_OFS16: begin
        pad_bad = is_d24 ? (|payload[1279:1072]) : (|payload[1279:1088]);
      end
      default: begin
        pad_bad = 1'b0;
      end
    endcase
  end

  // Records of the right half only exist in D16
  wire tiles_bad = tile_bad[0] | (narrow & tile_bad[1]);
  wire subtiles_bad = (|sub_bad[3:0]) | (narrow & (|sub_bad[7:4]));
  wire record_bad = (tiles & tiles_bad) | ((p1_4x4 | px_4x4) & subtiles_bad);
  wire span_bad = (ofs12 | ofs16) & difference[32];

  assign bad = ~code_valid | poison_bad | pad_bad | record_bad | span_bad;

  // A POISON code and a poisoned payload were logged where the poison was set
  assign poisoned = poison_bad | (code == `THB_ZCODE_POISON);

endmodule
