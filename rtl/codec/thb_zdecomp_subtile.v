// =============================================================================
// thb_zdecomp_subtile.v
// 4 by 4 subtile record and slot decode
// =============================================================================

module thb_zdecomp_subtile (
    input  wire [127:0] slot,
    input  wire         mixed,
    input  wire         narrow,
    output wire [ 23:0] ref_a,
    output wire [ 23:0] ref_b,
    output wire [ 19:0] dx_a,
    output wire [ 19:0] dy_a,
    output wire [ 19:0] dx_b,
    output wire [ 19:0] dy_b,
    output wire         diagonal,
    output wire [ 15:0] plane_b,
    output wire [ 63:0] count,
    output wire         bad
);

  localparam N = 4;
  localparam VALUE_W = 24;
  localparam DIFF_W = 20;
  localparam ONE_DIFF_W = 14;
  localparam PAIR_DIFF_W = 15;
  localparam INDEX_W = 7;
  localparam COUNT_W = 3;
  localparam [INDEX_W-1:0] ONE_PLANE = 7'd127;
  localparam [INDEX_W-1:0] LAST_INDEX = 7'd68;

  // ===========================================================================
  // Fields
  // ===========================================================================

  wire [    INDEX_W-1:0] index = slot[6:0];
  wire                   one_slot = (index == ONE_PLANE);
  wire                   two_plane = mixed & ~one_slot;

  // One-plane record, on its own or at bit 7 of a slot
  wire [           63:0] record = mixed ? slot[70:7] : slot[63:0];
  wire [           20:0] one_ref = record[20:0];
  wire [ ONE_DIFF_W-1:0] one_dx = record[34:21];
  wire [ ONE_DIFF_W-1:0] one_dy = record[48:35];
  wire [           14:0] one_corr = record[63:49];
  wire                   pad_bad = mixed & one_slot & (|slot[127:71]);

  // Two-plane slot
  wire                   pair_diagonal = slot[7];
  wire [           22:0] pair_ref_a = slot[30:8];
  wire [           22:0] pair_ref_b = slot[53:31];
  wire [PAIR_DIFF_W-1:0] pair_dx_a = slot[68:54];
  wire [PAIR_DIFF_W-1:0] pair_dy_a = slot[83:69];
  wire [PAIR_DIFF_W-1:0] pair_dx_b = slot[98:84];
  wire [PAIR_DIFF_W-1:0] pair_dy_b = slot[113:99];
  wire [           13:0] pair_corr = slot[127:114];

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
      .FIELD_W(21)
  ) u_one_ref (
      .field (one_ref),
      .narrow(narrow),
      .value (one_value),
      .bad   (one_bad)
  );

  thb_zdecomp_ref #(
      .FIELD_W(23)
  ) u_ref_a (
      .field (pair_ref_a),
      .narrow(narrow),
      .value (value_a),
      .bad   (bad_a)
  );

  thb_zdecomp_ref #(
      .FIELD_W(23)
  ) u_ref_b (
      .field (pair_ref_b),
      .narrow(narrow),
      .value (value_b),
      .bad   (bad_b)
  );

  assign ref_a = two_plane ? value_a : one_value;
  assign ref_b = value_b;
  assign dx_a = two_plane ? {{(DIFF_W - PAIR_DIFF_W) {pair_dx_a[PAIR_DIFF_W-1]}}, pair_dx_a}
                          : {{(DIFF_W - ONE_DIFF_W) {one_dx[ONE_DIFF_W-1]}}, one_dx};
  assign dy_a = two_plane ? {{(DIFF_W - PAIR_DIFF_W) {pair_dy_a[PAIR_DIFF_W-1]}}, pair_dy_a}
                          : {{(DIFF_W - ONE_DIFF_W) {one_dy[ONE_DIFF_W-1]}}, one_dy};
  assign dx_b = {{(DIFF_W - PAIR_DIFF_W) {pair_dx_b[PAIR_DIFF_W-1]}}, pair_dx_b};
  assign dy_b = {{(DIFF_W - PAIR_DIFF_W) {pair_dy_b[PAIR_DIFF_W-1]}}, pair_dy_b};
  assign diagonal = two_plane & pair_diagonal;

  // ===========================================================================
  // Break points
  // ===========================================================================

  wire [11:0] rows;
  wire        known;

  thb_zbp_decode u_table (
      .index (index),
      .counts(rows),
      .known (known)
  );

  wire index_bad = two_plane & (~known | (index == 7'd0) | (index > LAST_INDEX));

  genvar i;
  genvar j;
  generate
    for (j = 0; j < N; j = j + 1) begin : g_row
      for (i = 0; i < N; i = i + 1) begin : g_col
        localparam integer MIRROR_INDEX = N - 1 - i;
        localparam [COUNT_W-1:0] COLUMN = i;
        localparam [COUNT_W-1:0] MIRROR = MIRROR_INDEX[COUNT_W-1:0];

        wire [COUNT_W-1:0] frame_x = diagonal ? MIRROR : COLUMN;

        assign plane_b[N*j+i] = two_plane & (frame_x >= rows[COUNT_W*j+:COUNT_W]);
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

  assign bad = pad_bad | index_bad | (two_plane ? (bad_a | bad_b) : one_bad);

endmodule
