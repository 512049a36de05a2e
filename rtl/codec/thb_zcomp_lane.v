// =============================================================================
// thb_zcomp_lane.v
// Plane modes of one 8 by 8 tile
// =============================================================================

module thb_zcomp_lane #(
    parameter VAL_W    = 24,
    parameter STEP_W   = VAL_W + 1,
    parameter SUBTILES = 4
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                rd_valid,
    input  wire [         1:0] rd_beat,
    input  wire [16*VAL_W-1:0] rd_rows,
    input  wire [ 8*VAL_W-1:0] rd_prev_row,
    input  wire [64*VAL_W-1:0] block_value,
    input  wire                f1_load,
    input  wire                implied_ones,
    output wire                tile_p1_ok,
    output wire [       126:0] tile_p1_record,
    output wire                tile_p2_ok,
    output wire [       191:0] tile_p2_record,
    output wire [         3:0] sub_p1_ok,
    output wire [    4*64-1:0] sub_p1_record,
    output wire [         3:0] sub_p2_ok,
    output wire [   4*128-1:0] sub_p2_record
);

  // ===========================================================================
  // Steps of two rows
  // ===========================================================================

  function [VAL_W-1:0] row_pixel;
    input integer row;
    input integer x;
    begin
      if (row < 0) row_pixel = rd_prev_row[x*VAL_W+:VAL_W];
      else row_pixel = rd_rows[(8*row+x)*VAL_W+:VAL_W];
    end
  endfunction

  function integer slot_column;
    input integer slot;
    begin
      if (slot == 0) slot_column = 0;
      else if (slot == 1) slot_column = 3;
      else if (slot == 2) slot_column = 4;
      else slot_column = 7;
    end
  endfunction

  wire [14*STEP_W-1:0] step_h_next;
  wire [ 8*STEP_W-1:0] step_v_next;

  genvar gr;
  genvar gx;

  generate
    for (gr = 0; gr < 2; gr = gr + 1) begin : g_row
      for (gx = 1; gx < 8; gx = gx + 1) begin : g_h
        assign step_h_next[(gr*7+gx-1)*STEP_W+:STEP_W] = {1'b0, row_pixel(
            gr, gx
        )} - {1'b0, row_pixel(
            gr, gx - 1
        )};
      end
      for (gx = 0; gx < 4; gx = gx + 1) begin : g_v
        assign step_v_next[(gr*4+gx)*STEP_W+:STEP_W] = {1'b0, row_pixel(
            gr, slot_column(gx)
        )} - {1'b0, row_pixel(
            gr - 1, slot_column(gx)
        )};
      end
    end
  endgenerate

  reg                 step_valid_reg;
  reg [          1:0] step_beat_reg;
  reg [14*STEP_W-1:0] step_h_reg;
  reg [ 8*STEP_W-1:0] step_v_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_valid_reg <= 1'b0;
    end else begin
      step_valid_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    step_beat_reg <= rd_beat;
    step_h_reg    <= step_h_next;
    step_v_reg    <= step_v_next;
  end

  wire anchor_load = rd_valid & (rd_beat == 2'd0);

  // ===========================================================================
  // Tile and subtiles
  // ===========================================================================

  thb_zcomp_region #(
      .N    (8),
      .OX   (0),
      .OY   (0),
      .VAL_W(VAL_W)
  ) u_tile (
      .clk          (clk),
      .rst_n        (rst_n),
      .anchor_load  (anchor_load),
      .block_value  (block_value),
      .step_valid   (step_valid_reg),
      .step_beat    (step_beat_reg),
      .step_h       (step_h_reg),
      .step_v       (step_v_reg),
      .f1_load      (f1_load),
      .implied_ones (implied_ones),
      .p1_ok_reg    (tile_p1_ok),
      .p1_record_reg(tile_p1_record),
      .p2_ok_reg    (tile_p2_ok),
      .p2_record_reg(tile_p2_record)
  );

  genvar gq;

  // Subtiles past SUBTILES are not built and repeat subtile 0
  generate
    for (gq = 0; gq < 4; gq = gq + 1) begin : g_sub
      if (gq < SUBTILES) begin : g_built
        thb_zcomp_region #(
            .N    (4),
            .OX   (4 * (gq % 2)),
            .OY   (4 * (gq / 2)),
            .VAL_W(VAL_W)
        ) u_sub (
            .clk          (clk),
            .rst_n        (rst_n),
            .anchor_load  (anchor_load),
            .block_value  (block_value),
            .step_valid   (step_valid_reg),
            .step_beat    (step_beat_reg),
            .step_h       (step_h_reg),
            .step_v       (step_v_reg),
            .f1_load      (f1_load),
            .implied_ones (implied_ones),
            .p1_ok_reg    (sub_p1_ok[gq]),
            .p1_record_reg(sub_p1_record[gq*64+:64]),
            .p2_ok_reg    (sub_p2_ok[gq]),
            .p2_record_reg(sub_p2_record[gq*128+:128])
        );
      end else begin : g_copy
        assign sub_p1_ok[gq] = sub_p1_ok[0];
        assign sub_p1_record[gq*64+:64] = sub_p1_record[0+:64];
        assign sub_p2_ok[gq] = sub_p2_ok[0];
        assign sub_p2_record[gq*128+:128] = sub_p2_record[0+:128];
      end
    end
  endgenerate

endmodule
