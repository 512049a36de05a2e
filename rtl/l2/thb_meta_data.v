// =============================================================================
// thb_meta_data.v
// Metadata data array, fill buffer and code responses
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_meta_fields.vh"

module thb_meta_data #(
    parameter SET_W = `THB_META_SET_W,
    parameter TRK_W = `THB_META_TRK_W
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Command from the decide stage
    input  wire                          d_valid,
    input  wire [   `THB_META_ACT_W-1:0] d_action,
    input  wire                          d_evict,
    input  wire                          d_maint,
    input  wire [             SET_W+1:0] d_row,
    input  wire [  `THB_META_LINE_W-1:0] d_line,
    input  wire [  `THB_META_LINE_W-1:0] d_victim_line,
    input  wire [`THB_META_NIBBLE_W-1:0] d_nibble,
    input  wire [      `THB_ZCODE_W-1:0] d_value,
    input  wire [   `THB_META_TAG_W-1:0] d_req_tag,
    // Fill from memory
    input  wire                          s_fill_valid,
    output wire                          s_fill_ready,
    input  wire [       `THB_BEAT_W-1:0] s_fill_data,
    input  wire [             TRK_W-1:0] s_fill_tag,
    input  wire                          s_fill_err,
    input  wire [     `THB_POISON_W-1:0] s_fill_poison,
    input  wire [   `THB_META_CODES-1:0] fill_known,
    output wire                          fill_valid,
    output wire                          fill_failed,
    output wire [             TRK_W-1:0] fill_trk,
    output wire                          fill_accept,
    output wire                          fill_release,
    // READ responses
    output wire                          m_code_valid,
    input  wire                          m_code_ready,
    output wire [   `THB_META_TAG_W-1:0] m_code_tag,
    output wire [      `THB_ZCODE_W-1:0] m_code_value,
    output wire                          m_code_err,
    output wire [                   2:0] resp_free,
    // Write-back lines
    output wire                          push_valid,
    output wire [  `THB_META_LINE_W-1:0] push_line,
    output wire [       `THB_BEAT_W-1:0] push_data,
    output wire [     `THB_POISON_W-1:0] push_poison,
    output wire                          push_maint,
    // Data error events
    output wire                          data_evt_valid,
    output wire [        `THB_EVT_W-1:0] data_evt_data
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam WORDS = `THB_META_WORDS;
  localparam ROW_W = SET_W + 2;
  localparam ROWS = (1 << SET_W) * `THB_META_WAYS;
  localparam LINE_W = `THB_META_LINE_W;
  localparam WORD_W = 64;
  localparam CHECK_W = `THB_ECC64_CHECK_W;
  localparam CODED_W = `THB_ECC64_CODED_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam ACT_W = `THB_META_ACT_W;
  localparam NIBBLE_W = `THB_META_NIBBLE_W;
  localparam CODE_W = `THB_ZCODE_W;
  localparam TAG_W = `THB_META_TAG_W;
  localparam RESP_W = TAG_W + CODE_W + 1;
  localparam RESP_DEPTH = 4;

  localparam [WORD_W-1:0] CLEAR_WORD = {16{`THB_ZCODE_CLEAR}};
  localparam [WORD_W-1:0] POISON_WORD = {16{`THB_ZCODE_POISON}};

  // ===========================================================================
  // Declarations
  // ===========================================================================

  integer                index;

  // Fill buffer
  reg                    fill_valid_reg;
  reg     [   TRK_W-1:0] fill_trk_reg;
  reg     [  BEAT_W-1:0] fill_data_reg;
  reg     [   WORDS-1:0] fill_poison_reg;
  reg                    fill_err_reg;

  // E stage
  reg                    e_valid_reg;
  reg     [   ACT_W-1:0] e_action_reg;
  reg                    e_evict_reg;
  reg                    e_maint_reg;
  reg     [   ROW_W-1:0] e_row_reg;
  reg     [  LINE_W-1:0] e_line_reg;
  reg     [  LINE_W-1:0] e_victim_reg;
  reg     [NIBBLE_W-1:0] e_nibble_reg;
  reg     [  CODE_W-1:0] e_value_reg;
  reg     [   TAG_W-1:0] e_req_tag_reg;

  wire                   rd_en;
  wire    [ CODED_W-1:0] rd_word         [0:WORDS-1];
  wire    [  WORD_W-1:0] word            [0:WORDS-1];
  wire    [ CHECK_W-1:0] syndrome        [0:WORDS-1];
  wire    [   WORDS-1:0] single;
  wire    [   WORDS-1:0] double;
  wire    [   WORDS-1:0] wr_en;
  wire    [  BEAT_W-1:0] evict_data;

  wire    [         2:0] word_index;
  wire    [         3:0] nibble_index;
  wire    [  WORD_W-1:0] sel_word;
  wire    [  WORD_W-1:0] new_word;
  wire    [  CODE_W-1:0] read_value;
  wire                   access;
  wire    [   WORDS-1:0] check_mask;
  wire    [   WORDS-1:0] known_words;
  wire                   fill;
  wire    [   WORDS-1:0] err_words;
  reg     [ CHECK_W-1:0] evt_syndrome;

  wire                   resp_push;
  wire                   resp_ready;
  wire    [         2:0] resp_count;

  // ===========================================================================
  // Fill buffer
  // ===========================================================================

  assign s_fill_ready = !fill_valid_reg;
  assign fill_accept  = s_fill_valid && !fill_valid_reg;
  assign fill_release = e_valid_reg && (e_action_reg == `THB_META_ACT_FILL);

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg  <= 1'b0;
      fill_trk_reg    <= {TRK_W{1'b0}};
      fill_data_reg   <= {BEAT_W{1'b0}};
      fill_poison_reg <= {WORDS{1'b0}};
      fill_err_reg    <= 1'b0;
    end else begin
      if (fill_accept) begin
        fill_valid_reg  <= 1'b1;
        fill_trk_reg    <= s_fill_tag;
        fill_data_reg   <= s_fill_data;
        fill_poison_reg <= s_fill_poison;
        fill_err_reg    <= s_fill_err;
      end else if (fill_release) begin
        fill_valid_reg <= 1'b0;
      end
    end
  end

  assign fill_valid = fill_valid_reg;
  assign fill_failed = fill_err_reg;
  assign fill_trk = fill_trk_reg;

  // ===========================================================================
  // E stage
  // ===========================================================================

  assign rd_en = d_valid && (d_evict || (d_action == `THB_META_ACT_READ) ||
                             (d_action == `THB_META_ACT_WRITE) || (d_action == `THB_META_ACT_FILL));

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg   <= 1'b0;
      e_action_reg  <= `THB_META_ACT_NONE;
      e_evict_reg   <= 1'b0;
      e_maint_reg   <= 1'b0;
      e_row_reg     <= {ROW_W{1'b0}};
      e_line_reg    <= {LINE_W{1'b0}};
      e_victim_reg  <= {LINE_W{1'b0}};
      e_nibble_reg  <= {NIBBLE_W{1'b0}};
      e_value_reg   <= {CODE_W{1'b0}};
      e_req_tag_reg <= {TAG_W{1'b0}};
    end else begin
      e_valid_reg <= d_valid;
      if (d_valid) begin
        e_action_reg  <= d_action;
        e_evict_reg   <= d_evict;
        e_maint_reg   <= d_maint;
        e_row_reg     <= d_row;
        e_line_reg    <= d_line;
        e_victim_reg  <= d_victim_line;
        e_nibble_reg  <= d_nibble;
        e_value_reg   <= d_value;
        e_req_tag_reg <= d_req_tag;
      end
    end
  end

  // ===========================================================================
  // Data RAMs, one per 64-bit word
  // ===========================================================================

  // Corrected words are encoded again before they are written
  /* verilator lint_off PINCONNECTEMPTY */

  assign word_index = e_nibble_reg[6:4];
  assign nibble_index = e_nibble_reg[3:0];

  // A word with a double-bit error reads as 16 POISON codes
  assign sel_word = double[word_index] ? POISON_WORD : word[word_index];
  assign read_value = sel_word[nibble_index*CODE_W+:CODE_W];
  assign access = (e_action_reg == `THB_META_ACT_READ) || (e_action_reg == `THB_META_ACT_WRITE);
  assign fill = (e_action_reg == `THB_META_ACT_FILL);

  genvar nibble;
  generate
    for (nibble = 0; nibble < 16; nibble = nibble + 1) begin : gen_nibble
      assign new_word[nibble*CODE_W+:CODE_W] =
          ((e_action_reg == `THB_META_ACT_WRITE) && (nibble_index == nibble)) ?
          e_value_reg : sel_word[nibble*CODE_W+:CODE_W];
    end
  endgenerate

  genvar index_word;
  generate
    for (index_word = 0; index_word < WORDS; index_word = index_word + 1) begin : gen_word
      wire [ WORD_W-1:0] wr_word;
      wire [ WORD_W-1:0] fill_word;
      wire [ WORD_W-1:0] memory_word;
      wire [       15:0] word_known;
      wire [CHECK_W-1:0] wr_check;
      wire               line_write;
      wire               word_write;

      assign line_write = (e_action_reg == `THB_META_ACT_FILL) ||
          (e_action_reg == `THB_META_ACT_CLEAR);
      assign word_write = access && (((word_index == index_word) &&
          (e_action_reg == `THB_META_ACT_WRITE)) || single[index_word] || double[index_word]);
      assign wr_en[index_word] = e_valid_reg && (line_write || word_write);

      // Fill merge, codes written since a failed fill kept
      assign word_known = fill_known[index_word*16+:16];
      assign known_words[index_word] = (word_known != 16'd0);
      assign memory_word = (fill_err_reg || fill_poison_reg[index_word]) ? POISON_WORD :
          fill_data_reg[index_word*WORD_W+:WORD_W];

      for (nibble = 0; nibble < 16; nibble = nibble + 1) begin : gen_merge
        assign fill_word[nibble*CODE_W+:CODE_W] = word_known[nibble] ?
            evict_data[index_word*WORD_W+nibble*CODE_W+:CODE_W] :
            memory_word[nibble*CODE_W+:CODE_W];
      end

      assign wr_word = fill ? fill_word : (e_action_reg == `THB_META_ACT_CLEAR) ? CLEAR_WORD :
          (word_index == index_word) ? new_word : evict_data[index_word*WORD_W+:WORD_W];

      thb_secded_enc #(
          .DATA_W (WORD_W),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data (wr_word),
          .check(wr_check)
      );

      thb_ram_1r1w #(
          .WIDTH(CODED_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en[index_word]),
          .wr_addr(e_row_reg),
          .wr_data({wr_check, wr_word}),
          .rd_en  (rd_en),
          .rd_addr(d_row),
          .rd_data(rd_word[index_word])
      );

      thb_secded_dec #(
          .DATA_W (WORD_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (rd_word[index_word][WORD_W-1:0]),
          .check     (rd_word[index_word][CODED_W-1:WORD_W]),
          .data_out  (word[index_word]),
          .check_out (),
          .syndrome  (syndrome[index_word]),
          .err_single(single[index_word]),
          .err_double(double[index_word])
      );

      assign evict_data[index_word*WORD_W+:WORD_W] = double[index_word] ? POISON_WORD : word[index_word];
    end
  endgenerate

  // ===========================================================================
  // Responses, write-backs and events
  // ===========================================================================

  // A READ answers from E when the queue is empty and is queued only when
  // it is not taken then
  wire              resp_now;
  wire              unknown_now;
  wire [CODE_W-1:0] value_now;
  wire              resp_valid;
  wire [RESP_W-1:0] resp_head;

  assign unknown_now = e_valid_reg && (e_action_reg == `THB_META_ACT_UNKNOWN);
  assign resp_now = (e_valid_reg && (e_action_reg == `THB_META_ACT_READ)) || unknown_now;
  assign resp_push = resp_now && (resp_valid || !m_code_ready);

  // An unknown code reads no RAM and answers POISON
  assign value_now = unknown_now ? `THB_ZCODE_POISON : read_value;

  thb_fifo #(
      .WIDTH(RESP_W),
      .DEPTH(RESP_DEPTH)
  ) u_resp (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(resp_push),
      .s_ready(resp_ready),
      .s_data ({e_req_tag_reg, value_now, unknown_now}),
      .m_valid(resp_valid),
      .m_ready(m_code_ready),
      .m_data (resp_head),
      .count  (resp_count)
  );

  assign m_code_valid = resp_valid || resp_now;
  assign {m_code_tag, m_code_value, m_code_err} = resp_valid ? resp_head :
      {e_req_tag_reg, value_now, unknown_now};

  assign resp_free = 3'd4 - resp_count;

  assign push_valid = e_valid_reg && e_evict_reg;
  assign push_line = e_victim_reg;
  assign push_data = evict_data;
  assign push_poison = double;
  assign push_maint = e_maint_reg;

  // Every word of the row is read, so an access checks and repairs all eight.
  // A fill checks only the words that hold codes written after a failed
  // fill. A word that is never read, or is overwritten by a fill or a clear
  // first, is never checked.
  assign check_mask = (e_evict_reg || access) ? {WORDS{1'b1}} :
      (fill ? known_words : {WORDS{1'b0}});
  assign err_words = (single | double) & check_mask;

  always @(*) begin
    evt_syndrome = {CHECK_W{1'b0}};
    for (index = WORDS - 1; index >= 0; index = index - 1) begin
      if (err_words[index]) begin
        evt_syndrome = syndrome[index];
      end
    end
  end

  assign data_evt_valid = e_valid_reg && (err_words != {WORDS{1'b0}});
  assign data_evt_data = {
    evt_syndrome,
    e_evict_reg ? e_victim_reg : e_line_reg,
    6'd0,
    `THB_EVT_META_DATA,
    ((double & check_mask) != {WORDS{1'b0}})
  };

  wire unused_ok;
  assign unused_ok = &{1'b0, resp_ready};

endmodule
