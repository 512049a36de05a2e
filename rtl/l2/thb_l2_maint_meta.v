// =============================================================================
// thb_l2_maint_meta.v
// Metadata flush and code clear steps of maintenance
// =============================================================================

`include "thb_defs.vh"

module thb_l2_maint_meta #(
    parameter SLICE_ID = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [2*`THB_SURF_DIM_W-1:0] blocks_reg,
    input  wire                         m_code_ready,
    input  wire                         m_meta_ready,
    input  wire                         op_clear,
    input  wire [  `THB_MAINT_OP_W-1:0] op_reg,
    input  wire                         s_meta_done,
    input  wire                         s_surface_idle,
    input  wire [                  3:0] state_reg,
    input  wire [    `THB_ADDR_W-8-1:0] surf_meta_reg,
    output reg  [2*`THB_SURF_DIM_W-9:0] code_left_reg,
    output wire [      `THB_ADDR_W-1:0] m_code_addr,
    output wire [                  1:0] m_code_op,
    output wire                         m_code_valid,
    output wire [                  1:0] m_meta_op,
    output wire                         m_meta_valid,
    output reg                          meta_done_reg
);

  localparam ADDR_W = `THB_ADDR_W;
  localparam SLICE_W = `THB_SLICE_W;
  localparam DIM_W = `THB_SURF_DIM_W;
  localparam BLOCKS_W = 2 * DIM_W;
  localparam STATE_W = 4;

  // Metadata: one 64-byte line per slice in every 256 bytes, 512 blocks each
  localparam META_STRIDE_LSB = 8;
  localparam META_SLICE_LSB = 6;
  localparam META_BLOCKS_LSB = 9;
  localparam META_LINES_W = BLOCKS_W - META_BLOCKS_LSB + 1;
  localparam [ADDR_W-1:0] META_STRIDE = 1 << META_STRIDE_LSB;
  localparam [1:0] META_FLUSH = 2'd1;
  localparam [1:0] META_INVALIDATE = 2'd2;
  localparam [1:0] CODE_CLEAR_LINE = 2'd2;
  localparam [STATE_W-1:0] S_SETUP = 4'd1;
  localparam [STATE_W-1:0] S_START = 4'd4;
  localparam [STATE_W-1:0] S_META = 4'd7;
  localparam [STATE_W-1:0] S_CODES = 4'd8;
  localparam [SLICE_W-1:0] OWN_SLICE = SLICE_ID;

  // ===========================================================================
  // Metadata cache
  // ===========================================================================

  reg               meta_sent_reg;
  reg               idle_seen_reg;
  reg  [ADDR_W-1:0] code_addr_reg;
  reg               code_valid_reg;
  wire              code_fire;

  assign code_fire = code_valid_reg && m_code_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_sent_reg  <= 1'b0;
      meta_done_reg  <= 1'b0;
      idle_seen_reg  <= 1'b0;
      code_valid_reg <= 1'b0;
      code_left_reg  <= {META_LINES_W{1'b0}};
    end else begin
      if (state_reg == S_SETUP) begin
        meta_sent_reg <= 1'b0;
        meta_done_reg <= 1'b0;
        idle_seen_reg <= 1'b0;
      end else if (state_reg == S_META) begin
        if (m_meta_ready) begin
          meta_sent_reg <= 1'b1;
        end
        if (s_meta_done && (meta_sent_reg || m_meta_ready)) begin
          meta_done_reg <= 1'b1;
        end
      end

      // One CLEAR_LINE per 512 blocks, the last line taken whole
      if (state_reg == S_START) begin
        if (op_clear) begin
          code_left_reg <= {1'b0, blocks_reg[BLOCKS_W-1:META_BLOCKS_LSB]} +
              {{META_LINES_W - 1{1'b0}}, (blocks_reg[META_BLOCKS_LSB-1:0] != {META_BLOCKS_LSB{1'b0}})};
        end else begin
          code_left_reg <= {META_LINES_W{1'b0}};
        end
      end else if (code_fire) begin
        code_left_reg <= code_left_reg - 1'b1;
      end

      if ((state_reg == S_CODES) && s_surface_idle) begin
        idle_seen_reg <= 1'b1;
      end

      if (code_fire) begin
        code_valid_reg <= (code_left_reg != {{META_LINES_W - 1{1'b0}}, 1'b1});
      end else if ((state_reg == S_CODES) && (idle_seen_reg || s_surface_idle) &&
                   (code_left_reg != {META_LINES_W{1'b0}})) begin
        code_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_START) begin
      code_addr_reg <= {surf_meta_reg, OWN_SLICE, {META_SLICE_LSB{1'b0}}};
    end else if (code_fire) begin
      code_addr_reg <= code_addr_reg + META_STRIDE;
    end
  end

  assign m_meta_valid = (state_reg == S_META) && !meta_sent_reg;
  assign m_meta_op = (op_reg == `THB_MAINT_INVAL_ALL) ? META_INVALIDATE : META_FLUSH;
  assign m_code_valid = code_valid_reg;
  assign m_code_op = CODE_CLEAR_LINE;
  assign m_code_addr = code_addr_reg;

endmodule
