// =============================================================================
// thb_l1_wdata.v
// L1 crossbar write-data channel
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_wdata (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        init_done,
    // Order entries from the request channel
    input  wire                        order_push,
    input  wire [                 1:0] order_src,
    input  wire [    `THB_SLICE_W-1:0] order_slice,
    input  wire [                 3:0] order_index,
    input  wire [                 2:0] order_beats,
    output wire                        order_ready,
    // Beat sources
    output wire                        wcb_beat_read,
    input  wire                        wcb_beat_ready,
    output wire [   `THB_L1_WCB_W-1:0] wcb_beat_index,
    output wire                        wcb_beat_half,
    input  wire [     `THB_BEAT_W-1:0] wcb_beat_data,
    input  wire [`THB_TB_GRANULES-1:0] wcb_beat_poison,
    input  wire [     `THB_MASK_W-1:0] wcb_beat_mask,
    output wire [  `THB_L1_SLOT_W-1:0] slot_beat_index,
    input  wire [     `THB_BEAT_W-1:0] slot_beat_data,
    input  wire [     `THB_MASK_W-1:0] slot_beat_mask,
    // Depth back-end write beats
    input  wire                        s_zb_wvalid,
    output wire                        s_zb_wready,
    input  wire [     `THB_BEAT_W-1:0] s_zb_wdata,
    input  wire [     `THB_MASK_W-1:0] s_zb_wstrb,
    // Crossbar
    output reg                         m_wd_valid,
    output reg  [    `THB_SLICE_W-1:0] m_wd_slice,
    output reg  [      `THB_XWD_W-1:0] m_wd_data,
    input  wire [ `THB_NUM_SLICES-1:0] s_wd_credit
);

  localparam SLICES = `THB_NUM_SLICES;
  localparam BEAT_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;
  localparam WO_W = 2 + `THB_SLICE_W + 4 + 3;
  localparam ZW_W = BEAT_W + MASK_W;

  // Sources, as in the port's order entries
  localparam [1:0] WSRC_WCB = 2'd0;
  localparam [1:0] WSRC_SLOT = 2'd1;
  localparam [1:0] WSRC_ZB = 2'd2;

  // FIFO occupancy and credit counts are not used
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Credits
  // ===========================================================================

  wire [SLICES-1:0] credit_ok;
  wire [SLICES-1:0] consume;

  genvar g;
  generate
    for (g = 0; g < SLICES; g = g + 1) begin : gen_credit
      thb_credit_cnt #(
          .MAX(`THB_XWD_QDEPTH)
      ) u_wd_credit (
          .clk          (clk),
          .rst_n        (rst_n),
          .consume      (consume[g]),
          .credit_return(s_wd_credit[g]),
          .count        (),
          .available    (credit_ok[g])
      );
    end
  endgenerate

  // ===========================================================================
  // Order FIFO and back-end beats
  // ===========================================================================

  wire            wo_valid;
  wire            wo_pop;
  wire [WO_W-1:0] wo_head;

  thb_fifo #(
      .WIDTH(WO_W),
      .DEPTH(8)
  ) u_wd_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(order_push),
      .s_ready(order_ready),
      .s_data ({order_src, order_slice, order_index, order_beats}),
      .m_valid(wo_valid),
      .m_ready(wo_pop),
      .m_data (wo_head),
      .count  ()
  );

  wire [             1:0] wo_src = wo_head[WO_W-1:WO_W-2];
  wire [`THB_SLICE_W-1:0] wo_slice = wo_head[WO_W-3:WO_W-4];
  wire [             3:0] wo_index = wo_head[6:3];
  wire [             2:0] wo_beats = wo_head[2:0];

  wire                    zw_valid;
  wire                    zw_ready;
  wire [        ZW_W-1:0] zw_head;
  wire                    zw_pop;

  thb_fifo #(
      .WIDTH(ZW_W),
      .DEPTH(2)
  ) u_zb_wd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_zb_wvalid && s_zb_wready),
      .s_ready(zw_ready),
      .s_data ({s_zb_wstrb, s_zb_wdata}),
      .m_valid(zw_valid),
      .m_ready(zw_pop),
      .m_data (zw_head),
      .count  ()
  );

  assign s_zb_wready = rst_n && init_done && zw_ready;

  // ===========================================================================
  // Beats, one a cycle in request order
  // ===========================================================================

  // A WCB beat is read from the WCB's RAM in the send cycle and is checked
  // and corrected in the next, so it waits while a store merge holds the
  // RAM's read port. Every beat then takes one more register stage to the
  // crossbar, so beats of all sources stay in order.
  reg [2:0] beat_reg;
  reg stage_valid_reg;
  reg [`THB_SLICE_W-1:0] stage_slice_reg;
  reg from_wcb_reg;
  reg stage_last_reg;
  reg [MASK_W-1:0] stage_mask_reg;
  reg [BEAT_W-1:0] data_reg;

  wire last = (beat_reg + 1'b1 == wo_beats);
  wire src_ok = (wo_src == WSRC_ZB) ? zw_valid : (wo_src == WSRC_WCB) ? wcb_beat_ready : 1'b1;
  wire send = wo_valid && credit_ok[wo_slice] && src_ok;
  wire [BEAT_W-1:0] data = (wo_src == WSRC_ZB) ? zw_head[BEAT_W-1:0] : slot_beat_data;
  wire [MASK_W-1:0] mask = (wo_src == WSRC_ZB) ? zw_head[BEAT_W+:MASK_W] :
      (wo_src == WSRC_SLOT) ? slot_beat_mask : wcb_beat_mask;
  wire [`THB_POISON_W-1:0] stage_poison = from_wcb_reg ? wcb_beat_poison : {`THB_POISON_W{1'b0}};

  assign wcb_beat_read = send && (wo_src == WSRC_WCB);
  assign wcb_beat_index = wo_index;
  assign wcb_beat_half = beat_reg[0];
  assign slot_beat_index = wo_index[`THB_L1_SLOT_W-1:0];
  assign wo_pop = send && last;
  assign zw_pop = send && (wo_src == WSRC_ZB);
  assign consume = {SLICES{send}} & ({{(SLICES - 1) {1'b0}}, 1'b1} << wo_slice);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg        <= 3'd0;
      stage_valid_reg <= 1'b0;
      m_wd_valid      <= 1'b0;
    end else begin
      stage_valid_reg <= send;
      m_wd_valid      <= stage_valid_reg;
      if (send) begin
        beat_reg <= last ? 3'd0 : beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (send) begin
      stage_slice_reg <= wo_slice;
      from_wcb_reg    <= (wo_src == WSRC_WCB);
      stage_last_reg  <= last;
      stage_mask_reg  <= mask;
      data_reg        <= data;
    end
    if (stage_valid_reg) begin
      m_wd_slice <= stage_slice_reg;
      m_wd_data <= {
        stage_last_reg, stage_poison, stage_mask_reg, from_wcb_reg ? wcb_beat_data : data_reg
      };
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
