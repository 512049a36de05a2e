// =============================================================================
// thb_zdecomp_lane.v
// One pixel of a decoded beat
// =============================================================================

module thb_zdecomp_lane (
    input  wire        clk,
    input  wire        use_word,
    input  wire [31:0] word,
    input  wire        use_plane,
    input  wire        narrow,
    input  wire        subtiles,
    input  wire        plane_b,
    input  wire        diagonal,
    input  wire [ 2:0] column,
    input  wire [ 2:0] row,
    input  wire [23:0] ref_a,
    input  wire [23:0] ref_b,
    input  wire [19:0] dx_a,
    input  wire [19:0] dy_a,
    input  wire [19:0] dx_b,
    input  wire [19:0] dy_b,
    input  wire [ 3:0] count,
    input  wire        use_offset,
    input  wire        long_offset,
    input  wire [15:0] offset,
    input  wire [31:0] zmin,
    input  wire [31:0] zmax,
    input  wire [31:0] span,
    output wire [31:0] value,
    output wire        bad
);

  localparam WORD_W = 32;
  localparam TERM_W = 24;
  localparam SUM_W = 34;
  localparam COORD_W = 3;
  localparam DIST_W = 15;

  // ===========================================================================
  // Plane terms
  // ===========================================================================

  wire [COORD_W-1:0] last = subtiles ? 3'd3 : 3'd7;
  wire [COORD_W-1:0] x_a = diagonal ? (last - column) : column;
  wire [COORD_W-1:0] x_b = diagonal ? column : (last - column);
  wire [COORD_W-1:0] frame_x = plane_b ? x_b : x_a;
  wire [COORD_W-1:0] frame_y = plane_b ? (last - row) : row;
  wire [23:0] plane_ref = plane_b ? ref_b : ref_a;
  wire [19:0] plane_dx = plane_b ? dx_b : dx_a;
  wire [19:0] plane_dy = plane_b ? dy_b : dy_a;

  wire signed [TERM_W-1:0] term_x = $signed({1'b0, frame_x}) * $signed(plane_dx);
  wire signed [TERM_W-1:0] term_y = $signed({1'b0, frame_y}) * $signed(plane_dy);

  // ===========================================================================
  // Offset terms
  // ===========================================================================

  wire near_max = long_offset ? offset[15] : offset[11];
  wire [DIST_W-1:0] distance = long_offset ? offset[14:0] : {4'd0, offset[10:0]};
  wire [TERM_W-1:0] step = {{(TERM_W - DIST_W) {1'b0}}, distance};
  wire too_far = (span[WORD_W-1:DIST_W] == 17'd0) & (span[DIST_W-1:0] < distance);

  // ===========================================================================
  // First stage
  // ===========================================================================

  reg [WORD_W-1:0] base_reg;
  reg [TERM_W-1:0] term_x_reg;
  reg [TERM_W-1:0] term_y_reg;
  reg [3:0] count_reg;
  reg range_reg;
  reg narrow_reg;
  reg far_reg;

  always @(posedge clk) begin
    base_reg   <= {WORD_W{1'b0}};
    term_x_reg <= {TERM_W{1'b0}};
    term_y_reg <= {TERM_W{1'b0}};
    count_reg  <= 4'd0;
    range_reg  <= use_plane;
    narrow_reg <= narrow;
    far_reg    <= use_offset & too_far;

    if (use_word) begin
      base_reg <= word;
    end else if (use_plane) begin
      base_reg   <= {8'd0, plane_ref};
      term_x_reg <= term_x;
      term_y_reg <= term_y;
      count_reg  <= count;
    end else if (use_offset) begin
      base_reg   <= near_max ? zmax : zmin;
      term_x_reg <= near_max ? (~step + 1'b1) : step;
    end
  end

  // ===========================================================================
  // Second stage
  // ===========================================================================

  wire [SUM_W-1:0] sum = {2'd0, base_reg} + {{(SUM_W - TERM_W) {term_x_reg[TERM_W-1]}}, term_x_reg}
                       + {{(SUM_W - TERM_W) {term_y_reg[TERM_W-1]}}, term_y_reg}
                       + {{(SUM_W - 4) {1'b0}}, count_reg};

  // Plane values must land in 0 to 2^W - 1
  wire out_of_range = sum[SUM_W-1] | (narrow_reg ? (|sum[SUM_W-2:16]) : (|sum[SUM_W-2:24]));

  reg [WORD_W-1:0] value_reg;
  reg bad_reg;

  always @(posedge clk) begin
    value_reg <= sum[WORD_W-1:0];
    bad_reg   <= far_reg | (range_reg & out_of_range);
  end

  assign value = value_reg;
  assign bad   = bad_reg;

endmodule
