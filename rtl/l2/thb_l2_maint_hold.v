// =============================================================================
// thb_l2_maint_hold.v
// Surface table copy and fast clear hold
// =============================================================================

`include "thb_defs.vh"

module thb_l2_maint_hold #(
    parameter SURFACES = 1 << `THB_SURF_INDEX_W
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Surface table writes
    input  wire                         s_surf_wr_valid,
    input  wire [`THB_SURF_INDEX_W-1:0] s_surf_wr_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `THB_SURF_W-1:0] s_surf_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // Surface entry read by the engine
    input  wire [`THB_SURF_INDEX_W-1:0] surf_index,
    output reg  [      `THB_SURF_W-1:0] surf_entry,
    // Command taken, and the engine's hold
    input  wire                         maint_take,
    input  wire [`THB_SURF_INDEX_W-1:0] maint_surface,
    input  wire                         hold_valid,
    input  wire                         hold_all,
    // Head of the request queue
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `THB_ADDR_W-1:0] s_new_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         m_new_hold
);

  localparam ADDR_W = `THB_ADDR_W;
  localparam BASE_W = `THB_SURF_BASE_MSB - `THB_SURF_BASE_LSB + 1;
  localparam META_W = `THB_SURF_META_MSB - `THB_SURF_META_LSB + 1;
  localparam DIM_W = `THB_SURF_DIM_W;
  localparam BLOCKS_W = 2 * DIM_W;
  localparam BLOCK_W = ADDR_W - 8;

  // ===========================================================================
  // Surface table copy
  // ===========================================================================

  // The metadata cache keeps its table behind the lookup port, so the fields
  // a command needs are kept here as well
  reg     [BASE_W-1:0] base_reg  [0:SURFACES-1];
  reg     [ DIM_W-1:0] pitch_reg [0:SURFACES-1];
  reg     [ DIM_W-1:0] height_reg[0:SURFACES-1];
  reg     [META_W-1:0] meta_reg  [0:SURFACES-1];
  integer              index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < SURFACES; index = index + 1) begin
        base_reg[index]   <= {BASE_W{1'b0}};
        pitch_reg[index]  <= {DIM_W{1'b0}};
        height_reg[index] <= {DIM_W{1'b0}};
        meta_reg[index]   <= {META_W{1'b0}};
      end
    end else if (s_surf_wr_valid) begin
      base_reg[s_surf_wr_index]   <= s_surf_wr_data[`THB_SURF_BASE_MSB:`THB_SURF_BASE_LSB];
      pitch_reg[s_surf_wr_index]  <= s_surf_wr_data[`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB];
      height_reg[s_surf_wr_index] <= s_surf_wr_data[`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB];
      meta_reg[s_surf_wr_index]   <= s_surf_wr_data[`THB_SURF_META_MSB:`THB_SURF_META_LSB];
    end
  end

  always @(*) begin
    surf_entry = {`THB_SURF_W{1'b0}};
    surf_entry[`THB_SURF_BASE_MSB:`THB_SURF_BASE_LSB] = base_reg[surf_index];
    surf_entry[`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB] = pitch_reg[surf_index];
    surf_entry[`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB] = height_reg[surf_index];
    surf_entry[`THB_SURF_META_MSB:`THB_SURF_META_LSB] = meta_reg[surf_index];
  end

  // ===========================================================================
  // Range of the held surface
  // ===========================================================================

  reg  [ BLOCK_W-1:0] hold_first_reg;
  reg  [ BLOCK_W-1:0] hold_end_reg;
  reg  [   DIM_W-1:0] hold_pitch_reg;
  reg  [   DIM_W-1:0] hold_height_reg;
  reg  [BLOCKS_W-1:0] hold_blocks_reg;
  reg  [         2:0] hold_step_reg;
  wire [ BLOCK_W-1:0] new_block;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_step_reg <= 3'd0;
    end else if (maint_take) begin
      hold_step_reg <= 3'd1;
    end else begin
      hold_step_reg <= {hold_step_reg[1:0], 1'b0} | {hold_step_reg[2], 2'b00};
    end
  end

  // Two registered steps after the command
  always @(posedge clk) begin
    if (maint_take) begin
      hold_first_reg  <= {base_reg[maint_surface], 8'd0};
      hold_pitch_reg  <= pitch_reg[maint_surface];
      hold_height_reg <= height_reg[maint_surface];
    end
    if (hold_step_reg[0]) begin
      hold_blocks_reg <= hold_pitch_reg * hold_height_reg;
    end
    if (hold_step_reg[1]) begin
      hold_end_reg <= hold_first_reg + {{BLOCK_W - BLOCKS_W{1'b0}}, hold_blocks_reg};
    end
  end

  // ===========================================================================
  // Range test of the head request
  // ===========================================================================

  reg                hold_known_reg;
  reg                hold_inside_reg;
  reg  [BLOCK_W-1:0] hold_block_reg;
  wire               new_inside;

  assign new_block  = s_new_addr[ADDR_W-1:8];
  assign new_inside = (new_block >= hold_first_reg) && (new_block < hold_end_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_known_reg  <= 1'b0;
      hold_inside_reg <= 1'b1;
    end else begin
      hold_known_reg  <= hold_step_reg[2] && !maint_take;
      hold_inside_reg <= new_inside;
    end
  end

  always @(posedge clk) begin
    hold_block_reg <= new_block;
  end

  // The two range compares are too slow for the grant, so the grant uses the
  // test of the last cycle. A head whose block differs from the tested one is
  // held for a cycle, which holds every request of the surface and delays
  // others by one cycle at most.
  assign m_new_hold = hold_valid && (hold_all ||
      !(hold_known_reg && !hold_inside_reg && (new_block == hold_block_reg)));

endmodule
