// =============================================================================
// thb_l1_port.v
// L1 crossbar port, bypass slots and back-end pass-through
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_port #(
    parameter SLOTS = `THB_L1_SLOTS
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         init_done,
    // Send queue pushes from the decide stage, in order
    input  wire                         push0_en,
    input  wire [        `THB_SC_W-1:0] push0_cmd,
    input  wire                         push1_en,
    input  wire [        `THB_SC_W-1:0] push1_cmd,
    output wire                         sendq_room,
    // Sends without a request
    input  wire                         wcb_aux_valid,
    input  wire [    `THB_L1_WCB_W-1:0] wcb_aux_index,
    output wire                         wcb_aux_take,
    input  wire                         scope_pkt_valid,
    input  wire                         scope_pkt_acquire,
    input  wire [     `THB_SLICE_W-1:0] scope_pkt_slice,
    output wire                         scope_pkt_take,
    // Bypass slots
    input  wire                         slot_alloc_en,
    input  wire [      `THB_XREQ_W-1:0] slot_alloc_req,
    input  wire [      `THB_BEAT_W-1:0] slot_alloc_data,
    input  wire [      `THB_MASK_W-1:0] slot_alloc_mask,
    input  wire [        `THB_MR_W-1:0] slot_alloc_entry,
    input  wire                         slot_alloc_respond,
    output wire [   `THB_L1_SLOT_W-1:0] slot_free_index,
    output wire                         slot_free_found,
    // Lookups
    output wire [   `THB_L1_MSHR_W-1:0] mshr_send_index,
    input  wire [   `THB_L1_LINE_W-1:0] mshr_send_line,
    input  wire [     `THB_MTYPE_W-1:0] mshr_send_mtype,
    input  wire                         mshr_send_sysscope,
    output wire [    `THB_L1_WCB_W-1:0] wcb_send_index,
    input  wire [   `THB_L1_LINE_W-1:0] wcb_send_line,
    input  wire [     `THB_MTYPE_W-1:0] wcb_send_mtype,
    output wire                         wcb_beat_read,
    input  wire                         wcb_beat_ready,
    output wire [    `THB_L1_WCB_W-1:0] wcb_beat_index,
    output wire                         wcb_beat_half,
    input  wire [      `THB_BEAT_W-1:0] wcb_beat_data,
    input  wire [ `THB_TB_GRANULES-1:0] wcb_beat_poison,
    input  wire [      `THB_MASK_W-1:0] wcb_beat_mask,
    // Fill beats to the MSHRs
    output wire                         fill_beat_valid,
    input  wire                         fill_beat_ready,
    output wire [   `THB_L1_MSHR_W-1:0] fill_beat_index,
    output wire                         fill_beat_chunk,
    output wire                         fill_beat_last,
    output wire                         fill_beat_err,
    output wire [      `THB_BEAT_W-1:0] fill_beat_data,
    // Atomic answers
    output wire                         atom_ans_valid,
    input  wire                         atom_ans_ready,
    output wire [        `THB_MR_W-1:0] atom_ans_entry,
    output wire [      `THB_BEAT_W-1:0] atom_ans_data,
    output wire                         atom_ans_err,
    // Acknowledgements
    output wire                         wcb_ack_en,
    output wire [    `THB_L1_WCB_W-1:0] wcb_ack_index,
    output wire                         slot_ack_en,
    output wire                         slot_ack_epoch,
    output wire [      `THB_WAVE_W-1:0] slot_ack_wave,
    output wire                         barrier_ack,
    output wire                         barrier_err,
    output wire                         acquire_ack,
    // Store-release responses
    output wire                         rel_rsp_valid,
    input  wire                         rel_rsp_ready,
    output wire [  `THB_CORE_TAG_W-1:0] rel_rsp_tag,
    output wire                         rel_rsp_err,
    // Crossbar
    output reg                          m_req_valid,
    output reg  [     `THB_SLICE_W-1:0] m_req_slice,
    output reg  [      `THB_XREQ_W-1:0] m_req_data,
    input  wire [  `THB_NUM_SLICES-1:0] s_req_credit,
    output wire                         m_wd_valid,
    output wire [     `THB_SLICE_W-1:0] m_wd_slice,
    output wire [       `THB_XWD_W-1:0] m_wd_data,
    input  wire [  `THB_NUM_SLICES-1:0] s_wd_credit,
    input  wire                         s_rsp_valid,
    output wire                         s_rsp_ready,
    input  wire [      `THB_XRSP_W-1:0] s_rsp_data,
    input  wire                         s_ack_valid,
    output wire                         s_ack_ready,
    input  wire [      `THB_XACK_W-1:0] s_ack_data,
    // Depth back end
    input  wire                         s_zb_valid,
    output wire                         s_zb_ready,
    input  wire                         s_zb_write,
    input  wire [      `THB_SIZE_W-1:0] s_zb_size,
    input  wire [      `THB_ADDR_W-1:0] s_zb_addr,
    input  wire [    `THB_ZB_TAG_W-1:0] s_zb_tag,
    input  wire                         s_zb_wvalid,
    output wire                         s_zb_wready,
    input  wire [      `THB_BEAT_W-1:0] s_zb_wdata,
    input  wire [      `THB_MASK_W-1:0] s_zb_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Beat counts come from the request size, so wlast is not needed for framing
    input  wire                         s_zb_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         s_zb_rsp_valid,
    input  wire                         s_zb_rsp_ready,
    output wire [    `THB_ZB_TAG_W-1:0] s_zb_rsp_tag,
    output wire                         s_zb_rsp_write,
    output wire [      `THB_BEAT_W-1:0] s_zb_rsp_data,
    output wire [`THB_BEAT_INDEX_W-1:0] s_zb_rsp_beat,
    output wire                         s_zb_rsp_last,
    output wire                         s_zb_rsp_err,
    // Fatal state, every later response with an error
    input  wire                         fatal
);

  `include "thb_slice_hash.vh"

  localparam SLICES = `THB_NUM_SLICES;
  localparam SLOT_W = `THB_L1_SLOT_W;
  localparam REQ_W = `THB_XREQ_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;
  localparam SC_W = `THB_SC_W;
  localparam [`THB_SRC_INDEX_W-1:0] SRC_MSHR = `THB_L1_SRC_MSHR;
  localparam [`THB_SRC_INDEX_W-1:0] SRC_WCB = `THB_L1_SRC_WCB;
  localparam [`THB_SRC_INDEX_W-1:0] SRC_BARRIER = `THB_L1_SRC_BARRIER;
  localparam [`THB_SRC_INDEX_W-1:0] SRC_ACQUIRE = `THB_L1_SRC_ACQUIRE;

  // Write-data order entry
  localparam [1:0] WSRC_WCB = 2'd0;
  localparam [1:0] WSRC_SLOT = 2'd1;
  localparam [1:0] WSRC_ZB = 2'd2;

  // Back-end request entry
  localparam ZQ_W = 1 + `THB_SIZE_W + `THB_ADDR_W + `THB_ZB_TAG_W;

  // FIFO occupancy is not used where the handshake alone is enough
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Send queue
  // ===========================================================================

  wire            sendq_valid;
  wire [SC_W-1:0] sendq_head;
  wire            sendq_pop;

  thb_l1_sendq u_sendq (
      .clk              (clk),
      .rst_n            (rst_n),
      .push0_en         (push0_en),
      .push0_cmd        (push0_cmd),
      .push1_en         (push1_en),
      .push1_cmd        (push1_cmd),
      .room             (sendq_room),
      .scope_pkt_valid  (scope_pkt_valid),
      .scope_pkt_acquire(scope_pkt_acquire),
      .scope_pkt_slice  (scope_pkt_slice),
      .scope_pkt_take   (scope_pkt_take),
      .wcb_aux_valid    (wcb_aux_valid),
      .wcb_aux_index    (wcb_aux_index),
      .wcb_aux_take     (wcb_aux_take),
      .head_valid       (sendq_valid),
      .head             (sendq_head),
      .pop              (sendq_pop)
  );

  wire [`THB_SC_KIND_W-1:0] head_kind = sendq_head[`THB_SC_KIND_W-1:0];
  wire [5:0] head_index = sendq_head[`THB_SC_INDEX_MSB:`THB_SC_INDEX_LSB];

  // ===========================================================================
  // Bypass slots
  // ===========================================================================

  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS-1:0] slot_respond_reg;
  reg [REQ_W-1:0] slot_req_reg[0:SLOTS-1];
  reg [BEAT_W-1:0] slot_data_reg[0:SLOTS-1];
  reg [MASK_W-1:0] slot_mask_reg[0:SLOTS-1];
  reg [`THB_MR_W-1:0] slot_entry_reg[0:SLOTS-1];

  thb_prio_enc #(
      .N      (SLOTS),
      .INDEX_W(`THB_L1_SLOT_W)
  ) u_slot_enc (
      .in   (~slot_valid_reg),
      .index(slot_free_index),
      .found(slot_free_found)
  );

  // ===========================================================================
  // Request channel
  // ===========================================================================

  wire [       REQ_W-1:0] l1_req;
  wire [`THB_SLICE_W-1:0] l1_slice;
  wire [             2:0] l1_beats;
  wire [             1:0] l1_wsrc;
  wire [             3:0] l1_windex;
  wire [ `THB_ADDR_W-1:0] mshr_addr = {mshr_send_line, 7'd0};
  wire [ `THB_ADDR_W-1:0] wcb_addr = {wcb_send_line, 7'd0};
  wire [      SLOT_W-1:0] head_slot = head_index[SLOT_W-1:0];
  wire [       REQ_W-1:0] slot_head_req = slot_req_reg[head_slot];
  wire [ `THB_ADDR_W-1:0] slot_addr = slot_head_req[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB];

  assign mshr_send_index = head_index;
  assign wcb_send_index  = head_index[`THB_L1_WCB_W-1:0];

  function [REQ_W-1:0] build_req;
    input [`THB_XOP_W-1:0] op;
    input [`THB_MTYPE_W-1:0] mtype;
    input sysscope;
    input [`THB_SIZE_W-1:0] size;
    input [`THB_ADDR_W-1:0] addr;
    input unit;
    input [`THB_SRC_INDEX_W-1:0] index;
    begin
      build_req = {REQ_W{1'b0}};
      build_req[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] = op;
      build_req[`THB_XREQ_MTYPE_MSB:`THB_XREQ_MTYPE_LSB] = mtype;
      build_req[`THB_XREQ_SYSSCOPE] = sysscope;
      build_req[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB] = size;
      build_req[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB] = addr;
      build_req[`THB_XREQ_UNIT] = unit;
      build_req[`THB_XREQ_INDEX_MSB:`THB_XREQ_INDEX_LSB] = index;
    end
  endfunction

  assign l1_req = (head_kind == `THB_SC_MSHR) ? build_req(
      `THB_XOP_READ,
      mshr_send_mtype,
      mshr_send_sysscope,
      `THB_SIZE_128,
      mshr_addr,
      `THB_UNIT_L1,
      SRC_MSHR | {1'b0, head_index}
  ) : (head_kind == `THB_SC_WCB) ? build_req(
      `THB_XOP_WRITE,
      wcb_send_mtype,
      1'b0,
      `THB_SIZE_128,
      wcb_addr,
      `THB_UNIT_L1,
      SRC_WCB | {1'b0, head_index}
  ) : (head_kind == `THB_SC_SLOT) ? slot_head_req : (head_kind == `THB_SC_BARRIER) ? build_req(
      `THB_XOP_SYS_BARRIER,
      `THB_MTYPE_AGENT,
      1'b1,
      `THB_SIZE_128,
      {`THB_ADDR_W{1'b0}},
      `THB_UNIT_L1,
      SRC_BARRIER
  ) : build_req(
      `THB_XOP_SYS_ACQUIRE,
      `THB_MTYPE_AGENT,
      1'b1,
      `THB_SIZE_128,
      {`THB_ADDR_W{1'b0}},
      `THB_UNIT_L1,
      SRC_ACQUIRE
  );

  assign l1_slice = (head_kind == `THB_SC_MSHR) ? thb_slice_of(
      mshr_addr
  ) : (head_kind == `THB_SC_WCB) ? thb_slice_of(
      wcb_addr
  ) : (head_kind == `THB_SC_SLOT) ? thb_slice_of(
      slot_addr
  ) : head_index[`THB_SLICE_W-1:0];
  assign l1_beats = (head_kind == `THB_SC_WCB) ? 3'd2 : (head_kind == `THB_SC_SLOT) ? 3'd1 : 3'd0;
  assign l1_wsrc = (head_kind == `THB_SC_WCB) ? WSRC_WCB : WSRC_SLOT;
  assign l1_windex = head_index[3:0];

  // Back-end requests
  wire            zq_valid;
  wire            zq_pop;
  wire [ZQ_W-1:0] zq_head;
  wire            zq_ready;

  thb_fifo #(
      .WIDTH(ZQ_W),
      .DEPTH(2)
  ) u_zb_req_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_zb_valid && s_zb_ready),
      .s_ready(zq_ready),
      .s_data ({s_zb_write, s_zb_size, s_zb_addr, s_zb_tag}),
      .m_valid(zq_valid),
      .m_ready(zq_pop),
      .m_data (zq_head),
      .count  ()
  );

  assign s_zb_ready = rst_n && init_done && zq_ready;

  wire [`THB_ZB_TAG_W-1:0] zq_tag = zq_head[`THB_ZB_TAG_W-1:0];
  wire [`THB_ADDR_W-1:0] zq_addr = zq_head[`THB_ZB_TAG_W+:`THB_ADDR_W];
  wire [`THB_SIZE_W-1:0] zq_size = zq_head[`THB_ZB_TAG_W+`THB_ADDR_W+:`THB_SIZE_W];
  wire zq_write = zq_head[ZQ_W-1];
  wire [            2:0] zq_beats = !zq_write ? 3'd0 : (zq_size == `THB_SIZE_256) ? 3'd4 :
      (zq_size == `THB_SIZE_128) ? 3'd2 : 3'd1;
  wire [REQ_W-1:0] zq_req = build_req(
      zq_write ? `THB_XOP_WRITE : `THB_XOP_READ,
      `THB_MTYPE_AGENT,
      1'b0,
      zq_size,
      zq_addr,
      `THB_UNIT_ZB,
      {
        1'b0, zq_tag
      }
  );
  wire [`THB_SLICE_W-1:0] zq_slice = thb_slice_of(zq_addr);

  // Credits
  wire [SLICES-1:0] req_credit_ok;
  wire [SLICES-1:0] req_consume;

  genvar g;
  generate
    for (g = 0; g < SLICES; g = g + 1) begin : gen_credit
      thb_credit_cnt #(
          .MAX(`THB_XREQ_QDEPTH)
      ) u_req_credit (
          .clk          (clk),
          .rst_n        (rst_n),
          .consume      (req_consume[g]),
          .credit_return(s_req_credit[g]),
          .count        (),
          .available    (req_credit_ok[g])
      );
    end
  endgenerate

  // Arbitration by packet
  wire wo_ready;
  reg zb_turn_reg;
  wire l1_can = sendq_valid && req_credit_ok[l1_slice] && ((l1_beats == 3'd0) || wo_ready);
  wire zb_can = zq_valid && req_credit_ok[zq_slice] && ((zq_beats == 3'd0) || wo_ready);
  wire pick_zb = zb_can && (!l1_can || zb_turn_reg);
  wire req_send = l1_can || zb_can;
  wire [`THB_SLICE_W-1:0] send_slice = pick_zb ? zq_slice : l1_slice;

  assign sendq_pop = req_send && !pick_zb;
  assign zq_pop = req_send && pick_zb;
  assign req_consume = {SLICES{req_send}} & ({{(SLICES - 1) {1'b0}}, 1'b1} << send_slice);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_req_valid <= 1'b0;
      zb_turn_reg <= 1'b0;
    end else begin
      m_req_valid <= req_send;
      if (req_send) begin
        zb_turn_reg <= !pick_zb;
      end
    end
  end

  always @(posedge clk) begin
    if (req_send) begin
      m_req_slice <= send_slice;
      m_req_data  <= pick_zb ? zq_req : l1_req;
    end
  end

  // ===========================================================================
  // Write-data channel, beats in request order
  // ===========================================================================

  wire [SLOT_W-1:0] slot_beat_index;
  wire wo_push = req_send && (pick_zb ? (zq_beats != 3'd0) : (l1_beats != 3'd0));

  thb_l1_wdata u_wdata (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .order_push     (wo_push),
      .order_src      (pick_zb ? WSRC_ZB : l1_wsrc),
      .order_slice    (pick_zb ? zq_slice : l1_slice),
      .order_index    (pick_zb ? 4'd0 : l1_windex),
      .order_beats    (pick_zb ? zq_beats : l1_beats),
      .order_ready    (wo_ready),
      .wcb_beat_read  (wcb_beat_read),
      .wcb_beat_ready (wcb_beat_ready),
      .wcb_beat_index (wcb_beat_index),
      .wcb_beat_half  (wcb_beat_half),
      .wcb_beat_data  (wcb_beat_data),
      .wcb_beat_poison(wcb_beat_poison),
      .wcb_beat_mask  (wcb_beat_mask),
      .slot_beat_index(slot_beat_index),
      .slot_beat_data (slot_data_reg[slot_beat_index]),
      .slot_beat_mask (slot_mask_reg[slot_beat_index]),
      .s_zb_wvalid    (s_zb_wvalid),
      .s_zb_wready    (s_zb_wready),
      .s_zb_wdata     (s_zb_wdata),
      .s_zb_wstrb     (s_zb_wstrb),
      .m_wd_valid     (m_wd_valid),
      .m_wd_slice     (m_wd_slice),
      .m_wd_data      (m_wd_data),
      .s_wd_credit    (s_wd_credit)
  );

  // ===========================================================================
  // Response beats
  // ===========================================================================

  wire                   rq_valid;
  wire                   rq_pop;
  wire [`THB_XRSP_W-1:0] rq_head;

  thb_fifo #(
      .WIDTH(`THB_XRSP_W),
      .DEPTH(2)
  ) u_rsp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_rsp_valid && s_rsp_ready),
      .s_ready(s_rsp_ready),
      .s_data (s_rsp_data),
      .m_valid(rq_valid),
      .m_ready(rq_pop),
      .m_data (rq_head),
      .count  ()
  );

  wire                        rq_zb = rq_head[`THB_XRSP_UNIT];
  wire [`THB_SRC_INDEX_W-1:0] rq_index = rq_head[`THB_XRSP_INDEX_MSB:`THB_XRSP_INDEX_LSB];
  wire                        rq_fill = !rq_zb && !rq_index[6];
  wire                        rq_atom = !rq_zb && rq_index[6];
  wire [          SLOT_W-1:0] rq_slot = rq_index[SLOT_W-1:0];

  assign fill_beat_valid = rq_valid && rq_fill;
  assign fill_beat_index = rq_index[`THB_L1_MSHR_W-1:0];
  assign fill_beat_chunk = rq_head[`THB_XRSP_BEAT_LSB];
  assign fill_beat_last = rq_head[`THB_XRSP_LAST];
  assign fill_beat_err = rq_head[`THB_XRSP_ERR];
  assign fill_beat_data = rq_head[`THB_XRSP_DATA_MSB:`THB_XRSP_DATA_LSB];

  assign atom_ans_valid = rq_valid && rq_atom;
  assign atom_ans_entry = slot_entry_reg[rq_slot];
  assign atom_ans_data = rq_head[`THB_XRSP_DATA_MSB:`THB_XRSP_DATA_LSB];
  assign atom_ans_err = rq_head[`THB_XRSP_ERR];

  // ===========================================================================
  // Acknowledgements
  // ===========================================================================

  wire                   aq_valid;
  wire                   aq_pop;
  wire [`THB_XACK_W-1:0] aq_head;

  thb_fifo #(
      .WIDTH(`THB_XACK_W),
      .DEPTH(2)
  ) u_ack_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_ack_valid && s_ack_ready),
      .s_ready(s_ack_ready),
      .s_data (s_ack_data),
      .m_valid(aq_valid),
      .m_ready(aq_pop),
      .m_data (aq_head),
      .count  ()
  );

  wire                        aq_zb = aq_head[`THB_XACK_UNIT];
  wire [`THB_SRC_INDEX_W-1:0] aq_index = aq_head[`THB_XACK_INDEX_MSB:`THB_XACK_INDEX_LSB];
  wire                        aq_l1 = aq_valid && !aq_zb;
  wire [          SLOT_W-1:0] aq_slot = aq_index[SLOT_W-1:0];
  wire                        rel_fifo_ready;

  assign wcb_ack_en = aq_l1 && (aq_index[6:4] == 3'b100);
  assign wcb_ack_index = aq_index[`THB_L1_WCB_W-1:0];
  assign slot_ack_en = aq_l1 && (aq_index[6:3] == 4'b1010) && rel_fifo_ready;
  assign slot_ack_epoch = slot_entry_reg[aq_slot][`THB_MR_EPOCH];
  assign slot_ack_wave = slot_entry_reg[aq_slot][`THB_MR_WAVE_MSB:`THB_MR_WAVE_LSB];
  assign barrier_ack = aq_l1 && (aq_index == SRC_BARRIER);
  assign barrier_err = aq_head[`THB_XACK_ERR];
  assign acquire_ack = aq_l1 && (aq_index == SRC_ACQUIRE);

  // A store-release to a quarantined line is answered with the error of its
  // acknowledgement
  thb_fifo #(
      .WIDTH(`THB_CORE_TAG_W + 1),
      .DEPTH(SLOTS)
  ) u_rel_rsp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(slot_ack_en && slot_respond_reg[aq_slot]),
      .s_ready(rel_fifo_ready),
      .s_data ({slot_entry_reg[aq_slot][`THB_MR_TAG_MSB:`THB_MR_TAG_LSB], aq_head[`THB_XACK_ERR]}),
      .m_valid(rel_rsp_valid),
      .m_ready(rel_rsp_ready),
      .m_data ({rel_rsp_tag, rel_rsp_err}),
      .count  ()
  );

  // ===========================================================================
  // Back-end responses
  // ===========================================================================

  localparam ZR_W = `THB_ZB_TAG_W + 1 + BEAT_W + `THB_BEAT_INDEX_W + 2;

  wire zr_ready;
  wire zr_ack = aq_valid && aq_zb;
  wire zr_beat = rq_valid && rq_zb && !zr_ack;
  wire [ZR_W-1:0] zr_push_data = zr_ack ?
      {aq_index[`THB_ZB_TAG_W-1:0], 1'b1, {BEAT_W{1'b0}}, 2'd0, 1'b1, aq_head[`THB_XACK_ERR] || fatal} :
      {rq_index[`THB_ZB_TAG_W-1:0], 1'b0, rq_head[`THB_XRSP_DATA_MSB:`THB_XRSP_DATA_LSB],
       rq_head[`THB_XRSP_BEAT_MSB:`THB_XRSP_BEAT_LSB], rq_head[`THB_XRSP_LAST],
       rq_head[`THB_XRSP_ERR] || fatal};
  wire [ZR_W-1:0] zr_head;
  wire zr_valid;

  thb_fifo #(
      .WIDTH(ZR_W),
      .DEPTH(2)
  ) u_zb_rsp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(zr_ack || zr_beat),
      .s_ready(zr_ready),
      .s_data (zr_push_data),
      .m_valid(zr_valid),
      .m_ready(s_zb_rsp_ready),
      .m_data (zr_head),
      .count  ()
  );

  assign s_zb_rsp_valid = rst_n && zr_valid;
  assign s_zb_rsp_err = zr_head[0];
  assign s_zb_rsp_last = zr_head[1];
  assign s_zb_rsp_beat = zr_head[3:2];
  assign s_zb_rsp_data = zr_head[4+:BEAT_W];
  assign s_zb_rsp_write = zr_head[4+BEAT_W];
  assign s_zb_rsp_tag = zr_head[ZR_W-1-:`THB_ZB_TAG_W];

  // Pops
  assign rq_pop = (rq_fill && fill_beat_ready) || (rq_atom && atom_ans_ready) ||
      (rq_zb && zr_ready && !zr_ack);
  assign aq_pop = aq_valid && (aq_zb ? zr_ready : (!(aq_index[6:3] == 4'b1010) || rel_fifo_ready));

  // ===========================================================================
  // Slot update
  // ===========================================================================

  wire [SLOTS-1:0] slot_alloc_onehot = {SLOTS{slot_alloc_en}} &
      ({{(SLOTS - 1) {1'b0}}, 1'b1} << slot_free_index);
  wire [SLOTS-1:0] slot_ack_onehot = {SLOTS{slot_ack_en}} & ({{(SLOTS - 1) {1'b0}}, 1'b1} << aq_slot);
  wire [SLOTS-1:0] slot_ans_onehot = {SLOTS{atom_ans_valid && atom_ans_ready}} &
      ({{(SLOTS - 1) {1'b0}}, 1'b1} << rq_slot);

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
    end else begin
      slot_valid_reg <= (slot_valid_reg & ~slot_ack_onehot & ~slot_ans_onehot) | slot_alloc_onehot;
    end
  end

  always @(posedge clk) begin
    if (slot_alloc_en) begin
      slot_req_reg[slot_free_index]     <= slot_alloc_req;
      slot_data_reg[slot_free_index]    <= slot_alloc_data;
      slot_mask_reg[slot_free_index]    <= slot_alloc_mask;
      slot_entry_reg[slot_free_index]   <= slot_alloc_entry;
      slot_respond_reg[slot_free_index] <= slot_alloc_respond;
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
