// =============================================================================
// thb_zcomp_fit.v
// One-plane and two-plane fit of one region
// =============================================================================

module thb_zcomp_fit #(
    parameter N      = 8,
    parameter VAL_W  = 24,
    parameter CAND_W = VAL_W + 2,
    parameter WIDE_W = CAND_W + 4,
    parameter P1_W   = (N == 8) ? 127 : 64,
    parameter P2_W   = (N == 8) ? 192 : 128
) (
    input  wire [    4*N*N-1:0] cls_neg,
    input  wire [    4*N*N-1:0] cls_pos,
    input  wire [    4*N*N-1:0] cls_tol,
    input  wire [    2*N*N-1:0] part_mask,
    input  wire [24*CAND_W-1:0] cand,
    input  wire [  4*VAL_W-1:0] corner_value,
    input  wire                 implied_ones,
    output wire                 p1_ok,
    output wire [     P1_W-1:0] p1_record,
    output wire                 p2_ok,
    output wire [     P2_W-1:0] p2_record
);

  // ===========================================================================
  // Field widths
  // ===========================================================================

  localparam PIXELS = N * N;
  localparam P1_REF_W = (N == 8) ? 24 : 21;
  localparam P1_DIFF_W = (N == 8) ? 20 : 14;
  localparam P1_CORR_W = PIXELS - 1;
  localparam P2_REF_A_W = (N == 8) ? 22 : 23;
  localparam P2_REF_B_W = (N == 8) ? 21 : 23;
  localparam P2_DIFF_W = 15;
  localparam P2_CORR_W = PIXELS - 2;
  localparam BP_W = (N == 8) ? 26 : 7;
  localparam COUNT_W = 3;

  localparam CORNER_UL = 0;
  localparam CORNER_UR = 1;
  localparam CORNER_LL = 2;
  localparam CORNER_LR = 3;
  localparam DIR_H = 0;
  localparam DIR_V = 1;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Result is sign-extended so every field width can be checked
  function [WIDE_W-1:0] pick_diff;
    input any_neg;
    input any_zero;
    input any_pos;
    input [3*CAND_W-1:0] choices;
    reg [CAND_W-1:0] chosen;
    begin
      if (any_neg) chosen = choices[0+:CAND_W];
      else if (any_zero) chosen = choices[CAND_W+:CAND_W];
      else if (any_pos) chosen = choices[2*CAND_W+:CAND_W];
      else chosen = {CAND_W{1'b0}};
      pick_diff = {{(WIDE_W - CAND_W) {chosen[CAND_W-1]}}, chosen};
    end
  endfunction

  function correction;
    input any_neg;
    input any_zero;
    input neg;
    input pos;
    begin
      if (any_neg) correction = ~neg & ~pos;
      else if (any_zero) correction = pos;
      else correction = 1'b0;
    end
  endfunction

  function [3*CAND_W-1:0] cand_of;
    input integer corner;
    input integer dir;
    begin
      cand_of = cand[(corner*2+dir)*3*CAND_W+:3*CAND_W];
    end
  endfunction

  // Counts modulo 8, so a full row of 8 reads as 0
  function [COUNT_W-1:0] count_ones;
    input [N-1:0] bits;
    integer k;
    begin
      count_ones = {COUNT_W{1'b0}};
      for (k = 0; k < N; k = k + 1) count_ones = count_ones + {{(COUNT_W - 1) {1'b0}}, bits[k]};
    end
  endfunction

  // ===========================================================================
  // One plane from UL
  // ===========================================================================

  reg p1_all_tol;
  reg p1_h_neg;
  reg p1_h_zero;
  reg p1_h_pos;
  reg p1_v_neg;
  reg p1_v_zero;
  reg p1_v_pos;
  wire [P1_CORR_W-1:0] p1_corr;

  integer p;

  always @(*) begin
    p1_all_tol = 1'b1;
    p1_h_neg   = 1'b0;
    p1_h_zero  = 1'b0;
    p1_h_pos   = 1'b0;
    p1_v_neg   = 1'b0;
    p1_v_zero  = 1'b0;
    p1_v_pos   = 1'b0;
    for (p = 1; p < PIXELS; p = p + 1) begin
      p1_all_tol = p1_all_tol & cls_tol[p];
      if (p % N == 0) begin
        p1_v_neg  = p1_v_neg | cls_neg[p];
        p1_v_pos  = p1_v_pos | cls_pos[p];
        p1_v_zero = p1_v_zero | (~cls_neg[p] & ~cls_pos[p]);
      end else begin
        p1_h_neg  = p1_h_neg | cls_neg[p];
        p1_h_pos  = p1_h_pos | cls_pos[p];
        p1_h_zero = p1_h_zero | (~cls_neg[p] & ~cls_pos[p]);
      end
    end
  end

  genvar gp;

  generate
    for (gp = 1; gp < PIXELS; gp = gp + 1) begin : g_p1_corr
      if (gp % N == 0) begin : g_v
        assign p1_corr[gp-1] = correction(p1_v_neg, p1_v_zero, cls_neg[gp], cls_pos[gp]);
      end else begin : g_h
        assign p1_corr[gp-1] = correction(p1_h_neg, p1_h_zero, cls_neg[gp], cls_pos[gp]);
      end
    end
  endgenerate

  wire [WIDE_W-1:0] p1_dx = pick_diff(p1_h_neg, p1_h_zero, p1_h_pos, cand_of(CORNER_UL, DIR_H));
  wire [WIDE_W-1:0] p1_dy = pick_diff(p1_v_neg, p1_v_zero, p1_v_pos, cand_of(CORNER_UL, DIR_V));
  wire p1_dx_fits = (&p1_dx[WIDE_W-1:P1_DIFF_W-1]) | ~(|p1_dx[WIDE_W-1:P1_DIFF_W-1]);
  wire p1_dy_fits = (&p1_dy[WIDE_W-1:P1_DIFF_W-1]) | ~(|p1_dy[WIDE_W-1:P1_DIFF_W-1]);

  wire [VAL_W-1:0] value_ul = corner_value[CORNER_UL*VAL_W+:VAL_W];
  wire [P1_REF_W-1:0] p1_ref;
  wire p1_ref_fits;

  thb_zcomp_ref_field #(
      .VAL_W  (VAL_W),
      .FIELD_W(P1_REF_W)
  ) u_p1_ref (
      .value       (value_ul),
      .implied_ones(implied_ones),
      .field       (p1_ref),
      .fits        (p1_ref_fits)
  );

  assign p1_ok = p1_all_tol & ~(p1_h_neg & p1_h_pos) & ~(p1_v_neg & p1_v_pos) & p1_dx_fits &
      p1_dy_fits & p1_ref_fits;
  assign p1_record = {p1_corr, p1_dy[P1_DIFF_W-1:0], p1_dx[P1_DIFF_W-1:0], p1_ref};

  // ===========================================================================
  // Two planes, both diagonal configurations
  // ===========================================================================

  wire [1:0] cfg_ok;
  wire [P2_W-1:0] cfg_record[0:1];

  genvar d;
  genvar gi;
  genvar gj;

  generate
    for (d = 0; d < 2; d = d + 1) begin : g_cfg
      localparam CORNER_A = (d == 0) ? CORNER_UL : CORNER_UR;
      localparam CORNER_B = (d == 0) ? CORNER_LR : CORNER_LL;
      localparam COL_A = (d == 0) ? 0 : N - 1;
      localparam COL_B = (d == 0) ? N - 1 : 0;
      localparam REF_A = COL_A;
      localparam REF_B = (N - 1) * N + COL_B;
      localparam [0:0] CFG_BIT = d;

      wire [PIXELS-1:0] in_a = part_mask[d*PIXELS+:PIXELS];
      wire [PIXELS-1:0] neg_a = cls_neg[CORNER_A*PIXELS+:PIXELS];
      wire [PIXELS-1:0] pos_a = cls_pos[CORNER_A*PIXELS+:PIXELS];
      wire [PIXELS-1:0] neg_b = cls_neg[CORNER_B*PIXELS+:PIXELS];
      wire [PIXELS-1:0] pos_b = cls_pos[CORNER_B*PIXELS+:PIXELS];
      wire [PIXELS-1:0] tol_b = cls_tol[CORNER_B*PIXELS+:PIXELS];

      // B capacity from its own corner
      wire [N-1:0] b_column_run;
      wire [PIXELS-1:0] b_capacity;

      assign b_column_run[N-1] = 1'b1;
      for (gj = N - 2; gj >= 0; gj = gj - 1) begin : g_brun
        assign b_column_run[gj] = b_column_run[gj+1] & tol_b[gj*N+COL_B];
      end

      for (gj = 0; gj < N; gj = gj + 1) begin : g_brow
        assign b_capacity[gj*N+COL_B] = b_column_run[gj];
        if (d == 0) begin : g_from_right
          for (gi = N - 2; gi >= 0; gi = gi - 1) begin : g_col
            assign b_capacity[gj*N+gi] = b_capacity[gj*N+gi+1] & tol_b[gj*N+gi];
          end
        end else begin : g_from_left
          for (gi = 1; gi < N; gi = gi + 1) begin : g_col
            assign b_capacity[gj*N+gi] = b_capacity[gj*N+gi-1] & tol_b[gj*N+gi];
          end
        end
      end

      wire feasible = &(in_a | b_capacity);

      // Spread and differentials
      reg a_h_neg;
      reg a_h_zero;
      reg a_h_pos;
      reg a_v_neg;
      reg a_v_zero;
      reg a_v_pos;
      reg b_h_neg;
      reg b_h_zero;
      reg b_h_pos;
      reg b_v_neg;
      reg b_v_zero;
      reg b_v_pos;
      integer q;

      always @(*) begin
        a_h_neg  = 1'b0;
        a_h_zero = 1'b0;
        a_h_pos  = 1'b0;
        a_v_neg  = 1'b0;
        a_v_zero = 1'b0;
        a_v_pos  = 1'b0;
        b_h_neg  = 1'b0;
        b_h_zero = 1'b0;
        b_h_pos  = 1'b0;
        b_v_neg  = 1'b0;
        b_v_zero = 1'b0;
        b_v_pos  = 1'b0;
        for (q = 0; q < PIXELS; q = q + 1) begin
          if (q != REF_A && q % N == COL_A) begin
            a_v_neg  = a_v_neg | (in_a[q] & neg_a[q]);
            a_v_pos  = a_v_pos | (in_a[q] & pos_a[q]);
            a_v_zero = a_v_zero | (in_a[q] & ~neg_a[q] & ~pos_a[q]);
          end else if (q != REF_A) begin
            a_h_neg  = a_h_neg | (in_a[q] & neg_a[q]);
            a_h_pos  = a_h_pos | (in_a[q] & pos_a[q]);
            a_h_zero = a_h_zero | (in_a[q] & ~neg_a[q] & ~pos_a[q]);
          end
          if (q != REF_B && q % N == COL_B) begin
            b_v_neg  = b_v_neg | (~in_a[q] & neg_b[q]);
            b_v_pos  = b_v_pos | (~in_a[q] & pos_b[q]);
            b_v_zero = b_v_zero | (~in_a[q] & ~neg_b[q] & ~pos_b[q]);
          end else if (q != REF_B) begin
            b_h_neg  = b_h_neg | (~in_a[q] & neg_b[q]);
            b_h_pos  = b_h_pos | (~in_a[q] & pos_b[q]);
            b_h_zero = b_h_zero | (~in_a[q] & ~neg_b[q] & ~pos_b[q]);
          end
        end
      end

      wire [WIDE_W-1:0] dx_a = pick_diff(a_h_neg, a_h_zero, a_h_pos, cand_of(CORNER_A, DIR_H));
      wire [WIDE_W-1:0] dy_a = pick_diff(a_v_neg, a_v_zero, a_v_pos, cand_of(CORNER_A, DIR_V));
      wire [WIDE_W-1:0] dx_b = pick_diff(b_h_neg, b_h_zero, b_h_pos, cand_of(CORNER_B, DIR_H));
      wire [WIDE_W-1:0] dy_b = pick_diff(b_v_neg, b_v_zero, b_v_pos, cand_of(CORNER_B, DIR_V));

      wire diffs_fit = ((&dx_a[WIDE_W-1:P2_DIFF_W-1]) | ~(|dx_a[WIDE_W-1:P2_DIFF_W-1])) &
          ((&dy_a[WIDE_W-1:P2_DIFF_W-1]) | ~(|dy_a[WIDE_W-1:P2_DIFF_W-1])) &
          ((&dx_b[WIDE_W-1:P2_DIFF_W-1]) | ~(|dx_b[WIDE_W-1:P2_DIFF_W-1])) &
          ((&dy_b[WIDE_W-1:P2_DIFF_W-1]) | ~(|dy_b[WIDE_W-1:P2_DIFF_W-1]));

      wire spread_ok = ~(a_h_neg & a_h_pos) & ~(a_v_neg & a_v_pos) & ~(b_h_neg & b_h_pos) &
          ~(b_v_neg & b_v_pos);

      // Corrections in raster order without the two reference pixels
      wire [P2_CORR_W-1:0] corr;

      for (gi = 0; gi < PIXELS; gi = gi + 1) begin : g_corr
        localparam SKIP = ((REF_A < gi) ? 1 : 0) + ((REF_B < gi) ? 1 : 0);
        if (gi != REF_A && gi != REF_B) begin : g_bit
          localparam IS_V_A = ((gi % N) == COL_A) ? 1 : 0;
          localparam IS_V_B = ((gi % N) == COL_B) ? 1 : 0;
          wire corr_a = (IS_V_A != 0) ? correction(
              a_v_neg, a_v_zero, neg_a[gi], pos_a[gi]
          ) : correction(
              a_h_neg, a_h_zero, neg_a[gi], pos_a[gi]
          );
          wire corr_b = (IS_V_B != 0) ? correction(
              b_v_neg, b_v_zero, neg_b[gi], pos_b[gi]
          ) : correction(
              b_h_neg, b_h_zero, neg_b[gi], pos_b[gi]
          );
          assign corr[gi-SKIP] = in_a[gi] ? corr_a : corr_b;
        end
      end

      // Reference values
      wire [P2_REF_A_W-1:0] ref_a;
      wire [P2_REF_B_W-1:0] ref_b;
      wire ref_a_fits;
      wire ref_b_fits;

      thb_zcomp_ref_field #(
          .VAL_W  (VAL_W),
          .FIELD_W(P2_REF_A_W)
      ) u_ref_a (
          .value       (corner_value[CORNER_A*VAL_W+:VAL_W]),
          .implied_ones(implied_ones),
          .field       (ref_a),
          .fits        (ref_a_fits)
      );

      thb_zcomp_ref_field #(
          .VAL_W  (VAL_W),
          .FIELD_W(P2_REF_B_W)
      ) u_ref_b (
          .value       (corner_value[CORNER_B*VAL_W+:VAL_W]),
          .implied_ones(implied_ones),
          .field       (ref_b),
          .fits        (ref_b_fits)
      );

      // Break points, counted from plane A's side
      wire [BP_W-1:0] break_points;

      if (N == 8) begin : g_bp8
        wire by_columns = &in_a[N-1:0];
        wire [23:0] entries;
        for (gj = 0; gj < N; gj = gj + 1) begin : g_entry
          wire [N-1:0] column_bits;
          for (gi = 0; gi < N; gi = gi + 1) begin : g_bits
            assign column_bits[gi] = in_a[gi*N+((d==0)?gj : N-1-gj)];
          end
          wire [COUNT_W-1:0] row_count = count_ones(in_a[gj*N+:N]);
          wire [COUNT_W-1:0] column_less = count_ones(column_bits) - 3'd1;
          assign entries[gj*3+:3] = by_columns ? column_less : row_count;
        end
        assign break_points = {1'b0, entries, by_columns};
      end else begin : g_bp4
        wire [11:0] counts = {
          count_ones(in_a[12+:4]),
          count_ones(in_a[8+:4]),
          count_ones(in_a[4+:4]),
          count_ones(in_a[0+:4])
        };
        thb_zbp_encode u_encode (
            .counts(counts),
            .index (break_points)
        );
      end

      wire [(N == 8 ? 27 : 8)-1:0] head;
      if (N == 8) begin : g_head8
        assign head = {break_points, CFG_BIT};
      end else begin : g_head4
        assign head = {CFG_BIT, break_points};
      end

      assign cfg_ok[d] = feasible & spread_ok & diffs_fit & ref_a_fits & ref_b_fits;
      assign cfg_record[d] = {
        corr,
        dy_b[P2_DIFF_W-1:0],
        dx_b[P2_DIFF_W-1:0],
        dy_a[P2_DIFF_W-1:0],
        dx_a[P2_DIFF_W-1:0],
        ref_b,
        ref_a,
        head
      };
    end
  endgenerate

  assign p2_ok = cfg_ok[0] | cfg_ok[1];
  assign p2_record = cfg_ok[0] ? cfg_record[0] : cfg_record[1];

endmodule
