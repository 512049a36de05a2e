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
  localparam ISSUE_W = 3 + 2 * ADDR_W + 2 * NIB_W + TAG_W;

  // ===========================================================================
  // Decide queue: {raw, write, block, read, line, nibble, tag}
  // ===========================================================================

  wire               head_valid;
  wire [ENTRY_W-1:0] head;
  wire               pop;
  wire [        3:0] decide_count;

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
      .count  (decide_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire              head_raw;
  wire              head_write;
  wire [ADDR_W-1:0] head_block;
  wire              head_read;
  wire [ADDR_W-1:0] head_line;
  wire [ NIB_W-1:0] head_nibble;
  wire [ TAG_W-1:0] head_tag;

  assign {head_raw, head_write, head_block, head_read, head_line, head_nibble, head_tag} = head;

  // ===========================================================================
  // Look stage: surface of each evicted block, in decide order
  // ===========================================================================

  // Surfaces run ahead of the code writes, so the compressor can take the
  // next block while the code of an earlier one is still on its way. A
  // lookup takes the port for one cycle and its answer comes in the next.
  reg  look_reg;
  wire look_go;
  wire look_done;
  wire issue_push;
  wire issue_empty;
  wire direct_read;

  assign look_go = !look_reg && head_valid && head_write && !look_busy;
  assign look_done = look_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      look_reg <= 1'b0;
    end else begin
      look_reg <= look_go;
    end
  end

  // A read alone goes to the metadata cache straight from the decide queue
  // when nothing is ahead of it, which keeps the code of a fill one cycle
  // sooner
  assign direct_read = !look_reg && head_valid && !head_write && issue_empty;
  assign issue_push = look_done || (!look_reg && head_valid && !head_write && !direct_read);
  assign pop = issue_push || (direct_read && m_code_ready);

  assign m_look_valid = look_go;
  assign m_look_addr = head_block;

  // Every evicted block is passed to the compressor side, which writes it
  // raw when its surface has compression disabled or is gone, or when the
  // block was marked raw by a decompress
  assign m_surf_valid = look_done;
  assign m_surf_compress = s_look_valid && s_look_managed && s_look_compress && !head_raw;
  assign m_surf_format = s_look_format;
  assign m_surf_clear = s_look_clear;

  // ===========================================================================
  // Issue queue: {write, managed, meta line, meta nibble, read, line, nibble, tag}
  // ===========================================================================

  wire               issue_valid;
  wire [ISSUE_W-1:0] issue;
  wire               issue_pop;
  wire [        3:0] issue_count;
  wire               look_managed;

  assign look_managed = look_done && s_look_valid && s_look_managed;

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(DEPTH)
  ) u_issue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_push),
      .s_ready(),
      .s_data ({
        look_done,
        look_managed,
        s_look_meta_line,
        s_look_nibble,
        head_read,
        head_line,
        head_nibble,
        head_tag
      }),
      .m_valid(issue_valid),
      .m_ready(issue_pop),
      .m_data (issue),
      .count  (issue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Entries of both queues, against the reservation of the decide stage
  assign count = decide_count + issue_count;
  assign issue_empty = !issue_valid;

  wire              issue_write;
  wire              issue_managed;
  wire [ADDR_W-1:0] issue_meta_line;
  wire [ NIB_W-1:0] issue_meta_nibble;
  wire              issue_read;
  wire [ADDR_W-1:0] issue_line;
  wire [ NIB_W-1:0] issue_nibble;
  wire [ TAG_W-1:0] issue_tag;

  assign {issue_write, issue_managed, issue_meta_line, issue_meta_nibble, issue_read, issue_line,
          issue_nibble, issue_tag} = issue;

  // ===========================================================================
  // Issue: the code write of an evicted block, then the read of the entry
  // ===========================================================================

  // Codes come back from the compressor in eviction order, which is the
  // order of the write entries
  reg  written_reg;
  wire write_now;
  wire read_now;
  wire write_done;
  wire read_done;

  assign write_now = issue_valid && issue_write && !written_reg;
  assign read_now = issue_valid && issue_read && !write_now;
  assign write_done = write_now && s_zcode_valid && (!issue_managed || m_code_ready);
  assign read_done = read_now && m_code_ready;
  assign issue_pop = (write_done && !issue_read) || read_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= 1'b0;
    end else if (issue_pop) begin
      written_reg <= 1'b0;
    end else if (write_done) begin
      written_reg <= 1'b1;
    end
  end

  // A block whose surface was disabled meanwhile has no code to write
  assign m_code_valid = (write_now && issue_managed && s_zcode_valid) || read_now || direct_read;
  assign m_code_op = write_now ? `THB_META_OP_WRITE : `THB_META_OP_READ;
  assign m_code_line = write_now ? issue_meta_line : (issue_valid ? issue_line : head_line);
  assign m_code_nibble = write_now ? issue_meta_nibble : (issue_valid ? issue_nibble : head_nibble);
  assign m_code_value = s_zcode_value;
  assign m_code_tag = issue_valid ? issue_tag : head_tag;
  assign s_zcode_ready = write_done;

endmodule
