// =============================================================================
// thb_l2_code.v
// L2 slice code reads and writes, in decide order
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_code (
    input  wire                          clk,
    input  wire                          rst_n,
    // Decide stage: an evicted block and a block to fill
    input  wire                          s_wr_push,
    input  wire [       `THB_ADDR_W-1:0] s_wr_addr,
    input  wire                          s_wr_raw,
    input  wire                          s_rd_push,
    input  wire [       `THB_ADDR_W-1:0] s_rd_line,
    input  wire [`THB_META_NIBBLE_W-1:0] s_rd_nibble,
    input  wire [   `THB_META_TAG_W-1:0] s_rd_tag,
    output wire [                   3:0] count,
    // Surface lookup, shared with the tag pipeline
    input  wire                          look_busy,
    output wire                          m_look_valid,
    output wire [       `THB_ADDR_W-1:0] m_look_addr,
    input  wire                          s_look_valid,
    input  wire                          s_look_managed,
    input  wire [       `THB_ADDR_W-1:0] s_look_meta_line,
    input  wire [`THB_META_NIBBLE_W-1:0] s_look_nibble,
    input  wire                          s_look_compress,
    input  wire [       `THB_ZFMT_W-1:0] s_look_format,
    input  wire [                  31:0] s_look_clear,
    // Surface of each evicted block to the compressor, and its code back
    output wire                          m_surf_valid,
    output wire                          m_surf_compress,
    output wire [       `THB_ZFMT_W-1:0] m_surf_format,
    output wire [                  31:0] m_surf_clear,
    input  wire                          s_zcode_valid,
    output wire                          s_zcode_ready,
    input  wire [      `THB_ZCODE_W-1:0] s_zcode_value,
    // Code operations to the metadata cache
    output wire                          m_code_valid,
    input  wire                          m_code_ready,
    output wire [    `THB_META_OP_W-1:0] m_code_op,
    output wire [       `THB_ADDR_W-1:0] m_code_line,
    output wire [`THB_META_NIBBLE_W-1:0] m_code_nibble,
    output wire [      `THB_ZCODE_W-1:0] m_code_value,
    output wire [   `THB_META_TAG_W-1:0] m_code_tag
);

  localparam DEPTH = 8;
  localparam ADDR_W = `THB_ADDR_W;
  localparam NIB_W = `THB_META_NIBBLE_W;
  localparam TAG_W = `THB_META_TAG_W;
  localparam ENTRY_W = 3 + 2 * ADDR_W + NIB_W + TAG_W;

  localparam ST_IDLE = 2'd0;
  localparam ST_LOOK = 2'd1;
  localparam ST_WRITE = 2'd2;
  localparam ST_READ = 2'd3;

  // ===========================================================================
  // Queue: {raw, write, block, read, line, nibble, tag}
  // ===========================================================================

  wire               head_valid;
  wire [ENTRY_W-1:0] head;
  wire               pop;
  wire [        3:0] fifo_count;

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_wr_push || s_rd_push),
      .s_ready(),
      .s_data ({s_wr_raw, s_wr_push, s_wr_addr, s_rd_push, s_rd_line, s_rd_nibble, s_rd_tag}),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data (head),
      .count  (fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign count = fifo_count;

  wire              head_raw;
  wire              head_write;
  wire [ADDR_W-1:0] head_block;
  wire              head_read;
  wire [ADDR_W-1:0] head_line;
  wire [ NIB_W-1:0] head_nibble;
  wire [ TAG_W-1:0] head_tag;

  assign {head_raw, head_write, head_block, head_read, head_line, head_nibble, head_tag} = head;

  // ===========================================================================
  // Head: the write of an evicted block first, then the read
  // ===========================================================================

  reg  [       1:0] state_reg;
  reg               managed_reg;
  reg  [ADDR_W-1:0] line_reg;
  reg  [ NIB_W-1:0] nibble_reg;
  wire              look_go;
  wire              read_now;
  wire              write_done;
  wire              read_done;

  // The tag pipeline owns the lookup port whenever it needs it
  // A read alone is offered straight from the queue head
  assign look_go = (state_reg == ST_IDLE) && head_valid && head_write && !look_busy;
  assign read_now = (state_reg == ST_READ) || ((state_reg == ST_IDLE) && head_valid && !head_write);
  assign write_done = (state_reg == ST_WRITE) && s_zcode_valid && (!managed_reg || m_code_ready);
  assign read_done = read_now && m_code_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (look_go) begin
            state_reg <= ST_LOOK;
          end else if (head_valid && !head_write && !m_code_ready) begin
            state_reg <= ST_READ;
          end
        end
        ST_LOOK: begin
          state_reg <= ST_WRITE;
        end
        ST_WRITE: begin
          if (write_done) begin
            state_reg <= head_read ? ST_READ : ST_IDLE;
          end
        end
        default: begin
          if (read_done) begin
            state_reg <= ST_IDLE;
          end
        end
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
  assign pop = (write_done && !head_read) || read_done;

  assign m_look_valid = look_go;
  assign m_look_addr = head_block;
  assign m_code_valid = ((state_reg == ST_WRITE) && managed_reg && s_zcode_valid) || read_now;
  assign m_code_op = read_now ? `THB_META_OP_READ : `THB_META_OP_WRITE;
  assign m_code_line = read_now ? head_line : line_reg;
  assign m_code_nibble = read_now ? head_nibble : nibble_reg;
  assign m_code_value = s_zcode_value;
  assign s_zcode_ready = write_done;

  // Every evicted block is passed to the compressor side, which writes it
  // raw when its surface has compression disabled or is gone, or when the
  // block was marked raw by a decompress
  assign m_surf_valid = (state_reg == ST_LOOK);
  assign m_surf_compress = s_look_valid && s_look_managed && s_look_compress && !head_raw;
  assign m_surf_format = s_look_format;
  assign m_surf_clear = s_look_clear;
  assign m_code_tag = head_tag;

endmodule
