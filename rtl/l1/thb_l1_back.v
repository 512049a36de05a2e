// =============================================================================
// thb_l1_back.v
// L1 write buffer, crossbar port, scope unit and responses
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_back #(
    parameter WCB_ENTRIES = `THB_L1_WCB_ENTRIES,
    parameter SLOTS       = `THB_L1_SLOTS
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         init_done,
    input  wire [  `THB_CFG_IDLE_W-1:0] cfg_wcb_idle,
    // WCB state and stores from the decide stage
    input  wire [   `THB_L1_LINE_W-1:0] wcb_cam_line,
    output wire [      WCB_ENTRIES-1:0] wcb_cam_match,
    output wire [      WCB_ENTRIES-1:0] wcb_valid_vec,
    output wire [      WCB_ENTRIES-1:0] wcb_queued_vec,
    output wire [      WCB_ENTRIES-1:0] wcb_epoch_vec,
    output wire [      WCB_ENTRIES-1:0] wcb_same_type_vec,
    output wire [    `THB_L1_WCB_W-1:0] wcb_free_index,
    output wire                         wcb_free_found,
    output wire [    `THB_L1_WCB_W-1:0] wcb_oldest_index,
    output wire                         wcb_oldest_found,
    input  wire                         wcb_write_en,
    input  wire                         wcb_write_alloc,
    input  wire [    `THB_L1_WCB_W-1:0] wcb_write_index,
    input  wire [      WCB_ENTRIES-1:0] wcb_write_select,
    input  wire [   `THB_L1_LINE_W-1:0] wcb_write_line,
    input  wire [     `THB_MTYPE_W-1:0] wcb_write_mtype,
    input  wire                         wcb_write_chunk,
    input  wire [      `THB_MASK_W-1:0] wcb_write_mask,
    input  wire [      `THB_BEAT_W-1:0] wcb_write_data,
    input  wire [      `THB_WAVE_W-1:0] wcb_write_wave,
    input  wire                         wcb_merge_read,
    output wire                         wcb_write_full,
    output wire                         wcb_write_wave_new,
    input  wire                         wcb_push_en,
    input  wire [    `THB_L1_WCB_W-1:0] wcb_push_index,
    // Send queue and bypass slots
    input  wire                         push0_en,
    input  wire [        `THB_SC_W-1:0] push0_cmd,
    input  wire                         push1_en,
    input  wire [        `THB_SC_W-1:0] push1_cmd,
    output wire                         sendq_room,
    input  wire                         slot_alloc_en,
    input  wire [      `THB_XREQ_W-1:0] slot_alloc_req,
    input  wire [      `THB_BEAT_W-1:0] slot_alloc_data,
    input  wire [      `THB_MASK_W-1:0] slot_alloc_mask,
    input  wire [        `THB_MR_W-1:0] slot_alloc_entry,
    input  wire                         slot_alloc_respond,
    output wire [   `THB_L1_SLOT_W-1:0] slot_free_index,
    output wire                         slot_free_found,
    // MSHR sends, fill beats and answers
    output wire [   `THB_L1_MSHR_W-1:0] mshr_send_index,
    input  wire [   `THB_L1_LINE_W-1:0] mshr_send_line,
    input  wire [     `THB_MTYPE_W-1:0] mshr_send_mtype,
    input  wire                         mshr_send_sysscope,
    output wire                         fill_beat_valid,
    input  wire                         fill_beat_ready,
    output wire [   `THB_L1_MSHR_W-1:0] fill_beat_index,
    output wire                         fill_beat_chunk,
    output wire                         fill_beat_last,
    output wire                         fill_beat_err,
    output wire [      `THB_BEAT_W-1:0] fill_beat_data,
    input  wire                         mshr_ans_valid,
    output wire                         mshr_ans_ready,
    input  wire [        `THB_MR_W-1:0] mshr_ans_entry,
    input  wire [      `THB_BEAT_W-1:0] mshr_ans_data,
    input  wire                         mshr_ans_err,
    // Scope unit and the decide stage
    output wire                         cur_epoch,
    output wire                         flip,
    input  wire                         flip_allowed,
    input  wire                         scope_start_en,
    input  wire [                  1:0] scope_start_kind,
    input  wire                         scope_start_rel,
    input  wire                         scope_start_rel_sys,
    input  wire                         scope_start_acq,
    input  wire                         scope_start_acq_sys,
    output wire [       `THB_WAVES-1:0] scope_rel_done_vec,
    output wire [       `THB_WAVES-1:0] scope_rel_err_vec,
    output wire [       `THB_WAVES-1:0] scope_idle_vec,
    input  wire                         scope_rel_clear_en,
    input  wire                         item_inc_en,
    input  wire                         wave_wr_inc_en,
    input  wire                         ld_inc_en,
    input  wire [      `THB_WAVE_W-1:0] d_wave,
    input  wire [  `THB_CORE_TAG_W-1:0] d_tag,
    // Load hits
    input  wire                         hit_push,
    output wire                         hit_push_ready,
    input  wire [      `THB_BEAT_W-1:0] hit_push_data,
    // Cluster responses
    output wire                         s_core_rsp_valid,
    input  wire                         s_core_rsp_ready,
    output wire [  `THB_CORE_TAG_W-1:0] s_core_rsp_tag,
    output wire [      `THB_BEAT_W-1:0] s_core_rsp_data,
    output wire                         s_core_rsp_err,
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
    input  wire                         s_zb_wlast,
    output wire                         s_zb_rsp_valid,
    input  wire                         s_zb_rsp_ready,
    output wire [    `THB_ZB_TAG_W-1:0] s_zb_rsp_tag,
    output wire                         s_zb_rsp_write,
    output wire [      `THB_BEAT_W-1:0] s_zb_rsp_data,
    output wire [`THB_BEAT_INDEX_W-1:0] s_zb_rsp_beat,
    output wire                         s_zb_rsp_last,
    output wire                         s_zb_rsp_err,
    // Crossbar
    output wire                         m_req_valid,
    output wire [     `THB_SLICE_W-1:0] m_req_slice,
    output wire [      `THB_XREQ_W-1:0] m_req_data,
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
    // Transit RAM errors
    input  wire                         fatal,
    input  wire                         wcb_evt_hold,
    output wire                         wcb_evt_valid,
    output wire [       `THB_EVT_W-1:0] wcb_evt_data,
    input  wire                         scope_evt_room,
    output wire                         scope_evt_valid,
    output wire [       `THB_EVT_W-1:0] scope_evt_data
);

  localparam BEAT_W = `THB_BEAT_W;
  localparam TAG_W = `THB_CORE_TAG_W;
  localparam WAVES = `THB_WAVES;
  localparam MR_W = `THB_MR_W;
  localparam RSP_W = TAG_W + BEAT_W + 1;
  localparam HIT_W = TAG_W + BEAT_W;

  // FIFO occupancy is not needed
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // WCB and port
  wire                        wcb_aux_valid;
  wire [   `THB_L1_WCB_W-1:0] wcb_aux_index;
  wire                        wcb_aux_take;
  wire [   `THB_L1_WCB_W-1:0] wcb_send_index;
  wire [  `THB_L1_LINE_W-1:0] wcb_send_line;
  wire [    `THB_MTYPE_W-1:0] wcb_send_mtype;
  wire                        wcb_beat_read;
  wire                        wcb_beat_ready;
  wire [   `THB_L1_WCB_W-1:0] wcb_beat_index;
  wire                        wcb_beat_half;
  wire [          BEAT_W-1:0] wcb_beat_data;
  wire [`THB_TB_GRANULES-1:0] wcb_beat_poison;
  wire [     `THB_MASK_W-1:0] wcb_beat_mask;
  wire                        wcb_ack_en;
  wire [   `THB_L1_WCB_W-1:0] wcb_ack_index;
  wire                        wcb_ack_epoch;
  wire [           WAVES-1:0] wcb_ack_waves;

  // Port and scope unit
  wire                        atom_ans_valid;
  wire                        atom_ans_ready;
  wire [            MR_W-1:0] atom_ans_entry;
  wire [          BEAT_W-1:0] atom_ans_data;
  wire                        atom_ans_err;
  wire                        slot_ack_en;
  wire                        slot_ack_epoch;
  wire [     `THB_WAVE_W-1:0] slot_ack_wave;
  wire                        barrier_ack;
  wire                        barrier_err;
  wire                        acquire_ack;
  wire                        rel_rsp_valid;
  wire                        rel_rsp_ready;
  wire [           TAG_W-1:0] rel_rsp_tag;
  wire                        rel_rsp_err;
  wire                        scope_pkt_valid;
  wire                        scope_pkt_acquire;
  wire [    `THB_SLICE_W-1:0] scope_pkt_slice;
  wire                        scope_pkt_take;
  wire                        scope_rsp_valid;
  wire                        scope_rsp_ready;
  wire [           TAG_W-1:0] scope_rsp_tag;
  wire [          BEAT_W-1:0] scope_rsp_data;
  wire                        scope_rsp_err;

  // Hits
  wire                        hit_valid;
  wire                        hit_ready;
  wire [           TAG_W-1:0] hit_tag;
  wire [          BEAT_W-1:0] hit_data;

  // ===========================================================================
  // Write-combining buffer and crossbar port
  // ===========================================================================

  thb_l1_wcb #(
      .ENTRIES(WCB_ENTRIES)
  ) u_wcb (
      .clk           (clk),
      .rst_n         (rst_n),
      .cur_epoch     (cur_epoch),
      .cfg_wcb_idle  (cfg_wcb_idle),
      .cam_line      (wcb_cam_line),
      .cam_match     (wcb_cam_match),
      .valid_vec     (wcb_valid_vec),
      .queued_vec    (wcb_queued_vec),
      .epoch_vec     (wcb_epoch_vec),
      .same_type_vec (wcb_same_type_vec),
      .free_index    (wcb_free_index),
      .free_found    (wcb_free_found),
      .oldest_index  (wcb_oldest_index),
      .oldest_found  (wcb_oldest_found),
      .write_en      (wcb_write_en),
      .write_alloc   (wcb_write_alloc),
      .write_index   (wcb_write_index),
      .write_select  (wcb_write_select),
      .write_line    (wcb_write_line),
      .write_mtype   (wcb_write_mtype),
      .write_chunk   (wcb_write_chunk),
      .write_mask    (wcb_write_mask),
      .write_data    (wcb_write_data),
      .write_wave    (wcb_write_wave),
      .merge_read    (wcb_merge_read),
      .write_full    (wcb_write_full),
      .write_wave_new(wcb_write_wave_new),
      .push_en       (wcb_push_en),
      .push_index    (wcb_push_index),
      .aux_valid     (wcb_aux_valid),
      .aux_index     (wcb_aux_index),
      .aux_take      (wcb_aux_take),
      .send_index    (wcb_send_index),
      .send_line     (wcb_send_line),
      .send_mtype    (wcb_send_mtype),
      .beat_ready    (wcb_beat_ready),
      .beat_read     (wcb_beat_read),
      .beat_index    (wcb_beat_index),
      .beat_half     (wcb_beat_half),
      .beat_data     (wcb_beat_data),
      .beat_poison   (wcb_beat_poison),
      .beat_mask     (wcb_beat_mask),
      .ack_en        (wcb_ack_en),
      .ack_index     (wcb_ack_index),
      .ack_epoch     (wcb_ack_epoch),
      .ack_waves     (wcb_ack_waves),
      .evt_hold      (wcb_evt_hold),
      .evt_valid     (wcb_evt_valid),
      .evt_data      (wcb_evt_data)
  );

  thb_l1_port #(
      .SLOTS(SLOTS)
  ) u_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .push0_en          (push0_en),
      .push0_cmd         (push0_cmd),
      .push1_en          (push1_en),
      .push1_cmd         (push1_cmd),
      .sendq_room        (sendq_room),
      .wcb_aux_valid     (wcb_aux_valid),
      .wcb_aux_index     (wcb_aux_index),
      .wcb_aux_take      (wcb_aux_take),
      .scope_pkt_valid   (scope_pkt_valid),
      .scope_pkt_acquire (scope_pkt_acquire),
      .scope_pkt_slice   (scope_pkt_slice),
      .scope_pkt_take    (scope_pkt_take),
      .slot_alloc_en     (slot_alloc_en),
      .slot_alloc_req    (slot_alloc_req),
      .slot_alloc_data   (slot_alloc_data),
      .slot_alloc_mask   (slot_alloc_mask),
      .slot_alloc_entry  (slot_alloc_entry),
      .slot_alloc_respond(slot_alloc_respond),
      .slot_free_index   (slot_free_index),
      .slot_free_found   (slot_free_found),
      .mshr_send_index   (mshr_send_index),
      .mshr_send_line    (mshr_send_line),
      .mshr_send_mtype   (mshr_send_mtype),
      .mshr_send_sysscope(mshr_send_sysscope),
      .wcb_send_index    (wcb_send_index),
      .wcb_send_line     (wcb_send_line),
      .wcb_send_mtype    (wcb_send_mtype),
      .wcb_beat_read     (wcb_beat_read),
      .wcb_beat_ready    (wcb_beat_ready),
      .wcb_beat_index    (wcb_beat_index),
      .wcb_beat_half     (wcb_beat_half),
      .wcb_beat_data     (wcb_beat_data),
      .wcb_beat_poison   (wcb_beat_poison),
      .wcb_beat_mask     (wcb_beat_mask),
      .fill_beat_valid   (fill_beat_valid),
      .fill_beat_ready   (fill_beat_ready),
      .fill_beat_index   (fill_beat_index),
      .fill_beat_chunk   (fill_beat_chunk),
      .fill_beat_last    (fill_beat_last),
      .fill_beat_err     (fill_beat_err),
      .fill_beat_data    (fill_beat_data),
      .atom_ans_valid    (atom_ans_valid),
      .atom_ans_ready    (atom_ans_ready),
      .atom_ans_entry    (atom_ans_entry),
      .atom_ans_data     (atom_ans_data),
      .atom_ans_err      (atom_ans_err),
      .wcb_ack_en        (wcb_ack_en),
      .wcb_ack_index     (wcb_ack_index),
      .slot_ack_en       (slot_ack_en),
      .slot_ack_epoch    (slot_ack_epoch),
      .slot_ack_wave     (slot_ack_wave),
      .barrier_ack       (barrier_ack),
      .barrier_err       (barrier_err),
      .acquire_ack       (acquire_ack),
      .rel_rsp_valid     (rel_rsp_valid),
      .rel_rsp_ready     (rel_rsp_ready),
      .rel_rsp_tag       (rel_rsp_tag),
      .rel_rsp_err       (rel_rsp_err),
      .m_req_valid       (m_req_valid),
      .m_req_slice       (m_req_slice),
      .m_req_data        (m_req_data),
      .s_req_credit      (s_req_credit),
      .m_wd_valid        (m_wd_valid),
      .m_wd_slice        (m_wd_slice),
      .m_wd_data         (m_wd_data),
      .s_wd_credit       (s_wd_credit),
      .s_rsp_valid       (s_rsp_valid),
      .s_rsp_ready       (s_rsp_ready),
      .s_rsp_data        (s_rsp_data),
      .s_ack_valid       (s_ack_valid),
      .s_ack_ready       (s_ack_ready),
      .s_ack_data        (s_ack_data),
      .s_zb_valid        (s_zb_valid),
      .s_zb_ready        (s_zb_ready),
      .s_zb_write        (s_zb_write),
      .s_zb_size         (s_zb_size),
      .s_zb_addr         (s_zb_addr),
      .s_zb_tag          (s_zb_tag),
      .s_zb_wvalid       (s_zb_wvalid),
      .s_zb_wready       (s_zb_wready),
      .s_zb_wdata        (s_zb_wdata),
      .s_zb_wstrb        (s_zb_wstrb),
      .s_zb_wlast        (s_zb_wlast),
      .s_zb_rsp_valid    (s_zb_rsp_valid),
      .s_zb_rsp_ready    (s_zb_rsp_ready),
      .s_zb_rsp_tag      (s_zb_rsp_tag),
      .s_zb_rsp_write    (s_zb_rsp_write),
      .s_zb_rsp_data     (s_zb_rsp_data),
      .s_zb_rsp_beat     (s_zb_rsp_beat),
      .s_zb_rsp_last     (s_zb_rsp_last),
      .s_zb_rsp_err      (s_zb_rsp_err),
      .fatal             (fatal)
  );

  // ===========================================================================
  // Load hits
  // ===========================================================================

  wire [HIT_W-1:0] hit_head;

  thb_fifo #(
      .WIDTH(HIT_W),
      .DEPTH(4)
  ) u_hit_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(hit_push),
      .s_ready(hit_push_ready),
      .s_data ({d_tag, hit_push_data}),
      .m_valid(hit_valid),
      .m_ready(hit_ready),
      .m_data (hit_head),
      .count  ()
  );

  assign hit_tag  = hit_head[HIT_W-1:BEAT_W];
  assign hit_data = hit_head[BEAT_W-1:0];

  // ===========================================================================
  // Answers of fills and atomics
  // ===========================================================================

  wire [1:0] ans_req = {atom_ans_valid, mshr_ans_valid};
  wire [1:0] ans_grant;
  wire       ans_pick_valid;
  wire       ans_grant_index;
  wire       ans_take;
  wire       rsp_ans_ready;

  thb_rr_arb #(
      .N(2)
  ) u_ans_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ans_req),
      .advance    (ans_take),
      .grant      (ans_grant),
      .grant_index(ans_grant_index),
      .grant_valid(ans_pick_valid)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The chunk field is used only inside the MSHR file
  wire [  MR_W-1:0] ans_entry = ans_grant_index ? atom_ans_entry : mshr_ans_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEAT_W-1:0] ans_data = ans_grant_index ? atom_ans_data : mshr_ans_data;
  wire              ans_err = ans_grant_index ? atom_ans_err : mshr_ans_err;
  wire              ans_acq = ans_entry[`THB_MR_ACQ];

  // Acquire answers park in the scope unit until the acquire action is done
  assign ans_take = ans_pick_valid && (ans_acq || rsp_ans_ready);
  assign mshr_ans_ready = ans_take && ans_grant[0];
  assign atom_ans_ready = ans_take && ans_grant[1];

  // ===========================================================================
  // Scope unit
  // ===========================================================================

  thb_scope u_scope (
      .clk(clk),
      .rst_n(rst_n),
      .start_en(scope_start_en),
      .start_kind(scope_start_kind),
      .start_wave(d_wave),
      .start_tag(d_tag),
      .start_rel(scope_start_rel),
      .start_rel_sys(scope_start_rel_sys),
      .start_acq(scope_start_acq),
      .start_acq_sys(scope_start_acq_sys),
      .rel_done_vec(scope_rel_done_vec),
      .rel_err_vec(scope_rel_err_vec),
      .idle_vec(scope_idle_vec),
      .rel_clear_en(scope_rel_clear_en),
      .rel_clear_wave(d_wave),
      .cur_epoch(cur_epoch),
      .item_inc_en(item_inc_en),
      .item_inc_epoch(cur_epoch),
      .wave_wr_inc_en(wave_wr_inc_en),
      .wave_wr_inc_wave(d_wave),
      .ld_inc_en(ld_inc_en),
      .ld_inc_epoch(cur_epoch),
      .ld_inc_wave(d_wave),
      .ack_dec_en(wcb_ack_en || slot_ack_en),
      .ack_dec_epoch(wcb_ack_en ? wcb_ack_epoch : slot_ack_epoch),
      .ack_dec_waves(wcb_ack_en ? wcb_ack_waves : ({{(WAVES - 1) {1'b0}}, 1'b1} << slot_ack_wave)),
      .ans_en(ans_take),
      .ans_write(ans_grant_index),
      .ans_epoch(ans_entry[`THB_MR_EPOCH]),
      .ans_wave(ans_entry[`THB_MR_WAVE_MSB:`THB_MR_WAVE_LSB]),
      .acq_data_en(ans_take && ans_acq),
      .acq_data_wave(ans_entry[`THB_MR_WAVE_MSB:`THB_MR_WAVE_LSB]),
      .acq_data(ans_data),
      .acq_data_err(ans_err),
      .flip(flip),
      .flip_allowed(flip_allowed),
      .pkt_valid(scope_pkt_valid),
      .pkt_acquire(scope_pkt_acquire),
      .pkt_slice(scope_pkt_slice),
      .pkt_take(scope_pkt_take),
      .barrier_ack(barrier_ack),
      .barrier_err(barrier_err),
      .acquire_ack(acquire_ack),
      .rsp_valid(scope_rsp_valid),
      .rsp_ready(scope_rsp_ready),
      .rsp_tag(scope_rsp_tag),
      .rsp_data(scope_rsp_data),
      .rsp_err(scope_rsp_err),
      .fatal(fatal),
      .evt_room(scope_evt_room),
      .evt_valid(scope_evt_valid),
      .evt_data(scope_evt_data)
  );

  // ===========================================================================
  // Cluster responses
  // ===========================================================================

  wire [3:0] rsp_req = {rel_rsp_valid, scope_rsp_valid, ans_pick_valid && !ans_acq, hit_valid};
  wire [3:0] rsp_grant;
  wire [1:0] rsp_grant_index;
  wire rsp_grant_valid;
  wire out_ready;
  wire out_valid;
  wire [RSP_W-1:0] out_head;
  reg [RSP_W-1:0] rsp_pick;

  thb_rr_arb #(
      .N(4)
  ) u_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rsp_req),
      .advance    (out_ready),
      .grant      (rsp_grant),
      .grant_index(rsp_grant_index),
      .grant_valid(rsp_grant_valid)
  );

  always @(*) begin
    case (rsp_grant_index)
      2'd0: rsp_pick = {hit_tag, hit_data, fatal};
      2'd1: rsp_pick = {ans_entry[`THB_MR_TAG_MSB:`THB_MR_TAG_LSB], ans_data, ans_err || fatal};
      2'd2: rsp_pick = {scope_rsp_tag, scope_rsp_data, scope_rsp_err || fatal};
      default: rsp_pick = {rel_rsp_tag, {BEAT_W{1'b0}}, rel_rsp_err || fatal};
    endcase
  end

  assign hit_ready = out_ready && rsp_grant[0];
  assign rsp_ans_ready = out_ready && rsp_grant[1];
  assign scope_rsp_ready = out_ready && rsp_grant[2];
  assign rel_rsp_ready = out_ready && rsp_grant[3];

  thb_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(2)
  ) u_rsp_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rsp_grant_valid),
      .s_ready(out_ready),
      .s_data (rsp_pick),
      .m_valid(out_valid),
      .m_ready(s_core_rsp_ready),
      .m_data (out_head),
      .count  ()
  );

  assign s_core_rsp_valid = rst_n && out_valid;
  assign s_core_rsp_tag   = out_head[RSP_W-1:BEAT_W+1];
  assign s_core_rsp_data  = out_head[BEAT_W:1];
  assign s_core_rsp_err   = out_head[0];

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
