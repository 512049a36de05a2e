// =============================================================================
// thb_l1_issue.v
// L1 request issue, array read and compare stages
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_issue #(
    parameter MSHRS       = `THB_L1_MSHRS,
    parameter WCB_ENTRIES = `THB_L1_WCB_ENTRIES
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      init_done,
    // Core requests
    input  wire                                      s_core_valid,
    output wire                                      s_core_ready,
    input  wire [                     `THB_CR_W-1:0] s_core_req,
    // Install requests of complete fills
    input  wire                                      fill_req_valid,
    input  wire                                      fill_req_buf,
    output wire                                      fill_req_take,
    // Decide stage results
    input  wire                                      replay,
    input  wire                                      retire,
    input  wire                                      park_take,
    input  wire                                      park_leave,
    output wire                                      park_valid,
    input  wire [                    `THB_WAVES-1:0] rel_done_vec,
    // Arrays and compares
    output wire                                      arr_rd_en,
    output wire [                 `THB_L1_SET_W-1:0] arr_rd_set,
    output wire                                      arr_rd_chunk,
    output wire [                `THB_L1_LINE_W-1:0] s2_line,
    input  wire [                  `THB_L1_WAYS-1:0] arr_cmp_hit,
    input  wire [                  `THB_L1_WAYS-1:0] arr_cmp_tag_err,
    input  wire [               `THB_L1_DATAE_W-1:0] arr_cmp_data,
    input  wire [                         MSHRS-1:0] mshr_cam_match,
    input  wire [                   WCB_ENTRIES-1:0] wcb_cam_match,
    // Decide stage
    output reg                                       d_valid,
    output reg                                       d_fill,
    output reg                                       d_park,
    output reg                                       d_park_line,
    output reg                                       d_fill_buf,
    output reg                                       d_fill_chunk,
    input  wire [`THB_L1_SET_W*`THB_L1_FILLBUFS-1:0] fill_buf_sets,
    output reg  [                 `THB_L1_SET_W-1:0] d_wr_set,
    output reg                                       d_wr_chunk,
    output reg  [                     `THB_CR_W-1:0] d_req,
    output reg  [                  `THB_L1_WAYS-1:0] d_hit,
    output reg  [                  `THB_L1_WAYS-1:0] d_tag_err,
    output reg  [               `THB_L1_DATAE_W-1:0] d_data,
    output reg  [                         MSHRS-1:0] d_mshr_match,
    output reg  [                   WCB_ENTRIES-1:0] d_wcb_match
);

  localparam CR_W = `THB_CR_W;
  localparam SET_W = `THB_L1_SET_W;
  localparam S_CHUNK = `THB_CR_ADDR_LSB + `THB_ADDR_CHUNK_LSB;
  localparam S_LINE = `THB_CR_ADDR_LSB + `THB_ADDR_LINE_LSB;

  reg              fill_f1_reg;
  reg              fill_f1_buf_reg;
  reg              s1_valid_reg;
  reg              s1_park_reg;
  reg              s2_park_reg;
  reg              s1_fill_reg;
  reg              s1_fill_buf_reg;
  reg              s1_fill_chunk_reg;
  reg  [ CR_W-1:0] s1_req_reg;
  reg              s1_rd_en_reg;
  reg  [SET_W-1:0] s1_rd_set_reg;
  reg              s1_rd_chunk_reg;
  reg              s2_valid_reg;
  reg              s2_fill_reg;
  reg              s2_fill_buf_reg;
  reg              s2_fill_chunk_reg;
  reg  [ CR_W-1:0] s2_req_reg;

  // ===========================================================================
  // Issue
  // ===========================================================================

  wire             core_issue;
  wire             queue_unissued;
  wire [ CR_W-1:0] queue_req;
  wire             park_issue;
  wire [ CR_W-1:0] park_req;
  wire             park_line_s2;
  wire             fill_issue0;

  thb_l1_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .s_core_valid(s_core_valid),
      .s_core_ready(s_core_ready),
      .s_core_req  (s_core_req),
      .unissued    (queue_unissued),
      .issue       (core_issue),
      .issue_req   (queue_req),
      .replay      (replay),
      .retire      (retire)
  );

  thb_l1_park u_park (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_free  (!fill_f1_reg && !fill_req_valid && !replay),
      .issue       (park_issue),
      .req         (park_req),
      .valid       (park_valid),
      .replay      (replay),
      .take        (park_take),
      .leave       (park_leave),
      .d_req       (d_req),
      .s2_line     (s2_line),
      .line_s2     (park_line_s2),
      .rel_done_vec(rel_done_vec)
  );

  // Fills take the issue slot first, as two back-to-back operations
  assign fill_issue0 = !fill_f1_reg && fill_req_valid;
  assign fill_req_take = fill_issue0;
  assign core_issue = !fill_f1_reg && !fill_req_valid && !replay && !park_issue && queue_unissued;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_f1_reg     <= 1'b0;
      fill_f1_buf_reg <= 1'b0;
    end else begin
      fill_f1_reg     <= fill_issue0;
      fill_f1_buf_reg <= fill_req_buf;
    end
  end

  // ===========================================================================
  // Stage 1, array read, and stage 2, compare
  // ===========================================================================

  // A fence's address field is ignored, so it reads no array. The read enable
  // and address are flops of their own, loaded only for a read, because they
  // drive every tag RAM and the 72 data macros.
  wire [CR_W-1:0] issue_req = park_issue ? park_req : queue_req;
  wire issue_fence = issue_req[`THB_CR_OP_MSB:`THB_CR_OP_LSB] == `THB_OP_FENCE;
  wire issue_read = (core_issue || park_issue) && !(fill_issue0 || fill_f1_reg) && !issue_fence;

  assign s2_line = s2_req_reg[`THB_CR_ADDR_MSB:S_LINE];
  assign arr_rd_en = s1_rd_en_reg;
  assign arr_rd_set = s1_rd_set_reg;
  assign arr_rd_chunk = s1_rd_chunk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_rd_en_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= fill_issue0 || fill_f1_reg || core_issue || park_issue;
      s1_rd_en_reg <= issue_read;
      s2_valid_reg <= s1_valid_reg && (s1_fill_reg || !replay);
    end
  end

  always @(posedge clk) begin
    s1_fill_reg       <= fill_issue0 || fill_f1_reg;
    s1_fill_buf_reg   <= fill_f1_reg ? fill_f1_buf_reg : fill_req_buf;
    s1_fill_chunk_reg <= fill_f1_reg;
    s1_req_reg        <= issue_req;
    s1_park_reg       <= park_issue;
    s2_park_reg       <= s1_park_reg;
    s2_fill_reg       <= s1_fill_reg;
    s2_fill_buf_reg   <= s1_fill_buf_reg;
    s2_fill_chunk_reg <= s1_fill_chunk_reg;
    s2_req_reg        <= s1_req_reg;
  end

  always @(posedge clk) begin
    if (issue_read) begin
      s1_rd_set_reg   <= issue_req[S_LINE+:SET_W];
      s1_rd_chunk_reg <= issue_req[S_CHUNK];
    end
  end

  // The set and chunk that D writes are chosen here, a stage early, so they
  // leave flops. They drive the address of every data macro and every valid
  // bit compare. A fill buffer's line does not change while its installs are
  // in flight.
  wire s2_fill_op = s2_valid_reg && s2_fill_reg;
  wire [SET_W-1:0] s2_wr_set = s2_fill_op ? fill_buf_sets[s2_fill_buf_reg*SET_W+:SET_W] :
      s2_req_reg[S_LINE+:SET_W];
  wire s2_wr_chunk = s2_fill_op ? s2_fill_chunk_reg : s2_req_reg[S_CHUNK];

  // ===========================================================================
  // Decide stage registers
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= s2_valid_reg && (s2_fill_reg || !replay);
    end
  end

  always @(posedge clk) begin
    d_fill       <= s2_fill_reg;
    d_park       <= s2_park_reg;
    d_park_line  <= park_line_s2;
    d_fill_buf   <= s2_fill_buf_reg;
    d_fill_chunk <= s2_fill_chunk_reg;
    d_wr_set     <= s2_wr_set;
    d_wr_chunk   <= s2_wr_chunk;
    d_req        <= s2_req_reg;
    d_hit        <= arr_cmp_hit;
    d_tag_err    <= arr_cmp_tag_err;
    d_data       <= arr_cmp_data;
    d_mshr_match <= mshr_cam_match;
    d_wcb_match  <= wcb_cam_match;
  end

endmodule
