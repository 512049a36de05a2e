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
    output wire                       m_beat_last,
    output wire                       m_beat_corrupt,
    output wire                       m_beat_transit
);

  localparam SLOTS = `THB_L2_ZSLOTS;
  localparam SLOT_W = `THB_L2_ZSLOT_W;
  localparam BLOCK_DEPTH = 16;
  localparam TRK_W = `THB_L2_TRK_W;
  localparam HALF_W = `THB_BEAT_W / 2;
  localparam ROW_W = HALF_W + 1;
  localparam PARITY_W = HALF_W / 64;
  localparam CODED_W = PARITY_W + ROW_W;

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
  // Payload RAM, one RAM per row and sector, addressed by slot
  // ===========================================================================

  // A read of an odd sector count arrives in 32-byte beats, so each sector
  // of a row is written on its own. All eight sectors of a slot are read in
  // one cycle.
  wire                  rd_en;
  wire [    SLOT_W-1:0] rd_slot;
  wire [   8*ROW_W-1:0] ram_rows;
  wire [           7:0] ram_bad;
  wire [2*PARITY_W-1:0] wr_parity;

  // Parity per 64 bits of a sector, the poison bit taken with the last word.
  // A staged payload can be read again from memory, so parity is enough.
  genvar r;
  genvar h;
  genvar k;
  generate
    for (h = 0; h < 2; h = h + 1) begin : gen_parity
      for (k = 0; k < PARITY_W; k = k + 1) begin : gen_word
        if (k == PARITY_W - 1) begin : gen_last
          thb_parity #(
              .WIDTH(65)
          ) u_parity (
              .data  ({s_wr_poison[h], s_wr_data[h*HALF_W+k*64+:64]}),
              .parity(wr_parity[h*PARITY_W+k])
          );
        end else begin : gen_other
          thb_parity #(
              .WIDTH(64)
          ) u_parity (
              .data  (s_wr_data[h*HALF_W+k*64+:64]),
              .parity(wr_parity[h*PARITY_W+k])
          );
        end
      end
    end

    for (r = 0; r < 4; r = r + 1) begin : gen_row
      for (h = 0; h < 2; h = h + 1) begin : gen_half
        wire [ CODED_W-1:0] coded;
        wire [PARITY_W-1:0] parity;

        thb_ram_1r1w #(
            .WIDTH(CODED_W),
            .DEPTH(SLOTS)
        ) u_payload (
            .clk(clk),
            .wr_en(s_wr_valid[h] && (s_wr_beat == r)),
            .wr_addr(s_wr_slot),
            .wr_data({
              wr_parity[h*PARITY_W+:PARITY_W], s_wr_poison[h], s_wr_data[h*HALF_W+:HALF_W]
            }),
            .rd_en(rd_en),
            .rd_addr(rd_slot),
            .rd_data(coded)
        );

        for (k = 0; k < PARITY_W; k = k + 1) begin : gen_check
          if (k == PARITY_W - 1) begin : gen_last
            thb_parity #(
                .WIDTH(65)
            ) u_parity (
                .data  ({coded[HALF_W], coded[k*64+:64]}),
                .parity(parity[k])
            );
          end else begin : gen_other
            thb_parity #(
                .WIDTH(64)
            ) u_parity (
                .data  (coded[k*64+:64]),
                .parity(parity[k])
            );
          end
        end

        assign ram_rows[(2*r+h)*ROW_W+:ROW_W] = coded[ROW_W-1:0];
        assign ram_bad[2*r+h] = (parity != coded[CODED_W-1:ROW_W]);
      end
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
  // Feeder: whole blocks, read from the RAM in one cycle
  // ===========================================================================

  wire [`THB_ZCODE_W-1:0] head_code;
  wire [ `THB_ZFMT_W-1:0] head_format;
  wire                    head_nodata;
  wire [      SLOT_W-1:0] head_slot;
  wire [             1:0] head_last_beat;
  wire                    unused_valid;
  wire [             3:0] head_sectors;
  wire                    head_raw;

  assign head_code   = head[`THB_ZB_CODE_MSB:`THB_ZB_CODE_LSB];
  assign head_format = head[`THB_ZB_FMT_MSB:`THB_ZB_FMT_LSB];
  assign head_nodata = head[`THB_ZB_NODATA];
  assign head_slot   = head[`THB_ZB_SLOT_MSB:`THB_ZB_SLOT_LSB];
  assign head_raw    = (head_code == `THB_ZCODE_RAW) && !head_nodata;

  thb_zdecomp_code u_code (
      .code     (head_code),
      .format   (head_format),
      .valid    (unused_valid),
      .sectors  (head_sectors),
      .last_beat(head_last_beat)
  );

  reg                  pres_reg;
  reg                  pres_raw_reg;
  reg                  pres_nodata_reg;
  reg  [          3:0] pres_sectors_reg;
  reg  [`THB_ZB_W-1:0] pres_block_reg;
  reg                  shadow_reg;
  reg  [   SLOT_W-1:0] shadow_slot_reg;
  wire                 dec_ready;
  wire                 pres_leave;
  wire                 block_now;
  wire                 head_single;
  wire [          1:0] head_halves;
  wire                 row_written;
  wire                 shadow_hit;
  wire                 shadow_read;
  wire                 direct;
  wire                 issue;

  assign block_now = !queue_valid && s_block_valid;
  assign head_single = head_nodata || (head_last_beat == 2'd0);
  assign head_halves = (head_sectors > 4'd1) ? 2'b11 : 2'b01;

  // While the RAM output is free, every fill write also reads its slot, so
  // the RAM output and the forwarded sector hold the slot as it was before
  // the current cycle. A coded block then goes to the decompressor in the
  // cycle it is queued, built from that image and the fill beat of the
  // cycle, when the decompressor takes it at once. A one-row block whose row
  // is written whole in that cycle needs no image.
  assign row_written = (s_wr_valid != 2'b00) && !head_nodata &&
      ({s_wr_slot, s_wr_beat} == {head_slot, 2'd0});
  assign shadow_hit = shadow_reg && (shadow_slot_reg == head_slot);
  assign direct = block_now && !head_raw && !pres_reg && dec_ready && (head_nodata || shadow_hit ||
      (head_single && row_written && ((s_wr_valid & head_halves) == head_halves)));

  // The RAM output register holds the block on show, so a new read waits
  // until that block leaves
  assign issue = head_valid && !direct && (!pres_reg || pres_leave);
  assign shadow_read = !issue && !pres_reg && (s_wr_valid != 2'b00);
  assign queue_pop = issue && queue_valid;
  assign queue_push = s_block_valid && s_block_ready && (queue_valid || !(issue || direct));
  assign rd_en = (issue && !head_nodata) || shadow_read;
  assign rd_slot = issue ? head_slot : s_wr_slot;
  assign slot_done = (issue || direct) && !head_nodata;
  assign done_slot = head_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= 1'b0;
    end else if (shadow_read) begin
      shadow_reg <= 1'b1;
    end else if (issue || (s_wr_valid != 2'b00)) begin
      shadow_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (shadow_read) begin
      shadow_slot_reg <= s_wr_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pres_reg <= 1'b0;
    end else if (issue) begin
      pres_reg <= 1'b1;
    end else if (pres_leave) begin
      pres_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      pres_block_reg   <= head;
      pres_raw_reg     <= head_raw;
      pres_nodata_reg  <= head_nodata;
      pres_sectors_reg <= head_sectors;
    end
  end

  // ===========================================================================
  // Write forwarding
  // ===========================================================================

  // The RAM returns old data for a sector written in the cycle it is read,
  // so that sector is taken from the fill beat instead
  reg  [        1:0] fwd_half_reg;
  reg  [        1:0] fwd_row_reg;
  reg  [2*ROW_W-1:0] fwd_data_reg;
  wire [8*ROW_W-1:0] image_rows;
  wire [8*ROW_W-1:0] stored_rows;
  wire [8*ROW_W-1:0] direct_rows;

  always @(posedge clk) begin
    if (rd_en) begin
      fwd_half_reg <= (s_wr_slot == rd_slot) ? s_wr_valid : 2'b00;
      fwd_row_reg <= s_wr_beat;
      fwd_data_reg <= {
        s_wr_poison[1], s_wr_data[HALF_W+:HALF_W], s_wr_poison[0], s_wr_data[0+:HALF_W]
      };
    end
  end

  generate
    for (r = 0; r < 4; r = r + 1) begin : gen_image
      for (h = 0; h < 2; h = h + 1) begin : gen_half
        assign stored_rows[(2*r+h)*ROW_W+:ROW_W] =
            (fwd_half_reg[h] && (fwd_row_reg == r)) ? fwd_data_reg[h*ROW_W+:ROW_W] :
            ram_rows[(2*r+h)*ROW_W+:ROW_W];
        assign image_rows[(2*r+h)*ROW_W+:ROW_W] = pres_nodata_reg ? {ROW_W{1'b0}} :
            stored_rows[(2*r+h)*ROW_W+:ROW_W];
        assign direct_rows[(2*r+h)*ROW_W+:ROW_W] = head_nodata ? {ROW_W{1'b0}} :
            (s_wr_valid[h] && (s_wr_beat == r)) ?
            {s_wr_poison[h], s_wr_data[h*HALF_W+:HALF_W]} :
            (shadow_hit ? stored_rows[(2*r+h)*ROW_W+:ROW_W] : {ROW_W{1'b0}});
      end
    end
  endgenerate

  // Parity of the stored rows
  // Only the sectors of the block's payload are checked, because the other
  // rows of the slot hold older payloads or were never written. A failing
  // row poisons the whole block.
  wire [7:0] stored_bad;
  wire [7:0] pres_used;
  wire [7:0] head_used;
  wire [7:0] written_now;
  wire       image_bad;
  wire       direct_bad;

  generate
    for (r = 0; r < 4; r = r + 1) begin : gen_bad
      for (h = 0; h < 2; h = h + 1) begin : gen_half
        assign stored_bad[2*r+h]  = ram_bad[2*r+h] && !(fwd_half_reg[h] && (fwd_row_reg == r));
        assign pres_used[2*r+h]   = ((2 * r + h) < pres_sectors_reg);
        assign head_used[2*r+h]   = ((2 * r + h) < head_sectors);
        assign written_now[2*r+h] = s_wr_valid[h] && (s_wr_beat == r);
      end
    end
  endgenerate

  assign image_bad = !pres_nodata_reg && ((stored_bad & pres_used) != 8'd0);
  assign direct_bad = !head_nodata && shadow_hit &&
      ((stored_bad & head_used & ~written_now) != 8'd0);

  // Payload and sector poison of the block on show
  wire [4*`THB_BEAT_W-1:0] image_data;
  wire [              7:0] image_poison;
  wire [4*`THB_BEAT_W-1:0] direct_data;
  wire [              7:0] direct_poison;

  generate
    for (r = 0; r < 8; r = r + 1) begin : gen_split
      assign image_data[r*HALF_W+:HALF_W] = image_rows[r*ROW_W+:HALF_W];
      assign image_poison[r] = image_rows[r*ROW_W+HALF_W] || image_bad;
      assign direct_data[r*HALF_W+:HALF_W] = direct_rows[r*ROW_W+:HALF_W];
      assign direct_poison[r] = direct_rows[r*ROW_W+HALF_W] || direct_bad;
    end
  endgenerate

  // ===========================================================================
  // Raw path past the decompressor
  // ===========================================================================

  // A raw block holds no code to check, so its rows leave straight from the
  // RAM output, the requested line first, each with the poison of its own
  // sectors. A raw block waits while a decoded block is leaving, and once
  // its first beat is on offer it leaves whole.
  reg  [1:0] raw_beat_reg;
  reg        raw_lock_reg;
  reg        dec_mid_reg;
  wire       dec_valid;
  wire       dec_last;
  wire       raw_turn;
  wire       raw_take;
  wire       raw_last;
  wire [1:0] raw_row;

  assign raw_turn = pres_reg && pres_raw_reg && (raw_lock_reg || (!dec_mid_reg && !dec_valid));
  assign raw_take = raw_turn && m_beat_ready;
  assign raw_last = (raw_beat_reg == 2'd3);
  assign raw_row = {raw_beat_reg[1] ^ pres_block_reg[`THB_ZB_LINE], raw_beat_reg[0]};
  assign pres_leave = pres_reg && (pres_raw_reg ? (raw_take && raw_last) : dec_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      raw_beat_reg <= 2'd0;
      raw_lock_reg <= 1'b0;
      dec_mid_reg  <= 1'b0;
    end else begin
      if (raw_take) begin
        raw_beat_reg <= raw_beat_reg + 2'd1;
      end
      raw_lock_reg <= raw_turn && !(raw_take && raw_last);
      if (dec_valid && m_beat_ready && !raw_turn) begin
        dec_mid_reg <= !dec_last;
      end
    end
  end

  // ===========================================================================
  // Decompressor
  // ===========================================================================

  wire [              1:0] dec_beat;
  wire [          TRK_W:0] dec_tag;
  wire [  `THB_BEAT_W-1:0] dec_data;
  wire                     dec_poison;
  wire                     dec_check_fail;
  wire [    `THB_ZB_W-1:0] feed_block;
  wire [4*`THB_BEAT_W-1:0] feed_data;
  wire [              7:0] feed_poison;

  assign feed_block  = pres_reg ? pres_block_reg : head;
  assign feed_data   = pres_reg ? image_data : direct_data;
  assign feed_poison = pres_reg ? image_poison : direct_poison;

  thb_zdecomp #(
      .TAG_WIDTH    (TRK_W + 1),
      .WHOLE_VERDICT(1)
  ) u_zdecomp (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid((pres_reg && !pres_raw_reg) || direct),
      .s_ready(dec_ready),
      .s_code(feed_block[`THB_ZB_CODE_MSB:`THB_ZB_CODE_LSB]),
      .s_format(feed_block[`THB_ZB_FMT_MSB:`THB_ZB_FMT_LSB]),
      .s_clear(feed_block[`THB_ZB_CLEAR_MSB:`THB_ZB_CLEAR_LSB]),
      .s_line(feed_block[`THB_ZB_LINE]),
      .s_tag({pres_reg ? image_bad : direct_bad, feed_block[`THB_ZB_TRK_MSB:`THB_ZB_TRK_LSB]}),
      .s_data(feed_data),
      .s_poison(feed_poison),
      .m_valid(dec_valid),
      .m_ready(m_beat_ready && !raw_turn),
      .m_beat(dec_beat),
      .m_last(dec_last),
      .m_data(dec_data),
      .m_poison(dec_poison),
      .m_check_fail(dec_check_fail),
      .m_tag(dec_tag)
  );

  // ===========================================================================
  // Output
  // ===========================================================================

  assign m_beat_valid = raw_turn || dec_valid;
  assign m_beat_trk = raw_turn ? pres_block_reg[`THB_ZB_TRK_MSB:`THB_ZB_TRK_LSB] :
      dec_tag[TRK_W-1:0];
  assign m_beat_index = raw_turn ? raw_row : dec_beat;
  assign m_beat_data = raw_turn ? image_data[raw_row*`THB_BEAT_W+:`THB_BEAT_W] : dec_data;
  assign m_beat_poison = raw_turn ? 1'b0 : dec_poison;
  assign m_beat_sectors = raw_turn ? image_poison[{raw_row, 1'b0}+:2] : 2'b00;
  assign m_beat_last = raw_turn ? raw_last : dec_last;
  assign m_beat_corrupt = !raw_turn && dec_check_fail;
  assign m_beat_transit = raw_turn ? image_bad : dec_tag[TRK_W];

  wire unused_ok;
  assign unused_ok = &{
    1'b0, unused_valid, feed_block[`THB_ZB_NODATA], feed_block[`THB_ZB_SLOT_MSB:`THB_ZB_SLOT_LSB]
  };

endmodule
