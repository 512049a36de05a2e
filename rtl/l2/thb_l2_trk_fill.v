// =============================================================================
// thb_l2_trk_fill.v
// Fill and decoded beat routing of the trackers
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk_fill (
    input  wire                       dec_fetch_hi,
    input  wire                       dec_fwd,
    input  wire                       dec_one,
    input  wire [ `THB_L2_WAIT_W-1:0] dec_own,
    input  wire [                8:0] dec_set,
    input  wire [                2:0] dec_way,
    input  wire [                3:0] fill_fetch,
    input  wire                       fill_hi,
    input  wire                       fill_na,
    input  wire [ `THB_L2_WAIT_W-1:0] fill_own,
    input  wire                       fill_pair,
    input  wire [                8:0] fill_set,
    input  wire [`THB_L2_ZSLOT_W-1:0] fill_slot,
    input  wire [  `THB_L2_TRK_W-1:0] fill_trk,
    input  wire [                3:0] fill_way,
    input  wire [               31:0] fill_zclear,
    input  wire [                3:0] fill_zcode,
    input  wire [                1:0] fill_zfmt,
    input  wire                       m_block_ready,
    input  wire                       m_fw_ready,
    input  wire                       m_fwd_ready,
    input  wire                       m_na_ready,
    input  wire [                1:0] na_left,
    input  wire                       nodata_hi,
    input  wire [  `THB_L2_TRK_W-1:0] nodata_trk,
    input  wire                       nodata_valid,
    input  wire [               31:0] nodata_zclear,
    input  wire [                3:0] nodata_zcode,
    input  wire [                1:0] nodata_zfmt,
    input  wire [    `THB_BEAT_W-1:0] s_dec_data,
    input  wire [                1:0] s_dec_index,
    input  wire                       s_dec_last,
    input  wire                       s_dec_poison,
    input  wire [                1:0] s_dec_sectors,
    input  wire [  `THB_L2_TRK_W-1:0] s_dec_trk,
    input  wire                       s_dec_valid,
    input  wire [                1:0] s_fill_chunk,
    input  wire [    `THB_BEAT_W-1:0] s_fill_data,
    input  wire                       s_fill_err,
    input  wire                       s_fill_last,
    input  wire [  `THB_POISON_W-1:0] s_fill_poison,
    input  wire [                1:0] s_fill_sector_valid,
    input  wire                       s_fill_valid,
    output wire                       fill_done_here,
    output wire [                3:0] fill_poison_sectors,
    output wire                       fill_take,
    output wire [      `THB_ZB_W-1:0] m_block_data,
    output wire                       m_block_valid,
    output wire [`THB_L2_ZSLOT_W-1:0] m_free_slot,
    output wire                       m_free_valid,
    output wire                       m_fw_block,
    output wire [      `THB_FW_W-1:0] m_fw_data,
    output wire                       m_fw_valid,
    output wire [                1:0] m_fwd_chunk,
    output wire [    `THB_BEAT_W-1:0] m_fwd_data,
    output wire [ `THB_L2_WAIT_W-1:0] m_fwd_entry,
    output wire                       m_fwd_err,
    output wire [                1:0] m_fwd_sectors,
    output wire                       m_fwd_valid,
    output wire [                1:0] m_na_chunk,
    output wire [    `THB_BEAT_W-1:0] m_na_data,
    output wire [ `THB_L2_WAIT_W-1:0] m_na_entry,
    output wire                       m_na_err,
    output wire                       m_na_valid,
    output wire [                1:0] m_zwr_beat,
    output wire [                1:0] m_zwr_poison,
    output wire [`THB_L2_ZSLOT_W-1:0] m_zwr_slot,
    output wire [                1:0] m_zwr_valid,
    output wire                       na_chunk_bit,
    output wire                       na_err_beat,
    output wire                       nodata_push,
    output wire                       s_dec_ready,
    output wire                       s_fill_ready
);

  localparam SLOT_W = `THB_L2_ZSLOT_W;
  localparam SECTOR_BYTES = `THB_SECTOR_BYTES;

  wire [1:0] fill_half_fetch;
  wire [1:0] fill_sectors;
  wire       na_data_beat;

  assign fill_half_fetch = s_fill_chunk[0] ? fill_fetch[3:2] : fill_fetch[1:0];
  assign fill_sectors = s_fill_sector_valid & fill_half_fetch;

  // Poisoned granules of a raw fill
  wire [1:0] fill_poison_half;
  wire       fill_poison_asked;

  assign fill_poison_half = fill_sectors & {|s_fill_poison[7:4], |s_fill_poison[3:0]};
  assign fill_poison_sectors = s_fill_chunk[0] ? {fill_poison_half, 2'b00} :
      {2'b00, fill_poison_half};
  assign fill_poison_asked = |(s_fill_poison &
      {{4{s_fill_sector_valid[1]}}, {4{s_fill_sector_valid[0]}}});

  // Cached fill: masked array write of the fetched sectors. Decoded beats of
  // a pair go first. A decoded beat of the asked line also goes to the
  // response port, so it leaves only when both can take it.
  wire fill_push;
  wire pair_ready;
  wire dec_go;
  wire dec_write;

  // A refetch of one line writes its decoded beats one at a time, because
  // a block write takes all four halves. Those of the other line carry an
  // empty mask, so the last one still reports the fill.
  assign dec_write = !dec_one || (s_dec_index[1] == dec_fetch_hi);
  assign m_fw_block = s_dec_valid && !dec_one;

  assign dec_go = s_dec_valid && (!dec_fwd || m_fwd_ready);
  assign m_fwd_valid = s_dec_valid && dec_fwd && m_fw_ready;
  assign m_fwd_entry = dec_own;
  assign m_fwd_chunk = s_dec_index;
  assign m_fwd_data = s_dec_data;
  assign m_fwd_err = s_dec_poison;
  assign m_fwd_sectors = s_dec_sectors;

  assign m_fw_valid = dec_go || (!s_dec_valid && s_fill_valid && !fill_na && !fill_pair);
  assign m_fw_data = s_dec_valid ? {
    s_dec_last,
    s_dec_trk,
    s_dec_index[0],
    dec_way,
    s_dec_index[1],
    dec_set,
    {`THB_MASK_W{dec_write}},
    s_dec_data
  } : {
    s_fill_last,
    fill_trk,
    s_fill_chunk[0],
    fill_way,
    fill_set,
    {{SECTOR_BYTES{fill_sectors[1]}}, {SECTOR_BYTES{fill_sectors[0]}}},
    s_fill_data
  };
  assign s_dec_ready = m_fw_ready && (!dec_fwd || m_fwd_ready);

  // Payload of a pair into its staging slot; the last beat queues the block
  assign fill_push = s_fill_valid && fill_pair && s_fill_last && !s_fill_err;
  assign pair_ready = !fill_push || m_block_ready;
  assign m_zwr_valid = (s_fill_valid && fill_pair && pair_ready) ? s_fill_sector_valid : 2'b00;
  assign m_zwr_slot = fill_slot;
  assign m_zwr_beat = s_fill_chunk;
  assign m_zwr_poison = {|s_fill_poison[7:4], |s_fill_poison[3:0]};
  assign m_free_valid = s_fill_valid && fill_pair && s_fill_last && s_fill_err;
  assign m_free_slot = fill_slot;
  assign nodata_push = nodata_valid && !fill_push && m_block_ready;
  assign m_block_valid = fill_push || nodata_valid;
  assign m_block_data = fill_push ? {
    1'b0,
    fill_hi,
    fill_zclear,
    fill_zfmt,
    fill_zcode,
    fill_slot,
    fill_trk
  } : {
    1'b1,
    nodata_hi,
    nodata_zclear,
    nodata_zfmt,
    nodata_zcode,
    {SLOT_W{1'b0}},
    nodata_trk
  };

  // Non-allocating fill: a beat per chunk, and error beats for chunks never sent
  assign na_data_beat = (s_fill_sector_valid != 2'b00);
  assign na_err_beat = !na_data_beat && s_fill_last && s_fill_err && (na_left != 2'b00);
  assign na_chunk_bit = na_data_beat ? s_fill_chunk[0] : !na_left[0];
  assign m_na_valid = s_fill_valid && fill_na && (na_data_beat || na_err_beat);
  assign m_na_entry = fill_own;
  assign m_na_chunk = {fill_hi, na_chunk_bit};
  assign m_na_data = s_fill_data;
  assign m_na_err = na_err_beat || (na_data_beat && fill_poison_asked);

  assign s_fill_ready = fill_na ? (na_err_beat ? 1'b0 : (!na_data_beat || m_na_ready)) :
      (fill_pair ? pair_ready : (m_fw_ready && !s_dec_valid));
  assign fill_take = s_fill_valid && s_fill_ready;
  assign fill_done_here = fill_take && s_fill_last && fill_na;

endmodule
