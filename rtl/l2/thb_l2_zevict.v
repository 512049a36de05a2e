// =============================================================================
// thb_l2_zevict.v
// L2 slice compressor on the eviction path
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_zevict (
    input  wire                     clk,
    input  wire                     rst_n,
    // Eviction beats of managed blocks, both halves of a line in order
    input  wire                     s_beat_valid,
    input  wire                     s_beat_line,
    input  wire [`THB_L2_WBB_W-1:0] s_beat_wbb,
    input  wire [  `THB_BEAT_W-1:0] s_beat_data,
    input  wire [`THB_POISON_W-1:0] s_beat_poison,
    // Surface of each evicted block, in eviction order
    input  wire                     s_surf_valid,
    input  wire                     s_surf_compress,
    input  wire [  `THB_ZFMT_W-1:0] s_surf_format,
    input  wire [             31:0] s_surf_clear,
    // Code of each evicted block, in eviction order
    output wire                     m_code_valid,
    input  wire                     m_code_ready,
    output wire [ `THB_ZCODE_W-1:0] m_code_value,
    // Write-back buffer writes
    output wire                     m_wbb_valid,
    input  wire                     m_wbb_ready,
    output wire [`THB_L2_WBB_W-1:0] m_wbb_id,
    output wire                     m_wbb_half,
    output wire [  `THB_BEAT_W-1:0] m_wbb_data,
    output wire [  `THB_MASK_W-1:0] m_wbb_mask,
    output wire [`THB_POISON_W-1:0] m_wbb_poison,
    output wire                     m_wbb_last,
    // Beat queue check of each beat that leaves
    output wire                     m_evt_valid,
    output wire                     m_evt_double,
    output wire                     m_evt_fatal,
    output wire [`THB_L2_WBB_W-1:0] m_evt_wbb,
    output wire [              5:0] m_evt_row
);

  localparam WBB_W = `THB_L2_WBB_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam WORDS = BEAT_W / 64;
  localparam WORD_CHECK_W = 8;
  localparam CTRL_W = WBB_W + `THB_POISON_W;
  localparam CTRL_CHECK_W = 6;
  localparam BEAT_ROW_W = CTRL_CHECK_W + CTRL_W + WORDS * WORD_CHECK_W + BEAT_W;
  localparam SURF_W = 1 + `THB_ZFMT_W + 32;
  localparam SECTOR_BYTES = `THB_SECTOR_BYTES;

  localparam MODE_IDLE = 2'd0;
  localparam MODE_FEED = 2'd1;
  localparam MODE_RAW = 2'd2;
  localparam INFO_W = 2 * WBB_W;
  localparam LINE_DEPTH = 32;

  // ===========================================================================
  // Queues
  // ===========================================================================

  // The two lines of a block sit in different banks, so the data array can
  // return them in either order. Each line has its own queue, and the line
  // reads of one queue come back in eviction order because they share their
  // banks. At most eight blocks sit between the decide stage and their code
  // write, because the code queue holds eight entries, and a few more can
  // have line 0 evicted ahead of their entry.
  wire [                   1:0] line_valid;
  wire [                   1:0] line_ready;
  wire [        BEAT_ROW_W-1:0] line_row      [0:1];
  wire [                   1:0] line_pop;
  wire                          beat_valid;
  wire [        BEAT_ROW_W-1:0] beat_row;
  wire                          beat_pop;
  wire                          surf_valid;
  wire [            SURF_W-1:0] surf_row;
  wire                          surf_pop;
  wire                          code_push;
  wire [                   3:0] code_value;
  reg  [                   1:0] index_reg;

  // Check bits
  // The dirty data carries SECDED per 64 bits and the WBB entry and poison,
  // which name the write, a code word of their own
  wire [WORDS*WORD_CHECK_W-1:0] in_data_check;
  wire [      CTRL_CHECK_W-1:0] in_ctrl_check;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : gen_enc
      thb_secded_enc #(
          .DATA_W (64),
          .CHECK_W(WORD_CHECK_W)
      ) u_enc (
          .data (s_beat_data[w*64+:64]),
          .check(in_data_check[w*WORD_CHECK_W+:WORD_CHECK_W])
      );
    end
  endgenerate

  thb_secded_enc #(
      .DATA_W (CTRL_W),
      .CHECK_W(CTRL_CHECK_W)
  ) u_ctrl_enc (
      .data ({s_beat_wbb, s_beat_poison}),
      .check(in_ctrl_check)
  );

  genvar l;
  generate
    for (l = 0; l < 2; l = l + 1) begin : gen_line
      /* verilator lint_off PINCONNECTEMPTY */
      thb_fifo_ram #(
          .WIDTH(BEAT_ROW_W),
          .DEPTH(LINE_DEPTH)
      ) u_beats (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_beat_valid && (s_beat_line == l)),
          .s_ready(line_ready[l]),
          .s_data ({in_ctrl_check, s_beat_wbb, s_beat_poison, in_data_check, s_beat_data}),
          .m_valid(line_valid[l]),
          .m_ready(line_pop[l]),
          .m_data (line_row[l]),
          .count  ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign line_pop[l] = beat_pop && (index_reg[1] == l);
    end
  endgenerate

  // Line 0 of a block first, then line 1
  assign beat_valid = line_valid[index_reg[1]];
  assign beat_row   = line_row[index_reg[1]];

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(SURF_W),
      .DEPTH(8)
  ) u_surfaces (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_surf_valid),
      .s_ready(),
      .s_data ({s_surf_compress, s_surf_format, s_surf_clear}),
      .m_valid(surf_valid),
      .m_ready(surf_pop),
      .m_data (surf_row),
      .count  ()
  );

  thb_fifo #(
      .WIDTH(`THB_ZCODE_W),
      .DEPTH(8)
  ) u_codes (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(code_push),
      .s_ready(),
      .s_data (code_value),
      .m_valid(m_code_valid),
      .m_ready(m_code_ready),
      .m_data (m_code_value),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Beat check
  // ===========================================================================

  wire [      CTRL_CHECK_W-1:0] row_ctrl_check;
  wire [            CTRL_W-1:0] row_ctrl;
  wire [WORDS*WORD_CHECK_W-1:0] row_data_check;
  wire [            BEAT_W-1:0] row_data;
  wire [            CTRL_W-1:0] ctrl_fixed;
  wire                          ctrl_single;
  wire                          ctrl_double;
  wire [             WORDS-1:0] word_single;
  wire [             WORDS-1:0] word_double;
  wire [             WBB_W-1:0] beat_wbb;
  wire [                   7:0] beat_poison;
  wire [            BEAT_W-1:0] beat_data;
  wire [                   7:0] fixed_poison;

  assign {row_ctrl_check, row_ctrl, row_data_check, row_data} = beat_row;

  /* verilator lint_off PINCONNECTEMPTY */
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : gen_dec
      thb_secded_dec #(
          .DATA_W (64),
          .CHECK_W(WORD_CHECK_W)
      ) u_dec (
          .data      (row_data[w*64+:64]),
          .check     (row_data_check[w*WORD_CHECK_W+:WORD_CHECK_W]),
          .data_out  (beat_data[w*64+:64]),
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
      .data      (row_ctrl),
      .check     (row_ctrl_check),
      .data_out  (ctrl_fixed),
      .check_out (),
      .syndrome  (),
      .err_single(ctrl_single),
      .err_double(ctrl_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // An uncorrectable word is poisoned, so its block goes raw with poison as
  // a poisoned sector does. A lost entry or poison field poisons the whole
  // beat, because the write it lands in is not known.
  assign beat_wbb = ctrl_fixed[CTRL_W-1:`THB_POISON_W];
  assign fixed_poison = ctrl_fixed[`THB_POISON_W-1:0];
  assign beat_poison = ctrl_double ? {`THB_POISON_W{1'b1}} : (fixed_poison | word_double);

  // Row of the head of each queue, for the record of a lost control word
  reg [4:0] head_row_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      head_row_reg[0] <= 5'd0;
      head_row_reg[1] <= 5'd0;
    end else begin
      if (line_pop[0]) begin
        head_row_reg[0] <= head_row_reg[0] + 5'd1;
      end
      if (line_pop[1]) begin
        head_row_reg[1] <= head_row_reg[1] + 5'd1;
      end
    end
  end

  assign m_evt_valid = beat_pop && (ctrl_single || ctrl_double || (word_single != {WORDS{1'b0}}) ||
      (word_double != {WORDS{1'b0}}));
  assign m_evt_double = (word_double != {WORDS{1'b0}});
  assign m_evt_fatal = ctrl_double;
  assign m_evt_wbb = beat_wbb;
  assign m_evt_row = {index_reg[1], head_row_reg[index_reg[1]]};

  // ===========================================================================
  // Feed side: beats of one block into the compressor, or raw to the WBB
  // ===========================================================================

  // A raw block is written only when no compressed block is in flight, so
  // the WBB writes and the codes of all blocks stay in eviction order
  reg  [       1:0] mode_reg;
  reg  [ WBB_W-1:0] entry0_reg;
  reg  [       3:0] inflight_reg;
  wire              start_feed;
  wire              start_raw;
  wire              feed_last;
  wire              raw_last;
  wire              comp_ready;
  wire              info_push;
  wire              info_valid;
  wire [INFO_W-1:0] info_row;
  wire              info_pop;
  wire [ WBB_W-1:0] info_entry0;
  wire [ WBB_W-1:0] info_entry1;
  wire              block_done;
  reg               close_reg;
  reg  [       3:0] code_reg;

  assign start_feed = (mode_reg == MODE_IDLE) && surf_valid && surf_row[SURF_W-1];
  assign start_raw = (mode_reg == MODE_IDLE) && surf_valid && !surf_row[SURF_W-1] &&
      (inflight_reg == 4'd0);
  assign beat_pop = beat_valid && (((mode_reg == MODE_FEED) && comp_ready) ||
      ((mode_reg == MODE_RAW) && m_wbb_ready));
  assign feed_last = (mode_reg == MODE_FEED) && beat_pop && (index_reg == 2'd3);
  assign raw_last = (mode_reg == MODE_RAW) && beat_pop && (index_reg == 2'd3);
  assign surf_pop = feed_last || raw_last;
  assign info_push = feed_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg     <= MODE_IDLE;
      index_reg    <= 2'd0;
      inflight_reg <= 4'd0;
    end else begin
      if (start_feed) begin
        mode_reg <= MODE_FEED;
      end else if (start_raw) begin
        mode_reg <= MODE_RAW;
      end else if (feed_last || raw_last) begin
        mode_reg <= MODE_IDLE;
      end
      if (beat_pop) begin
        index_reg <= index_reg + 2'd1;
      end
      inflight_reg <= inflight_reg + {3'd0, start_feed} - {3'd0, block_done};
    end
  end

  always @(posedge clk) begin
    if (beat_pop && (index_reg == 2'd0)) begin
      entry0_reg <= beat_wbb;
    end
  end

  // WBB entries of each block in the compressor
  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(8)
  ) u_info (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(info_push),
      .s_ready(),
      .s_data ({entry0_reg, beat_wbb}),
      .m_valid(info_valid),
      .m_ready(info_pop),
      .m_data (info_row),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {info_entry0, info_entry1} = info_row;

  // ===========================================================================
  // Compressor
  // ===========================================================================

  wire              comp_valid;
  wire [       3:0] comp_code;
  wire [       3:0] comp_sectors;
  wire [       1:0] comp_beat;
  wire              comp_last;
  wire [BEAT_W-1:0] comp_data;
  wire [       1:0] comp_poison;
  wire              comp_take;
  wire [       2:0] comp_beats;

  /* verilator lint_off PINCONNECTEMPTY */
  thb_zcomp #(
      .TAG_WIDTH(1)
  ) u_zcomp (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  ((mode_reg == MODE_FEED) && beat_valid),
      .s_ready  (comp_ready),
      .s_data   (beat_data),
      .s_poison ({|beat_poison[7:4], |beat_poison[3:0]}),
      .s_format (surf_row[32+:`THB_ZFMT_W]),
      .s_clear  (surf_row[31:0]),
      .s_tag    (1'b0),
      .m_valid  (comp_valid),
      .m_ready  (m_wbb_ready && !close_reg),
      .m_code   (comp_code),
      .m_sectors(comp_sectors),
      .m_beat   (comp_beat),
      .m_last   (comp_last),
      .m_data   (comp_data),
      .m_poison (comp_poison),
      .m_tag    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Output side: payload beats to the WBB, then the code
  // ===========================================================================

  // An entry of line 1 that receives no payload is closed with an empty
  // write in the cycle after the last payload beat
  assign comp_take = comp_valid && m_wbb_ready && !close_reg;
  assign comp_beats = (comp_sectors <= 4'd2) ? 3'd1 : (comp_sectors[3:1] + {2'd0, comp_sectors[0]});
  assign block_done = (comp_take && comp_last && (comp_beats > 3'd2)) || (close_reg && m_wbb_ready);
  assign info_pop = block_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_reg <= 1'b0;
    end else if (comp_take && comp_last && (comp_beats <= 3'd2)) begin
      close_reg <= 1'b1;
    end else if (m_wbb_ready) begin
      close_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (comp_take && comp_last) begin
      code_reg <= comp_code;
    end
  end

  assign code_push  = block_done || raw_last;
  assign code_value = raw_last ? `THB_ZCODE_RAW : close_reg ? code_reg : comp_code;

  // ===========================================================================
  // Write-back buffer writes
  // ===========================================================================

  // Payload beat b goes to half b[0] of the entry of line b[1]. Sectors past
  // the payload are not written.
  wire [1:0] comp_valid_sectors;
  wire       comp_entry_last;
  wire       raw_now;

  assign comp_valid_sectors = {
    ({1'b0, comp_beat, 1'b1} < comp_sectors), ({1'b0, comp_beat, 1'b0} < comp_sectors)
  };
  assign comp_entry_last = (comp_beat == 2'd1) || ((comp_beat == 2'd0) && (comp_beats == 3'd1)) ||
      ((comp_beat[1]) && comp_last);
  assign raw_now = (mode_reg == MODE_RAW);

  assign m_wbb_valid = close_reg || comp_valid || (raw_now && beat_valid);
  assign m_wbb_id = close_reg ? info_entry1 : raw_now ? beat_wbb :
      (comp_beat[1] ? info_entry1 : info_entry0);
  assign m_wbb_half = close_reg ? 1'b0 : raw_now ? index_reg[0] : comp_beat[0];
  assign m_wbb_data = raw_now ? beat_data : comp_data;
  assign m_wbb_mask = close_reg ? {`THB_MASK_W{1'b0}} : raw_now ? {`THB_MASK_W{1'b1}} :
      {{SECTOR_BYTES{comp_valid_sectors[1]}}, {SECTOR_BYTES{comp_valid_sectors[0]}}};
  assign m_wbb_poison = close_reg ? {`THB_POISON_W{1'b0}} : raw_now ? beat_poison :
      ({{4{comp_poison[1]}}, {4{comp_poison[0]}}} &
       {{4{comp_valid_sectors[1]}}, {4{comp_valid_sectors[0]}}});
  assign m_wbb_last = close_reg ? 1'b1 : raw_now ? index_reg[0] : comp_entry_last;

  wire unused_ok;
  assign unused_ok = &{1'b0, info_valid, line_ready};

endmodule
