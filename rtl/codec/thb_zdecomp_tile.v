// =============================================================================
// thb_zdecomp_tile.v
// 8 by 8 tile record decode
// =============================================================================

module thb_zdecomp_tile (
    input  wire [191:0] record,
    input  wire         two_plane,
    input  wire         narrow,
    output wire [ 23:0] ref_a,
    output wire [ 23:0] ref_b,
    output wire [ 19:0] dx_a,
    output wire [ 19:0] dy_a,
    output wire [ 19:0] dx_b,
    output wire [ 19:0] dy_b,
    output wire         diagonal,
    output wire [ 63:0] plane_b,
    output wire [255:0] count,
    output wire         bad
);

  localparam N = 8;
  localparam VALUE_W = 24;
  localparam DIFF_W = 20;
  localparam PAIR_DIFF_W = 15;
  localparam EDGE_W = 3;

  // ===========================================================================
  // Fields
  // ===========================================================================

  // One plane
  wire [           23:0] one_ref = record[23:0];
  wire [     DIFF_W-1:0] one_dx = record[43:24];
  wire [     DIFF_W-1:0] one_dy = record[63:44];
  wire [           62:0] one_corr = record[126:64];

  // Two planes
  wire                   pair_diagonal = record[0];
  wire                   form = record[1];
  wire [           23:0] edges = record[25:2];
  wire                   reserved = record[26];
  wire [           21:0] pair_ref_a = record[48:27];
  wire [           20:0] pair_ref_b = record[69:49];
  wire [PAIR_DIFF_W-1:0] pair_dx_a = record[84:70];
  wire [PAIR_DIFF_W-1:0] pair_dy_a = record[99:85];
  wire [PAIR_DIFF_W-1:0] pair_dx_b = record[114:100];
  wire [PAIR_DIFF_W-1:0] pair_dy_b = record[129:115];
  wire [           61:0] pair_corr = record[191:130];

  // ===========================================================================
  // Reference values
  // ===========================================================================

  wire [    VALUE_W-1:0] one_value;
  wire [    VALUE_W-1:0] value_a;
  wire [    VALUE_W-1:0] value_b;
  wire                   one_bad;
  wire                   bad_a;
  wire                   bad_b;

  thb_zdecomp_ref #(
      .FIELD_W(24)
  ) u_one_ref (
      .field (one_ref),
      .narrow(narrow),
      .value (one_value),
      .bad   (one_bad)
  );

  thb_zdecomp_ref #(
      .FIELD_W(22)
  ) u_ref_a (
      .field (pair_ref_a),
      .narrow(narrow),
      .value (value_a),
      .bad   (bad_a)
  );

  thb_zdecomp_ref #(
      .FIELD_W(21)
  ) u_ref_b (
      .field (pair_ref_b),
      .narrow(narrow),
      .value (value_b),
      .bad   (bad_b)
  );

  assign ref_a = two_plane ? value_a : one_value;
  assign ref_b = value_b;
  assign dx_a = two_plane ? {{(DIFF_W - PAIR_DIFF_W) {pair_dx_a[PAIR_DIFF_W-1]}}, pair_dx_a} : one_dx;
  assign dy_a = two_plane ? {{(DIFF_W - PAIR_DIFF_W) {pair_dy_a[PAIR_DIFF_W-1]}}, pair_dy_a} : one_dy;
  assign dx_b = {{(DIFF_W - PAIR_DIFF_W) {pair_dx_b[PAIR_DIFF_W-1]}}, pair_dx_b};
  assign dy_b = {{(DIFF_W - PAIR_DIFF_W) {pair_dy_b[PAIR_DIFF_W-1]}}, pair_dy_b};
  assign diagonal = two_plane & pair_diagonal;

  // ===========================================================================
  // Break points
  // ===========================================================================

  // Form 0 stores a(k) per row, form 1 stores g(k) - 1 per column of A
  wire [N-2:0] steps_down;

  genvar k;
  generate
    for (k = 0; k < N - 1; k = k + 1) begin : g_step
      assign steps_down[k] = edges[EDGE_W*(k+1)+:EDGE_W] <= edges[EDGE_W*k+:EDGE_W];
    end
  endgenerate

  wire rows_ok = (edges[EDGE_W-1:0] != 3'd0);
  wire columns_ok = (edges[EDGE_W*(N-1)+:EDGE_W] <= 3'd6);
  wire edges_bad = reserved | ~(&steps_down) | (form ? ~columns_ok : ~rows_ok);

  // Membership in plane B, with x counted in the frame of plane A
  genvar i;
  genvar j;
  generate
    for (j = 0; j < N; j = j + 1) begin : g_row
      for (i = 0; i < N; i = i + 1) begin : g_col
        localparam integer MIRROR_INDEX = N - 1 - i;
        localparam [EDGE_W-1:0] COLUMN = i;
        localparam [EDGE_W-1:0] MIRROR = MIRROR_INDEX[EDGE_W-1:0];
        localparam [EDGE_W:0] ROW = j;

        wire [EDGE_W-1:0] row_edge = edges[EDGE_W*j+:EDGE_W];
        wire [EDGE_W-1:0] col_edge = diagonal ? edges[EDGE_W*(N-1-i)+:EDGE_W] : edges[EDGE_W*i+:EDGE_W];
        wire [EDGE_W-1:0] frame_x = diagonal ? MIRROR : COLUMN;
        wire [EDGE_W:0] height = {1'b0, col_edge} + 1'b1;
        wire in_a = form ? (ROW < height) : (frame_x < row_edge);

        assign plane_b[N*j+i] = two_plane & ~in_a;
      end
    end
  endgenerate

  // ===========================================================================
  // Correction sums
  // ===========================================================================

  thb_zdecomp_count #(
      .N(N)
  ) u_count (
      .corr     (two_plane ? {1'b0, pair_corr} : one_corr),
      .two_plane(two_plane),
      .diagonal (diagonal),
      .plane_b  (plane_b),
      .count    (count)
  );

  assign bad = two_plane ? (bad_a | bad_b | edges_bad) : one_bad;

endmodule
