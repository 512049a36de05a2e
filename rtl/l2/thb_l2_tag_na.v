// =============================================================================
// thb_l2_tag_na.v
// Table of non-allocating reads in flight
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_na (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [`THB_L2_TRK_W-1:0] d_trk,
    input  wire                     dec_na_insert,
    input  wire                     dec_na_remove,
    input  wire                     decided,
    input  wire [`THB_L2_TRK_W-1:0] free_trk,
    input  wire [`THB_L2_TRK_W-1:0] na_done_trk,
    input  wire                     na_done_valid,
    output reg                      na_hit,
    output reg  [`THB_L2_TRK_W-1:0] na_hit_trk,
    input  wire [             32:0] d_line,
    output wire [              5:0] na_room
);

  localparam TRK_W = `THB_L2_TRK_W;
  localparam NA_ENTRIES = 32;
  localparam NA_W = 5;

  // Non-allocating read table
  reg     [      NA_ENTRIES-1:0] na_valid_reg;
  reg     [   NA_ENTRIES*33-1:0] na_line_reg;
  reg     [NA_ENTRIES*TRK_W-1:0] na_trk_reg;
  integer                        slot;
  genvar g;

  always @(*) begin
    na_hit = 1'b0;
    na_hit_trk = {TRK_W{1'b0}};
    for (slot = 0; slot < NA_ENTRIES; slot = slot + 1) begin
      if (na_valid_reg[slot] && (na_line_reg[slot*33+:33] == d_line)) begin
        na_hit = 1'b1;
        na_hit_trk = na_trk_reg[slot*TRK_W+:TRK_W];
      end
    end
  end
  // Table updates
  wire [      NA_W-1:0] na_free_slot;
  wire                  na_any_free;
  reg  [           5:0] na_count_reg;
  wire                  na_insert;
  wire [NA_ENTRIES-1:0] na_remove_hit;

  thb_prio_enc #(
      .N(NA_ENTRIES)
  ) u_na_free (
      .in   (~na_valid_reg),
      .index(na_free_slot),
      .found(na_any_free)
  );

  assign na_insert = decided && dec_na_insert;

  generate
    for (g = 0; g < NA_ENTRIES; g = g + 1) begin : gen_na_remove
      assign na_remove_hit[g] = na_valid_reg[g] &&
          ((decided && dec_na_remove && (na_trk_reg[g*TRK_W+:TRK_W] == d_trk)) ||
           (na_done_valid && (na_trk_reg[g*TRK_W+:TRK_W] == na_done_trk)));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      na_valid_reg <= {NA_ENTRIES{1'b0}};
      na_count_reg <= 6'd0;
    end else begin
      na_valid_reg <= (na_valid_reg & ~na_remove_hit) |
          ({{(NA_ENTRIES - 1) {1'b0}}, na_insert && na_any_free} << na_free_slot);
      na_count_reg <= na_count_reg + {5'd0, na_insert && na_any_free} -
          ({5'd0, |(na_remove_hit & ~(na_remove_hit - 1'b1))} +
           {5'd0, (na_remove_hit & (na_remove_hit - 1'b1)) != {NA_ENTRIES{1'b0}}});
    end
  end

  always @(posedge clk) begin
    if (na_insert) begin
      na_line_reg[na_free_slot*33+:33] <= d_line;
      na_trk_reg[na_free_slot*TRK_W+:TRK_W] <= free_trk;
    end
  end

  assign na_room = 6'd32 - na_count_reg;

endmodule
