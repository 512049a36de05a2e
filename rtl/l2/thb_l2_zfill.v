// =============================================================================
// thb_l2_zfill.v
// L2 slice payload staging and decompressor
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_zfill (
    input  wire                       clk,
    input  wire                       rst_n,
    // Staging slots
    input  wire                       s_slot_valid,
    output wire                       s_slot_grant,
    output wire [`THB_L2_ZSLOT_W-1:0] s_slot_id,
    input  wire                       s_free_valid,
    input  wire [`THB_L2_ZSLOT_W-1:0] s_free_slot,
    // Payload beats from memory
    input  wire [                1:0] s_wr_valid,
    input  wire [`THB_L2_ZSLOT_W-1:0] s_wr_slot,
    input  wire [                1:0] s_wr_beat,
    input  wire [    `THB_BEAT_W-1:0] s_wr_data,
    input  wire [                1:0] s_wr_poison,
    // Blocks ready to decode
    input  wire                       s_block_valid,
    output wire                       s_block_ready,
    input  wire [      `THB_ZB_W-1:0] s_block_data,
    // Decoded beats
    output wire                       m_beat_valid,
    input  wire                       m_beat_ready,
    output wire [  `THB_L2_TRK_W-1:0] m_beat_trk,
    output wire [                1:0] m_beat_index,
    output wire [    `THB_BEAT_W-1:0] m_beat_data,
    output wire                       m_beat_poison,
    output wire [                1:0] m_beat_sectors,
    output wire                       m_beat_last
);

  localparam SLOTS = `THB_L2_ZSLOTS;
  localparam SLOT_W = `THB_L2_ZSLOT_W;
  localparam BLOCK_DEPTH = 16;
  localparam TRK_W = `THB_L2_TRK_W;
  localparam HALF_W = `THB_BEAT_W / 2;
  localparam ROW_W = HALF_W + 1;

  // ===========================================================================
  // Slots
  // ===========================================================================

  reg  [ SLOTS-1:0] busy_reg;
  wire [SLOT_W-1:0] free_slot;
  wire              any_free;
  wire              slot_done;
  wire [SLOT_W-1:0] done_slot;

  thb_prio_enc #(
      .N(SLOTS)
  ) u_free (
      .in   (~busy_reg),
      .index(free_slot),
      .found(any_free)
  );

  assign s_slot_grant = s_slot_valid && any_free;
  assign s_slot_id = free_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {SLOTS{1'b0}};
    end else begin
      busy_reg <= (busy_reg | ({{(SLOTS - 1) {1'b0}}, s_slot_grant} << free_slot)) &
          ~({{(SLOTS - 1) {1'b0}}, slot_done} << done_slot) &
          ~({{(SLOTS - 1) {1'b0}}, s_free_valid} << s_free_slot);
    end
  end

  // ===========================================================================
  // Payload RAM, four rows a slot, one RAM per sector of a beat
  // ===========================================================================

  // A read of an odd sector count arrives in 32-byte beats, so each sector
  // of a row is written on its own
  wire               rd_en;
  wire [ SLOT_W+1:0] rd_addr;
  wire [2*ROW_W-1:0] rd_row;

  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : gen_half
      thb_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(SLOTS * 4)
      ) u_payload (
          .clk    (clk),
          .wr_en  (s_wr_valid[h]),
          .wr_addr({s_wr_slot, s_wr_beat}),
          .wr_data({s_wr_poison[h], s_wr_data[h*HALF_W+:HALF_W]}),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_row[h*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Ready blocks
  // ===========================================================================

  // A block queued while the queue is empty is also offered to the feeder
  // in the same cycle, and is written to the queue only if it does not
  // leave then.
  wire                 queue_valid;
  wire [`THB_ZB_W-1:0] queue_head;
  wire                 queue_push;
  wire                 queue_pop;
  wire                 head_valid;
  wire [`THB_ZB_W-1:0] head;

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(`THB_ZB_W),
      .DEPTH(BLOCK_DEPTH)
  ) u_blocks (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push),
      .s_ready(s_block_ready),
      .s_data (s_block_data),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_valid = queue_valid || s_block_valid;
  assign head = queue_valid ? queue_head : s_block_data;

  // ===========================================================================
  // Feeder: payload beats in order into the decompressor
  // ===========================================================================

  wire [`THB_ZCODE_W-1:0] head_code;
  wire [ `THB_ZFMT_W-1:0] head_format;
  wire                    head_nodata;
  wire [      SLOT_W-1:0] head_slot;
  wire [             1:0] head_last_beat;
  wire                    unused_valid;
  wire [             3:0] head_sectors;

  assign head_code   = head[`THB_ZB_CODE_MSB:`THB_ZB_CODE_LSB];
  assign head_format = head[`THB_ZB_FMT_MSB:`THB_ZB_FMT_LSB];
  assign head_nodata = head[`THB_ZB_NODATA];
  assign head_slot   = head[`THB_ZB_SLOT_MSB:`THB_ZB_SLOT_LSB];

  thb_zdecomp_code u_code (
      .code     (head_code),
      .format   (head_format),
      .valid    (unused_valid),
      .sectors  (head_sectors),
      .last_beat(head_last_beat)
  );

  reg  [          1:0] beat_reg;
  reg                  pres_reg;
  reg                  pres_nodata_reg;
  reg  [`THB_ZB_W-1:0] pres_block_reg;
  wire                 dec_ready;
  wire                 block_now;
  wire                 head_single;
  wire [          1:0] head_halves;
  wire                 row_written;
  wire                 direct;
  wire                 issue;
  wire                 issue_last;

  assign block_now = !queue_valid && s_block_valid;
  assign head_single = head_nodata || (head_last_beat == 2'd0);
  assign head_halves = (head_sectors > 4'd1) ? 2'b11 : 2'b01;

  // The RAM returns old data on a same-row write, so a row is never read in
  // the cycle it is written. A one-row block whose row is written whole in
  // the cycle it is queued goes to the decompressor straight from the fill
  // beat instead, when the decompressor takes it at once.
  assign row_written = (s_wr_valid != 2'b00) && !head_nodata &&
      ({s_wr_slot, s_wr_beat} == {head_slot, beat_reg});
  assign direct = block_now && head_single && !pres_reg && dec_ready &&
      (head_nodata || (row_written && ((s_wr_valid & head_halves) == head_halves)));

  // A beat is read when the one on show leaves, so the RAM output register
  // doubles as the skid stage
  assign issue = head_valid && !direct && !row_written && (!pres_reg || dec_ready);
  assign issue_last = head_nodata || (beat_reg == head_last_beat);
  assign queue_pop = issue && issue_last && queue_valid;
  assign queue_push = s_block_valid && s_block_ready &&
      (queue_valid || !((issue && issue_last) || direct));
  assign rd_en = issue && !head_nodata;
  assign rd_addr = {head_slot, beat_reg};
  assign slot_done = ((issue && issue_last) || direct) && !head_nodata;
  assign done_slot = head_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 2'd0;
      pres_reg <= 1'b0;
    end else begin
      if (issue) begin
        beat_reg <= issue_last ? 2'd0 : beat_reg + 2'd1;
      end
      if (issue) begin
        pres_reg <= 1'b1;
      end else if (dec_ready) begin
        pres_reg <= 1'b0;
      end
    end
  end

  reg [1:0] pres_beat_reg;
  reg       pres_last_reg;

  always @(posedge clk) begin
    if (issue) begin
      pres_beat_reg   <= beat_reg;
      pres_last_reg   <= issue_last;
      pres_nodata_reg <= head_nodata;
      if (beat_reg == 2'd0) begin
        pres_block_reg <= head;
      end
    end
  end

  // Beat on offer
  wire [  `THB_ZB_W-1:0] feed_block;
  wire [`THB_BEAT_W-1:0] feed_data;
  wire [            1:0] feed_poison;

  assign feed_block = pres_reg ? pres_block_reg : head;
  assign feed_data = pres_reg ?
      (pres_nodata_reg ? {`THB_BEAT_W{1'b0}} : {rd_row[ROW_W+:HALF_W], rd_row[0+:HALF_W]}) :
      (head_nodata ? {`THB_BEAT_W{1'b0}} : s_wr_data);
  assign feed_poison = pres_reg ?
      (pres_nodata_reg ? 2'b00 : {rd_row[2*ROW_W-1], rd_row[ROW_W-1]}) :
      (head_nodata ? 2'b00 : s_wr_poison);

  // ===========================================================================
  // Sector poison of raw blocks
  // ===========================================================================

  // A raw block stored with a poisoned sector must be read back with only
  // that sector poisoned. The decompressor would fail the whole block, so a
  // raw block enters it without poison, and the poison of each sector is
  // carried alongside to its output beat.
  wire       feed_take;
  wire       feed_raw;
  wire [1:0] feed_beat;
  wire       feed_last;
  wire [7:0] raw_poison_next;
  reg  [7:0] raw_poison_reg;
  wire       raw_valid;
  wire [8:0] raw_head;
  wire [7:0] raw_sectors;
  wire       raw_pop;

  assign feed_take = (pres_reg || direct) && dec_ready;
  assign feed_raw = (feed_block[`THB_ZB_CODE_MSB:`THB_ZB_CODE_LSB] == `THB_ZCODE_RAW) &&
      !feed_block[`THB_ZB_NODATA];
  assign feed_beat = pres_reg ? pres_beat_reg : 2'd0;
  assign feed_last = pres_reg ? pres_last_reg : 1'b1;
  assign raw_poison_next = ((feed_beat == 2'd0) ? 8'd0 : raw_poison_reg) |
      ({6'd0, feed_poison} << {feed_beat, 1'b0});

  always @(posedge clk) begin
    if (feed_take) begin
      raw_poison_reg <= raw_poison_next;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(9),
      .DEPTH(8)
  ) u_raw_poison (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(feed_take && feed_last),
      .s_ready(),
      .s_data ({feed_raw, raw_poison_next}),
      .m_valid(raw_valid),
      .m_ready(raw_pop),
      .m_data (raw_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign raw_pop = m_beat_valid && m_beat_ready && m_beat_last;
  assign raw_sectors = raw_head[7:0];
  assign m_beat_sectors = (raw_valid && raw_head[8]) ? raw_sectors[{m_beat_index, 1'b0}+:2] : 2'b00;

  // ===========================================================================
  // Decompressor
  // ===========================================================================

  wire             dec_valid;
  wire [      1:0] dec_beat;
  wire [TRK_W-1:0] dec_tag;

  thb_zdecomp #(
      .TAG_WIDTH(TRK_W)
  ) u_zdecomp (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(pres_reg || direct),
      .s_ready(dec_ready),
      .s_code(feed_block[`THB_ZB_CODE_MSB:`THB_ZB_CODE_LSB]),
      .s_format(feed_block[`THB_ZB_FMT_MSB:`THB_ZB_FMT_LSB]),
      .s_clear(feed_block[`THB_ZB_CLEAR_MSB:`THB_ZB_CLEAR_LSB]),
      .s_line(feed_block[`THB_ZB_LINE]),
      .s_tag(feed_block[`THB_ZB_TRK_MSB:`THB_ZB_TRK_LSB]),
      .s_data(feed_data),
      .s_poison(feed_raw ? 2'b00 : feed_poison),
      .m_valid(dec_valid),
      .m_ready(m_beat_ready),
      .m_beat(dec_beat),
      .m_last(m_beat_last),
      .m_data(m_beat_data),
      .m_poison(m_beat_poison),
      .m_tag(dec_tag)
  );

  assign m_beat_valid = dec_valid;
  assign m_beat_index = dec_beat;
  assign m_beat_trk   = dec_tag;

  wire unused_ok;
  assign unused_ok = &{
    1'b0, unused_valid, feed_block[`THB_ZB_NODATA], feed_block[`THB_ZB_SLOT_MSB:`THB_ZB_SLOT_LSB]
  };

endmodule
