// =============================================================================
// thb_zcomp_stats.v
// Block minimum, maximum and clear match
// =============================================================================

`include "thb_defs.vh"

module thb_zcomp_stats (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            beat_valid,
    input  wire            beat_slot,
    input  wire [     1:0] beat_index,
    input  wire [     1:0] beat_format,
    input  wire [    31:0] beat_clear,
    input  wire [   511:0] beat_data,
    output wire [2*32-1:0] slot_min,
    output wire [2*32-1:0] slot_max,
    output wire [     1:0] slot_clear_match,
    output wire [     1:0] slot_upper_zero
);

  localparam VALUES = 32;
  localparam GROUPS = 4;

  // ===========================================================================
  // Values of one beat, registered
  // ===========================================================================

  // Values and matches are taken from the port side, so the tree below starts
  // from registers and the format select does not fan out inside it.
  wire d16 = (beat_format == `THB_ZFMT_D16);
  wire d24 = (beat_format == `THB_ZFMT_D24);
  wire [31:0] beat_value[0:VALUES-1];
  wire [15:0] half_match;
  wire [15:0] word_match;
  wire [15:0] upper_clear;

  genvar gv;

  generate
    for (gv = 0; gv < VALUES; gv = gv + 1) begin : g_value
      wire [31:0] word = beat_data[(gv%16)*32+:32];
      wire [15:0] half = beat_data[gv*16+:16];
      assign beat_value[gv] = d16 ? {16'd0, half} : (d24 ? {8'd0, word[23:0]} : word);
    end
    for (gv = 0; gv < 16; gv = gv + 1) begin : g_match
      assign half_match[gv] = (beat_data[gv*32+:16] == beat_clear[15:0]) &&
          (beat_data[gv*32+16+:16] == beat_clear[15:0]);
      assign word_match[gv] = (beat_data[gv*32+:32] == beat_clear);
      assign upper_clear[gv] = (beat_data[gv*32+24+:8] == 8'd0);
    end
  endgenerate

  reg            in_valid_reg;
  reg            in_slot_reg;
  reg     [ 1:0] in_index_reg;
  reg     [31:0] value        [0:VALUES-1];
  reg            in_clear_reg;
  reg            in_upper_reg;

  integer        v;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= beat_valid;
    end
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      in_slot_reg  <= beat_slot;
      in_index_reg <= beat_index;
      for (v = 0; v < VALUES; v = v + 1) value[v] <= beat_value[v];
      in_clear_reg <= d16 ? (&half_match) : (&word_match);
      in_upper_reg <= &upper_clear;
    end
  end

  // Three tree levels, 32 values to 4
  function [31:0] min2;
    input [31:0] a;
    input [31:0] b;
    begin
      min2 = (b < a) ? b : a;
    end
  endfunction

  function [31:0] max2;
    input [31:0] a;
    input [31:0] b;
    begin
      max2 = (b > a) ? b : a;
    end
  endfunction

  wire [31:0] level1_min[0:15];
  wire [31:0] level1_max[0:15];
  wire [31:0] level2_min[0:7];
  wire [31:0] level2_max[0:7];
  wire [31:0] group_min[0:GROUPS-1];
  wire [31:0] group_max[0:GROUPS-1];

  generate
    for (gv = 0; gv < 16; gv = gv + 1) begin : g_level1
      assign level1_min[gv] = min2(value[2*gv], value[2*gv+1]);
      assign level1_max[gv] = max2(value[2*gv], value[2*gv+1]);
    end
    for (gv = 0; gv < 8; gv = gv + 1) begin : g_level2
      assign level2_min[gv] = min2(level1_min[2*gv], level1_min[2*gv+1]);
      assign level2_max[gv] = max2(level1_max[2*gv], level1_max[2*gv+1]);
    end
    for (gv = 0; gv < GROUPS; gv = gv + 1) begin : g_level3
      assign group_min[gv] = min2(level2_min[2*gv], level2_min[2*gv+1]);
      assign group_max[gv] = max2(level2_max[2*gv], level2_max[2*gv+1]);
    end
  endgenerate

  integer        g;

  reg            part_valid_reg;
  reg            part_slot_reg;
  reg     [ 1:0] part_index_reg;
  reg     [31:0] part_min_reg   [0:GROUPS-1];
  reg     [31:0] part_max_reg   [0:GROUPS-1];
  reg            part_clear_reg;
  reg            part_upper_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_valid_reg <= 1'b0;
    end else begin
      part_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      part_slot_reg  <= in_slot_reg;
      part_index_reg <= in_index_reg;
      for (g = 0; g < GROUPS; g = g + 1) begin
        part_min_reg[g] <= group_min[g];
        part_max_reg[g] <= group_max[g];
      end
      part_clear_reg <= in_clear_reg;
      part_upper_reg <= in_upper_reg;
    end
  end

  // ===========================================================================
  // Beat result folded into the slot
  // ===========================================================================

  wire [31:0] beat_min = min2(
      min2(part_min_reg[0], part_min_reg[1]), min2(part_min_reg[2], part_min_reg[3])
  );
  wire [31:0] beat_max = max2(
      max2(part_max_reg[0], part_max_reg[1]), max2(part_max_reg[2], part_max_reg[3])
  );

  reg [31:0] min_reg[0:1];
  reg [31:0] max_reg[0:1];
  reg [1:0] clear_reg;
  reg [1:0] upper_reg;

  wire first = (part_index_reg == 2'd0);

  always @(posedge clk) begin
    if (part_valid_reg) begin
      if (first || beat_min < min_reg[part_slot_reg]) min_reg[part_slot_reg] <= beat_min;
      if (first || beat_max > max_reg[part_slot_reg]) max_reg[part_slot_reg] <= beat_max;
      clear_reg[part_slot_reg] <= part_clear_reg & (first | clear_reg[part_slot_reg]);
      upper_reg[part_slot_reg] <= part_upper_reg & (first | upper_reg[part_slot_reg]);
    end
  end

  assign slot_min         = {min_reg[1], min_reg[0]};
  assign slot_max         = {max_reg[1], max_reg[0]};
  assign slot_clear_match = clear_reg;
  assign slot_upper_zero  = upper_reg;

endmodule
