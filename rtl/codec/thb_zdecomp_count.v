// =============================================================================
// thb_zdecomp_count.v
// Correction bit sums along plane traversals
// =============================================================================

module thb_zdecomp_count #(
    parameter N = 8
) (
    input  wire [  N*N-2:0] corr,
    input  wire             two_plane,
    input  wire             diagonal,
    input  wire [  N*N-1:0] plane_b,
    output wire [4*N*N-1:0] count
);

  localparam AREA = N * N;
  localparam LAST = N - 1;
  localparam SUM_W = 4;

  function [SUM_W-1:0] ones;
    input [7:0] flags;
    integer k;
    begin
      ones = {SUM_W{1'b0}};
      for (k = 0; k < 8; k = k + 1) begin
        ones = ones + {{(SUM_W - 1) {1'b0}}, flags[k]};
      end
    end
  endfunction

  // ===========================================================================
  // Correction map in raster order
  // ===========================================================================

  // Reference pixels carry no stored bit and read as zero
  wire [AREA-1:0] bits;

  genvar u;
  generate
    for (u = 0; u < AREA; u = u + 1) begin : g_map
      wire one_bit;
      wire ul_bit;
      wire ur_bit;

      if (u == 0) begin : g_first
        assign one_bit = 1'b0;
        assign ul_bit  = 1'b0;
        assign ur_bit  = corr[u];
      end else if (u < LAST) begin : g_top
        assign one_bit = corr[u-1];
        assign ul_bit  = corr[u-1];
        assign ur_bit  = corr[u];
      end else if (u == LAST) begin : g_top_right
        assign one_bit = corr[u-1];
        assign ul_bit  = corr[u-1];
        assign ur_bit  = 1'b0;
      end else if (u < AREA - N) begin : g_middle
        assign one_bit = corr[u-1];
        assign ul_bit  = corr[u-1];
        assign ur_bit  = corr[u-1];
      end else if (u == AREA - N) begin : g_bottom_left
        assign one_bit = corr[u-1];
        assign ul_bit  = corr[u-1];
        assign ur_bit  = 1'b0;
      end else if (u < AREA - 1) begin : g_bottom
        assign one_bit = corr[u-1];
        assign ul_bit  = corr[u-1];
        assign ur_bit  = corr[u-2];
      end else begin : g_last
        assign one_bit = corr[u-1];
        assign ul_bit  = 1'b0;
        assign ur_bit  = corr[u-2];
      end

      assign bits[u] = !two_plane ? one_bit : (diagonal ? ur_bit : ul_bit);
    end
  endgenerate

  // ===========================================================================
  // Row and column sums
  // ===========================================================================

  // Left sums cover columns 1 to i and right sums columns i to N-2, the same
  // for rows in the two edge columns.
  genvar i;
  genvar j;
  generate
    for (j = 0; j < N; j = j + 1) begin : g_row
      wire [7:0] row_bits = {{(8 - N) {1'b0}}, bits[N*j+:N]};
      wire [7:0] left_col;
      wire [7:0] right_col;
      wire [7:0] from_top = (8'd2 << j) - 8'd2;
      wire [7:0] from_bottom = (j < LAST) ? ((8'd1 << LAST) - (8'd1 << j)) : 8'd0;
      wire [SUM_W-1:0] top_left = ones(left_col & from_top);
      wire [SUM_W-1:0] top_right = ones(right_col & from_top);
      wire [SUM_W-1:0] bottom_left = ones(left_col & from_bottom);
      wire [SUM_W-1:0] bottom_right = ones(right_col & from_bottom);

      for (i = 0; i < 8; i = i + 1) begin : g_col
        if (i < N) begin : g_used
          assign left_col[i]  = bits[N*i];
          assign right_col[i] = bits[N*i+LAST];
        end else begin : g_unused
          assign left_col[i]  = 1'b0;
          assign right_col[i] = 1'b0;
        end
      end

      for (i = 0; i < N; i = i + 1) begin : g_pixel
        wire [7:0] to_left = (8'd2 << i) - 8'd2;
        wire [7:0] to_right = (i < LAST) ? ((8'd1 << LAST) - (8'd1 << i)) : 8'd0;
        wire [SUM_W-1:0] left = ones(row_bits & to_left);
        wire [SUM_W-1:0] right = ones(row_bits & to_right);

        // Plane A grows from UL (d = 0) or UR, plane B from LR or LL
        wire [SUM_W-1:0] sum_a = diagonal ? (right + top_right) : (left + top_left);
        wire [SUM_W-1:0] sum_b = diagonal ? (left + bottom_left) : (right + bottom_right);

        assign count[SUM_W*(N*j+i)+:SUM_W] = plane_b[N*j+i] ? sum_b : sum_a;
      end
    end
  endgenerate

endmodule
