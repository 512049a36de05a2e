// =============================================================================
// thb_l2_slice_zpath.v
// L2 slice depth code and compression glue
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_slice_zpath (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [     `THB_L2_TRK_W-1:0] free_trk,
    input  wire [       `THB_BEAT_W-1:0] rd_data,
    input  wire [    `THB_L2_DEST_W-1:0] rd_dest,
    input  wire [     `THB_POISON_W-1:0] rd_word_double,
    input  wire [       `THB_BEAT_W-1:0] fill_data,
    input  wire                          tag_look_valid,
    output wire                          code_look_valid,
    output wire [       `THB_ADDR_W-1:0] code_look_addr,
    input  wire                          look_valid_out,
    input  wire                          look_managed,
    input  wire                          look_compress,
    input  wire [       `THB_ZFMT_W-1:0] look_format,
    input  wire [                  31:0] look_clear,
    input  wire [       `THB_ADDR_W-1:0] look_meta_line,
    input  wire [`THB_META_NIBBLE_W-1:0] look_nibble,
    input  wire                          code_push,
    input  wire [       `THB_ADDR_W-1:0] code_push_addr,
    input  wire                          code_push_raw,
    output wire [                   3:0] code_count,
    output wire                          code_valid,
    input  wire                          code_ready,
    output wire [    `THB_META_OP_W-1:0] code_op,
    output wire [       `THB_ADDR_W-1:0] code_line,
    output wire [`THB_META_NIBBLE_W-1:0] code_nibble,
    output wire [      `THB_ZCODE_W-1:0] code_value,
    input  wire                          code_read,
    output wire [   `THB_META_TAG_W-1:0] code_tag,
    input  wire                          slot_valid,
    output wire                          slot_grant,
    output wire [   `THB_L2_ZSLOT_W-1:0] slot_id,
    input  wire                          slot_free_valid,
    input  wire [   `THB_L2_ZSLOT_W-1:0] slot_free,
    input  wire [                   1:0] zwr_valid,
    input  wire [   `THB_L2_ZSLOT_W-1:0] zwr_slot,
    input  wire [                   1:0] zwr_beat,
    input  wire [                   1:0] zwr_poison,
    input  wire                          zblock_valid,
    output wire                          zblock_ready,
    input  wire [         `THB_ZB_W-1:0] zblock_data,
    output wire                          dec_valid,
    input  wire                          dec_ready,
    output wire [     `THB_L2_TRK_W-1:0] dec_trk,
    output wire [                   1:0] dec_index,
    output wire [       `THB_BEAT_W-1:0] dec_data,
    output wire                          dec_poison,
    output wire [                   1:0] dec_sectors,
    output wire                          dec_last,
    output wire                          dec_check_fail,
    output wire                          dec_transit,
    output wire                          zev_beat,
    output wire                          zev_wbb_valid,
    input  wire                          zev_wbb_ready,
    output wire [     `THB_L2_WBB_W-1:0] zev_wbb_id,
    output wire                          zev_wbb_half,
    output wire [       `THB_BEAT_W-1:0] zev_wbb_data,
    output wire [       `THB_MASK_W-1:0] zev_wbb_mask,
    output wire [     `THB_POISON_W-1:0] zev_wbb_poison,
    output wire                          zev_wbb_last,
    output wire                          zev_evt_valid,
    output wire                          zev_evt_double,
    output wire                          zev_evt_fatal,
    output wire [     `THB_L2_WBB_W-1:0] zev_evt_wbb,
    output wire [                   5:0] zev_evt_row,
    input  wire                          rd_client_valid
);
  wire                    zev_surf_valid;
  wire                    zev_surf_compress;
  wire [ `THB_ZFMT_W-1:0] zev_surf_format;
  wire [            31:0] zev_surf_clear;
  wire                    zev_code_valid;
  wire                    zev_code_ready;
  wire [`THB_ZCODE_W-1:0] zev_code_value;

  // ---- Code reads and writes in decide order
  thb_l2_code u_code (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_wr_push       (code_push),
      .s_wr_addr       (code_push_addr),
      .s_wr_raw        (code_push_raw),
      .s_rd_push       (code_read),
      .s_rd_line       (look_meta_line),
      .s_rd_nibble     (look_nibble),
      .s_rd_tag        (free_trk),
      .count           (code_count),
      .look_busy       (tag_look_valid),
      .m_look_valid    (code_look_valid),
      .m_look_addr     (code_look_addr),
      .s_look_valid    (look_valid_out),
      .s_look_managed  (look_managed),
      .s_look_meta_line(look_meta_line),
      .s_look_nibble   (look_nibble),
      .s_look_compress (look_compress),
      .s_look_format   (look_format),
      .s_look_clear    (look_clear),
      .m_surf_valid    (zev_surf_valid),
      .m_surf_compress (zev_surf_compress),
      .m_surf_format   (zev_surf_format),
      .m_surf_clear    (zev_surf_clear),
      .s_zcode_valid   (zev_code_valid),
      .s_zcode_ready   (zev_code_ready),
      .s_zcode_value   (zev_code_value),
      .m_code_valid    (code_valid),
      .m_code_ready    (code_ready),
      .m_code_op       (code_op),
      .m_code_line     (code_line),
      .m_code_nibble   (code_nibble),
      .m_code_value    (code_value),
      .m_code_tag      (code_tag)
  );

  // ---- Compressor of evicted managed blocks
  assign zev_beat = rd_client_valid && rd_dest[`THB_DEST_EVICT] && rd_dest[`THB_DEST_ZCOMP];

  thb_l2_zevict u_zevict (
      .clk(clk),
      .rst_n(rst_n),
      .s_beat_valid(zev_beat),
      .s_beat_line(rd_dest[`THB_DEST_LINE]),
      .s_beat_wbb(rd_dest[`THB_DEST_WBB_MSB:`THB_DEST_WBB_LSB]),
      .s_beat_data(rd_data),
      .s_beat_poison  ({{4{rd_dest[`THB_DEST_POIS_LSB+1]}}, {4{rd_dest[`THB_DEST_POIS_LSB]}}} |
                       rd_word_double),
      .s_surf_valid(zev_surf_valid),
      .s_surf_compress(zev_surf_compress),
      .s_surf_format(zev_surf_format),
      .s_surf_clear(zev_surf_clear),
      .m_code_valid(zev_code_valid),
      .m_code_ready(zev_code_ready),
      .m_code_value(zev_code_value),
      .m_wbb_valid(zev_wbb_valid),
      .m_wbb_ready(zev_wbb_ready),
      .m_wbb_id(zev_wbb_id),
      .m_wbb_half(zev_wbb_half),
      .m_wbb_data(zev_wbb_data),
      .m_wbb_mask(zev_wbb_mask),
      .m_wbb_poison(zev_wbb_poison),
      .m_wbb_last(zev_wbb_last),
      .m_evt_valid(zev_evt_valid),
      .m_evt_double(zev_evt_double),
      .m_evt_fatal(zev_evt_fatal),
      .m_evt_wbb(zev_evt_wbb),
      .m_evt_row(zev_evt_row)
  );

  // ---- Payload staging and decompressor of pair fills
  thb_l2_zfill u_zfill (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_slot_valid  (slot_valid),
      .s_slot_grant  (slot_grant),
      .s_slot_id     (slot_id),
      .s_free_valid  (slot_free_valid),
      .s_free_slot   (slot_free),
      .s_wr_valid    (zwr_valid),
      .s_wr_slot     (zwr_slot),
      .s_wr_beat     (zwr_beat),
      .s_wr_data     (fill_data),
      .s_wr_poison   (zwr_poison),
      .s_block_valid (zblock_valid),
      .s_block_ready (zblock_ready),
      .s_block_data  (zblock_data),
      .m_beat_valid  (dec_valid),
      .m_beat_ready  (dec_ready),
      .m_beat_trk    (dec_trk),
      .m_beat_index  (dec_index),
      .m_beat_data   (dec_data),
      .m_beat_poison (dec_poison),
      .m_beat_sectors(dec_sectors),
      .m_beat_last   (dec_last),
      .m_beat_corrupt(dec_check_fail),
      .m_beat_transit(dec_transit)
  );

  wire unused_ok;
  assign unused_ok = &{1'b0, rd_dest};

endmodule
