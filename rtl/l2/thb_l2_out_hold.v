// =============================================================================
// thb_l2_out_hold.v
// Coded response hold RAM and response queue
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_out_hold #(
    parameter WAIT_W    = `THB_L2_WAIT_W,
    parameter ITEM_W    = 2 + 2 * `THB_L2_WAIT_W,
    parameter BEAT_W    = `THB_BEAT_W,
    parameter INDEX_W   = `THB_WD_INDEX_MSB - `THB_WD_INDEX_LSB + 1,
    parameter CLUSTER_W = `THB_CLUSTER_W,
    parameter LINE_W    = `THB_ADDR_W - `THB_ADDR_LINE_LSB
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // Beats into the hold RAM
    input  wire                    s_beat_valid,
    input  wire [        WAIT_W:0] s_beat_row,
    input  wire [      BEAT_W-1:0] s_beat_data,
    input  wire                    s_beat_err,
    input  wire [             1:0] s_beat_chunk,
    input  wire                    s_beat_unit,
    input  wire [     INDEX_W-1:0] s_beat_index,
    input  wire [   CLUSTER_W-1:0] s_beat_cluster,
    input  wire [      LINE_W-1:0] s_beat_line,
    // Response items
    input  wire                    s_item_valid,
    output wire                    s_item_ready,
    input  wire [      ITEM_W-1:0] s_item_data,
    output wire                    m_item_valid,
    input  wire                    m_item_ready,
    output wire [      ITEM_W-1:0] m_item_data,
    // Hold RAM read, answered in the next cycle
    input  wire                    rd_en,
    input  wire [        WAIT_W:0] rd_row,
    output wire [      BEAT_W-1:0] rd_data,
    output wire                    rd_err,
    output wire [             1:0] rd_chunk,
    output wire                    rd_unit,
    output wire [     INDEX_W-1:0] rd_index,
    output wire [   CLUSTER_W-1:0] rd_cluster,
    output wire                    rd_lost,
    // Records: hold RAM, then response queue
    output wire [             1:0] m_evt_valid,
    output wire [2*`THB_EVT_W-1:0] m_evt_data
);

  localparam ADDR_W = `THB_ADDR_W;
  localparam ROW_W = WAIT_W + 1;
  localparam SLOTS = 1 << WAIT_W;

  // Hold word: data words, their check bits, control field, its check bits
  localparam WORD_W = 64;
  localparam WORDS = BEAT_W / WORD_W;
  localparam WORD_CHECK_W = 8;
  localparam CHECK_LSB = BEAT_W;
  localparam CTRL_LSB = CHECK_LSB + WORDS * WORD_CHECK_W;
  localparam CTRL_W = LINE_W + CLUSTER_W + INDEX_W + 4;
  localparam CTRL_CHECK_W = 7;
  localparam CTRL_CHECK_LSB = CTRL_LSB + CTRL_W;
  localparam HOLD_W = CTRL_CHECK_LSB + CTRL_CHECK_W;

  // Control field: error, chunk, unit, index, cluster, line
  localparam CTRL_ERR = 0;
  localparam CTRL_CHUNK_LSB = 1;
  localparam CTRL_UNIT = 3;
  localparam CTRL_INDEX_LSB = 4;
  localparam CTRL_CLUSTER_LSB = CTRL_INDEX_LSB + INDEX_W;
  localparam CTRL_LINE_LSB = CTRL_CLUSTER_LSB + CLUSTER_W;

  // Queue word: item, check bits
  localparam ITEM_CHECK_W = 6;
  localparam ITEM_CODED_W = ITEM_W + ITEM_CHECK_W;

  `include "thb_transit_record.vh"

  // ===========================================================================
  // Hold RAM
  // ===========================================================================

  wire [CTRL_W-1:0] wr_ctrl;
  wire [HOLD_W-1:0] wr_word;
  wire [HOLD_W-1:0] rd_word;
  wire [CTRL_W-1:0] rd_ctrl;
  wire [ WORDS-1:0] word_single;
  wire [ WORDS-1:0] word_double;
  wire              ctrl_single;
  wire              ctrl_double;
  reg               read_reg;
  reg  [ ROW_W-1:0] read_row_reg;

  assign wr_ctrl = {
    s_beat_line, s_beat_cluster, s_beat_index, s_beat_unit, s_beat_chunk, s_beat_err
  };
  assign wr_word[0+:BEAT_W] = s_beat_data;
  assign wr_word[CTRL_LSB+:CTRL_W] = wr_ctrl;

  // Encoders
  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : gen_word_enc
      thb_secded_enc #(
          .DATA_W (WORD_W),
          .CHECK_W(WORD_CHECK_W)
      ) u_enc (
          .data (s_beat_data[w*WORD_W+:WORD_W]),
          .check(wr_word[CHECK_LSB+w*WORD_CHECK_W+:WORD_CHECK_W])
      );
    end
  endgenerate

  thb_secded_enc #(
      .DATA_W (CTRL_W),
      .CHECK_W(CTRL_CHECK_W)
  ) u_ctrl_enc (
      .data (wr_ctrl),
      .check(wr_word[CTRL_CHECK_LSB+:CTRL_CHECK_W])
  );

  thb_ram_1r1w #(
      .WIDTH(HOLD_W),
      .DEPTH(2 * SLOTS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (s_beat_valid),
      .wr_addr(s_beat_row),
      .wr_data(wr_word),
      .rd_en  (rd_en),
      .rd_addr(rd_row),
      .rd_data(rd_word)
  );

  // Decoders
  /* verilator lint_off PINCONNECTEMPTY */
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : gen_word_dec
      thb_secded_dec #(
          .DATA_W (WORD_W),
          .CHECK_W(WORD_CHECK_W)
      ) u_dec (
          .data      (rd_word[w*WORD_W+:WORD_W]),
          .check     (rd_word[CHECK_LSB+w*WORD_CHECK_W+:WORD_CHECK_W]),
          .data_out  (rd_data[w*WORD_W+:WORD_W]),
          .check_out (),
          .syndrome  (),
          .err_single(word_single[w]),
          .err_double(word_double[w])
      );
    end
  endgenerate

  thb_secded_dec #(
      .DATA_W (CTRL_W),
      .CHECK_W(CTRL_CHECK_W)
  ) u_ctrl_dec (
      .data      (rd_word[CTRL_LSB+:CTRL_W]),
      .check     (rd_word[CTRL_CHECK_LSB+:CTRL_CHECK_W]),
      .data_out  (rd_ctrl),
      .check_out (),
      .syndrome  (),
      .err_single(ctrl_single),
      .err_double(ctrl_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A damaged data word poisons the beat. A beat whose control field was
  // lost has no cluster to go to.
  assign rd_err = rd_ctrl[CTRL_ERR] || (|word_double);
  assign rd_chunk = rd_ctrl[CTRL_CHUNK_LSB+:2];
  assign rd_unit = rd_ctrl[CTRL_UNIT];
  assign rd_index = rd_ctrl[CTRL_INDEX_LSB+:INDEX_W];
  assign rd_cluster = rd_ctrl[CTRL_CLUSTER_LSB+:CLUSTER_W];
  assign rd_lost = ctrl_double;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg <= 1'b0;
    end else begin
      read_reg <= rd_en;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      read_row_reg <= rd_row;
    end
  end

  // Hold RAM records, one per beat read
  reg              hold_evt_valid_reg;
  reg              hold_evt_double_reg;
  reg              hold_evt_fatal_reg;
  reg [ADDR_W-1:0] hold_evt_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_evt_valid_reg <= 1'b0;
    end else begin
      hold_evt_valid_reg <= read_reg && ((|word_single) || (|word_double) || ctrl_single ||
                                         ctrl_double);
    end
  end

  always @(posedge clk) begin
    if (read_reg) begin
      hold_evt_double_reg <= (|word_double) || ctrl_double;
      hold_evt_fatal_reg <= ctrl_double;
      hold_evt_addr_reg   <= ctrl_double ? {{(ADDR_W - ROW_W) {1'b0}}, read_row_reg} :
          {rd_ctrl[CTRL_LINE_LSB+:LINE_W], {`THB_ADDR_LINE_LSB{1'b0}}};
    end
  end

  // ===========================================================================
  // Response queue
  // ===========================================================================

  // The decoder would sit between the queue's read pointer and the wait
  // entry outputs, which meet the clock only just, so the head is a register
  // loaded with the corrected word. An item that finds the head free and the
  // queue empty goes straight to the head.
  wire [ITEM_CODED_W-1:0] queue_in;
  wire                    queue_push;
  wire                    queue_valid;
  wire                    queue_pop;
  wire [ITEM_CODED_W-1:0] queue_word;
  wire [      ITEM_W-1:0] queue_item;
  wire                    queue_single;
  wire                    queue_double;
  wire                    head_free;
  reg                     head_valid_reg;
  reg                     head_lost_reg;
  reg  [      ITEM_W-1:0] head_reg;
  reg  [      WAIT_W-1:0] queue_slot_reg;

  assign head_free = !head_valid_reg || head_lost_reg || m_item_ready;
  assign queue_push = s_item_valid && !(head_free && !queue_valid);
  assign queue_pop = head_free && queue_valid;

  assign queue_in[0+:ITEM_W] = s_item_data;

  thb_secded_enc #(
      .DATA_W (ITEM_W),
      .CHECK_W(ITEM_CHECK_W)
  ) u_item_enc (
      .data (s_item_data),
      .check(queue_in[ITEM_W+:ITEM_CHECK_W])
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // An entry is in at most one item, so the queue never fills
  thb_fifo #(
      .WIDTH(ITEM_CODED_W),
      .DEPTH(SLOTS)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push),
      .s_ready(s_item_ready),
      .s_data (queue_in),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_word),
      .count  ()
  );

  thb_secded_dec #(
      .DATA_W (ITEM_W),
      .CHECK_W(ITEM_CHECK_W)
  ) u_item_dec (
      .data      (queue_word[0+:ITEM_W]),
      .check     (queue_word[ITEM_W+:ITEM_CHECK_W]),
      .data_out  (queue_item),
      .check_out (),
      .syndrome  (),
      .err_single(queue_single),
      .err_double(queue_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A head whose item was lost is dropped in its first cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      head_lost_reg  <= 1'b0;
      queue_slot_reg <= {WAIT_W{1'b0}};
    end else begin
      if (head_free) begin
        head_valid_reg <= queue_valid || s_item_valid;
        head_lost_reg  <= queue_valid && queue_double;
      end
      if (queue_pop) begin
        queue_slot_reg <= queue_slot_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (head_free) begin
      head_reg <= queue_valid ? queue_item : s_item_data;
    end
  end

  assign m_item_valid = head_valid_reg && !head_lost_reg;
  assign m_item_data  = head_reg;

  // Response queue records, with the queue row
  reg              item_evt_valid_reg;
  reg              item_evt_double_reg;
  reg [WAIT_W-1:0] item_evt_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_evt_valid_reg <= 1'b0;
    end else begin
      item_evt_valid_reg <= queue_pop && (queue_single || queue_double);
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      item_evt_double_reg <= queue_double;
      item_evt_slot_reg   <= queue_slot_reg;
    end
  end

  // ===========================================================================
  // Records
  // ===========================================================================

  assign m_evt_valid = {item_evt_valid_reg, hold_evt_valid_reg};
  assign m_evt_data = {
    thb_transit_record(
        `THB_TRAM_L2_RSP_QUEUE,
        item_evt_double_reg,
        item_evt_double_reg,
        {
          {(ADDR_W - WAIT_W) {1'b0}}, item_evt_slot_reg
        }
    ),
    thb_transit_record(
        `THB_TRAM_L2_RSP_HOLD, hold_evt_double_reg, hold_evt_fatal_reg, hold_evt_addr_reg
    )
  };

endmodule
