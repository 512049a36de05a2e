// =============================================================================
// thb_l2_slice_amo_result.v
// Atomic result queue ahead of non-allocating fills
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_slice_amo_result #(
    parameter RESULT_DEPTH = 16,
    parameter CREDIT_W     = 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        result_valid,
    input  wire [5+`THB_L2_WAIT_W-1:0] result_tag,
    input  wire [     `THB_BEAT_W-1:0] result_data,
    input  wire                        result_err,
    output wire                        unused_result_ready,
    output wire                        result_head_valid,
    input  wire                        cmd_take,
    input  wire                        acc_atomic,
    output reg  [        CREDIT_W-1:0] credit_reg,
    input  wire                        s_na_valid,
    output wire                        s_na_ready,
    input  wire [  `THB_L2_WAIT_W-1:0] s_na_entry,
    input  wire [                 1:0] s_na_chunk,
    input  wire [     `THB_BEAT_W-1:0] s_na_data,
    input  wire                        s_na_err,
    output wire                        m_na_valid,
    input  wire                        m_na_ready,
    output wire [  `THB_L2_WAIT_W-1:0] m_na_entry,
    output wire [                 1:0] m_na_chunk,
    output wire [     `THB_BEAT_W-1:0] m_na_data,
    output wire                        m_na_err
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam DATA_W = `THB_AMO_DATA_W;
  localparam RESULT_W = WAIT_W + 5 + DATA_W + 1;

  // ===========================================================================
  // Result queue
  // ===========================================================================

  // The result port has no back-pressure. An atomic enters the unit only
  // with a free slot in this queue, so the queue never overflows.
  wire                result_pop;
  wire [RESULT_W-1:0] result_head;
  wire [  WAIT_W-1:0] head_entry;
  wire [         4:0] head_offset;
  wire [  DATA_W-1:0] head_word;
  wire                head_err;
  wire [  DATA_W-1:0] result_word;

  assign result_word = result_data[result_tag[WAIT_W+2:WAIT_W]*DATA_W+:DATA_W];

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(RESULT_DEPTH)
  ) u_result_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(result_valid),
      .s_ready(unused_result_ready),
      .s_data ({result_err, result_word, result_tag}),
      .m_valid(result_head_valid),
      .m_ready(result_pop),
      .m_data (result_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {head_err, head_word, head_offset, head_entry} = result_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= RESULT_DEPTH[CREDIT_W-1:0];
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, cmd_take && acc_atomic} +
          {{(CREDIT_W - 1) {1'b0}}, result_pop};
    end
  end

  // Results ahead of non-allocating fill beats
  genvar word;
  generate
    for (word = 0; word < `THB_POISON_W; word = word + 1) begin : gen_result_word
      localparam [2:0] WORD_INDEX = word;
      assign m_na_data[DATA_W*word+:DATA_W] = result_head_valid ?
          ((head_offset[2:0] == WORD_INDEX) ? head_word : {DATA_W{1'b0}}) :
          s_na_data[DATA_W*word+:DATA_W];
    end
  endgenerate

  assign result_pop = result_head_valid && m_na_ready;
  assign m_na_valid = result_head_valid || s_na_valid;
  assign m_na_entry = result_head_valid ? head_entry : s_na_entry;
  assign m_na_chunk = result_head_valid ? head_offset[4:3] : s_na_chunk;
  assign m_na_err   = result_head_valid ? head_err : s_na_err;
  assign s_na_ready = m_na_ready && !result_head_valid;

endmodule
