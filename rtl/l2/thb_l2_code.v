// =============================================================================
// thb_l2_code.v : L2 slice code writes of evicted managed blocks
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_code (
    input  wire                          clk,
    input  wire                          rst_n,
    // Evicted blocks from the decide stage
    input  wire                          s_push_valid,
    input  wire [       `THB_ADDR_W-1:0] s_push_addr,
    output wire [                   3:0] count,
    // Surface lookup, shared with the tag pipeline
    input  wire                          look_busy,
    output wire                          m_look_valid,
    output wire [       `THB_ADDR_W-1:0] m_look_addr,
    input  wire                          s_look_valid,
    input  wire                          s_look_managed,
    input  wire [       `THB_ADDR_W-1:0] s_look_meta_line,
    input  wire [`THB_META_NIBBLE_W-1:0] s_look_nibble,
    // Code writes to the metadata cache
    output wire                          m_code_valid,
    input  wire                          m_code_ready,
    output wire [    `THB_META_OP_W-1:0] m_code_op,
    output wire [       `THB_ADDR_W-1:0] m_code_line,
    output wire [`THB_META_NIBBLE_W-1:0] m_code_nibble,
    output wire [      `THB_ZCODE_W-1:0] m_code_value
);

  localparam DEPTH = 8;

  localparam ST_IDLE = 2'd0;
  localparam ST_LOOK = 2'd1;
  localparam ST_SEND = 2'd2;

  // ===========================================================================
  // Queue
  // ===========================================================================

  wire                   head_valid;
  wire [`THB_ADDR_W-1:0] head_addr;
  wire                   pop;
  wire [            3:0] fifo_count;

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(`THB_ADDR_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_push_valid),
      .s_ready(),
      .s_data (s_push_addr),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data (head_addr),
      .count  (fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign count = fifo_count;

  // ===========================================================================
  // Head: lookup, then write
  // ===========================================================================

  reg  [                   1:0] state_reg;
  reg                           managed_reg;
  reg  [       `THB_ADDR_W-1:0] line_reg;
  reg  [`THB_META_NIBBLE_W-1:0] nibble_reg;
  wire                          look_go;

  // The tag pipeline owns the lookup port whenever it needs it
  assign look_go = (state_reg == ST_IDLE) && head_valid && !look_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (look_go) begin
            state_reg <= ST_LOOK;
          end
        end
        ST_LOOK: begin
          state_reg <= ST_SEND;
        end
        ST_SEND: begin
          if (pop) begin
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_LOOK) begin
      managed_reg <= s_look_valid && s_look_managed;
      line_reg    <= s_look_meta_line;
      nibble_reg  <= s_look_nibble;
    end
  end

  // A block whose surface was disabled meanwhile has no code to write
  assign pop = (state_reg == ST_SEND) && (!managed_reg || m_code_ready);

  assign m_look_valid = look_go;
  assign m_look_addr = head_addr;
  assign m_code_valid = (state_reg == ST_SEND) && managed_reg;
  assign m_code_op = `THB_META_OP_WRITE;
  assign m_code_line = line_reg;
  assign m_code_nibble = nibble_reg;
  assign m_code_value = `THB_ZCODE_RAW;

endmodule
