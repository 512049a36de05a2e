// =============================================================================
// thb_zcomp_region.v
// Plane classification and fit of one region
// =============================================================================

module thb_zcomp_region #(
    parameter N      = 8,
    parameter OX     = 0,
    parameter OY     = 0,
    parameter VAL_W  = 24,
    parameter STEP_W = VAL_W + 1,
    parameter CAND_W = VAL_W + 2,
    parameter P1_W   = (N == 8) ? 127 : 64,
    parameter P2_W   = (N == 8) ? 192 : 128
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 anchor_load,
    input  wire [ 64*VAL_W-1:0] block_value,
    input  wire                 step_valid,
    input  wire [          1:0] step_beat,
    input  wire [14*STEP_W-1:0] step_h,
    input  wire [ 8*STEP_W-1:0] step_v,
    input  wire                 f1_load,
    input  wire                 implied_ones,
    output reg                  p1_ok_reg,
    output reg  [     P1_W-1:0] p1_record_reg,
    output reg                  p2_ok_reg,
    output reg  [     P2_W-1:0] p2_record_reg
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam PIXELS = N * N;
  localparam CORNERS = 4;
  localparam ANCHORS = 2 * CORNERS;
  localparam integer FIRST_BEAT_VALUE = OY / 2;
  localparam integer LAST_LOCAL_VALUE = N / 2 - 1;
  localparam [1:0] FIRST_BEAT = FIRST_BEAT_VALUE[1:0];
  localparam [1:0] LAST_LOCAL_BEAT = LAST_LOCAL_VALUE[1:0];

  // Corner order UL, UR, LL, LR; direction order horizontal, vertical
  function integer ref_col;
    input integer corner;
    begin
      ref_col = (corner % 2 == 1) ? N - 1 : 0;
    end
  endfunction

  function integer column_slot;
    input integer column;
    begin
      if (column == 0) column_slot = 0;
      else if (column == 3) column_slot = 1;
      else if (column == 4) column_slot = 2;
      else column_slot = 3;
    end
  endfunction

  function [VAL_W-1:0] pixel;
    input integer x;
    input integer y;
    begin
      pixel = block_value[(8*y+x)*VAL_W+:VAL_W];
    end
  endfunction

  function [STEP_W-1:0] diff;
    input [VAL_W-1:0] later;
    input [VAL_W-1:0] earlier;
    begin
      diff = {1'b0, later} - {1'b0, earlier};
    end
  endfunction

  // ===========================================================================
  // Anchors, loaded with beat 0
  // ===========================================================================

  reg [STEP_W-1:0] anchor_reg[0:ANCHORS-1];
  reg [ VAL_W-1:0] corner_reg[0:CORNERS-1];

  always @(posedge clk) begin
    if (anchor_load) begin
      anchor_reg[0] <= diff(pixel(OX + 1, OY), pixel(OX, OY));
      anchor_reg[1] <= diff(pixel(OX, OY + 1), pixel(OX, OY));
      anchor_reg[2] <= diff(pixel(OX + N - 1, OY), pixel(OX + N - 2, OY));
      anchor_reg[3] <= diff(pixel(OX + N - 1, OY + 1), pixel(OX + N - 1, OY));
      anchor_reg[4] <= diff(pixel(OX + 1, OY + N - 1), pixel(OX, OY + N - 1));
      anchor_reg[5] <= diff(pixel(OX, OY + N - 1), pixel(OX, OY + N - 2));
      anchor_reg[6] <= diff(pixel(OX + N - 1, OY + N - 1), pixel(OX + N - 2, OY + N - 1));
      anchor_reg[7] <= diff(pixel(OX + N - 1, OY + N - 1), pixel(OX + N - 1, OY + N - 2));
      corner_reg[0] <= pixel(OX, OY);
      corner_reg[1] <= pixel(OX + N - 1, OY);
      corner_reg[2] <= pixel(OX, OY + N - 1);
      corner_reg[3] <= pixel(OX + N - 1, OY + N - 1);
    end
  end

  // ===========================================================================
  // Classification against the anchors
  // ===========================================================================

  // Per row and corner: horizontal classes at the predicted pixel, the
  // vertical class of a top corner at its own row, and the vertical class of a
  // bottom corner, which belongs to the pixel one row up.
  reg              class_valid_reg;
  reg  [      1:0] class_beat_reg;
  reg  [4*N*2-1:0] class_neg_reg;
  reg  [4*N*2-1:0] class_pos_reg;
  reg  [4*N*2-1:0] class_tol_reg;
  reg  [  2*2-1:0] up_neg_reg;
  reg  [  2*2-1:0] up_pos_reg;
  reg  [  2*2-1:0] up_tol_reg;

  wire [4*N*2-1:0] class_neg_next;
  wire [4*N*2-1:0] class_pos_next;
  wire [4*N*2-1:0] class_tol_next;
  wire [  2*2-1:0] up_neg_next;
  wire [  2*2-1:0] up_pos_next;
  wire [  2*2-1:0] up_tol_next;

  wire             region_beat;

  genvar gr;
  genvar gk;
  genvar gi;

  generate
    if (N == 8) begin : g_whole
      assign region_beat = 1'b1;
    end else begin : g_half
      assign region_beat = (step_beat[1] == FIRST_BEAT[1]);
    end

    for (gr = 0; gr < 2; gr = gr + 1) begin : g_row
      wire first_row = (step_beat == FIRST_BEAT) && (gr == 0);

      for (gk = 0; gk < CORNERS; gk = gk + 1) begin : g_corner
        localparam RIGHT = gk % 2;
        localparam BOTTOM = gk / 2;
        localparam COL = OX + ((RIGHT == 1) ? N - 1 : 0);
        localparam BASE = (gr * CORNERS + gk) * N;

        wire [STEP_W-1:0] anchor_h = anchor_reg[2*gk];
        wire [STEP_W-1:0] anchor_v = anchor_reg[2*gk+1];

        // Horizontal steps of the region, orig step x between x-1 and x
        for (gi = 1; gi < N; gi = gi + 1) begin : g_h
          localparam PIX = (RIGHT == 1) ? gi - 1 : gi;
          wire [STEP_W:0] error = {
            step_h[(gr*7+OX+gi-1)*STEP_W+STEP_W-1], step_h[(gr*7+OX+gi-1)*STEP_W+:STEP_W]
          } - {anchor_h[STEP_W-1], anchor_h};
          wire is_zero = (error == {(STEP_W + 1) {1'b0}});
          wire is_up = (error == {{STEP_W{1'b0}}, 1'b1});
          wire is_down = (error == {(STEP_W + 1) {1'b1}});
          assign class_tol_next[BASE+PIX] = is_zero | is_up | is_down;
          assign class_neg_next[BASE+PIX] = (RIGHT == 1) ? is_up : is_down;
          assign class_pos_next[BASE+PIX] = (RIGHT == 1) ? is_down : is_up;
        end

        // Vertical step on the reference column
        wire [STEP_W-1:0] vstep = step_v[(gr*4+column_slot(COL))*STEP_W+:STEP_W];
        wire [STEP_W:0] verror = {vstep[STEP_W-1], vstep} - {anchor_v[STEP_W-1], anchor_v};
        wire v_zero = (verror == {(STEP_W + 1) {1'b0}});
        wire v_up = (verror == {{STEP_W{1'b0}}, 1'b1});
        wire v_down = (verror == {(STEP_W + 1) {1'b1}});

        if (BOTTOM == 0) begin : g_top
          assign class_tol_next[BASE+COL-OX] = first_row | v_zero | v_up | v_down;
          assign class_neg_next[BASE+COL-OX] = ~first_row & v_down;
          assign class_pos_next[BASE+COL-OX] = ~first_row & v_up;
        end else begin : g_bottom
          assign class_tol_next[BASE+COL-OX] = 1'b1;
          assign class_neg_next[BASE+COL-OX] = 1'b0;
          assign class_pos_next[BASE+COL-OX] = 1'b0;
          assign up_tol_next[gr*2+gk-2] = v_zero | v_up | v_down;
          assign up_neg_next[gr*2+gk-2] = v_up;
          assign up_pos_next[gr*2+gk-2] = v_down;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      class_valid_reg <= 1'b0;
    end else begin
      class_valid_reg <= step_valid & region_beat;
    end
  end

  always @(posedge clk) begin
    class_beat_reg <= step_beat;
    class_neg_reg  <= class_neg_next;
    class_pos_reg  <= class_pos_next;
    class_tol_reg  <= class_tol_next;
    up_neg_reg     <= up_neg_next;
    up_pos_reg     <= up_pos_next;
    up_tol_reg     <= up_tol_next;
  end

  // ===========================================================================
  // Greedy partition and result arrays
  // ===========================================================================

  wire           result_write = class_valid_reg;
  wire           restart = (class_beat_reg == FIRST_BEAT);
  wire [    1:0] local_beat = class_beat_reg - FIRST_BEAT;

  reg  [    1:0] column_run_reg;
  reg  [2*N-1:0] part_row_reg;

  wire [2*N-1:0] part_lo;
  wire [2*N-1:0] part_hi;
  wire [    1:0] run_lo;
  wire [    1:0] run_hi;

  genvar gd;

  generate
    for (gd = 0; gd < 2; gd = gd + 1) begin : g_part
      localparam KA = gd;
      localparam COL_A = (gd == 0) ? 0 : N - 1;
      localparam COL_B = N - 1 - COL_A;

      wire [N-1:0] tol_lo = class_tol_reg[(0*CORNERS+KA)*N+:N];
      wire [N-1:0] tol_hi = class_tol_reg[(1*CORNERS+KA)*N+:N];
      wire run_in = restart ? 1'b1 : column_run_reg[gd];
      wire [N-1:0] mask_in = restart ? {N{1'b1}} : part_row_reg[gd*N+:N];

      assign run_lo[gd] = run_in & tol_lo[COL_A];
      assign run_hi[gd] = run_lo[gd] & tol_hi[COL_A];

      wire [N-1:0] cap_lo;
      wire [N-1:0] cap_hi;

      assign cap_lo[COL_A] = run_lo[gd];
      assign cap_hi[COL_A] = run_hi[gd];

      if (gd == 0) begin : g_left
        for (gi = 1; gi < N; gi = gi + 1) begin : g_cap
          assign cap_lo[gi] = cap_lo[gi-1] & tol_lo[gi];
          assign cap_hi[gi] = cap_hi[gi-1] & tol_hi[gi];
        end
      end else begin : g_right
        for (gi = N - 2; gi >= 0; gi = gi - 1) begin : g_cap
          assign cap_lo[gi] = cap_lo[gi+1] & tol_lo[gi];
          assign cap_hi[gi] = cap_hi[gi+1] & tol_hi[gi];
        end
      end

      // The last row never takes B's reference pixel
      wire last_pair = (local_beat == LAST_LOCAL_BEAT);
      wire [N-1:0] keep_hi = last_pair ? ~({{(N - 1) {1'b0}}, 1'b1} << COL_B) : {N{1'b1}};

      assign part_lo[gd*N+:N] = mask_in & cap_lo;
      assign part_hi[gd*N+:N] = part_lo[gd*N+:N] & cap_hi & keep_hi;
    end
  endgenerate

  always @(posedge clk) begin
    if (result_write) begin
      column_run_reg <= run_hi;
      part_row_reg   <= part_hi;
    end
  end

  reg [4*PIXELS-1:0] res_neg_reg;
  reg [4*PIXELS-1:0] res_pos_reg;
  reg [4*PIXELS-1:0] res_tol_reg;
  reg [2*PIXELS-1:0] res_part_reg;
  reg [24*CAND_W-1:0] res_cand_reg;
  reg [4*VAL_W-1:0] res_corner_reg;

  integer r;
  integer k;
  integer i;

  always @(posedge clk) begin
    if (result_write) begin
      for (r = 0; r < 2; r = r + 1) begin
        for (k = 0; k < CORNERS; k = k + 1) begin
          for (i = 0; i < N; i = i + 1) begin
            if (!(k >= 2 && i == ref_col(k))) begin
              res_neg_reg[k*PIXELS+(2*local_beat+r)*N+i] <= class_neg_reg[(r*CORNERS+k)*N+i];
              res_pos_reg[k*PIXELS+(2*local_beat+r)*N+i] <= class_pos_reg[(r*CORNERS+k)*N+i];
              res_tol_reg[k*PIXELS+(2*local_beat+r)*N+i] <= class_tol_reg[(r*CORNERS+k)*N+i];
            end
          end
          if (k >= 2 && (local_beat != 2'd0 || r == 1)) begin
            res_neg_reg[k*PIXELS+(2*local_beat+r-1)*N+ref_col(k)] <= up_neg_reg[r*2+k-2];
            res_pos_reg[k*PIXELS+(2*local_beat+r-1)*N+ref_col(k)] <= up_pos_reg[r*2+k-2];
            res_tol_reg[k*PIXELS+(2*local_beat+r-1)*N+ref_col(k)] <= up_tol_reg[r*2+k-2];
          end
        end
        for (k = 0; k < 2; k = k + 1) begin
          for (i = 0; i < N; i = i + 1) begin
            if (r == 0) res_part_reg[k*PIXELS+(2*local_beat)*N+i] <= part_lo[k*N+i];
            else res_part_reg[k*PIXELS+(2*local_beat+1)*N+i] <= part_hi[k*N+i];
          end
        end
      end
    end
  end

  // Candidate differentials in each corner's own frame
  wire [24*CAND_W-1:0] cand_next;

  generate
    for (gk = 0; gk < ANCHORS; gk = gk + 1) begin : g_cand
      localparam CORNER = gk / 2;
      localparam DIR = gk % 2;
      localparam FLIP = (DIR == 0) ? (CORNER % 2) : (CORNER / 2);
      wire [STEP_W-1:0] anchor = anchor_reg[gk];
      wire [CAND_W-1:0] wide = {anchor[STEP_W-1], anchor};
      wire [CAND_W-1:0] own = (FLIP == 1) ? ({CAND_W{1'b0}} - wide) : wide;
      assign cand_next[(3*gk+0)*CAND_W+:CAND_W] = own - {{(CAND_W - 1) {1'b0}}, 1'b1};
      assign cand_next[(3*gk+1)*CAND_W+:CAND_W] = own;
      assign cand_next[(3*gk+2)*CAND_W+:CAND_W] = own + {{(CAND_W - 1) {1'b0}}, 1'b1};
    end
  endgenerate

  always @(posedge clk) begin
    if (result_write && restart) begin
      res_cand_reg   <= cand_next;
      res_corner_reg <= {corner_reg[3], corner_reg[2], corner_reg[1], corner_reg[0]};
    end
  end

  // ===========================================================================
  // Fit and result register
  // ===========================================================================

  wire            p1_ok;
  wire [P1_W-1:0] p1_record;
  wire            p2_ok;
  wire [P2_W-1:0] p2_record;

  thb_zcomp_fit #(
      .N    (N),
      .VAL_W(VAL_W)
  ) u_fit (
      .cls_neg     (res_neg_reg),
      .cls_pos     (res_pos_reg),
      .cls_tol     (res_tol_reg),
      .part_mask   (res_part_reg),
      .cand        (res_cand_reg),
      .corner_value(res_corner_reg),
      .implied_ones(implied_ones),
      .p1_ok       (p1_ok),
      .p1_record   (p1_record),
      .p2_ok       (p2_ok),
      .p2_record   (p2_record)
  );

  always @(posedge clk) begin
    if (f1_load) begin
      p1_ok_reg     <= p1_ok;
      p1_record_reg <= p1_record;
      p2_ok_reg     <= p2_ok;
      p2_record_reg <= p2_record;
    end
  end

endmodule
