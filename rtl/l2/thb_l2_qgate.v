// =============================================================================
// thb_l2_qgate.v
// Quarantine check on the memory read path
// =============================================================================

`include "thb_defs.vh"

module thb_l2_qgate #(
    parameter TAG_W = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // Read requests from the slice
    input  wire                     s_rd_valid,
    output wire                     s_rd_ready,
    input  wire [  `THB_ADDR_W-1:0] s_rd_addr,
    input  wire [              3:0] s_rd_sectors,
    input  wire [        TAG_W-1:0] s_rd_tag,
    input  wire                     s_rd_meta,
    // Read requests to the memory interface
    output wire                     m_rd_valid,
    input  wire                     m_rd_ready,
    output wire [  `THB_ADDR_W-1:0] m_rd_addr,
    output wire [              3:0] m_rd_sectors,
    output wire [        TAG_W-1:0] m_rd_tag,
    output wire                     m_rd_meta,
    // Quarantine lookup
    output wire [  `THB_ADDR_W-1:0] look_addr,
    input  wire                     look_hit,
    // Fill beats from the memory interface
    input  wire                     s_fill_valid,
    output wire                     s_fill_ready,
    input  wire [  `THB_BEAT_W-1:0] s_fill_data,
    input  wire [              1:0] s_fill_chunk,
    input  wire [              1:0] s_fill_sector_valid,
    input  wire [`THB_POISON_W-1:0] s_fill_poison,
    input  wire [        TAG_W-1:0] s_fill_tag,
    input  wire                     s_fill_meta,
    input  wire                     s_fill_last,
    input  wire                     s_fill_err,
    // Fill beats to the slice
    output wire                     m_fill_valid,
    input  wire                     m_fill_ready,
    output wire [  `THB_BEAT_W-1:0] m_fill_data,
    output wire [              1:0] m_fill_chunk,
    output wire [              1:0] m_fill_sector_valid,
    output wire [`THB_POISON_W-1:0] m_fill_poison,
    output wire [        TAG_W-1:0] m_fill_tag,
    output wire                     m_fill_meta,
    output wire                     m_fill_last,
    output wire                     m_fill_err,
    // Quarantine hit event
    output wire                     m_evt_valid,
    output wire [   `THB_EVT_W-1:0] m_evt_data
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam ADDR_W = `THB_ADDR_W;
  localparam HELD_W = TAG_W + 1;
  localparam HELD_DEPTH = 2;
  localparam OFFER_W = ADDR_W + 4 + TAG_W + 1;
  localparam OFFER_DEPTH = 2;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg                evt_valid_reg;
  reg  [ ADDR_W-1:0] evt_addr_reg;

  wire               held_push;
  wire               held_room;
  wire               held_valid;
  wire               held_pop;
  wire [ HELD_W-1:0] held_data;
  wire [        1:0] held_count;

  wire               offer_valid;
  wire               offer_pop;
  wire [OFFER_W-1:0] offer_data;
  wire [ ADDR_W-1:0] offer_addr;
  wire [  TAG_W-1:0] offer_tag;
  wire               offer_meta;
  wire [        3:0] offer_sectors;
  wire [        1:0] offer_count;

  // ===========================================================================
  // Requests
  // ===========================================================================

  // Requests are registered before the table compare, because the tracker
  // offer and the compare do not fit in one cycle together.
  thb_fifo #(
      .WIDTH(OFFER_W),
      .DEPTH(OFFER_DEPTH)
  ) u_offer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_rd_valid),
      .s_ready(s_rd_ready),
      .s_data ({s_rd_meta, s_rd_tag, s_rd_sectors, s_rd_addr}),
      .m_valid(offer_valid),
      .m_ready(offer_pop),
      .m_data (offer_data),
      .count  (offer_count)
  );

  assign {offer_meta, offer_tag, offer_sectors, offer_addr} = offer_data;

  // A quarantined request leaves through the held queue and reads no memory
  assign look_addr = offer_addr;
  assign m_rd_valid = offer_valid && !look_hit && held_room;
  assign held_push = offer_valid && look_hit && held_room;
  assign offer_pop = (m_rd_valid && m_rd_ready) || held_push;

  assign m_rd_addr = offer_addr;
  assign m_rd_sectors = offer_sectors;
  assign m_rd_tag = offer_tag;
  assign m_rd_meta = offer_meta;

  thb_fifo #(
      .WIDTH(HELD_W),
      .DEPTH(HELD_DEPTH)
  ) u_held (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(held_push),
      .s_ready(held_room),
      .s_data ({offer_meta, offer_tag}),
      .m_valid(held_valid),
      .m_ready(held_pop),
      .m_data (held_data),
      .count  (held_count)
  );

  // ===========================================================================
  // Fill beats
  // ===========================================================================

  // A quarantined read ends with the failed-request beat of the memory
  // interface, ahead of any memory beat. Beats of different requests may
  // interleave, so the consumers take it between any two beats.
  assign held_pop = held_valid && m_fill_ready;
  assign s_fill_ready = m_fill_ready && !held_valid;

  assign m_fill_valid = held_valid || s_fill_valid;
  assign m_fill_data = held_valid ? {`THB_BEAT_W{1'b0}} : s_fill_data;
  assign m_fill_chunk = held_valid ? 2'b00 : s_fill_chunk;
  assign m_fill_sector_valid = held_valid ? 2'b00 : s_fill_sector_valid;
  assign m_fill_poison = held_valid ? {`THB_POISON_W{1'b0}} : s_fill_poison;
  assign m_fill_tag = held_valid ? held_data[TAG_W-1:0] : s_fill_tag;
  assign m_fill_meta = held_valid ? held_data[TAG_W] : s_fill_meta;
  assign m_fill_last = held_valid || s_fill_last;
  assign m_fill_err = held_valid || s_fill_err;

  // ===========================================================================
  // Hit event
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
    end else begin
      evt_valid_reg <= held_push;
    end
  end

  always @(posedge clk) begin
    if (held_push) begin
      evt_addr_reg <= offer_addr;
    end
  end

  assign m_evt_valid = evt_valid_reg;
  assign m_evt_data = {
    {(`THB_EVT_SYN_MSB - `THB_EVT_SYN_LSB + 1) {1'b0}},
    evt_addr_reg,
    `THB_EVT_QUARANTINE,
    `THB_EVT_SEV_UNCORRECTED
  };

  wire unused_ok;
  assign unused_ok = &{1'b0, held_count, offer_count};

endmodule
