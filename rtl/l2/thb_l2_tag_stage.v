// =============================================================================
// thb_l2_tag_stage.v
// Tag pipeline stage registers, lookups and tag write
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_stage #(
    parameter SLICE_ID = 0,
    parameter OP_W     = 1
) (
    input  wire                                               clk,
    input  wire                                               rst_n,
    // Grant and kill
    input  wire                                               a_grant,
    input  wire [                                   OP_W-1:0] a_op,
    input  wire                                               kill,
    // Tag RAM
    input  wire [           `THB_L2_WAYS*`THB_TE_CODED_W-1:0] ram_rd_row,
    input  wire [`THB_L2_SETWORD_W+`THB_L2_SETWORD_CHECK-1:0] ram_rd_word,
    output wire [           `THB_L2_WAYS*`THB_TE_CODED_W-1:0] ram_wr_row,
    output wire [                          `THB_L2_SET_W-1:0] ram_wr_set,
    output wire [                           `THB_L2_WAYS-1:0] ram_wr_way_en,
    output wire [`THB_L2_SETWORD_W+`THB_L2_SETWORD_CHECK-1:0] ram_wr_word,
    output wire                                               ram_wr_word_en,
    output wire                                               ram_write_fire,
    output wire [                          `THB_L2_SET_W-1:0] ram_write_set,
    input  wire                                               init_done,
    input  wire [                            `THB_L2_SET_W:0] init_ptr,
    output wire [                                        3:0] w_bank_busy,
    // C-stage lookups
    output wire [                         `THB_L2_WAIT_W-1:0] c_entry,
    input  wire [                              `THB_WD_W-1:0] c_desc,
    input  wire [                                        3:0] c_touched,
    input  wire                                               c_refetch,
    input  wire [                                        3:0] c_full,
    input  wire                                               c_wbb_valid,
    input  wire [                          `THB_L2_WBB_W-1:0] c_wbb_id,
    input  wire                                               c_deferred,
    input  wire                                               c_deferred_epoch,
    output wire                                               m_match_valid,
    output wire [                                       32:0] m_match_line,
    output wire                                               m_look_valid,
    output wire [                            `THB_ADDR_W-1:0] m_look_addr,
    input  wire                                               s_quar_hit,
    input  wire                                               s_quar_set_hit,
    // Stage registers
    output reg                                                r_valid_reg,
    output reg  [                                   OP_W-1:0] r_op_reg,
    output reg                                                c_valid_reg,
    output reg  [                                   OP_W-1:0] c_op_reg,
    output reg                                                d_valid_reg,
    output reg  [                                   OP_W-1:0] d_op_reg,
    output wire [                 `THB_L2_WAYS*`THB_TE_W-1:0] d_row,
    output wire [                      `THB_L2_SETWORD_W-1:0] d_word,
    output reg                                                d_err_reg,
    output reg  [                              `THB_WD_W-1:0] d_desc_reg,
    output reg  [                                        3:0] d_touched_reg,
    output reg                                                d_refetch_reg,
    output reg  [                                        3:0] d_full_reg,
    output reg                                                d_wbbv_reg,
    output reg  [                          `THB_L2_WBB_W-1:0] d_wbb_reg,
    output reg                                                d_defer_reg,
    output reg                                                d_defer_epoch_reg,
    output reg                                                d_look_reg,
    output reg                                                d_quar_reg,
    output reg                                                d_quar_set_reg,
    // Decide results
    input  wire [                           `THB_L2_WAYS-1:0] dec_row_we,
    input  wire [                 `THB_L2_WAYS*`THB_TE_W-1:0] dec_row_new,
    input  wire                                               dec_word_we,
    input  wire [                      `THB_L2_SETWORD_W-1:0] dec_word_new,
    input  wire                                               decided,
    input  wire                                               kill_err,
    input  wire                                               respin_now,
    // Tag error events
    output wire                                               m_evt_valid,
    output wire [                             `THB_EVT_W-1:0] m_evt_data
);

  localparam WAYS = `THB_L2_WAYS;
  localparam SET_W = `THB_L2_SET_W;
  localparam TE_W = `THB_TE_W;
  localparam CODED_W = `THB_TE_CODED_W;
  localparam SW_W = `THB_L2_SETWORD_W;
  localparam SW_CHECK_W = `THB_L2_SETWORD_CHECK;
  localparam ROW_W = WAYS * TE_W;
  localparam WAIT_W = `THB_L2_WAIT_W;

  `include "l2/thb_l2_tag_codes.vh"

  `include "thb_slice_hash.vh"

  reg [   WAYS*CODED_W-1:0] c_row_reg;
  reg [SW_W+SW_CHECK_W-1:0] c_word_reg;
  reg [          ROW_W-1:0] d_row_reg;
  reg [           SW_W-1:0] d_word_reg;
  reg                       d_double_reg;
  reg [           WAYS-1:0] d_double_way_reg;
  reg                       d_word_double_reg;
  reg [                7:0] d_syn_reg;

  // ===========================================================================
  // R: tag read
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= a_grant;
      c_valid_reg <= r_valid_reg && !kill;
    end
  end

  always @(posedge clk) begin
    r_op_reg   <= a_op;
    c_op_reg   <= r_op_reg;
    c_row_reg  <= ram_rd_row;
    c_word_reg <= ram_rd_word;
  end

  // ===========================================================================
  // C: check and row bypass
  // ===========================================================================

  wire [SET_W-1:0] c_set;
  wire             c_rd;

  assign c_set = c_op_reg[OP_SET_LSB+:SET_W];
  assign c_rd  = c_op_reg[OP_RD];

  wire                   c_double;
  wire                   c_err;
  wire [            7:0] c_first_syn;
  wire [       WAYS-1:0] c_from_ram;
  wire [      ROW_W-1:0] c_row;
  wire [       SW_W-1:0] c_word;
  wire                   c_word_from_ram;
  wire [       WAYS-1:0] c_double_way;
  wire                   c_word_double;

  // Lookups of the request and the WBB match of its line. A maintenance
  // block operation looks up line 0 of its block.
  wire                   c_lookup;
  wire                   c_block;
  reg  [`THB_ADDR_W-1:0] c_block_addr;

  always @(*) begin
    c_block_addr = {c_op_reg[OP_TAG_LSB+1+:`THB_L2_TAG_W-1], c_set, 10'd0};
    c_block_addr[9:8] = thb_slice_of(c_block_addr) ^ SLICE_ID[1:0];
  end

  assign c_entry = c_op_reg[OP_ENTRY_LSB+:WAIT_W];
  assign c_lookup = (c_op_reg[OP_KIND_LSB+:3] == KIND_NEW) ||
      (c_op_reg[OP_KIND_LSB+:3] == KIND_PARK) ||
      ((c_op_reg[OP_KIND_LSB+:3] == KIND_LINE) && c_op_reg[OP_NA]);
  assign c_block = (c_op_reg[OP_KIND_LSB+:3] == KIND_MAINT) && c_op_reg[OP_BLK];
  assign m_match_valid = c_valid_reg && (c_lookup || c_block) && c_op_reg[OP_RD];
  assign m_match_line = c_block ? c_block_addr[`THB_ADDR_W-1:7] :
      c_desc[`THB_WD_ADDR_MSB:`THB_WD_ADDR_LSB+7];

  // The surface lookup answers in D
  assign m_look_valid = c_valid_reg && (c_lookup || c_block) && c_op_reg[OP_RD];
  assign m_look_addr = c_block ? c_block_addr : c_desc[`THB_WD_ADDR_MSB:`THB_WD_ADDR_LSB];

  always @(posedge clk) begin
    if (!rst_n) begin
      d_look_reg <= 1'b0;
    end else begin
      d_look_reg <= m_look_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg && !kill;
    end
  end

  always @(posedge clk) begin
    d_op_reg          <= c_op_reg;
    d_row_reg         <= c_row;
    d_word_reg        <= c_word;
    d_err_reg         <= c_err;
    d_double_reg      <= c_double;
    d_double_way_reg  <= c_double_way & c_from_ram;
    d_word_double_reg <= c_word_double && c_word_from_ram;
    d_syn_reg         <= c_first_syn;
    d_desc_reg        <= c_desc;
    d_quar_reg        <= s_quar_hit;
    d_quar_set_reg    <= s_quar_set_hit;
    d_touched_reg     <= c_touched;
    d_refetch_reg     <= c_refetch;
    d_full_reg        <= c_full;
    d_wbbv_reg        <= c_wbb_valid;
    d_wbb_reg         <= c_wbb_id;
    d_defer_reg       <= c_deferred;
    d_defer_epoch_reg <= c_deferred_epoch;
  end

  // ===========================================================================
  // W: tag write, with the C-stage check and the D-stage bypass
  // ===========================================================================

  wire [SET_W-1:0] d_set;

  assign d_set = d_op_reg[OP_SET_LSB+:SET_W];

  thb_l2_tag_write u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .c_rd             (c_rd),
      .r_set            (r_op_reg[OP_SET_LSB+:SET_W]),
      .c_set            (c_set),
      .c_row_reg        (c_row_reg),
      .c_word_reg       (c_word_reg),
      .c_double         (c_double),
      .c_err            (c_err),
      .c_first_syn      (c_first_syn),
      .c_from_ram       (c_from_ram),
      .c_row            (c_row),
      .c_word           (c_word),
      .c_word_from_ram  (c_word_from_ram),
      .c_double_way     (c_double_way),
      .c_word_double    (c_word_double),
      .d_set            (d_set),
      .d_row_reg        (d_row_reg),
      .d_word_reg       (d_word_reg),
      .d_row            (d_row),
      .d_word           (d_word),
      .d_double_reg     (d_double_reg),
      .d_double_way_reg (d_double_way_reg),
      .d_word_double_reg(d_word_double_reg),
      .d_syn_reg        (d_syn_reg),
      .dec_row_new      (dec_row_new),
      .dec_row_we       (dec_row_we),
      .dec_word_new     (dec_word_new),
      .dec_word_we      (dec_word_we),
      .decided          (decided),
      .kill_err         (kill_err),
      .respin_now       (respin_now),
      .init_done_reg    (init_done),
      .init_ptr_reg     (init_ptr),
      .w_bank_busy_reg  (w_bank_busy),
      .ram_wr_row       (ram_wr_row),
      .ram_wr_set       (ram_wr_set),
      .ram_wr_way_en    (ram_wr_way_en),
      .ram_wr_word      (ram_wr_word),
      .ram_wr_word_en   (ram_wr_word_en),
      .ram_write_fire   (ram_write_fire),
      .ram_write_set    (ram_write_set),
      .m_evt_data       (m_evt_data),
      .m_evt_valid      (m_evt_valid)
  );

endmodule
